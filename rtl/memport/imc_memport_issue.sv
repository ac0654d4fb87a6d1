// Request selection for one channel. A request is a candidate when a slot of its class
// or a shared slot is free, a background request fits the limiter's room and no other
// path holds the claim, and its tenant has deficit left or may still borrow. Tenants with
// deficit left win over borrowers, then the turn tenant and the others in round robin
// order, then foreground before background (turned round while the tenant's background
// turn is due), unserved background paths before served ones, and metadata first.
module imc_memport_issue
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
    parameter bit WRITE = 1'b0,
    parameter int NUM_SRC = NUM_MEM_SRC,
    localparam int SRC_W = $clog2(NUM_SRC),
    localparam int NUM_SLOTS = WRITE ? NUM_WR_SLOTS : NUM_RD_SLOTS,
    localparam int SLOT_W = $clog2(NUM_SLOTS)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic     [NUM_SRC-1:0] i_valid,
  input mem_req_t [NUM_SRC-1:0] i_req,
  input logic                   i_room,

  input logic [NUM_GROUPS-1:0]             i_group_free,
  input logic [NUM_GROUPS-1:0][SLOT_W-1:0] i_group_slot,

  input logic [BG_USED_W-1:0] i_bg_room,
  input logic [BG_USED_W-1:0] i_bg_room_all,
  input logic                 i_claim_valid,
  input logic [  NUM_SRC-1:0] i_claim_mine,

  input  logic [NUM_TENANTS-1:0] i_allow,
  input  logic [NUM_TENANTS-1:0] i_borrow,
  input  logic [TENANT_W-1:0]    i_turn,

  input logic [NUM_TENANTS-1:0]              i_bg_first,
  input logic [NUM_TENANTS-1:0][NUM_SRC-1:0] i_served,
  input logic [NUM_TENANTS-1:0]              i_fg_hold,
  input logic [NUM_TENANTS-1:0]              i_served_hold,

  output logic     [    NUM_SRC-1:0] o_grant,
  output logic                       o_grant_valid,
  output logic     [      SRC_W-1:0] o_grant_src,
  output logic     [     SLOT_W-1:0] o_grant_slot,
  output mem_req_t                   o_grant_req,
  output logic     [NUM_TENANTS-1:0] o_pending,
  output logic     [NUM_TENANTS-1:0] o_issuable,

  output logic [NUM_TENANTS-1:0] o_bg_valid,
  output logic [NUM_TENANTS-1:0] o_unserved_valid,
  output logic [NUM_TENANTS-1:0] o_held_ready,
  output logic [NUM_TENANTS-1:0] o_held_unserved,
  output logic [    NUM_SRC-1:0] o_path_bg,
  output logic [    NUM_SRC-1:0] o_path_wait
);

  localparam int RANK_W = 1 + TENANT_W + 3 + SRC_W;

  logic [NUM_SRC-1:0] slot_ok;
  logic [NUM_SRC-1:0] limit_ok;
  logic [NUM_SRC-1:0] claim_ok;
  logic [NUM_SRC-1:0] ready_ok;
  logic [NUM_SRC-1:0] served;
  logic [NUM_SRC-1:0] candidate;
  logic [NUM_SRC-1:0][RANK_W-1:0] rank;
  logic [NUM_SRC-1:0][SLOT_W-1:0] slot;

  // Held background requests
  // A background request that was not granted is still there in the next cycle, unchanged.
  // We keep a copy and check it against the present slots, room and claim, so the other
  // channel and the turn see a ready request from flops instead of from this channel's inputs.
  logic [NUM_SRC-1:0] held_r;
  logic [NUM_SRC-1:0] granted_r;
  logic [NUM_SRC-1:0][TENANT_W-1:0] held_tenant_r;
  group_t [NUM_SRC-1:0] held_group_r;
  logic [NUM_SRC-1:0][BEATS_W-1:0] held_beats_r;
  logic [NUM_SRC-1:0] held_ok;
  logic [(1 << $bits(group_t))-1:0] group_free_span;

  // Padded to a power of two, since a held group is a register the tools cannot bound
  assign group_free_span = $bits(group_free_span)'(i_group_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      granted_r <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        held_r[src] <= i_valid[src] && i_req[src].bg;
      end
      granted_r <= o_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int src = 0; src < NUM_SRC; src++) begin
      held_tenant_r[src] <= i_req[src].tenant;
      held_group_r[src]  <= reserved_group(i_req[src].mclass, i_req[src].bg, i_req[src].tenant);
      held_beats_r[src]  <= BEATS_W'(i_req[src].len) + 1'b1;
    end
  end

  always_comb begin
    o_held_ready = '0;
    o_held_unserved = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      held_ok[src] = held_r[src] && !granted_r[src] && i_room &&
          (group_free_span[held_group_r[src]] || i_group_free[GROUP_SHARED]) &&
          BG_USED_W'(held_beats_r[src]) <= i_bg_room &&
          (!i_claim_valid || i_claim_mine[src]);
      if (held_ok[src]) begin
        o_held_ready[held_tenant_r[src]] = 1'b1;
        if (!i_served[held_tenant_r[src]][src]) begin
          o_held_unserved[held_tenant_r[src]] = 1'b1;
        end
      end
    end
  end

  // Per requester checks
  always_comb begin
    o_pending = '0;
    o_issuable = '0;
    o_bg_valid = '0;
    o_unserved_valid = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      group_t group;
      logic [TENANT_W-1:0] distance;
      logic [TENANT_W-1:0] tenant;
      logic first;
      tenant = i_req[src].tenant;
      group = reserved_group(i_req[src].mclass, i_req[src].bg, tenant);
      slot_ok[src] = i_group_free[group] || i_group_free[GROUP_SHARED];
      slot[src] = i_group_free[group] ? i_group_slot[group] : i_group_slot[GROUP_SHARED];
      limit_ok[src] = !i_req[src].bg || BG_USED_W'(i_req[src].len) + BG_USED_W'(1) <= i_bg_room;
      claim_ok[src] = !i_req[src].bg || !i_claim_valid || i_claim_mine[src];
      ready_ok[src] = i_valid[src] && i_room && slot_ok[src] && limit_ok[src] && claim_ok[src];
      served[src] = i_req[src].bg && i_served[tenant][src];
      candidate[src] = ready_ok[src] && (i_allow[tenant] || i_borrow[tenant]) &&
          (i_req[src].bg ? !(served[src] && i_served_hold[tenant]) : !i_fg_hold[tenant]);
      distance = tenant - i_turn;
      first = i_req[src].bg ^ i_bg_first[tenant];
      rank[src] = {
        !i_allow[tenant], distance, first, served[src], i_req[src].mclass != CLASS_META, SRC_W'(src)
      };
      o_path_bg[src] = i_valid[src] && i_req[src].bg;
      o_path_wait[src] = o_path_bg[src] &&
          (BG_USED_W'(i_req[src].len) + BG_USED_W'(1) > i_bg_room_all || !slot_ok[src] ||
           !claim_ok[src]);
      if (i_valid[src]) begin
        o_pending[tenant] = 1'b1;
      end
      if (ready_ok[src]) begin
        o_issuable[tenant] = 1'b1;
      end
      if (o_path_bg[src]) begin
        o_bg_valid[tenant] = 1'b1;
        if (!i_served[tenant][src]) begin
          o_unserved_valid[tenant] = 1'b1;
        end
      end
    end
  end

  // Lowest rank wins, in a tree of pairwise compares
  // NUM_SRC must be a power of two. The ranks are unique because they end in the requester
  // index, so the tree picks the same request as a linear search.
  logic [NUM_SRC-1:0] node_valid[SRC_W+1];
  logic [NUM_SRC-1:0][RANK_W-1:0] node_rank[SRC_W+1];
  logic [NUM_SRC-1:0][SRC_W-1:0] node_src[SRC_W+1];

  always_comb begin
    node_valid[0] = candidate;
    node_rank[0]  = rank;
    for (int src = 0; src < NUM_SRC; src++) begin
      node_src[0][src] = SRC_W'(src);
    end
    for (int level = 1; level <= SRC_W; level++) begin
      node_valid[level] = '0;
      node_rank[level]  = '0;
      node_src[level]   = '0;
      for (int node = 0; node < (NUM_SRC >> level); node++) begin
        logic take_right;
        take_right = node_valid[level-1][2*node+1] && (!node_valid[level-1][2*node] ||
            node_rank[level-1][2*node+1] < node_rank[level-1][2*node]);
        node_valid[level][node] = node_valid[level-1][2*node] || node_valid[level-1][2*node+1];
        node_rank[level][node] = take_right ? node_rank[level-1][2*node+1] :
            node_rank[level-1][2*node];
        node_src[level][node] = take_right ? node_src[level-1][2*node+1] :
            node_src[level-1][2*node];
      end
    end
  end

  assign o_grant_valid = node_valid[SRC_W][0];
  assign o_grant_src = node_src[SRC_W][0];
  assign o_grant = o_grant_valid ? NUM_SRC'(1) << o_grant_src : '0;

  assign o_grant_slot = slot[o_grant_src];
  assign o_grant_req = i_req[o_grant_src];

  // Assertions
  // A held copy that checks ready matches the request at the input, which stays unchanged
  // until it is granted.
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_assert
    a_held_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_ok[src] |-> ready_ok[src] && i_req[src].bg && i_req[src].tenant == held_tenant_r[src]);
  end

endmodule
