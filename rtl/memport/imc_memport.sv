// Memory port: the AXI4 master to the DRAM controller. Eleven read and seven write
// requesters share 64 read and 32 write slots, split into reserved classes and a shared
// pool, and the slot index is the AXI ID. One deficit round robin over tenants gates every
// request on both channels, and a background limiter holds back bursts flagged bg beyond
// their share and hands its room round the background paths that cannot get in. Each
// requester path carries one class, so a held background burst never stands in front of a
// foreground one.
module imc_memport
  import imc_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  // Request paths, and the write data streams indexed by mem_src_e
  input  logic       [NUM_MEM_RD_SRC-1:0] i_rd_valid,
  output logic       [NUM_MEM_RD_SRC-1:0] o_rd_ready,
  input  mem_req_t   [NUM_MEM_RD_SRC-1:0] i_rd,
  output logic       [NUM_MEM_RD_SRC-1:0] o_rdata_valid,   // no ready; payload shared
  output mem_rdata_t                      o_rdata,
  input  logic       [NUM_MEM_WR_SRC-1:0] i_wr_valid,      // only when every beat can follow at once
  output logic       [NUM_MEM_WR_SRC-1:0] o_wr_ready,
  input  mem_req_t   [NUM_MEM_WR_SRC-1:0] i_wr,
  input  logic       [   NUM_MEM_SRC-1:0] i_wdata_valid,
  output logic       [   NUM_MEM_SRC-1:0] o_wdata_ready,
  input  mem_wdata_t [   NUM_MEM_SRC-1:0] i_wdata,
  output logic       [NUM_MEM_WR_SRC-1:0] o_b_valid,       // no ready; payload shared
  output mem_bresp_t                      o_b,

  // AXI4 master
  output logic                   o_m_awvalid,
  input  logic                   i_m_awready,
  output logic [MEM_ID_W-1:0]    o_m_awid,
  output logic [DRAM_ADDR_W-1:0] o_m_awaddr,
  output logic [7:0]             o_m_awlen,
  output logic [2:0]             o_m_awsize,
  output logic [1:0]             o_m_awburst,
  output logic [MEM_USER_W-1:0]  o_m_awuser,
  output logic                   o_m_wvalid,
  input  logic                   i_m_wready,
  output logic [DATA_W-1:0]      o_m_wdata,
  output logic [STRB_W-1:0]      o_m_wstrb,
  output logic                   o_m_wlast,
  input  logic                   i_m_bvalid,
  output logic                   o_m_bready,
  input  logic [MEM_ID_W-1:0]    i_m_bid,
  input  logic [1:0]             i_m_bresp,
  output logic                   o_m_arvalid,
  input  logic                   i_m_arready,
  output logic [MEM_ID_W-1:0]    o_m_arid,
  output logic [DRAM_ADDR_W-1:0] o_m_araddr,
  output logic [7:0]             o_m_arlen,
  output logic [2:0]             o_m_arsize,
  output logic [1:0]             o_m_arburst,
  output logic [MEM_USER_W-1:0]  o_m_aruser,
  input  logic                   i_m_rvalid,
  output logic                   o_m_rready,
  input  logic [MEM_ID_W-1:0]    i_m_rid,
  input  logic [DATA_W-1:0]      i_m_rdata,
  input  logic [1:0]             i_m_rresp,
  input  logic                   i_m_rlast,

  // Configuration
  input  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight,
  input  logic [BG_SHARE_W-1:0]                i_bg_share,   // beats per 4,096 cycles

  output logic                   o_idle,
  output logic [NUM_TENANTS-1:0] o_cnt_rd_beats,
  output logic [NUM_TENANTS-1:0] o_cnt_wr_beats
);

  import imc_memport_pkg::*;

  localparam logic [2:0] SIZE_64B = 3'd6;

  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    logic [DRAM_ADDR_W-1:0] addr;
    logic [MEM_LEN_W-1:0]   len;
    mem_user_t              user;
  } addr_beat_t;

  logic [NUM_GROUPS-1:0] rd_group_free;
  logic [NUM_GROUPS-1:0][RD_SLOT_W-1:0] rd_group_slot;
  logic [NUM_RD_SLOTS-1:0] rd_busy;
  logic rd_all_free;
  logic [NUM_GROUPS-1:0] wr_group_free;
  logic [NUM_GROUPS-1:0][WR_SLOT_W-1:0] wr_group_slot;
  logic [NUM_WR_SLOTS-1:0] wr_busy;
  logic wr_all_free;

  logic rd_grant_valid;
  logic [MEM_RD_SRC_W-1:0] rd_grant_src;
  logic [RD_SLOT_W-1:0] rd_grant_slot;
  mem_req_t rd_grant_req;
  logic [NUM_TENANTS-1:0] rd_pending;
  logic [NUM_TENANTS-1:0] rd_issuable;
  logic wr_grant_valid;
  logic [MEM_WR_SRC_W-1:0] wr_grant_src;
  logic [WR_SLOT_W-1:0] wr_grant_slot;
  mem_req_t wr_grant_req;
  logic [NUM_TENANTS-1:0] wr_pending;
  logic [NUM_TENANTS-1:0] wr_issuable;

  logic [NUM_TENANTS-1:0] allow;
  logic [NUM_TENANTS-1:0] borrow;
  logic [TENANT_W-1:0] turn;
  logic [TENANT_W-1:0] rd_borrow_turn;
  logic [TENANT_W-1:0] wr_borrow_turn;
  logic [BG_USED_W-1:0] bg_rd_room;
  logic [BG_USED_W-1:0] bg_wr_room;
  logic [BG_USED_W-1:0] bg_room_all;
  logic claim_valid;
  logic [NUM_MEM_RD_SRC-1:0] rd_claim;
  logic [NUM_MEM_WR_SRC-1:0] wr_claim;

  logic [NUM_TENANTS-1:0] bg_first;
  logic [NUM_TENANTS-1:0][NUM_MEM_RD_SRC-1:0] rd_served;
  logic [NUM_TENANTS-1:0][NUM_MEM_WR_SRC-1:0] wr_served;
  logic [NUM_TENANTS-1:0] fg_hold;
  logic [NUM_TENANTS-1:0] served_hold;
  logic [NUM_TENANTS-1:0] rd_bg_valid;
  logic [NUM_TENANTS-1:0] wr_bg_valid;
  logic [NUM_TENANTS-1:0] rd_unserved_valid;
  logic [NUM_TENANTS-1:0] wr_unserved_valid;
  logic [NUM_TENANTS-1:0] rd_held_ready;
  logic [NUM_TENANTS-1:0] wr_held_ready;
  logic [NUM_TENANTS-1:0] rd_held_unserved;
  logic [NUM_TENANTS-1:0] wr_held_unserved;
  logic [NUM_MEM_RD_SRC-1:0] rd_path_bg;
  logic [NUM_MEM_RD_SRC-1:0] rd_path_wait;
  logic [NUM_MEM_WR_SRC-1:0] wr_path_bg;
  logic [NUM_MEM_WR_SRC-1:0] wr_path_wait;

  logic ar_ready;
  logic aw_ready;
  logic wr_room;
  logic wr_room_order;
  addr_beat_t ar_in;
  addr_beat_t ar_out;
  addr_beat_t aw_in;
  addr_beat_t aw_out;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] ar_count;
  logic [1:0] aw_count;
  // verilator lint_on UNUSEDSIGNAL

  logic rd_release;
  logic [RD_SLOT_W-1:0] rd_release_slot;
  logic rd_beat;
  logic rd_beat_bg;
  logic [TENANT_W-1:0] rd_beat_tenant;
  logic rd_busy_pipe;
  logic wr_release;
  logic [WR_SLOT_W-1:0] wr_release_slot;
  logic wr_beat;
  logic wr_beat_bg;
  logic [TENANT_W-1:0] wr_beat_tenant;
  logic [TENANT_W-1:0] wr_release_tenant;
  logic wr_busy_pipe;

  // Slot pools
  imc_memport_slot_pool #(
      .WRITE(1'b0)
  ) u_rd_pool (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (rd_grant_valid),
    .i_alloc_slot  (rd_grant_slot),
    .i_release     (rd_release),
    .i_release_slot(rd_release_slot),
    .o_group_free  (rd_group_free),
    .o_group_slot  (rd_group_slot),
    .o_busy        (rd_busy),
    .o_all_free    (rd_all_free)
  );

  imc_memport_slot_pool #(
      .WRITE(1'b1)
  ) u_wr_pool (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (wr_grant_valid),
    .i_alloc_slot  (wr_grant_slot),
    .i_release     (wr_release),
    .i_release_slot(wr_release_slot),
    .o_group_free  (wr_group_free),
    .o_group_slot  (wr_group_slot),
    .o_busy        (wr_busy),
    .o_all_free    (wr_all_free)
  );

  // Request selection
  imc_memport_issue #(
      .WRITE  (1'b0),
      .NUM_SRC(NUM_MEM_RD_SRC)
  ) u_rd_issue (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (i_rd_valid),
    .i_req           (i_rd),
    .i_room          (ar_ready),
    .i_group_free    (rd_group_free),
    .i_group_slot    (rd_group_slot),
    .i_bg_room       (bg_rd_room),
    .i_bg_room_all   (bg_room_all),
    .i_claim_valid   (claim_valid),
    .i_claim_mine    (rd_claim),
    .i_allow         (allow),
    .i_borrow        (borrow),
    .i_turn          (turn),
    .i_borrow_turn   (rd_borrow_turn),
    .i_bg_first      (bg_first),
    .i_served        (rd_served),
    .i_fg_hold       (fg_hold),
    .i_served_hold   (served_hold),
    .o_grant         (o_rd_ready),
    .o_grant_valid   (rd_grant_valid),
    .o_grant_src     (rd_grant_src),
    .o_grant_slot    (rd_grant_slot),
    .o_grant_req     (rd_grant_req),
    .o_pending       (rd_pending),
    .o_issuable      (rd_issuable),
    .o_bg_valid      (rd_bg_valid),
    .o_unserved_valid(rd_unserved_valid),
    .o_held_ready    (rd_held_ready),
    .o_held_unserved (rd_held_unserved),
    .o_path_bg       (rd_path_bg),
    .o_path_wait     (rd_path_wait)
  );

  assign wr_room = aw_ready && wr_room_order;

  imc_memport_issue #(
      .WRITE  (1'b1),
      .NUM_SRC(NUM_MEM_WR_SRC)
  ) u_wr_issue (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (i_wr_valid),
    .i_req           (i_wr),
    .i_room          (wr_room),
    .i_group_free    (wr_group_free),
    .i_group_slot    (wr_group_slot),
    .i_bg_room       (bg_wr_room),
    .i_bg_room_all   (bg_room_all),
    .i_claim_valid   (claim_valid),
    .i_claim_mine    (wr_claim),
    .i_allow         (allow),
    .i_borrow        (borrow),
    .i_turn          (turn),
    .i_borrow_turn   (wr_borrow_turn),
    .i_bg_first      (bg_first),
    .i_served        (wr_served),
    .i_fg_hold       (fg_hold),
    .i_served_hold   (served_hold),
    .o_grant         (o_wr_ready),
    .o_grant_valid   (wr_grant_valid),
    .o_grant_src     (wr_grant_src),
    .o_grant_slot    (wr_grant_slot),
    .o_grant_req     (wr_grant_req),
    .o_pending       (wr_pending),
    .o_issuable      (wr_issuable),
    .o_bg_valid      (wr_bg_valid),
    .o_unserved_valid(wr_unserved_valid),
    .o_held_ready    (wr_held_ready),
    .o_held_unserved (wr_held_unserved),
    .o_path_bg       (wr_path_bg),
    .o_path_wait     (wr_path_wait)
  );

  // Background turn across the channels
  // Both come from the held copies in flops, so neither channel's choice waits for the other
  // channel's request inputs.
  assign fg_hold = bg_first & (rd_held_ready | wr_held_ready);
  assign served_hold = rd_held_unserved | wr_held_unserved;

  // Tenant arbitration
  imc_memport_drr u_drr (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_weight   (i_weight),
    .i_pending  (rd_pending | wr_pending),
    .i_issuable (rd_issuable | wr_issuable),
    .i_rd_charge(rd_grant_valid),
    .i_rd_tenant(rd_grant_req.tenant),
    .i_rd_beats (BEATS_W'(rd_grant_req.len) + 1'b1),
    .i_wr_charge(wr_grant_valid),
    .i_wr_tenant(wr_grant_req.tenant),
    .i_wr_beats (BEATS_W'(wr_grant_req.len) + 1'b1),
    .i_rd_done  (rd_beat && o_rdata.last),
    .i_rd_done_tenant(rd_beat_tenant),
    .i_wr_done  (wr_release),
    .i_wr_done_tenant(wr_release_tenant),
    .i_rd_src   (rd_grant_src),
    .i_rd_bg    (rd_grant_req.bg),
    .i_wr_src   (wr_grant_src),
    .i_wr_bg    (wr_grant_req.bg),
    .i_bg_valid (rd_bg_valid | wr_bg_valid),
    .i_unserved_valid(rd_unserved_valid | wr_unserved_valid),
    .o_allow    (allow),
    .o_borrow   (borrow),
    .o_turn     (turn),
    .o_rd_borrow_turn(rd_borrow_turn),
    .o_wr_borrow_turn(wr_borrow_turn),
    .o_bg_first (bg_first),
    .o_rd_served(rd_served),
    .o_wr_served(wr_served)
  );

  // Background limiter
  imc_memport_limiter u_limiter (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bg_share      (i_bg_share),
    .i_rd_admit      (rd_grant_valid && rd_grant_req.bg),
    .i_rd_admit_beats(BEATS_W'(rd_grant_req.len) + 1'b1),
    .i_rd_admit_src  (rd_grant_src),
    .i_wr_admit      (wr_grant_valid && wr_grant_req.bg),
    .i_wr_admit_beats(BEATS_W'(wr_grant_req.len) + 1'b1),
    .i_wr_admit_src  (wr_grant_src),
    .i_rd_beat       (rd_beat && rd_beat_bg),
    .i_wr_beat       (wr_beat && wr_beat_bg),
    .i_path_bg       ({wr_path_bg, rd_path_bg}),
    .i_path_wait     ({wr_path_wait, rd_path_wait}),
    .o_rd_room       (bg_rd_room),
    .o_wr_room       (bg_wr_room),
    .o_room_all      (bg_room_all),
    .o_claim_valid   (claim_valid),
    .o_rd_claim      (rd_claim),
    .o_wr_claim      (wr_claim)
  );

  // AR queue
  assign ar_in = '{
          id: MEM_ID_W'(rd_grant_slot),
          addr: rd_grant_req.addr,
          len: rd_grant_req.len,
          user: '{mclass: rd_grant_req.mclass, bg: rd_grant_req.bg, tenant: rd_grant_req.tenant}
      };

  imc_fifo #(
      .WIDTH($bits(addr_beat_t)),
      .DEPTH(2)
  ) u_ar (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rd_grant_valid),
    .o_ready(ar_ready),
    .i_data (ar_in),
    .o_valid(o_m_arvalid),
    .i_ready(i_m_arready),
    .o_data (ar_out),
    .o_count(ar_count)
  );

  assign o_m_arid    = ar_out.id;
  assign o_m_araddr  = ar_out.addr;
  assign o_m_arlen   = ar_out.len;
  assign o_m_arsize  = SIZE_64B;
  assign o_m_arburst = BURST_INCR;
  assign o_m_aruser  = ar_out.user;

  // AW queue
  assign aw_in = '{
      id: MEM_ID_W'(wr_grant_slot),
      addr: wr_grant_req.addr,
      len: wr_grant_req.len,
      user: '{mclass: wr_grant_req.mclass, bg: wr_grant_req.bg, tenant: wr_grant_req.tenant}
  };

  imc_fifo #(
      .WIDTH($bits(addr_beat_t)),
      .DEPTH(2)
  ) u_aw (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(wr_grant_valid),
    .o_ready(aw_ready),
    .i_data (aw_in),
    .o_valid(o_m_awvalid),
    .i_ready(i_m_awready),
    .o_data (aw_out),
    .o_count(aw_count)
  );

  assign o_m_awid    = aw_out.id;
  assign o_m_awaddr  = aw_out.addr;
  assign o_m_awlen   = aw_out.len;
  assign o_m_awsize  = SIZE_64B;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awuser  = aw_out.user;

  // Read data routing
  imc_memport_rd_route u_rd_route (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (rd_grant_valid),
    .i_alloc_slot  (rd_grant_slot),
    .i_alloc_src   (rd_grant_src),
    .i_alloc_req   (rd_grant_req),
    .i_busy        (rd_busy),
    .i_m_rvalid    (i_m_rvalid),
    .o_m_rready    (o_m_rready),
    .i_m_rid       (i_m_rid),
    .i_m_rdata     (i_m_rdata),
    .i_m_rresp     (i_m_rresp),
    .i_m_rlast     (i_m_rlast),
    .o_rdata_valid (o_rdata_valid),
    .o_rdata       (o_rdata),
    .o_release     (rd_release),
    .o_release_slot(rd_release_slot),
    .o_beat        (rd_beat),
    .o_beat_bg     (rd_beat_bg),
    .o_beat_tenant (rd_beat_tenant),
    .o_busy        (rd_busy_pipe)
  );

  // Write data and responses
  imc_memport_wr_path u_wr_path (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (wr_grant_valid),
    .i_alloc_slot  (wr_grant_slot),
    .i_alloc_src   (wr_grant_src),
    .i_alloc_req   (wr_grant_req),
    .o_room        (wr_room_order),
    .i_busy        (wr_busy),
    .i_wdata_valid (i_wdata_valid),
    .o_wdata_ready (o_wdata_ready),
    .i_wdata       (i_wdata),
    .o_m_wvalid    (o_m_wvalid),
    .i_m_wready    (i_m_wready),
    .o_m_wdata     (o_m_wdata),
    .o_m_wstrb     (o_m_wstrb),
    .o_m_wlast     (o_m_wlast),
    .i_m_bvalid    (i_m_bvalid),
    .o_m_bready    (o_m_bready),
    .i_m_bid       (i_m_bid),
    .i_m_bresp     (i_m_bresp),
    .o_b_valid     (o_b_valid),
    .o_b           (o_b),
    .o_release     (wr_release),
    .o_release_slot(wr_release_slot),
    .o_release_tenant(wr_release_tenant),
    .o_beat        (wr_beat),
    .o_beat_bg     (wr_beat_bg),
    .o_beat_tenant (wr_beat_tenant),
    .o_busy        (wr_busy_pipe)
  );

  // Counters and idle
  always_comb begin
    o_cnt_rd_beats = '0;
    o_cnt_wr_beats = '0;
    if (rd_beat) begin
      o_cnt_rd_beats[rd_beat_tenant] = 1'b1;
    end
    if (wr_beat) begin
      o_cnt_wr_beats[wr_beat_tenant] = 1'b1;
    end
  end

  assign o_idle = rd_all_free && wr_all_free && !rd_busy_pipe && !wr_busy_pipe &&
      !o_m_arvalid && !o_m_awvalid;

  // Assertions
  for (genvar src = 0; src < NUM_MEM_RD_SRC; src++) begin : g_assert_rd
    a_rd_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[src] |-> i_rd[src].len < MEM_LEN_W'(MEM_BURST_MAX));
    a_rd_bg_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[src] && i_rd[src].bg |-> i_rd[src].len < MEM_LEN_W'(BG_BURST_MAX));
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[src] && !o_rd_ready[src] |=> i_rd_valid[src] && $stable(
        i_rd[src]
    ));
  end

  for (genvar src = 0; src < NUM_MEM_WR_SRC; src++) begin : g_assert_wr
    a_wr_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[src] |-> i_wr[src].len < MEM_LEN_W'(MEM_BURST_MAX));
    a_wr_bg_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[src] && i_wr[src].bg |-> i_wr[src].len < MEM_LEN_W'(BG_BURST_MAX));
    a_wr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[src] && !o_wr_ready[src] |=> i_wr_valid[src] && $stable(
        i_wr[src]
    ));
  end

  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));
  a_wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_ready));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      ar_out
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      aw_out
  ));

endmodule
