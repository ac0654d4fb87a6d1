// Request selection for one channel. A request is a candidate when a slot of its class
// or a shared slot is free, a background request fits the limiter's room and no other
// path holds the claim, and its tenant has deficit left or may still borrow. Tenants with
// deficit left win over borrowers, then the turn tenant and the others in round robin
// order (borrowers from their own pointer), then foreground before background (turned round while the tenant's background
// turn is due), unserved background paths before served ones, and metadata first. The
// per-tenant paths are ranked first among themselves in a tenant order taken from flops, and
// their winner meets the shared paths in a four-leaf tree of pairwise compares.
module imc_memport_issue
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
    parameter bit WRITE = 1'b0,
    parameter int NUM_SRC = NUM_MEM_WR_SRC,
    localparam int SRC_W = $clog2(NUM_SRC),
    localparam int PER_TENANT = (NUM_SRC - NUM_SHARED_PATHS) / NUM_TENANTS,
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
  input  logic [TENANT_W-1:0]    i_borrow_turn,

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

  if (NUM_SRC != NUM_SHARED_PATHS + PER_TENANT * NUM_TENANTS) begin : g_bad_paths
    $error("paths after the shared ones must split evenly over the tenants");
  end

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
  // A per-tenant path takes its tenant from its index, which keeps the tenant field of the
  // request off the candidate check. An assertion holds the field to the index.
  logic [NUM_SRC-1:0][TENANT_W-1:0] path_tenant;

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      path_tenant[src] = (src < NUM_SHARED_PATHS) ? i_req[src].tenant :
          TENANT_W'((src - NUM_SHARED_PATHS) % NUM_TENANTS);
    end
  end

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
      tenant = path_tenant[src];
      group = reserved_group(i_req[src].mclass, i_req[src].bg, tenant);
      slot_ok[src] = i_group_free[group] || i_group_free[GROUP_SHARED];
      slot[src] = i_group_free[group] ? i_group_slot[group] : i_group_slot[GROUP_SHARED];
      limit_ok[src] = !i_req[src].bg || BG_USED_W'(i_req[src].len) + BG_USED_W'(1) <= i_bg_room;
      claim_ok[src] = !i_req[src].bg || !i_claim_valid || i_claim_mine[src];
      ready_ok[src] = i_valid[src] && i_room && slot_ok[src] && limit_ok[src] && claim_ok[src];
      served[src] = i_req[src].bg && i_served[tenant][src];
      candidate[src] = ready_ok[src] && (i_allow[tenant] || i_borrow[tenant]) &&
          (i_req[src].bg ? !(served[src] && i_served_hold[tenant]) : !i_fg_hold[tenant]);
      distance = tenant - (i_allow[tenant] ? i_turn : i_borrow_turn);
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

  // Tenant order
  // Per-tenant paths carry foreground only, so between two tenants the deficit flag and the
  // distance from the turn decide, and both come from flops. ahead[t][u] is set when tenant u
  // ranks before tenant t.
  logic [NUM_TENANTS-1:0][NUM_TENANTS-1:0] ahead;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int u = 0; u < NUM_TENANTS; u++) begin
        logic [TENANT_W:0] key_u;
        logic [TENANT_W:0] key_t;
        key_u = {!i_allow[u], TENANT_W'(u) - (i_allow[u] ? i_turn : i_borrow_turn)};
        key_t = {!i_allow[t], TENANT_W'(t) - (i_allow[t] ? i_turn : i_borrow_turn)};
        ahead[t][u] = key_u < key_t;
      end
    end
  end

  // First level, over the per-tenant paths
  localparam int LOCAL_W = 1 + $clog2(PER_TENANT + 1);

  logic [NUM_TENANTS-1:0] tenant_candidate;
  logic [NUM_SRC-1:0] local_pick;
  logic [NUM_SRC-1:0] local_grant;
  logic local_valid;
  logic [RANK_W-1:0] local_rank;
  logic [SRC_W-1:0] local_src;

  always_comb begin
    tenant_candidate = '0;
    local_pick = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int j = 0; j < PER_TENANT; j++) begin
        int src;
        logic beaten;
        logic [LOCAL_W-1:0] key_j;
        src = NUM_SHARED_PATHS + j * NUM_TENANTS + t;
        key_j = {i_req[src].mclass != CLASS_META, (LOCAL_W - 1)'(j)};
        beaten = 1'b0;
        for (int k = 0; k < PER_TENANT; k++) begin
          int other;
          logic [LOCAL_W-1:0] key_k;
          other = NUM_SHARED_PATHS + k * NUM_TENANTS + t;
          key_k = {i_req[other].mclass != CLASS_META, (LOCAL_W - 1)'(k)};
          if (k != j && candidate[other] && key_k < key_j) begin
            beaten = 1'b1;
          end
        end
        local_pick[src] = candidate[src] && !beaten;
        if (candidate[src]) begin
          tenant_candidate[t] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    local_grant = '0;
    local_rank = '0;
    local_src = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int j = 0; j < PER_TENANT; j++) begin
        int src;
        src = NUM_SHARED_PATHS + j * NUM_TENANTS + t;
        local_grant[src] = local_pick[src] && tenant_candidate[t] &&
            ((tenant_candidate & ahead[t]) == '0);
        local_rank = local_rank | (local_grant[src] ? rank[src] : '0);
        local_src = local_src | (local_grant[src] ? SRC_W'(src) : '0);
      end
    end
  end

  assign local_valid = tenant_candidate != '0;

  // Second level, a tree over the shared paths and the first level's winner
  // The ranks are unique because they end in the requester index, so the tree picks the same
  // request as a linear search.
  localparam int LEAVES = NUM_SHARED_PATHS + 1;
  localparam int LEAF_W = $clog2(LEAVES);

  logic [LEAVES-1:0] node_valid[LEAF_W+1];
  logic [LEAVES-1:0][RANK_W-1:0] node_rank[LEAF_W+1];
  logic [LEAVES-1:0][SRC_W-1:0] node_src[LEAF_W+1];

  always_comb begin
    for (int leaf = 0; leaf < NUM_SHARED_PATHS; leaf++) begin
      node_valid[0][leaf] = candidate[leaf];
      node_rank[0][leaf] = rank[leaf];
      node_src[0][leaf] = SRC_W'(leaf);
    end
    node_valid[0][LEAVES-1] = local_valid;
    node_rank[0][LEAVES-1] = local_rank;
    node_src[0][LEAVES-1] = local_src;
    for (int level = 1; level <= LEAF_W; level++) begin
      node_valid[level] = '0;
      node_rank[level]  = '0;
      node_src[level]   = '0;
      for (int node = 0; node < (LEAVES >> level); node++) begin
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

  assign o_grant_valid = node_valid[LEAF_W][0];
  assign o_grant_src = node_src[LEAF_W][0];
  assign o_grant = o_grant_valid ? NUM_SRC'(1) << o_grant_src : '0;

  // Read through views padded to a power of two, since the tools cannot bound the chosen index
  logic [(1 << SRC_W)-1:0][SLOT_W-1:0] slot_span;
  mem_req_t [(1 << SRC_W)-1:0] req_span;

  assign slot_span = $bits(slot_span)'(slot);
  assign req_span = $bits(req_span)'(i_req);
  assign o_grant_slot = slot_span[o_grant_src];
  assign o_grant_req = req_span[o_grant_src];

  // Reference choice for the assertion below, a linear search over every candidate with the
  // rank rebuilt from the request fields
  function automatic logic [SRC_W:0] flat_choice(
      input logic [NUM_SRC-1:0] valid, input mem_req_t [NUM_SRC-1:0] req,
      input logic [NUM_TENANTS-1:0] allow, input logic [TENANT_W-1:0] turn,
      input logic [TENANT_W-1:0] borrow_turn,
      input logic [NUM_TENANTS-1:0] bg_first,
      input logic [NUM_TENANTS-1:0][NUM_SRC-1:0] served_set);
    logic found;
    logic [RANK_W-1:0] best_rank;
    logic [SRC_W-1:0] best_src;
    found = 1'b0;
    best_rank = '0;
    best_src = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      logic [RANK_W-1:0] value;
      logic [TENANT_W-1:0] tenant;
      tenant = req[src].tenant;
      value = {
        !allow[tenant], tenant - (allow[tenant] ? turn : borrow_turn), req[src].bg ^ bg_first[tenant],
        req[src].bg && served_set[tenant][src], req[src].mclass != CLASS_META, SRC_W'(src)
      };
      if (valid[src] && (!found || value < best_rank)) begin
        found = 1'b1;
        best_rank = value;
        best_src = SRC_W'(src);
      end
    end
    return {found, best_src};
  endfunction

  // Assertions
  a_two_level_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {o_grant_valid, o_grant_valid ? o_grant_src : SRC_W'(0)} ==
      flat_choice(candidate, i_req, i_allow, i_turn, i_borrow_turn, i_bg_first, i_served));

  for (genvar src = NUM_SHARED_PATHS; src < NUM_SRC; src++) begin : g_assert_own
    a_path_tenant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[src] |-> i_req[src].tenant == path_tenant[src] && !i_req[src].bg);
  end

  // A held copy that checks ready matches the request at the input, which stays unchanged
  // until it is granted.
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_assert
    a_held_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_ok[src] |-> ready_ok[src] && i_req[src].bg && i_req[src].tenant == held_tenant_r[src]);
  end

endmodule
