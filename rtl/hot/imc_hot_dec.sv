// Hot line decoder. Stage 1 reads the header and lines up the base word and the
// sign-extended deltas, stage 2 adds them. One line per cycle, two cycles from i_valid
// to o_valid. A header the slot size cannot hold (or a 0 B slot) is flagged as bad.
module imc_hot_dec
  import imc_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic       [ TAG_W-1:0] i_tag,
    input  slot_size_e              i_slot_size,  // SLOT_64 passes the line through
    input  logic       [DATA_W-1:0] i_slot,       // slot bytes in the low S bytes
    output logic                    o_valid,      // fixed latency, no backpressure
    output logic       [ TAG_W-1:0] o_tag,
    output logic                    o_bad,        // unknown header byte
    output logic       [DATA_W-1:0] o_line
);

  localparam int WORDS = 8;
  localparam int HALVES = 16;
  localparam int WORD_W = 64;
  localparam int HALF_W = 32;

  typedef logic [WORDS-1:0][WORD_W-1:0] words_t;
  typedef logic [HALVES-1:0][HALF_W-1:0] halves_t;

  // Slot bytes past the slot size belong to a neighbour
  logic [DATA_W-1:0] slot;
  logic [       7:0] header;
  logic              header_ok;
  logic [WORD_W-1:0] base_word;
  logic [HALF_W-1:0] base_half;

  always_comb begin
    case (i_slot_size)
      SLOT_16: slot = {{(DATA_W - 128) {1'b0}}, i_slot[127:0]};
      SLOT_32: slot = {{(DATA_W - 256) {1'b0}}, i_slot[255:0]};
      default: slot = i_slot;
    endcase
  end

  assign header    = slot[7:0];
  assign base_word = slot[71:8];
  assign base_half = slot[39:8];

  always_comb begin
    case (i_slot_size)
      SLOT_16: header_ok = (header == ENC_REP8) || (header == ENC_B8D1);
      SLOT_32: header_ok = (header >= ENC_REP8) && (header <= ENC_B8D3);
      SLOT_64: header_ok = 1'b1;
      default: header_ok = 1'b0;
    endcase
  end

  // Stage 1: base and sign-extended deltas
  // Each word gets its own copy of the base, and a raw line rides through the word adders
  // with a zero delta. This keeps the base from fanning out to all adders and to the output
  // mux at once.
  localparam int DELTA_W = 24;

  logic                           raw;
  logic                           s1_valid_r;
  logic [ TAG_W-1:0]              s1_tag_r;
  logic                           s1_bad_r;
  logic                           s1_halves_r;
  logic [ WORDS-1:0][ WORD_W-1:0] s1_word_r;
  logic [ WORDS-1:1][DELTA_W-1:0] s1_wdelta_r;
  logic [HALF_W-1:0]              s1_base_half_r;
  logic [HALVES-1:1][        7:0] s1_vdelta_r;

  assign raw = (i_slot_size == SLOT_64);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r       <= i_tag;
    s1_bad_r       <= !header_ok;
    s1_halves_r    <= !raw && (header == ENC_B4D1);
    s1_base_half_r <= base_half;
    for (int j = 0; j < WORDS; j++) begin
      s1_word_r[j] <= raw ? i_slot[WORD_W*j+:WORD_W] : base_word;
    end
    for (int j = 1; j < WORDS; j++) begin
      if (raw) begin
        s1_wdelta_r[j] <= '0;
      end else begin
        case (header)
          ENC_B8D1: s1_wdelta_r[j] <= DELTA_W'($signed(slot[72+8*(j-1)+:8]));
          ENC_B8D2: s1_wdelta_r[j] <= DELTA_W'($signed(slot[72+16*(j-1)+:16]));
          ENC_B8D3: s1_wdelta_r[j] <= slot[72+24*(j-1)+:24];
          default:  s1_wdelta_r[j] <= '0;
        endcase
      end
    end
    for (int j = 1; j < HALVES; j++) begin
      s1_vdelta_r[j] <= slot[40+8*(j-1)+:8];
    end
  end

  // Stage 2: add
  words_t  sum_words;
  halves_t sum_halves;

  always_comb begin
    sum_words[0]  = s1_word_r[0];
    sum_halves[0] = s1_base_half_r;
    for (int j = 1; j < WORDS; j++) begin
      sum_words[j] = s1_word_r[j] + WORD_W'($signed(s1_wdelta_r[j]));
    end
    for (int j = 1; j < HALVES; j++) begin
      sum_halves[j] = s1_base_half_r + HALF_W'($signed(s1_vdelta_r[j]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= s1_tag_r;
    o_bad <= s1_bad_r;
    if (s1_halves_r) begin
      o_line <= sum_halves;
    end else begin
      o_line <= sum_words;
    end
  end

  // Assertions
  a_raw_never_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_slot_size == SLOT_64 |-> ##2 o_valid && !o_bad);

endmodule
