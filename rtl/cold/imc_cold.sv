// Cold codec: four compressor lanes and four decompressor lanes, one per 1 KB block of a
// page. The two directions are independent and can run at the same time.
module imc_cold
  import imc_cold_pkg::*;
#(
    parameter int LANES = NUM_LANES
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                                 i_cmp_start,
  input  logic [LANES-1:0]                     i_cmp_in_valid,
  output logic [LANES-1:0]                     o_cmp_in_ready,
  input  logic [LANES-1:0][    WORD_W-1:0]     i_cmp_in_data,
  output logic [LANES-1:0]                     o_cmp_out_valid,
  input  logic [LANES-1:0]                     i_cmp_out_ready,
  output logic [LANES-1:0][    WORD_W-1:0]     o_cmp_out_data,
  output logic [LANES-1:0][WORD_IDX_W-1:0]     o_cmp_out_index,
  output logic [LANES-1:0]                     o_cmp_done,
  output logic [LANES-1:0][     LEN_W-1:0]     o_cmp_len,
  output logic [LANES-1:0]                     o_cmp_raw,
  output logic [LANES-1:0]                     o_cmp_zero,

  input  logic                                 i_dec_start,
  input  logic [LANES-1:0][     LEN_W-1:0]     i_dec_len,
  input  logic [LANES-1:0]                     i_dec_in_valid,
  output logic [LANES-1:0]                     o_dec_in_ready,
  input  logic [LANES-1:0][    WORD_W-1:0]     i_dec_in_data,
  output logic [LANES-1:0]                     o_dec_out_valid,
  input  logic [LANES-1:0]                     i_dec_out_ready,
  output logic [LANES-1:0][    WORD_W-1:0]     o_dec_out_data,
  output logic [LANES-1:0][WORD_IDX_W-1:0]     o_dec_out_index,
  output logic [LANES-1:0]                     o_dec_done,
  output logic [LANES-1:0]                     o_dec_error
);

  // The handshakes are gated with the reset, so that no port takes or offers a transfer
  // in the first cycle of a reset, before the synchronous reset has reached the flops
  logic [LANES-1:0] cmp_in_ready;
  logic [LANES-1:0] cmp_out_valid;
  logic [LANES-1:0] dec_in_ready;
  logic [LANES-1:0] dec_out_valid;

  assign o_cmp_in_ready  = i_rst_n ? cmp_in_ready : '0;
  assign o_cmp_out_valid = i_rst_n ? cmp_out_valid : '0;
  assign o_dec_in_ready  = i_rst_n ? dec_in_ready : '0;
  assign o_dec_out_valid = i_rst_n ? dec_out_valid : '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    imc_cold_cmp_lane u_cmp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_cmp_start),
      .i_in_valid (i_cmp_in_valid[lane]),
      .o_in_ready (cmp_in_ready[lane]),
      .i_in_data  (i_cmp_in_data[lane]),
      .o_out_valid(cmp_out_valid[lane]),
      .i_out_ready(i_cmp_out_ready[lane]),
      .o_out_data (o_cmp_out_data[lane]),
      .o_out_index(o_cmp_out_index[lane]),
      .o_done     (o_cmp_done[lane]),
      .o_len      (o_cmp_len[lane]),
      .o_raw      (o_cmp_raw[lane]),
      .o_zero     (o_cmp_zero[lane])
    );

    imc_cold_dec_lane u_dec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_dec_start),
      .i_len      (i_dec_len[lane]),
      .i_in_valid (i_dec_in_valid[lane]),
      .o_in_ready (dec_in_ready[lane]),
      .i_in_data  (i_dec_in_data[lane]),
      .o_out_valid(dec_out_valid[lane]),
      .i_out_ready(i_dec_out_ready[lane]),
      .o_out_data (o_dec_out_data[lane]),
      .o_out_index(o_dec_out_index[lane]),
      .o_done     (o_dec_done[lane]),
      .o_error    (o_dec_error[lane])
    );
  end

  // verilog_format: off
  // Assertions
  a_cmp_start_pulse: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_start |=> !i_cmp_start);
  a_dec_start_pulse: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_start |=> !i_dec_start);
  // verilog_format: on

endmodule
