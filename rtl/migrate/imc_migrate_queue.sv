// Migration queue. Every incoming park or demotion is registered first. A park then joins the
// entry of its page whose job has not had its hold granted yet, or takes a free entry. A
// demotion is dropped if its page already has an entry, because it would give up anyway, and
// otherwise takes an entry of its own. Parks hang on a list per entry, linked by tracker tag. A
// park that joins a queued demotion turns it into a rewrite. Queued entries start on an idle
// buffer round robin over tenants, oldest first within a tenant, with at most one demotion
// running, and an entry stays in the table until its job finishes.
module imc_migrate_queue
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_park_valid,
    output logic      o_park_ready,
    input  park_req_t i_park,

    input  logic        i_demote_valid,
    output logic        o_demote_ready,
    input  demote_req_t i_demote,
    input  logic        i_demote_release,
    output logic        o_demote_admit,

    // Job engines
    input  logic [NUM_JOBS-1:0]            i_job_busy,
    input  logic [NUM_JOBS-1:0]            i_job_demoting,
    input  logic [NUM_JOBS-1:0]            i_job_holding,
    input  logic [NUM_JOBS-1:0]            i_job_finish,
    output logic [NUM_JOBS-1:0]            o_start,
    output logic                           o_start_demote,
    output logic                           o_start_release,
    output logic [TENANT_W-1:0]            o_start_tenant,
    output logic [   HPN_W-1:0]            o_start_hpn,
    output logic [   TRK_W-1:0]            o_start_head,
    output logic [ BLOCK_W-1:0]            o_start_first_block,
    output logic [NUM_JOBS-1:0][TRK_W-1:0] o_tail,

    // Park lists, one read port per engine, and the unlink of answered reads
    input  logic       [NUM_JOBS-1:0][TRK_W-1:0] i_info_tag,
    output park_info_t [NUM_JOBS-1:0]            o_info,
    input  logic       [NUM_JOBS-1:0]            i_relink,
    input  logic       [NUM_JOBS-1:0][TRK_W-1:0] i_relink_tag,
    input  logic       [NUM_JOBS-1:0][TRK_W-1:0] i_relink_next,
    input  logic       [NUM_JOBS-1:0]            i_relink_tail,

    input  logic i_pause,
    output logic o_empty,

    // Dropped demotions, to the scanner's hot bits
    output logic             o_drop_valid,
    input  logic             i_drop_ready,
    output logic [HPN_W-1:0] o_drop_hpn
);

  typedef struct packed {
    logic running;
    logic demote;
    logic release_page;
    logic [JOB_W-1:0] job;
    logic [TENANT_W-1:0] tenant;
    logic [HPN_W-1:0] hpn;
    logic [TRK_W-1:0] head;
    logic [TRK_W-1:0] tail;
    logic [BLOCK_W-1:0] first_block;
  } slot_t;

  logic [QUEUE_DEPTH-1:0] valid_r;
  slot_t [QUEUE_DEPTH-1:0] slot_r;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_r;
  park_info_t park_mem_r[NUM_TRACKERS];

  logic park_valid_r;
  logic in_demote_r;
  logic in_release_r;
  // The park reason is not kept once a park is queued
  /* verilator lint_off UNUSEDSIGNAL */
  park_req_t park_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Park register
  logic [QUEUE_DEPTH-1:0] match;
  logic [QUEUE_DEPTH-1:0] same_page;
  logic [QUEUE_DEPTH-1:0] free_slots;
  logic demote_room;
  logic demote_admit;
  logic demote_drop;
  logic [QUEUE_W-1:0] start_idx;
  logic start_any;
  logic merge_hit;
  logic [QUEUE_W-1:0] merge_idx;
  logic free_hit;
  logic [QUEUE_W-1:0] free_idx;
  logic park_taken;

  always_comb begin
    match = '0;
    same_page = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      same_page[i] = valid_r[i] && (slot_r[i].hpn == park_r.hpn);
      // A demotion that starts in this cycle can no longer take a park
      match[i] = same_page[i] && !in_demote_r && !slot_r[i].release_page &&
                 !(slot_r[i].running && (i_job_holding[slot_r[i].job] || slot_r[i].demote)) &&
                 !(start_any && start_idx == QUEUE_W'(i) && slot_r[i].demote);
    end
  end

  // Queued demotions are capped, so parks always find room behind them. A demotion is taken
  // into the input register only while the cap leaves room for it, so it never waits there in
  // front of a park. Releases are not capped, because the release walk keeps at most one of
  // them in the queue.
  always_comb begin
    int count;
    count = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      count += int'(valid_r[i] && slot_r[i].demote);
    end
    demote_room = (count < DEMOTE_ENTRIES_MAX);
    demote_admit = (count + int'(park_valid_r && in_demote_r && !in_release_r) <
                    DEMOTE_ENTRIES_MAX);
  end

  assign o_demote_admit = demote_admit;

  assign demote_drop = in_demote_r && !in_release_r && (same_page != '0);
  assign free_slots = ~valid_r;

  always_comb begin
    merge_hit = 1'b0;
    merge_idx = '0;
    free_hit  = 1'b0;
    free_idx  = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (match[i]) begin
        merge_hit = 1'b1;
        merge_idx = QUEUE_W'(i);
      end
      if (free_slots[i]) begin
        free_hit = 1'b1;
        free_idx = QUEUE_W'(i);
      end
    end
  end

  // Nothing is taken before the first cycle out of reset
  logic awake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
    end
  end

  logic in_ready;
  logic new_entry;

  assign park_taken = park_valid_r && (demote_drop ? i_drop_ready :
                                        (merge_hit || (free_hit && (!in_demote_r || in_release_r ||
                                                                    demote_room))));
  assign new_entry = park_taken && !demote_drop && !merge_hit;
  assign in_ready = awake_r && (!park_valid_r || park_taken);

  // Input turn. Parks go first, but once a park has been taken while the demotion input
  // waited, the demotion input has the next turn and o_park_ready stays low for it. Waiting
  // parks would otherwise take every entry that frees in a full queue.
  logic demote_turn_r;
  logic demote_allowed;
  logic demote_wait;
  logic demote_first;
  logic park_in;
  logic demote_in;

  assign demote_allowed = i_demote_release || demote_admit;
  assign demote_wait = i_demote_valid && demote_allowed;
  assign demote_first = demote_turn_r && demote_wait;
  assign o_park_ready = in_ready && !demote_first;
  assign o_demote_ready = in_ready && demote_allowed && (demote_first || !i_park_valid);
  assign park_in = i_park_valid && o_park_ready;
  assign demote_in = i_demote_valid && o_demote_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demote_turn_r <= 1'b0;
    end else if (in_ready) begin
      demote_turn_r <= park_in && demote_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
      in_demote_r  <= 1'b0;
      in_release_r <= 1'b0;
    end else if (in_ready) begin
      park_valid_r <= park_in || demote_in;
      in_demote_r  <= demote_in;
      in_release_r <= demote_in && i_demote_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_in) begin
      park_r <= i_park;
    end else if (demote_in) begin
      park_r        <= '0;
      park_r.tenant <= i_demote.tenant;
      park_r.hpn    <= i_demote.hpn;
    end
  end

  // Start choice
  logic [NUM_TENANTS-1:0] tenant_waiting;
  logic [QUEUE_DEPTH-1:0] waiting;
  logic start_tenant_valid;
  logic [NUM_TENANTS-1:0] start_tenant_onehot;
  logic [TENANT_W-1:0] start_tenant;
  logic [QUEUE_DEPTH-1:0] candidate;
  logic [JOB_W-1:0] start_job;
  logic engine_free;

  always_comb begin
    waiting = '0;
    tenant_waiting = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      waiting[i] = valid_r[i] && !slot_r[i].running && !(slot_r[i].demote && i_job_demoting != '0);
      if (waiting[i]) begin
        tenant_waiting[slot_r[i].tenant] = 1'b1;
      end
    end
  end

  always_comb begin
    engine_free = 1'b0;
    start_job   = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (!i_job_busy[j]) begin
        engine_free = 1'b1;
        start_job   = JOB_W'(j);
      end
    end
  end

  assign start_any = start_tenant_valid && engine_free && !i_pause;

  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_tenant_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (tenant_waiting),
      .i_take     (start_any),
      .o_valid    (start_tenant_valid),
      .o_grant    (start_tenant_onehot),
      .o_grant_idx(start_tenant)
  );

  always_comb begin
    candidate = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      candidate[i] = waiting[i] && (slot_r[i].tenant == start_tenant);
    end
  end

  // older_r[j][i]: entry j arrived before entry i
  always_comb begin
    start_idx = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic has_older;
      has_older = 1'b0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        has_older |= candidate[j] && older_r[j][i];
      end
      if (candidate[i] && !has_older) begin
        start_idx = QUEUE_W'(i);
      end
    end
  end

  always_comb begin
    o_start = '0;
    o_start[start_job] = start_any;
  end

  assign o_start_demote = slot_r[start_idx].demote;
  assign o_start_release = slot_r[start_idx].release_page;
  assign o_start_first_block = slot_r[start_idx].first_block;
  assign o_start_tenant = slot_r[start_idx].tenant;
  assign o_start_hpn    = slot_r[start_idx].hpn;
  assign o_start_head   = slot_r[start_idx].head;

  // Running entry of each engine
  logic [NUM_JOBS-1:0][QUEUE_W-1:0] job_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_slot_r <= '0;
    end else if (start_any) begin
      job_slot_r[start_job] <= start_idx;
    end
  end

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_tail
    assign o_tail[j] = slot_r[job_slot_r[j]].tail;
    // Tags stop at NUM_TRACKERS - 1, so the read is guarded instead of padding the table
    assign o_info[j] = (i_info_tag[j] < TRK_W'(NUM_TRACKERS)) ? park_mem_r[i_info_tag[j]] : '0;
  end

  // Table update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      older_r <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (i_job_finish[j]) begin
          valid_r[job_slot_r[j]] <= 1'b0;
        end
      end
      if (new_entry) begin
        valid_r[free_idx] <= 1'b1;
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          older_r[i][free_idx] <= valid_r[i];
          older_r[free_idx][i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_any) begin
      slot_r[start_idx].running <= 1'b1;
      slot_r[start_idx].job     <= start_job;
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (i_relink_tail[j]) begin
        slot_r[job_slot_r[j]].tail <= i_relink_tag[j];
      end
    end
    if (park_taken && merge_hit) begin
      slot_r[merge_idx].tail <= park_r.tag;
      if (slot_r[merge_idx].demote) begin
        slot_r[merge_idx].demote      <= 1'b0;
        slot_r[merge_idx].head        <= park_r.tag;
        slot_r[merge_idx].first_block <= park_r.first_line[5:4];
      end
    end
    if (new_entry) begin
      slot_r[free_idx].running      <= 1'b0;
      slot_r[free_idx].demote       <= in_demote_r && !in_release_r;
      slot_r[free_idx].release_page <= in_release_r;
      slot_r[free_idx].job          <= '0;
      slot_r[free_idx].tenant       <= park_r.tenant;
      slot_r[free_idx].hpn          <= park_r.hpn;
      slot_r[free_idx].head         <= park_r.tag;
      slot_r[free_idx].tail         <= park_r.tag;
      slot_r[free_idx].first_block  <= park_r.first_line[5:4];
    end
  end

  // Park lists
  always_ff @(posedge i_clk) begin
    if (park_taken && !in_demote_r) begin
      park_mem_r[park_r.tag].tenant     <= park_r.tenant;
      park_mem_r[park_r.tag].write      <= park_r.write;
      park_mem_r[park_r.tag].first_line <= park_r.first_line;
      park_mem_r[park_r.tag].last_line  <= park_r.last_line;
      park_mem_r[park_r.tag].buf_base   <= park_r.buf_base;
      if (merge_hit && !slot_r[merge_idx].demote) begin
        park_mem_r[slot_r[merge_idx].tail].next <= park_r.tag;
      end
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (i_relink[j]) begin
        park_mem_r[i_relink_tag[j]].next <= i_relink_next[j];
      end
    end
  end

  assign o_empty = !park_valid_r && (valid_r == '0);

  // A dropped demotion waits in the input register until its hot-bit set is taken
  assign o_drop_valid = park_valid_r && demote_drop;
  assign o_drop_hpn   = park_r.hpn;

  // Release entries, for the assertions
  logic [QUEUE_DEPTH-1:0] release_slots;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      release_slots[i] = valid_r[i] && slot_r[i].release_page;
    end
  end

  // Assertions
  a_park_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid && !o_park_ready |=> i_park_valid && $stable(
      i_park
  ));
  a_park_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> i_park.tag < TRK_W'(NUM_TRACKERS));
  a_park_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_ready && !i_demote_valid |-> o_park_ready);
  a_demote_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_demote_valid && !o_demote_ready |=> i_demote_valid && $stable(
      i_demote
  ));
  a_demote_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_valid_r && in_demote_r && !in_release_r && !demote_drop |-> demote_room);
  a_demote_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    demote_turn_r && i_demote_valid && in_ready |-> o_demote_ready && !o_park_ready);
  a_one_release_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(release_slots));
  a_relink_holding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_relink[0] || i_relink_tail[0] |-> i_job_holding[0]);
  a_one_demotion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_any |-> !(slot_r[start_idx].demote && i_job_demoting != '0));
  a_park_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> i_park.first_line <= i_park.last_line);
  a_one_open_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));
  a_start_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_any |-> candidate[start_idx] && start_tenant_onehot[start_tenant]);
  a_finish_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_finish[0] |-> valid_r[job_slot_r[0]] && slot_r[job_slot_r[0]].running);

endmodule
