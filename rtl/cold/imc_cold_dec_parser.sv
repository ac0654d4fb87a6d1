// Sequence parser of one decompressor lane. It keeps two stored words and reads the LZ4
// stream through a 16-byte window, so a short sequence (token, up to 8 literals and the
// offset) is taken in one cycle. It hands the copy stage chunks of at most 8 literals and
// 8 match bytes and stops with an error on anything the format or the block size forbids,
// the end-of-block rules included. The window is a register, cut from the stored words a
// cycle ahead for every step the parser can take, so the decode starts from flops.
module imc_cold_dec_parser
  import imc_cold_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_start,
  input logic [LEN_W-1:0] i_len,

  input  logic              i_word_valid,
  output logic              o_word_ready,
  input  logic [WORD_W-1:0] i_word_data,

  output logic       o_chunk_valid,
  input  logic       i_chunk_ready,
  output dec_chunk_t o_chunk,

  output logic o_finished,
  output logic o_error
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_TOKEN,
    ST_LIT_EXT,
    ST_LIT,
    ST_MATCH_EXT,
    ST_MATCH,
    ST_END,
    ST_ERROR
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [LEN_W-1:0] len_r;
  logic [IN_COUNT_W-1:0] words_total_r;
  logic [IN_COUNT_W-1:0] words_in_r;
  logic [1:0][WORD_W-1:0] slot_r;
  logic [COUNT_W-1:0] read_pos_r;
  logic [COUNT_W-1:0] out_pos_r;
  logic [COUNT_W-1:0] lit_left_r;
  logic [COUNT_W-1:0] match_left_r;
  logic [3:0] match_nibble_r;

  // Input words
  logic word_accept;
  logic [COUNT_W-1:0] read_word;
  logic draining;

  assign read_word = read_pos_r >> 6;
  assign draining = (state_r == ST_ERROR) || (state_r == ST_END);
  assign o_word_ready = (state_r != ST_IDLE) && (words_in_r < words_total_r)
                      && (draining || (COUNT_W'(words_in_r) <= read_word + 1'b1));
  assign word_accept = i_word_valid && o_word_ready;

  always_ff @(posedge i_clk) begin
    if (word_accept) begin
      slot_r[words_in_r[0]] <= i_word_data;
    end
  end

  // Window of 16 stream bytes at the read position
  // window_r and avail_r follow the words stored a cycle earlier, so a word is parsed
  // from the second cycle after it is taken. The stored words hold two words ahead of the
  // read position, which hides that cycle.
  localparam int STEP_MAX = 1 + CHUNK_BYTES + 2;
  localparam int REACH_BYTES = PARSE_BYTES + STEP_MAX;

  logic [2*WORD_W-1:0] pair;
  logic [REACH_BYTES-1:0][7:0] reach;
  logic [PARSE_BYTES-1:0][7:0] window_r;
  logic [PARSE_BYTES-1:0][7:0] window;
  logic [PARSE_BYTES-1:0][7:0] window_lit;
  logic [COUNT_W-1:0] loaded_end;
  logic [COUNT_W-1:0] avail_now;
  logic [COUNT_W-1:0] avail_r;
  logic [COUNT_W-1:0] avail;
  logic [COUNT_W-1:0] left;

  assign pair = read_word[0] ? {slot_r[0], slot_r[1]} : {slot_r[1], slot_r[0]};
  assign reach = (8 * REACH_BYTES)'(pair >> (8 * int'(read_pos_r[5:0])));
  assign loaded_end   = ({words_in_r, 6'd0} < COUNT_W'(len_r)) ? COUNT_W'({words_in_r, 6'd0})
                                                              : COUNT_W'(len_r);
  assign avail_now = loaded_end - read_pos_r;
  assign window = window_r;
  assign avail = avail_r;
  assign left = COUNT_W'(len_r) - read_pos_r;

  // Literal step, shared by the token cycle (one byte in) and later literal cycles
  logic in_token;
  logic in_token_r;
  logic [COUNT_W-1:0] base;
  logic [COUNT_W-1:0] lit_left;
  logic [3:0] match_nibble;
  logic [COUNT_W-1:0] lit_room;
  logic [COUNT_W-1:0] lit_avail;
  logic [3:0] offset_index;
  logic [15:0] offset;
  logic [COUNT_W-1:0] match_len;
  logic [COUNT_W-1:0] match_take;

  // The token state has a flop of its own, because it steers the whole window
  assign in_token = in_token_r;
  assign base = in_token ? COUNT_W'(1) : COUNT_W'(0);
  assign window_lit = in_token ? (window >> 8) : window;
  assign lit_left = in_token ? COUNT_W'(window[0][7:4]) : lit_left_r;
  assign match_nibble = in_token ? window[0][3:0] : match_nibble_r;
  assign lit_room = left - base;
  assign lit_avail = (avail > base) ? (avail - base) : '0;
  assign offset_index = (lit_left > COUNT_W'(CHUNK_BYTES)) ? 4'(CHUNK_BYTES) : lit_left[3:0];
  assign offset = {window_lit[offset_index+4'd1], window_lit[offset_index]};
  assign match_len    = (match_nibble == 4'd15) ? COUNT_W'(MIN_MATCH + NIBBLE_MAX)
                                                : COUNT_W'(match_nibble) + COUNT_W'(MIN_MATCH);
  assign match_take   = (match_len < (COUNT_W'(CHUNK_BYTES) - lit_left))
                      ? match_len : (COUNT_W'(CHUNK_BYTES) - lit_left);

  logic chunk_load;
  logic [CHUNK_COUNT_W-1:0] chunk_lit_count;
  logic [CHUNK_COUNT_W-1:0] chunk_match_count;
  logic [COUNT_W-1:0] consume;
  logic take;
  logic [COUNT_W-1:0] out_pos_nxt;
  logic [COUNT_W-1:0] lit_left_nxt;
  logic [COUNT_W-1:0] match_left_nxt;
  logic [3:0] match_nibble_nxt;
  logic advance;
  logic [COUNT_W-1:0] ext_sum;
  logic [COUNT_W-1:0] match_chunk;

  assign advance = !o_chunk_valid || i_chunk_ready;
  assign match_chunk = (match_left_r < COUNT_W'(CHUNK_BYTES)) ? match_left_r : COUNT_W'(CHUNK_BYTES);

  always_comb begin
    state_nxt        = state_r;
    chunk_load       = 1'b0;
    chunk_lit_count   = '0;
    chunk_match_count = '0;
    consume          = '0;
    take             = 1'b0;
    out_pos_nxt      = out_pos_r;
    lit_left_nxt     = lit_left_r;
    match_left_nxt   = match_left_r;
    match_nibble_nxt = match_nibble_r;
    ext_sum          = '0;

    case (state_r)
      ST_TOKEN, ST_LIT: begin
        if (in_token && (left == '0)) begin
          state_nxt = ST_ERROR;
        end else if (in_token && (avail == '0)) begin
          state_nxt = state_r;
        end else if (in_token && (window[0][7:4] == 4'd15)) begin
          // The first length byte is taken with the token, so that a run of 15 to 269
          // literals costs no cycle of its own
          ext_sum = COUNT_W'(NIBBLE_MAX) + COUNT_W'(window[1]);
          if (left < COUNT_W'(2)) begin
            state_nxt = ST_ERROR;
          end else if (avail >= COUNT_W'(2)) begin
            consume          = COUNT_W'(2);
            take             = 1'b1;
            lit_left_nxt     = ext_sum;
            match_nibble_nxt = window[0][3:0];
            if ((out_pos_r + ext_sum) > COUNT_W'(BLOCK_BYTES)) begin
              state_nxt = ST_ERROR;
            end else begin
              state_nxt = (window[1] == 8'hFF) ? ST_LIT_EXT : ST_LIT;
            end
          end
        end else if ((out_pos_r + lit_left) > COUNT_W'(BLOCK_BYTES)) begin
          state_nxt = ST_ERROR;
        end else if (lit_left > lit_room) begin
          state_nxt = ST_ERROR;
        end else if (lit_left > COUNT_W'(CHUNK_BYTES)) begin
          if (lit_avail >= COUNT_W'(CHUNK_BYTES)) begin
            chunk_load       = 1'b1;
            chunk_lit_count  = CHUNK_COUNT_W'(CHUNK_BYTES);
            consume          = base + COUNT_W'(CHUNK_BYTES);
            take             = 1'b1;
            out_pos_nxt      = out_pos_r + COUNT_W'(CHUNK_BYTES);
            lit_left_nxt     = lit_left - COUNT_W'(CHUNK_BYTES);
            match_nibble_nxt = match_nibble;
            state_nxt        = ST_LIT;
          end
        end else if (lit_left == lit_room) begin
          // Last sequence: literals only, and the block must be exactly full
          if (lit_avail >= lit_left) begin
            if ((out_pos_r + lit_left) != COUNT_W'(BLOCK_BYTES)) begin
              state_nxt = ST_ERROR;
            end else begin
              chunk_load      = (lit_left != '0);
              chunk_lit_count = CHUNK_COUNT_W'(lit_left);
              consume         = base + lit_left;
              take            = 1'b1;
              out_pos_nxt     = out_pos_r + lit_left;
              lit_left_nxt    = '0;
              state_nxt       = ST_END;
            end
          end
        end else if (lit_room < (lit_left + COUNT_W'(2))) begin
          state_nxt = ST_ERROR;
        end else if (lit_avail >= (lit_left + COUNT_W'(2))) begin
          if ((offset == '0) || (offset > 16'(out_pos_r + lit_left))) begin
            state_nxt = ST_ERROR;
          end else if ((out_pos_r + lit_left) > COUNT_W'(MATCH_START_MAX)) begin
            state_nxt = ST_ERROR;
          end else if ((out_pos_r + lit_left + match_len) > COUNT_W'(MATCH_END_MAX)) begin
            state_nxt = ST_ERROR;
          end else begin
            chunk_load        = 1'b1;
            chunk_lit_count   = CHUNK_COUNT_W'(lit_left);
            chunk_match_count = CHUNK_COUNT_W'(match_take);
            consume           = base + lit_left + COUNT_W'(2);
            take              = 1'b1;
            out_pos_nxt       = out_pos_r + lit_left + match_take;
            lit_left_nxt      = '0;
            match_left_nxt    = match_len - match_take;
            match_nibble_nxt  = match_nibble;
            if (match_nibble == 4'd15) begin
              state_nxt = ST_MATCH_EXT;
            end else if (match_len != match_take) begin
              state_nxt = ST_MATCH;
            end else begin
              state_nxt = ST_TOKEN;
            end
          end
        end
      end

      ST_LIT_EXT: begin
        ext_sum = lit_left_r + COUNT_W'(window[0]);
        if (left == '0) begin
          state_nxt = ST_ERROR;
        end else if (avail != '0) begin
          consume      = COUNT_W'(1);
          take         = 1'b1;
          lit_left_nxt = ext_sum;
          if ((out_pos_r + ext_sum) > COUNT_W'(BLOCK_BYTES)) begin
            state_nxt = ST_ERROR;
          end else if (window[0] != 8'hFF) begin
            state_nxt = ST_LIT;
          end
        end
      end

      ST_MATCH_EXT: begin
        ext_sum = match_left_r + COUNT_W'(window[0]);
        if (left == '0) begin
          state_nxt = ST_ERROR;
        end else if (avail != '0) begin
          consume        = COUNT_W'(1);
          take           = 1'b1;
          match_left_nxt = ext_sum;
          if ((out_pos_r + ext_sum) > COUNT_W'(MATCH_END_MAX)) begin
            state_nxt = ST_ERROR;
          end else if (window[0] != 8'hFF) begin
            state_nxt = ST_MATCH;
          end
        end
      end

      ST_MATCH: begin
        chunk_load        = 1'b1;
        chunk_match_count = CHUNK_COUNT_W'(match_chunk);
        out_pos_nxt       = out_pos_r + match_chunk;
        match_left_nxt    = match_left_r - match_chunk;
        if (match_left_r == match_chunk) begin
          state_nxt = ST_TOKEN;
        end
      end

      default: begin
      end
    endcase
  end

  // Step of this cycle, should the parser take it
  // Every step is one of five sizes. The read position, the bytes in hand and the next window
  // are worked out for each size from flops, so the late decision to step only picks one of
  // them. A chain of two 12-bit sums after the decode missed the clock.
  typedef enum logic [2:0] {
    STEP_NONE,
    STEP_ONE,
    STEP_TWO,
    STEP_CHUNK,
    STEP_LAST,
    STEP_SEQ
  } step_e;

  step_e step_pick;
  logic [COUNT_W-1:0] size_chunk;
  logic [COUNT_W-1:0] size_last;
  logic [COUNT_W-1:0] size_seq;
  logic last_sequence;
  logic [COUNT_W-1:0] step_size;
  logic stepping;
  logic lit_state;
  logic [PARSE_BYTES-1:0][7:0] window_step;
  logic [COUNT_W-1:0] read_pos_step;
  logic [COUNT_W-1:0] avail_step;

  assign size_chunk    = base + COUNT_W'(CHUNK_BYTES);
  assign size_last     = base + lit_left;
  assign size_seq      = base + lit_left + COUNT_W'(2);
  assign last_sequence = (size_last == left);

  always_comb begin
    step_pick = STEP_NONE;
    case (state_r)
      ST_TOKEN, ST_LIT: begin
        if (in_token && (window[0][7:4] == 4'd15)) begin
          step_pick = STEP_TWO;
        end else if (lit_left > COUNT_W'(CHUNK_BYTES)) begin
          step_pick = STEP_CHUNK;
        end else if (last_sequence) begin
          step_pick = STEP_LAST;
        end else begin
          step_pick = STEP_SEQ;
        end
      end
      ST_LIT_EXT, ST_MATCH_EXT: step_pick = STEP_ONE;
      default: step_pick = STEP_NONE;
    endcase
  end

  // Windows after each step size
  logic [PARSE_BYTES-1:0][7:0] window_chunk;
  logic [PARSE_BYTES-1:0][7:0] window_last;
  logic [PARSE_BYTES-1:0][7:0] window_seq;

  assign window_chunk = in_token ? reach[1+CHUNK_BYTES+:PARSE_BYTES] : reach[CHUNK_BYTES+:PARSE_BYTES];

  always_comb begin
    window_last = reach[PARSE_BYTES-1:0];
    window_seq  = reach[PARSE_BYTES-1:0];
    for (int shift = 1; shift <= STEP_MAX; shift++) begin
      if (size_last == COUNT_W'(shift)) begin
        window_last = reach[shift+:PARSE_BYTES];
      end
      if (size_seq == COUNT_W'(shift)) begin
        window_seq = reach[shift+:PARSE_BYTES];
      end
    end
  end

  always_comb begin
    case (step_pick)
      STEP_ONE: begin
        step_size     = COUNT_W'(1);
        window_step   = reach[1+:PARSE_BYTES];
        read_pos_step = read_pos_r + COUNT_W'(1);
        avail_step    = avail_now - COUNT_W'(1);
      end
      STEP_TWO: begin
        step_size     = COUNT_W'(2);
        window_step   = reach[2+:PARSE_BYTES];
        read_pos_step = read_pos_r + COUNT_W'(2);
        avail_step    = avail_now - COUNT_W'(2);
      end
      STEP_CHUNK: begin
        step_size     = size_chunk;
        window_step   = window_chunk;
        read_pos_step = read_pos_r + size_chunk;
        avail_step    = avail_now - size_chunk;
      end
      STEP_LAST: begin
        step_size     = size_last;
        window_step   = window_last;
        read_pos_step = read_pos_r + size_last;
        avail_step    = avail_now - size_last;
      end
      STEP_SEQ: begin
        step_size     = size_seq;
        window_step   = window_seq;
        read_pos_step = read_pos_r + size_seq;
        avail_step    = avail_now - size_seq;
      end
      default: begin
        step_size     = '0;
        window_step   = reach[PARSE_BYTES-1:0];
        read_pos_step = read_pos_r;
        avail_step    = avail_now;
      end
    endcase
  end

  assign stepping  = advance && take;
  assign lit_state = (state_r == ST_TOKEN) || (state_r == ST_LIT);

  // Window and bytes in hand for the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
    end else if (i_start) begin
      avail_r <= '0;
    end else begin
      avail_r <= stepping ? avail_step : avail_now;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r <= stepping ? window_step : reach[PARSE_BYTES-1:0];
  end

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      in_token_r    <= 1'b0;
      len_r         <= '0;
      words_total_r <= '0;
      words_in_r    <= '0;
      read_pos_r    <= '0;
      out_pos_r     <= '0;
      o_chunk_valid <= 1'b0;
    end else if (i_start) begin
      len_r         <= i_len;
      words_total_r <= IN_COUNT_W'((COUNT_W'(i_len) + COUNT_W'(WORD_BYTES - 1)) >> 6);
      words_in_r    <= '0;
      read_pos_r    <= '0;
      out_pos_r     <= '0;
      o_chunk_valid <= 1'b0;
      if ((i_len != '0) && (i_len <= LEN_W'(STORED_MAX))) begin
        state_r    <= ST_TOKEN;
        in_token_r <= 1'b1;
      end else begin
        state_r    <= ST_ERROR;
        in_token_r <= 1'b0;
      end
    end else begin
      if (word_accept) begin
        words_in_r <= words_in_r + 1'b1;
      end
      if (advance) begin
        state_r       <= state_nxt;
        in_token_r    <= (state_nxt == ST_TOKEN);
        read_pos_r    <= stepping ? read_pos_step : read_pos_r;
        out_pos_r     <= out_pos_nxt;
        o_chunk_valid <= chunk_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      lit_left_r     <= lit_left_nxt;
      match_left_r   <= match_left_nxt;
      match_nibble_r <= match_nibble_nxt;
    end
  end

  // Chunk register
  // Only the two counts wait for the whole decode. The other fields are loaded in every cycle
  // that could start a chunk, which keeps the decode decision off their enables. The offset
  // stays from the first chunk of a match for its later chunks.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      o_chunk.lit_count   <= chunk_lit_count;
      o_chunk.match_count <= chunk_match_count;
      o_chunk.out_pos     <= LEN_W'(out_pos_r);
    end
    if (advance && lit_state) begin
      o_chunk.lit_bytes <= window_lit[CHUNK_BYTES-1:0];
      o_chunk.offset    <= (step_pick == STEP_SEQ) ? LEN_W'(offset) : '0;
    end
  end

  assign o_finished = draining && (words_in_r == words_total_r) && !o_chunk_valid;
  assign o_error    = (state_r == ST_ERROR);

  // verilog_format: off
  // Assertions
  a_chunk_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && !i_chunk_ready && !i_start |=> o_chunk_valid && $stable(o_chunk));
  a_chunk_size: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid |-> (o_chunk.lit_count <= CHUNK_COUNT_W'(CHUNK_BYTES)) && (o_chunk.match_count <= CHUNK_COUNT_W'(CHUNK_BYTES)) && ((o_chunk.lit_count + o_chunk.match_count) <= CHUNK_COUNT_W'(CHUNK_BYTES)));
  a_chunk_in_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid |-> (COUNT_W'(o_chunk.out_pos) + COUNT_W'(o_chunk.lit_count) + COUNT_W'(o_chunk.match_count)) <= COUNT_W'(BLOCK_BYTES));
  a_match_end_rules: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && (o_chunk.match_count != '0) |-> (COUNT_W'(o_chunk.out_pos) + COUNT_W'(o_chunk.lit_count) + COUNT_W'(o_chunk.match_count)) <= COUNT_W'(MATCH_END_MAX));
  a_offset_in_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && (o_chunk.match_count != '0) |-> (o_chunk.offset != '0) && (o_chunk.offset <= (o_chunk.out_pos + LEN_W'(o_chunk.lit_count))));
  a_read_in_stream: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_pos_r <= COUNT_W'(len_r));
  a_words_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    words_in_r <= words_total_r);
  a_step_in_reach: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> step_size <= COUNT_W'(STEP_MAX));
  a_token_copy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_token_r == (state_r == ST_TOKEN));
  a_step_size_matches: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume == (take ? step_size : '0));
  a_avail_behind: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_IDLE |-> avail <= avail_now);
  // verilog_format: on

endmodule
