// Unit testbench of the epoch scanner with models of the access bits, the hot bits and the
// translation cache
module tb_scan;
  import imc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int REGIONS = 2 ** (HPN_W - 6);
  localparam int SCAN_LIMIT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint test_start = 0;
  int errors = 0;
  string test_name = "none";

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle - test_start > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s ran past %0d cycles", test_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors < 40) begin
      $error("[%0d] %s: %s", cycle, test_name, msg);
    end
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // ------------------------------------------------------------------------------------------
  // DUT
  logic mark_valid;
  logic [HPN_W-1:0] mark_hpn;
  logic [31:0] epoch_cycles = '0;
  logic epoch_cmd = 1'b0;
  logic bits_unknown = 1'b0;
  logic bits_restore = 1'b0;
  logic [2:0] hot_set_valid;
  logic [2:0][HPN_W-1:0] hot_set_hpn;
  logic hot_set_ready;
  logic pause = 1'b0;
  logic [NUM_TENANTS-1:0] tenant_en = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_base = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_limit = '0;
  logic [NUM_TENANTS-1:0][15:0] demote_tokens = '0;
  logic [NUM_TENANTS-1:0][15:0] tokens_left;
  logic epoch_started;
  logic epoch_skipped;
  logic scan_busy;
  logic scan_running;
  logic idle;
  logic lookup_valid;
  logic lookup_ready;
  job_lookup_t lookup;
  logic entry_valid = 1'b0;
  job_entry_t entry = '0;
  logic demote_valid;
  logic demote_ready;
  demote_req_t demote;

  imc_migrate_scan u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_mark_valid   (mark_valid),
      .i_mark_hpn     (mark_hpn),
      .i_hot_set_valid(hot_set_valid),
      .i_hot_set_hpn  (hot_set_hpn),
      .o_hot_set_ready(hot_set_ready),
      .i_epoch_cycles (epoch_cycles),
      .i_epoch_cmd    (epoch_cmd),
      .i_bits_unknown (bits_unknown),
      .i_bits_restore (bits_restore),
      .i_pause        (pause),
      .i_tenant_en    (tenant_en),
      .i_part_base    (part_base),
      .i_part_limit   (part_limit),
      .i_demote_tokens(demote_tokens),
      .o_tokens_left  (tokens_left),
      .o_epoch_started(epoch_started),
      .o_epoch_skipped(epoch_skipped),
      .o_scan_busy    (scan_busy),
      .o_idle         (idle),
      .o_lookup_valid (lookup_valid),
      .i_lookup_ready (lookup_ready),
      .o_lookup       (lookup),
      .i_entry_valid  (entry_valid),
      .i_entry        (entry),
      .o_demote_valid (demote_valid),
      .i_demote_ready (demote_ready),
      .o_demote       (demote)
  );

  // ------------------------------------------------------------------------------------------
  // Pages: a fixed type per page and seed, and pages whose lookup fails
  int salt = 0;
  int err_pct = 0;

  function automatic int page_hash(input logic [HPN_W-1:0] hpn, input int key);
    int h;
    h = int'(hpn) * 32'h9E37_79B1 ^ (salt + key) * 32'h85EB_CA6B;
    h = h ^ (h >>> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >>> 12);
    return (h & 32'h7FFF_FFFF) % 100;
  endfunction

  function automatic page_type_e page_type(input logic [HPN_W-1:0] hpn);
    int h;
    h = page_hash(hpn, 1);
    if (h < 55) return PAGE_HOT;
    if (h < 80) return PAGE_COLD;
    return PAGE_ZERO;
  endfunction

  function automatic bit page_err(input logic [HPN_W-1:0] hpn);
    return page_hash(hpn, 7) < err_pct;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Marks: a list of regions marked one per cycle, or one region marked in every busy cycle
  int mark_pct = 0;
  logic [HPN_W-1:0] mark_queue[$];
  logic [HPN_W-1:0] mark_pick = '0;
  logic mark_pick_valid = 1'b0;
  logic mark_busy_only = 1'b0;
  logic [HPN_W-1:0] mark_busy_hpn = '0;

  assign mark_valid = mark_busy_only ? (scan_busy && rst_n) : mark_pick_valid;
  assign mark_hpn   = mark_busy_only ? mark_busy_hpn : mark_pick;

  // Random page of an enabled partition
  function automatic logic [HPN_W-1:0] random_page(output bit ok);
    int t;
    ok = 1'b0;
    for (int tries = 0; tries < 8; tries++) begin
      t = $urandom % NUM_TENANTS;
      if (tenant_en[t] && part_limit[t] > part_base[t]) begin
        ok = 1'b1;
        return part_base[t] + HPN_W'($urandom % (part_limit[t] - part_base[t]));
      end
    end
    return '0;
  endfunction

  always @(negedge clk) begin
    bit ok;
    mark_pick_valid <= 1'b0;
    if (mark_queue.size() > 0) begin
      mark_pick       <= mark_queue.pop_front();
      mark_pick_valid <= 1'b1;
    end else if (rst_n && mark_pct > 0 && chance(mark_pct)) begin
      mark_pick       <= random_page(ok);
      mark_pick_valid <= ok;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Hot-bit sets. A buffer's lane carries at most one set in four cycles, as a buffer releases
  // its holds, and the queue's lane holds its set until it is taken.
  int set_pct = 0;
  int set_fixed_pct = 0;
  logic [HPN_W-1:0] set_fixed_hpn = '0;
  logic [HPN_W-1:0] set_queue[3][$];
  int set_gap[2] = '{0, 0};
  logic [2:0] set_valid_r = '0;
  logic [2:0][HPN_W-1:0] set_hpn_r = '0;
  bit set_taken = 1'b0;

  assign hot_set_valid = set_valid_r;
  assign hot_set_hpn   = set_hpn_r;

  always @(negedge clk) begin
    bit ok;
    logic [HPN_W-1:0] hpn;
    for (int lane = 0; lane < 2; lane++) begin
      set_valid_r[lane] <= 1'b0;
      if (set_gap[lane] > 0) begin
        set_gap[lane]--;
      end else if (rst_n && set_queue[lane].size() > 0) begin
        set_hpn_r[lane]   <= set_queue[lane].pop_front();
        set_valid_r[lane] <= 1'b1;
        set_gap[lane] = 3;
      end else if (rst_n && set_pct > 0 && chance(set_pct)) begin
        hpn = random_page(ok);
        set_hpn_r[lane]   <= hpn;
        set_valid_r[lane] <= ok;
        set_gap[lane] = 3;
      end
    end
    // Lane 2 is written only when it changes, so a test may drive it in the same cycle
    if (set_valid_r[2] && set_taken) set_valid_r[2] <= 1'b0;
    if (!set_valid_r[2] || set_taken) begin
      if (rst_n && set_queue[2].size() > 0) begin
        set_hpn_r[2]   <= set_queue[2].pop_front();
        set_valid_r[2] <= 1'b1;
      end else if (rst_n && set_pct > 0 && chance(set_pct)) begin
        hpn = random_page(ok);
        if (ok) begin
          set_hpn_r[2]   <= hpn;
          set_valid_r[2] <= 1'b1;
        end
      end else if (rst_n && set_fixed_pct > 0 && chance(set_fixed_pct)) begin
        set_hpn_r[2]   <= set_fixed_hpn;
        set_valid_r[2] <= 1'b1;
      end
    end
    if (!rst_n) set_valid_r <= '0;
  end

  // ------------------------------------------------------------------------------------------
  // Translation cache: answers after a random latency, out of order
  int lookup_ready_pct = 100;
  int demote_ready_pct = 100;
  int slow_pct = 20;

  typedef struct {
    longint due;
    job_lookup_t req;
  } answer_t;

  answer_t answers[$];
  bit id_out[8];
  int in_flight = 0;
  int max_in_flight = 0;
  int out_of_order = 0;
  longint last_sent_order = 0;
  longint sent_order[8];

  always @(negedge clk) begin
    lookup_ready <= chance(lookup_ready_pct);
    demote_ready <= chance(demote_ready_pct);
  end

  always @(negedge clk) begin
    int pick;
    entry_valid <= 1'b0;
    pick = -1;
    for (int i = 0; i < answers.size(); i++) begin
      if (answers[i].due <= cycle && pick < 0) begin
        pick = i;
      end
    end
    if (rst_n && pick >= 0) begin
      for (int id = 4; id < 8; id++) begin
        if (id_out[id] && sent_order[id] < sent_order[answers[pick].req.job]) out_of_order++;
      end
      id_out[answers[pick].req.job] = 1'b0;
      in_flight--;
      entry_valid       <= 1'b1;
      entry             <= '0;
      entry.job         <= answers[pick].req.job;
      entry.err         <= page_err(answers[pick].req.hpn);
      entry.hit         <= 1'b0;
      entry.entry.ptype <= page_type(answers[pick].req.hpn);
      entry.entry.owner <= answers[pick].req.tenant;
      answers.delete(pick);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Model of the access bits. A mark made while no scan runs is seen by the next scan of its
  // word. A mark made while a scan runs may be seen by that scan or by the next one, but by one
  // of them: if the scan looked the region up, it saw the bit clear, so the next scan must see it
  // set. A mark in the last busy cycle comes after every read of the scan.
  longint looked_up[int];

  // Marks of the last cycles before a scan starts may reach the bits after its first read
  localparam int MARK_SLACK = 4;

  typedef struct {
    longint cycle;
    int region;
    bit was_set;
  } recent_mark_t;

  recent_mark_t recent_marks[$];
  bit set_next[REGIONS];
  bit maybe_now[REGIONS];
  bit maybe_prev[REGIONS];
  longint last_mark[REGIONS];
  int marked_in_scan[$];
  bit unknown_model = 1'b0;

  typedef enum int {
    REGION_CLEAR,
    REGION_MAYBE,
    REGION_SET
  } region_state_e;

  function automatic region_state_e region_state(input int region);
    if (set_next[region]) return REGION_SET;
    if (maybe_prev[region] || maybe_now[region]) return REGION_MAYBE;
    return REGION_CLEAR;
  endfunction

  task automatic clear_model();
    for (int r = 0; r < REGIONS; r++) begin
      set_next[r] = 1'b0;
      maybe_now[r] = 1'b0;
      maybe_prev[r] = 1'b0;
      last_mark[r] = -10;
    end
    marked_in_scan.delete();
  endtask

  // Model of the hot bits. A region is SET when a set reached it or the scan could not clear it,
  // CLEAR when a scan cleared it or INIT swept it, and MAYBE when the timing decides. A set that
  // arrives during a scan, before the region's first lookup, may or may not be cleared by it; a
  // later one is kept.
  typedef enum int {
    HOT_CLEAR,
    HOT_MAYBE,
    HOT_SET
  } hot_state_e;

  hot_state_e hot_state[REGIONS];
  longint set_in_scan[int];
  longint last_set[int];
  bit scan_swept;

  // Sets of the last cycles before a scan may reach the bits after its read of the word
  localparam int SET_SLACK = 8;

  function automatic void model_set(input int region);
    if (in_scan) begin
      set_in_scan[region] = cycle;
    end else begin
      if (hot_state[region] != HOT_SET) last_set[region] = cycle;
      hot_state[region] = HOT_SET;
    end
  endfunction

  // Reset leaves the hot bits undefined, and a set still in its register is lost
  task automatic clear_hot_model();
    for (int r = 0; r < REGIONS; r++) hot_state[r] = HOT_MAYBE;
    set_in_scan.delete();
    last_set.delete();
    forget_resume();
  endtask

  // Resume points, noted when a tenant's tokens run out
  bit note_valid[NUM_TENANTS];
  logic [HPN_W-1:0] note_last[NUM_TENANTS];
  bit resume_on[NUM_TENANTS];
  logic [HPN_W-1:0] resume_last[NUM_TENANTS];

  task automatic forget_resume();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      note_valid[t] = 1'b0;
      resume_on[t] = 1'b0;
    end
  endtask

  // The scan being checked
  bit in_scan = 1'b0;
  bit scan_only_clear;
  longint scan_start;
  logic [NUM_TENANTS-1:0] scan_en;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] scan_base;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] scan_limit;
  logic [NUM_TENANTS-1:0][15:0] scan_tokens;
  demote_req_t scan_demotes[$];
  int scan_lookups;
  int scans_done = 0;
  int scans_checked_exact = 0;
  int total_demotes = 0;
  int total_lookups = 0;
  int total_started = 0;
  int total_skipped = 0;
  int total_resumed = 0;
  int total_cleared = 0;

  function automatic int tenant_of(input logic [HPN_W-1:0] hpn);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (scan_en[t] && scan_limit[t] > scan_base[t] && hpn >= scan_base[t] &&
          hpn < scan_limit[t]) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic bit word_visited(input int word);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (scan_en[t] && scan_limit[t] > scan_base[t] && word >= int'(scan_base[t] >> 12) &&
          word <= int'((scan_limit[t] - 1) >> 12)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Segments of a tenant's walk: from the page after its resume point to the partition's end,
  // then from the start up to the resume point
  function automatic int segment_of(input int t, input longint hpn);
    if (!resume_on[t]) return 0;
    return (hpn > longint'(resume_last[t])) ? 0 : 1;
  endfunction

  // Position of a page in the tenant's walk
  function automatic longint walk_pos(input int t, input longint hpn);
    if (!resume_on[t]) return hpn - scan_base[t];
    if (hpn > longint'(resume_last[t])) return hpn - resume_last[t] - 1;
    return longint'(scan_limit[t]) - resume_last[t] - 1 + hpn - scan_base[t];
  endfunction

  function automatic longint walk_page(input int t, input longint pos);
    longint first_span;
    if (!resume_on[t]) return scan_base[t] + pos;
    first_span = longint'(scan_limit[t]) - resume_last[t] - 1;
    if (pos < first_span) return resume_last[t] + 1 + pos;
    return scan_base[t] + pos - first_span;
  endfunction

  // A sweep in mid-scan overwrites the model, so that scan is checked without it
  function automatic hot_state_e hot_at_start(input int region);
    if (scan_swept) return HOT_MAYBE;
    return hot_state[region];
  endfunction

  // Checks one finished scan and moves the model on
  task automatic finish_scan(input longint end_cycle);
    int words[$];
    scans_done++;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      demote_req_t got[$];
      bit has_maybe;
      bit ran_out;
      longint out_pos;
      int used;
      foreach (scan_demotes[i]) begin
        if (scan_demotes[i].tenant == TENANT_W'(t)) got.push_back(scan_demotes[i]);
      end
      used = scan_tokens[t] - tokens_left[t];
      if (used != got.size()) begin
        fail($sformatf("tenant %0d: %0d tokens taken, %0d demotions", t, used, got.size()));
      end
      if (got.size() > scan_tokens[t]) begin
        fail($sformatf("tenant %0d: %0d demotions for %0d tokens", t, got.size(),
                       scan_tokens[t]));
      end
      ran_out = (scan_tokens[t] != 0) && (got.size() == scan_tokens[t]);
      if (ran_out && !scan_swept) begin
        note_valid[t] = 1'b1;
        note_last[t] = got[got.size()-1].hpn;
      end
      if (scan_only_clear) begin
        if (got.size() != 0) fail("demotion in a scan that only clears");
        continue;
      end
      if (!scan_en[t] || scan_limit[t] <= scan_base[t]) continue;
      for (int i = 1; i < got.size(); i++) begin
        if (got[i].hpn < scan_base[t] || got[i].hpn >= scan_limit[t] ||
            walk_pos(t, got[i].hpn) <= walk_pos(t, got[i-1].hpn)) begin
          fail($sformatf("tenant %0d: demotion of %h out of walk order", t, got[i].hpn));
        end
      end
      out_pos = ran_out ? walk_pos(t, got[got.size()-1].hpn) : -1;

      // Pages that must be queued and pages that may be, in walk order
      has_maybe = 1'b0;
      begin
        int next_got;
        int queued;
        longint span;
        next_got = 0;
        queued   = 0;
        span     = longint'(scan_limit[t]) - scan_base[t];
        for (longint pos = 0; pos < span; pos++) begin
          region_state_e state;
          hot_state_e hot;
          bit eligible;
          bit must;
          longint hpn;
          int region;
          hpn = walk_page(t, pos);
          region = int'(hpn >> 6);
          state = region_state(region);
          hot = hot_at_start(region);
          eligible = (page_type(HPN_W'(hpn)) == PAGE_HOT) && !page_err(HPN_W'(hpn)) &&
              (state != REGION_SET) && (hot != HOT_CLEAR || set_in_scan.exists(region));
          must = eligible && state == REGION_CLEAR && hot == HOT_SET;
          if (next_got < got.size() && got[next_got].hpn == HPN_W'(hpn)) begin
            if (!eligible) fail($sformatf("tenant %0d: page %h queued but not eligible", t, hpn));
            next_got++;
            queued++;
          end else if (must && queued < scan_tokens[t]) begin
            fail($sformatf("tenant %0d: page %h of a candidate region not queued (%0d of %0d tokens)",
                           t, hpn, queued, scan_tokens[t]));
            queued = scan_tokens[t];
          end
          if (eligible && !must) has_maybe = 1'b1;
        end
        if (next_got != got.size()) begin
          fail($sformatf("tenant %0d: demotion of a page outside the partition", t));
        end
      end
      if (!has_maybe) scans_checked_exact++;

      // Hot bits of the regions looked up for this tenant
      if (!scan_swept) begin
        foreach (looked_up[region]) begin
          longint first;
          longint last;
          bit complete;
          bit failed;
          hot_state_e next;
          first = longint'(region) * 64;
          last = first + 63;
          if (tenant_of(HPN_W'(first)) != t && tenant_of(HPN_W'(last)) != t) continue;
          complete = (first >= scan_base[t]) && (last < scan_limit[t]) &&
              (segment_of(t, first) == segment_of(t, last));
          failed = 1'b0;
          for (longint hpn = first; hpn <= last; hpn++) begin
            if (page_err(HPN_W'(hpn))) failed = 1'b1;
          end
          if (!complete || failed) begin
            next = HOT_SET;
          end else if (ran_out && walk_pos(t, first) > out_pos) begin
            next = HOT_SET;
          end else if (ran_out && walk_pos(t, last) >= out_pos) begin
            next = HOT_MAYBE;
          end else begin
            next = HOT_CLEAR;
          end
          if (set_in_scan.exists(region)) begin
            if (set_in_scan[region] >= looked_up[region]) next = HOT_SET;
            else if (next == HOT_CLEAR) next = HOT_MAYBE;
          end
          if (next == HOT_CLEAR) total_cleared++;
          hot_state[region] = next;
        end
      end
    end

    // Sets of regions the scan did not look up are kept
    foreach (set_in_scan[region]) begin
      if (!looked_up.exists(region) || scan_swept) hot_state[region] = HOT_SET;
    end
    set_in_scan.delete();

    // Regions of every word the scan visited are now cleared
    for (int word = 0; word < 4096; word++) begin
      if (word_visited(word)) words.push_back(word);
    end
    foreach (words[i]) begin
      for (int r = words[i] * 64; r < words[i] * 64 + 64; r++) begin
        set_next[r] = (last_mark[r] == end_cycle - 1) || (maybe_now[r] && looked_up.exists(r));
        maybe_prev[r] = maybe_now[r] && !set_next[r];
        maybe_now[r] = 1'b0;
      end
    end
    foreach (marked_in_scan[i]) begin
      if (maybe_now[marked_in_scan[i]]) begin
        set_next[marked_in_scan[i]] = 1'b1;
        maybe_now[marked_in_scan[i]] = 1'b0;
      end
    end
    marked_in_scan.delete();
    scan_demotes.delete();
    looked_up.delete();
  endtask

  // ------------------------------------------------------------------------------------------
  // Monitor
  bit busy_prev = 1'b0;
  bit pause_prev = 1'b0;
  bit cmd_prev = 1'b0;
  bit unknown_prev = 1'b0;
  bit restore_prev = 1'b0;
  logic [NUM_TENANTS-1:0][15:0] tokens_prev = '0;
  logic [NUM_TENANTS-1:0][15:0] demote_tokens_prev = '0;
  logic lookup_valid_prev = 1'b0;
  longint timer_last_event = -1;
  int timer_events = 0;
  longint unpaused_since = 0;
  logic [31:0] epoch_cycles_prev = '0;
  longint pause_start = 0;

  bit rst_prev = 1'b1;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (!rst_n) begin
      if (!rst_prev && (lookup_valid || demote_valid || epoch_started || epoch_skipped)) begin
        fail("output valid during reset");
      end
      in_scan = 1'b0;
      busy_prev = 1'b0;
      timer_last_event = -1;
      lookup_valid_prev = 1'b0;
      tokens_prev = '0;
      scan_demotes.delete();
      looked_up.delete();
      recent_marks.delete();
      set_in_scan.delete();
      last_set.delete();
      in_flight = 0;
      foreach (id_out[id]) id_out[id] = 1'b0;
    end else begin
      // Scan ends, before the marks of this cycle, which come after it
      if (busy_prev && !scan_running && in_scan) begin
        in_scan = 1'b0;
        finish_scan(cycle);
      end

      // Marks
      if (mark_valid) begin
        int region;
        region = int'(mark_hpn >> 6);
        last_mark[region] = cycle;
        if (scan_running) begin
          if (!maybe_now[region]) marked_in_scan.push_back(region);
          maybe_now[region] = 1'b1;
        end else begin
          recent_marks.push_back('{cycle: cycle, region: region, was_set: set_next[region]});
          set_next[region] = 1'b1;
        end
      end
      // Sets
      set_taken = hot_set_valid[2] && hot_set_ready;
      for (int lane = 0; lane < 3; lane++) begin
        if (hot_set_valid[lane] && (lane < 2 || hot_set_ready)) model_set(int'(hot_set_hpn[lane] >> 6));
      end

      while (recent_marks.size() > 0 && recent_marks[0].cycle < cycle - MARK_SLACK - 2) begin
        void'(recent_marks.pop_front());
      end

      // Epoch events of the previous cycle
      if (epoch_started && epoch_skipped) fail("epoch started and skipped together");
      if (epoch_started || epoch_skipped) begin
        if (epoch_started && (busy_prev || pause_prev)) fail("epoch started while busy or paused");
        if (epoch_skipped && !(busy_prev || pause_prev)) fail("epoch skipped while free");
        if (!cmd_prev) begin
          if (epoch_cycles_prev == 0) fail("timer epoch with the timer off");
          if (timer_last_event >= 0 && unpaused_since != epoch_cycles_prev) begin
            fail($sformatf("timer period %0d unpaused cycles, expected %0d", unpaused_since,
                           epoch_cycles_prev));
          end
          timer_last_event = cycle;
          unpaused_since   = 0;
          timer_events++;
        end
      end else if (cmd_prev) begin
        fail("epoch command without a start or a skip");
      end
      // A command in the cycle the timer expires is one epoch for both
      if ((epoch_started || epoch_skipped) && cmd_prev && timer_last_event >= 0 &&
          unpaused_since == epoch_cycles_prev) begin
        timer_last_event = cycle;
        unpaused_since   = 0;
      end
      if (epoch_started) total_started++;
      if (epoch_skipped) total_skipped++;
      if (!pause) unpaused_since++;
      if (epoch_cycles != epoch_cycles_prev) timer_last_event = -1;

      // Tokens: refilled at a start, otherwise taken one at a time
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (epoch_started) begin
          if (tokens_left[t] != demote_tokens_prev[t]) begin
            fail($sformatf("tenant %0d: %0d tokens after a start, expected %0d", t,
                           tokens_left[t], demote_tokens_prev[t]));
          end
        end else if (tokens_left[t] != tokens_prev[t] && tokens_left[t] != tokens_prev[t] - 1) begin
          fail($sformatf("tenant %0d: tokens went from %0d to %0d", t, tokens_prev[t],
                         tokens_left[t]));
        end
      end

      // Scan begins. Marks just before its start may count in it or in the next scan.
      if (epoch_started) begin
        bit seen[int];
        foreach (recent_marks[i]) begin
          int region;
          region = recent_marks[i].region;
          if (recent_marks[i].cycle >= cycle - 1 - MARK_SLACK && !seen.exists(region)) begin
            seen[region] = 1'b1;
            if (!recent_marks[i].was_set) begin
              set_next[region] = 1'b0;
              if (!maybe_now[region]) marked_in_scan.push_back(region);
              maybe_now[region] = 1'b1;
            end
          end
        end
        recent_marks.delete();
        foreach (last_set[region]) begin
          if (last_set[region] >= cycle - SET_SLACK) begin
            hot_state[region] = HOT_MAYBE;
            set_in_scan[region] = cycle;
          end
        end
        last_set.delete();
        for (int t = 0; t < NUM_TENANTS; t++) begin
          resume_on[t] = note_valid[t] && tenant_en[t] && part_limit[t] > part_base[t] &&
              note_last[t] >= part_base[t] && note_last[t] + 1 < part_limit[t];
          resume_last[t] = note_last[t];
          if (tenant_en[t] && part_limit[t] > part_base[t]) note_valid[t] = 1'b0;
          if (resume_on[t]) total_resumed++;
        end
        scan_swept = 1'b0;
        if (!scan_running) fail("scan not busy after its start");
        in_scan = 1'b1;
        scan_only_clear = unknown_model || unknown_prev;
        unknown_model = 1'b0;
        scan_start = cycle;
        scan_en = tenant_en;
        scan_base = part_base;
        scan_limit = part_limit;
        scan_tokens = demote_tokens_prev;
        scan_lookups = 0;
      end else if (unknown_prev) begin
        unknown_model = 1'b1;
      end
      if (unknown_prev) begin
        scan_swept = in_scan;
        for (int t = 0; t < NUM_TENANTS; t++) note_valid[t] = 1'b0;
        for (int r = 0; r < REGIONS; r++) hot_state[r] = restore_prev ? HOT_SET : HOT_CLEAR;
        set_in_scan.delete();
        last_set.delete();
      end

      // Lookups
      if (lookup_valid && !lookup_valid_prev && pause_prev) fail("lookup raised while paused");
      if (lookup_valid && lookup_ready) begin
        int t;
        total_lookups++;
        scan_lookups++;
        t = tenant_of(lookup.hpn);
        if (!in_scan) fail("lookup outside a scan");
        if (scan_only_clear) fail("lookup in a scan that only clears");
        if (!lookup.job[2] || !lookup.noalloc) fail("lookup id or noalloc wrong");
        if (id_out[lookup.job]) fail($sformatf("lookup id %0d sent while still out", lookup.job));
        id_out[lookup.job] = 1'b1;
        sent_order[lookup.job] = ++last_sent_order;
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        if (in_flight > 4) fail("more than four lookups in flight");
        if (t < 0 || lookup.tenant != TENANT_W'(t)) begin
          fail($sformatf("lookup of page %h for tenant %0d", lookup.hpn, lookup.tenant));
        end
        if (!looked_up.exists(int'(lookup.hpn >> 6))) looked_up[int'(lookup.hpn >> 6)] = cycle;
        if (region_state(int'(lookup.hpn >> 6)) == REGION_SET) begin
          fail($sformatf("lookup of page %h in a region marked before the scan", lookup.hpn));
        end
        if (!scan_swept && hot_state[int'(lookup.hpn >> 6)] == HOT_CLEAR &&
            !set_in_scan.exists(int'(lookup.hpn >> 6))) begin
          fail($sformatf("lookup of page %h in a region whose hot bit is clear", lookup.hpn));
        end
        answers.push_back('{due: cycle + (chance(slow_pct) ? 60 + $urandom % 30 :
                                                             1 + $urandom % 6), req: lookup});
      end

      // Demotions
      if (demote_valid && demote_ready) begin
        total_demotes++;
        if (!in_scan) fail("demotion outside a scan");
        else scan_demotes.push_back(demote);
      end

      if (scan_running && in_scan && cycle - scan_start > SCAN_LIMIT) begin
        fail("scan did not end");
        in_scan = 1'b0;
      end
      if (!scan_running && lookup_valid) fail("lookup while no scan is busy");

      // Pause: idle within the answer latency
      if (pause && !pause_prev) pause_start = cycle;
      if (pause && !idle && cycle - pause_start > 200) fail("not idle while paused");

      busy_prev = scan_running;
      pause_prev = pause;
      cmd_prev = epoch_cmd;
      unknown_prev = bits_unknown;
      restore_prev = bits_restore;
      tokens_prev = tokens_left;
      demote_tokens_prev = demote_tokens;
      lookup_valid_prev = lookup_valid;
      epoch_cycles_prev = epoch_cycles;
    end
  end

  // The scoreboard follows the scanner's busy flop, which the busy output leads by one cycle
  assign scan_running = u_dut.scan_busy_r;

  // SCAN_BUSY is set in the cycle an epoch starts, whether the command or the timer started it
  logic scan_busy_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n && epoch_started && !scan_busy_last) begin
      fail("scan busy clear in the cycle its epoch started");
    end
    scan_busy_last = scan_busy;
  end

  // ------------------------------------------------------------------------------------------
  // Stimulus helpers
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    answers.delete();
    tick(4);
    clear_model();
    clear_hot_model();
    unknown_model = 1'b0;
    rst_n <= 1'b1;
  endtask

  task automatic start_test(input string name);
    test_name  = name;
    test_start = cycle;
    $display("[%0d] test %s", cycle, name);
  endtask

  task automatic epoch();
    epoch_cmd <= 1'b1;
    tick();
    epoch_cmd <= 1'b0;
  endtask

  task automatic wait_scan_done();
    longint begin_cycle;
    begin_cycle = cycle;
    tick(2);
    while (scan_busy) begin
      tick();
      if (cycle - begin_cycle > SCAN_LIMIT) begin
        fail("scan did not end");
        return;
      end
    end
    tick(2);
  endtask

  task automatic run_scan();
    epoch();
    wait_scan_done();
  endtask

  // INIT (restore = 0) or RESTORE. Sets are held back while the sweep runs, because it drops
  // them.
  task automatic forget_bits(input bit restore = 1'b1, input bit scan = 1'b1);
    int saved_pct;
    saved_pct = set_pct;
    set_pct = 0;
    while (set_queue[0].size() + set_queue[1].size() + set_queue[2].size() > 0 ||
           hot_set_valid != '0) begin
      tick();
    end
    tick(4);
    bits_restore <= restore;
    bits_unknown <= 1'b1;
    tick();
    bits_unknown <= 1'b0;
    bits_restore <= 1'b0;
    if (scan) run_scan();
    while (u_dut.sweep_busy) tick();
    tick(2);
    set_pct = saved_pct;
  endtask

  // Mark every region of a page list once, between scans
  task automatic mark_pages(input logic [HPN_W-1:0] pages[$]);
    foreach (pages[i]) mark_queue.push_back(pages[i]);
    while (mark_queue.size() > 0) tick();
    tick(MARK_SLACK + 4);
  endtask

  task automatic set_partition(input int t, input logic [HPN_W-1:0] base,
                               input logic [HPN_W-1:0] limit, input int tokens);
    part_base[t]     <= base;
    part_limit[t]    <= limit;
    demote_tokens[t] <= 16'(tokens);
    tenant_en[t]     <= 1'b1;
  endtask

  // Partitions with edges inside regions, two tenants sharing a region, and one at the top
  task automatic default_partitions(input int tokens);
    set_partition(0, 24'h000100, 24'h000400, tokens);
    set_partition(1, 24'h001F90, 24'h002048, tokens);
    set_partition(2, 24'h002048, 24'h002120, tokens);
    set_partition(3, 24'hFFFE80, 24'hFFFFFF, tokens);
    tick(2);
  endtask

  // ------------------------------------------------------------------------------------------
  // Tests
  task automatic test_basic();
    logic [HPN_W-1:0] pages[$];
    start_test("basic");
    default_partitions(400);
    forget_bits();
    for (int i = 0; i < 12; i++) pages.push_back(24'h000100 + 24'(64 * i));
    pages.push_back(24'h001FC0);
    pages.push_back(24'h002050);
    pages.push_back(24'hFFFFC0);
    mark_pages(pages);
    run_scan();
    run_scan();
  endtask

  // A partition that starts at the last region of one word and runs into the next
  task automatic test_word_cross();
    logic [HPN_W-1:0] pages[$];
    start_test("word_cross");
    for (int t = 1; t < NUM_TENANTS; t++) tenant_en[t] <= 1'b0;
    set_partition(0, 24'h000FC0, 24'h001100, 400);
    tick(2);
    forget_bits();
    pages.push_back(24'h001080);
    mark_pages(pages);
    run_scan();
    run_scan();
  endtask

  task automatic test_only_clear();
    logic [HPN_W-1:0] pages[$];
    start_test("only_clear");
    default_partitions(50);
    pages.push_back(24'h000200);
    mark_pages(pages);
    forget_bits();
    run_scan();
  endtask

  task automatic test_tokens();
    start_test("tokens");
    default_partitions(0);
    demote_tokens[0] <= 16'd3;
    demote_tokens[1] <= 16'd1;
    demote_tokens[2] <= 16'd0;
    demote_tokens[3] <= 16'd5;
    tick(2);
    run_scan();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (tokens_left[t] != 0) fail($sformatf("tenant %0d has %0d tokens left", t, tokens_left[t]));
    end
    demote_tokens[2] <= 16'd2;
    tick(2);
    run_scan();
  endtask

  // Finding 12: one region marked in every cycle of a scan, then the regions of its word
  task automatic test_marks_every_cycle();
    logic [HPN_W-1:0] pages[$];
    start_test("marks_every_cycle");
    default_partitions(1000);
    for (int i = 0; i < 12; i++) pages.push_back(24'h000100 + 24'(64 * i));
    mark_pages(pages);
    lookup_ready_pct = 60;
    mark_busy_hpn  <= 24'h000140;
    mark_busy_only <= 1'b1;
    tick();
    run_scan();
    mark_busy_only <= 1'b0;
    tick();
    if (!set_next[24'h000140 >> 6]) fail("model lost the region marked in every cycle");
    run_scan();
    run_scan();
    lookup_ready_pct = 100;
  endtask

  // One mark at each offset from the epoch start, on a scan of one word: the mark counts in
  // that scan or in the next, never in neither. Another region of the word is marked first, so
  // the word is not stale when the mark is written, and must be clear in the next scan.
  task automatic test_mark_offsets();
    logic [HPN_W-1:0] pages[$];
    start_test("mark_offsets");
    tenant_en <= '0;
    set_partition(0, 24'h000100, 24'h000200, 1000);
    tick(2);
    run_scan();
    pages.push_back(24'h000100);
    for (int offset = 0; offset < 12; offset++) begin
      mark_pages(pages);
      epoch_cmd <= 1'b1;
      if (offset == 0) mark_queue.push_back(24'h000140);
      tick();
      epoch_cmd <= 1'b0;
      if (offset > 0) begin
        tick(offset - 1);
        mark_queue.push_back(24'h000140);
      end
      wait_scan_done();
      run_scan();
    end
  endtask

  task automatic test_skip();
    start_test("skip");
    default_partitions(20);
    slow_pct = 100;
    epoch();
    tick(20);
    epoch();
    tick(20);
    epoch_cycles <= 32'd150;
    tick(900);
    epoch_cycles <= 32'd0;
    wait_scan_done();
    slow_pct = 20;
    if (total_skipped == 0) fail("no epoch skipped");
  endtask

  task automatic test_timer();
    int events;
    start_test("timer");
    default_partitions(8);
    events = timer_events;
    epoch_cycles <= 32'd2500;
    tick(6000);
    if (timer_events - events != 2) fail($sformatf("%0d timer epochs in 6,000 cycles", timer_events - events));
    pause <= 1'b1;
    tick(700);
    epoch();
    tick(300);
    pause <= 1'b0;
    tick(6000);
    epoch_cycles <= 32'd0;
    wait_scan_done();
    if (timer_events - events < 4) fail("the timer stopped after the pause");
  endtask

  task automatic test_pause();
    start_test("pause");
    default_partitions(200);
    slow_pct = 50;
    epoch();
    tick(150);
    pause <= 1'b1;
    tick(400);
    epoch();
    if (!idle) fail("scanner not idle after 400 paused cycles");
    tick(50);
    pause <= 1'b0;
    wait_scan_done();
    pause <= 1'b1;
    tick(2);
    epoch();
    tick(4);
    pause <= 1'b0;
    tick(2);
    slow_pct = 20;
  endtask

  task automatic test_errors();
    start_test("errors");
    default_partitions(100);
    err_pct = 30;
    run_scan();
    err_pct = 0;
  endtask

  task automatic test_backpressure();
    start_test("backpressure");
    default_partitions(30);
    lookup_ready_pct = 15;
    demote_ready_pct = 10;
    slow_pct = 40;
    run_scan();
    lookup_ready_pct = 100;
    demote_ready_pct = 100;
    slow_pct = 20;
  endtask

  task automatic test_random();
    start_test("random");
    for (int round = 0; round < 6; round++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [HPN_W-1:0] base;
        base = HPN_W'((t * 1000 + $urandom % 990) * 4096 + (chance(50) ? 3900 : 0) +
                      $urandom % 64);
        set_partition(t, base, base + HPN_W'(64 + $urandom % 400), $urandom % 40);
        tenant_en[t] <= chance(85);
      end
      lookup_ready_pct = 30 + $urandom % 71;
      demote_ready_pct = 30 + $urandom % 71;
      err_pct = $urandom % 10;
      tick(2);
      if (round == 0) forget_bits();
      mark_pct = 20;
      tick(200);
      epoch_cycles <= 32'(1500 + $urandom % 3000);
      tick(4000 + $urandom % 4000);
      epoch();
      tick(2000);
      epoch_cycles <= '0;
      mark_pct = 0;
      wait_scan_done();
    end
    err_pct = 0;
    lookup_ready_pct = 100;
    demote_ready_pct = 100;
  endtask

  // Reset in mid-scan, then a mark in the first cycle after it
  task automatic test_reset();
    logic [HPN_W-1:0] pages[$];
    start_test("reset");
    default_partitions(500);
    slow_pct = 50;
    epoch();
    tick(300);
    if (!scan_busy) fail("scan not running at the reset");
    rst_n <= 1'b0;
    answers.delete();
    tick(3);
    clear_model();
    clear_hot_model();
    unknown_model = 1'b0;
    mark_queue.push_back(24'h000180);
    rst_n <= 1'b1;
    tick(MARK_SLACK + 4);
    if (!set_next[24'h000180 >> 6]) fail("model missed the first mark");
    run_scan();
    slow_pct = 20;
  endtask

  // A set of a candidate region at points of its scan: at the epoch start, at its first lookup,
  // during its lookups, at the retire of its last page, at its clear decision, after its clear
  // is written and after the scan. From the first lookup on the set must survive, so the next
  // scan must look the region up again.
  task automatic wait_region_lookup(input int region);
    while (!(lookup_valid && lookup_ready && int'(lookup.hpn >> 6) == region)) tick();
  endtask

  task automatic test_hot_set_timing();
    localparam int REGION = 24'h000140 >> 6;
    start_test("hot_set_timing");
    tenant_en <= '0;
    set_partition(0, 24'h000100, 24'h000300, 1000);
    tick(2);
    forget_bits(1'b1);
    run_scan();
    for (int point = 0; point < 7; point++) begin
      set_queue[0].push_back(24'h000140);
      tick(12);
      if (hot_state[REGION] != HOT_SET) fail("model did not take the set");
      epoch();
      case (point)
        0: ;
        1: wait_region_lookup(REGION);
        2: begin
          wait_region_lookup(REGION);
          tick(20);
        end
        3: begin
          while (!(u_dut.retire && int'(u_dut.slot_hpn_r[u_dut.slot_retire_r]) == REGION * 64 + 63))
            tick();
        end
        4: begin
          while (!(u_dut.rec_ready && int'(u_dut.rec_region_r[u_dut.rec_head_r]) == REGION))
            tick();
        end
        5: begin
          while (!(u_dut.u_hot.clear_write && int'(u_dut.u_hot.clear_region_r) == REGION)) tick();
          tick();
        end
        default: wait_scan_done();
      endcase
      // Driven now, so the set is seen in the cycle found above
      if (point == 0) begin
        set_queue[1].push_back(24'h000150);
      end else begin
        set_hpn_r[2]   <= 24'h000150;
        set_valid_r[2] <= 1'b1;
      end
      wait_scan_done();
      if (point > 0 && hot_state[REGION] != HOT_SET) fail($sformatf("set at point %0d not kept", point));
      run_scan();
      run_scan();
    end
  endtask

  // Tokens that run out in mid-region: the next scan resumes after the last demoted page and
  // wraps round the partition
  task automatic test_resume();
    int resumed;
    start_test("resume");
    tenant_en <= '0;
    set_partition(0, 24'h000110, 24'h000500, 7);
    set_partition(1, 24'h0010C0, 24'h001300, 3);
    tick(2);
    forget_bits(1'b1);
    resumed = total_resumed;
    for (int i = 0; i < 12; i++) begin
      if (i == 6) forget_bits(1'b1);
      run_scan();
    end
    if (total_resumed - resumed < 12) fail("too few scans resumed");
  endtask

  // FLUSH while the demotion queue takes nothing: the slots fill with answers, and the scanner
  // must still be idle once paused
  task automatic test_flush_full();
    int held;
    start_test("flush_full");
    default_partitions(200);
    forget_bits(1'b1);
    demote_ready_pct = 0;
    epoch();
    tick(400);
    pause <= 1'b1;
    tick(150);
    held = $countones(u_dut.slot_busy_r & u_dut.slot_answered_r);
    if (!idle) fail("not idle while paused with the demotions held");
    if (held != 4) fail($sformatf("%0d slots held answers at the pause, expected 4", held));
    tick(100);
    pause <= 1'b0;
    demote_ready_pct = 100;
    wait_scan_done();
  endtask

  // INIT and RESTORE in mid-scan
  task automatic test_sweep_during_scan();
    start_test("sweep_during_scan");
    default_partitions(300);
    forget_bits(1'b1);
    slow_pct = 40;
    for (int i = 0; i < 4; i++) begin
      epoch();
      tick(100 + 150 * i);
      forget_bits(i % 2 == 1, 1'b0);
      wait_scan_done();
      run_scan();
      run_scan();
    end
    slow_pct = 20;
  endtask

  // INIT and RESTORE while the walk reads a long partition, so a read meets the start of the
  // sweep
  task automatic test_sweep_during_walk();
    start_test("sweep_during_walk");
    tenant_en <= '0;
    set_partition(0, 24'h000000, 24'h028000, 50);
    tick(2);
    forget_bits(1'b1);
    for (int i = 0; i < 4; i++) begin
      epoch();
      tick(3 + 5 * i);
      bits_restore <= (i % 2 == 0);
      bits_unknown <= 1'b1;
      tick();
      bits_unknown <= 1'b0;
      bits_restore <= 1'b0;
      wait_scan_done();
      while (u_dut.sweep_busy) tick();
      tick(2);
      run_scan();
      run_scan();
    end
  endtask

  // Sets on all lanes during scans
  task automatic test_sets();
    start_test("sets");
    default_partitions(300);
    forget_bits(1'b0);
    set_pct = 30;
    for (int i = 0; i < 5; i++) run_scan();
    set_pct = 0;
    tick(10);
    run_scan();

    // Sets of a region outside every partition in about half the cycles of a scan, so that
    // region starts meet set writes of another region, which must not keep them
    forget_bits(1'b1);
    set_fixed_hpn = 24'h800000;
    set_fixed_pct = 50;
    run_scan();
    set_fixed_pct = 0;
    tick(10);
    run_scan();
  endtask

  initial begin
    salt = $urandom;
    clear_hot_model();
    tick(3);
    rst_n <= 1'b1;
    tick(2);

    test_basic();
    test_word_cross();
    test_only_clear();
    test_tokens();
    test_marks_every_cycle();
    test_mark_offsets();
    test_skip();
    test_timer();
    test_pause();
    test_errors();
    test_backpressure();
    test_reset();
    test_hot_set_timing();
    test_resume();
    test_flush_full();
    test_sweep_during_scan();
    test_sweep_during_walk();
    test_sets();
    test_random();

    tick(20);
    if (scans_done < 20) fail($sformatf("only %0d scans checked", scans_done));
    if (max_in_flight != 4) fail($sformatf("at most %0d lookups in flight", max_in_flight));
    if (out_of_order == 0) fail("no answer came out of order");
    if (total_cleared == 0) fail("no hot bit cleared");
    $display("tb_scan: %0d scans (%0d tenant checks exact), %0d started, %0d skipped, %0d lookups, %0d demotions",
             scans_done, scans_checked_exact, total_started, total_skipped, total_lookups,
             total_demotes);
    $display("tb_scan: %0d resumed passes, %0d hot bits cleared, %0d answers out of order",
             total_resumed, total_cleared, out_of_order);
    if (errors == 0) $display("tb_scan PASSED");
    else $display("tb_scan FAILED with %0d errors", errors);
    $finish;
  end

endmodule
