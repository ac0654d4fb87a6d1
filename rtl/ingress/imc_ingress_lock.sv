// Page lock table. Each request records at acceptance the older trackers it conflicts with
// (same page, overlapping lines, one of them a write) as its row of a 96 x 96 matrix, and a
// column is cleared when its tracker has finished its access. Holds for the migration jobs sit
// beside it and are granted when no request on their page is ACTIVE.
module imc_ingress_lock
  import imc_pkg::*;
  import imc_ingress_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_alloc_valid,
    input logic      [   TRK_W-1:0] i_alloc_idx,
    input trk_info_t                i_alloc_info,
    input trk_info_t [TRACKERS-1:0] i_info,
    input logic      [TRACKERS-1:0] i_lock_live,
    input logic      [TRACKERS-1:0] i_active,
    input logic      [TRACKERS-1:0] i_waiting,
    input logic      [TRACKERS-1:0] i_finish,

    // Served requests still in the port queues
    input logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0]            i_queued,
    input logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0][HPN_W-1:0] i_queued_hpn,

    output logic [TRACKERS-1:0] o_row_clear,
    output logic [TRACKERS-1:0] o_page_held,
    output logic                o_s2_clear,
    output logic                o_s2_held,

    // Holds
    input  logic                     i_hold_req_valid,
    output logic                     o_hold_req_ready,
    input  hold_req_t                i_hold_req,
    output logic      [NUM_JOBS-1:0] o_hold_granted,
    output logic      [NUM_JOBS-1:0] o_hold_waiting,
    input  logic      [NUM_JOBS-1:0] i_hold_release
);

  trk_info_t [TRK_SLOTS-1:0] info_pad;

  assign info_pad[TRACKERS-1:0]         = i_info;
  assign info_pad[TRK_SLOTS-1:TRACKERS] = '0;

  logic [TRACKERS-1:0][TRACKERS-1:0] row_r;
  logic s2_valid_r;
  logic [TRK_W-1:0] s2_idx_r;
  logic [TRACKERS-1:0] s2_match_r;
  logic [TRACKERS-1:0] s1_match;
  logic [TRACKERS-1:0] s2_row;
  logic s1_err;
  logic s1_write;
  logic [HPN_W-1:0] s1_hpn;
  logic [LINE_W-1:0] s1_first;
  logic [LINE_W-1:0] s1_last;
  logic [HPN_W-1:0] s2_hpn;
  logic unused_hold_tenant;
  logic unused_alloc_info;

  logic [NUM_JOBS-1:0] hold_valid_r;
  logic [NUM_JOBS-1:0] hold_granted_r;
  logic [NUM_JOBS-1:0][HPN_W-1:0] hold_hpn_r;
  logic hold0_older_r;
  logic [NUM_JOBS-1:0][TRACKERS-1:0] on_page;
  logic [NUM_JOBS-1:0] active_on_page;
  logic [NUM_JOBS-1:0] queued_on_page;
  logic [NUM_JOBS-1:0] grant;
  logic hold_take;

  assign s1_err = i_alloc_info.err;
  assign s1_write = i_alloc_info.write;
  assign s1_hpn = i_alloc_info.hpn;
  assign s1_first = i_alloc_info.first_line;
  assign s1_last = i_alloc_info.last_line;
  assign s2_hpn = info_pad[s2_idx_r].hpn;

  // Partitions never overlap, so the page number alone names a page
  assign unused_hold_tenant = ^i_hold_req.tenant;
  assign unused_alloc_info  = ^{i_alloc_info.tenant, i_alloc_info.id, i_alloc_info.buf_base,
                                i_alloc_info.buf_start, i_alloc_info.burst};

  // Compare at acceptance with every tracker. The table already holds every older request,
  // including the one in the search stage, because trackers are written when accepted.
  always_comb begin
    for (int k = 0; k < TRACKERS; k++) begin
      s1_match[k] = i_lock_live[k] && !s1_err &&
          (i_info[k].hpn == s1_hpn) && (i_info[k].first_line <= s1_last) &&
          (i_info[k].last_line >= s1_first) && (i_info[k].write || s1_write);
    end
  end

  // Search stage: drop trackers that finished since the compare. The go decision of this stage
  // leaves out completions of the same cycle, which reach the request a cycle later through its
  // written row, so the completion inputs stay off the dispatch register.
  assign s2_row     = s2_match_r & i_lock_live & ~i_finish;
  assign o_s2_clear = ((s2_match_r & i_lock_live) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_idx_r   <= '0;
      s2_match_r <= '0;
    end else begin
      s2_valid_r <= i_alloc_valid;
      s2_idx_r   <= i_alloc_idx;
      s2_match_r <= i_alloc_valid ? s1_match : '0;
    end
  end

  // Conflict matrix
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TRACKERS; k++) begin
        row_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < TRACKERS; k++) begin
        if (s2_valid_r && (s2_idx_r == TRK_W'(k))) begin
          row_r[k] <= s2_row;
        end else begin
          row_r[k] <= row_r[k] & ~i_finish;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < TRACKERS; k++) begin
      o_row_clear[k] = (row_r[k] == '0);
    end
  end

  // Holds. A request still in its port queue has had its handshake, so it counts as waiting too.
  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      for (int k = 0; k < TRACKERS; k++) begin
        on_page[j][k] = hold_valid_r[j] && (i_info[k].hpn == hold_hpn_r[j]);
      end
      queued_on_page[j] = 1'b0;
      for (int port = 0; port < NUM_TENANTS; port++) begin
        for (int slot = 0; slot < PORT_QUEUE_DEPTH; slot++) begin
          if (hold_valid_r[j] && i_queued[port][slot] &&
              (i_queued_hpn[port][slot] == hold_hpn_r[j])) begin
            queued_on_page[j] = 1'b1;
          end
        end
      end
      active_on_page[j] = (on_page[j] & i_active) != '0;
      o_hold_waiting[j] = ((on_page[j] & i_waiting) != '0) || queued_on_page[j];
    end
    o_page_held = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      o_page_held = o_page_held | on_page[j];
    end
    o_s2_held = 1'b0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (hold_valid_r[j] && (hold_hpn_r[j] == s2_hpn)) begin
        o_s2_held = 1'b1;
      end
    end
  end

  // Holds on one page are granted one at a time, oldest first
  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      logic other_first;
      other_first = hold_valid_r[1-j] && (hold_hpn_r[1-j] == hold_hpn_r[j]) &&
          (hold_granted_r[1-j] || ((j == 1) == hold0_older_r));
      grant[j] = hold_valid_r[j] && !hold_granted_r[j] && !active_on_page[j] && !other_first;
    end
  end

  assign o_hold_req_ready = i_rst_n && !hold_valid_r[i_hold_req.job];
  assign hold_take        = i_hold_req_valid && o_hold_req_ready;
  assign o_hold_granted   = hold_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r   <= '0;
      hold_granted_r <= '0;
      hold_hpn_r     <= '0;
      hold0_older_r  <= 1'b0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (i_hold_release[j]) begin
          hold_valid_r[j]   <= 1'b0;
          hold_granted_r[j] <= 1'b0;
        end else if (grant[j]) begin
          hold_granted_r[j] <= 1'b1;
        end
      end
      if (hold_take) begin
        hold_valid_r[i_hold_req.job]   <= 1'b1;
        hold_granted_r[i_hold_req.job] <= 1'b0;
        hold_hpn_r[i_hold_req.job]     <= i_hold_req.hpn;
        hold0_older_r                  <= (i_hold_req.job == JOB_W'(1));
      end
    end
  end

  // Assertions
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_hold_release & ~hold_valid_r) == '0);
  a_no_active_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((hold_granted_r[0] && active_on_page[0]) || (hold_granted_r[1] && active_on_page[1])));
  a_one_grant_per_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(hold_granted_r[0] && hold_granted_r[1] && (hold_hpn_r[0] == hold_hpn_r[1])));
  a_conflict_older_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !s2_match_r[s2_idx_r]);

endmodule
