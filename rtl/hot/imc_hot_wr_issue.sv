// Line issue of the write sequencer. The request under sequencing issues one line per cycle into
// the line pool, and the lines that a held tenant gave back go ahead of it from that tenant's
// replay queue. The next request is chosen a cycle ahead into a register and loaded only if it
// can still be loaded, and a request that steps aside for it later resumes where it stopped.
module imc_hot_wr_issue
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests waiting for the write engine
    input  req_info_t [NUM_SLOTS-1:0] i_info,
    input  logic      [NUM_SLOTS-1:0] i_wr_pending,
    input  logic      [NUM_SLOTS-1:0] i_overflow,
    output logic                      o_take_valid,
    output logic      [   SLOT_W-1:0] o_take_slot,
    output logic                      o_seq_done_valid,
    output logic      [   SLOT_W-1:0] o_seq_done_slot,
    output logic      [NUM_SLOTS-1:0] o_aside,

    // Tenant state
    input logic [NUM_TENANTS-1:0]                i_backed_up,
    input logic [NUM_TENANTS-1:0][BACKLOG_W-1:0] i_backlog,
    input logic [NUM_TENANTS-1:0]                i_pool_full,
    input logic [NUM_TENANTS-1:0]                i_rmw_busy,
    input logic [NUM_TENANTS-1:0]                i_held,

    // Lines given back by the commit stage and by the line pool
    input logic                i_drop_valid,
    input logic [TENANT_W-1:0] i_drop_tenant,
    input logic [  SLOT_W-1:0] i_drop_slot,
    input logic [  LINE_W-1:0] i_drop_line,
    input logic                i_pool_drop,
    input logic [TENANT_W-1:0] i_pool_drop_tenant,
    input logic [  SLOT_W-1:0] i_pool_drop_slot,
    input logic [  LINE_W-1:0] i_pool_drop_line,

    // Line issued into a free pool entry
    input  logic                i_line_room,
    output logic                o_line_issue,
    output logic                o_request_issue,
    output logic [  SLOT_W-1:0] o_issue_slot,
    output logic [  LINE_W-1:0] o_issue_line,
    output logic [TENANT_W-1:0] o_issue_tenant,
    output logic [   BUF_W-1:0] o_issue_buf,

    output logic o_idle
);

  // Cycles a request waits for a pool entry before it steps aside. A tenant whose lines
  // flow gets an entry back within about eight cycles, so only a stalled one steps aside.
  localparam int STALL_LIMIT = 16;
  localparam int STALL_W = $clog2(STALL_LIMIT + 1);

  // Request under sequencing
  logic                               cur_valid_r;
  logic [     SLOT_W-1:0]             cur_slot_r;
  logic [     LINE_W-1:0]             cur_line_r;
  logic [     LINE_W-1:0]             cur_last_r;
  logic [      BUF_W-1:0]             cur_buf_r;
  logic [   TENANT_W-1:0]             cur_tenant_r;

  logic                               load;
  logic [     SLOT_W-1:0]             load_slot;
  logic                               load_resume;
  logic [   TENANT_W-1:0]             load_tenant;
  logic                               waiting;
  logic [  NUM_SLOTS-1:0]             suspended_r;
  logic [  NUM_SLOTS-1:0]             aside_r;
  logic [  NUM_SLOTS-1:0][LINE_W-1:0] saved_line_r;
  logic [  NUM_SLOTS-1:0][ BUF_W-1:0] saved_buf_r;
  logic                               suspend;
  logic                               back_wait;
  logic                               held_wait;
  logic [NUM_TENANTS-1:0]             replay_valid;

  // The choice of the next request uses the pool state of the cycle before, to keep the pool
  // counts off the path through the arbiter. A request loaded a cycle late, or one that finds
  // its tenant's pool just filled and steps aside, is the only effect.
  logic [NUM_TENANTS-1:0]             pool_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_full_r <= '0;
    end else begin
      pool_full_r <= i_pool_full;
    end
  end

  // Choice of the next request
  // A request that stepped aside because its tenant backed up is loaded ahead of the others
  // once the tenant is clear, so the tenant's write path is refilled before a request of a
  // tenant that only borrows the port gets in. Within each group the tenant with the smallest
  // backlog goes first, because the port has just drained it and its path is the next to run
  // dry, and the requests of that tenant take turns.
  localparam int GROUPS = 2;
  localparam int RESUME = 0;
  localparam int NEW = 1;

  logic [NUM_TENANTS-1:0]                  tenant_clear;
  logic [  NUM_SLOTS-1:0][   TENANT_W-1:0] slot_tenant;
  logic [NUM_TENANTS-1:0][NUM_TENANTS-1:0] ahead_r;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_clear[t] = !i_backed_up[t] && !pool_full_r[t] && !i_rmw_busy[t] && !i_held[t] &&
          !replay_valid[t];
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_tenant[slot] = i_info[slot].tenant;
    end
  end

  // Lowest request, searched in one pass
  function automatic logic [NUM_SLOTS-1:0] lowest(input logic [NUM_SLOTS-1:0] bits);
    logic [NUM_SLOTS-1:0] result;
    logic                 seen;
    result = '0;
    seen   = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      result[slot] = bits[slot] && !seen;
      seen         = seen || bits[slot];
    end
    return result;
  endfunction

  // Round robin from the slot after the last one loaded. The requests after it and all of them
  // are searched at once, so the grant does not wait for a chain through the slots.
  function automatic logic [NUM_SLOTS-1:0] next_after(input logic [NUM_SLOTS-1:0] req,
                                                      input logic [SLOT_W-1:0] last);
    logic [NUM_SLOTS-1:0] late;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      late[slot] = req[slot] && ((SLOT_W + 1)'(slot) > (SLOT_W + 1)'(last));
    end
    return (late != '0) ? lowest(late) : lowest(req);
  endfunction

  function automatic logic [SLOT_W-1:0] index_of(input logic [NUM_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (onehot[slot]) begin
        index = index | SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // The emptiest tenant among those asking. The order is strict, so exactly one is first.
  function automatic logic [NUM_TENANTS-1:0] emptiest(
      input logic [NUM_TENANTS-1:0] asking, input logic [NUM_TENANTS-1:0][NUM_TENANTS-1:0] ahead);
    logic [NUM_TENANTS-1:0] first;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      first[t] = asking[t];
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (other != t && asking[other] && ahead[other][t]) begin
          first[t] = 1'b0;
        end
      end
    end
    return first;
  endfunction

  // The order of the tenants is taken from the backlogs of the cycle before, to keep the
  // backlog adders off the path through the arbiters. Equal backlogs go by tenant number, which
  // is also the order out of reset.
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (!i_rst_n) begin
          ahead_r[t][other] <= (t < other);
        end else begin
          ahead_r[t][other] <= (i_backlog[t] < i_backlog[other]) ||
              ((i_backlog[t] == i_backlog[other]) && (t < other));
        end
      end
    end
  end

  // Registered choice
  // The choice is made from flops into a register and loaded in the next cycle, which keeps the
  // 64-slot search off the paths into the request under sequencing and the request table. The
  // request chosen in a load cycle is left out of that cycle's choice, because its pending flag
  // only clears at the clock edge. Without a load the left-out request no longer asks anyway.
  // Each tenant's round robin runs on the slot state alone, and the tenant flags, which come
  // late, only pick one of the tenants' grants.
  logic [     GROUPS-1:0][  NUM_SLOTS-1:0]                group_req;
  logic [     GROUPS-1:0][NUM_TENANTS-1:0][NUM_SLOTS-1:0] tenant_req;
  logic [     GROUPS-1:0][NUM_TENANTS-1:0][NUM_SLOTS-1:0] tenant_grant;
  logic [     GROUPS-1:0][NUM_TENANTS-1:0][   SLOT_W-1:0] tenant_index;
  logic [     GROUPS-1:0][NUM_TENANTS-1:0]                asking;
  logic [     GROUPS-1:0][NUM_TENANTS-1:0]                first;
  logic [     GROUPS-1:0][     SLOT_W-1:0]                last_r;
  logic [     GROUPS-1:0]                                 group_any;
  logic [     GROUPS-1:0][  NUM_SLOTS-1:0]                group_grant;
  logic [     GROUPS-1:0][     SLOT_W-1:0]                group_index;
  logic [     GROUPS-1:0][   TENANT_W-1:0]                group_tenant;
  logic                                                   choice_valid_r;
  logic                                                   choice_resume_r;
  logic [  NUM_SLOTS-1:0]                                 choice_grant_r;
  logic [     SLOT_W-1:0]                                 choice_slot_r;
  logic [   TENANT_W-1:0]                                 choice_tenant_r;
  logic                                                   choice_ok;
  logic [  NUM_SLOTS-1:0]                                 pending_seen_r;
  logic [  NUM_SLOTS-1:0]                                 fresh;
  logic [     SLOT_W-1:0]                                 fresh_slot;
  logic [   TENANT_W-1:0]                                 fresh_tenant;
  logic [NUM_TENANTS-1:0]                                 other_asking;
  logic                                                   fresh_load;

  always_comb begin
    logic [NUM_SLOTS-1:0] free_of_choice;
    free_of_choice = cur_valid_r ? '1 : ~choice_grant_r;
    group_req[RESUME] = aside_r & free_of_choice;
    group_req[NEW] = (i_wr_pending | (suspended_r & ~aside_r)) & free_of_choice;
    for (int g = 0; g < GROUPS; g++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          tenant_req[g][t][slot] = group_req[g][slot] && (slot_tenant[slot] == TENANT_W'(t));
        end
        tenant_grant[g][t] = next_after(tenant_req[g][t], last_r[g]);
        tenant_index[g][t] = index_of(tenant_grant[g][t]);
        asking[g][t] = (tenant_req[g][t] != '0) && tenant_clear[t];
      end
      first[g]        = emptiest(asking[g], ahead_r);
      group_any[g]    = (asking[g] != '0);
      group_grant[g]  = '0;
      group_index[g]  = '0;
      group_tenant[g] = '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (first[g][t]) begin
          group_grant[g]  = group_grant[g] | tenant_grant[g][t];
          group_index[g]  = group_index[g] | tenant_index[g][t];
          group_tenant[g] = group_tenant[g] | TENANT_W'(t);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_valid_r  <= 1'b0;
      choice_resume_r <= 1'b0;
      choice_grant_r  <= '0;
      last_r          <= {GROUPS{SLOT_W'(NUM_SLOTS - 1)}};
    end else begin
      choice_valid_r  <= group_any[RESUME] || group_any[NEW];
      choice_resume_r <= group_any[RESUME];
      choice_grant_r  <= group_any[RESUME] ? group_grant[RESUME] : group_grant[NEW];
      if (load && load_resume) begin
        last_r[RESUME] <= load_slot;
      end
      if (load && !load_resume) begin
        last_r[NEW] <= load_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    choice_slot_r   <= group_any[RESUME] ? group_index[RESUME] : group_index[NEW];
    choice_tenant_r <= group_any[RESUME] ? group_tenant[RESUME] : group_tenant[NEW];
  end

  // The registered choice is used only while its request still asks in its group and its tenant
  // is still clear, so a request whose state changed since the choice is never loaded.
  always_comb begin
    logic still_asking;
    if (choice_resume_r) begin
      still_asking = (choice_grant_r & aside_r) != '0;
    end else begin
      still_asking = (choice_grant_r & (i_wr_pending | (suspended_r & ~aside_r))) != '0;
    end
    choice_ok = choice_valid_r && still_asking && tenant_clear[choice_tenant_r];
  end

  // Write that finds the sequencer idle
  // A request whose pending flag rose in this cycle, after a cycle in which nothing could be
  // chosen, is loaded at once if it is the only request that asks, which is what the choice of
  // this cycle would give. A lone write thus starts without the cycle of the registered choice.
  // Nothing is masked out of the choice in such a cycle, so the check reads the slot state
  // directly, and the load selects follow the registered choice's valid flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_seen_r <= '0;
    end else begin
      pending_seen_r <= i_wr_pending;
    end
  end

  always_comb begin
    logic [NUM_SLOTS-1:0] others;
    fresh        = i_wr_pending & ~pending_seen_r;
    fresh_slot   = index_of(fresh);
    fresh_tenant = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (fresh[slot]) begin
        fresh_tenant = fresh_tenant | slot_tenant[slot];
      end
    end
    others = aside_r | (i_wr_pending & pending_seen_r) | (suspended_r & ~aside_r);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [NUM_SLOTS-1:0] mine;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        mine[slot] = others[slot] && (slot_tenant[slot] == TENANT_W'(t));
      end
      other_asking[t] = (mine != '0) && tenant_clear[t];
    end
    fresh_load = !cur_valid_r && !choice_valid_r && (fresh != '0) &&
        tenant_clear[fresh_tenant] && (other_asking == '0);
  end

  // A request steps aside only for one that can be loaded.
  assign waiting = choice_ok;
  assign load = (choice_ok && !cur_valid_r) || fresh_load;
  assign load_slot = choice_valid_r ? choice_slot_r : fresh_slot;
  assign load_resume = choice_valid_r && choice_resume_r;
  assign load_tenant = choice_valid_r ? choice_tenant_r : fresh_tenant;
  assign o_take_valid = fresh_load || (choice_ok && !cur_valid_r &&
                                       (choice_grant_r & suspended_r) == '0);
  assign o_take_slot = load_slot;

  // Write buffer requests, one line per cycle. An overflow of the request stops it
  // before the next line is read. A line given back goes ahead of the request under
  // sequencing, and the request of a held tenant steps aside at once.
  logic issue;
  logic stop;
  logic old_wait;
  logic replay_go;

  assign stop = cur_valid_r && i_overflow[cur_slot_r];
  assign old_wait = cur_valid_r && !stop && i_rmw_busy[cur_tenant_r] && waiting;
  assign back_wait = cur_valid_r && !stop && i_backed_up[cur_tenant_r] && waiting;
  assign held_wait = cur_valid_r && !stop && i_held[cur_tenant_r];
  assign issue            = cur_valid_r && !stop && !old_wait && !back_wait && !held_wait &&
                            !replay_go && i_line_room && !i_pool_full[cur_tenant_r];
  assign o_line_issue = issue || (replay_go && i_line_room);
  assign o_request_issue = issue;

  // A request that has waited STALL_LIMIT cycles for a pool entry steps aside while another
  // request can be loaded, and resumes later from the line it stopped at. It steps aside at
  // once while its tenant's old-line register is busy, because that register waits on the
  // tenant's turn at the port, and while its tenant is backed up.
  logic [STALL_W-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else if (!cur_valid_r || !i_pool_full[cur_tenant_r] || suspend) begin
      stall_r <= '0;
    end else if (stall_r != STALL_W'(STALL_LIMIT)) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  assign suspend          = old_wait || back_wait || held_wait ||
                            (cur_valid_r && !stop && i_pool_full[cur_tenant_r] && waiting &&
                             (stall_r == STALL_W'(STALL_LIMIT)));

  assign o_seq_done_valid = stop || (issue && (cur_line_r == cur_last_r));
  assign o_seq_done_slot = cur_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (load) begin
      cur_valid_r <= 1'b1;
    end else if (o_seq_done_valid || suspend) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspended_r <= '0;
      aside_r     <= '0;
    end else begin
      if (load) begin
        suspended_r[load_slot] <= 1'b0;
        aside_r[load_slot]     <= 1'b0;
      end
      if (suspend) begin
        suspended_r[cur_slot_r] <= 1'b1;
        aside_r[cur_slot_r]     <= back_wait || held_wait;
      end
    end
  end

  assign o_aside = suspended_r;

  always_ff @(posedge i_clk) begin
    if (suspend) begin
      saved_line_r[cur_slot_r] <= cur_line_r;
      saved_buf_r[cur_slot_r]  <= cur_buf_r;
    end
  end

  // Start of each request, picked per slot ahead of the load
  logic [NUM_SLOTS-1:0][LINE_W-1:0] start_line;
  logic [NUM_SLOTS-1:0][ BUF_W-1:0] start_buf;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      start_line[slot] = suspended_r[slot] ? saved_line_r[slot] : i_info[slot].first_line;
      start_buf[slot]  = suspended_r[slot] ? saved_buf_r[slot] : i_info[slot].buf_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_slot_r   <= load_slot;
      cur_line_r   <= start_line[load_slot];
      cur_last_r   <= i_info[load_slot].last_line;
      cur_buf_r    <= start_buf[load_slot];
      cur_tenant_r <= load_tenant;
    end else if (issue) begin
      cur_line_r <= cur_line_r + 1'b1;
      cur_buf_r  <= cur_buf_r + 1'b1;
    end
  end

  // Lines given back
  // Each tenant keeps the lines it gave back in a queue of its own, from the pool drops and
  // from the commit stage, one line per tenant per cycle. A pool drop yields to a commit drop
  // of the same tenant. Once the tenant is clear, its queue goes first, one line per cycle,
  // and none of its requests is loaded until the queue is empty. The request's own state is
  // never touched, so a line given back still counts as issued and not committed.
  localparam int REPLAY_W = SLOT_W + LINE_W;

  logic [NUM_TENANTS-1:0]               replay_push;
  logic [NUM_TENANTS-1:0][REPLAY_W-1:0] replay_in;
  logic [NUM_TENANTS-1:0]               replay_room;
  logic [NUM_TENANTS-1:0][REPLAY_W-1:0] replay_head;
  logic [NUM_TENANTS-1:0]               replay_pop;
  logic [NUM_TENANTS-1:0]               replay_want;
  logic                                 replay_any;
  logic [   TENANT_W-1:0]               replay_tenant;
  logic [     SLOT_W-1:0]               replay_slot;
  logic [     LINE_W-1:0]               replay_line;
  logic [      BUF_W-1:0]               replay_buf;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_replay
    imc_fifo #(
        .WIDTH(REPLAY_W),
        .DEPTH(REPLAY_DEPTH)
    ) u_replay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(replay_push[t]),
        .o_ready(replay_room[t]),
        .i_data (replay_in[t]),
        .o_valid(replay_valid[t]),
        .i_ready(replay_pop[t]),
        .o_data (replay_head[t]),
        .o_count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic commit_here;
      logic pool_here;
      commit_here = i_drop_valid && (i_drop_tenant == TENANT_W'(t));
      pool_here = i_pool_drop && (i_pool_drop_tenant == TENANT_W'(t));
      replay_push[t] = commit_here || pool_here;
      replay_in[t] = commit_here ? {i_drop_slot, i_drop_line} :
          {i_pool_drop_slot, i_pool_drop_line};
      replay_want[t] = replay_valid[t] && !i_held[t] && !i_pool_full[t];
    end
  end

  // The tenants' queues are short and never refilled while they drain, so a fixed order
  // among them starves none.
  always_comb begin
    replay_any    = 1'b0;
    replay_tenant = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if (replay_want[t]) begin
        replay_any    = 1'b1;
        replay_tenant = TENANT_W'(t);
      end
    end
    {replay_slot, replay_line} = replay_head[replay_tenant];
  end

  // The buffer index follows from the request's first line and buffer base.
  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t replay_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign replay_info = i_info[replay_slot];
  assign replay_buf  = replay_info.buf_base + BUF_W'(replay_line - replay_info.first_line);
  assign replay_go   = replay_any;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      replay_pop[t] = o_line_issue && replay_go && (replay_tenant == TENANT_W'(t));
    end
  end

  // Line issued in this cycle
  always_comb begin
    if (replay_go) begin
      o_issue_slot   = replay_slot;
      o_issue_line   = replay_line;
      o_issue_tenant = replay_tenant;
      o_issue_buf    = replay_buf;
    end else begin
      o_issue_slot   = cur_slot_r;
      o_issue_line   = cur_line_r;
      o_issue_tenant = cur_tenant_r;
      o_issue_buf    = cur_buf_r;
    end
  end

  assign o_idle = !cur_valid_r && (suspended_r == '0) && (replay_valid == '0);

  // Assertions
  a_step_aside_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && suspend));
  a_load_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !i_backed_up[i_info[load_slot].tenant]);
  a_aside_suspended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aside_r & ~suspended_r) == '0);

  // A request is loaded from the choice of the cycle before only while it still asks, in the
  // group it was chosen from, with the tenant it was chosen for
  a_choice_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      choice_grant_r
  ) && choice_valid_r == (choice_grant_r != '0));
  a_choice_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    choice_valid_r |-> choice_grant_r[choice_slot_r]);
  a_load_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> tenant_clear[i_info[load_slot].tenant] &&
        i_info[load_slot].tenant == load_tenant &&
        (load_resume ? aside_r[load_slot] :
         i_wr_pending[load_slot] || (suspended_r[load_slot] && !aside_r[load_slot])));
  a_fresh_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fresh));
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    a_first_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        first[g]
    ) && group_any[g] == (first[g] != '0));
  end
  a_load_not_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && !fresh_load |=> !choice_valid_r || choice_slot_r != cur_slot_r);

  // A held tenant issues nothing, and none of its requests is loaded while it holds lines to
  // give again
  a_held_no_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_issue |-> !i_held[o_issue_tenant]);
  a_held_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !i_held[i_info[load_slot].tenant] && !replay_valid[i_info[load_slot].tenant]);
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_replay_check
    a_replay_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_push[t] |-> replay_room[t]);
  end

  // A line that goes again was issued before: below the line its request stopped at, or within
  // a request that issued all its lines. No new line of a tenant goes while it has lines to give
  // again.
  a_replay_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_pop != '0 |-> replay_line >= replay_info.first_line &&
        (suspended_r[replay_slot] ? replay_line < saved_line_r[replay_slot] :
                                    replay_line <= replay_info.last_line));
  a_replay_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r |-> !replay_valid[cur_tenant_r]);

endmodule
