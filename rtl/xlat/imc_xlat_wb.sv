// Write-back buffer and write channel of the translation cache. Dirty entries wait here for a
// one-beat write with 32 strobes, and their HPN stays visible to the miss registers until the
// write has its B. Initialization writes of zeros to the tenant partitions share the channel.
module imc_xlat_wb
  import imc_pkg::*;
  import imc_xlat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [DRAM_ADDR_W-1:12]            i_map_base,
    input logic [ NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [ NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    // Search and allocation in the lookup stage
    input  logic [HPN_W-1:0] i_look_hpn,
    output logic             o_look_match,
    output logic [ WB_W-1:0] o_look_idx,
    output logic             o_full,
    input  logic             i_alloc,
    input  logic [HPN_W-1:0] i_alloc_hpn,
    output logic [ WB_W-1:0] o_alloc_idx,

    // Entry data from the data stage
    input logic              i_data,
    input logic   [WB_W-1:0] i_data_idx,
    input entry_t            i_data_entry,

    // Table initialization
    input  logic i_init_start,
    output logic o_init_busy,

    // Memory writes
    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_mem_b_valid,
    input  mem_bresp_t i_mem_b,

    output logic            o_wb_free,
    output logic [WB_W-1:0] o_wb_free_idx,
    output logic            o_write_err,
    output logic            o_empty
);

  typedef enum logic [1:0] {
    E_FREE  = 2'd0,
    E_DATA  = 2'd1,
    E_READY = 2'd2,
    E_SENT  = 2'd3
  } wb_state_e;

  typedef struct packed {
    logic init;
    logic [WB_W-1:0] idx;
    logic [TENANT_W-1:0] tenant;
    logic [BEAT_W-1:0] beat;
    logic [MEM_LEN_W-1:0] len;
  } wq_entry_t;

  localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int OUT_W = 16;

  wb_state_e state_r[NUM_WB];
  logic [HPN_W-1:0] hpn_r[NUM_WB];
  entry_t data_r[NUM_WB];

  logic wr_valid_r;
  mem_req_t wr_r;
  wq_entry_t wr_info_r;
  logic wr_load;
  logic wr_take;
  mem_req_t wr_nxt;
  wq_entry_t wr_info_nxt;

  logic wq_valid;
  wq_entry_t wq_head;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic wq_pop;
  logic [MEM_LEN_W-1:0] beat_cnt_r;
  // verilator lint_off UNUSEDSIGNAL
  // Room in the queue is checked before a request is loaded, so its ready is always high.
  logic wq_ready;
  // verilator lint_on UNUSEDSIGNAL

  logic [OUT_W-1:0] outstanding_r;

  logic init_gen_r;
  logic [TENANT_W-1:0] init_tenant_r;
  logic [BEAT_W:0] init_beat_r;
  logic [NUM_TENANTS-1:0][BEAT_W:0] init_end_r;
  logic [NUM_TENANTS-1:0] init_empty_r;
  logic [BEAT_W:0] init_end;
  logic [BEAT_W:0] init_end_sel_r;
  logic init_range_done;
  logic [BEAT_W:0] init_left;
  logic [4:0] init_to_boundary;
  logic [4:0] init_beats;

  logic ready_found;
  logic [WB_W-1:0] ready_idx;
  logic b_wb;
  logic [WB_W-1:0] b_idx;

  // B of a write-back frees its entry this cycle, so the search already ignores it
  assign b_wb  = i_mem_b_valid && !i_mem_b.ctx[CTX_INIT_BIT];
  assign b_idx = i_mem_b.ctx[WB_W-1:0];

  // Search
  always_comb begin
    o_look_match = 1'b0;
    o_look_idx   = '0;
    o_full       = 1'b1;
    o_alloc_idx  = '0;
    for (int idx = NUM_WB - 1; idx >= 0; idx--) begin
      if (state_r[idx] != E_FREE && hpn_r[idx] == i_look_hpn && !(b_wb && b_idx == WB_W'(idx))) begin
        o_look_match = 1'b1;
        o_look_idx   = WB_W'(idx);
      end
      if (state_r[idx] == E_FREE) begin
        o_full      = 1'b0;
        o_alloc_idx = WB_W'(idx);
      end
    end
  end

  // Entries
  always_comb begin
    ready_found = 1'b0;
    ready_idx   = '0;
    for (int idx = NUM_WB - 1; idx >= 0; idx--) begin
      if (state_r[idx] == E_READY) begin
        ready_found = 1'b1;
        ready_idx   = WB_W'(idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int idx = 0; idx < NUM_WB; idx++) begin
        state_r[idx] <= E_FREE;
      end
    end else begin
      for (int idx = 0; idx < NUM_WB; idx++) begin
        if (i_alloc && o_alloc_idx == WB_W'(idx)) begin
          state_r[idx] <= E_DATA;
        end else if (i_data && i_data_idx == WB_W'(idx)) begin
          state_r[idx] <= E_READY;
        end else if (wr_load && !init_gen_r && ready_idx == WB_W'(idx)) begin
          state_r[idx] <= E_SENT;
        end else if (b_wb && b_idx == WB_W'(idx)) begin
          state_r[idx] <= E_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      hpn_r[o_alloc_idx] <= i_alloc_hpn;
    end
    if (i_data) begin
      data_r[i_data_idx] <= i_data_entry;
    end
  end

  assign o_wb_free = b_wb;
  assign o_wb_free_idx = b_idx;

  // End beat and empty flag of every partition
  // They are registered so that the burst sizing below starts from flops. The bounds change
  // only between initializations, long before the first burst is sized.
  always_ff @(posedge i_clk) begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      init_end_r[tenant]   <= (BEAT_W + 1)'(({1'b0, i_part_limit[tenant]} + 1'b1) >> 1);
      init_empty_r[tenant] <= (i_part_limit[tenant] <= i_part_base[tenant]);
    end
  end

  // End of the partition being initialized
  // A copy is selected when a partition starts, so the burst sizing starts from one flop
  // instead of a mux over the tenants.
  always_ff @(posedge i_clk) begin
    if (!init_gen_r || i_init_start) begin
      init_end_sel_r <= init_end_r[0];
    end else if (init_range_done && init_tenant_r != TENANT_W'(NUM_TENANTS - 1)) begin
      init_end_sel_r <= init_end_r[init_tenant_r+1'b1];
    end
  end

  // Initialization bursts stay inside one 1 KB block of the table, so never cross 4 KB. The beat
  // counter has the end beat's width, because a partition ending at HPN 0xFFFFFF ends at beat
  // 0x800000.
  assign init_end = init_end_sel_r;
  assign init_range_done = init_empty_r[init_tenant_r] || (init_beat_r >= init_end);
  assign init_left = init_end - init_beat_r;
  assign init_to_boundary = 5'(BURST_BEATS) - {1'b0, init_beat_r[3:0]};
  assign init_beats       = (init_left < (BEAT_W + 1)'(init_to_boundary)) ? 5'(init_left) :
      init_to_boundary;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_gen_r    <= 1'b0;
      init_tenant_r <= '0;
      init_beat_r   <= '0;
    end else if (i_init_start) begin
      init_gen_r    <= 1'b1;
      init_tenant_r <= '0;
      init_beat_r   <= {1'b0, i_part_base[0][HPN_W-1:1]};
    end else if (init_gen_r && init_range_done) begin
      if (init_tenant_r == TENANT_W'(NUM_TENANTS - 1)) begin
        init_gen_r <= 1'b0;
      end else begin
        init_tenant_r <= init_tenant_r + 1'b1;
        init_beat_r   <= {1'b0, i_part_base[init_tenant_r+1'b1][HPN_W-1:1]};
      end
    end else if (wr_load && init_gen_r) begin
      init_beat_r <= init_beat_r + (BEAT_W + 1)'(init_beats);
    end
  end

  // Write request register, loaded only with room for its beats in the data queue
  always_comb begin
    wr_nxt        = '0;
    wr_nxt.mclass = CLASS_META;
    wr_nxt.bg     = 1'b0;
    wr_info_nxt   = '0;
    if (init_gen_r) begin
      wr_nxt.addr        = {i_map_base, 12'd0} + DRAM_ADDR_W'({init_beat_r, 6'd0});
      wr_nxt.len         = MEM_LEN_W'(init_beats - 1'b1);
      wr_nxt.tenant      = init_tenant_r;
      wr_nxt.ctx         = MEM_CTX_W'(1) << CTX_INIT_BIT;
      wr_info_nxt.init   = 1'b1;
      wr_info_nxt.tenant = init_tenant_r;
      wr_info_nxt.beat   = init_beat_r[BEAT_W-1:0];
      wr_info_nxt.len    = wr_nxt.len;
    end else begin
      wr_nxt.addr     = {i_map_base, 12'd0} + DRAM_ADDR_W'({hpn_r[ready_idx][HPN_W-1:1], 6'd0});
      wr_nxt.tenant   = data_r[ready_idx].owner;
      wr_nxt.ctx      = MEM_CTX_W'(ready_idx);
      wr_info_nxt.idx = ready_idx;
    end
  end

  assign wr_take = wr_valid_r && i_mem_wr_ready;
  assign wr_load = (init_gen_r ? !init_range_done : ready_found) && (!wr_valid_r || wr_take) &&
      (int'(wq_count) + 1 < WQ_DEPTH) && !i_init_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (wr_load) begin
      wr_valid_r <= 1'b1;
    end else if (wr_take) begin
      wr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_r      <= wr_nxt;
      wr_info_r <= wr_info_nxt;
    end
  end

  assign o_mem_wr_valid = wr_valid_r;
  assign o_mem_wr       = wr_r;

  // Beats of the granted writes, in grant order
  imc_fifo #(
      .WIDTH($bits(wq_entry_t)),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_take),
      .o_ready(wq_ready),
      .i_data (wr_info_r),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  always_comb begin
    logic [BEAT_W-1:0] beat;
    logic [HPN_W:0] even_hpn;
    logic [HPN_W:0] base;
    logic [HPN_W:0] limit;

    beat        = wq_head.beat + BEAT_W'(beat_cnt_r);
    even_hpn    = {1'b0, beat, 1'b0};
    base        = {1'b0, i_part_base[wq_head.tenant]};
    limit       = {1'b0, i_part_limit[wq_head.tenant]};

    o_mem_wdata = '0;
    if (wq_head.init) begin
      o_mem_wdata.last = (beat_cnt_r == wq_head.len);
      o_mem_wdata.strb[STRB_W/2-1:0] = {(STRB_W / 2) {even_hpn >= base && even_hpn < limit}};
      o_mem_wdata.strb[STRB_W-1:STRB_W/2] =
          {(STRB_W / 2) {even_hpn + 1'b1 >= base && even_hpn + 1'b1 < limit}};
    end else begin
      o_mem_wdata.last = 1'b1;
      if (hpn_r[wq_head.idx][0]) begin
        o_mem_wdata.data[DATA_W-1:ENTRY_W]  = data_r[wq_head.idx];
        o_mem_wdata.strb[STRB_W-1:STRB_W/2] = '1;
      end else begin
        o_mem_wdata.data[ENTRY_W-1:0]  = data_r[wq_head.idx];
        o_mem_wdata.strb[STRB_W/2-1:0] = '1;
      end
    end
  end

  assign o_mem_wdata_valid = wq_valid;
  assign wq_pop            = wq_valid && i_mem_wdata_ready && o_mem_wdata.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_cnt_r <= '0;
    end else if (wq_valid && i_mem_wdata_ready) begin
      beat_cnt_r <= o_mem_wdata.last ? '0 : beat_cnt_r + 1'b1;
    end
  end

  // Writes in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(wr_take) - OUT_W'(i_mem_b_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_err <= 1'b0;
    end else begin
      o_write_err <= i_mem_b_valid && (i_mem_b.resp == RESP_SLVERR || i_mem_b.resp == RESP_DECERR);
    end
  end

  always_comb begin
    o_empty = !wr_valid_r && !wq_valid && outstanding_r == '0;
    for (int idx = 0; idx < NUM_WB; idx++) begin
      if (state_r[idx] != E_FREE) begin
        o_empty = 1'b0;
      end
    end
  end

  assign o_init_busy = init_gen_r || wr_valid_r || wq_valid || outstanding_r != '0;

  // Assertions
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wr_valid && !i_mem_wr_ready |=> o_mem_wr_valid && $stable(
      o_mem_wr
  ));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_b_valid |-> outstanding_r != '0);
  a_b_wb_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_wb |-> state_r[b_idx] == E_SENT);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_full);
  a_init_beat_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_gen_r && wr_load |=> init_beat_r > $past(
      init_beat_r
  ));
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_data |-> state_r[i_data_idx] == E_DATA);

endmodule
