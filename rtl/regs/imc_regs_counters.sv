// Per-tenant event counters, 64 bits each. Every counter can step in the same cycle, by
// one event from each of its two inputs, so the bank is kept in flops rather than a RAM.
// The low half steps at once and its carry reaches the high half a cycle later. A read
// returns the pending carry beside the high half, and the reader adds it back in so the
// two halves always agree.
module imc_regs_counters
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] i_inc,
    input logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] i_inc_second,

    input  logic [            TENANT_W-1:0] i_tenant,
    input  logic [$clog2(NUM_COUNTERS)-1:0] i_counter,
    output logic [         COUNTER_W/2-1:0] o_low,
    output logic [         COUNTER_W/2-1:0] o_high,
    output logic                            o_high_carry
);

  localparam int HALF_W = COUNTER_W / 2;

  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0][HALF_W-1:0] low_r;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0][HALF_W-1:0] high_r;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          {carry_r[tenant][counter], low_r[tenant][counter]} <=
              {1'b0, low_r[tenant][counter]} + (HALF_W + 1)'(i_inc[tenant][counter]) +
              (HALF_W + 1)'(i_inc_second[tenant][counter]);
          if (carry_r[tenant][counter]) begin
            high_r[tenant][counter] <= high_r[tenant][counter] + 1'b1;
          end
        end
      end
    end
  end

  // Read port
  logic [HALF_W-1:0] low;
  logic [HALF_W-1:0] high;
  logic carry;

  always_comb begin
    low   = '0;
    high  = '0;
    carry = 1'b0;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (i_counter == $clog2(NUM_COUNTERS)'(counter)) begin
        low   = low_r[i_tenant][counter];
        high  = high_r[i_tenant][counter];
        carry = carry_r[i_tenant][counter];
      end
    end
  end

  assign o_low        = low;
  assign o_high       = high;
  assign o_high_carry = carry;

  // Assertions
  a_carry_after_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r[0][0] |-> low_r[0][0] <= 1);

endmodule
