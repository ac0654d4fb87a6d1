// Match search of one compressor lane. The block is fed one byte per cycle into an
// 8-byte window (the first 8 bytes in one step), and each position is hashed, looked up
// and inserted in the hash table.
// We then read 8 bytes of the block at the candidate (or, inside a match that is still
// growing, one offset back) and the greedy parser turns the comparisons into sequences.
module imc_cold_cmp_search
  import imc_cold_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  input  logic              i_line_valid,
  output logic              o_line_ready,
  input  logic [WORD_W-1:0] i_line_data,

  output logic     o_seq_valid,
  output cmp_seq_t o_seq,
  output logic     o_done,
  output logic     o_zero,
  output logic     o_long,
  output logic     o_free
);

  localparam int FEED_END = BLOCK_BYTES + PROBE_BYTES - 1;
  localparam int SLOT_BITS = HASH_SLOTS * POS_W;

  // Feed
  logic active_r;
  logic [WORD_W-1:0] line_r;
  logic line_full_r;
  logic [WORD_IDX_W:0] lines_in_r;
  logic [LEN_W-1:0] feed_pos_r;
  logic [63:0] window_r;
  logic zero_r;
  logic feed_step;
  logic feed_head;
  logic feed_data;
  logic line_last_byte;
  logic line_accept;
  logic [7:0] feed_byte;

  assign feed_data = (feed_pos_r < LEN_W'(BLOCK_BYTES));
  assign feed_step = active_r && (feed_data ? line_full_r : (feed_pos_r < LEN_W'(FEED_END)));
  assign line_last_byte = feed_step && feed_data && (feed_pos_r[5:0] == 6'd63);
  assign o_line_ready   = active_r && (lines_in_r < (WORD_IDX_W + 1)'(BLOCK_WORDS))
                        && (!line_full_r || line_last_byte);
  assign line_accept = i_line_valid && o_line_ready;
  assign feed_byte = feed_data ? line_r[7:0] : 8'd0;

  // The first line's bytes 0 to 7 go into the window as it is taken, so position 0 is
  // hashed at once instead of after eight fill cycles
  assign feed_head = line_accept && (lines_in_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      line_full_r <= 1'b0;
      lines_in_r  <= '0;
      feed_pos_r  <= '0;
      zero_r      <= 1'b1;
    end else if (i_start) begin
      active_r    <= 1'b1;
      line_full_r <= 1'b0;
      lines_in_r  <= '0;
      feed_pos_r  <= '0;
      zero_r      <= 1'b1;
    end else begin
      if (line_accept) begin
        line_full_r <= 1'b1;
        lines_in_r  <= lines_in_r + 1'b1;
      end else if (line_last_byte) begin
        line_full_r <= 1'b0;
      end
      if (feed_head) begin
        feed_pos_r <= LEN_W'(PROBE_BYTES);
        if (i_line_data[63:0] != '0) begin
          zero_r <= 1'b0;
        end
      end else if (feed_step) begin
        feed_pos_r <= feed_pos_r + 1'b1;
        if (feed_data && (feed_byte != 8'd0)) begin
          zero_r <= 1'b0;
        end
      end
      if (feed_step && (feed_pos_r == LEN_W'(FEED_END - 1))) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (feed_head) begin
      line_r <= i_line_data >> 64;
    end else if (line_accept) begin
      line_r <= i_line_data;
    end else if (feed_step && feed_data) begin
      line_r <= line_r >> 8;
    end
    if (feed_head) begin
      window_r <= i_line_data[63:0];
    end else if (feed_step) begin
      window_r <= {feed_byte, window_r[63:8]};
    end
  end

  // Stage H: hash, look up and insert
  logic h_valid_r;
  logic [POS_W-1:0] h_pos_r;
  logic [HASH_BITS-1:0] hash;
  logic [HASH_ENTRIES-1:0] seen_r;
  logic [SLOT_BITS-1:0] table_rd_data;
  logic [SLOT_BITS-1:0] table_wr_mask;
  logic window_full;

  assign hash = window_r[9:0] ^ window_r[19:10] ^ window_r[29:20] ^ {8'd0, window_r[31:30]};
  assign table_wr_mask = SLOT_BITS'({POS_W{1'b1}}) << (POS_W * int'(hash[HASH_SLOT_W-1:0]));
  assign window_full = feed_head || (feed_step && (feed_pos_r >= LEN_W'(PROBE_BYTES - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
      h_pos_r   <= '0;
    end else begin
      h_valid_r <= window_full && !i_start;
      h_pos_r   <= feed_head ? '0 : POS_W'(feed_pos_r - LEN_W'(PROBE_BYTES - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      seen_r <= '0;
    end else if (h_valid_r) begin
      seen_r[hash] <= 1'b1;
    end
  end

  imc_ram_1r1w #(
    .DEPTH(HASH_ROWS),
    .WIDTH(SLOT_BITS)
  ) u_hash_table (
    .i_clk    (i_clk),
    .i_wr_en  (h_valid_r),
    .i_wr_addr(HASH_ROW_W'(hash >> HASH_SLOT_W)),
    .i_wr_data({HASH_SLOTS{h_pos_r}}),
    .i_wr_mask(table_wr_mask),
    .i_rd_en  (h_valid_r),
    .i_rd_addr(HASH_ROW_W'(hash >> HASH_SLOT_W)),
    .o_rd_data(table_rd_data)
  );

  // Stage C: pick the probe address and read the block copy
  logic c_valid_r;
  logic [POS_W-1:0] c_pos_r;
  logic [63:0] c_window_r;
  logic [HASH_SLOT_W-1:0] c_slot_r;
  logic c_seen_r;
  logic [POS_W-1:0] candidate;
  logic probe_forced;
  logic probe_ok;
  logic [POS_W-1:0] probe_addr;
  logic [COPY_ADDR_W-1:0] probe_word;
  logic [63:0] copy_lo_data;
  logic [63:0] copy_hi_data;
  logic open_r;
  logic [POS_W-1:0] offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= h_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    c_pos_r    <= h_pos_r;
    c_window_r <= window_r;
    c_slot_r   <= hash[HASH_SLOT_W-1:0];
    c_seen_r   <= seen_r[hash];
  end

  assign candidate    = table_rd_data[POS_W*int'(c_slot_r)+:POS_W];
  assign probe_forced = open_r;
  assign probe_ok     = probe_forced || (c_seen_r && (candidate < c_pos_r));
  assign probe_addr   = probe_forced ? (c_pos_r - offset_r) : (c_seen_r ? candidate : '0);
  assign probe_word   = probe_addr[POS_W-1:3];

  // Two copies of the block, so one read returns any 8 bytes
  logic copy_wr_en;
  logic [COPY_ADDR_W-1:0] copy_wr_addr;
  logic [63:0] copy_wr_mask;
  logic [63:0] copy_wr_data;

  assign copy_wr_en   = (feed_step && feed_data) || feed_head;
  assign copy_wr_addr = feed_pos_r[POS_W-1:3];
  assign copy_wr_mask = feed_head ? '1 : (64'hFF << (8 * int'(feed_pos_r[2:0])));
  assign copy_wr_data = feed_head ? i_line_data[63:0] : {8{feed_byte}};

  imc_ram_1r1w #(
    .DEPTH(COPY_WORDS),
    .WIDTH(64)
  ) u_copy_lo (
    .i_clk    (i_clk),
    .i_wr_en  (copy_wr_en),
    .i_wr_addr(copy_wr_addr),
    .i_wr_data(copy_wr_data),
    .i_wr_mask(copy_wr_mask),
    .i_rd_en  (c_valid_r),
    .i_rd_addr(probe_word),
    .o_rd_data(copy_lo_data)
  );

  imc_ram_1r1w #(
    .DEPTH(COPY_WORDS),
    .WIDTH(64)
  ) u_copy_hi (
    .i_clk    (i_clk),
    .i_wr_en  (copy_wr_en),
    .i_wr_addr(copy_wr_addr),
    .i_wr_data(copy_wr_data),
    .i_wr_mask(copy_wr_mask),
    .i_rd_en  (c_valid_r),
    .i_rd_addr(probe_word + 1'b1),
    .o_rd_data(copy_hi_data)
  );

  // Stage D1: align the probe and compare
  logic d1_valid_r;
  logic [POS_W-1:0] d1_pos_r;
  logic [63:0] d1_window_r;
  logic [POS_W-1:0] d1_addr_r;
  logic d1_ok_r;
  logic d1_forced_r;
  logic [63:0] probe_bytes;
  logic [PROBE_BYTES-1:0] equal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= c_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_pos_r    <= c_pos_r;
    d1_window_r <= c_window_r;
    d1_addr_r   <= probe_addr;
    d1_ok_r     <= probe_ok;
    d1_forced_r <= probe_forced;
  end

  assign probe_bytes = 64'({copy_hi_data, copy_lo_data} >> (8 * int'(d1_addr_r[2:0])));

  // Bytes at or past the last-literals limit never match, so a match stops there
  always_comb begin
    for (int k = 0; k < PROBE_BYTES; k++) begin
      equal[k] = (probe_bytes[8*k+:8] == d1_window_r[8*k+:8])
               && ((LEN_W'(d1_pos_r) + LEN_W'(k)) < LEN_W'(MATCH_END_MAX));
    end
  end

  // Stage D: greedy parser. No match starts past MATCH_START_MAX, so the final literals
  // are known at the first later position outside a match.
  logic d_valid_r;
  logic [POS_W-1:0] d_pos_r;
  logic [PROBE_BYTES-1:0] d_equal_r;
  logic [POS_W-1:0] d_addr_r;
  logic d_ok_r;
  logic d_forced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= d1_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    d_pos_r    <= d1_pos_r;
    d_equal_r  <= equal;
    d_addr_r   <= d1_addr_r;
    d_ok_r     <= d1_ok_r;
    d_forced_r <= d1_forced_r;
  end

  function automatic logic [3:0] leading_run(input logic [PROBE_BYTES-1:0] bits);
    logic [3:0] run;
    run = 4'(PROBE_BYTES);
    for (int k = PROBE_BYTES - 1; k >= 0; k--) begin
      if (!bits[k]) begin
        run = 4'(k);
      end
    end
    return run;
  endfunction

  logic [LEN_W-1:0] end_r;
  logic [LEN_W-1:0] match_start_r;
  logic [LEN_W-1:0] lit_start_r;
  logic done_r;
  logic [LEN_W-1:0] pos;
  logic covered;
  logic [3:0] known;
  logic [PROBE_BYTES-1:0] extend_bits;
  logic [3:0] extend_run;
  logic [3:0] start_run;
  logic start_match;
  logic extend_close;
  logic start_close;
  logic final_pos;
  logic literal;
  logic [LEN_W-1:0] stream_min_r;
  logic seq_push;
  cmp_seq_t seq;

  assign pos = LEN_W'(d_pos_r);
  assign covered = pos < end_r;
  assign known = 4'(end_r - pos);
  assign extend_bits = d_equal_r | PROBE_BYTES'((9'd1 << known) - 9'd1);
  assign extend_run = leading_run(extend_bits);
  assign start_run = leading_run(d_equal_r);
  assign extend_close = d_valid_r && open_r && d_forced_r && (extend_run != 4'(PROBE_BYTES));
  assign start_match  = d_valid_r && !open_r && !covered && d_ok_r && (d_equal_r[3:0] == 4'hF)
                      && (pos <= LEN_W'(MATCH_START_MAX));
  assign start_close = start_match && (start_run != 4'(PROBE_BYTES));
  assign final_pos = d_valid_r && (pos >= LEN_W'(FINAL_SEQ_POS)) && !open_r && !done_r;
  assign literal = d_valid_r && !covered && !start_match;

  always_comb begin
    seq_push = 1'b0;
    seq      = '0;
    if (extend_close) begin
      seq_push      = 1'b1;
      seq.lit_start = POS_W'(lit_start_r);
      seq.lit_len   = match_start_r - lit_start_r;
      seq.match_len = pos + LEN_W'(extend_run) - match_start_r;
      seq.offset    = offset_r;
    end else if (start_close) begin
      seq_push      = 1'b1;
      seq.lit_start = POS_W'(lit_start_r);
      seq.lit_len   = pos - lit_start_r;
      seq.match_len = LEN_W'(start_run);
      seq.offset    = d_pos_r - d_addr_r;
    end else if (final_pos) begin
      seq_push      = 1'b1;
      seq.last      = 1'b1;
      seq.lit_start = POS_W'(lit_start_r);
      seq.lit_len   = LEN_W'(BLOCK_BYTES) - lit_start_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      open_r        <= 1'b0;
      end_r         <= '0;
      match_start_r <= '0;
      lit_start_r   <= '0;
      offset_r      <= '0;
      done_r        <= 1'b0;
      stream_min_r  <= '0;
    end else begin
      if (d_valid_r && open_r && d_forced_r) begin
        end_r <= pos + LEN_W'(extend_run);
        if (extend_close) begin
          open_r      <= 1'b0;
          lit_start_r <= pos + LEN_W'(extend_run);
        end
      end else if (start_match) begin
        match_start_r <= pos;
        offset_r      <= d_pos_r - d_addr_r;
        end_r         <= pos + LEN_W'(start_run);
        if (start_close) begin
          lit_start_r <= pos + LEN_W'(start_run);
        end else begin
          open_r <= 1'b1;
        end
      end
      if (final_pos) begin
        done_r <= 1'b1;
      end

      // Lower bound of the stream length: a byte per literal, and a token and an offset
      // per match
      if (start_match) begin
        stream_min_r <= stream_min_r + LEN_W'(3);
      end else if (literal) begin
        stream_min_r <= stream_min_r + 1'b1;
      end
    end
  end

  // Sequence register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      o_seq_valid <= 1'b0;
    end else begin
      o_seq_valid <= seq_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_push) begin
      o_seq <= seq;
    end
  end

  assign o_done = done_r && !o_seq_valid;

  // The next block may start in the cycle of the last feed step. The positions still in
  // stages H to D are then dropped, which is safe because the final sequence has already
  // left, at the parse of position FINAL_SEQ_POS.
  assign o_free = !active_r || (feed_step && (feed_pos_r == LEN_W'(FEED_END - 1)));
  assign o_zero = zero_r;

  // With the final token the stream is then longer than 512 B, so the block is raw
  assign o_long = (stream_min_r >= LEN_W'(STORED_MAX));

  // verilog_format: off
  // Assertions
  a_open_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r && open_r && d_forced_r |-> (known >= 4'd1) && (known <= 4'd7));
  a_open_covered: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r && open_r |-> covered);
  a_match_limits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_push && !seq.last |-> (seq.match_len >= LEN_W'(MIN_MATCH)) && ((LEN_W'(seq.lit_start) + seq.lit_len + seq.match_len) <= LEN_W'(MATCH_END_MAX)) && (seq.offset != '0));
  a_final_literals: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_push && seq.last |-> seq.lit_len >= LEN_W'(LAST_LITERALS));
  a_head_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    feed_head |-> !feed_step && (feed_pos_r == '0));
  a_line_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_accept |-> lines_in_r < (WORD_IDX_W + 1)'(BLOCK_WORDS));
  a_final_before_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && o_free |-> done_r && !o_seq_valid);
  // verilog_format: on

endmodule
