// Read data path. R beats are queued in a beat buffer in arrival order, and a beat that
// finds the buffer empty and the head free goes straight to the head. The head beat is
// taken apart one slot per cycle and decoded, and zero lines from the address generators
// fill the cycles with no beat, or go first once they have waited. Decoded host lines go to the read buffer, old lines of
// partial writes go back to the write sequencer. Each beat's line range is worked out as it
// arrives and kept with its descriptor, so loading the head is a select.
module imc_hot_rd_data
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // R beats
    input logic       i_mem_rdata_valid,
    input mem_rdata_t i_mem_rdata,

    // Burst records and their release
    input  burst_t [NUM_BURSTS-1:0] i_bursts,
    output logic                    o_beat_release,
    output logic   [  TENANT_W-1:0] o_beat_release_tenant,
    output logic                    o_burst_release_valid,
    output logic   [   BURST_W-1:0] o_burst_release_id,

    // Zero lines
    input  logic                i_zero_valid,
    output logic                o_zero_ready,
    input  logic [  SLOT_W-1:0] i_zero_slot,
    input  logic [TENANT_W-1:0] i_zero_tenant,
    input  logic [   BUF_W-1:0] i_zero_buf_idx,

    // Read buffer write
    output logic                o_rbuf_wr_valid,
    output logic [TENANT_W-1:0] o_rbuf_wr_tenant,
    output logic [   BUF_W-1:0] o_rbuf_wr_idx,
    output logic [  DATA_W-1:0] o_rbuf_wr_data,

    // Line events for the request table
    output logic              o_line_valid,
    output logic              o_line_host,
    output logic              o_line_mem_err,
    output logic              o_line_bad,
    output logic [SLOT_W-1:0] o_line_slot,

    // Old lines for partial writes
    output logic                o_old_valid,
    output logic [    LE_W-1:0] o_old_entry,
    output logic [TENANT_W-1:0] o_old_tenant,
    output logic                o_old_bad,
    output logic [  DATA_W-1:0] o_old_line,

    // Counters
    output logic [NUM_TENANTS-1:0] o_cnt_hot_line_rd,
    output logic [NUM_TENANTS-1:0] o_cnt_zero_line_rd,

    output logic o_idle
);

  localparam int PTR_W = $clog2(BEAT_BUF_DEPTH);

  typedef struct packed {
    logic [BURST_W-1:0]   burst;
    logic [MEM_LEN_W-1:0] beat;
    logic                 last;
    logic                 err;
    logic [LINE_W-1:0]    lo;
    logic [LINE_W-1:0]    hi;
  } beat_desc_t;

  // Beat buffer
  logic       [  PTR_W-1:0] wr_ptr_r;
  logic       [  PTR_W-1:0] rd_ptr_r;
  logic       [    PTR_W:0] count_r;
  // Beat records in two halves, by the top pointer bit, so that neither exceeds the flow's
  // limit for a register array and both stay flops, which the head load reads in its own cycle
  localparam int DESC_HALF = BEAT_BUF_DEPTH / 2;

  beat_desc_t               desc_lo_r    [DESC_HALF];
  beat_desc_t               desc_hi_r    [DESC_HALF];
  beat_desc_t               desc_at_rd;
  logic                     head_read;
  logic                     bypass;
  logic                     buffer_write;
  logic       [ DATA_W-1:0] ram_data;
  logic       [ DATA_W-1:0] head_data;
  beat_desc_t               arrive_desc;

  // Line range of an arriving beat
  // A beat other than the first starts on its slot boundary, and only the last one can end
  // before its boundary, so we need one short add and one compare instead of the full range.
  slot_size_e               arrive_size;
  logic       [ LINE_W-1:0] arrive_first;
  logic       [ LINE_W-1:0] arrive_last;
  logic       [        1:0] arrive_shift;
  logic       [ LINE_W-1:0] arrive_base;
  logic       [MEM_LEN_W:0] arrive_index;
  logic       [ LINE_W-1:0] arrive_start;
  logic       [ LINE_W-1:0] arrive_end;

  always_comb begin
    arrive_size = i_bursts[BURST_W'(i_mem_rdata.ctx)].size;
    arrive_first = i_bursts[BURST_W'(i_mem_rdata.ctx)].first_line;
    arrive_last = i_bursts[BURST_W'(i_mem_rdata.ctx)].last_line;
    arrive_shift = lines_per_beat_shift(arrive_size);
    arrive_base = arrive_first >> arrive_shift;
    arrive_index = (MEM_LEN_W + 1)'(arrive_base) + (MEM_LEN_W + 1)'(i_mem_rdata.beat);
    arrive_start = (arrive_base + LINE_W'(i_mem_rdata.beat)) << arrive_shift;
    arrive_end = arrive_start | ((LINE_W'(1) << arrive_shift) - 1'b1);

    arrive_desc = '{
        burst: BURST_W'(i_mem_rdata.ctx),
        beat: i_mem_rdata.beat,
        last: i_mem_rdata.last,
        err: (i_mem_rdata.resp != RESP_OKAY),
        lo: arrive_first,
        hi: arrive_last
    };
    if (i_mem_rdata.beat != '0) begin
      arrive_desc.lo = arrive_start;
    end
    if (arrive_index < (MEM_LEN_W + 1)'(arrive_last >> arrive_shift)) begin
      arrive_desc.hi = arrive_end;
    end
  end

  assign buffer_write = i_mem_rdata_valid && !bypass;

  imc_ram_1r1w #(
      .DEPTH(BEAT_BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_beats (
      .i_clk    (i_clk),
      .i_wr_en  (buffer_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_mem_rdata.data),
      .i_wr_mask('1),
      .i_rd_en  (head_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (buffer_write && !wr_ptr_r[PTR_W-1]) begin
      desc_lo_r[wr_ptr_r[PTR_W-2:0]] <= arrive_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buffer_write && wr_ptr_r[PTR_W-1]) begin
      desc_hi_r[wr_ptr_r[PTR_W-2:0]] <= arrive_desc;
    end
  end

  assign desc_at_rd = rd_ptr_r[PTR_W-1] ? desc_hi_r[rd_ptr_r[PTR_W-2:0]] :
      desc_lo_r[rd_ptr_r[PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (buffer_write) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (head_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(buffer_write) - (PTR_W + 1)'(head_read);
    end
  end

  // Head beat, taken apart one slot per cycle
  logic                    head_valid_r;
  logic                    head_bypass_r;
  logic       [DATA_W-1:0] head_bypass_data_r;
  // The head keeps whole records, though the beat number and line range are used at load.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_desc_t              head_desc_r;
  burst_t                  head_burst_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [LINE_W-1:0] head_line_r;
  logic       [LINE_W-1:0] head_end_r;
  logic                    head_step;
  logic                    head_finish;

  // Beat about to be loaded
  beat_desc_t              next_desc;
  burst_t                  next_burst;

  assign next_desc  = (count_r == '0) ? arrive_desc : desc_at_rd;
  assign next_burst = i_bursts[next_desc.burst];

  // Full line range of the beat about to be loaded, for the assertions only
  logic [                 1:0] check_shift;
  logic [LINE_W+MEM_LEN_W-1:0] check_lo_wide;
  logic [LINE_W+MEM_LEN_W-1:0] check_hi_wide;
  logic [          LINE_W-1:0] check_lo;
  logic [          LINE_W-1:0] check_hi;

  always_comb begin
    check_shift = lines_per_beat_shift(next_burst.size);
    check_lo_wide = ((LINE_W + MEM_LEN_W)'(next_burst.first_line >> check_shift) +
                     (LINE_W + MEM_LEN_W)'(next_desc.beat)) << check_shift;
    check_hi_wide = check_lo_wide + ((LINE_W + MEM_LEN_W)'(1) << check_shift) - 1'b1;
    check_lo = next_burst.first_line;
    check_hi = next_burst.last_line;
    if (check_lo_wide > (LINE_W + MEM_LEN_W)'(next_burst.first_line)) begin
      check_lo = LINE_W'(check_lo_wide);
    end
    if (check_hi_wide < (LINE_W + MEM_LEN_W)'(next_burst.last_line)) begin
      check_hi = LINE_W'(check_hi_wide);
    end
  end

  assign head_finish = head_step && (head_line_r == head_end_r);
  assign head_read   = (count_r != '0) && (!head_valid_r || head_finish);
  assign bypass      = i_mem_rdata_valid && (count_r == '0) && (!head_valid_r || head_finish);
  assign head_data   = head_bypass_r ? head_bypass_data_r : ram_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_read || bypass) begin
      head_valid_r <= 1'b1;
    end else if (head_finish) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_read || bypass) begin
      head_desc_r   <= next_desc;
      head_burst_r  <= next_burst;
      head_line_r   <= next_desc.lo;
      head_end_r    <= next_desc.hi;
      head_bypass_r <= bypass;
    end else if (head_step) begin
      head_line_r <= head_line_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bypass) begin
      head_bypass_data_r <= i_mem_rdata.data;
    end
  end

  // Slot extract
  logic [       5:0] slot_byte;
  logic [DATA_W-1:0] slot_bits;

  always_comb begin
    case (head_burst_r.size)
      SLOT_16: slot_byte = {head_line_r[1:0], 4'd0};
      SLOT_32: slot_byte = {head_line_r[0], 5'd0};
      default: slot_byte = '0;
    endcase
    slot_bits = head_data >> {slot_byte, 3'd0};
  end

  // Zero lines wait in a short queue, so the address generator can run ahead of them
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TENANT_W-1:0] tenant;
    logic [BUF_W-1:0]    buf_idx;
  } zero_op_t;

  localparam int ZERO_DEPTH = 4;

  localparam int ZERO_COUNT_W = $clog2(ZERO_DEPTH + 1);
  localparam int ZERO_WAIT_LIMIT = 16;
  localparam int ZERO_WAIT_W = $clog2(ZERO_WAIT_LIMIT + 1);

  zero_op_t                    zero_in;
  zero_op_t                    zero_out;
  logic                        zero_valid;
  logic                        zero_take;
  logic     [ZERO_COUNT_W-1:0] zero_count;
  logic     [ ZERO_WAIT_W-1:0] zero_wait_r;
  logic                        zero_first;

  assign zero_in = '{slot: i_zero_slot, tenant: i_zero_tenant, buf_idx: i_zero_buf_idx};

  imc_fifo #(
      .WIDTH($bits(zero_op_t)),
      .DEPTH(ZERO_DEPTH)
  ) u_zero_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_zero_valid),
      .o_ready(o_zero_ready),
      .i_data (zero_in),
      .o_valid(zero_valid),
      .i_ready(zero_take),
      .o_data (zero_out),
      .o_count(zero_count)
  );

  // Zero lines take the decoder ahead of the head beat when the queue is full or its head has
  // waited ZERO_WAIT_LIMIT cycles, because a steady stream of other tenants' beats would
  // otherwise hold them forever. The head beat then waits, and its room is already reserved.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_wait_r <= '0;
    end else if (!zero_valid || zero_take) begin
      zero_wait_r <= '0;
    end else if (zero_wait_r != ZERO_WAIT_W'(ZERO_WAIT_LIMIT)) begin
      zero_wait_r <= zero_wait_r + 1'b1;
    end
  end

  assign zero_first = zero_valid && ((zero_count == ZERO_COUNT_W'(ZERO_DEPTH)) ||
                                     (zero_wait_r == ZERO_WAIT_W'(ZERO_WAIT_LIMIT)));

  // Decoder input: beats first, zero lines in the gaps
  dec_tag_t                dec_in_tag;
  logic                    dec_in_valid;
  slot_size_e              dec_in_size;
  logic       [DATA_W-1:0] dec_in_slot;

  assign head_step    = head_valid_r && !zero_first;
  assign zero_take    = zero_valid && (!head_valid_r || zero_first);
  assign dec_in_valid = head_valid_r || zero_valid;

  always_comb begin
    dec_in_tag = '0;
    if (head_step) begin
      dec_in_tag.rmw     = head_burst_r.rmw;
      dec_in_tag.mem_err = head_desc_r.err;
      dec_in_tag.slot    = head_burst_r.slot;
      dec_in_tag.entry   = head_burst_r.entry;
      dec_in_tag.tenant  = head_burst_r.tenant;
      dec_in_tag.buf_idx = head_burst_r.buf_idx + BUF_W'(head_line_r - head_burst_r.first_line);
      dec_in_size        = head_burst_r.size;
      dec_in_slot        = slot_bits;
    end else begin
      dec_in_tag.zero    = 1'b1;
      dec_in_tag.slot    = zero_out.slot;
      dec_in_tag.tenant  = zero_out.tenant;
      dec_in_tag.buf_idx = zero_out.buf_idx;
      dec_in_size        = SLOT_64;
      dec_in_slot        = '0;
    end
  end

  // Decoder
  logic                  dec_valid;
  dec_tag_t              dec_tag;
  logic                  dec_bad;
  logic     [DATA_W-1:0] dec_line;

  imc_hot_dec #(
      .TAG_W(DEC_TAG_W)
  ) u_dec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (dec_in_valid),
      .i_tag      (dec_in_tag),
      .i_slot_size(dec_in_size),
      .i_slot     (dec_in_slot),
      .o_valid    (dec_valid),
      .o_tag      (dec_tag),
      .o_bad      (dec_bad),
      .o_line     (dec_line)
  );

  // Burst release after the last line of its last beat
  assign o_beat_release        = head_finish;
  assign o_beat_release_tenant = head_burst_r.tenant;
  assign o_burst_release_valid = head_finish && head_desc_r.last;
  assign o_burst_release_id    = head_desc_r.burst;

  // Outputs
  assign o_rbuf_wr_valid       = dec_valid && !dec_tag.rmw;
  assign o_rbuf_wr_tenant      = dec_tag.tenant;
  assign o_rbuf_wr_idx         = dec_tag.buf_idx;
  assign o_rbuf_wr_data        = dec_line;

  assign o_line_valid          = dec_valid;
  assign o_line_host           = !dec_tag.rmw;
  assign o_line_mem_err        = dec_tag.mem_err;
  assign o_line_bad            = dec_bad;
  assign o_line_slot           = dec_tag.slot;

  assign o_old_valid           = dec_valid && dec_tag.rmw;
  assign o_old_entry           = dec_tag.entry;
  assign o_old_tenant          = dec_tag.tenant;
  assign o_old_bad             = dec_bad || dec_tag.mem_err;
  assign o_old_line            = dec_line;

  always_comb begin
    o_cnt_hot_line_rd  = '0;
    o_cnt_zero_line_rd = '0;
    if (dec_valid && !dec_tag.rmw) begin
      if (dec_tag.zero) begin
        o_cnt_zero_line_rd[dec_tag.tenant] = 1'b1;
      end else begin
        o_cnt_hot_line_rd[dec_tag.tenant] = 1'b1;
      end
    end
  end

  assign o_idle = (count_r == '0) && !head_valid_r && !zero_valid;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buffer_write |-> count_r < (PTR_W + 1)'(BEAT_BUF_DEPTH) || head_read);
  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> !head_read);
  a_range_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_read || bypass |-> next_desc.lo == check_lo && next_desc.hi == check_hi);
  a_zero_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_valid |-> ##[0:ZERO_WAIT_LIMIT] zero_take);
  a_line_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r |-> head_line_r <= head_end_r);

endmodule
