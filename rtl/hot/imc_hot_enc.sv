// Hot line encoder. Stage 1 forms the word deltas against the base word, stage 2 checks
// which signed widths each delta fits, and stage 3 picks the first encoding that holds and
// builds the slot image. One line per cycle, three cycles from i_valid to o_valid.
module imc_hot_enc
  import imc_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [TAG_W-1:0] i_tag,
    input logic [DATA_W-1:0] i_line,
    output logic o_valid,  // fixed latency, no backpressure
    output logic [TAG_W-1:0] o_tag,
    output logic o_zero,  // all 64 bytes zero
    output logic o_fits16,
    output logic o_fits32,
    output logic [255:0]      o_slot16_32,   // encoded image, padded with zeros; first 16 B for a 16 B slot
    output logic [DATA_W-1:0] o_line  // input line, for raw slots and exceptions
);

  localparam int WORDS = 8;
  localparam int HALVES = 16;
  localparam int WORD_W = 64;
  localparam int HALF_W = 32;
  localparam int IMAGE_W = 256;

  typedef logic [WORDS-1:0][WORD_W-1:0] words_t;
  typedef logic [HALVES-1:0][HALF_W-1:0] halves_t;

  function automatic logic fits_signed32(input logic [HALF_W-1:0] value, input int width);
    logic all_zero;
    logic all_one;
    all_zero = 1'b1;
    all_one  = 1'b1;
    for (int b = width - 1; b < HALF_W; b++) begin
      all_zero &= !value[b];
      all_one &= value[b];
    end
    return all_zero || all_one;
  endfunction

  // Stage 1: deltas against W0 and V0
  // Each 64-bit delta is kept as two 32-bit differences and the borrow between them, so no
  // carry chain in this stage is longer than 32 bits. Stage 2 checks the widths from the
  // parts without adding the borrow back. The low half of word delta k is also the delta
  // of half 2k, so only the odd halves get their own subtract.
  logic                             s1_valid_r;
  logic    [ TAG_W-1:0]             s1_tag_r;
  logic    [DATA_W-1:0]             s1_line_r;
  logic    [ WORDS-1:1][HALF_W-1:0] s1_low_r;
  logic    [ WORDS-1:1]             s1_borrow_r;
  logic    [ WORDS-1:1][HALF_W-1:0] s1_high_r;
  logic    [ WORDS-1:0][HALF_W-1:0] s1_odd_r;
  logic    [ WORDS-1:0]             s1_word_zero_r;
  words_t                           in_words;
  halves_t                          in_halves;
  logic    [ WORDS-1:1][  HALF_W:0] low_diff;

  assign in_words  = i_line;
  assign in_halves = i_line;

  always_comb begin
    for (int j = 1; j < WORDS; j++) begin
      low_diff[j] = {1'b0, in_halves[2*j]} - {1'b0, in_halves[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r  <= i_tag;
    s1_line_r <= i_line;
    for (int j = 1; j < WORDS; j++) begin
      s1_low_r[j]    <= low_diff[j][HALF_W-1:0];
      s1_borrow_r[j] <= low_diff[j][HALF_W];
      s1_high_r[j]   <= in_halves[2*j+1] - in_halves[1];
    end
    for (int k = 0; k < WORDS; k++) begin
      s1_odd_r[k] <= in_halves[2*k+1] - in_halves[0];
    end
    for (int j = 0; j < WORDS; j++) begin
      s1_word_zero_r[j] <= (in_words[j] == '0);
    end
  end

  // Stage 2: width checks
  // The upper word of a delta is the high difference minus the borrow. It is zero when the
  // high difference equals the borrow, and all ones when the high difference is the borrow
  // minus one.
  logic                       s2_valid_r;
  logic    [ TAG_W-1:0]       s2_tag_r;
  logic    [DATA_W-1:0]       s2_line_r;
  logic                       s2_zero_r;
  logic    [ WORDS-1:1]       s2_same_r;
  logic    [ WORDS-1:1]       s2_fit8_r;
  logic    [ WORDS-1:1]       s2_fit16_r;
  logic    [ WORDS-1:1]       s2_fit24_r;
  logic    [HALVES-1:1]       s2_vfit8_r;
  logic    [ WORDS-1:1][23:0] s2_wdelta_r;
  logic    [HALVES-1:1][ 7:0] s2_vdelta_r;
  logic    [ WORDS-1:1]       upper_zero;
  logic    [ WORDS-1:1]       upper_ones;
  halves_t                    half_delta;

  always_comb begin
    for (int j = 1; j < WORDS; j++) begin
      upper_zero[j] = (s1_high_r[j] == HALF_W'(s1_borrow_r[j]));
      upper_ones[j] = (s1_high_r[j] == (s1_borrow_r[j] ? '0 : '1));
    end
    half_delta = '0;
    for (int k = 0; k < WORDS; k++) begin
      half_delta[2*k+1] = s1_odd_r[k];
      if (k > 0) begin
        half_delta[2*k] = s1_low_r[k];
      end
    end
  end

  function automatic logic fits_split(input logic zero, input logic ones,
                                      input logic [HALF_W-1:0] low, input int width);
    return (zero && fits_signed32(low, width) && !low[HALF_W-1]) ||
        (ones && fits_signed32(low, width) && low[HALF_W-1]);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r  <= s1_tag_r;
    s2_line_r <= s1_line_r;
    s2_zero_r <= &s1_word_zero_r;
    for (int j = 1; j < WORDS; j++) begin
      s2_same_r[j]   <= upper_zero[j] && (s1_low_r[j] == '0);
      s2_fit8_r[j]   <= fits_split(upper_zero[j], upper_ones[j], s1_low_r[j], 8);
      s2_fit16_r[j]  <= fits_split(upper_zero[j], upper_ones[j], s1_low_r[j], 16);
      s2_fit24_r[j]  <= fits_split(upper_zero[j], upper_ones[j], s1_low_r[j], 24);
      s2_wdelta_r[j] <= s1_low_r[j][23:0];
    end
    for (int j = 1; j < HALVES; j++) begin
      s2_vfit8_r[j]  <= fits_signed32(half_delta[j], 8);
      s2_vdelta_r[j] <= half_delta[j][7:0];
    end
  end

  // Stage 3: choose the encoding and build the image
  logic               rep8;
  logic               b8d1;
  logic               b4d1;
  logic               b8d2;
  logic               b8d3;
  logic [IMAGE_W-1:0] image;
  logic [ WORD_W-1:0] base_word;
  logic [ HALF_W-1:0] base_half;

  assign base_word = s2_line_r[WORD_W-1:0];
  assign base_half = s2_line_r[HALF_W-1:0];
  assign rep8      = &s2_same_r;
  assign b8d1      = &s2_fit8_r;
  assign b4d1      = &s2_vfit8_r;
  assign b8d2      = &s2_fit16_r;
  assign b8d3      = &s2_fit24_r;

  always_comb begin
    image = '0;
    if (rep8) begin
      image[7:0]  = ENC_REP8;
      image[71:8] = base_word;
    end else if (b8d1) begin
      image[7:0]  = ENC_B8D1;
      image[71:8] = base_word;
      for (int j = 1; j < WORDS; j++) begin
        image[72+8*(j-1)+:8] = s2_wdelta_r[j][7:0];
      end
    end else if (b4d1) begin
      image[7:0]  = ENC_B4D1;
      image[39:8] = base_half;
      for (int j = 1; j < HALVES; j++) begin
        image[40+8*(j-1)+:8] = s2_vdelta_r[j];
      end
    end else if (b8d2) begin
      image[7:0]  = ENC_B8D2;
      image[71:8] = base_word;
      for (int j = 1; j < WORDS; j++) begin
        image[72+16*(j-1)+:16] = s2_wdelta_r[j][15:0];
      end
    end else if (b8d3) begin
      image[7:0]  = ENC_B8D3;
      image[71:8] = base_word;
      for (int j = 1; j < WORDS; j++) begin
        image[72+24*(j-1)+:24] = s2_wdelta_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag       <= s2_tag_r;
    o_zero      <= s2_zero_r;
    o_fits16    <= rep8 || b8d1;
    o_fits32    <= rep8 || b8d1 || b4d1 || b8d2 || b8d3;
    o_slot16_32 <= image;
    o_line      <= s2_line_r;
  end

  // Assertions
  a_zero_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_zero |-> o_fits16 && o_fits32);
  a_fits_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_fits16 |-> o_fits32);

endmodule
