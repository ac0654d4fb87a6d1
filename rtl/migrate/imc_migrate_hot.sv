// Hot bits of the 256 KB regions, in the access bits' word layout. The write port takes the
// INIT or RESTORE sweep first, then the three set registers round robin, then the scanner's
// clear register. A clear is dropped while any set of its region waits or arrives, so a set that
// comes before the clear's write cycle is never overwritten by it.
module imc_migrate_hot #(
    parameter int WORDS = 4096,
    parameter int LANES = 3,
    localparam int WORD_W = $clog2(WORDS),
    localparam int BITS_W = 64,
    localparam int BIT_IDX_W = $clog2(BITS_W),
    localparam int REGION_W = WORD_W + BIT_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sets, the last lane with backpressure
    input  logic [LANES-1:0]               i_set_valid,
    input  logic [LANES-1:0][REGION_W-1:0] i_set_region,
    output logic                           o_set_ready,

    // Set written in this cycle, for the scanner's region records
    output logic                o_set_write,
    output logic [REGION_W-1:0] o_set_write_region,

    // INIT and RESTORE
    input  logic              i_sweep_start,
    input  logic              i_sweep_ones,
    output logic              o_sweep_busy,
    output logic [WORD_W-1:0] o_sweep_word,

    // Clear of one region
    input  logic                i_clear_valid,
    output logic                o_clear_ready,
    input  logic [REGION_W-1:0] i_clear_region,
    output logic                o_clear_pending,

    input  logic              i_rd_en,
    input  logic [WORD_W-1:0] i_rd_word,
    output logic [BITS_W-1:0] o_rd_bits
);

  // Sweep
  logic sweep_busy_r;
  logic sweep_ones_r;
  logic [WORD_W-1:0] sweep_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r <= 1'b0;
      sweep_ones_r <= 1'b0;
      sweep_word_r <= '0;
    end else if (i_sweep_start) begin
      sweep_busy_r <= 1'b1;
      sweep_ones_r <= i_sweep_ones;
      sweep_word_r <= '0;
    end else if (sweep_busy_r) begin
      sweep_word_r <= sweep_word_r + 1'b1;
      if (sweep_word_r == WORD_W'(WORDS - 1)) begin
        sweep_busy_r <= 1'b0;
      end
    end
  end

  assign o_sweep_busy = sweep_busy_r;
  assign o_sweep_word = sweep_word_r;

  // Set registers. Sets that arrive while the sweep runs are dropped.
  logic [LANES-1:0] set_valid_r;
  logic [LANES-1:0][REGION_W-1:0] set_region_r;
  logic [LANES-1:0] set_grant;
  logic [LANES-1:0] set_take;
  logic set_any;
  logic [$clog2(LANES)-1:0] set_idx;
  logic [REGION_W-1:0] set_write_region;
  logic sweep_now;

  assign sweep_now = sweep_busy_r || i_sweep_start;

  imc_rr_arb #(
      .N(LANES)
  ) u_set_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (set_valid_r),
      .i_take     (set_any && !sweep_busy_r),
      .o_valid    (set_any),
      .o_grant    (set_grant),
      .o_grant_idx(set_idx)
  );

  assign set_take    = sweep_busy_r ? '0 : set_grant;
  assign o_set_ready = !set_valid_r[LANES-1] || set_take[LANES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_set_valid[lane] && !sweep_now && (lane < LANES - 1 || o_set_ready)) begin
          set_valid_r[lane] <= 1'b1;
        end else if (set_take[lane] || sweep_now) begin
          set_valid_r[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_set_valid[lane] && (lane < LANES - 1 || o_set_ready)) begin
        set_region_r[lane] <= i_set_region[lane];
      end
    end
  end

  assign o_set_write = set_any && !sweep_busy_r;
  always_comb begin
    set_write_region = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (set_grant[lane]) begin
        set_write_region = set_region_r[lane];
      end
    end
  end

  assign o_set_write_region = set_write_region;

  // Clear register. A set of the same region that arrives, or waits in its register, drops the
  // clear, also the one being loaded.
  logic clear_valid_r;
  logic [REGION_W-1:0] clear_region_r;
  logic clear_write;
  logic clear_hit;
  logic load_hit;

  always_comb begin
    clear_hit = 1'b0;
    load_hit  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((i_set_valid[lane] && i_set_region[lane] == clear_region_r) ||
          (set_valid_r[lane] && set_region_r[lane] == clear_region_r)) begin
        clear_hit = 1'b1;
      end
      if ((i_set_valid[lane] && i_set_region[lane] == i_clear_region) ||
          (set_valid_r[lane] && set_region_r[lane] == i_clear_region)) begin
        load_hit = 1'b1;
      end
    end
  end

  assign clear_write   = clear_valid_r && !sweep_busy_r && !set_any;
  assign o_clear_ready = !clear_valid_r || clear_write || clear_hit || sweep_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
    end else if (i_clear_valid && o_clear_ready) begin
      clear_valid_r <= !load_hit && !sweep_now;
    end else if (clear_write || clear_hit || sweep_now) begin
      clear_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear_valid && o_clear_ready) begin
      clear_region_r <= i_clear_region;
    end
  end

  assign o_clear_pending = clear_valid_r;

  // Bit RAM
  logic wr_en;
  logic [WORD_W-1:0] wr_word;
  logic [BITS_W-1:0] wr_data;
  logic [BITS_W-1:0] wr_mask;
  logic [REGION_W-1:0] wr_region;

  assign wr_region = set_any ? set_write_region : clear_region_r;

  // The data is the mask gated by the value, so every data bit has its own net and no single
  // net fans out to all 64 columns of the 32 macros
  logic wr_value;

  always_comb begin
    wr_en    = sweep_busy_r || set_any || clear_valid_r;
    wr_word  = wr_region[REGION_W-1:BIT_IDX_W];
    wr_mask  = BITS_W'(1) << wr_region[BIT_IDX_W-1:0];
    wr_value = set_any;
    if (sweep_busy_r) begin
      wr_word  = sweep_word_r;
      wr_mask  = '1;
      wr_value = sweep_ones_r;
    end
    wr_data = wr_mask & {BITS_W{wr_value}};
  end

  // The write is registered, so the macros' write pins are driven from flops. The walk reads a
  // word a cycle after it passed the sweep pointer, by which time the word is written.
  logic wr_en_r;
  logic [WORD_W-1:0] wr_word_r;
  logic [BITS_W-1:0] wr_data_r;
  logic [BITS_W-1:0] wr_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_word_r <= wr_word;
    wr_data_r <= wr_data;
    wr_mask_r <= wr_mask;
  end

  imc_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(BITS_W)
  ) u_bits (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_word_r),
      .i_wr_data(wr_data_r),
      .i_wr_mask(wr_mask_r),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_word),
      .o_rd_data(o_rd_bits)
  );

  // Assertions
  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set_any |-> set_grant == (LANES'(1) << set_idx));
  a_buffer_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_set_valid[0] |-> !set_valid_r[0] || set_take[0]);
  a_buffer_lane_free_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_set_valid[1] |-> !set_valid_r[1] || set_take[1]);
  a_read_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en && sweep_busy_r |-> {1'b0, i_rd_word} + 1'b1 < {1'b0, sweep_word_r});
  a_sweep_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_sweep_start));

endmodule
