// Grant bound of imc_memport as a concurrent assertion: a tenant whose request stays ready is
// granted within N cycles, N as the interface specification derives it (Tenant isolation)
module imc_memport_props
  import imc_pkg::*;
#(
    parameter int RD_SRC = NUM_MEM_SRC,
    parameter int WR_SRC = NUM_MEM_SRC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [RD_SRC-1:0] i_rd_valid,
    input logic     [RD_SRC-1:0] o_rd_ready,
    input mem_req_t [RD_SRC-1:0] i_rd,
    input logic     [WR_SRC-1:0] i_wr_valid,
    input logic     [WR_SRC-1:0] o_wr_ready,
    input mem_req_t [WR_SRC-1:0] i_wr,

    input logic [NUM_TENANTS-1:0] rd_issuable,
    input logic [NUM_TENANTS-1:0] wr_issuable,

    input logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight
);

  localparam int DEBT_FLOOR = 512 - 1 + 4 * 16;

  logic [NUM_TENANTS-1:0] granted;
  logic [NUM_TENANTS-1:0][31:0] waited;
  logic [NUM_TENANTS-1:0][31:0] bound;

  function automatic int quantum(logic [WEIGHT_W-1:0] weight);
    return ((weight == '0) ? 1 : int'(weight)) * 64;
  endfunction

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      int turns;
      granted[tenant] = 1'b0;
      for (int src = 0; src < RD_SRC; src++) begin
        if (i_rd_valid[src] && o_rd_ready[src] && i_rd[src].tenant == TENANT_W'(tenant)) begin
          granted[tenant] = 1'b1;
        end
      end
      for (int src = 0; src < WR_SRC; src++) begin
        if (i_wr_valid[src] && o_wr_ready[src] && i_wr[src].tenant == TENANT_W'(tenant)) begin
          granted[tenant] = 1'b1;
        end
      end
      turns = DEBT_FLOOR / quantum(i_weight[tenant]) + 1;
      bound[tenant] = 1 + 2 * (4 * turns + 1);
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (other != tenant) begin
          bound[tenant] += (turns + 1) * quantum(i_weight[other]) + DEBT_FLOOR;
        end
      end
    end
  end

  // Cycles each tenant has been ready without a grant
  always_ff @(posedge i_clk) begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (!i_rst_n || !(rd_issuable[tenant] || wr_issuable[tenant]) || granted[tenant]) begin
        waited[tenant] <= '0;
      end else begin
        waited[tenant] <= waited[tenant] + 1'b1;
      end
    end
  end

  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waited[tenant] < bound[tenant]);
  end

endmodule

bind imc_memport imc_memport_props #(
    .RD_SRC($bits(i_rd_valid)),
    .WR_SRC($bits(i_wr_valid))
) u_props (.*);
