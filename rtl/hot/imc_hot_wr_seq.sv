// Write sequencer. The line issue sends one line per cycle to the write buffer, and the line
// lands in a small pool of entries. A line with a full mask, or one whose old contents are zero,
// is ready at once, and any other partial line asks for its old line, which comes back decoded
// and is merged under the byte mask. Ready lines are encoded oldest first, against per-tenant
// credits for the commit store behind the encoder. A backed-up tenant takes no shared entry or
// credit, and a tenant that the commit stage holds gives its pool lines back.
module imc_hot_wr_seq
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests waiting for the write engine
    input  req_info_t [  NUM_SLOTS-1:0] i_info,
    input  logic      [  NUM_SLOTS-1:0] i_wr_pending,
    input  logic      [  NUM_SLOTS-1:0] i_overflow,
    output logic                        o_take_valid,
    output logic      [     SLOT_W-1:0] o_take_slot,
    output logic                        o_issue_valid,
    output logic      [     SLOT_W-1:0] o_issue_slot,
    output logic                        o_seq_done_valid,
    output logic      [     SLOT_W-1:0] o_seq_done_slot,
    output logic      [  NUM_SLOTS-1:0] o_aside,
    output logic      [NUM_TENANTS-1:0] o_backed_up,

    // Write backlog behind the sequencer, per tenant
    input logic [NUM_TENANTS-1:0][WR_WAIT_W-1:0] i_wait_beats,
    input logic [NUM_TENANTS-1:0]                i_upd_held,

    // Write buffer read
    output logic                o_wbuf_rd_valid,
    input  logic                i_wbuf_rd_ready,
    output logic [TENANT_W-1:0] o_wbuf_rd_tenant,
    output logic [   BUF_W-1:0] o_wbuf_rd_idx,
    input  logic                i_wbuf_rsp_valid,
    input  logic [  DATA_W-1:0] i_wbuf_rsp_data,
    input  logic [  STRB_W-1:0] i_wbuf_rsp_mask,

    // Old-line reads
    output logic                   o_rmw_valid,
    input  logic [NUM_TENANTS-1:0] i_rmw_busy,
    output logic [     SLOT_W-1:0] o_rmw_slot,
    output logic [       LE_W-1:0] o_rmw_entry,
    output logic [     LINE_W-1:0] o_rmw_line,
    input  logic                   i_old_valid,
    input  logic [       LE_W-1:0] i_old_entry,
    input  logic [   TENANT_W-1:0] i_old_tenant,
    input  logic                   i_old_bad,
    input  logic [     DATA_W-1:0] i_old_line,

    // Encoded lines to the commit queue
    input  logic                    i_commit_pop,
    input  logic     [TENANT_W-1:0] i_commit_tenant,
    output logic                    o_enc_valid,
    output enc_tag_t                o_enc_tag,
    output logic                    o_enc_zero,
    output logic                    o_enc_fits16,
    output logic                    o_enc_fits32,
    output logic     [       255:0] o_enc_image,
    output logic     [  DATA_W-1:0] o_enc_line,

    // Held tenants and the lines the commit stage gives back
    input  logic [NUM_TENANTS-1:0] i_held,
    input  logic [NUM_TENANTS-1:0] i_drop_queued,
    input  logic [NUM_TENANTS-1:0] i_own_only,
    input  logic                   i_drop_valid,
    input  logic [   TENANT_W-1:0] i_drop_tenant,
    input  logic [     SLOT_W-1:0] i_drop_slot,
    input  logic [     LINE_W-1:0] i_drop_line,
    output logic [NUM_TENANTS-1:0] o_lines_out,

    output logic o_idle
);

  typedef enum logic [2:0] {
    LE_FREE      = 3'd0,
    LE_WAIT_WBUF = 3'd1,
    LE_NEED_OLD  = 3'd2,
    LE_WAIT_OLD  = 3'd3,
    LE_READY     = 3'd4
  } le_state_e;

  localparam int CREDIT_COUNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int LE_COUNT_W = $clog2(NUM_LINE_ENTRIES + 1);

  // Backlog at which a tenant is backed up, in lines between the issue and the commit stage
  // plus beats in its open gather and in closed bursts the port has not granted. A tenant whose
  // bursts the port takes at once stays below about 15 (ten lines between the pool and the
  // commit stage, an open gather and a burst in its request register), so only a tenant that
  // waits for the port reaches 18. It then has two bursts waiting and the lines of a third on
  // their way, which keep its path valid until the sequencer turns to it again.
  localparam int BACKLOG_LIMIT = 18;

  logic [NUM_TENANTS-1:0] backed_up_r;
  logic [NUM_TENANTS-1:0][BACKLOG_W-1:0] backlog;

  function automatic logic [DATA_W-1:0] byte_mask(input logic [STRB_W-1:0] mask);
    logic [DATA_W-1:0] bits;
    for (int b = 0; b < STRB_W; b++) begin
      bits[8*b+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  // Line entries
  le_state_e [NUM_LINE_ENTRIES-1:0]               le_state_r;
  logic      [NUM_LINE_ENTRIES-1:0][  SLOT_W-1:0] le_slot_r;
  logic      [NUM_LINE_ENTRIES-1:0][  LINE_W-1:0] le_line_r;
  logic      [NUM_LINE_ENTRIES-1:0]               le_bad_r;
  logic      [NUM_LINE_ENTRIES-1:0][TENANT_W-1:0] le_tenant_r;
  logic      [          DATA_W-1:0]               le_data_r   [NUM_LINE_ENTRIES];
  logic      [          STRB_W-1:0]               le_mask_r   [NUM_LINE_ENTRIES];

  function automatic logic [LE_W:0] first_in_state(input le_state_e [NUM_LINE_ENTRIES-1:0] state,
                                                   input le_state_e want);
    logic [LE_W:0] result;
    result = '0;
    for (int e = NUM_LINE_ENTRIES - 1; e >= 0; e--) begin
      if (state[e] == want) begin
        result = {1'b1, LE_W'(e)};
      end
    end
    return result;
  endfunction

  logic [         LE_W:0] free_entry;
  logic [         LE_W:0] need_old_entry;
  logic                   rmw_valid_r;
  logic [NUM_TENANTS-1:0] discard_r;
  logic [         LE_W:0] ready_entry;
  logic [NUM_TENANTS-1:0] can_take;
  logic [NUM_TENANTS-1:0] old_room;

  assign free_entry = first_in_state(le_state_r, LE_FREE);

  // First line waiting for its old contents whose tenant's old-line register is free. A held
  // tenant hands nothing over, and neither does one whose dropped reads are still out.
  always_comb begin
    need_old_entry = '0;
    for (int e = NUM_LINE_ENTRIES - 1; e >= 0; e--) begin
      if (le_state_r[e] == LE_NEED_OLD && old_room[le_tenant_r[e]] && !i_held[le_tenant_r[e]] &&
          !discard_r[le_tenant_r[e]]) begin
        need_old_entry = {1'b1, LE_W'(e)};
      end
    end
  end

  // Oldest ready line whose tenant may take a commit credit
  // Lines are picked in the order they were read from the write buffer, because the commit
  // stage gathers a tenant's slot writes only while they arrive in address order. Each entry
  // keeps a mask of the entries in use that are older than it.
  logic [NUM_LINE_ENTRIES-1:0][NUM_LINE_ENTRIES-1:0] older_r;
  logic [NUM_LINE_ENTRIES-1:0]                       in_use;
  logic [NUM_LINE_ENTRIES-1:0]                       candidate;

  always_comb begin
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      in_use[e]    = (le_state_r[e] != LE_FREE);
      candidate[e] = (le_state_r[e] == LE_READY) && can_take[le_tenant_r[e]];
    end
    ready_entry = '0;
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      if (candidate[e] && ((older_r[e] & candidate) == '0)) begin
        ready_entry = {1'b1, LE_W'(e)};
      end
    end
  end

  // Pool entries per tenant
  // As with the credits below, a tenant with no entry in use takes its own, and any other
  // takes one only while more are free than the tenants with none in use still keep. A
  // backed-up tenant takes only its own, and so does a tenant from the start of a hold until
  // one of its heads is applied without waiting for an update.
  // The counts are registers, stepped by the issue and by the entries that leave, so no count
  // over the entries lies on the issue path.
  logic [NUM_TENANTS-1:0][LE_COUNT_W-1:0] le_count_r;
  logic [LE_COUNT_W-1:0] le_total;
  logic [NUM_TENANTS-1:0] pool_full;

  always_comb begin
    le_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      le_total = le_total + le_count_r[t];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [LE_COUNT_W-1:0] keep;
      keep = '0;
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (other != t && le_count_r[other] == '0) begin
          keep = keep + 1'b1;
        end
      end
      if (le_count_r[t] == '0) begin
        pool_full[t] = (le_total == LE_COUNT_W'(NUM_LINE_ENTRIES));
      end else begin
        pool_full[t] = backed_up_r[t] || i_own_only[t] ||
            (LE_COUNT_W'(NUM_LINE_ENTRIES) - le_total) <= keep;
      end
    end
  end

  // Lines of each tenant between the pick and the encoder output
  localparam int ENC_LINES_W = 3;

  logic [NUM_TENANTS-1:0][ENC_LINES_W-1:0] enc_lines_r;

  // Line issue
  // The request under sequencing and the lines given back issue one line per cycle into a free
  // pool entry, while the write buffer request register can take it.
  logic                                    rq_free;
  logic                                    line_issue;
  logic                                    issue;
  logic [     SLOT_W-1:0]                  issue_slot;
  logic [     LINE_W-1:0]                  issue_line;
  logic [   TENANT_W-1:0]                  issue_tenant;
  logic [      BUF_W-1:0]                  issue_buf;
  logic                                    issue_idle;
  logic                                    pool_drop;
  logic [       LE_W-1:0]                  pool_drop_entry;

  assign rq_free = !o_wbuf_rd_valid || i_wbuf_rd_ready;

  imc_hot_wr_issue u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_info            (i_info),
      .i_wr_pending      (i_wr_pending),
      .i_overflow        (i_overflow),
      .o_take_valid      (o_take_valid),
      .o_take_slot       (o_take_slot),
      .o_seq_done_valid  (o_seq_done_valid),
      .o_seq_done_slot   (o_seq_done_slot),
      .o_aside           (o_aside),
      .i_backed_up       (backed_up_r),
      .i_backlog         (backlog),
      .i_pool_full       (pool_full),
      .i_rmw_busy        (i_rmw_busy),
      .i_held            (i_held),
      .i_drop_valid      (i_drop_valid),
      .i_drop_tenant     (i_drop_tenant),
      .i_drop_slot       (i_drop_slot),
      .i_drop_line       (i_drop_line),
      .i_pool_drop       (pool_drop),
      .i_pool_drop_tenant(le_tenant_r[pool_drop_entry]),
      .i_pool_drop_slot  (le_slot_r[pool_drop_entry]),
      .i_pool_drop_line  (le_line_r[pool_drop_entry]),
      .i_line_room       (rq_free && free_entry[LE_W]),
      .o_line_issue      (line_issue),
      .o_request_issue   (issue),
      .o_issue_slot      (issue_slot),
      .o_issue_line      (issue_line),
      .o_issue_tenant    (issue_tenant),
      .o_issue_buf       (issue_buf),
      .o_idle            (issue_idle)
  );

  assign o_issue_valid = issue;
  assign o_issue_slot  = issue_slot;
  assign o_backed_up   = backed_up_r | i_held;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wbuf_rd_valid <= 1'b0;
    end else if (rq_free) begin
      o_wbuf_rd_valid <= line_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_issue) begin
      o_wbuf_rd_tenant <= issue_tenant;
      o_wbuf_rd_idx    <= issue_buf;
    end
  end

  // Entries waiting for write buffer data, in request order
  logic            order_ready;
  logic            order_valid;
  logic [LE_W-1:0] order_entry;

  // The order queue has one place per line entry, so its count is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  imc_fifo #(
      .WIDTH(LE_W),
      .DEPTH(NUM_LINE_ENTRIES)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(line_issue),
      .o_ready(order_ready),
      .i_data (free_entry[LE_W-1:0]),
      .o_valid(order_valid),
      .i_ready(i_wbuf_rsp_valid),
      .o_data (order_entry),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write buffer data
  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t              rsp_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rsp_old_zero;
  logic                   rsp_full;
  logic      [DATA_W-1:0] rsp_data;

  always_comb begin
    rsp_info     = i_info[le_slot_r[order_entry]];
    rsp_old_zero = (rsp_info.ptype == PAGE_ZERO) || rsp_info.zero_map[le_line_r[order_entry]];
    rsp_full     = &i_wbuf_rsp_mask;
    rsp_data     = i_wbuf_rsp_data & byte_mask(i_wbuf_rsp_mask);
  end

  // Old-line requests
  // The read side takes every request in the cycle it is offered, because a line is picked
  // only while its tenant's old-line register is free and no request of that tenant is on
  // its way there.
  logic                rmw_load;
  logic [TENANT_W-1:0] rmw_tenant_r;

  assign rmw_load = need_old_entry[LE_W];

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      old_room[t] = !i_rmw_busy[t] && !(rmw_valid_r && rmw_tenant_r == TENANT_W'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r <= 1'b0;
    end else begin
      rmw_valid_r <= rmw_load;
    end
  end

  // A request in this register is not handed over once its tenant is held, and its entry is
  // dropped like any other.
  assign o_rmw_valid = rmw_valid_r && !i_held[rmw_tenant_r];

  // Dropped old-line reads
  // A tenant can have several old-line reads out, because its old-line register frees as soon
  // as its read enters the request stage. Once the tenant is held, every answer it gets is
  // thrown away, errors included, and it asks for no old line until all its reads are back.
  // The answer names its tenant, because the entry it names may already serve another tenant.
  localparam int OLD_OUT_W = $clog2(NUM_LINE_ENTRIES + 1);

  logic [NUM_TENANTS-1:0][OLD_OUT_W-1:0] old_out_r;
  logic                                  old_keep;

  assign old_keep = i_old_valid && !i_held[i_old_tenant] && !discard_r[i_old_tenant];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_out_r <= '0;
      discard_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [OLD_OUT_W-1:0] out_next;
        out_next = old_out_r[t] + OLD_OUT_W'(o_rmw_valid && rmw_tenant_r == TENANT_W'(t)) -
            OLD_OUT_W'(i_old_valid && i_old_tenant == TENANT_W'(t));
        old_out_r[t] <= out_next;
        discard_r[t] <= (discard_r[t] || i_held[t]) && (out_next != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_load) begin
      o_rmw_entry  <= need_old_entry[LE_W-1:0];
      o_rmw_slot   <= le_slot_r[need_old_entry[LE_W-1:0]];
      o_rmw_line   <= le_line_r[need_old_entry[LE_W-1:0]];
      rmw_tenant_r <= le_tenant_r[need_old_entry[LE_W-1:0]];
    end
  end

  // Encoder feed against commit credits
  // Every tenant keeps one credit of its own, and the rest are shared. A tenant with none in
  // use takes its own, and any other takes a credit only while more are free than the
  // tenants with none in use still keep. A backed-up or own-only tenant takes only its own,
  // and a held tenant picks nothing. A line that the commit stage gives back returns its
  // credit as an applied one does, so a tenant can return two in a cycle.
  logic [   NUM_TENANTS-1:0][CREDIT_COUNT_W-1:0] used_r;
  logic [CREDIT_COUNT_W-1:0]                     used_total;
  logic                                          pick;
  logic [          LE_W-1:0]                     pick_entry;
  logic [      TENANT_W-1:0]                     pick_tenant;

  always_comb begin
    used_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      used_total = used_total + used_r[t];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [CREDIT_COUNT_W-1:0] keep;
      keep = '0;
      for (int other = 0; other < NUM_TENANTS; other++) begin
        if (other != t && used_r[other] == '0) begin
          keep = keep + 1'b1;
        end
      end
      if (i_held[t]) begin
        can_take[t] = 1'b0;
      end else if (used_r[t] == '0) begin
        can_take[t] = (used_total != CREDIT_COUNT_W'(COMMIT_DEPTH));
      end else begin
        can_take[t] = !backed_up_r[t] && !i_own_only[t] &&
            (CREDIT_COUNT_W'(COMMIT_DEPTH) - used_total) > keep;
      end
    end
  end

  // Backed-up tenants
  // The backlog counts a tenant's lines from their issue until the commit stage applies them
  // (its pool entries and commit credits in use) and the beats of its open gather and of its
  // closed bursts that the port has not granted. Counting from the issue raises the flag
  // before the lines on their way open more bursts. A tenant whose commit head waits for a
  // field update is backed up as well, because its lines cannot move until imc_xlat answers.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      backlog[t] = BACKLOG_W'(le_count_r[t]) + BACKLOG_W'(used_r[t]) + BACKLOG_W'(i_wait_beats[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backed_up_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        backed_up_r[t] <= (backlog[t] >= BACKLOG_W'(BACKLOG_LIMIT)) || i_upd_held[t];
      end
    end
  end

  assign pick        = ready_entry[LE_W];
  assign pick_entry  = ready_entry[LE_W-1:0];
  assign pick_tenant = le_tenant_r[pick_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        used_r[t] <= used_r[t] + CREDIT_COUNT_W'(pick && pick_tenant == TENANT_W'(t)) -
            CREDIT_COUNT_W'(i_commit_pop && i_commit_tenant == TENANT_W'(t)) -
            CREDIT_COUNT_W'(i_drop_valid && i_drop_tenant == TENANT_W'(t));
      end
    end
  end

  // Pool drops
  // A held tenant's entries that hold their data, or whose old line was asked for, are freed
  // one per cycle, oldest first, and their lines go back. An entry waiting for write buffer
  // data is dropped once its data has arrived. The pool waits until the commit stage has given
  // back every line of the tenant it has or will get, because those lines were issued earlier,
  // so full lines go again in the order they were issued. Nothing of a held tenant is picked or
  // handed over, so a drop never meets a pick or an old-line request of the same entry.
  logic [     NUM_TENANTS-1:0] commit_drops;
  logic [NUM_LINE_ENTRIES-1:0] droppable;
  logic [NUM_LINE_ENTRIES-1:0] leaving;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      commit_drops[t] = i_drop_queued[t] || (enc_lines_r[t] != '0) ||
          (i_drop_valid && i_drop_tenant == TENANT_W'(t));
    end
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      droppable[e] = i_held[le_tenant_r[e]] && !commit_drops[le_tenant_r[e]] &&
          (le_state_r[e] == LE_READY || le_state_r[e] == LE_NEED_OLD ||
           le_state_r[e] == LE_WAIT_OLD);
    end
    pool_drop       = 1'b0;
    pool_drop_entry = '0;
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      if (droppable[e] && ((older_r[e] & droppable) == '0)) begin
        pool_drop       = 1'b1;
        pool_drop_entry = LE_W'(e);
      end
    end
    leaving = '0;
    if (pick) begin
      leaving[pick_entry] = 1'b1;
    end
    if (pool_drop) begin
      leaving[pool_drop_entry] = 1'b1;
    end
  end

  // Entry age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
        if (line_issue && free_entry[LE_W-1:0] == LE_W'(e)) begin
          older_r[e] <= in_use & ~leaving;
        end else begin
          older_r[e] <= older_r[e] & ~leaving;
        end
      end
    end
  end

  // Pool counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      le_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        le_count_r[t] <= le_count_r[t] + LE_COUNT_W'(line_issue && issue_tenant == TENANT_W'(t)) -
            LE_COUNT_W'(pick && pick_tenant == TENANT_W'(t)) -
            LE_COUNT_W'(pool_drop && le_tenant_r[pool_drop_entry] == TENANT_W'(t));
      end
    end
  end

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      le_state_r <= {NUM_LINE_ENTRIES{LE_FREE}};
    end else begin
      for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
        if (line_issue && free_entry[LE_W-1:0] == LE_W'(e)) begin
          le_state_r[e] <= LE_WAIT_WBUF;
        end else if (i_wbuf_rsp_valid && order_entry == LE_W'(e)) begin
          le_state_r[e] <= (rsp_full || rsp_old_zero) ? LE_READY : LE_NEED_OLD;
        end else if (rmw_load && need_old_entry[LE_W-1:0] == LE_W'(e)) begin
          le_state_r[e] <= LE_WAIT_OLD;
        end else if (old_keep && i_old_entry == LE_W'(e)) begin
          le_state_r[e] <= LE_READY;
        end else if (leaving[e]) begin
          le_state_r[e] <= LE_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      if (line_issue && free_entry[LE_W-1:0] == LE_W'(e)) begin
        le_slot_r[e]   <= issue_slot;
        le_tenant_r[e] <= issue_tenant;
        le_line_r[e]   <= issue_line;
        le_bad_r[e]    <= 1'b0;
      end else if (old_keep && i_old_entry == LE_W'(e) && i_old_bad) begin
        le_bad_r[e] <= 1'b1;
      end
      if (i_wbuf_rsp_valid && order_entry == LE_W'(e)) begin
        le_data_r[e] <= rsp_data;
        le_mask_r[e] <= i_wbuf_rsp_mask;
      end else if (old_keep && i_old_entry == LE_W'(e)) begin
        le_data_r[e] <= le_data_r[e] | (i_old_line & ~byte_mask(le_mask_r[e]));
      end
    end
  end

  // Encoder
  logic                  enc_in_valid_r;
  enc_tag_t              enc_in_tag_r;
  logic     [DATA_W-1:0] enc_in_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_in_valid_r <= 1'b0;
    end else begin
      enc_in_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      enc_in_tag_r.bad <= le_bad_r[pick_entry];
      enc_in_tag_r.slot <= le_slot_r[pick_entry];
      enc_in_tag_r.line <= le_line_r[pick_entry];
      enc_in_line_r <= le_data_r[pick_entry];
    end
  end

  imc_hot_enc #(
      .TAG_W(ENC_TAG_W)
  ) u_enc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (enc_in_valid_r),
      .i_tag      (enc_in_tag_r),
      .i_line     (enc_in_line_r),
      .o_valid    (o_enc_valid),
      .o_tag      (o_enc_tag),
      .o_zero     (o_enc_zero),
      .o_fits16   (o_enc_fits16),
      .o_fits32   (o_enc_fits32),
      .o_slot16_32(o_enc_image),
      .o_line     (o_enc_line)
  );

  // Lines of each tenant between the pick and the encoder output, so the commit stage knows
  // when a held tenant has nothing left on its way
  logic [TENANT_W-1:0] enc_out_tenant;

  assign enc_out_tenant = i_info[o_enc_tag.slot].tenant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_lines_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        enc_lines_r[t] <= enc_lines_r[t] + ENC_LINES_W'(pick && pick_tenant == TENANT_W'(t)) -
            ENC_LINES_W'(o_enc_valid && enc_out_tenant == TENANT_W'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      o_lines_out[t] = (le_count_r[t] != '0) || (enc_lines_r[t] != '0);
    end
  end

  logic entries_free;

  always_comb begin
    entries_free = 1'b1;
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      entries_free &= (le_state_r[e] == LE_FREE);
    end
  end

  assign o_idle = issue_idle && !o_wbuf_rd_valid && !rmw_valid_r && entries_free &&
                  (used_total == '0) && (discard_r == '0) && (old_out_r == '0);

  // Entries per tenant, counted again for the check of the pool counts
  logic [NUM_TENANTS-1:0][LE_COUNT_W-1:0] le_recount;

  always_comb begin
    le_recount = '0;
    for (int e = 0; e < NUM_LINE_ENTRIES; e++) begin
      if (in_use[e]) begin
        le_recount[le_tenant_r[e]] = le_recount[le_tenant_r[e]] + 1'b1;
      end
    end
  end

  // Assertions
  a_wbuf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wbuf_rd_valid && !i_wbuf_rd_ready |=> o_wbuf_rd_valid && $stable(
      o_wbuf_rd_idx
  ));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wbuf_rsp_valid |-> order_valid && le_state_r[order_entry] == LE_WAIT_WBUF);
  a_old_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    old_keep |-> le_state_r[i_old_entry] == LE_WAIT_OLD &&
        le_tenant_r[i_old_entry] == i_old_tenant);
  a_old_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_old_valid |-> old_out_r[i_old_tenant] != '0);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_issue |-> order_ready);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_total <= CREDIT_COUNT_W'(COMMIT_DEPTH));
  a_credit_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_pop |-> used_r[i_commit_tenant] != '0);
  a_drop_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop_valid |-> used_r[i_drop_tenant] >
        CREDIT_COUNT_W'(i_commit_pop && i_commit_tenant == i_drop_tenant));
  a_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) le_count_r == le_recount);
  a_rmw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rmw_valid_r |-> !i_rmw_busy[rmw_tenant_r]);
  for (genvar e = 0; e < NUM_LINE_ENTRIES; e++) begin : g_age
    for (genvar o = e + 1; o < NUM_LINE_ENTRIES; o++) begin : g_pair
      a_age_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_use[e] && in_use[o] |-> older_r[e][o] != older_r[o][e]);
    end
    a_age_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (older_r[e] & ~in_use) == '0 && !older_r[e][e]);
  end

  // A held tenant picks and hands over nothing, and only its lines are dropped
  a_held_no_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !i_held[pick_tenant]);
  a_held_no_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rmw_load |-> !i_held[le_tenant_r[need_old_entry[LE_W-1:0]]]);
  a_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop_valid |-> i_held[i_drop_tenant] && i_info[i_drop_slot].tenant == i_drop_tenant);
  a_pool_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pool_drop |-> i_held[le_tenant_r[pool_drop_entry]] &&
        i_info[le_slot_r[pool_drop_entry]].tenant == le_tenant_r[pool_drop_entry]);
endmodule
