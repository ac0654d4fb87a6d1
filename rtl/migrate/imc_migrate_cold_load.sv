// Load of a COLD page through the four decompressor lanes. The stored words of block b land in
// staging rows 64 + 16b on, read block by block starting with the block of the first requested
// line. Each lane is fed from its staging rows as soon as words have landed, and its lines are
// written to their page rows. A block is ready once its lane is done without an error and none
// of its words came back with an error response.
module imc_migrate_cold_load
  import imc_pkg::*;
  import imc_migrate_pkg::*;
#(
    parameter int JOB = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_start,
    // Only the COLD fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                  i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [   BLOCK_W-1:0] i_first_block,
    input  logic   [  TENANT_W-1:0] i_tenant,
    output logic                    o_done,
    output logic                    o_err,
    output logic   [NUM_BLOCKS-1:0] o_block_ready,

    output logic       o_mem_rd_valid,
    input  logic       i_mem_rd_ready,
    output mem_req_t   o_mem_rd,
    input  logic       i_rdata_valid,
    // The last flag is not needed, beats are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t i_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buffer: staging reads into the feed registers, and row writes
    output logic                  o_rd_en,
    output logic [     ROW_W-1:0] o_rd_addr,
    input  logic                  i_rd_block,
    output logic [   BLOCK_W-1:0] o_feed_lane,
    input  logic [NUM_BLOCKS-1:0] i_feed_can_issue,
    output logic                  o_wr_en,
    output logic [     ROW_W-1:0] o_wr_addr,
    output logic [    DATA_W-1:0] o_wr_data,

    // Decompressor, shared with the other buffer
    output logic                                   o_dec_req,
    input  logic                                   i_dec_grant,
    output logic                                   o_dec_start,
    output logic [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] o_dec_len,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_out_valid,
    output logic [NUM_BLOCKS-1:0]                  o_dec_out_ready,
    input  logic [NUM_BLOCKS-1:0][     DATA_W-1:0] i_dec_out_data,
    input  logic [NUM_BLOCKS-1:0][            3:0] i_dec_out_index,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_done,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_error
);

  typedef enum logic [1:0] {
    K_IDLE,
    K_RUN,
    K_DONE
  } cold_state_e;

  // Four raw blocks put 64 beats in flight
  localparam int BLOCK_MAX_BEATS = 16;
  localparam int OUT_W = $clog2(NUM_BLOCKS * BLOCK_MAX_BEATS + 1);

  typedef logic [NUM_BLOCKS-1:0][BLOCK_BEATS_W-1:0] block_counts_t;

  cold_state_e                    state_r;
  block_counts_t                  beats;
  block_counts_t                  landed_r;
  block_counts_t                  fed_r;
  logic          [           2:0] rd_pos_r;
  logic          [     OUT_W-1:0] beats_out_r;
  logic          [NUM_BLOCKS-1:0] done_r;
  logic          [NUM_BLOCKS-1:0] bad_r;
  logic                           started_r;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_len
    assign o_dec_len[b] = i_entry.layout.cold.block[b].len;
    assign beats[b]     = cold_beats(i_entry.layout.cold.block[b].len);
  end

  // Block reads, one burst per stored block
  logic [BLOCK_W-1:0] rd_block;
  logic rd_skip;
  logic rd_take;

  assign rd_block = i_first_block + rd_pos_r[BLOCK_W-1:0];
  assign rd_skip  = (state_r == K_RUN) && !rd_pos_r[2] && (beats[rd_block] == '0);

  always_comb begin
    o_mem_rd_valid  = (state_r == K_RUN) && !rd_pos_r[2] && (beats[rd_block] != '0);
    o_mem_rd        = '0;
    o_mem_rd.addr   = chunk_addr(i_entry.layout.cold.block[rd_block].ptr);
    o_mem_rd.len    = MEM_LEN_W'(beats[rd_block] - 5'd1);
    o_mem_rd.tenant = i_tenant;
    o_mem_rd.mclass = CLASS_MIGR;
    o_mem_rd.bg     = 1'b1;
    o_mem_rd.ctx    = read_ctx(JOB_W'(JOB), ROW_W'(STAGE_BASE) + {rd_block, 4'd0});
  end

  assign rd_take = o_mem_rd_valid && i_mem_rd_ready;

  // Landed beats go to their staging row
  logic [  ROW_W-1:0] land_row;
  logic [BLOCK_W-1:0] land_block;

  assign land_row   = i_rdata.ctx[ROW_W-1:0] + ROW_W'(i_rdata.beat);
  assign land_block = land_row[5:4];

  // Feed: one staging read per cycle, round robin over lanes with a word landed and room
  logic [NUM_BLOCKS-1:0] feedable;
  logic [NUM_BLOCKS-1:0] feed_grant;
  logic feed_any;
  logic [BLOCK_W-1:0] feed_lane;

  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      feedable[b] = started_r && (fed_r[b] < landed_r[b]) && i_feed_can_issue[b];
    end
  end

  imc_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_feed_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (feedable),
      .i_take     (o_rd_en),
      .o_valid    (feed_any),
      .o_grant    (feed_grant),
      .o_grant_idx(feed_lane)
  );

  assign o_rd_en     = feed_any && !i_rd_block;
  assign o_rd_addr   = ROW_W'(STAGE_BASE) + {feed_lane, fed_r[feed_lane][3:0]};
  assign o_feed_lane = feed_lane;

  // Lines out: one row write per cycle, after any landing beat
  logic [NUM_BLOCKS-1:0] out_grant;
  logic out_any;
  logic out_take;
  logic [BLOCK_W-1:0] out_lane;

  imc_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_out_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_dec_out_valid),
      .i_take     (out_take),
      .o_valid    (out_any),
      .o_grant    (out_grant),
      .o_grant_idx(out_lane)
  );

  assign out_take        = out_any && !i_rdata_valid && (state_r == K_RUN);
  assign o_dec_out_ready = out_take ? out_grant : '0;

  always_comb begin
    o_wr_en   = 1'b0;
    o_wr_addr = '0;
    o_wr_data = '0;
    if (i_rdata_valid) begin
      o_wr_en   = 1'b1;
      o_wr_addr = land_row;
      o_wr_data = i_rdata.data;
    end else if (out_take) begin
      o_wr_en   = 1'b1;
      o_wr_addr = {1'b0, out_lane, i_dec_out_index[out_lane]};
      o_wr_data = i_dec_out_data[out_lane];
    end
  end

  // Decompressor start, once the lanes are ours
  assign o_dec_req   = (state_r == K_RUN);
  assign o_dec_start = (state_r == K_RUN) && i_dec_grant && !started_r;

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= K_IDLE;
      landed_r    <= '0;
      fed_r       <= '0;
      rd_pos_r    <= '0;
      beats_out_r <= '0;
      done_r      <= '0;
      bad_r       <= '0;
      started_r   <= 1'b0;
    end else begin
      beats_out_r <= beats_out_r + (rd_take ? OUT_W'(beats[rd_block]) : '0) - OUT_W'(i_rdata_valid);
      if (i_rdata_valid) begin
        landed_r[land_block] <= landed_r[land_block] + 5'd1;
        if (i_rdata.resp[1]) begin
          bad_r[land_block] <= 1'b1;
        end
      end
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (o_rd_en && feed_grant[b]) begin
          fed_r[b] <= fed_r[b] + 5'd1;
        end
      end
      if (rd_take || rd_skip) begin
        rd_pos_r <= rd_pos_r + 3'd1;
      end
      if (o_dec_start) begin
        started_r <= 1'b1;
      end
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (i_dec_done[b] && state_r == K_RUN) begin
          done_r[b] <= 1'b1;
          if (i_dec_error[b]) begin
            bad_r[b] <= 1'b1;
          end
        end
      end
      case (state_r)
        K_IDLE, K_DONE: begin
          if (i_start) begin
            state_r   <= K_RUN;
            landed_r  <= '0;
            fed_r     <= '0;
            rd_pos_r  <= '0;
            done_r    <= '0;
            bad_r     <= '0;
            started_r <= 1'b0;
          end
        end
        K_RUN: begin
          if (done_r == '1 && rd_pos_r[2] && beats_out_r == '0) begin
            state_r <= K_DONE;
          end
        end
        default: begin
          state_r <= K_IDLE;
        end
      endcase
    end
  end

  assign o_done = (state_r == K_DONE);
  assign o_err  = |bad_r;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_ready
    assign o_block_ready[b] = done_r[b] && !bad_r[b];
  end

  // Assertions
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_lengths_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == K_RUN |-> cold_len_valid(
      i_entry.layout.cold.block[0].len
  ) && cold_len_valid(
      i_entry.layout.cold.block[1].len
  ) && cold_len_valid(
      i_entry.layout.cold.block[2].len
  ) && cold_len_valid(
      i_entry.layout.cold.block[3].len
  ));
  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rdata_valid |-> beats_out_r != '0 && land_row >= ROW_W'(STAGE_BASE));
  a_beats_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beats_out_r <= OUT_W'(NUM_BLOCKS * BLOCK_MAX_BEATS));
  a_lines_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_out_valid != '0 |-> state_r == K_RUN && started_r);
  a_fed_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en |-> fed_r[feed_lane] < beats[feed_lane]);

endmodule
