// Access bits of the 256 KB regions, one bit per region in 64-bit words. A mark is one masked
// write of its bit, two cycles after it arrives. The scanner's read clears its word by setting
// the word's stale flag instead of writing it, so marks keep the RAM's only write port. The next
// write to a stale word writes the whole word, its own bit set and the rest cleared, and a write
// that meets the read of its word in the same cycle is written that way too and survives.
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

    // Read and clear of one word. The request is registered, the RAM is read in the next cycle
    // and the bits come a cycle after that.
    input  logic              i_rd_en,
    input  logic [WORD_W-1:0] i_rd_word,
    output logic [BITS_W-1:0] o_rd_bits
);

  localparam int HIGH_W = WORD_W / 2;
  localparam int LOW_W = WORD_W - HIGH_W;

  // Read request, with its word decoded in two halves for the stale flags
  logic rd_en_r;
  logic [WORD_W-1:0] rd_word_r;
  logic [2**HIGH_W-1:0] rd_high_r;
  logic [2**LOW_W-1:0] rd_low_r;

  // Mark pipeline: the mark is registered, then its word's stale flag is looked up, and the write
  // follows a cycle later
  logic mark_valid_r;
  logic [WORD_W-1:0] mark_word_r;
  logic [BIT_IDX_W-1:0] mark_bit_r;
  logic write_valid_r;
  logic [WORD_W-1:0] write_word_r;
  logic [2**HIGH_W-1:0] write_high_r;
  logic [2**LOW_W-1:0] write_low_r;
  logic [BIT_IDX_W-1:0] write_bit_r;
  logic write_whole_r;
  logic write_meets_read_r;

  // Stale flags. Reset sets every flag, so the bits read as clear after reset whatever the RAM
  // holds.
  logic [WORDS-1:0] stale_r;
  logic stale_next;
  logic rd_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_word_r <= i_rd_word;
    rd_high_r <= (2 ** HIGH_W)'(1) << i_rd_word[WORD_W-1:LOW_W];
    rd_low_r  <= (2 ** LOW_W)'(1) << i_rd_word[LOW_W-1:0];
  end

  // Whether the mark's word will be stale when it is written. A read of the word in this cycle
  // sets the flag, and the write ahead of the mark to the same word clears it, which wins.
  assign stale_next = (stale_r[mark_word_r] || (rd_en_r && (rd_word_r == mark_word_r))) &&
      !(write_valid_r && (write_word_r == mark_word_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      mark_valid_r  <= i_mark_valid;
      write_valid_r <= mark_valid_r;
    end
  end

  // The compare of the write with the read of the same cycle is made a cycle early, from the
  // mark's word and the read request, because the write mask fans out to every macro
  always_ff @(posedge i_clk) begin
    mark_word_r        <= i_mark_region[REGION_W-1:BIT_IDX_W];
    mark_bit_r         <= i_mark_region[BIT_IDX_W-1:0];
    write_word_r       <= mark_word_r;
    write_high_r       <= (2 ** HIGH_W)'(1) << mark_word_r[WORD_W-1:LOW_W];
    write_low_r        <= (2 ** LOW_W)'(1) << mark_word_r[LOW_W-1:0];
    write_bit_r        <= mark_bit_r;
    write_whole_r      <= stale_next;
    write_meets_read_r <= i_rd_en && (i_rd_word == mark_word_r);
  end

  // A write that meets the read of its word writes the whole word, so its clear wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '1;
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        if (write_valid_r && write_high_r[word/(2**LOW_W)] && write_low_r[word%(2**LOW_W)]) begin
          stale_r[word] <= 1'b0;
        end else if (rd_en_r && rd_high_r[word/(2**LOW_W)] && rd_low_r[word%(2**LOW_W)]) begin
          stale_r[word] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_stale_r <= 1'b1;
    end else if (rd_en_r) begin
      rd_stale_r <= stale_r[rd_word_r];
    end
  end

  // Bit RAM. A stale word, or one read in the cycle of the write, is written whole with the
  // mark's bit alone.
  logic [BITS_W-1:0] write_onehot;
  logic [BITS_W-1:0] write_mask;
  logic [BITS_W-1:0] rd_data;

  assign write_onehot = BITS_W'(1) << write_bit_r;
  assign write_mask   = (write_whole_r || write_meets_read_r) ? '1 : write_onehot;

  imc_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(BITS_W)
  ) u_bits (
      .i_clk    (i_clk),
      .i_wr_en  (write_valid_r),
      .i_wr_addr(write_word_r),
      .i_wr_data(write_onehot),
      .i_wr_mask(write_mask),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_word_r),
      .o_rd_data(rd_data)
  );

  assign o_rd_bits = rd_stale_r ? '0 : rd_data;

  // Assertions
  a_mark_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_mark_valid));
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rd_en));
  a_meets_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid_r |-> write_meets_read_r == (rd_en_r && (rd_word_r == write_word_r)));

endmodule
