// Acceptance of host requests into the trackers, one per cycle, round robin over the ports. The
// oldest request of a port is taken only when its tenant has a tracker (one of its own, or a
// shared one within its cap) and, unless it is answered with SLVERR, room for its lines in the
// tenant's buffer. Ports never share a page or an ID chain, so only each port's own order counts.
module imc_ingress_accept
  import imc_pkg::*;
  import imc_ingress_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS,
    parameter int RESERVED = RSVD_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      [NUM_TENANTS-1:0] i_req_valid,
    input  logic      [NUM_TENANTS-1:0] i_req_write,
    output logic      [NUM_TENANTS-1:0] o_req_pop,
    input  req_info_t [NUM_TENANTS-1:0] i_req,

    input logic [NUM_TENANTS-1:0][5:0] i_shared_trk_cap,

    // Trackers in use and trackers freed by the response paths
    input logic [TRACKERS-1:0] i_trk_busy,
    input logic [NUM_TENANTS-1:0] i_trk_free_rd,
    input logic [NUM_TENANTS-1:0] i_trk_free_wr,

    // Buffer lines handed back
    input logic [NUM_TENANTS-1:0]              i_rbuf_release,
    input logic [NUM_TENANTS-1:0][  BUF_W-1:0] i_rbuf_release_base,
    input logic [NUM_TENANTS-1:0][LINES_W-1:0] i_rbuf_release_lines,
    input logic [NUM_TENANTS-1:0]              i_wbuf_release,
    input logic [NUM_TENANTS-1:0][  BUF_W-1:0] i_wbuf_release_base,
    input logic [NUM_TENANTS-1:0][LINES_W-1:0] i_wbuf_release_lines,

    // Accepted request
    output logic                  o_alloc_valid,
    output logic      [TRK_W-1:0] o_alloc_idx,
    output trk_info_t             o_alloc_info,

    // Write bursts for the W paths
    input  logic [NUM_TENANTS-1:0] i_wq_ready,
    output logic [NUM_TENANTS-1:0] o_wq_push,
    output logic [      TRK_W-1:0] o_wq_tag,

    output logic                   o_mark_valid,
    output logic [      HPN_W-1:0] o_mark_hpn,
    output logic [NUM_TENANTS-1:0] o_cnt_host_rd,
    output logic [NUM_TENANTS-1:0] o_cnt_host_wr,
    output logic [NUM_TENANTS-1:0] o_cnt_err_partition,
    output logic [NUM_TENANTS-1:0] o_cnt_err_disabled,
    output logic [NUM_TENANTS-1:0] o_cnt_err_burst
);

  localparam int SHARED = TRACKERS - NUM_TENANTS * RESERVED;
  localparam int SHARED_W = $clog2(SHARED + 1);

  logic [NUM_TENANTS-1:0][CNT_TRK_W-1:0] trk_count_r;
  logic [NUM_TENANTS-1:0][SHARED_W-1:0] shared_used;
  logic [SHARED_W-1:0] shared_total;
  logic [NUM_TENANTS-1:0] trk_ok;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] rbuf_base;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] wbuf_base;
  logic [NUM_TENANTS-1:0][LINES_W-1:0] rbuf_free;
  logic [NUM_TENANTS-1:0][LINES_W-1:0] wbuf_free;
  logic [NUM_TENANTS-1:0] can_take;
  logic arb_valid;
  logic [NUM_TENANTS-1:0] arb_grant;
  logic free_found;
  logic [TRK_W-1:0] free_idx;
  req_info_t req;
  logic [TENANT_W-1:0] tenant;
  logic write;
  logic [BUF_W-1:0] base;
  logic take;

  // Tracker budget per tenant
  always_comb begin
    shared_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (trk_count_r[t] > CNT_TRK_W'(RESERVED)) begin
        shared_used[t] = SHARED_W'(trk_count_r[t] - CNT_TRK_W'(RESERVED));
      end else begin
        shared_used[t] = '0;
      end
      shared_total = shared_total + shared_used[t];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      trk_ok[t] = (trk_count_r[t] < CNT_TRK_W'(RESERVED)) ||
          ((shared_used[t] < SHARED_W'(i_shared_trk_cap[t])) &&
           (shared_total < SHARED_W'(SHARED)));
    end
  end

  // Requests that can be taken now
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic room;
      if (i_req_write[t]) begin
        room = ((i_req[t].err != ERR_NONE) || (i_req[t].lines <= wbuf_free[t])) && i_wq_ready[t];
      end else begin
        room = (i_req[t].err != ERR_NONE) || (i_req[t].lines <= rbuf_free[t]);
      end
      can_take[t] = i_req_valid[t] && trk_ok[t] && room && free_found;
    end
  end

  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (can_take),
      .i_take     (1'b1),
      .o_valid    (arb_valid),
      .o_grant    (arb_grant),
      .o_grant_idx(tenant)
  );

  // First free tracker
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int k = TRACKERS - 1; k >= 0; k--) begin
      if (!i_trk_busy[k]) begin
        free_found = 1'b1;
        free_idx   = TRK_W'(k);
      end
    end
  end

  assign take      = arb_valid;
  assign o_req_pop = arb_valid ? arb_grant : '0;
  assign req       = i_req[tenant];
  assign write     = i_req_write[tenant];
  assign base      = write ? wbuf_base[tenant] : rbuf_base[tenant];

  always_comb begin
    o_alloc_valid           = take;
    o_alloc_idx             = free_idx;
    o_alloc_info            = '0;
    o_alloc_info.tenant     = tenant;
    o_alloc_info.write      = write;
    o_alloc_info.id         = req.id;
    o_alloc_info.err        = (req.err != ERR_NONE);
    o_alloc_info.hpn        = req.hpn;
    o_alloc_info.first_line = req.first_line;
    o_alloc_info.last_line  = req.last_line;
    o_alloc_info.buf_base   = base;
    o_alloc_info.buf_start  = base + req.burst.addr[PAGE_OFFSET_W-1:LINE_W] - req.first_line;
    o_alloc_info.burst      = req.burst;

    o_wq_tag                = free_idx;
    o_wq_push               = '0;
    o_wq_push[tenant]       = take && write;
  end

  // Line reservation rings
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_ring
    logic take_rd;
    logic take_wr;

    assign take_rd = take && !write && (tenant == TENANT_W'(t)) && (req.err == ERR_NONE);
    assign take_wr = take && write && (tenant == TENANT_W'(t)) && (req.err == ERR_NONE);

    imc_ingress_ring u_rbuf_ring (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc        (take_rd),
        .i_alloc_lines  (req.lines),
        .o_base         (rbuf_base[t]),
        .o_free_lines   (rbuf_free[t]),
        .i_release      (i_rbuf_release[t]),
        .i_release_base (i_rbuf_release_base[t]),
        .i_release_lines(i_rbuf_release_lines[t])
    );

    imc_ingress_ring u_wbuf_ring (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc        (take_wr),
        .i_alloc_lines  (req.lines),
        .o_base         (wbuf_base[t]),
        .o_free_lines   (wbuf_free[t]),
        .i_release      (i_wbuf_release[t]),
        .i_release_base (i_wbuf_release_base[t]),
        .i_release_lines(i_wbuf_release_lines[t])
    );
  end

  // Tracker counts, marks and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_count_r         <= '0;
      o_mark_valid        <= 1'b0;
      o_mark_hpn          <= '0;
      o_cnt_host_rd       <= '0;
      o_cnt_host_wr       <= '0;
      o_cnt_err_partition <= '0;
      o_cnt_err_disabled  <= '0;
      o_cnt_err_burst     <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        trk_count_r[t] <= trk_count_r[t] + CNT_TRK_W'(take && (tenant == TENANT_W'(t))) -
            CNT_TRK_W'(i_trk_free_rd[t]) - CNT_TRK_W'(i_trk_free_wr[t]);
      end
      o_mark_valid        <= take && (req.err == ERR_NONE);
      o_mark_hpn          <= req.hpn;
      o_cnt_host_rd       <= '0;
      o_cnt_host_wr       <= '0;
      o_cnt_err_partition <= '0;
      o_cnt_err_disabled  <= '0;
      o_cnt_err_burst     <= '0;
      if (take) begin
        o_cnt_host_rd[tenant]       <= !write;
        o_cnt_host_wr[tenant]       <= write;
        o_cnt_err_partition[tenant] <= (req.err == ERR_PARTITION);
        o_cnt_err_disabled[tenant]  <= (req.err == ERR_DISABLED);
        o_cnt_err_burst[tenant]     <= (req.err == ERR_BURST);
      end
    end
  end

  // Assertions
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_pop));
  a_port_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arb_valid |-> arb_grant[tenant]);
  a_tracker_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !i_trk_busy[free_idx]);
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_count_check
    a_count_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_count_r[t] <= CNT_TRK_W'(RESERVED + SHARED));
  end
  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_total <= SHARED_W'(SHARED));

endmodule
