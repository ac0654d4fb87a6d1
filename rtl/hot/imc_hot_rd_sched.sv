// Read address generation. One request at a time walks its line range, one step per
// cycle: a zero line goes to the zero-line queue, an exception becomes a single-beat read,
// and a run of stored slots becomes one burst up to the next zero line or exception.
// Old-line reads for partial writes share the port and go first. A read that arrives while
// the generator is idle and nothing else waits is loaded in its acceptance cycle. A read is
// issued only when the beat buffer has room for all its beats, so R data never needs
// backpressure.
module imc_hot_rd_sched
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests waiting for the read engine
    input  req_info_t [NUM_SLOTS-1:0] i_info,
    input  logic      [NUM_SLOTS-1:0] i_rd_pending,
    output logic                      o_take_valid,
    output logic      [   SLOT_W-1:0] o_take_slot,
    input  logic                      i_new_valid,
    input  logic      [   SLOT_W-1:0] i_new_slot,
    input  req_info_t                 i_new_info,
    output logic                      o_new_take,

    // Old-line reads for partial writes
    input  logic              i_rmw_valid,
    output logic              o_rmw_ready,
    input  logic [SLOT_W-1:0] i_rmw_slot,
    input  logic [  LE_W-1:0] i_rmw_entry,
    input  logic [LINE_W-1:0] i_rmw_line,

    // Zero lines
    output logic                o_zero_valid,
    input  logic                i_zero_ready,
    output logic [  SLOT_W-1:0] o_zero_slot,
    output logic [TENANT_W-1:0] o_zero_tenant,
    output logic [   BUF_W-1:0] o_zero_buf_idx,

    // Memory reads
    output logic     o_mem_rd_valid,
    input  logic     i_mem_rd_ready,
    output mem_req_t o_mem_rd,

    // Outstanding bursts and beat buffer credits
    output burst_t [NUM_BURSTS-1:0] o_bursts,
    input  logic                    i_beat_release,
    input  logic                    i_burst_release_valid,
    input  logic   [   BURST_W-1:0] i_burst_release_id,

    output logic o_idle
);

  localparam int LINE_EXT_W = LINE_W + 2;

  // Request under address generation
  logic                                        cur_valid_r;
  logic       [        SLOT_W-1:0]             cur_slot_r;
  logic       [        LINE_W-1:0]             cur_line_r;
  logic       [        LINE_W-1:0]             cur_last_r;
  logic       [        LINE_W-1:0]             cur_first_r;
  logic       [         BUF_W-1:0]             cur_buf_base_r;
  logic       [      TENANT_W-1:0]             cur_tenant_r;
  logic       [LINES_PER_PAGE-1:0]             cur_zero_map_r;
  logic       [LINES_PER_PAGE-1:0]             cur_exc_map_r;
  logic       [       MAX_EXC-1:0][LINE_W-1:0] cur_exc_line_r;
  logic       [   EXC_COUNT_W-1:0]             cur_exc_count_r;
  slot_size_e                                  cur_size_r;
  logic       [   CHUNK_PTR_W-1:0]             cur_chunk_r;

  // Pick the next request
  logic                                        arb_valid;
  logic       [        SLOT_W-1:0]             arb_slot;
  logic                                        load;
  logic       [     NUM_SLOTS-1:0]             arb_grant;

  imc_rr_arb #(
      .N(NUM_SLOTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rd_pending),
      .i_take     (load),
      .o_valid    (arb_valid),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_slot)
  );

  logic              load_new;
  logic [SLOT_W-1:0] load_slot;

  assign load         = arb_valid && !cur_valid_r;
  assign load_new     = i_new_valid && !arb_valid && !cur_valid_r;
  assign o_take_valid = load;
  assign o_take_slot  = arb_slot;
  assign o_new_take   = load_new;
  assign load_slot    = load_new ? i_new_slot : arb_slot;

  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t                      load_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LINES_PER_PAGE-1:0] load_exc_map;

  always_comb begin
    load_info    = load_new ? i_new_info : i_info[arb_slot];
    load_exc_map = '0;
    for (int k = 0; k < MAX_EXC; k++) begin
      if (EXC_COUNT_W'(k) < load_info.exc_count) begin
        load_exc_map[load_info.exc_line[k]] = 1'b1;
      end
    end
  end

  // Output registers
  logic out_free;
  logic zero_free;

  assign out_free  = !o_mem_rd_valid || i_mem_rd_ready;
  assign zero_free = !o_zero_valid || i_zero_ready;

  // Beat buffer credits and burst ids
  logic [  CREDIT_W-1:0] credit_r;
  logic [NUM_BURSTS-1:0] burst_free_r;
  logic                  burst_found;
  logic [   BURST_W-1:0] burst_id;

  always_comb begin
    burst_found = 1'b0;
    burst_id    = '0;
    for (int b = NUM_BURSTS - 1; b >= 0; b--) begin
      if (burst_free_r[b]) begin
        burst_found = 1'b1;
        burst_id    = BURST_W'(b);
      end
    end
  end

  // Step of the current request
  logic                            cur_zero;
  logic       [           EXC_W:0] cur_exc;
  logic       [LINES_PER_PAGE-1:0] special_after;
  logic       [          LINE_W:0] next_special;
  logic       [               1:0] shift;
  logic       [    LINE_EXT_W-1:0] cap_line;
  logic       [        LINE_W-1:0] run_end;
  logic       [        LINE_W-1:0] step_end;
  logic       [     MEM_LEN_W-1:0] step_beats;
  logic       [   CHUNK_PTR_W-1:0] step_addr;
  slot_size_e                      step_size;
  logic                            step_read;

  assign cur_zero = cur_zero_map_r[cur_line_r];
  assign cur_exc  = exc_lookup(cur_exc_line_r, cur_exc_count_r, cur_line_r);
  assign shift    = lines_per_beat_shift(cur_size_r);

  always_comb begin
    for (int l = 0; l < LINES_PER_PAGE; l++) begin
      special_after[l] = (cur_zero_map_r[l] || cur_exc_map_r[l]) && (LINE_W'(l) > cur_line_r);
    end
    next_special = (LINE_W + 1)'(LINES_PER_PAGE);
    for (int l = LINES_PER_PAGE - 1; l >= 0; l--) begin
      if (special_after[l]) begin
        next_special = (LINE_W + 1)'(l);
      end
    end
  end

  always_comb begin
    cap_line = ((LINE_EXT_W'(cur_line_r >> shift) + LINE_EXT_W'(MAX_RD_BEATS)) << shift) -
               LINE_EXT_W'(1);
    run_end = cur_last_r;
    if (next_special <= (LINE_W + 1)'(run_end)) begin
      run_end = LINE_W'(next_special - 1'b1);
    end
    if (cap_line < LINE_EXT_W'(run_end)) begin
      run_end = LINE_W'(cap_line);
    end
  end

  always_comb begin
    step_read = !cur_zero;
    if (cur_exc[EXC_W]) begin
      step_end = cur_line_r;
      step_beats = MEM_LEN_W'(1);
      step_addr = cur_chunk_r + CHUNK_PTR_W'(exc_base_beat(cur_size_r)) +
          CHUNK_PTR_W'(cur_exc[EXC_W-1:0]);
      step_size = SLOT_64;
    end else if (cur_size_r == SLOT_0) begin
      step_end   = cur_line_r;
      step_beats = MEM_LEN_W'(1);
      step_addr  = cur_chunk_r;
      step_size  = SLOT_0;
    end else begin
      step_end = run_end;
      step_beats = MEM_LEN_W'(slot_beat(cur_size_r, run_end)) -
          MEM_LEN_W'(slot_beat(cur_size_r, cur_line_r)) + 1'b1;
      step_addr = cur_chunk_r + CHUNK_PTR_W'(slot_beat(cur_size_r, cur_line_r));
      step_size = cur_size_r;
    end
    if (cur_zero) begin
      step_end = cur_line_r;
    end
  end

  // Old-line read of a partial write
  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t                    rmw_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        EXC_W:0] rmw_exc;
  logic       [CHUNK_PTR_W-1:0] rmw_addr;
  slot_size_e                   rmw_size;
  logic                         rmw_go;

  always_comb begin
    rmw_info = i_info[i_rmw_slot];
    rmw_exc  = exc_lookup(rmw_info.exc_line, rmw_info.exc_count, i_rmw_line);
    if (rmw_exc[EXC_W]) begin
      rmw_addr = rmw_info.chunk_ptr + CHUNK_PTR_W'(exc_base_beat(rmw_info.slot_size)) +
          CHUNK_PTR_W'(rmw_exc[EXC_W-1:0]);
      rmw_size = SLOT_64;
    end else begin
      rmw_addr = rmw_info.chunk_ptr + CHUNK_PTR_W'(slot_beat(rmw_info.slot_size, i_rmw_line));
      rmw_size = rmw_info.slot_size;
    end
  end

  assign rmw_go      = i_rmw_valid && out_free && burst_found && (credit_r != '0);
  assign o_rmw_ready = rmw_go;

  // Host read step
  logic host_read_go;
  logic host_zero_go;
  logic advance;

  assign host_read_go = cur_valid_r && step_read && !rmw_go && out_free && burst_found &&
                        (CREDIT_W'(step_beats) <= credit_r);
  assign host_zero_go = cur_valid_r && cur_zero && zero_free;
  assign advance = host_read_go || host_zero_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (load || load_new) begin
      cur_valid_r <= 1'b1;
    end else if (advance && (step_end == cur_last_r)) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load || load_new) begin
      cur_slot_r      <= load_slot;
      cur_line_r      <= load_info.first_line;
      cur_first_r     <= load_info.first_line;
      cur_last_r      <= load_info.last_line;
      cur_buf_base_r  <= load_info.buf_base;
      cur_tenant_r    <= load_info.tenant;
      cur_zero_map_r  <= (load_info.ptype == PAGE_ZERO) ? '1 : load_info.zero_map;
      cur_exc_map_r   <= load_exc_map;
      cur_exc_line_r  <= load_info.exc_line;
      cur_exc_count_r <= load_info.exc_count;
      cur_size_r      <= load_info.slot_size;
      cur_chunk_r     <= load_info.chunk_ptr;
    end else if (advance) begin
      cur_line_r <= step_end + 1'b1;
    end
  end

  // Memory read and burst record
  // A waiting old-line read blocks the host step (it needs the same port, a burst id and at
  // least one credit), so i_rmw_valid picks the record wherever a read is issued.
  burst_t new_burst;
  logic   issue;

  assign issue = rmw_go || host_read_go;

  always_comb begin
    new_burst = '0;
    if (i_rmw_valid) begin
      new_burst.rmw        = 1'b1;
      new_burst.slot       = i_rmw_slot;
      new_burst.entry      = i_rmw_entry;
      new_burst.first_line = i_rmw_line;
      new_burst.last_line  = i_rmw_line;
      new_burst.size       = rmw_size;
      new_burst.tenant     = rmw_info.tenant;
    end else begin
      new_burst.slot       = cur_slot_r;
      new_burst.first_line = cur_line_r;
      new_burst.last_line  = step_end;
      new_burst.size       = step_size;
      new_burst.tenant     = cur_tenant_r;
      new_burst.buf_idx    = cur_buf_base_r + BUF_W'(cur_line_r - cur_first_r);
    end
  end

  burst_t [NUM_BURSTS-1:0] bursts_r;

  // The first free entry is written in every cycle and is taken only when a read issues.
  // A free entry is read by nobody, and this keeps the late issue decision off the enables
  // of the whole table.
  always_ff @(posedge i_clk) begin
    if (burst_found) begin
      bursts_r[burst_id] <= new_burst;
    end
  end

  // Credits after this cycle
  logic [CREDIT_W-1:0] credit_kept;
  logic [CREDIT_W-1:0] credit_after_rmw;
  logic [CREDIT_W-1:0] credit_after_host;

  assign credit_kept       = credit_r + CREDIT_W'(i_beat_release);
  assign credit_after_rmw  = credit_kept - CREDIT_W'(1);
  assign credit_after_host = credit_kept - CREDIT_W'(step_beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mem_rd_valid <= 1'b0;
      credit_r       <= CREDIT_W'(BEAT_BUF_DEPTH);
      burst_free_r   <= '1;
    end else begin
      if (out_free) begin
        o_mem_rd_valid <= issue;
      end
      if (rmw_go) begin
        credit_r <= credit_after_rmw;
      end else if (host_read_go) begin
        credit_r <= credit_after_host;
      end else begin
        credit_r <= credit_kept;
      end
      for (int b = 0; b < NUM_BURSTS; b++) begin
        if (issue && burst_id == BURST_W'(b)) begin
          burst_free_r[b] <= 1'b0;
        end else if (i_burst_release_valid && i_burst_release_id == BURST_W'(b)) begin
          burst_free_r[b] <= 1'b1;
        end
      end
    end
  end

  // The request register is loaded whenever it is free, as its valid says whether a read
  // went out. Its enable then waits only for the port's ready.
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      o_mem_rd.addr   <= {i_rmw_valid ? rmw_addr : step_addr, 6'd0};
      o_mem_rd.len    <= i_rmw_valid ? '0 : step_beats - 1'b1;
      o_mem_rd.tenant <= new_burst.tenant;
      o_mem_rd.mclass <= CLASS_DATA;
      o_mem_rd.bg     <= 1'b0;
      o_mem_rd.ctx    <= MEM_CTX_W'(burst_id);
    end
  end

  // Zero-line queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_zero_valid <= 1'b0;
    end else if (zero_free) begin
      o_zero_valid <= host_zero_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_zero_go) begin
      o_zero_slot    <= cur_slot_r;
      o_zero_tenant  <= cur_tenant_r;
      o_zero_buf_idx <= cur_buf_base_r + BUF_W'(cur_line_r - cur_first_r);
    end
  end

  assign o_bursts = bursts_r;
  assign o_idle   = !cur_valid_r && !o_mem_rd_valid && !o_zero_valid &&
                    (burst_free_r == '1) && (credit_r == CREDIT_W'(BEAT_BUF_DEPTH));

  // Assertions
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_zero_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_zero_valid && !i_zero_ready |=> o_zero_valid && $stable(
      o_zero_buf_idx
  ));
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(BEAT_BUF_DEPTH));
  a_burst_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_release_valid |-> !burst_free_r[i_burst_release_id]);
  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arb_valid |-> arb_grant[arb_slot]);
  a_rmw_blocks_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_valid |-> !host_read_go);
  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    host_read_go |-> step_end >= cur_line_r && step_end <= cur_last_r);

endmodule
