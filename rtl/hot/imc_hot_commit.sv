// Write commit. Encoded lines wait in one queue per tenant and are applied in order within each
// tenant by the write rules, with zero-bit updates and exception claims sent to imc_xlat and slot
// and exception data sent to DRAM. A line is applied once its entry update is done, so a tenant
// whose updates wait never holds another tenant's lines. Slot writes are gathered into the write
// burst entries, and a tenant held by a long update wait gives back every line behind its head.
module imc_hot_commit
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Encoded lines
    input logic                  i_enc_valid,
    input enc_tag_t              i_enc_tag,
    input logic                  i_enc_zero,
    input logic                  i_enc_fits16,
    input logic                  i_enc_fits32,
    input logic     [     255:0] i_enc_image,
    input logic     [DATA_W-1:0] i_enc_line,

    // Request table
    input  req_info_t [NUM_SLOTS-1:0]             i_info,
    input  logic      [NUM_SLOTS-1:0]             i_valid,
    input  logic      [NUM_SLOTS-1:0]             i_overflow,
    input  logic      [NUM_SLOTS-1:0][LINE_W-1:0] i_park_line,
    input  logic      [NUM_SLOTS-1:0]             i_one_left,
    output logic                                  o_commit_valid,
    output logic      [   SLOT_W-1:0]             o_commit_slot,
    output logic                                  o_overflow_valid,
    output logic      [   SLOT_W-1:0]             o_overflow_slot,
    output logic      [   LINE_W-1:0]             o_overflow_line,
    output logic                                  o_zero_wr_valid,
    output logic      [   SLOT_W-1:0]             o_zero_wr_slot,
    output logic      [NUM_SLOTS-1:0]             o_wr_err,
    output logic      [NUM_SLOTS-1:0]             o_quiet,

    // Write backlog per tenant, for the write sequencer
    output logic [NUM_TENANTS-1:0][WR_WAIT_W-1:0] o_wait_beats,
    output logic [NUM_TENANTS-1:0]                o_upd_held,

    // Held tenants, and the lines given back to the sequencer
    input  logic [NUM_TENANTS-1:0] i_lines_out,
    output logic [NUM_TENANTS-1:0] o_held,
    output logic [NUM_TENANTS-1:0] o_drop_queued,
    output logic [NUM_TENANTS-1:0] o_own_only,
    output logic                   o_drop_valid,
    output logic [   TENANT_W-1:0] o_drop_tenant,
    output logic [     SLOT_W-1:0] o_drop_slot,
    output logic [     LINE_W-1:0] o_drop_line,

    // Field updates at imc_xlat
    output logic           o_upd_valid,
    input  logic           i_upd_ready,
    output entry_upd_t     o_upd,
    input  logic           i_upd_rsp_valid,
    input  entry_upd_rsp_t i_upd_rsp,

    // Memory writes, one path per tenant and one data stream
    output logic       [NUM_TENANTS-1:0] o_mem_wr_valid,
    input  logic       [NUM_TENANTS-1:0] i_mem_wr_ready,
    output mem_req_t   [NUM_TENANTS-1:0] o_mem_wr,
    output logic                         o_mem_wdata_valid,
    input  logic                         i_mem_wdata_ready,
    output mem_wdata_t                   o_mem_wdata,
    input  logic                         i_mem_b_valid,
    input  mem_bresp_t                   i_mem_b,

    output logic o_idle
);

  localparam int OUT_W = 7;

  // The rule inputs and addresses that depend only on the line and its request are worked
  // out as the line enters the queue (commit_meta_t), to keep the head decision short. A
  // request's context stays fixed while it has lines in the queue. The slot image is kept with
  // the line data, because only the write data needs it.
  localparam int ENTRY_IDX_W = $clog2(COMMIT_DEPTH);

  // The chosen head's zero bit and exception base were already used by its tenant's lane.
  /* verilator lint_off UNUSEDSIGNAL */
  commit_meta_t              head;
  /* verilator lint_on UNUSEDSIGNAL */
  commit_meta_t              enc_meta;
  logic         [     255:0] head_image;
  logic         [DATA_W-1:0] head_line;

  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t                 enc_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   EXC_W:0] enc_exc;

  always_comb begin
    enc_info = i_info[i_enc_tag.slot];
    enc_exc = exc_lookup(enc_info.exc_line, enc_info.exc_count, i_enc_tag.line);
    enc_meta.tag = i_enc_tag;
    enc_meta.page_zero = (enc_info.ptype == PAGE_ZERO);
    enc_meta.last = (i_enc_tag.line == enc_info.last_line);
    enc_meta.zero = i_enc_zero;
    enc_meta.zero_bit = enc_info.zero_map[i_enc_tag.line];
    enc_meta.exc_hit = enc_exc[EXC_W];
    enc_meta.size = enc_info.slot_size;
    enc_meta.slot_addr = enc_info.chunk_ptr +
        BEAT_PTR_W'(slot_beat(enc_info.slot_size, i_enc_tag.line));
    enc_meta.exc_base = enc_info.chunk_ptr + BEAT_PTR_W'(exc_base_beat(enc_info.slot_size));
    enc_meta.exc_addr = enc_meta.exc_base + BEAT_PTR_W'(enc_exc[EXC_W-1:0]);
    case (enc_info.slot_size)
      SLOT_16: enc_meta.fits = i_enc_fits16;
      SLOT_32: enc_meta.fits = i_enc_fits32;
      SLOT_64: enc_meta.fits = 1'b1;
      default: enc_meta.fits = 1'b0;
    endcase
  end

  // Line store and per-tenant order
  // Eight entries hold the lines between the encoder and their commit. Each tenant keeps its
  // oldest entry in a head register, with the line's metadata, and the order of the others in a
  // small queue of indices. The encoder feed holds a credit for every entry, so a free entry
  // always exists when a line arrives.
  commit_meta_t                    meta_r     [COMMIT_DEPTH];
  logic         [           255:0] image_r    [COMMIT_DEPTH];
  logic         [      DATA_W-1:0] line_r     [COMMIT_DEPTH];
  logic         [COMMIT_DEPTH-1:0] used_r;
  logic         [   ENTRY_IDX_W:0] free_entry;
  logic         [ NUM_TENANTS-1:0] lane_pop;
  logic         [    TENANT_W-1:0] enc_tenant;
  logic         [    TENANT_W-1:0] lane;
  logic         [ ENTRY_IDX_W-1:0] head_entry;
  logic                            pop;
  logic                            drop;
  logic                            drop_any;
  logic         [    TENANT_W-1:0] drop_lane;
  logic         [ ENTRY_IDX_W-1:0] drop_entry;
  logic         [ NUM_TENANTS-1:0] drop_pop;
  logic         [ NUM_TENANTS-1:0] hold_r;

  always_comb begin
    free_entry = '0;
    for (int e = COMMIT_DEPTH - 1; e >= 0; e--) begin
      if (!used_r[e]) begin
        free_entry = {1'b1, ENTRY_IDX_W'(e)};
      end
    end
  end

  assign enc_tenant = enc_info.tenant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      if (pop) begin
        used_r[head_entry] <= 1'b0;
      end
      if (drop_any) begin
        used_r[drop_entry] <= 1'b0;
      end
      if (i_enc_valid) begin
        used_r[free_entry[ENTRY_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enc_valid) begin
      meta_r[free_entry[ENTRY_IDX_W-1:0]]  <= enc_meta;
      image_r[free_entry[ENTRY_IDX_W-1:0]] <= i_enc_image;
      line_r[free_entry[ENTRY_IDX_W-1:0]]  <= i_enc_line;
    end
  end

  // Head registers
  // A line goes straight into its tenant's head register when the lane is empty or its last
  // line is applied in the same cycle, and otherwise waits in the queue behind it. When a head
  // is applied, the next entry of the queue is loaded from the store. The head rules and the
  // choice of the applied lane thus start from flops, with no queue read or store select.
  // While its tenant is held, a head register takes nothing, and every line goes to the queue
  // to be dropped there.
  logic         [NUM_TENANTS-1:0]                  lane_valid;
  commit_meta_t [NUM_TENANTS-1:0]                  lane_head_r;
  logic         [NUM_TENANTS-1:0][ENTRY_IDX_W-1:0] lane_entry_r;
  logic         [NUM_TENANTS-1:0]                  lane_parked_r;
  logic         [NUM_TENANTS-1:0]                  enc_here;
  logic         [NUM_TENANTS-1:0]                  enc_to_head;
  logic         [NUM_TENANTS-1:0]                  rest_ready;
  logic         [NUM_TENANTS-1:0]                  rest_valid;
  logic         [NUM_TENANTS-1:0][ENTRY_IDX_W-1:0] rest_entry;
  commit_meta_t [NUM_TENANTS-1:0]                  rest_meta;

  // Parked heads
  // A line is parked once its request has overflowed at or before it. The head keeps this in a
  // flag, worked out as the head is loaded and updated by every overflow in the way the request
  // table records it, so the head rules read no request state. An overflow decided in this
  // cycle reaches the request table at the clock edge, so it is counted here as well.
  logic                                            parked_now;
  logic         [     SLOT_W-1:0]                  parked_slot;
  logic         [     LINE_W-1:0]                  parked_line;
  logic                                            enc_parked;
  logic         [NUM_TENANTS-1:0]                  rest_parked;
  logic         [NUM_TENANTS-1:0]                  head_parked;

  function automatic logic parked(input logic [SLOT_W-1:0] slot, input logic [LINE_W-1:0] line,
                                  input logic overflowed, input logic [LINE_W-1:0] park_line,
                                  input logic now, input logic [SLOT_W-1:0] now_slot,
                                  input logic [LINE_W-1:0] now_line);
    return (overflowed && line >= park_line) || (now && now_slot == slot && line >= now_line);
  endfunction

  assign parked_now  = o_overflow_valid;
  assign parked_slot = o_overflow_slot;
  assign parked_line = o_overflow_line;

  always_comb begin
    enc_parked = parked(
      i_enc_tag.slot,
      i_enc_tag.line,
      i_overflow[i_enc_tag.slot],
      i_park_line[i_enc_tag.slot],
      parked_now,
      parked_slot,
      parked_line
    );
    for (int t = 0; t < NUM_TENANTS; t++) begin
      rest_meta[t] = meta_r[rest_entry[t]];
      rest_parked[t] = parked(
        rest_meta[t].tag.slot,
        rest_meta[t].tag.line,
        i_overflow[rest_meta[t].tag.slot],
        i_park_line[rest_meta[t].tag.slot],
        parked_now,
        parked_slot,
        parked_line
      );
      head_parked[t] = lane_parked_r[t] ||
          (parked_now && parked_slot == lane_head_r[t].tag.slot &&
           lane_head_r[t].tag.line >= parked_line);
      enc_here[t] = i_enc_valid && (enc_tenant == TENANT_W'(t));
      enc_to_head[t] = (!lane_valid[t] || (lane_pop[t] && !rest_valid[t])) && !hold_r[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (enc_here[t] && enc_to_head[t]) begin
          lane_valid[t] <= 1'b1;
        end else if (lane_pop[t]) begin
          lane_valid[t] <= rest_valid[t] && !hold_r[t];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (enc_here[t] && enc_to_head[t]) begin
        lane_head_r[t]   <= enc_meta;
        lane_entry_r[t]  <= free_entry[ENTRY_IDX_W-1:0];
        lane_parked_r[t] <= enc_parked;
      end else if (lane_pop[t] && rest_valid[t] && !hold_r[t]) begin
        lane_head_r[t]   <= rest_meta[t];
        lane_entry_r[t]  <= rest_entry[t];
        lane_parked_r[t] <= rest_parked[t];
      end else begin
        lane_parked_r[t] <= head_parked[t];
      end
    end
  end

  // The count outputs are not needed because the encoder feed holds credits for every entry.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_lane
    imc_fifo #(
        .WIDTH(ENTRY_IDX_W),
        .DEPTH(COMMIT_DEPTH - 1)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(enc_here[t] && !enc_to_head[t]),
        .o_ready(rest_ready[t]),
        .i_data (free_entry[ENTRY_IDX_W-1:0]),
        .o_valid(rest_valid[t]),
        .i_ready((lane_pop[t] && !hold_r[t]) || drop_pop[t]),
        .o_data (rest_entry[t]),
        .o_count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // Outstanding B responses per request
  logic           [  NUM_SLOTS-1:0][     OUT_W-1:0] b_out_r;

  // Field updates and held tenants
  logic           [NUM_TENANTS-1:0][    SLOT_W-1:0] lane_slot;
  logic           [NUM_TENANTS-1:0]                 lane_free;
  logic           [NUM_TENANTS-1:0]                 lane_ready;
  logic           [NUM_TENANTS-1:0]                 head_load;
  logic           [NUM_TENANTS-1:0]                 own_only;
  entry_upd_rsp_t [NUM_TENANTS-1:0]                 claim_rsp;
  logic           [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] claim_addr;
  logic           [  NUM_SLOTS-1:0]                 upd_quiet;
  logic           [  NUM_SLOTS-1:0]                 upd_err;
  logic                                             upd_idle;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      lane_slot[t] = lane_head_r[t].tag.slot;
      lane_free[t] = lane_head_r[t].tag.bad || lane_parked_r[t] || lane_head_r[t].page_zero;
      head_load[t] = (enc_here[t] && enc_to_head[t]) ||
          (lane_pop[t] && rest_valid[t] && !hold_r[t]);
    end
  end

  imc_hot_commit_upd u_upd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_info         (i_info),
      .i_valid        (i_valid),
      .i_lane_valid   (lane_valid),
      .i_lane_head    (lane_head_r),
      .i_lane_free    (lane_free),
      .i_lane_pop     (lane_pop),
      .i_pop_drop     (drop),
      .i_head_load    (head_load),
      .i_rest_valid   (rest_valid),
      .o_lane_ready   (lane_ready),
      .o_upd_held     (o_upd_held),
      .o_claim_rsp    (claim_rsp),
      .o_claim_addr   (claim_addr),
      .i_lines_out    (i_lines_out),
      .o_held         (hold_r),
      .o_own_only     (own_only),
      .o_upd_valid    (o_upd_valid),
      .i_upd_ready    (i_upd_ready),
      .o_upd          (o_upd),
      .i_upd_rsp_valid(i_upd_rsp_valid),
      .i_upd_rsp      (i_upd_rsp),
      .o_upd_quiet    (upd_quiet),
      .o_upd_err      (upd_err),
      .o_idle         (upd_idle)
  );

  // Give-back drain
  // One drop per cycle, the lowest held tenant with a queued line first. A held tenant's queue
  // only drains, so none waits for long.
  always_comb begin
    drop_any  = 1'b0;
    drop_lane = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if (hold_r[t] && rest_valid[t]) begin
        drop_any  = 1'b1;
        drop_lane = TENANT_W'(t);
      end
    end
    drop_pop = drop_any ? NUM_TENANTS'(1) << drop_lane : '0;
  end

  assign drop_entry = rest_entry[drop_lane];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_valid <= 1'b0;
    end else begin
      o_drop_valid <= drop_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_any) begin
      o_drop_tenant <= drop_lane;
      o_drop_slot   <= rest_meta[drop_lane].tag.slot;
      o_drop_line   <= rest_meta[drop_lane].tag.line;
    end
  end

  assign o_held        = hold_r;
  assign o_drop_queued = hold_r & rest_valid;
  assign o_own_only    = own_only;

  // Head line and the rule that applies
  // The heads that are ready take turns, one per cycle, and only the chosen one can write or
  // pop. The choice is made a cycle ahead into a register, to keep the arbiter off the path from
  // the head through the write rules to the write burst entries. A head stays ready until it
  // is applied, so the registered choice is still valid when it is used. Only a tenant that
  // will still find a write burst entry in the next cycle is chosen.
  logic                   head_valid;
  logic                   next_valid;
  logic [   TENANT_W-1:0] next_lane;
  logic [   TENANT_W-1:0] lane_r;
  logic                   lane_ok_r;
  logic [NUM_TENANTS-1:0] pick_room;
  logic [NUM_TENANTS-1:0] open_room;

  // Only the index of the choice is kept.
  /* verilator lint_off PINCONNECTEMPTY */
  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_head_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (lane_ready & pick_room),
      .i_take     (next_valid),
      .o_valid    (next_valid),
      .o_grant    (),
      .o_grant_idx(next_lane)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r    <= '0;
      lane_ok_r <= 1'b0;
    end else begin
      lane_ok_r <= next_valid;
      if (next_valid) begin
        lane_r <= next_lane;
      end
    end
  end

  assign lane       = lane_r;
  assign head_valid = lane_ok_r && lane_ready[lane_r];
  assign head_entry = lane_entry_r[lane];
  assign head       = lane_head_r[lane];
  assign head_image = image_r[head_entry];
  assign head_line  = line_r[head_entry];
  assign lane_pop   = pop ? NUM_TENANTS'(1) << lane_r : '0;

  logic [SLOT_W-1:0] slot;
  logic [LINE_W-1:0] line;
  logic              claim_path;

  assign slot       = head.tag.slot;
  assign line       = head.tag.line;
  assign drop       = head.tag.bad || lane_parked_r[lane];
  assign claim_path = !head.exc_hit && !head.fits;

  // Write offered by the head line
  logic                  offer;
  logic                  offer_exc;
  logic [BEAT_PTR_W-1:0] offer_addr;
  logic [    DATA_W-1:0] offer_data;
  logic [    STRB_W-1:0] offer_strb;

  always_comb begin
    offer_exc  = 1'b1;
    offer_data = head_line;
    offer_strb = '1;
    if (claim_path) begin
      offer_addr = claim_addr[lane];
    end else if (head.exc_hit) begin
      offer_addr = head.exc_addr;
    end else begin
      offer_exc  = 1'b0;
      offer_addr = head.slot_addr;
      case (head.size)
        SLOT_16: begin
          offer_data = DATA_W'(head_image[127:0]) << {line[1:0], 7'd0};
          offer_strb = STRB_W'(16'hffff) << {line[1:0], 4'd0};
        end
        SLOT_32: begin
          offer_data = DATA_W'(head_image) << {line[0], 8'd0};
          offer_strb = STRB_W'(32'hffff_ffff) << {line[0], 5'd0};
        end
        default: begin
          offer_data = head_line;
          offer_strb = '1;
        end
      endcase
    end
  end

  // Decision for the head line
  logic write_go;
  logic zero_wr;
  logic overflow;
  logic claim_err;

  always_comb begin
    pop       = 1'b0;
    zero_wr   = 1'b0;
    overflow  = 1'b0;
    claim_err = 1'b0;
    write_go  = 1'b0;
    if (head_valid) begin
      if (drop) begin
        pop = 1'b1;
      end else if (head.page_zero) begin
        zero_wr = !head.zero;
        pop     = 1'b1;
      end else if (head.zero) begin
        pop = 1'b1;
      end else if (claim_path) begin
        overflow  = claim_rsp[lane].overflow && !claim_rsp[lane].err;
        claim_err = claim_rsp[lane].err;
        write_go  = !overflow && !claim_err;
        pop       = 1'b1;
      end else begin
        write_go = 1'b1;
        pop      = 1'b1;
      end
    end
    offer = write_go;
  end

  // Write burst entries
  // A line closes its gather when it is the last of its request, or the last one of the
  // request still to be committed. Lines that go again after a hold can come after the
  // request's last line, and their gather would otherwise wait out its full time.
  logic                                   gather_open;
  logic [NUM_TENANTS-1:0]                 gather_valid;
  logic [NUM_TENANTS-1:0][    SLOT_W-1:0] gather_slot;
  logic [NUM_TENANTS-1:0]                 head_plain;
  logic [NUM_TENANTS-1:0][BEAT_PTR_W-1:0] head_addr;
  logic                                   burst_idle;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_plain[t] = lane_valid[t] && !lane_free[t] && !lane_head_r[t].zero &&
          !lane_head_r[t].exc_hit && lane_head_r[t].fits;
      head_addr[t] = lane_head_r[t].slot_addr;
    end
  end

  imc_hot_wr_burst u_burst (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lane_active    (lane_ok_r),
      .i_lane           (lane_r),
      .i_head_valid     (lane_valid),
      .i_head_plain     (head_plain),
      .i_head_slot      (lane_slot),
      .i_head_addr      (head_addr),
      .o_pick_room      (pick_room),
      .o_open_room      (open_room),
      .i_offer          (offer),
      .i_offer_exc      (offer_exc),
      .i_offer_final    (head.last || i_one_left[slot]),
      .i_offer_slot     (slot),
      .i_offer_addr     (offer_addr),
      .i_offer_data     (offer_data),
      .i_offer_strb     (offer_strb),
      .o_open           (gather_open),
      .o_wait_beats     (o_wait_beats),
      .o_gather_valid   (gather_valid),
      .o_gather_slot    (gather_slot),
      .o_mem_wr_valid   (o_mem_wr_valid),
      .i_mem_wr_ready   (i_mem_wr_ready),
      .o_mem_wr         (o_mem_wr),
      .o_mem_wdata_valid(o_mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata      (o_mem_wdata),
      .o_idle           (burst_idle)
  );


  // Outstanding counts
  logic [SLOT_W-1:0] b_slot;

  assign b_slot = SLOT_W'(i_mem_b.ctx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_out_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic b_up;
        logic b_down;
        b_up   = gather_open && (slot == SLOT_W'(s));
        b_down = i_mem_b_valid && (b_slot == SLOT_W'(s));
        // Each count only steps by one, and the late issue decision picks the step instead of
        // feeding an adder.
        if (b_up && !b_down) begin
          b_out_r[s] <= b_out_r[s] + 1'b1;
        end else if (b_down && !b_up) begin
          b_out_r[s] <= b_out_r[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_wr_err = upd_err;
    if (i_mem_b_valid && i_mem_b.resp != RESP_OKAY) begin
      o_wr_err[b_slot] = 1'b1;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_quiet[s] = (b_out_r[s] == '0) && upd_quiet[s];
    end
  end

  assign o_commit_valid   = pop;
  assign o_commit_slot    = slot;
  assign o_overflow_valid = pop && overflow;
  assign o_overflow_slot  = slot;
  assign o_overflow_line  = line;
  assign o_zero_wr_valid  = pop && zero_wr;
  assign o_zero_wr_slot   = slot;
  assign o_idle           = (used_r == '0) && burst_idle && (b_out_r == '0) && upd_idle;

  // Assertions
  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enc_valid |-> free_entry[ENTRY_IDX_W] &&
        (enc_to_head[enc_tenant] || rest_ready[enc_tenant]));
  a_head_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> used_r[head_entry]);
  a_lane_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_open |-> open_room[lane]);
  a_b_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_b_valid |-> b_out_r[b_slot] != '0);
  a_offer_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer |-> i_info[slot].tenant == lane);

  // Each entry's tenant and its place in that tenant's order, kept for the head checks only.
  // A tenant holds at most eight entries, so a four-bit place orders them across its wrap.
  localparam int PLACE_W = ENTRY_IDX_W + 1;

  logic [COMMIT_DEPTH-1:0][TENANT_W-1:0] entry_tenant_r;
  logic [COMMIT_DEPTH-1:0][ PLACE_W-1:0] entry_place_r;
  logic [ NUM_TENANTS-1:0][ PLACE_W-1:0] next_place_r;
  logic [ NUM_TENANTS-1:0]               lane_holds;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_place_r <= '0;
    end else if (i_enc_valid) begin
      next_place_r[enc_tenant] <= next_place_r[enc_tenant] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enc_valid) begin
      entry_tenant_r[free_entry[ENTRY_IDX_W-1:0]] <= enc_tenant;
      entry_place_r[free_entry[ENTRY_IDX_W-1:0]]  <= next_place_r[enc_tenant];
    end
  end

  always_comb begin
    lane_holds = '0;
    for (int e = 0; e < COMMIT_DEPTH; e++) begin
      if (used_r[e]) begin
        lane_holds[entry_tenant_r[e]] = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_check
    a_gather_one_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gather_valid[t] |-> i_valid[gather_slot[t]] &&
          i_info[gather_slot[t]].tenant == TENANT_W'(t));
    a_head_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lane_valid[t] || rest_valid[t]) == lane_holds[t]);
    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid[t] |-> used_r[lane_entry_r[t]] &&
          entry_tenant_r[lane_entry_r[t]] == TENANT_W'(t) &&
          meta_r[lane_entry_r[t]] == lane_head_r[t]);
    a_head_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid[t] |-> lane_parked_r[t] == (i_overflow[lane_slot[t]] &&
          lane_head_r[t].tag.line >= i_park_line[lane_slot[t]]));
    a_head_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid[t] |-> i_valid[lane_slot[t]] &&
          i_info[lane_slot[t]].tenant == TENANT_W'(t) &&
          lane_head_r[t].page_zero == (i_info[lane_slot[t]].ptype == PAGE_ZERO) &&
          lane_head_r[t].last == (lane_head_r[t].tag.line == i_info[lane_slot[t]].last_line));
    a_queue_behind_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rest_valid[t] |-> lane_valid[t] || hold_r[t]);
    a_drop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_pop[t] |-> hold_r[t] &&
          i_info[rest_meta[t].tag.slot].tenant == TENANT_W'(t));
    for (genvar e = 0; e < COMMIT_DEPTH; e++) begin : g_entry
      a_head_oldest :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_valid[t] && used_r[e] && entry_tenant_r[e] == TENANT_W'(t) |->
            PLACE_W'(entry_place_r[e] - entry_place_r[lane_entry_r[t]]) <
            PLACE_W'(COMMIT_DEPTH));
    end
  end

endmodule
