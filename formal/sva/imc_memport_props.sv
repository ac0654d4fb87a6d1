// Grant and background bounds of imc_memport as concurrent assertions, N, (K + 1) N + 1, C and G
// as the interface specification derives them (Tenant isolation)
module imc_memport_props
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
    parameter int RD_SRC = NUM_MEM_RD_SRC,
    parameter int WR_SRC = NUM_MEM_WR_SRC,
    // Longest read or write latency of the testbench's DRAM model (1,500 + 1,500 cycles for a
    // write), rounded up
    parameter int DRAM_LATENCY = 4096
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
    input logic [   BG_USED_W-1:0] bg_wr_room,
    input logic                    claim_valid,
    input logic [      RD_SRC-1:0] rd_claim,
    input logic [      WR_SRC-1:0] wr_claim
);

  localparam int LONGEST = MEM_BURST_MAX;
  localparam int DEBT_FLOOR = DEBT_MAX - 1 + 4 * LONGEST;

  localparam int DRAIN = 17 * BG_SUBWINDOW;

  logic [NUM_TENANTS-1:0][31:0] waited;
  logic [NUM_TENANTS-1:0][31:0] bound;
  logic [RD_SRC-1:0][31:0] rd_bg_waited;
  logic [WR_SRC-1:0][31:0] wr_bg_waited;
  logic [31:0] claim_held;
  logic [31:0] claim_bound;
  logic [31:0] claim_most;
  logic [NUM_TENANTS-1:0][31:0] bg_held;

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

  // Cycles each tenant has been ready without a grant, and cycles in which the background request
  // of a path has stayed ready without a background grant of its tenant, worked out once per clock
  always_ff @(posedge i_clk) begin
    logic [NUM_TENANTS-1:0] ready;
    logic [NUM_TENANTS-1:0] granted;
    logic [RD_SRC-1:0] rd_bg_ready;
    logic [WR_SRC-1:0] wr_bg_ready;
    logic [NUM_TENANTS-1:0] bg_granted;
    logic rd_shared;
    logic wr_shared;
    ready = '0;
    granted = '0;
    rd_bg_ready = '0;
    wr_bg_ready = '0;
    bg_granted = '0;
    rd_shared = group_free(1'b0, GROUP_SHARED);
    wr_shared = group_free(1'b1, GROUP_SHARED);
    for (int src = 0; src < RD_SRC; src++) begin
      if (i_rd_valid[src] && o_rd_ready[src]) begin
        granted[i_rd[src].tenant] = 1'b1;
        if (i_rd[src].bg) bg_granted[i_rd[src].tenant] = 1'b1;
      end else if (i_rd_valid[src] && ar_ready &&
                   (!i_rd[src].bg || (int'(i_rd[src].len) + 1 <= int'(bg_rd_room) &&
                                      (!claim_valid || rd_claim[src]))) &&
                   (rd_shared || group_free(
              1'b0, own_group(i_rd[src])
          ))) begin
        ready[i_rd[src].tenant] = 1'b1;
        rd_bg_ready[src] = i_rd[src].bg;
      end
    end
    for (int src = 0; src < WR_SRC; src++) begin
      if (i_wr_valid[src] && o_wr_ready[src]) begin
        granted[i_wr[src].tenant] = 1'b1;
        if (i_wr[src].bg) bg_granted[i_wr[src].tenant] = 1'b1;
      end else if (i_wr_valid[src] && wr_room &&
                   (!i_wr[src].bg || (int'(i_wr[src].len) + 1 <= int'(bg_wr_room) &&
                                      (!claim_valid || wr_claim[src]))) &&
                   (wr_shared || group_free(
              1'b1, own_group(i_wr[src])
          ))) begin
        ready[i_wr[src].tenant] = 1'b1;
        wr_bg_ready[src] = i_wr[src].bg;
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (!i_rst_n || !ready[tenant] || granted[tenant]) begin
        waited[tenant] <= '0;
      end else begin
        waited[tenant] <= waited[tenant] + 1'b1;
      end
    end
    for (int src = 0; src < RD_SRC; src++) begin
      if (!i_rst_n || !rd_bg_ready[src] || bg_granted[i_rd[src].tenant]) begin
        rd_bg_waited[src] <= '0;
      end else begin
        rd_bg_waited[src] <= rd_bg_waited[src] + 1'b1;
      end
    end
    for (int src = 0; src < WR_SRC; src++) begin
      if (!i_rst_n || !wr_bg_ready[src] || bg_granted[i_wr[src].tenant]) begin
        wr_bg_waited[src] <= '0;
      end else begin
        wr_bg_waited[src] <= wr_bg_waited[src] + 1'b1;
      end
    end
  end

  // Cycles the claim has been held, and C of the claimant's tenant
  always_comb begin
    logic [TENANT_W-1:0] claimant;
    claimant = '0;
    for (int src = 0; src < RD_SRC; src++) begin
      if (claim_valid && rd_claim[src] && i_rd_valid[src]) claimant = i_rd[src].tenant;
    end
    for (int src = 0; src < WR_SRC; src++) begin
      if (claim_valid && wr_claim[src] && i_wr_valid[src]) claimant = i_wr[src].tenant;
    end
    claim_bound = DRAM_LATENCY + DRAIN + (BG_EVERY + 1) * bound[claimant] + 2;
  end

  // G of a tenant with a background request valid, from the largest C of the tenants
  always_comb begin
    claim_most = 0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (DRAM_LATENCY + DRAIN + (BG_EVERY + 1) * bound[tenant] + 2 > claim_most) begin
        claim_most = DRAM_LATENCY + DRAIN + (BG_EVERY + 1) * bound[tenant] + 2;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [NUM_TENANTS-1:0] bg_valid;
    logic [NUM_TENANTS-1:0] bg_granted;
    bg_valid = '0;
    bg_granted = '0;
    for (int src = 0; src < RD_SRC; src++) begin
      if (i_rd_valid[src] && i_rd[src].bg) begin
        bg_valid[i_rd[src].tenant] = 1'b1;
        if (o_rd_ready[src]) bg_granted[i_rd[src].tenant] = 1'b1;
      end
    end
    for (int src = 0; src < WR_SRC; src++) begin
      if (i_wr_valid[src] && i_wr[src].bg) begin
        bg_valid[i_wr[src].tenant] = 1'b1;
        if (o_wr_ready[src]) bg_granted[i_wr[src].tenant] = 1'b1;
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (!i_rst_n || !bg_valid[tenant] || bg_granted[tenant]) begin
        bg_held[tenant] <= '0;
      end else begin
        bg_held[tenant] <= bg_held[tenant] + 1'b1;
      end
    end
  end

  for (genvar src = 0; src < RD_SRC; src++) begin : g_rd_bg
    a_bg_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[src] |-> rd_bg_waited[src] < (BG_EVERY + 1) * bound[i_rd[src].tenant] + 1);
  end

  for (genvar src = 0; src < WR_SRC; src++) begin : g_wr_bg
    a_bg_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[src] |-> wr_bg_waited[src] < (BG_EVERY + 1) * bound[i_wr[src].tenant] + 1);
  end

  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_held
    a_bg_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bg_held[tenant] < (BG_EVERY + 1) * bound[tenant] + 1 + 5 * claim_most);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !claim_valid) begin
      claim_held <= '0;
    end else begin
      claim_held <= claim_held + 1'b1;
    end
  end

  a_claim_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_held < claim_bound);

  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waited[tenant] < bound[tenant]);
  end

endmodule

bind imc_memport imc_memport_props #(
    .RD_SRC($bits(i_rd_valid)),
    .WR_SRC($bits(i_wr_valid))
) u_props (.*);
