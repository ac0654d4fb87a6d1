// Compression of a loaded page for a demotion. Rows 16b to 16b + 15 go to compressor lane b in
// order through the feed registers, and each stored word the lane sends is written to staging
// row 64 + 16b + index, where a later word with the same index replaces an earlier one. At
// the end every block has its stored length: 0 for a zero block, the stream length, or 1,024
// for a raw block. The all-zero lines are noted on the way for the COLD entry's zero bits.
module imc_migrate_compress
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                       i_start,
    output logic                                       o_done,
    output logic [LINES_PER_PAGE-1:0]                  o_zero_map,
    output logic [    NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] o_len,

    output logic                  o_rd_en,
    output logic [    LINE_W-1:0] o_rd_addr,
    input  logic [    DATA_W-1:0] i_rd_data,
    output logic [   BLOCK_W-1:0] o_feed_lane,
    input  logic [NUM_BLOCKS-1:0] i_feed_can_issue,
    output logic                  o_wr_en,
    output logic [     ROW_W-1:0] o_wr_addr,
    output logic [    DATA_W-1:0] o_wr_data,

    // Compressor, shared with the other buffer
    output logic                                   o_cmp_req,
    input  logic                                   i_cmp_grant,
    output logic                                   o_cmp_start,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_out_valid,
    output logic [NUM_BLOCKS-1:0]                  o_cmp_out_ready,
    input  logic [NUM_BLOCKS-1:0][     DATA_W-1:0] i_cmp_out_data,
    input  logic [NUM_BLOCKS-1:0][            3:0] i_cmp_out_index,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_done,
    input  logic [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] i_cmp_len,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_raw,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_zero
);

  typedef enum logic [1:0] {
    P_IDLE,
    P_RUN,
    P_DONE
  } compress_state_e;

  compress_state_e state_r;
  logic [NUM_BLOCKS-1:0][BLOCK_BEATS_W-1:0] fed_r;
  logic [NUM_BLOCKS-1:0] done_r;
  logic started_r;
  logic inflight_r;
  logic [LINE_W-1:0] inflight_line_r;

  // Feed, one row per cycle round robin over the lanes
  logic [NUM_BLOCKS-1:0] feedable;
  logic [NUM_BLOCKS-1:0] feed_grant;
  logic feed_any;
  logic [BLOCK_W-1:0] feed_lane;

  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      feedable[b] = started_r && !fed_r[b][4] && i_feed_can_issue[b];
    end
  end

  imc_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_feed_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (feedable),
      .i_take     (feed_any),
      .o_valid    (feed_any),
      .o_grant    (feed_grant),
      .o_grant_idx(feed_lane)
  );

  assign o_rd_en     = feed_any;
  assign o_rd_addr   = {feed_lane, fed_r[feed_lane][3:0]};
  assign o_feed_lane = feed_lane;

  // Stored words into the staging rows
  logic [NUM_BLOCKS-1:0] out_grant;
  logic out_any;
  logic [BLOCK_W-1:0] out_lane;

  imc_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_out_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_cmp_out_valid),
      .i_take     (o_wr_en),
      .o_valid    (out_any),
      .o_grant    (out_grant),
      .o_grant_idx(out_lane)
  );

  assign o_wr_en         = out_any && (state_r == P_RUN);
  assign o_cmp_out_ready = o_wr_en ? out_grant : '0;
  assign o_wr_addr       = ROW_W'(STAGE_BASE) + {1'b0, out_lane, i_cmp_out_index[out_lane]};
  assign o_wr_data       = i_cmp_out_data[out_lane];

  assign o_cmp_req       = (state_r == P_RUN);
  assign o_cmp_start     = (state_r == P_RUN) && i_cmp_grant && !started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= P_IDLE;
      fed_r      <= '0;
      done_r     <= '0;
      started_r  <= 1'b0;
      inflight_r <= 1'b0;
    end else begin
      inflight_r <= o_rd_en;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (o_rd_en && feed_grant[b]) begin
          fed_r[b] <= fed_r[b] + 5'd1;
        end
      end
      if (o_cmp_start) begin
        started_r <= 1'b1;
      end
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (i_cmp_done[b] && state_r == P_RUN) begin
          done_r[b] <= 1'b1;
        end
      end
      case (state_r)
        P_IDLE, P_DONE: begin
          if (i_start) begin
            state_r   <= P_RUN;
            fed_r     <= '0;
            done_r    <= '0;
            started_r <= 1'b0;
          end
        end
        P_RUN: begin
          if (done_r == '1) begin
            state_r <= P_DONE;
          end
        end
        default: begin
          state_r <= P_IDLE;
        end
      endcase
    end
  end

  // Zero lines and stored lengths
  always_ff @(posedge i_clk) begin
    inflight_line_r <= o_rd_addr;
    if (inflight_r) begin
      o_zero_map[inflight_line_r] <= (i_rd_data == '0);
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (i_cmp_done[b] && state_r == P_RUN) begin
        o_len[b] <= i_cmp_zero[b] ? '0 : i_cmp_raw[b] ? 11'd1024 : i_cmp_len[b];
      end
    end
  end

  assign o_done = (state_r == P_DONE);

  // Assertions
  a_words_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_out_valid != '0 |-> state_r == P_RUN && started_r);
  a_stored_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_done[0] && !i_cmp_zero[0] && !i_cmp_raw[0] |-> i_cmp_len[0] <= 11'd512);

endmodule
