// Page release walk. A release command is checked against the tenant's enable and partition
// and then hands the pages of its range to the migration queue one at a time, in ascending
// order, each as a release job. The next page is offered only after the job of the previous
// one has released its hold, so at most one release job is queued or running. A job that
// fails stops the walk on its page.
module imc_migrate_release
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command and range from imc_regs
    input logic                i_cmd,
    input logic                i_cmd_refuse,
    input logic [TENANT_W-1:0] i_tenant,
    input logic [   HPN_W-1:0] i_first,
    input logic [   HPN_W-1:0] i_limit,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    // Release jobs into the queue
    output logic        o_req_valid,
    input  logic        i_req_ready,
    output demote_req_t o_req,

    // End of a release job, at its hold release
    input logic i_job_end,
    input logic i_job_failed,

    // Status
    output logic             o_busy,
    output logic             o_done,
    output logic             o_err,
    output logic [HPN_W-1:0] o_next,
    output logic             o_done_pulse
);

  logic busy_r;
  logic offer_r;
  logic done_r;
  logic err_r;
  logic [TENANT_W-1:0] tenant_r;
  logic [HPN_W-1:0] next_r;
  logic [HPN_W-1:0] limit_r;
  logic done_pulse_r;

  // Command check
  logic refuse;
  logic take;

  assign refuse = i_cmd_refuse || !i_tenant_en[i_tenant] || (i_first >= i_limit) ||
                  (i_first < i_part_base[i_tenant]) || (i_limit > i_part_limit[i_tenant]);
  assign take = i_cmd && !busy_r;

  // Walk
  logic [HPN_W-1:0] next_page;
  logic last_page;

  assign next_page = next_r + 1'b1;
  assign last_page = (next_page == limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      offer_r      <= 1'b0;
      done_r       <= 1'b0;
      err_r        <= 1'b0;
      next_r       <= '0;
      done_pulse_r <= 1'b0;
    end else begin
      done_pulse_r <= 1'b0;
      if (take) begin
        next_r <= i_first;
        done_r <= refuse;
        err_r  <= refuse;
        if (refuse) begin
          done_pulse_r <= 1'b1;
        end else begin
          busy_r  <= 1'b1;
          offer_r <= 1'b1;
        end
      end else if (busy_r) begin
        if (offer_r && i_req_ready) begin
          offer_r <= 1'b0;
        end
        if (!offer_r && i_job_end) begin
          if (i_job_failed || last_page) begin
            busy_r       <= 1'b0;
            done_r       <= 1'b1;
            err_r        <= i_job_failed;
            done_pulse_r <= 1'b1;
          end else begin
            offer_r <= 1'b1;
          end
          if (!i_job_failed) begin
            next_r <= next_page;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      tenant_r <= i_tenant;
      limit_r  <= i_limit;
    end
  end

  assign o_req_valid  = offer_r;
  assign o_req.tenant = tenant_r;
  assign o_req.hpn    = next_r;
  assign o_busy       = busy_r;
  assign o_done       = done_r;
  assign o_err        = err_r;
  assign o_next       = next_r;
  assign o_done_pulse = done_pulse_r;

  // Assertions
  a_offer_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_r |-> busy_r);
  a_end_after_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_end |-> busy_r && !offer_r);
  a_inside_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> next_r < limit_r);
  a_busy_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !done_r && !err_r);

endmodule
