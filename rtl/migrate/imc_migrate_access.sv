// Access bits of the 256 KB regions, one bit per region in 64-bit words. A mark is one masked
// write of its bit. The scanner's read clears its word by setting the word's stale flag instead
// of writing it, so marks keep the RAM's only write port. The next mark to a stale word writes
// the whole word, its own bit set and the rest cleared, and a mark that meets the read of its
// word in the same cycle is written that way too and survives.
module imc_migrate_access #(
    parameter int WORDS = 4096,
    localparam int WORD_W = $clog2(WORDS),
    localparam int BITS_W = 64,
    localparam int BIT_IDX_W = $clog2(BITS_W),
    localparam int REGION_W = WORD_W + BIT_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_mark_valid,
    input logic [REGION_W-1:0] i_mark_region,

    // Read and clear of one word, its bits one cycle later
    input  logic              i_rd_en,
    input  logic [WORD_W-1:0] i_rd_word,
    output logic [BITS_W-1:0] o_rd_bits
);

  // Mark register
  logic mark_valid_r;
  logic [WORD_W-1:0] mark_word_r;
  logic [BIT_IDX_W-1:0] mark_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= i_mark_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_word_r <= i_mark_region[REGION_W-1:BIT_IDX_W];
    mark_bit_r  <= i_mark_region[BIT_IDX_W-1:0];
  end

  // Stale flags. Reset sets every flag, so the bits read as clear after reset whatever the RAM
  // holds.
  logic [WORDS-1:0] stale_r;
  logic mark_meets_read;
  logic mark_whole_word;
  logic rd_stale_r;

  assign mark_meets_read = i_rd_en && (i_rd_word == mark_word_r);
  assign mark_whole_word = stale_r[mark_word_r] || mark_meets_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '1;
    end else begin
      if (i_rd_en) begin
        stale_r[i_rd_word] <= 1'b1;
      end
      // A mark that meets the read wrote the whole word, so its clear wins
      if (mark_valid_r) begin
        stale_r[mark_word_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_stale_r <= 1'b1;
    end else if (i_rd_en) begin
      rd_stale_r <= stale_r[i_rd_word];
    end
  end

  // Bit RAM
  logic [BITS_W-1:0] mark_onehot;
  logic [BITS_W-1:0] wr_mask;
  logic [BITS_W-1:0] rd_data;

  assign mark_onehot = BITS_W'(1) << mark_bit_r;
  assign wr_mask     = mark_whole_word ? '1 : mark_onehot;

  imc_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(BITS_W)
  ) u_bits (
      .i_clk    (i_clk),
      .i_wr_en  (mark_valid_r),
      .i_wr_addr(mark_word_r),
      .i_wr_data(mark_onehot),
      .i_wr_mask(wr_mask),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_word),
      .o_rd_data(rd_data)
  );

  assign o_rd_bits = rd_stale_r ? '0 : rd_data;

  // Assertions
  a_mark_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_mark_valid));
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rd_en));

endmodule
