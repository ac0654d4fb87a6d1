// Copy stage of one decompressor lane. A chunk's match source is read from the history
// in the cycle it is accepted, and the next cycle assembles up to 8 output bytes from its
// literals, the history and a 16-byte window of the latest output in flops. The window
// covers every byte that the history cannot return yet, and offsets of 8 or less repeat
// the bytes just before the match. Finished words go to the history, finished lines out.
module imc_cold_dec_copy
  import imc_cold_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  input  logic       i_chunk_valid,
  output logic       o_chunk_ready,
  input  dec_chunk_t i_chunk,

  input logic [1:0] i_line_room,

  output logic                  o_line_valid,
  output logic [    WORD_W-1:0] o_line_data,
  output logic [WORD_IDX_W-1:0] o_line_index,
  output logic                  o_idle
);

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_LIT,
    SRC_WINDOW,
    SRC_HISTORY
  } source_e;

  localparam int VECTOR_BYTES = 32;
  localparam int SEL_W = 5;

  // Offsets up to 8 repeat: byte i of the match reads i mod offset past the start
  // The remainder comes from a table rather than repeated subtraction, which was a chain of
  // eight compares and subtracts from the chunk register into the select registers.
  function automatic logic [2:0] repeat_index(input logic [2:0] index, input logic [3:0] offset);
    logic [7:0][2:0] remainder;
    case (offset)
      4'd1: remainder = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};
      4'd2: remainder = {3'd1, 3'd0, 3'd1, 3'd0, 3'd1, 3'd0, 3'd1, 3'd0};
      4'd3: remainder = {3'd1, 3'd0, 3'd2, 3'd1, 3'd0, 3'd2, 3'd1, 3'd0};
      4'd4: remainder = {3'd3, 3'd2, 3'd1, 3'd0, 3'd3, 3'd2, 3'd1, 3'd0};
      4'd5: remainder = {3'd2, 3'd1, 3'd0, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
      4'd6: remainder = {3'd1, 3'd0, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
      4'd7: remainder = {3'd0, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
      default: remainder = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
    endcase
    return remainder[index];
  endfunction

  // Stage B registers
  logic b_valid_r;
  logic [LEN_W-1:0] b_pos_r;
  logic [CHUNK_COUNT_W-1:0] b_count_r;
  logic [CHUNK_BYTES-1:0][7:0] b_lit_r;
  logic [2:0] b_src_lo_r;
  source_e [CHUNK_BYTES-1:0] b_kind_r;
  logic [CHUNK_BYTES-1:0][SEL_W-1:0] b_sel_r;
  logic b_line_done;

  // Accept
  logic accept;
  logic [LEN_W-1:0] match_pos;
  logic [LEN_W-1:0] source_pos;
  logic [HIST_ADDR_W-1:0] source_word;

  assign b_line_done   = b_valid_r && ((LEN_W'(b_pos_r[5:0]) + LEN_W'(b_count_r)) >= LEN_W'(WORD_BYTES));
  assign o_chunk_ready = b_line_done ? (i_line_room >= 2'd2) : (i_line_room >= 2'd1);
  assign accept = i_chunk_valid && o_chunk_ready;
  assign match_pos = i_chunk.out_pos + LEN_W'(i_chunk.lit_count);
  assign source_pos = match_pos - i_chunk.offset;
  assign source_word = HIST_ADDR_W'(source_pos >> 3);

  // Byte sources of the chunk
  // A repeating match reads from 16 + lit_count - offset onward, so that part is shared by
  // every byte and only the remainder is added per byte.
  source_e [CHUNK_BYTES-1:0] kind;
  logic [CHUNK_BYTES-1:0][SEL_W-1:0] sel;
  logic short_offset;
  logic [SEL_W-1:0] repeat_base;

  assign short_offset = i_chunk.offset <= LEN_W'(CHUNK_BYTES);
  assign repeat_base  = SEL_W'(WINDOW_BYTES) + SEL_W'(i_chunk.lit_count) - SEL_W'(i_chunk.offset);

  always_comb begin
    for (int j = 0; j < CHUNK_BYTES; j++) begin
      logic [LEN_W-1:0] index;
      logic [SEL_W-1:0] vector_index;
      index = LEN_W'(j) - LEN_W'(i_chunk.lit_count);
      vector_index = '0;
      kind[j] = SRC_NONE;
      sel[j] = '0;
      if (j < int'(i_chunk.lit_count)) begin
        kind[j] = SRC_LIT;
        sel[j]  = SEL_W'(j);
      end else if (index < LEN_W'(i_chunk.match_count)) begin
        if (short_offset) begin
          vector_index = repeat_base + SEL_W'(repeat_index(index[2:0], i_chunk.offset[3:0]));
        end else begin
          vector_index = SEL_W'(WINDOW_BYTES + j) - SEL_W'(i_chunk.offset);
        end
        if (i_chunk.offset <= LEN_W'(WINDOW_BYTES + j)) begin
          kind[j] = SRC_WINDOW;
          sel[j]  = vector_index;
        end else begin
          kind[j] = SRC_HISTORY;
          sel[j]  = SEL_W'(index[2:0]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      b_pos_r    <= i_chunk.out_pos;
      b_count_r  <= i_chunk.lit_count + i_chunk.match_count;
      b_lit_r    <= i_chunk.lit_bytes;
      b_src_lo_r <= source_pos[2:0];
      b_kind_r   <= kind;
      b_sel_r    <= sel;
    end
  end

  // History, in two copies so one read returns any 8 bytes
  logic hist_wr_en;
  logic [HIST_ADDR_W-1:0] hist_wr_addr;
  logic [63:0] hist_wr_data;
  logic [63:0] hist_lo_data;
  logic [63:0] hist_hi_data;

  imc_ram_1r1w #(
    .DEPTH(HIST_WORDS),
    .WIDTH(64)
  ) u_hist_lo (
    .i_clk    (i_clk),
    .i_wr_en  (hist_wr_en),
    .i_wr_addr(hist_wr_addr),
    .i_wr_data(hist_wr_data),
    .i_wr_mask({64{1'b1}}),
    .i_rd_en  (accept),
    .i_rd_addr(source_word),
    .o_rd_data(hist_lo_data)
  );

  imc_ram_1r1w #(
    .DEPTH(HIST_WORDS),
    .WIDTH(64)
  ) u_hist_hi (
    .i_clk    (i_clk),
    .i_wr_en  (hist_wr_en),
    .i_wr_addr(hist_wr_addr),
    .i_wr_data(hist_wr_data),
    .i_wr_mask({64{1'b1}}),
    .i_rd_en  (accept),
    .i_rd_addr(source_word + 1'b1),
    .o_rd_data(hist_hi_data)
  );

  // Stage B: assemble the bytes
  logic [WINDOW_BYTES-1:0][7:0] window_r;
  logic [VECTOR_BYTES-1:0][7:0] vector;
  logic [ CHUNK_BYTES-1:0][7:0] history_bytes;
  logic [ CHUNK_BYTES-1:0][7:0] out_bytes;

  assign vector        = {64'd0, b_lit_r, window_r};
  assign history_bytes = 64'({hist_hi_data, hist_lo_data} >> (8 * int'(b_src_lo_r)));

  always_comb begin
    for (int j = 0; j < CHUNK_BYTES; j++) begin
      case (b_kind_r[j])
        SRC_LIT:     out_bytes[j] = b_lit_r[j];
        SRC_WINDOW:  out_bytes[j] = vector[b_sel_r[j]];
        SRC_HISTORY: out_bytes[j] = history_bytes[b_sel_r[j][2:0]];
        default:     out_bytes[j] = 8'd0;
      endcase
    end
  end

  // Window, line and history updates
  logic [WINDOW_BYTES-1:0][7:0] window_next;
  logic [WORD_W-1:0] line_r;
  logic [2*WORD_W-1:0] place_data;
  logic [WORD_W-1:0] place_mask;
  logic [WORD_W-1:0] line_merged;
  logic line_complete;
  logic word_complete;

  assign window_next = (8 * WINDOW_BYTES)'({out_bytes, window_r} >> (8 * int'(b_count_r)));
  assign place_data = (2 * WORD_W)'(out_bytes) << (8 * int'(b_pos_r[5:0]));
  assign place_mask    = WORD_W'({64{1'b1}} >> (8 * (CHUNK_BYTES - int'(b_count_r))))
                       << (8 * int'(b_pos_r[5:0]));
  assign line_merged = (line_r & ~place_mask) | (place_data[WORD_W-1:0] & place_mask);
  assign line_complete = b_line_done;
  assign word_complete = b_valid_r && ((4'(b_pos_r[2:0]) + b_count_r) >= 4'd8);
  assign hist_wr_en = word_complete;
  assign hist_wr_addr = b_pos_r[POS_W-1:3];
  assign hist_wr_data = line_merged[64*int'(b_pos_r[5:3])+:64];

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      window_r <= window_next;
      line_r   <= line_complete ? place_data[2*WORD_W-1:WORD_W] : line_merged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line_valid <= 1'b0;
    end else begin
      o_line_valid <= line_complete && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_complete) begin
      o_line_data  <= line_merged;
      o_line_index <= b_pos_r[POS_W-1:6];
    end
  end

  assign o_idle = !b_valid_r && !o_line_valid;

  // verilog_format: off
  // Assertions
  a_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> (b_count_r != '0) && (b_count_r <= CHUNK_COUNT_W'(CHUNK_BYTES)));
  a_in_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> (b_pos_r + LEN_W'(b_count_r)) <= LEN_W'(BLOCK_BYTES));
  a_source_in_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (i_chunk.match_count != '0) |-> i_chunk.offset <= match_pos);
  a_window_select: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> b_kind_r[0] != SRC_NONE);
  // verilog_format: on

endmodule
