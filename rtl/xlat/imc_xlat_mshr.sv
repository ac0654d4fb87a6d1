// Miss registers of the translation cache. Each one owns an HPN, fetches its entry from the
// mapping table and keeps a list of the requests that wait for it. Once the entry is installed
// (or found in error, or fetched for no-allocate lookups only) the requests are replayed one by
// one through the lookup pipeline, and the register is freed when its list is empty and no
// replay or dropped read is still in flight.
module imc_xlat_mshr
  import imc_pkg::*;
  import imc_xlat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [DRAM_ADDR_W-1:12] i_map_base,

    // Search for the lookup stage
    input  logic [       HPN_W-1:0]            i_look_hpn,
    output logic                               o_match,
    output logic [      MSHR_W-1:0]            o_match_idx,
    input  logic [      MSHR_W-1:0]            i_look_idx,
    output logic                               o_look_err,
    input  logic [       SET_W-1:0]            i_pin_set,
    output logic [  CACHE_WAYS-1:0]            o_pinned,
    output logic [NUM_MCLASSES-1:0][CAP_W-1:0] o_free_count,

    // New miss
    input logic                i_new,
    input logic [MCLASS_W-1:0] i_new_mclass,
    input logic [   HPN_W-1:0] i_new_hpn,
    input logic                i_new_wb_wait,
    input logic [    WB_W-1:0] i_new_wb_idx,

    // Request joining a list (the new miss's own request included)
    input logic                 i_append,
    input logic    [MSHR_W-1:0] i_append_idx,
    input logic                 i_append_alloc,
    input waiter_t              i_append_req,

    // Fill and whole-entry install results
    input logic              i_fill_done,
    input logic              i_fill_ok,
    input logic [MSHR_W-1:0] i_fill_idx,
    input logic [ WAY_W-1:0] i_fill_way,
    input logic              i_install,
    input logic [MSHR_W-1:0] i_install_idx,
    input logic [ WAY_W-1:0] i_install_way,

    // Fills and replays into the pipeline
    input  logic                 i_block_bank_valid,
    input  logic    [BANK_W-1:0] i_block_bank,
    output logic                 o_issue_valid,
    output logic    [MSHR_W-1:0] o_issue_idx,
    output logic                 o_issue_fill,
    output logic                 o_issue_any_way,
    output logic    [ HPN_W-1:0] o_issue_hpn,
    output waiter_t              o_issue_req,
    input  logic                 i_issue_take,

    // Pipeline ops of a register leaving the data stage
    input  logic                i_done,
    input  logic   [MSHR_W-1:0] i_done_idx,
    input  logic   [MSHR_W-1:0] i_data_idx,
    output entry_t              o_data,

    // Write-back completions
    input logic            i_wb_free,
    input logic [WB_W-1:0] i_wb_free_idx,

    // Memory reads, one path per miss register class
    output logic     [NUM_MCLASSES-1:0] o_mem_rd_valid,
    input  logic     [NUM_MCLASSES-1:0] i_mem_rd_ready,
    output mem_req_t [NUM_MCLASSES-1:0] o_mem_rd,
    input  logic       i_mem_rdata_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Fills are single beats, so the beat number is not needed.
    input  mem_rdata_t i_mem_rdata,
    // verilator lint_on UNUSEDSIGNAL

    output logic o_fill_err,
    output logic o_busy
);

  // Register state
  mshr_state_e state_r[NUM_MSHRS];
  logic [HPN_W-1:0] hpn_r[NUM_MSHRS];
  logic [TENANT_W-1:0] tenant_r[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] alloc_r;
  logic [NUM_MSHRS-1:0] installed_r;
  logic [NUM_MSHRS-1:0] err_r;
  logic [NUM_MSHRS-1:0] read_out_r;
  logic [NUM_MSHRS-1:0] list_nonempty_r;
  logic [NUM_MSHRS-1:0] buffer_wait_r;
  logic [WAY_W-1:0] way_r[NUM_MSHRS];
  logic [WB_W-1:0] wb_idx_r[NUM_MSHRS];
  logic [WAITER_W-1:0] head_r[NUM_MSHRS];
  logic [WAITER_W-1:0] tail_r[NUM_MSHRS];
  logic [INFLIGHT_W-1:0] inflight_r[NUM_MSHRS];
  entry_t data_r[NUM_MSHRS];

  mshr_state_e state_nxt[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] alloc_nxt;
  logic [NUM_MSHRS-1:0] installed_nxt;
  logic [NUM_MSHRS-1:0] err_nxt;
  logic [NUM_MSHRS-1:0] read_out_nxt;
  logic [NUM_MSHRS-1:0] list_nonempty_nxt;
  logic [WAITER_W-1:0] head_nxt[NUM_MSHRS];
  logic [WAITER_W-1:0] tail_nxt[NUM_MSHRS];
  logic [INFLIGHT_W-1:0] inflight_nxt[NUM_MSHRS];

  // Waiter pool
  waiter_t waiter_r[NUM_WAITERS];
  logic [WAITER_W-1:0] next_r[NUM_WAITERS];
  logic [NUM_WAITERS-1:0] waiter_used_r;
  logic [WAITER_W-1:0] free_waiter;
  logic free_waiter_found;

  // Read request registers, one per class
  logic [NUM_MCLASSES-1:0] rd_valid_r;
  mem_req_t [NUM_MCLASSES-1:0] rd_r;

  logic [MSHR_W-1:0] new_idx;
  logic new_found;
  logic [NUM_MSHRS-1:0] is_free;
  logic [NUM_MSHRS-1:0] issue_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_MSHRS-1:0] issue_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [MSHR_W-1:0] issue_idx;
  logic [MSHR_W-1:0] append_idx;
  logic [WAITER_W-1:0] append_tail;
  logic [NUM_MCLASSES-1:0] rd_load;
  logic [NUM_MCLASSES-1:0] class_pend;
  logic [(1<<MCLASS_W)-1:0][MSHR_W-1:0] class_pend_idx;
  logic [NUM_MCLASSES-1:0][HPN_W-1:0] class_pend_hpn;
  logic [NUM_MCLASSES-1:0][TENANT_W-1:0] class_pend_tenant;
  logic rd_return;
  logic [MSHR_W-1:0] rd_return_idx;
  logic rd_return_err;
  logic pop;
  logic [WAITER_W-1:0] pop_slot;

  function automatic logic [WAITER_W-1:0] next_of(
      input logic [WAITER_W-1:0] slot, input logic [WAITER_W-1:0] next_table[NUM_WAITERS]);
    return (slot < WAITER_W'(NUM_WAITERS)) ? next_table[slot] : '0;
  endfunction

  function automatic logic [MCLASS_W-1:0] mshr_class(input int idx);
    return (idx >= NUM_TENANTS * MSHRS_PER_TENANT) ? MCLASS_W'(JOB_MCLASS) :
        MCLASS_W'(idx / MSHRS_PER_TENANT);
  endfunction

  // Search
  always_comb begin
    o_match     = 1'b0;
    o_match_idx = '0;
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      if (state_r[idx] != M_FREE && hpn_r[idx] == i_look_hpn) begin
        o_match     = 1'b1;
        o_match_idx = MSHR_W'(idx);
      end
    end
  end

  // Register indices take five bits for 18 registers, so every read by index is guarded
  assign o_look_err = (i_look_idx < MSHR_W'(NUM_MSHRS)) ? err_r[i_look_idx] : 1'b0;

  always_comb begin
    o_pinned = '0;
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      if (state_r[idx] == M_REPLAY && installed_r[idx] && hpn_r[idx][SET_W-1:0] == i_pin_set) begin
        o_pinned[way_r[idx]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      is_free[idx] = (state_r[idx] == M_FREE);
    end
    o_free_count = '0;
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      o_free_count[mshr_class(idx)] = o_free_count[mshr_class(idx)] + CAP_W'(is_free[idx]);
    end
  end

  // First free register of the new miss's class
  always_comb begin
    new_found = 1'b0;
    new_idx   = '0;
    for (int idx = NUM_MSHRS - 1; idx >= 0; idx--) begin
      if (is_free[idx] && mshr_class(idx) == i_new_mclass) begin
        new_found = 1'b1;
        new_idx   = MSHR_W'(idx);
      end
    end
  end

  assign append_idx = i_new ? new_idx : i_append_idx;
  assign append_tail = (append_idx < MSHR_W'(NUM_MSHRS)) ? tail_r[append_idx] : '0;

  // First free waiter slot
  always_comb begin
    free_waiter_found = 1'b0;
    free_waiter       = '0;
    for (int slot = NUM_WAITERS - 1; slot >= 0; slot--) begin
      if (!waiter_used_r[slot]) begin
        free_waiter_found = 1'b1;
        free_waiter       = WAITER_W'(slot);
      end
    end
  end

  // Fill and replay issue
  always_comb begin
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      issue_req[idx] = (state_r[idx] == M_FILLED ||
          (state_r[idx] == M_REPLAY && list_nonempty_r[idx])) &&
          !(i_block_bank_valid && hpn_r[idx][BANK_W-1:0] == i_block_bank);
    end
  end

  imc_rr_arb #(
      .N(NUM_MSHRS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (issue_req),
      .i_take     (i_issue_take),
      .o_valid    (o_issue_valid),
      .o_grant    (issue_grant),
      .o_grant_idx(issue_idx)
  );

  logic [WAITER_W-1:0] issue_head;
  logic [TENANT_W-1:0] issue_tenant;

  assign issue_head      = (issue_idx < MSHR_W'(NUM_MSHRS)) ? head_r[issue_idx] : '0;
  assign issue_tenant    = (issue_idx < MSHR_W'(NUM_MSHRS)) ? tenant_r[issue_idx] : '0;
  assign o_issue_idx     = issue_idx;
  assign o_issue_fill    = (issue_idx < MSHR_W'(NUM_MSHRS)) ? (state_r[issue_idx] == M_FILLED) : 1'b0;
  assign o_issue_any_way = (mshr_class(int'(issue_idx)) == MCLASS_W'(JOB_MCLASS));
  assign o_issue_hpn     = (issue_idx < MSHR_W'(NUM_MSHRS)) ? hpn_r[issue_idx] : '0;

  always_comb begin
    o_issue_req = '0;
    if (issue_head < WAITER_W'(NUM_WAITERS)) begin
      o_issue_req = waiter_r[issue_head];
    end
    if (o_issue_fill) begin
      o_issue_req        = '0;
      o_issue_req.kind   = OP_FILL;
      o_issue_req.tenant = issue_tenant;
    end
  end

  assign pop      = i_issue_take && o_issue_valid && !o_issue_fill;
  assign pop_slot = issue_head;
  assign o_data   = (i_data_idx < MSHR_W'(NUM_MSHRS)) ? data_r[i_data_idx] : '0;

  // Memory reads
  // Every class (each tenant and the jobs) has its own read register and its own path to
  // the memory port. A fill held there, by the background limiter or by its tenant's
  // turn, never stands in front of another class's fill.
  // The job class reads a register that a buffer's lookup waits on first, so a buffer's fill
  // waits for at most the scanner fill already in the read register
  always_comb begin
    logic buffer_pend;
    logic [MSHR_W-1:0] buffer_pend_idx;
    logic [HPN_W-1:0] buffer_pend_hpn;
    logic [TENANT_W-1:0] buffer_pend_tenant;
    class_pend         = '0;
    class_pend_idx     = '0;
    class_pend_hpn     = '0;
    class_pend_tenant  = '0;
    buffer_pend        = 1'b0;
    buffer_pend_idx    = '0;
    buffer_pend_hpn    = '0;
    buffer_pend_tenant = '0;
    for (int idx = NUM_MSHRS - 1; idx >= 0; idx--) begin
      if (state_r[idx] == M_PEND) begin
        class_pend[mshr_class(idx)]        = 1'b1;
        class_pend_idx[mshr_class(idx)]    = MSHR_W'(idx);
        class_pend_hpn[mshr_class(idx)]    = hpn_r[idx];
        class_pend_tenant[mshr_class(idx)] = tenant_r[idx];
        // A buffer's lookup may also join a tenant's register, which its own class reads
        if (buffer_wait_r[idx] && mshr_class(idx) == MCLASS_W'(JOB_MCLASS)) begin
          buffer_pend        = 1'b1;
          buffer_pend_idx    = MSHR_W'(idx);
          buffer_pend_hpn    = hpn_r[idx];
          buffer_pend_tenant = tenant_r[idx];
        end
      end
    end
    if (buffer_pend) begin
      class_pend_idx[JOB_MCLASS]    = buffer_pend_idx;
      class_pend_hpn[JOB_MCLASS]    = buffer_pend_hpn;
      class_pend_tenant[JOB_MCLASS] = buffer_pend_tenant;
    end
  end

  for (genvar mclass = 0; mclass < NUM_MCLASSES; mclass++) begin : g_read
    assign rd_load[mclass] = class_pend[mclass] && (!rd_valid_r[mclass] || i_mem_rd_ready[mclass]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r[mclass] <= 1'b0;
      end else if (rd_load[mclass]) begin
        rd_valid_r[mclass] <= 1'b1;
      end else if (i_mem_rd_ready[mclass]) begin
        rd_valid_r[mclass] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_load[mclass]) begin
        rd_r[mclass].addr   <= {i_map_base, 12'd0} +
            DRAM_ADDR_W'({class_pend_hpn[mclass][HPN_W-1:1], 6'd0});
        rd_r[mclass].len    <= '0;
        rd_r[mclass].tenant <= class_pend_tenant[mclass];
        rd_r[mclass].mclass <= CLASS_META;
        rd_r[mclass].bg     <= (mclass == JOB_MCLASS);
        rd_r[mclass].ctx    <= MEM_CTX_W'(class_pend_idx[mclass]);
      end
    end
  end

  assign o_mem_rd_valid = rd_valid_r;
  assign o_mem_rd       = rd_r;

  // Fill data
  assign rd_return      = i_mem_rdata_valid;
  assign rd_return_idx  = i_mem_rdata.ctx[MSHR_W-1:0];
  assign rd_return_err  = (i_mem_rdata.resp == RESP_SLVERR || i_mem_rdata.resp == RESP_DECERR);

  always_ff @(posedge i_clk) begin
    if (rd_return && ((rd_return_idx < MSHR_W'(NUM_MSHRS)) ?
        (state_r[rd_return_idx] == M_READ) : 1'b0)) begin
      data_r[rd_return_idx] <= i_mem_rdata.data[ENTRY_W-1:0];
      if ((rd_return_idx < MSHR_W'(NUM_MSHRS)) ? hpn_r[rd_return_idx][0] : 1'b0) begin
        data_r[rd_return_idx] <= i_mem_rdata.data[DATA_W-1:ENTRY_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fill_err <= 1'b0;
    end else begin
      o_fill_err <= rd_return && rd_return_err;
    end
  end

  // Next state of every register, events applied in a fixed order
  always_comb begin
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      logic app;
      logic popped;

      state_nxt[idx]         = state_r[idx];
      alloc_nxt[idx]         = alloc_r[idx];
      installed_nxt[idx]     = installed_r[idx];
      err_nxt[idx]           = err_r[idx];
      read_out_nxt[idx]      = read_out_r[idx];
      list_nonempty_nxt[idx] = list_nonempty_r[idx];
      head_nxt[idx]          = head_r[idx];
      tail_nxt[idx]          = tail_r[idx];
      inflight_nxt[idx]      = inflight_r[idx];

      // Write-back done
      if (i_wb_free && state_r[idx] == M_WAIT_WB && wb_idx_r[idx] == i_wb_free_idx) begin
        state_nxt[idx] = M_PEND;
      end

      // Read queued
      if (rd_load[mshr_class(idx)] && class_pend_idx[mshr_class(idx)] == MSHR_W'(idx)) begin
        state_nxt[idx]    = M_READ;
        read_out_nxt[idx] = 1'b1;
      end

      // Read data back
      if (rd_return && rd_return_idx == MSHR_W'(idx)) begin
        read_out_nxt[idx] = 1'b0;
        if (state_r[idx] == M_READ) begin
          err_nxt[idx]   = rd_return_err;
          state_nxt[idx] = (alloc_r[idx] && !rd_return_err) ? M_FILLED : M_REPLAY;
        end
      end

      // New miss
      if (i_new && new_idx == MSHR_W'(idx)) begin
        state_nxt[idx]     = i_new_wb_wait ? M_WAIT_WB : M_PEND;
        alloc_nxt[idx]     = 1'b0;
        installed_nxt[idx] = 1'b0;
        err_nxt[idx]       = 1'b0;
      end

      // Join, upgrading a no-allocate fetch that has already come back
      app = (i_new || i_append) && append_idx == MSHR_W'(idx);
      if (app && i_append_alloc) begin
        alloc_nxt[idx] = 1'b1;
        if (state_nxt[idx] == M_REPLAY && !installed_nxt[idx] && !err_nxt[idx]) begin
          state_nxt[idx] = M_FILLED;
        end
      end

      // Fill result
      if (i_fill_done && i_fill_idx == MSHR_W'(idx)) begin
        if (i_fill_ok) begin
          state_nxt[idx]     = M_REPLAY;
          installed_nxt[idx] = 1'b1;
        end else begin
          state_nxt[idx] = M_FILLED;
        end
      end

      // A whole-entry install wins over the fill
      if (i_install && i_install_idx == MSHR_W'(idx)) begin
        state_nxt[idx]     = M_REPLAY;
        installed_nxt[idx] = 1'b1;
        err_nxt[idx]       = 1'b0;
      end

      // Issue
      // Taken from the one-hot grant and the register's own state, not from the issue index,
      // to keep the arbiter off the long path into the waiting lists
      popped = i_issue_take && issue_grant[idx] && state_r[idx] != M_FILLED;
      if (i_issue_take && issue_grant[idx]) begin
        inflight_nxt[idx] = inflight_nxt[idx] + 1'b1;
        if (state_r[idx] == M_FILLED) begin
          state_nxt[idx] = M_FILLING;
        end
      end
      if (i_done && i_done_idx == MSHR_W'(idx)) begin
        inflight_nxt[idx] = inflight_nxt[idx] - 1'b1;
      end

      // Waiting list
      if (app) begin
        if (list_nonempty_r[idx] && !(popped && head_r[idx] == tail_r[idx])) begin
          head_nxt[idx] = popped ? next_of(head_r[idx], next_r) : head_r[idx];
        end else begin
          head_nxt[idx] = free_waiter;
        end
        tail_nxt[idx]          = free_waiter;
        list_nonempty_nxt[idx] = 1'b1;
      end else if (popped) begin
        if (head_r[idx] == tail_r[idx]) begin
          list_nonempty_nxt[idx] = 1'b0;
        end else begin
          head_nxt[idx] = next_of(head_r[idx], next_r);
        end
      end

      // Free once nothing refers to the register
      if (state_nxt[idx] == M_REPLAY && !list_nonempty_nxt[idx] && inflight_nxt[idx] == '0 &&
          !read_out_nxt[idx]) begin
        state_nxt[idx] = M_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int idx = 0; idx < NUM_MSHRS; idx++) begin
        state_r[idx]    <= M_FREE;
        inflight_r[idx] <= '0;
      end
      alloc_r         <= '0;
      installed_r     <= '0;
      err_r           <= '0;
      read_out_r      <= '0;
      list_nonempty_r <= '0;
    end else begin
      for (int idx = 0; idx < NUM_MSHRS; idx++) begin
        state_r[idx]    <= state_nxt[idx];
        inflight_r[idx] <= inflight_nxt[idx];
      end
      alloc_r         <= alloc_nxt;
      installed_r     <= installed_nxt;
      err_r           <= err_nxt;
      read_out_r      <= read_out_nxt;
      list_nonempty_r <= list_nonempty_nxt;
    end
  end

  // Registers with a buffer's lookup on their list
  logic append_buffer;

  assign append_buffer = (i_append_req.kind == OP_JOB_LOOKUP) &&
      !i_append_req.tag[LOOKUP_ID_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_wait_r <= '0;
    end else begin
      if (i_new) begin
        buffer_wait_r[new_idx] <= append_buffer;
      end else if (i_append && append_buffer) begin
        buffer_wait_r[i_append_idx] <= 1'b1;
      end
    end
  end

  // Fields that only matter while a register is in use
  always_ff @(posedge i_clk) begin
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      head_r[idx] <= head_nxt[idx];
      tail_r[idx] <= tail_nxt[idx];
    end
    if (i_new) begin
      hpn_r[new_idx]    <= i_new_hpn;
      tenant_r[new_idx] <= i_append_req.tenant;
      wb_idx_r[new_idx] <= i_new_wb_idx;
    end
    if (i_fill_done && i_fill_ok) begin
      way_r[i_fill_idx] <= i_fill_way;
    end
    if (i_install) begin
      way_r[i_install_idx] <= i_install_way;
    end
  end

  // Waiter pool
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiter_used_r <= '0;
    end else begin
      if (pop) begin
        waiter_used_r[pop_slot] <= 1'b0;
      end
      if (i_new || i_append) begin
        waiter_used_r[free_waiter] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_new || i_append) begin
      waiter_r[free_waiter] <= i_append_req;
      if ((append_idx < MSHR_W'(NUM_MSHRS)) ? (list_nonempty_r[append_idx] &&
          !(pop && issue_idx == append_idx && head_r[append_idx] == tail_r[append_idx])) : 1'b0)
      begin
        next_r[append_tail] <= free_waiter;
      end
    end
  end

  always_comb begin
    o_busy = 1'b0;
    for (int idx = 0; idx < NUM_MSHRS; idx++) begin
      if (state_r[idx] != M_FREE) begin
        o_busy = 1'b1;
      end
    end
  end

  // Assertions
  a_new_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new |-> new_found && free_waiter_found && !o_match);
  a_append_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append |-> free_waiter_found && state_r[i_append_idx] != M_FREE);
  a_one_list_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_new && i_append));
  for (genvar mclass = 0; mclass < NUM_MCLASSES; mclass++) begin : g_assert_read
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_valid[mclass] && !i_mem_rd_ready[mclass] |=> o_mem_rd_valid[mclass] && $stable(
        o_mem_rd[mclass]
    ));
  end
  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rdata_valid |-> read_out_r[rd_return_idx] && i_mem_rdata.last);
  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> inflight_r[i_done_idx] != '0);

endmodule
