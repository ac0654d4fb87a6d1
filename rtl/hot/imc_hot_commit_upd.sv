// Field updates of the commit stage's tenant heads. A head that needs a zero-bit update or an
// exception claim sends it to imc_xlat, the tenants taking turns, and the head is ready once its
// update is accepted or its claim is answered. A head that waits too long for its update holds
// its tenant, and the commit stage then gives back every line of the tenant behind that head.
module imc_hot_commit_upd
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Request table
    input req_info_t [NUM_SLOTS-1:0] i_info,
    input logic      [NUM_SLOTS-1:0] i_valid,

    // Tenant heads
    input  logic           [NUM_TENANTS-1:0]                 i_lane_valid,
    input  commit_meta_t   [NUM_TENANTS-1:0]                 i_lane_head,
    input  logic           [NUM_TENANTS-1:0]                 i_lane_free,
    input  logic           [NUM_TENANTS-1:0]                 i_lane_pop,
    input  logic                                             i_pop_drop,
    input  logic           [NUM_TENANTS-1:0]                 i_head_load,
    input  logic           [NUM_TENANTS-1:0]                 i_rest_valid,
    output logic           [NUM_TENANTS-1:0]                 o_lane_ready,
    output logic           [NUM_TENANTS-1:0]                 o_upd_held,
    output entry_upd_rsp_t [NUM_TENANTS-1:0]                 o_claim_rsp,
    output logic           [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] o_claim_addr,

    // Held tenants
    input  logic [NUM_TENANTS-1:0] i_lines_out,
    output logic [NUM_TENANTS-1:0] o_held,
    output logic [NUM_TENANTS-1:0] o_own_only,

    // Field updates at imc_xlat
    output logic           o_upd_valid,
    input  logic           i_upd_ready,
    output entry_upd_t     o_upd,
    input  logic           i_upd_rsp_valid,
    input  entry_upd_rsp_t i_upd_rsp,

    // Updates outstanding per request, and update errors
    output logic [NUM_SLOTS-1:0] o_upd_quiet,
    output logic [NUM_SLOTS-1:0] o_upd_err,

    output logic o_idle
);

  localparam int OUT_W = 7;

  // Outstanding update responses per request
  logic           [  NUM_SLOTS-1:0][     OUT_W-1:0] upd_out_r;

  // Per-tenant head progress
  logic           [NUM_TENANTS-1:0]                 set_done_r;
  logic           [NUM_TENANTS-1:0]                 clr_done_r;
  logic           [NUM_TENANTS-1:0]                 claim_sent_r;
  logic           [NUM_TENANTS-1:0]                 claim_back_r;
  entry_upd_rsp_t [NUM_TENANTS-1:0]                 claim_rsp_r;
  logic           [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] claim_addr_r;

  // Update arbitration, declared here because a head whose update is accepted in this cycle
  // is applied in the same cycle, as a line that needs no update would be
  logic                                             upd_valid;
  logic           [NUM_TENANTS-1:0]                 upd_grant;
  logic           [   TENANT_W-1:0]                 upd_lane;
  logic                                             upd_go;

  // Update each tenant's head wants, and whether its head can be applied
  logic           [NUM_TENANTS-1:0][    SLOT_W-1:0] lane_slot;
  logic           [NUM_TENANTS-1:0]                 lane_claim;
  logic           [NUM_TENANTS-1:0]                 need_set;
  logic           [NUM_TENANTS-1:0]                 need_clr;
  logic           [NUM_TENANTS-1:0]                 lane_upd_want;
  upd_op_e        [NUM_TENANTS-1:0]                 lane_upd_op;
  logic           [NUM_TENANTS-1:0]                 lane_ready;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      lane_slot[t]     = i_lane_head[t].tag.slot;
      lane_claim[t]    = !i_lane_head[t].exc_hit && !i_lane_head[t].fits;
      need_set[t]      = i_lane_head[t].zero && !i_lane_head[t].zero_bit;
      need_clr[t]      = !i_lane_head[t].zero && !lane_claim[t] && i_lane_head[t].zero_bit;
      lane_upd_want[t] = 1'b0;
      lane_upd_op[t]   = UPD_SET_ZERO;
      if (i_lane_valid[t] && !i_lane_free[t]) begin
        if (i_lane_head[t].zero) begin
          lane_upd_want[t] = need_set[t] && !set_done_r[t];
        end else if (lane_claim[t]) begin
          lane_upd_op[t]   = UPD_CLAIM_EXC;
          lane_upd_want[t] = !claim_sent_r[t] && (upd_out_r[lane_slot[t]] == '0);
        end else begin
          lane_upd_op[t]   = UPD_CLR_ZERO;
          lane_upd_want[t] = need_clr[t] && !clr_done_r[t];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic upd_now;
      upd_now = upd_go && upd_grant[t];
      lane_ready[t] = 1'b0;
      if (i_lane_valid[t]) begin
        if (i_lane_free[t]) begin
          lane_ready[t] = 1'b1;
        end else if (i_lane_head[t].zero) begin
          lane_ready[t] = !need_set[t] || set_done_r[t] || upd_now;
        end else if (lane_claim[t]) begin
          lane_ready[t] = claim_back_r[t];
        end else begin
          lane_ready[t] = !need_clr[t] || clr_done_r[t] || upd_now;
        end
      end
    end
  end

  assign o_lane_ready = lane_ready;

  // A head that is not ready waits for its field update
  assign o_upd_held   = i_lane_valid & ~lane_ready;

  // Held tenants
  // A head that has waited UPD_HOLD_WAIT cycles in a row for its field update holds its tenant.
  // The head can still be applied, but every line of the tenant behind it is dropped, one line
  // per cycle over all tenants and oldest first. The dropped line's store entry is freed, and
  // the line goes back to the sequencer with its commit credit. The hold ends once the head has
  // left and the tenant has no line left in the queue, the pool, the pick register or the
  // encoder. From the start of a hold until one of its heads is applied without having
  // waited, the tenant takes only its own pool entry and commit credit, so repeated holds give
  // back little. A tenant with no write left in the unit has nothing to give back, so it starts
  // again with shared ones.
  localparam int HOLD_WAIT_W = $clog2(UPD_HOLD_WAIT);

  logic [NUM_TENANTS-1:0][HOLD_WAIT_W-1:0] upd_wait_r;
  logic [NUM_TENANTS-1:0]                  hold_r;
  logic [NUM_TENANTS-1:0]                  hold_set;
  logic [NUM_TENANTS-1:0]                  hold_done;
  logic [NUM_TENANTS-1:0]                  head_waited_r;
  logic [NUM_TENANTS-1:0]                  own_only_r;
  logic [NUM_TENANTS-1:0]                  writes_live;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      hold_set[t]  = o_upd_held[t] && !hold_r[t] &&
          (upd_wait_r[t] == HOLD_WAIT_W'(UPD_HOLD_WAIT - 1));
      hold_done[t] = !i_lane_valid[t] && !i_rest_valid[t] && !i_lines_out[t];
    end
    writes_live = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_valid[s] && i_info[s].write) begin
        writes_live[i_info[s].tenant] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_wait_r    <= '0;
      hold_r        <= '0;
      head_waited_r <= '0;
      own_only_r    <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!o_upd_held[t] || hold_r[t] || hold_set[t]) begin
          upd_wait_r[t] <= '0;
        end else begin
          upd_wait_r[t] <= upd_wait_r[t] + 1'b1;
        end
        if (hold_set[t]) begin
          hold_r[t] <= 1'b1;
        end else if (hold_done[t]) begin
          hold_r[t] <= 1'b0;
        end
        if (i_head_load[t]) begin
          head_waited_r[t] <= 1'b0;
        end else if (o_upd_held[t]) begin
          head_waited_r[t] <= 1'b1;
        end
        if (hold_set[t]) begin
          own_only_r[t] <= 1'b1;
        end else if ((i_lane_pop[t] && !i_pop_drop && !head_waited_r[t]) || !writes_live[t]) begin
          own_only_r[t] <= 1'b0;
        end
      end
    end
  end

  assign o_held     = hold_r;
  assign o_own_only = own_only_r;

  // Update request
  // The tenants with an update to send take turns, and a refused update is withdrawn for the
  // next tenant's, because imc_xlat admits each tenant's updates on its own. A tenant whose
  // miss registers are all busy therefore never holds the port.
  logic      [SLOT_W-1:0] upd_slot;
  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t              upd_info;
  /* verilator lint_on UNUSEDSIGNAL */

  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_upd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (lane_upd_want),
      .i_take     (upd_valid),
      .o_valid    (upd_valid),
      .o_grant    (upd_grant),
      .o_grant_idx(upd_lane)
  );

  assign upd_slot = lane_slot[upd_lane];
  assign upd_info = i_info[upd_slot];
  assign upd_go   = upd_valid && i_upd_ready;

  always_comb begin
    o_upd        = '0;
    o_upd.tag    = upd_info.tag;
    o_upd.op     = lane_upd_op[upd_lane];
    o_upd.tenant = upd_info.tenant;
    o_upd.hpn    = upd_info.hpn;
    o_upd.line   = i_lane_head[upd_lane].tag.line;
  end

  assign o_upd_valid = upd_valid;

  // Response owner
  // A tracker tag names one live request at a time, so at most one write slot matches and the
  // match is used as it is, without a priority encoder behind the tag compare.
  logic [  NUM_SLOTS-1:0] rsp_match;
  logic [NUM_TENANTS-1:0] claim_answer;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rsp_match[s] = i_upd_rsp_valid && i_valid[s] && i_info[s].write &&
          i_info[s].tag == i_upd_rsp.tag;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      claim_answer[t] = claim_sent_r[t] && rsp_match[lane_slot[t]] &&
          i_info[lane_slot[t]].tenant == TENANT_W'(t);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_done_r   <= '0;
      clr_done_r   <= '0;
      claim_sent_r <= '0;
      claim_back_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (i_lane_pop[t]) begin
          set_done_r[t]   <= 1'b0;
          clr_done_r[t]   <= 1'b0;
          claim_sent_r[t] <= 1'b0;
          claim_back_r[t] <= 1'b0;
        end else begin
          if (upd_go && upd_grant[t] && lane_upd_op[t] == UPD_SET_ZERO) begin
            set_done_r[t] <= 1'b1;
          end
          if (upd_go && upd_grant[t] && lane_upd_op[t] == UPD_CLR_ZERO) begin
            clr_done_r[t] <= 1'b1;
          end
          if (upd_go && upd_grant[t] && lane_upd_op[t] == UPD_CLAIM_EXC) begin
            claim_sent_r[t] <= 1'b1;
          end
          if (claim_answer[t]) begin
            claim_back_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (claim_answer[t]) begin
        claim_rsp_r[t]  <= i_upd_rsp;
        claim_addr_r[t] <= i_lane_head[t].exc_base + BEAT_PTR_W'(i_upd_rsp.exc_idx);
      end
    end
  end

  assign o_claim_rsp  = claim_rsp_r;
  assign o_claim_addr = claim_addr_r;

  // Outstanding update counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_out_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic u_up;
        logic u_down;
        u_up   = upd_go && (upd_slot == SLOT_W'(s));
        u_down = rsp_match[s];
        // Each count only steps by one, and the late update decision picks the step instead of
        // feeding an adder.
        if (u_up && !u_down) begin
          upd_out_r[s] <= upd_out_r[s] + 1'b1;
        end else if (u_down && !u_up) begin
          upd_out_r[s] <= upd_out_r[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_upd_quiet[s] = (upd_out_r[s] == '0);
    end
  end

  assign o_upd_err = i_upd_rsp.err ? rsp_match : '0;
  assign o_idle    = (upd_out_r == '0) && (hold_r == '0);

  // Assertions
  a_upd_rsp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_rsp_valid |-> $onehot(
      rsp_match
  ) && (rsp_match & ~o_upd_quiet) != '0);
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_check
    a_hold_on_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_set[t] |-> i_lane_valid[t]);
    a_held_head_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r[t] && !i_lane_valid[t] |=> !i_lane_valid[t]);
  end

endmodule
