// Round-robin arbiter; the pointer moves past the winner only when the grant is taken
module imc_rr_arb #(
  parameter int N = 4,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_take,
  output logic             o_valid,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_grant_idx
);

  logic [IDX_W-1:0] last_r;

  // Requests after the last winner come first, then the rest from index 0
  // Both groups are searched at once for their lowest request, so the grant does not wait for
  // a chain of N steps through the requests.
  function automatic logic [N-1:0] lowest(input logic [N-1:0] bits);
    logic [N-1:0] result;
    logic seen;
    result = '0;
    seen   = 1'b0;
    for (int i = 0; i < N; i++) begin
      result[i] = bits[i] && !seen;
      seen      = seen || bits[i];
    end
    return result;
  endfunction

  logic [N-1:0] after_last;
  logic [N-1:0] late_req;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      after_last[i] = (IDX_W + 1)'(i) > (IDX_W + 1)'(last_r);
    end
  end

  assign late_req = i_req & after_last;
  assign o_valid  = (i_req != '0);
  assign o_grant  = (late_req != '0) ? lowest(late_req) : lowest(i_req);

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (o_valid && i_take) begin
      last_r <= o_grant_idx;
    end
  end

  // Assertions
  a_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant));
  a_grant_requested: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0);

endmodule
