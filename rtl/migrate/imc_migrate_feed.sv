// Input registers of the four codec lanes. A buffer row read for lane b lands here a cycle later
// and waits until the lane takes it, so a lane's back-pressure never holds the buffer's read port.
module imc_migrate_feed
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                               i_issue,
    input  logic [ BLOCK_W-1:0]                i_issue_lane,
    input  logic [  DATA_W-1:0]                i_rd_data,
    output logic [NUM_BLOCKS-1:0]              o_can_issue,

    output logic [NUM_BLOCKS-1:0]              o_valid,
    output logic [NUM_BLOCKS-1:0][DATA_W-1:0] o_data,
    input  logic [NUM_BLOCKS-1:0]              i_ready
);

  logic                  inflight_r;
  logic [   BLOCK_W-1:0] inflight_lane_r;
  logic [NUM_BLOCKS-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
      valid_r    <= '0;
    end else begin
      inflight_r <= i_issue;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (inflight_r && inflight_lane_r == BLOCK_W'(b)) begin
          valid_r[b] <= 1'b1;
        end else if (valid_r[b] && i_ready[b]) begin
          valid_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    inflight_lane_r <= i_issue_lane;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (inflight_r && inflight_lane_r == BLOCK_W'(b)) begin
        o_data[b] <= i_rd_data;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      o_can_issue[b] = !valid_r[b] && !(inflight_r && inflight_lane_r == BLOCK_W'(b));
    end
  end

  assign o_valid = valid_r;

  // Assertions
  a_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_can_issue[i_issue_lane]);
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] && !i_ready[0] |=> valid_r[0] && $stable(o_data[0]));

endmodule
