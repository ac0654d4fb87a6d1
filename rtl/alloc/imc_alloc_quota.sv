// Per-tenant usage and the quota reservations of jobs in flight.
// Usage is charged in whole 4 KB frames, and the chunk bytes are kept beside it. A reservation is
// checked in a short pipeline against the charge plus every live reservation of its tenant. Any
// change to those terms, or to the tenant's lists, while a check is in the pipeline restarts it,
// so two requests can never both pass on the same bytes.
module imc_alloc_quota
  import imc_pkg::*;
#(
    parameter int NUM_LISTS = 25
) (
    input logic i_clk,
    input logic i_rst_n,

    // Usage updates from the control FSM
    input logic                                i_clear,
    input logic                                i_update,
    input logic                                i_update_free,
    input logic [   TENANT_W-1:0]              i_update_tenant,
    input logic [           12:0]              i_update_bytes,
    input logic                                i_update_frame,
    input logic                                i_update_job_valid,
    input logic [      JOB_W-1:0]              i_update_job,
    input logic                                i_load,
    input logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_load_usage,
    input logic                                i_load_charge,
    input logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_load_charge_value,

    // List state for the own-chunk rule
    input logic [NUM_LISTS-1:0] i_list_nonempty,
    input logic                 i_lists_changed,

    // Reservations
    input  logic                  i_resv_valid,
    output logic                  o_resv_ready,
    input  resv_req_t             i_resv,
    output logic                  o_resv_rsp_valid,
    output logic                  o_resv_rsp_ok,
    output logic      [JOB_W-1:0] o_resv_rsp_job,
    input  logic                  i_resv_end_valid,
    input  logic      [JOB_W-1:0] i_resv_end_job,

    input  logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_quota,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_usage,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_chunk_bytes,
    output logic [NUM_TENANTS-1:0]              o_cnt_quota_refusal,
    output logic                                o_idle
);

  localparam int SUM_W = USAGE_W + 2;
  localparam int SMALL_CLASSES = NUM_CLASSES - 1;
  localparam logic [USAGE_W-1:0] FRAME_BYTES = USAGE_W'(4096);

  typedef enum logic [1:0] {
    Q_IDLE,
    Q_GATHER,
    Q_DECIDE
  } quota_state_e;

  quota_state_e                                   state_r;

  logic         [  NUM_TENANTS-1:0][ USAGE_W-1:0] charge_r;
  logic         [  NUM_TENANTS-1:0][ USAGE_W-1:0] chunk_bytes_r;
  logic         [     NUM_JOBS-1:0]               resv_live_r;
  logic         [     NUM_JOBS-1:0][TENANT_W-1:0] resv_tenant_r;
  logic         [     NUM_JOBS-1:0][ USAGE_W-1:0] resv_bytes_r;

  resv_req_t                                      request_r;
  logic         [        SUM_W-1:0]               partial_charge_r;
  logic         [        SUM_W-1:0]               partial_grow_r;
  logic         [      USAGE_W-1:0]               frame_grow_r;
  logic                                           zero_grow_r;
  logic                                           own_chunk_r;
  logic                                           others_live_r;
  logic         [        SUM_W-1:0]               partial_charge;
  logic         [        SUM_W-1:0]               partial_grow;
  logic         [      USAGE_W-1:0]               frame_grow;
  logic                                           single_chunk;
  logic         [SMALL_CLASSES-1:0]               class_or_larger;
  logic                                           own_chunk;
  logic                                           others_live;
  logic         [        SUM_W-1:0]               total;
  logic         [      USAGE_W-1:0]               quota;
  logic                                           fits;
  logic                                           own_grant;
  logic                                           grant;
  logic                                           terms_changed;

  assign o_usage = charge_r;
  assign o_chunk_bytes = chunk_bytes_r;
  assign o_resv_ready = (state_r == Q_IDLE) && i_rst_n;
  assign o_idle = (state_r == Q_IDLE);

  assign terms_changed = i_update || i_load || i_load_charge || i_clear || i_resv_end_valid ||
                         i_lists_changed;

  // Growth rounded up to whole frames, registered with the request
  assign frame_grow = {
    i_resv.alloc_bytes[USAGE_W-1:12] + (USAGE_W - 12)'(i_resv.alloc_bytes[11:0] != '0), 12'd0
  };

  // One chunk below 4 KB, and a free chunk at least that large on the tenant's own lists
  assign single_chunk = (request_r.alloc_bytes[USAGE_W-1:12] == '0) &&
                        (request_r.alloc_bytes[5:0] == '0) &&
                        (request_r.alloc_bytes[11:6] != '0) &&
                        ((request_r.alloc_bytes[11:6] &
                          (request_r.alloc_bytes[11:6] - 6'd1)) == '0);

  always_comb begin
    logic larger;
    larger = 1'b0;
    for (int cclass = SMALL_CLASSES - 1; cclass >= 0; cclass--) begin
      larger = larger || i_list_nonempty[int'(request_r.tenant)*SMALL_CLASSES+cclass];
      class_or_larger[cclass] = larger;
    end
  end

  assign own_chunk = single_chunk && ((request_r.alloc_bytes[11:6] & class_or_larger) != '0);

  // Charge plus reservations of the tenant, in two halves
  always_comb begin
    partial_charge = SUM_W'(charge_r[request_r.tenant]);
    partial_grow   = SUM_W'(frame_grow_r);
    others_live    = 1'b0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (resv_live_r[job] && resv_tenant_r[job] == request_r.tenant) begin
        others_live = 1'b1;
        if (job == 0) begin
          partial_charge = partial_charge + SUM_W'(resv_bytes_r[job]);
        end else begin
          partial_grow = partial_grow + SUM_W'(resv_bytes_r[job]);
        end
      end
    end
  end

  // A job served from a free chunk of its own tenant adds no frame, as long as no other job of
  // the tenant can take that chunk first and the tenant is within its quota now.
  assign total = partial_charge_r + partial_grow_r;
  assign quota = i_quota[request_r.tenant];
  assign fits = (quota == '0) || (total <= SUM_W'(quota));
  assign own_grant = own_chunk_r && !others_live_r &&
                     ((quota == '0) || (charge_r[request_r.tenant] <= quota));
  assign grant = zero_grow_r || own_grant || fits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r             <= Q_IDLE;
      resv_live_r         <= '0;
      o_resv_rsp_valid    <= 1'b0;
      o_resv_rsp_ok       <= 1'b0;
      o_cnt_quota_refusal <= '0;
    end else begin
      o_resv_rsp_valid    <= 1'b0;
      o_cnt_quota_refusal <= '0;

      if (i_resv_end_valid) begin
        resv_live_r[i_resv_end_job] <= 1'b0;
      end

      case (state_r)
        Q_IDLE: begin
          if (i_resv_valid) begin
            state_r <= Q_GATHER;
          end
        end
        Q_GATHER: begin
          if (!terms_changed) begin
            state_r <= Q_DECIDE;
          end
        end
        Q_DECIDE: begin
          if (terms_changed) begin
            state_r <= Q_GATHER;
          end else begin
            state_r          <= Q_IDLE;
            o_resv_rsp_valid <= 1'b1;
            o_resv_rsp_ok    <= grant;
            if (grant) begin
              resv_live_r[request_r.job] <= 1'b1;
            end else begin
              o_cnt_quota_refusal[request_r.tenant] <= 1'b1;
            end
          end
        end
        default: state_r <= Q_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == Q_IDLE && i_resv_valid) begin
      request_r    <= i_resv;
      frame_grow_r <= frame_grow;
      zero_grow_r  <= (i_resv.alloc_bytes == '0);
    end
    if (state_r == Q_GATHER) begin
      partial_charge_r <= partial_charge;
      partial_grow_r   <= partial_grow;
      own_chunk_r      <= own_chunk;
      others_live_r    <= others_live;
    end
    if (state_r == Q_DECIDE) begin
      o_resv_rsp_job <= request_r.job;
    end

    // A frame charged to a job comes out of its reservation
    if (i_update && !i_update_free && i_update_frame && i_update_job_valid &&
        resv_live_r[i_update_job] && resv_tenant_r[i_update_job] == i_update_tenant) begin
      resv_bytes_r[i_update_job] <= (resv_bytes_r[i_update_job] > FRAME_BYTES) ?
          resv_bytes_r[i_update_job] - FRAME_BYTES : '0;
    end
    if (state_r == Q_DECIDE && !terms_changed && grant) begin
      resv_tenant_r[request_r.job] <= request_r.tenant;
      resv_bytes_r[request_r.job]  <= (zero_grow_r || own_grant) ? '0 : frame_grow_r;
    end
  end

  // Usage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      chunk_bytes_r <= '0;
    end else if (i_load) begin
      chunk_bytes_r <= i_load_usage;
    end else if (i_update) begin
      if (i_update_free) begin
        chunk_bytes_r[i_update_tenant] <= chunk_bytes_r[i_update_tenant] - USAGE_W'(i_update_bytes);
      end else begin
        chunk_bytes_r[i_update_tenant] <= chunk_bytes_r[i_update_tenant] + USAGE_W'(i_update_bytes);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      charge_r <= '0;
    end else if (i_load_charge) begin
      charge_r <= i_load_charge_value;
    end else if (i_update && i_update_frame) begin
      if (i_update_free) begin
        charge_r[i_update_tenant] <= charge_r[i_update_tenant] - FRAME_BYTES;
      end else begin
        charge_r[i_update_tenant] <= charge_r[i_update_tenant] + FRAME_BYTES;
      end
    end
  end

  // Assertions
  a_one_resv_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == Q_IDLE && i_resv_valid |->
      !resv_live_r[i_resv.job] || (i_resv_end_valid && i_resv_end_job == i_resv.job));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update && i_update_free |-> chunk_bytes_r[i_update_tenant] >= USAGE_W'(i_update_bytes));
  a_no_charge_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update && i_update_free && i_update_frame |-> charge_r[i_update_tenant] >= FRAME_BYTES);
  a_charge_covers_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chunk_bytes_r[0] <= charge_r[0] && chunk_bytes_r[1] <= charge_r[1] &&
    chunk_bytes_r[2] <= charge_r[2] && chunk_bytes_r[3] <= charge_r[3]);
  a_resv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resv_valid && !o_resv_ready |=> i_resv_valid && $stable(
      i_resv
  ));

endmodule
