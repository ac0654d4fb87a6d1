// R and B channels of one host port. A read burst starts once its data is in the read buffer and
// it heads its ID chain, and its beats then go out back to back from the buffer. A channel takes
// its round-robin pick of the ready trackers first, then the successor of the burst or B it has
// just finished, then the request that the hot path completes in this cycle. The tracker is
// freed from a register a cycle after its last beat is read or its B is loaded.
module imc_ingress_rsp
  import imc_pkg::*;
  import imc_ingress_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input trk_info_t [TRACKERS-1:0] i_info,
    input axi_resp_e [TRACKERS-1:0] i_resp,
    input logic      [TRACKERS-1:0] i_rd_ready,
    input logic      [TRACKERS-1:0] i_wr_ready,

    // Request completed by the hot path in this cycle
    input logic                  i_fast_rd,
    input logic                  i_fast_wr,
    input logic      [TRK_W-1:0] i_fast_tag,
    input axi_resp_e             i_fast_resp,
    input trk_info_t             i_fast_info,
    input logic                  i_fast_succ_valid,
    input logic      [TRK_W-1:0] i_fast_succ,

    // Finished trackers and same-ID links, for the successor of a burst that ends
    input logic [TRACKERS-1:0]            i_rd_done,
    input logic [TRACKERS-1:0]            i_wr_done,
    input logic [TRACKERS-1:0]            i_succ_valid,
    input logic [TRACKERS-1:0][TRK_W-1:0] i_succ,

    // Read buffer of this tenant
    output logic              o_rbuf_rd_en,
    output logic [ BUF_W-1:0] o_rbuf_rd_idx,
    input  logic [DATA_W-1:0] i_rbuf_rd_data,

    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,
    output logic [HOST_ID_W-1:0] o_s_rid,
    output logic [   DATA_W-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rlast,
    output logic                 o_s_bvalid,
    input  logic                 i_s_bready,
    output logic [HOST_ID_W-1:0] o_s_bid,
    output logic [          1:0] o_s_bresp,

    // Trackers freed and buffer lines handed back
    output logic               o_free_rd,
    output logic [  TRK_W-1:0] o_free_rd_tag,
    output logic               o_free_wr,
    output logic [  TRK_W-1:0] o_free_wr_tag,
    output logic               o_rbuf_release,
    output logic [  BUF_W-1:0] o_rbuf_release_base,
    output logic [LINES_W-1:0] o_rbuf_release_lines,
    output logic               o_wbuf_release,
    output logic [  BUF_W-1:0] o_wbuf_release_base,
    output logic [LINES_W-1:0] o_wbuf_release_lines
);

  trk_info_t [TRK_SLOTS-1:0] info_pad;
  axi_resp_e [TRK_SLOTS-1:0] resp_pad;
  logic [TRK_SLOTS-1:0] rd_done_pad;
  logic [TRK_SLOTS-1:0] wr_done_pad;
  logic [TRK_SLOTS-1:0] succ_valid_pad;
  logic [TRK_SLOTS-1:0][TRK_W-1:0] succ_pad;

  assign info_pad[TRACKERS-1:0]               = i_info;
  assign info_pad[TRK_SLOTS-1:TRACKERS]       = '0;
  assign resp_pad[TRACKERS-1:0]               = i_resp;
  assign resp_pad[TRK_SLOTS-1:TRACKERS]       = {(TRK_SLOTS - TRACKERS) {RESP_OKAY}};
  assign rd_done_pad[TRACKERS-1:0]            = i_rd_done;
  assign rd_done_pad[TRK_SLOTS-1:TRACKERS]    = '0;
  assign wr_done_pad[TRACKERS-1:0]            = i_wr_done;
  assign wr_done_pad[TRK_SLOTS-1:TRACKERS]    = '0;
  assign succ_valid_pad[TRACKERS-1:0]         = i_succ_valid;
  assign succ_valid_pad[TRK_SLOTS-1:TRACKERS] = '0;
  assign succ_pad[TRACKERS-1:0]               = i_succ;
  assign succ_pad[TRK_SLOTS-1:TRACKERS]       = '0;

  // Burst in progress, holding the beat that was read last
  logic active_r;
  logic [TRK_W-1:0] tag_r;
  logic [7:0] beat_r;
  logic [PAGE_OFFSET_W-1:0] addr_r;
  logic [BUF_W-1:0] idx_r;
  logic [2:0] size_r;
  logic [7:0] len_r;
  logic wrap_r;
  logic [HOST_ID_W-1:0] id_r;
  logic err_r;
  axi_resp_e resp_r;
  logic [BUF_W-1:0] base_r;
  logic [LINE_W-1:0] first_line_r;
  logic [LINE_W-1:0] last_line_r;

  // Next beat of the burst
  logic [7:0] beat_next;
  logic [PAGE_OFFSET_W-1:0] addr_next;
  logic [BUF_W-1:0] idx_next;
  logic last_next;

  // New burst, from the pick or from the completion
  logic rd_found;
  logic [TRK_W-1:0] rd_pick;
  logic rd_take;
  logic chain_valid_r;
  logic [TRK_W-1:0] chain_tag_r;
  logic chain_ok;
  logic use_table;
  logic [TRK_W-1:0] table_tag;
  logic start_succ_valid;
  logic [TRK_W-1:0] start_succ;
  logic [TRK_W-1:0] start_tag;
  trk_info_t start_info;
  axi_resp_e start_resp;
  logic start_last;
  logic r_room;
  logic start;
  logic step;

  // Output register of R
  logic rvalid_r;
  logic [HOST_ID_W-1:0] rid_r;
  axi_resp_e rresp_r;
  logic rlast_r;
  logic rerr_r;

  // B output register
  logic wr_found;
  logic [TRK_W-1:0] wr_pick;
  logic wr_take;
  logic wchain_valid_r;
  logic [TRK_W-1:0] wchain_tag_r;
  logic wchain_ok;
  logic use_wtable;
  logic [TRK_W-1:0] wtable_tag;
  logic [TRK_W-1:0] wr_tag;
  trk_info_t wr_info;
  axi_resp_e wr_resp;
  logic wr_succ_valid;
  logic [TRK_W-1:0] wr_succ;
  logic b_any;
  logic bvalid_r;
  logic [HOST_ID_W-1:0] bid_r;
  axi_resp_e bresp_r;
  logic b_room;
  logic b_load;

  // Frees and releases
  logic free_rd_r;
  logic [TRK_W-1:0] free_rd_tag_r;
  logic rbuf_release_r;
  logic [BUF_W-1:0] rbuf_release_base_r;
  logic [LINE_W-1:0] rbuf_release_first_r;
  logic [LINE_W-1:0] rbuf_release_last_r;
  logic free_wr_r;
  logic [TRK_W-1:0] free_wr_tag_r;
  logic wbuf_release_r;
  logic [BUF_W-1:0] wbuf_release_base_r;
  logic [LINE_W-1:0] wbuf_release_first_r;
  logic [LINE_W-1:0] wbuf_release_last_r;
  logic unused_info;

  // Ready trackers of each direction, round robin
  imc_ingress_pick #(
      .N(TRACKERS)
  ) u_rd_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_rd_ready),
      .i_take (start && rd_take),
      .o_valid(rd_found),
      .o_idx  (rd_pick)
  );

  imc_ingress_pick #(
      .N(TRACKERS)
  ) u_wr_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_wr_ready),
      .i_take (b_load),
      .o_valid(wr_found),
      .o_idx  (wr_pick)
  );

  // A tracker freed last cycle is still ready in this one, so a pick of it is dropped
  assign rd_take = rd_found && !(free_rd_r && (rd_pick == free_rd_tag_r));
  assign wr_take = wr_found && !(free_wr_r && (wr_pick == free_wr_tag_r));

  // The successor of a burst that ended last cycle may start now if it is DONE, although its wait
  // is only cleared at the end of this cycle. Its predecessor has sent every beat, so per-ID
  // order holds, and same-ID bursts keep leaving back to back.
  assign chain_ok = chain_valid_r && rd_done_pad[chain_tag_r];
  assign wchain_ok = wchain_valid_r && wr_done_pad[wchain_tag_r];

  // Start of a burst, from the pick, else the successor, else the completion of this cycle
  assign use_table = rd_take || chain_ok;
  assign table_tag = rd_take ? rd_pick : chain_tag_r;
  assign start_tag = use_table ? table_tag : i_fast_tag;
  assign start_info = use_table ? info_pad[table_tag] : i_fast_info;
  assign start_resp = use_table ? resp_pad[table_tag] : i_fast_resp;
  assign start_succ_valid = use_table ? succ_valid_pad[table_tag] : i_fast_succ_valid;
  assign start_succ = use_table ? succ_pad[table_tag] : i_fast_succ;
  assign start_last = (start_info.burst.len == '0);
  assign r_room = !rvalid_r || i_s_rready;
  assign start = !active_r && r_room && (use_table || i_fast_rd);

  // Later beats come from the burst registers alone, so the pick never reaches the address
  // arithmetic
  always_comb begin
    logic [LINE_W-1:0] line_step;
    beat_next = beat_r + 1'b1;
    addr_next = next_beat_addr(size_r, len_r, wrap_r, addr_r);
    line_step = addr_next[PAGE_OFFSET_W-1:LINE_W] - addr_r[PAGE_OFFSET_W-1:LINE_W];
    idx_next  = idx_r + line_step;
    last_next = (beat_next == len_r);
  end

  assign step = active_r && r_room;

  assign o_rbuf_rd_idx = active_r ? idx_next : start_info.buf_start;
  assign o_rbuf_rd_en = active_r ? (step && !err_r) : (start && !start_info.err);

  // Tenant, direction and page of the burst are known from the selection
  assign unused_info = ^{start_info.tenant, start_info.write, start_info.hpn,
                         wr_info.tenant, wr_info.write, wr_info.hpn,
                         wr_info.buf_start, wr_info.burst};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      tag_r        <= '0;
      beat_r       <= '0;
      addr_r       <= '0;
      idx_r        <= '0;
      size_r       <= '0;
      len_r        <= '0;
      wrap_r       <= 1'b0;
      id_r         <= '0;
      err_r        <= 1'b0;
      resp_r       <= RESP_OKAY;
      base_r       <= '0;
      first_line_r <= '0;
      last_line_r  <= '0;
    end else if (start) begin
      active_r     <= !start_last;
      tag_r        <= start_tag;
      beat_r       <= '0;
      addr_r       <= start_info.burst.addr;
      idx_r        <= start_info.buf_start;
      size_r       <= start_info.burst.size;
      len_r        <= start_info.burst.len;
      wrap_r       <= start_info.burst.wrap;
      id_r         <= start_info.id;
      err_r        <= start_info.err;
      resp_r       <= start_resp;
      base_r       <= start_info.buf_base;
      first_line_r <= start_info.first_line;
      last_line_r  <= start_info.last_line;
    end else if (step) begin
      active_r <= !last_next;
      beat_r   <= beat_next;
      addr_r   <= addr_next;
      idx_r    <= idx_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rid_r    <= '0;
      rresp_r  <= RESP_OKAY;
      rlast_r  <= 1'b0;
      rerr_r   <= 1'b0;
    end else if (r_room) begin
      rvalid_r <= start || step;
      if (active_r) begin
        rid_r   <= id_r;
        rresp_r <= (resp_r == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
        rlast_r <= last_next;
        rerr_r  <= err_r;
      end else begin
        rid_r   <= start_info.id;
        rresp_r <= (start_resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
        rlast_r <= start_last;
        rerr_r  <= start_info.err;
      end
    end
  end

  assign o_s_rvalid = rvalid_r;
  assign o_s_rid    = rid_r;
  assign o_s_rdata  = rerr_r ? '0 : i_rbuf_rd_data;
  assign o_s_rresp  = rresp_r;
  assign o_s_rlast  = rlast_r;

  // Write responses, from the pick, else the successor, else the completion of this cycle
  assign use_wtable = wr_take || wchain_ok;
  assign wtable_tag = wr_take ? wr_pick : wchain_tag_r;
  assign wr_tag = use_wtable ? wtable_tag : i_fast_tag;
  assign wr_info = use_wtable ? info_pad[wtable_tag] : i_fast_info;
  assign wr_resp = use_wtable ? resp_pad[wtable_tag] : i_fast_resp;
  assign wr_succ_valid = use_wtable ? succ_valid_pad[wtable_tag] : i_fast_succ_valid;
  assign wr_succ = use_wtable ? succ_pad[wtable_tag] : i_fast_succ;
  assign b_room = !bvalid_r || i_s_bready;
  assign b_load = wr_take && b_room;
  assign b_any = b_room && (use_wtable || i_fast_wr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bid_r    <= '0;
      bresp_r  <= RESP_OKAY;
    end else if (b_room) begin
      bvalid_r <= use_wtable || i_fast_wr;
      bid_r    <= wr_info.id;
      bresp_r  <= (wr_resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign o_s_bvalid = bvalid_r;
  assign o_s_bid    = bid_r;
  assign o_s_bresp  = bresp_r;

  // Frees and line releases leave from registers, so the trackers and the rings never see the
  // pick in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_rd_r            <= 1'b0;
      free_rd_tag_r        <= '0;
      rbuf_release_r       <= 1'b0;
      rbuf_release_base_r  <= '0;
      rbuf_release_first_r <= '0;
      rbuf_release_last_r  <= '0;
      free_wr_r            <= 1'b0;
      free_wr_tag_r        <= '0;
      wbuf_release_r       <= 1'b0;
      wbuf_release_base_r  <= '0;
      wbuf_release_first_r <= '0;
      wbuf_release_last_r  <= '0;
    end else begin
      if (active_r) begin
        free_rd_r            <= step && last_next;
        free_rd_tag_r        <= tag_r;
        rbuf_release_r       <= step && last_next && !err_r;
        rbuf_release_base_r  <= base_r;
        rbuf_release_first_r <= first_line_r;
        rbuf_release_last_r  <= last_line_r;
      end else begin
        free_rd_r            <= start && start_last;
        free_rd_tag_r        <= start_tag;
        rbuf_release_r       <= start && start_last && !start_info.err;
        rbuf_release_base_r  <= start_info.buf_base;
        rbuf_release_first_r <= start_info.first_line;
        rbuf_release_last_r  <= start_info.last_line;
      end

      free_wr_r            <= b_any;
      free_wr_tag_r        <= wr_tag;
      wbuf_release_r       <= b_any && !wr_info.err;
      wbuf_release_base_r  <= wr_info.buf_base;
      wbuf_release_first_r <= wr_info.first_line;
      wbuf_release_last_r  <= wr_info.last_line;
    end
  end

  // Successors of the bursts and B that end in this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_valid_r  <= 1'b0;
      chain_tag_r    <= '0;
      wchain_valid_r <= 1'b0;
      wchain_tag_r   <= '0;
    end else begin
      if (active_r) begin
        chain_valid_r <= step && last_next && succ_valid_pad[tag_r];
        chain_tag_r   <= succ_pad[tag_r];
      end else begin
        chain_valid_r <= start && start_last && start_succ_valid;
        chain_tag_r   <= start_succ;
      end
      wchain_valid_r <= b_any && wr_succ_valid;
      wchain_tag_r   <= wr_succ;
    end
  end

  assign o_free_rd = free_rd_r;
  assign o_free_rd_tag = free_rd_tag_r;
  assign o_rbuf_release = rbuf_release_r;
  assign o_rbuf_release_base = rbuf_release_base_r;
  assign o_rbuf_release_lines = LINES_W'(rbuf_release_last_r) - LINES_W'(rbuf_release_first_r) +
      1'b1;
  assign o_free_wr = free_wr_r;
  assign o_free_wr_tag = free_wr_tag_r;
  assign o_wbuf_release = wbuf_release_r;
  assign o_wbuf_release_base = wbuf_release_base_r;
  assign o_wbuf_release_lines = LINES_W'(wbuf_release_last_r) - LINES_W'(wbuf_release_first_r) +
      1'b1;

  // Assertions
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rresp, o_s_rlast, o_s_rdata}
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      {o_s_bid, o_s_bresp}
  ));
  a_burst_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> i_rd_ready[tag_r]);
  a_fast_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fast_rd && i_fast_wr));
  a_fast_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fast_rd || i_fast_wr |-> !i_rd_ready[i_fast_tag] && !i_wr_ready[i_fast_tag]);
  a_chain_after_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!chain_valid_r || free_rd_r) && (!wchain_valid_r || free_wr_r));
  a_fast_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fast_rd |-> !i_fast_info.err && !i_fast_info.write);

endmodule
