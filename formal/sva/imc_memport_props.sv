// Grant bound of imc_memport as a concurrent assertion: a tenant whose request stays ready is
// granted within N cycles, N as the interface specification derives it (Tenant isolation)
module imc_memport_props
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
    parameter int RD_SRC = NUM_MEM_RD_SRC,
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

    input logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight,

    // Slots, queue room and the limiter's room, from inside the unit
    input logic [NUM_RD_SLOTS-1:0] rd_busy,
    input logic [NUM_WR_SLOTS-1:0] wr_busy,
    input logic                    ar_ready,
    input logic                    wr_room,
    input logic [   BG_USED_W-1:0] bg_rd_room,
    input logic [   BG_USED_W-1:0] bg_wr_room
);

  localparam int LONGEST = MEM_BURST_MAX;
  localparam int DEBT_FLOOR = DEBT_MAX - 1 + 4 * LONGEST;

  logic [NUM_TENANTS-1:0][31:0] waited;
  logic [NUM_TENANTS-1:0][31:0] bound;

  function automatic int quantum(logic [WEIGHT_W-1:0] weight);
    return ((weight == '0) ? 1 : int'(weight)) * 64;
  endfunction

  // A request's own group: foreground metadata of its tenant, job metadata, migration or none
  function automatic int own_group(mem_req_t req);
    if (req.mclass == CLASS_META) begin
      return req.bg ? GROUP_JOB_META : int'(req.tenant);
    end
    return (req.mclass == CLASS_MIGR) ? GROUP_MIGR : GROUP_SHARED;
  endfunction

  // N of each tenant at the programmed weights
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      int turns;
      turns = DEBT_FLOOR / quantum(i_weight[tenant]) + 1;
      bound[tenant] = 1 + 2 * (4 * turns + 1);
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (other != tenant) begin
          bound[tenant] += (turns + 1) * quantum(i_weight[other]) + DEBT_FLOOR;
        end
      end
    end
  end

  // A group has a free slot
  function automatic logic group_free(logic write, int group);
    for (int slot = group_first(write, group); slot <= group_last(write, group); slot++) begin
      if (write ? !wr_busy[slot] : !rd_busy[slot]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Cycles each tenant has been ready without a grant, worked out once per clock
  always_ff @(posedge i_clk) begin
    logic [NUM_TENANTS-1:0] ready;
    logic [NUM_TENANTS-1:0] granted;
    logic rd_shared;
    logic wr_shared;
    ready = '0;
    granted = '0;
    rd_shared = group_free(1'b0, GROUP_SHARED);
    wr_shared = group_free(1'b1, GROUP_SHARED);
    for (int src = 0; src < RD_SRC; src++) begin
      if (i_rd_valid[src] && o_rd_ready[src]) begin
        granted[i_rd[src].tenant] = 1'b1;
      end else if (i_rd_valid[src] && ar_ready && !ready[i_rd[src].tenant] &&
                   (!i_rd[src].bg || int'(i_rd[src].len) + 1 <= int'(bg_rd_room)) &&
                   (rd_shared || group_free(
              1'b0, own_group(i_rd[src])
          ))) begin
        ready[i_rd[src].tenant] = 1'b1;
      end
    end
    for (int src = 0; src < WR_SRC; src++) begin
      if (i_wr_valid[src] && o_wr_ready[src]) begin
        granted[i_wr[src].tenant] = 1'b1;
      end else if (i_wr_valid[src] && wr_room && !ready[i_wr[src].tenant] &&
                   (!i_wr[src].bg || int'(i_wr[src].len) + 1 <= int'(bg_wr_room)) &&
                   (wr_shared || group_free(
              1'b1, own_group(i_wr[src])
          ))) begin
        ready[i_wr[src].tenant] = 1'b1;
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (!i_rst_n || !ready[tenant] || granted[tenant]) begin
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
