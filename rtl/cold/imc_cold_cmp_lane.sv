// One compressor lane: a 1 KB block in, its stored image out. The match search and the
// encoder run together while the 16 lines stream in, and the lane keeps its own copy of
// the lines for literals and for a raw image. Every full word of the LZ4 stream leaves as
// soon as it is written. Once the stream passes 512 B the 16 raw lines follow, and the last
// word per index is the image. The final partial word waits for the end, then done pulses.
// The lane holds up to two blocks: the search (front) may start the next block while the
// encoder and the output (back) still finish the last one.
module imc_cold_cmp_lane
  import imc_cold_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  input  logic              i_in_valid,
  output logic              o_in_ready,
  input  logic [WORD_W-1:0] i_in_data,

  output logic                  o_out_valid,
  input  logic                  i_out_ready,
  output logic [    WORD_W-1:0] o_out_data,
  output logic [WORD_IDX_W-1:0] o_out_index,

  output logic             o_done,
  output logic [LEN_W-1:0] o_len,
  output logic             o_raw,
  output logic             o_zero
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_EMIT
  } state_e;

  localparam int OUT_W = WORD_W + WORD_IDX_W;

  state_e state_r;
  logic front_start;
  logic back_start;
  logic back_free;
  logic back_finish;
  logic back_alone_r;
  logic start_pending_r;
  logic front_bank_r;
  logic back_bank_r;
  logic search_free;
  logic line_ready;
  logic line_gate;
  logic line_accept;
  logic [WORD_IDX_W:0] line_count_r;

  // Front and back
  // A start waits until the search has finished the last block. The back takes the front's
  // block once it has sent the last one. Until then the front may take only the first line,
  // which bounds the sequences that queue for the encoder.
  assign front_start = (i_start || start_pending_r) && search_free && !back_alone_r;
  assign back_free   = (state_r == ST_IDLE) || back_finish;
  assign back_start  = back_free && (front_start || back_alone_r);
  assign line_gate   = !back_alone_r || (line_count_r == '0);
  assign o_in_ready  = line_ready && line_gate;
  assign line_accept = i_in_valid && o_in_ready;

  // Match search
  logic seq_valid;
  cmp_seq_t seq;
  logic search_done;
  logic search_zero;
  logic search_long;

  imc_cold_cmp_search u_search (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (front_start),
    .i_line_valid(i_in_valid && line_gate),
    .o_line_ready(line_ready),
    .i_line_data (i_in_data),
    .o_seq_valid (seq_valid),
    .o_seq       (seq),
    .o_done      (search_done),
    .o_zero      (search_zero),
    .o_long      (search_long),
    .o_free      (search_free)
  );

  // Flags of the back's block, kept when the search moves on
  logic back_zero_r;
  logic back_long_r;
  logic block_zero;
  logic block_long;

  assign block_zero = back_alone_r ? back_zero_r : search_zero;
  assign block_long = back_alone_r ? back_long_r : search_long;

  // Sequence queue. A sequence that finds it empty and the encoder waiting goes straight
  // to the encoder.
  logic seq_fifo_ready;
  logic [$clog2(SEQ_FIFO_DEPTH + 1)-1:0] seq_count;
  logic seq_fifo_valid;
  cmp_seq_t seq_fifo_data;
  logic seq_bypass;
  logic enc_seq_valid;
  logic enc_seq_ready;
  cmp_seq_t enc_seq;

  assign seq_bypass    = seq_valid && !seq_fifo_valid && enc_seq_ready;
  assign enc_seq_valid = seq_fifo_valid || seq_valid;
  assign enc_seq       = seq_fifo_valid ? seq_fifo_data : seq;

  imc_fifo #(
    .WIDTH($bits(cmp_seq_t)),
    .DEPTH(SEQ_FIFO_DEPTH)
  ) u_seq_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(seq_valid && !seq_bypass),
    .o_ready(seq_fifo_ready),
    .i_data (seq),
    .o_valid(seq_fifo_valid),
    .i_ready(enc_seq_ready),
    .o_data (seq_fifo_data),
    .o_count(seq_count)
  );

  // Block copy and emit controls, shared by the encoder and the raw image
  logic block_rd_en;
  logic [WORD_IDX_W-1:0] block_rd_line;
  logic [WORD_W-1:0] block_rd_data;
  logic emit_rd_en;
  logic [WORD_IDX_W:0] emit_index_r;
  logic emit_raw_r;
  logic raw_switch;

  // Encoder
  logic lit_rd_en;
  logic [WORD_IDX_W-1:0] lit_rd_line;
  logic chunk_valid;
  logic [COUNT_W-1:0] chunk_pos;
  logic [LIT_COUNT_W-1:0] chunk_count;
  logic [LIT_CHUNK_BYTES*8-1:0] chunk_data;
  logic [LEN_W-1:0] enc_len;
  logic enc_done;

  imc_cold_cmp_encoder u_encoder (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_start      (back_start),
    .i_skip       (emit_raw_r),
    .i_seq_valid  (enc_seq_valid),
    .o_seq_ready  (enc_seq_ready),
    .i_seq        (enc_seq),
    .o_lit_rd_en  (lit_rd_en),
    .o_lit_rd_line(lit_rd_line),
    .i_lit_rd_data(block_rd_data),
    .o_chunk_valid(chunk_valid),
    .o_chunk_pos  (chunk_pos),
    .o_chunk_count(chunk_count),
    .o_chunk_data (chunk_data),
    .o_len        (enc_len),
    .o_done       (enc_done)
  );

  // Block copy for literals and the raw image, one half for each of the two blocks. The
  // macros have 64 rows, so the second half costs none.
  assign block_rd_en   = emit_raw_r ? emit_rd_en : lit_rd_en;
  assign block_rd_line = emit_raw_r ? emit_index_r[WORD_IDX_W-1:0] : lit_rd_line;

  imc_ram_1r1w #(
    .DEPTH(2 * BLOCK_WORDS),
    .WIDTH(WORD_W)
  ) u_block (
    .i_clk    (i_clk),
    .i_wr_en  (line_accept),
    .i_wr_addr({front_bank_r, line_count_r[WORD_IDX_W-1:0]}),
    .i_wr_data(i_in_data),
    .i_wr_mask({WORD_W{1'b1}}),
    .i_rd_en  (block_rd_en),
    .i_rd_addr({back_bank_r, block_rd_line}),
    .o_rd_data(block_rd_data)
  );

  // Output buffer, even and odd words, so a chunk that crosses a word is one write to each
  localparam int BUF_ROWS = STORED_WORDS / 2;
  localparam int BUF_ROW_W = 2;

  logic [2*WORD_W-1:0] chunk_shifted;
  logic [2*WORD_W-1:0] chunk_mask;
  logic [COUNT_W-7:0] chunk_word;
  logic [COUNT_W-7:0] chunk_word_next;
  logic [1:0] buf_wr_en;
  logic [1:0][BUF_ROW_W-1:0] buf_wr_row;
  logic [1:0][WORD_W-1:0] buf_wr_data;
  logic [1:0][WORD_W-1:0] buf_wr_mask;
  logic [1:0][WORD_W-1:0] buf_rd_data;
  logic emit_bank_r;

  assign chunk_shifted = (2 * WORD_W)'(chunk_data) << (8 * int'(chunk_pos[5:0]));
  assign chunk_mask      = (2 * WORD_W)'({(LIT_CHUNK_BYTES * 8){1'b1}} >> (8 * (LIT_CHUNK_BYTES - int'(chunk_count))))
                         << (8 * int'(chunk_pos[5:0]));
  assign chunk_word = chunk_pos[COUNT_W-1:6];
  assign chunk_word_next = chunk_word + 1'b1;

  always_comb begin
    buf_wr_en   = '0;
    buf_wr_row  = '0;
    buf_wr_data = '0;
    buf_wr_mask = '0;
    if (chunk_valid && (chunk_word < (COUNT_W - 6)'(STORED_WORDS))) begin
      buf_wr_en[chunk_word[0]]   = 1'b1;
      buf_wr_row[chunk_word[0]]  = chunk_word[BUF_ROW_W:1];
      buf_wr_data[chunk_word[0]] = chunk_shifted[WORD_W-1:0];
      buf_wr_mask[chunk_word[0]] = chunk_mask[WORD_W-1:0];
    end
    if (chunk_valid && (chunk_word_next < (COUNT_W - 6)'(STORED_WORDS))
        && (chunk_mask[2*WORD_W-1:WORD_W] != '0)) begin
      buf_wr_en[chunk_word_next[0]]   = 1'b1;
      buf_wr_row[chunk_word_next[0]]  = chunk_word_next[BUF_ROW_W:1];
      buf_wr_data[chunk_word_next[0]] = chunk_shifted[2*WORD_W-1:WORD_W];
      buf_wr_mask[chunk_word_next[0]] = chunk_mask[2*WORD_W-1:WORD_W];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_out_buf
    imc_ram_1r1w #(
      .DEPTH(BUF_ROWS),
      .WIDTH(WORD_W)
    ) u_out_buf (
      .i_clk    (i_clk),
      .i_wr_en  (buf_wr_en[bank]),
      .i_wr_addr(buf_wr_row[bank]),
      .i_wr_data(buf_wr_data[bank]),
      .i_wr_mask(buf_wr_mask[bank]),
      .i_rd_en  (emit_rd_en && !emit_raw_r && (emit_index_r[0] == 1'(bank))),
      .i_rd_addr(emit_index_r[BUF_ROW_W:1]),
      .o_rd_data(buf_rd_data[bank])
    );
  end

  // Result
  logic [WORD_IDX_W:0] emit_total_r;
  logic [WORD_IDX_W:0] emit_limit;
  logic [COUNT_W-1:0] written_r;
  logic rd_pending_r;
  logic rd_raw_r;
  logic [WORD_IDX_W-1:0] rd_index_r;
  logic result_raw;

  assign result_raw = (enc_len > LEN_W'(STORED_MAX));

  // The block is raw once the encoder has counted past 512 B or the search sees that the
  // stream must get there. The first raw cycle restarts the index for the raw lines, and
  // compressed words already queued still leave first, so the raw lines overwrite them at
  // the consumer. From then on the encoder counts literals without reading them, which
  // leaves the block copy to the raw lines.
  assign raw_switch = (state_r == ST_RUN) && (result_raw || block_long) && !emit_raw_r;

  // Full words go out while the stream grows. The partial last word is read in the cycle the
  // encoder finishes, when the buffer holds the whole stream.
  logic [WORD_IDX_W:0] full_words;
  logic [WORD_IDX_W:0] final_words;

  assign full_words  = (WORD_IDX_W + 1)'(written_r >> 6);
  assign final_words = full_words + (WORD_IDX_W + 1)'(written_r[5:0] != '0);

  always_comb begin
    if (state_r == ST_EMIT) begin
      emit_limit = emit_total_r;
    end else if ((state_r != ST_RUN) || raw_switch) begin
      emit_limit = '0;
    end else if (emit_raw_r && back_alone_r) begin
      emit_limit = (WORD_IDX_W + 1)'(BLOCK_WORDS);
    end else if (emit_raw_r) begin
      emit_limit = line_count_r;
    end else if (enc_done && !block_zero) begin
      emit_limit = final_words;
    end else if (enc_done) begin
      emit_limit = '0;
    end else begin
      emit_limit = full_words;
    end
  end

  // Emit: a read is issued only when the output queue has room for it
  logic out_fifo_ready;
  logic out_fifo_valid;
  logic [$clog2(OUT_FIFO_DEPTH + 1)-1:0] out_count;
  logic out_fifo_pop;
  logic out_bypass;
  logic out_push;
  int out_count_next;
  logic [WORD_W-1:0] out_word;
  logic [WORD_W-1:0] stream_word;
  logic [WORD_W-1:0] pad_mask;
  logic [COUNT_W-1:0] word_start;
  logic [OUT_W-1:0] out_fifo_data;
  logic [WORD_IDX_W:0] result_words;
  logic out_last;
  logic emit_finished;
  logic run_finished;

  // A stream word read into an empty queue is offered at once. The buffer is flops, so the
  // port sees only the pad mask and a mux after them. Raw lines come from a macro and always
  // go through the queue.
  assign out_bypass = rd_pending_r && !rd_raw_r && !out_fifo_valid;
  assign out_fifo_pop = out_fifo_valid && i_out_ready;
  assign out_push = rd_pending_r && !(out_bypass && i_out_ready);
  assign out_count_next = int'(out_count) + int'(out_push) - int'(out_fifo_pop);
  assign emit_rd_en = (emit_index_r < emit_limit) && (out_count_next < OUT_FIFO_DEPTH);
  assign word_start = COUNT_W'({rd_index_r, 6'd0});

  // Only the final word can be partial, and the buffer past the stream holds stale bytes
  always_comb begin
    for (int k = 0; k < WORD_BYTES; k++) begin
      pad_mask[8*k+:8] = ((word_start + COUNT_W'(k)) < written_r) ? 8'hFF : 8'h00;
    end
  end

  assign stream_word = buf_rd_data[emit_bank_r] & pad_mask;
  assign out_word    = rd_raw_r ? block_rd_data : stream_word;

  imc_fifo #(
    .WIDTH(OUT_W),
    .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(out_push),
    .o_ready(out_fifo_ready),
    .i_data ({rd_index_r, out_word}),
    .o_valid(out_fifo_valid),
    .i_ready(i_out_ready),
    .o_data (out_fifo_data),
    .o_count(out_count)
  );

  assign o_out_valid = out_fifo_valid || out_bypass;
  assign o_out_data  = out_fifo_valid ? out_fifo_data[WORD_W-1:0] : stream_word;
  assign o_out_index = out_fifo_valid ? out_fifo_data[OUT_W-1:WORD_W] : rd_index_r;

  always_comb begin
    if (block_zero) begin
      result_words = '0;
    end else if (result_raw) begin
      result_words = (WORD_IDX_W + 1)'(BLOCK_WORDS);
    end else begin
      result_words = (WORD_IDX_W + 1)'((enc_len + LEN_W'(WORD_BYTES - 1)) >> 6);
    end
  end

  // Done pulses in the cycle after the last word is taken. A raw or zero block whose words
  // have all left by the time the encoder finishes skips the emit state.
  assign out_last = (out_count_next == 0);
  assign emit_finished = (state_r == ST_EMIT) && (emit_index_r == emit_total_r) && out_last;
  assign run_finished = (state_r == ST_RUN) && enc_done && !raw_switch
                      && (emit_index_r == result_words) && out_last;
  assign back_finish = run_finished || emit_finished;

  // Front
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pending_r <= 1'b0;
      line_count_r    <= '0;
      front_bank_r    <= 1'b0;
      back_alone_r    <= 1'b0;
      back_zero_r     <= 1'b0;
      back_long_r     <= 1'b0;
    end else begin
      start_pending_r <= (i_start || start_pending_r) && !front_start;
      if (front_start) begin
        line_count_r <= '0;
        front_bank_r <= !front_bank_r;
        back_zero_r  <= search_zero;
        back_long_r  <= search_long;
      end else if (line_accept) begin
        line_count_r <= line_count_r + 1'b1;
      end
      if (front_start && !back_free) begin
        back_alone_r <= 1'b1;
      end else if (back_start) begin
        back_alone_r <= 1'b0;
      end
    end
  end

  // Back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      back_bank_r  <= 1'b0;
      written_r    <= '0;
      emit_total_r <= '0;
      emit_index_r <= '0;
      emit_raw_r   <= 1'b0;
      rd_pending_r <= 1'b0;
      o_done       <= 1'b0;
      o_len        <= '0;
      o_raw        <= 1'b0;
      o_zero       <= 1'b0;
    end else begin
      o_done       <= back_finish;
      rd_pending_r <= emit_rd_en;
      if ((state_r == ST_RUN) && enc_done) begin
        o_len        <= enc_len;
        o_raw        <= result_raw && !block_zero;
        o_zero       <= block_zero;
        emit_total_r <= result_words;
      end
      if (back_start) begin
        state_r      <= ST_RUN;
        back_bank_r  <= front_start ? !front_bank_r : front_bank_r;
        written_r    <= '0;
        emit_index_r <= '0;
        emit_raw_r   <= 1'b0;
      end else begin
        case (state_r)
          ST_RUN: begin
            if (buf_wr_en != '0) begin
              written_r <= chunk_pos + COUNT_W'(chunk_count);
            end
            if (raw_switch) begin
              emit_index_r <= '0;
              emit_raw_r   <= 1'b1;
            end else if (emit_rd_en) begin
              emit_index_r <= emit_index_r + 1'b1;
            end
            if (enc_done) begin
              state_r <= run_finished ? ST_IDLE : ST_EMIT;
            end
          end
          ST_EMIT: begin
            if (emit_rd_en) begin
              emit_index_r <= emit_index_r + 1'b1;
            end
            if (emit_finished) begin
              state_r <= ST_IDLE;
            end
          end
          ST_IDLE: begin
          end
          default: begin
            state_r <= ST_IDLE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_rd_en) begin
      rd_index_r  <= emit_index_r[WORD_IDX_W-1:0];
      rd_raw_r    <= emit_raw_r;
      emit_bank_r <= emit_index_r[0];
    end
  end

  // verilog_format: off
  // Assertions
  a_seq_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_valid |-> seq_fifo_ready && (int'(seq_count) < SEQ_FIFO_DEPTH - 1));
  a_search_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RUN) && enc_done |-> back_alone_r || search_done);
  a_out_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push |-> out_fifo_ready);
  a_start_allowed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !start_pending_r && (search_free || (line_count_r == (WORD_IDX_W + 1)'(BLOCK_WORDS))));
  a_in_ready_gate: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_in_ready |-> !back_alone_r || (line_count_r == '0));
  a_alone_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back_alone_r |-> (state_r != ST_IDLE) && !start_pending_r);
  a_back_start_empty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back_start |-> (out_count_next == 0) && !emit_rd_en);
  a_out_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out_data) && $stable(o_out_index));
  a_done_after_output: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !o_out_valid);
  a_zero_emits_nothing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_EMIT) && o_zero |-> !emit_rd_en);
  a_zero_no_early_word: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RUN) && enc_done && block_zero |-> (emit_index_r == '0) && !emit_raw_r);
  a_raw_stays_raw: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_raw_r && (state_r == ST_RUN) && enc_done |-> result_raw && !block_zero);
  a_word_written: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_rd_en && !emit_raw_r |-> (emit_index_r < (WORD_IDX_W + 1)'(STORED_WORDS)) && ((COUNT_W'(emit_index_r) << 6) < written_r));
  a_full_word_early: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_rd_en && !emit_raw_r && (state_r == ST_RUN) && !enc_done |-> ((COUNT_W'(emit_index_r) + 1'b1) << 6) <= written_r);
  a_word_after_line: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_rd_en && (state_r == ST_RUN) |-> back_alone_r || (emit_index_r < line_count_r));
  a_raw_line_stored: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_rd_en && emit_raw_r |-> back_alone_r || (emit_index_r < line_count_r) || (state_r == ST_EMIT));
  // verilog_format: on

endmodule
