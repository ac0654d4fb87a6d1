// Read address generator of one tenant. It walks one request's line range, one step per
// cycle: a zero line is offered to the zero-line queue, an exception becomes a single-beat
// read, and a run of stored slots becomes one burst up to the next zero line or exception.
// An old-line read of a partial write waits in its own register and goes first. Reads the
// scheduler issues enter a two-deep request stage whose head is the tenant's read path, so
// the next burst is staged while the head waits for its grant.
module imc_hot_rd_gen
  import imc_pkg::*;
  import imc_hot_pkg::*;
#(
    parameter int TENANT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request load
    input  logic              i_load,
    input  logic [SLOT_W-1:0] i_load_slot,
    // Only some fields of the request context are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_info_t         i_load_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_busy,

    // Old-line read of a partial write
    input  logic                   i_old_load,
    input  burst_t                 i_old_burst,
    input  logic [CHUNK_PTR_W-1:0] i_old_addr,
    output logic                   o_old_busy,

    // Read step offered to the scheduler
    output logic                 o_read_want,
    output logic [MEM_LEN_W-1:0] o_read_beats,
    output burst_t               o_read_burst,
    input  logic                 i_read_go,
    input  logic [  BURST_W-1:0] i_read_id,

    // Zero step offered to the scheduler
    output logic                o_zero_want,
    output logic [  SLOT_W-1:0] o_zero_slot,
    output logic [   BUF_W-1:0] o_zero_buf_idx,
    input  logic                i_zero_go,

    // Read path
    output logic     o_mem_rd_valid,
    input  logic     i_mem_rd_ready,
    output mem_req_t o_mem_rd,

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
  logic       [LINES_PER_PAGE-1:0]             cur_zero_map_r;
  logic       [LINES_PER_PAGE-1:0]             cur_exc_map_r;
  logic       [       MAX_EXC-1:0][LINE_W-1:0] cur_exc_line_r;
  logic       [   EXC_COUNT_W-1:0]             cur_exc_count_r;
  slot_size_e                                  cur_size_r;
  logic       [   CHUNK_PTR_W-1:0]             cur_chunk_r;

  logic       [LINES_PER_PAGE-1:0]             load_exc_map;

  always_comb begin
    load_exc_map = '0;
    for (int k = 0; k < MAX_EXC; k++) begin
      if (EXC_COUNT_W'(k) < i_load_info.exc_count) begin
        load_exc_map[i_load_info.exc_line[k]] = 1'b1;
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

  // Old-line register
  logic                   old_valid_r;
  burst_t                 old_burst_r;
  logic [CHUNK_PTR_W-1:0] old_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_valid_r <= 1'b0;
    end else if (i_old_load) begin
      old_valid_r <= 1'b1;
    end else if (i_read_go) begin
      old_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_old_load) begin
      old_burst_r <= i_old_burst;
      old_addr_r  <= i_old_addr;
    end
  end

  assign o_old_busy = old_valid_r;

  // Request stage
  // The head is the read path's request register. An issued read goes to the head when the
  // head is empty or leaves in this cycle with nothing behind it, otherwise behind the head.
  logic     head_valid_r;
  logic     next_valid_r;
  mem_req_t next_r;
  mem_req_t issue_req;
  logic     head_leave;
  logic     to_head;

  assign head_leave = head_valid_r && i_mem_rd_ready;
  assign to_head    = !head_valid_r || (head_leave && !next_valid_r);

  // Offered step
  logic   host_read;
  burst_t host_burst;

  assign host_read = cur_valid_r && !cur_zero;

  always_comb begin
    host_burst            = '0;
    host_burst.slot       = cur_slot_r;
    host_burst.first_line = cur_line_r;
    host_burst.last_line  = step_end;
    host_burst.size       = step_size;
    host_burst.tenant     = TENANT_W'(TENANT);
    host_burst.buf_idx    = cur_buf_base_r + BUF_W'(cur_line_r - cur_first_r);
  end

  assign o_read_want  = !next_valid_r && (old_valid_r || host_read);
  assign o_read_beats = old_valid_r ? MEM_LEN_W'(1) : step_beats;
  assign o_read_burst = old_valid_r ? old_burst_r : host_burst;

  always_comb begin
    issue_req        = '0;
    issue_req.addr   = {old_valid_r ? old_addr_r : step_addr, 6'd0};
    issue_req.len    = old_valid_r ? '0 : step_beats - 1'b1;
    issue_req.tenant = TENANT_W'(TENANT);
    issue_req.mclass = CLASS_DATA;
    issue_req.bg     = 1'b0;
    issue_req.ctx    = MEM_CTX_W'(i_read_id);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      if (i_read_go && to_head) begin
        head_valid_r <= 1'b1;
      end else if (head_leave) begin
        head_valid_r <= next_valid_r;
      end
      if (i_read_go && !to_head) begin
        next_valid_r <= 1'b1;
      end else if (head_leave) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_go && to_head) begin
      o_mem_rd <= issue_req;
    end else if (head_leave && next_valid_r) begin
      o_mem_rd <= next_r;
    end
    if (i_read_go && !to_head) begin
      next_r <= issue_req;
    end
  end

  assign o_mem_rd_valid = head_valid_r;

  // Zero step
  assign o_zero_want    = cur_valid_r && cur_zero;
  assign o_zero_slot    = cur_slot_r;
  assign o_zero_buf_idx = cur_buf_base_r + BUF_W'(cur_line_r - cur_first_r);

  // Request walk
  logic advance;

  assign advance = (i_read_go && !old_valid_r) || i_zero_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (i_load) begin
      cur_valid_r <= 1'b1;
    end else if (advance && (step_end == cur_last_r)) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      cur_slot_r      <= i_load_slot;
      cur_line_r      <= i_load_info.first_line;
      cur_first_r     <= i_load_info.first_line;
      cur_last_r      <= i_load_info.last_line;
      cur_buf_base_r  <= i_load_info.buf_base;
      cur_zero_map_r  <= (i_load_info.ptype == PAGE_ZERO) ? '1 : i_load_info.zero_map;
      cur_exc_map_r   <= load_exc_map;
      cur_exc_line_r  <= i_load_info.exc_line;
      cur_exc_count_r <= i_load_info.exc_count;
      cur_size_r      <= i_load_info.slot_size;
      cur_chunk_r     <= i_load_info.chunk_ptr;
    end else if (advance) begin
      cur_line_r <= step_end + 1'b1;
    end
  end

  assign o_busy = cur_valid_r;
  assign o_idle = !cur_valid_r && !old_valid_r && !head_valid_r && !next_valid_r;

  // Assertions
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_rd_tenant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid |-> o_mem_rd.tenant == TENANT_W'(TENANT));
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> head_valid_r);
  a_go_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_go |-> o_read_want);
  a_zero_go_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_go |-> o_zero_want);
  a_old_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_old_load |-> !old_valid_r);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !cur_valid_r);
  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_go && !old_valid_r |-> step_end >= cur_line_r && step_end <= cur_last_r);

endmodule
