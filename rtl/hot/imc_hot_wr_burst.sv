// Write burst entries of the hot unit. Every tenant has its own open gather, and slot writes
// of one request that land in the same or the next beat are written straight into it, up to
// four beats, in a register file. Closed entries wait in order per tenant, and the oldest
// drives the tenant's write path. Granted entries join one grant-order queue, and their beats
// are read one ahead into the registered write data output, so the beats leave in the order
// the port granted them.
module imc_hot_wr_burst
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry room, for the choice of the next commit head
    input  logic                                   i_lane_active,
    input  logic [   TENANT_W-1:0]                 i_lane,
    input  logic [NUM_TENANTS-1:0]                 i_head_valid,
    input  logic [NUM_TENANTS-1:0]                 i_head_plain,
    input  logic [NUM_TENANTS-1:0][    SLOT_W-1:0] i_head_slot,
    input  logic [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] i_head_addr,
    output logic [NUM_TENANTS-1:0]                 o_pick_room,
    output logic [NUM_TENANTS-1:0]                 o_open_room,

    // Slot write of the head line
    input  logic                               i_offer,
    input  logic                               i_offer_exc,
    input  logic                               i_offer_final,
    input  logic [     SLOT_W-1:0]             i_offer_slot,
    input  logic [ BEAT_PTR_W-1:0]             i_offer_addr,
    input  logic [     DATA_W-1:0]             i_offer_data,
    input  logic [     STRB_W-1:0]             i_offer_strb,
    output logic                               o_open,
    output logic [NUM_TENANTS-1:0]             o_gather_valid,
    output logic [NUM_TENANTS-1:0][SLOT_W-1:0] o_gather_slot,

    // Beats of each tenant's open gather and closed entries not yet granted
    output logic [NUM_TENANTS-1:0][WR_WAIT_W-1:0] o_wait_beats,

    // Memory write paths, one per tenant, and the shared data stream
    output logic       [NUM_TENANTS-1:0] o_mem_wr_valid,
    input  logic       [NUM_TENANTS-1:0] i_mem_wr_ready,
    output mem_req_t   [NUM_TENANTS-1:0] o_mem_wr,
    output logic                         o_mem_wdata_valid,
    input  logic                         i_mem_wdata_ready,
    output mem_wdata_t                   o_mem_wdata,

    output logic o_idle
);

  localparam int BEAT_CNT_W = $clog2(MAX_WR_BEATS + 1);
  localparam int BEAT_IDX_W = $clog2(MAX_WR_BEATS);
  localparam int RAM_DEPTH = NUM_WR_ENTRIES * MAX_WR_BEATS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int RAM_W = DATA_W + STRB_W;
  localparam int COUNT_W = $clog2(NUM_WR_ENTRIES + 1);
  localparam int TENANT_DEPTH = WR_TENANT_ENTRIES;

  typedef enum logic [1:0] {
    ENT_FREE    = 2'd0,
    ENT_GATHER  = 2'd1,
    ENT_CLOSED  = 2'd2,
    ENT_GRANTED = 2'd3
  } ent_state_e;

  function automatic logic [DATA_W-1:0] byte_mask(input logic [STRB_W-1:0] mask);
    logic [DATA_W-1:0] bits;
    for (int b = 0; b < STRB_W; b++) begin
      bits[8*b+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  // Entry table
  ent_state_e [NUM_WR_ENTRIES-1:0]                  ent_state_r;
  logic       [NUM_WR_ENTRIES-1:0][  TENANT_W-1:0]  ent_tenant_r;
  logic       [NUM_WR_ENTRIES-1:0][    SLOT_W-1:0]  ent_slot_r;
  logic       [NUM_WR_ENTRIES-1:0][BEAT_PTR_W-1:0]  ent_addr_r;
  logic       [NUM_WR_ENTRIES-1:0][BEAT_CNT_W-1:0]  ent_beats_r;

  // Read views padded to a power of two, since an entry index is a register the tools cannot
  // bound
  localparam int ENTRY_SPAN = 1 << WR_ENTRY_W;

  logic [ENTRY_SPAN-1:0][  TENANT_W-1:0] ent_tenant_span;
  logic [ENTRY_SPAN-1:0][    SLOT_W-1:0] ent_slot_span;
  logic [ENTRY_SPAN-1:0][BEAT_PTR_W-1:0] ent_addr_span;
  logic [ENTRY_SPAN-1:0][BEAT_CNT_W-1:0] ent_beats_span;

  assign ent_tenant_span = $bits(ent_tenant_span)'(ent_tenant_r);
  assign ent_slot_span   = $bits(ent_slot_span)'(ent_slot_r);
  assign ent_addr_span   = $bits(ent_addr_span)'(ent_addr_r);
  assign ent_beats_span  = $bits(ent_beats_span)'(ent_beats_r);
  logic       [   NUM_TENANTS-1:0][   COUNT_W-1:0]  ent_count_r;
  logic       [    WR_ENTRY_W:0]                    free_entry;

  always_comb begin
    free_entry = '0;
    for (int e = NUM_WR_ENTRIES - 1; e >= 0; e--) begin
      if (ent_state_r[e] == ENT_FREE) begin
        free_entry = {1'b1, WR_ENTRY_W'(e)};
      end
    end
  end

  // Room per tenant
  // A tenant takes its own two entries first and then a shared one, at most three shared, so
  // tenants whose bursts wait for their turns at the port leave shared entries to the others.
  // The room for the choice of the next head assumes that the head chosen for this cycle opens
  // a burst, so a tenant that is chosen always finds an entry one cycle later.
  function automatic logic [NUM_TENANTS-1:0] room(
      input logic [NUM_TENANTS-1:0][COUNT_W-1:0] count);
    logic [COUNT_W-1:0] shared;
    shared = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (count[t] > COUNT_W'(WR_RESERVE_ENTRIES)) begin
        shared = shared + count[t] - COUNT_W'(WR_RESERVE_ENTRIES);
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      room[t] = (count[t] < COUNT_W'(WR_RESERVE_ENTRIES)) ||
          ((shared < COUNT_W'(WR_SHARED_ENTRIES)) && (count[t] < COUNT_W'(WR_TENANT_ENTRIES)));
    end
  endfunction

  logic [NUM_TENANTS-1:0][COUNT_W-1:0] count_if_open;

  always_comb begin
    count_if_open = ent_count_r;
    if (i_lane_active) begin
      count_if_open[i_lane] = ent_count_r[i_lane] + 1'b1;
    end
  end

  // Gathers, one per tenant
  // A gather stays open while the head of its tenant's commit queue lands in it, so other
  // tenants' lines in between do not break it. It closes at four complete beats, after the
  // last line of its request, at the first head that does not land in it, or once its
  // tenant's queue and write path have both been empty for GATHER_WAIT cycles. While the path
  // still has a burst to send, waiting for more lines costs the tenant nothing. The wait is
  // long because the write sequencer may serve stalled requests of the other tenants for a few
  // hundred cycles before it returns to this one, and the request needs those lines anyway.
  // Only a request stopped by an overflow sends no more lines and waits out the full time.
  localparam int GATHER_WAIT = 256;
  localparam int WAIT_W = $clog2(GATHER_WAIT);

  logic [NUM_TENANTS-1:0]                 gather_valid_r;
  logic [NUM_TENANTS-1:0]                 gather_exc_r;
  logic [NUM_TENANTS-1:0]                 gather_top_r;
  logic [NUM_TENANTS-1:0]                 gather_final_r;
  logic [NUM_TENANTS-1:0][WR_ENTRY_W-1:0] gather_entry_r;
  logic [NUM_TENANTS-1:0][    SLOT_W-1:0] gather_slot_r;
  logic [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] gather_addr_r;
  logic [NUM_TENANTS-1:0][BEAT_CNT_W-1:0] gather_beats_r;
  logic [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] gather_last_r;
  logic [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] gather_next_r;
  logic [NUM_TENANTS-1:0][    WAIT_W-1:0] gather_wait_r;
  logic [NUM_TENANTS-1:0]                 gather_done;
  logic [NUM_TENANTS-1:0]                 head_fits;
  logic [NUM_TENANTS-1:0]                 gather_hold;
  logic [NUM_TENANTS-1:0]                 offer_here;
  logic [NUM_TENANTS-1:0]                 append_here;
  logic [NUM_TENANTS-1:0]                 open_here;
  logic [NUM_TENANTS-1:0]                 close;
  logic [NUM_TENANTS-1:0]                 closed_valid;

  // Heads that land in their tenant's gather
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      gather_done[t] = (gather_beats_r[t] == BEAT_CNT_W'(MAX_WR_BEATS)) && gather_top_r[t];
      head_fits[t] = i_head_plain[t] && gather_valid_r[t] && !gather_exc_r[t] &&
          !gather_done[t] && !gather_final_r[t] &&
          (i_head_slot[t] == gather_slot_r[t]) &&
          ((i_head_addr[t] == gather_last_r[t]) ||
           ((i_head_addr[t] == gather_next_r[t]) &&
            (gather_beats_r[t] != BEAT_CNT_W'(MAX_WR_BEATS))));
      gather_hold[t] = !gather_done[t] && !gather_final_r[t] &&
          (i_head_valid[t] ? head_fits[t] : (gather_wait_r[t] != WAIT_W'(GATHER_WAIT - 1)));
    end
  end

  // Offer against the gather of its lane
  logic same_beat;
  logic next_beat;
  logic can_append;
  logic append;

  assign same_beat = (i_offer_addr == gather_last_r[i_lane]);
  assign next_beat = (i_offer_addr == gather_next_r[i_lane]) &&
                     (gather_beats_r[i_lane] != BEAT_CNT_W'(MAX_WR_BEATS));
  assign can_append = gather_valid_r[i_lane] && !gather_exc_r[i_lane] && !gather_done[i_lane] &&
                      !gather_final_r[i_lane] && !i_offer_exc &&
                      (gather_slot_r[i_lane] == i_offer_slot) && (same_beat || next_beat);
  assign append = i_offer && can_append;
  assign o_open = i_offer && !can_append;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      offer_here[t]  = (i_lane == TENANT_W'(t));
      append_here[t] = append && offer_here[t];
      open_here[t]   = o_open && offer_here[t];
      close[t]       = gather_valid_r[t] && !append_here[t] && (open_here[t] || !gather_hold[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_valid_r <= '0;
      gather_wait_r  <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (open_here[t] || close[t]) begin
          gather_valid_r[t] <= open_here[t];
        end
        if (open_here[t] || append_here[t] || i_head_valid[t] || o_mem_wr_valid[t] ||
            closed_valid[t]) begin
          gather_wait_r[t] <= '0;
        end else if (gather_valid_r[t]) begin
          gather_wait_r[t] <= gather_wait_r[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (open_here[t]) begin
        gather_exc_r[t]   <= i_offer_exc;
        gather_final_r[t] <= i_offer_final;
        gather_top_r[t]   <= i_offer_strb[STRB_W-1];
        gather_entry_r[t] <= free_entry[WR_ENTRY_W-1:0];
        gather_slot_r[t]  <= i_offer_slot;
        gather_addr_r[t]  <= i_offer_addr;
        gather_last_r[t]  <= i_offer_addr;
        gather_next_r[t]  <= i_offer_addr + 1'b1;
        gather_beats_r[t] <= BEAT_CNT_W'(1);
      end else if (append_here[t] && same_beat) begin
        gather_final_r[t] <= i_offer_final;
        gather_top_r[t]   <= gather_top_r[t] || i_offer_strb[STRB_W-1];
      end else if (append_here[t]) begin
        gather_final_r[t] <= i_offer_final;
        gather_top_r[t]   <= i_offer_strb[STRB_W-1];
        gather_beats_r[t] <= gather_beats_r[t] + 1'b1;
        gather_last_r[t]  <= gather_next_r[t];
        gather_next_r[t]  <= gather_next_r[t] + 1'b1;
      end
    end
  end

  assign o_gather_valid = gather_valid_r;
  assign o_gather_slot  = gather_slot_r;

  // A head that lands in its tenant's open gather needs no entry. The head of the lane applied
  // in this cycle may open instead, so it is chosen again only with room.
  logic [NUM_TENANTS-1:0] pick_fits;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      pick_fits[t] = head_fits[t] && !(i_lane_active && i_lane == TENANT_W'(t));
    end
  end

  assign o_open_room = room(ent_count_r);
  assign o_pick_room = room(count_if_open) | pick_fits;

  // Beat store
  // A new beat is written whole, so no strobe of an earlier use of the entry survives. A line
  // that lands in the beat just written is merged under its own strobes.
  logic                  ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [     RAM_W-1:0] ram_wr_data;
  logic [     RAM_W-1:0] ram_wr_mask;
  logic                  ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [     RAM_W-1:0] ram_rd_data;
  logic [WR_ENTRY_W-1:0] wr_entry;
  logic [BEAT_IDX_W-1:0] wr_beat;
  logic [    STRB_W-1:0] wr_keep;

  // The address and mask are taken from the gather state and the head line alone, so the
  // offer, which depends on the field update's ready in the same cycle, reaches only the write
  // enable.
  always_comb begin
    wr_entry = gather_entry_r[i_lane];
    wr_beat  = BEAT_IDX_W'(gather_beats_r[i_lane]);
    if (!can_append) begin
      wr_entry = free_entry[WR_ENTRY_W-1:0];
      wr_beat  = '0;
    end else if (same_beat) begin
      wr_beat = BEAT_IDX_W'(gather_beats_r[i_lane] - 1'b1);
    end
  end

  assign wr_keep = (can_append && same_beat) ? i_offer_strb : '1;

  // Write stage
  // The gather decision ends at these flops, and the store is written one cycle after the
  // offer. The mask is held as one bit per data byte and one per strobe and expanded behind
  // the flops, so none of them drives more than eight macro pins. Slot strobes come in groups
  // of 16 bytes or more, so the mask flops are kept apart. Joined, one flop would drive 144
  // mask pins.
  logic                  stage_valid_r;
  logic [RAM_ADDR_W-1:0] stage_addr_r;
  logic [     RAM_W-1:0] stage_data_r;
  (* keep *)
  logic [    STRB_W-1:0] stage_byte_keep_r;
  (* keep *)
  logic [    STRB_W-1:0] stage_strb_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= i_offer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lane_active) begin
      stage_addr_r      <= RAM_ADDR_W'(wr_entry * MAX_WR_BEATS) + RAM_ADDR_W'(wr_beat);
      stage_data_r      <= {i_offer_strb, i_offer_data};
      stage_byte_keep_r <= wr_keep;
      stage_strb_keep_r <= wr_keep;
    end
  end

  assign ram_wr_en   = stage_valid_r;
  assign ram_wr_addr = stage_addr_r;
  assign ram_wr_data = stage_data_r;
  assign ram_wr_mask = {stage_strb_keep_r, byte_mask(stage_byte_keep_r)};

  imc_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_beats (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask(ram_wr_mask),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Closed entries per tenant, and the request register of each write path
  logic [NUM_TENANTS-1:0][WR_ENTRY_W-1:0] closed_entry;
  logic [NUM_TENANTS-1:0]                 closed_pop;
  logic [NUM_TENANTS-1:0]                 closed_ready;
  logic [NUM_TENANTS-1:0][WR_ENTRY_W-1:0] req_entry_r;
  logic [NUM_TENANTS-1:0]                 granted;

  // A tenant never holds more entries than its queue has places, so its count is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_path
    imc_fifo #(
        .WIDTH(WR_ENTRY_W),
        .DEPTH(TENANT_DEPTH)
    ) u_closed (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(close[t]),
        .o_ready(closed_ready[t]),
        .i_data (gather_entry_r[t]),
        .o_valid(closed_valid[t]),
        .i_ready(closed_pop[t]),
        .o_data (closed_entry[t]),
        .o_count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      granted[t]    = o_mem_wr_valid[t] && i_mem_wr_ready[t];
      closed_pop[t] = closed_valid[t] && (!o_mem_wr_valid[t] || i_mem_wr_ready[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mem_wr_valid <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!o_mem_wr_valid[t] || i_mem_wr_ready[t]) begin
          o_mem_wr_valid[t] <= closed_valid[t];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (closed_pop[t]) begin
        req_entry_r[t]     <= closed_entry[t];
        o_mem_wr[t]        <= '0;
        o_mem_wr[t].addr   <= {ent_addr_span[closed_entry[t]], 6'd0};
        o_mem_wr[t].len    <= MEM_LEN_W'(ent_beats_span[closed_entry[t]] - 1'b1);
        o_mem_wr[t].tenant <= TENANT_W'(t);
        o_mem_wr[t].mclass <= CLASS_DATA;
        o_mem_wr[t].bg     <= 1'b0;
        o_mem_wr[t].ctx    <= MEM_CTX_W'(ent_slot_span[closed_entry[t]]);
      end
    end
  end

  // Beats waiting per tenant
  logic [NUM_TENANTS-1:0][WR_WAIT_W-1:0] closed_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_beats_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [WR_WAIT_W-1:0] left;
        // The close only selects between two sums, since it settles late in the cycle.
        left = closed_beats_r[t] - (granted[t] ? WR_WAIT_W'(o_mem_wr[t].len) + 1'b1 : '0);
        closed_beats_r[t] <= close[t] ? left + WR_WAIT_W'(gather_beats_r[t]) : left;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      o_wait_beats[t] = closed_beats_r[t] +
          (gather_valid_r[t] ? WR_WAIT_W'(gather_beats_r[t]) : '0);
    end
  end

  // Grant order
  // The port grants at most one write per cycle, so at most one entry joins per cycle.
  logic                  grant_any;
  logic [WR_ENTRY_W-1:0] grant_entry;
  logic                  order_ready;
  logic                  order_valid;
  logic [WR_ENTRY_W-1:0] order_entry;
  logic                  order_pop;

  always_comb begin
    grant_any   = 1'b0;
    grant_entry = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (granted[t]) begin
        grant_any   = 1'b1;
        grant_entry = grant_entry | req_entry_r[t];
      end
    end
  end

  // Every granted entry has a place, because the queue is as deep as the entry table.
  /* verilator lint_off PINCONNECTEMPTY */
  imc_fifo #(
      .WIDTH(WR_ENTRY_W),
      .DEPTH(NUM_WR_ENTRIES)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_any),
      .o_ready(order_ready),
      .i_data (grant_entry),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_entry),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beat read-ahead
  // Beats are read one cycle ahead of the output register, and a skid register catches a
  // beat that returns while the output is held. A read issues only when the beat can land.
  typedef struct packed {
    logic                  last;
    logic [WR_ENTRY_W-1:0] entry;
  } beat_tag_t;

  logic [BEAT_IDX_W-1:0] rd_beat_r;
  logic                  rd_last;
  logic                  ahead_valid_r;
  beat_tag_t             ahead_tag_r;
  logic                  skid_valid_r;
  beat_tag_t             skid_tag_r;
  logic [     RAM_W-1:0] skid_data_r;
  beat_tag_t             out_tag_r;
  logic                  consume;
  logic                  out_free;
  logic [           1:0] held;

  assign consume  = o_mem_wdata_valid && i_mem_wdata_ready;
  assign out_free = !o_mem_wdata_valid || i_mem_wdata_ready;
  assign held     = 2'(o_mem_wdata_valid) + 2'(skid_valid_r) + 2'(ahead_valid_r) - 2'(consume);
  assign rd_last  = (BEAT_CNT_W'(rd_beat_r) == ent_beats_span[order_entry] - 1'b1);

  assign ram_rd_en   = order_valid && (held <= 2'd1);
  assign ram_rd_addr = RAM_ADDR_W'(order_entry * MAX_WR_BEATS) + RAM_ADDR_W'(rd_beat_r);
  assign order_pop   = ram_rd_en && rd_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beat_r         <= '0;
      ahead_valid_r     <= 1'b0;
      skid_valid_r      <= 1'b0;
      o_mem_wdata_valid <= 1'b0;
    end else begin
      if (ram_rd_en) begin
        rd_beat_r <= rd_last ? '0 : rd_beat_r + 1'b1;
      end
      ahead_valid_r <= ram_rd_en;
      if (out_free) begin
        o_mem_wdata_valid <= skid_valid_r || ahead_valid_r;
        skid_valid_r      <= skid_valid_r && ahead_valid_r;
      end else if (ahead_valid_r) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_rd_en) begin
      ahead_tag_r <= '{last: rd_last, entry: order_entry};
    end
    if (out_free) begin
      if (skid_valid_r) begin
        o_mem_wdata.data <= skid_data_r[DATA_W-1:0];
        o_mem_wdata.strb <= skid_data_r[RAM_W-1:DATA_W];
        o_mem_wdata.last <= skid_tag_r.last;
        out_tag_r        <= skid_tag_r;
      end else begin
        o_mem_wdata.data <= ram_rd_data[DATA_W-1:0];
        o_mem_wdata.strb <= ram_rd_data[RAM_W-1:DATA_W];
        o_mem_wdata.last <= ahead_tag_r.last;
        out_tag_r        <= ahead_tag_r;
      end
    end
    if ((out_free && skid_valid_r) || (!out_free && ahead_valid_r)) begin
      skid_data_r <= ram_rd_data;
      skid_tag_r  <= ahead_tag_r;
    end
  end

  // Entry state and counts
  logic                      free_now;
  logic [NUM_WR_ENTRIES-1:0] close_hit;

  assign free_now = consume && out_tag_r.last;

  always_comb begin
    close_hit = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (close[t]) begin
        close_hit[gather_entry_r[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_state_r <= {NUM_WR_ENTRIES{ENT_FREE}};
      ent_count_r <= '0;
    end else begin
      for (int e = 0; e < NUM_WR_ENTRIES; e++) begin
        if (o_open && free_entry[WR_ENTRY_W-1:0] == WR_ENTRY_W'(e)) begin
          ent_state_r[e] <= ENT_GATHER;
        end else if (close_hit[e]) begin
          ent_state_r[e] <= ENT_CLOSED;
        end else if (grant_any && grant_entry == WR_ENTRY_W'(e)) begin
          ent_state_r[e] <= ENT_GRANTED;
        end else if (free_now && out_tag_r.entry == WR_ENTRY_W'(e)) begin
          ent_state_r[e] <= ENT_FREE;
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        ent_count_r[t] <= ent_count_r[t] +
            COUNT_W'(open_here[t]) -
            COUNT_W'(free_now && ent_tenant_span[out_tag_r.entry] == TENANT_W'(t));
      end
    end
  end

  // Entry fields
  // The fields are written from flops alone, so the late offer and close decisions reach only
  // the entry state and the closed queues. The free entry takes the applied lane's tenant in
  // every cycle, which is harmless because a free entry is never read, and an open gather
  // copies its fields into its entry in every cycle, the cycle of its close included.
  always_ff @(posedge i_clk) begin
    if (i_lane_active && free_entry[WR_ENTRY_W]) begin
      ent_tenant_r[free_entry[WR_ENTRY_W-1:0]] <= i_lane;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (gather_valid_r[t]) begin
        ent_slot_r[gather_entry_r[t]]  <= gather_slot_r[t];
        ent_addr_r[gather_entry_r[t]]  <= gather_addr_r[t];
        ent_beats_r[gather_entry_r[t]] <= gather_beats_r[t];
      end
    end
  end

  assign o_idle = (gather_valid_r == '0) && (ent_count_r == '0);

  // Assertions
  logic [COUNT_W-1:0] shared_used;

  always_comb begin
    shared_used = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (ent_count_r[t] > COUNT_W'(WR_RESERVE_ENTRIES)) begin
        shared_used = shared_used + ent_count_r[t] - COUNT_W'(WR_RESERVE_ENTRIES);
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_check
    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_valid[t] && !i_mem_wr_ready[t] |=> o_mem_wr_valid[t] && $stable(
        o_mem_wr[t]
    ));
    a_wr_tenant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_valid[t] |-> o_mem_wr[t].tenant == TENANT_W'(t));
    a_entry_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_valid[t] |-> ent_tenant_r[req_entry_r[t]] == TENANT_W'(t) &&
          ent_state_r[req_entry_r[t]] == ENT_CLOSED);
    a_closed_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) close[t] |-> closed_ready[t]);
    a_gather_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gather_valid_r[t] |-> ent_state_r[gather_entry_r[t]] == ENT_GATHER &&
          ent_tenant_r[gather_entry_r[t]] == TENANT_W'(t));
    a_gather_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gather_valid_r[t] |-> gather_beats_r[t] != '0 &&
          gather_beats_r[t] <= BEAT_CNT_W'(MAX_WR_BEATS));
    a_shared_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ent_count_r[t] <= COUNT_W'(WR_TENANT_ENTRIES));
    a_fits_appends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_offer && offer_here[t] && !i_offer_exc && head_fits[t] |-> can_append);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(granted));
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> order_ready);
  a_w_grant_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume |-> ent_state_r[out_tag_r.entry] == ENT_GRANTED);
  a_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_rd_en |-> ent_state_r[order_entry] == ENT_GRANTED);
  a_open_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_open |-> free_entry[WR_ENTRY_W] && o_open_room[i_lane]);
  a_skid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_valid_r && !out_free |-> !skid_valid_r);
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wdata_valid && !i_mem_wdata_ready |=> o_mem_wdata_valid && $stable(
      o_mem_wdata
  ));
  a_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shared_used <= COUNT_W'(WR_SHARED_ENTRIES));
  a_offer_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer |-> i_lane_active);
  // A beat is staged in the cycle after its offer. Its entry closes in that cycle at the
  // earliest and is read three cycles later, after its closed queue, its path's request
  // register and the grant-order queue, so a read never needs the staged beat forwarded.
  a_read_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_rd_en && stage_valid_r |-> ram_rd_addr != stage_addr_r);

endmodule
