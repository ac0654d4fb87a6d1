// Request selection for one channel. A request is a candidate when a slot of its class
// or a shared slot is free, a background request fits the limiter's room, and its
// tenant has deficit left or may still borrow. Tenants with deficit left win over
// borrowers. Within each tier the turn tenant goes first, then the other tenants in
// round robin order after the turn, and within a tenant foreground before background
// and metadata before the other classes.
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
  input  logic     [NUM_SRC-1:0] i_valid,
  input  mem_req_t [NUM_SRC-1:0] i_req,
  input  logic                   i_room,

  input  logic [NUM_GROUPS-1:0]             i_group_free,
  input  logic [NUM_GROUPS-1:0][SLOT_W-1:0] i_group_slot,

  input  logic [BG_USED_W-1:0] i_bg_room,

  input  logic [NUM_TENANTS-1:0] i_allow,
  input  logic [NUM_TENANTS-1:0] i_borrow,
  input  logic [TENANT_W-1:0]    i_turn,

  output logic [NUM_SRC-1:0]     o_grant,
  output logic                   o_grant_valid,
  output logic [SRC_W-1:0]       o_grant_src,
  output logic [SLOT_W-1:0]      o_grant_slot,
  output mem_req_t               o_grant_req,
  output logic [NUM_TENANTS-1:0] o_pending,
  output logic [NUM_TENANTS-1:0] o_issuable
);

  localparam int RANK_W = 1 + TENANT_W + 2 + SRC_W;

  logic [NUM_SRC-1:0] slot_ok;
  logic [NUM_SRC-1:0] limit_ok;
  logic [NUM_SRC-1:0] ready_ok;
  logic [NUM_SRC-1:0] candidate;
  logic [NUM_SRC-1:0][RANK_W-1:0] rank;
  logic [NUM_SRC-1:0][SLOT_W-1:0] slot;

  // Per requester checks
  always_comb begin
    o_pending = '0;
    o_issuable = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      group_t group;
      logic [TENANT_W-1:0] distance;
      group = reserved_group(i_req[src].mclass, i_req[src].bg, i_req[src].tenant);
      slot_ok[src] = i_group_free[group] || i_group_free[GROUP_SHARED];
      slot[src] = i_group_free[group] ? i_group_slot[group] : i_group_slot[GROUP_SHARED];
      limit_ok[src] = !i_req[src].bg || BG_USED_W'(i_req[src].len) + BG_USED_W'(1) <= i_bg_room;
      ready_ok[src] = i_valid[src] && i_room && slot_ok[src] && limit_ok[src];
      candidate[src] = ready_ok[src] &&
          (i_allow[i_req[src].tenant] || i_borrow[i_req[src].tenant]);
      distance = i_req[src].tenant - i_turn;
      rank[src] = {
        !i_allow[i_req[src].tenant],
        distance,
        i_req[src].bg,
        i_req[src].mclass != CLASS_META,
        SRC_W'(src)
      };
      if (i_valid[src]) begin
        o_pending[i_req[src].tenant] = 1'b1;
      end
      if (ready_ok[src]) begin
        o_issuable[i_req[src].tenant] = 1'b1;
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
    node_rank[0] = rank;
    for (int src = 0; src < NUM_SRC; src++) begin
      node_src[0][src] = SRC_W'(src);
    end
    for (int level = 1; level <= SRC_W; level++) begin
      node_valid[level] = '0;
      node_rank[level] = '0;
      node_src[level] = '0;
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
  assign o_grant_req  = i_req[o_grant_src];

endmodule
