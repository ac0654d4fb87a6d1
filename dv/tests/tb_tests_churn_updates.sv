// Top-level test of a tenant's writes beside another tenant's churning field updates
package tb_tests_churn_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  // Phases of the measurement, each of PHASE_CYCLES
  localparam int ALONE = 0;
  localparam int BESIDE = 1;
  localparam int PHASE_CYCLES = 3000;
  localparam int STREAMS = 4;

  // Tenant 1 writes lines 0 to 15 of its pages 64 to 79
  localparam int STEADY_TENANT = 1;
  localparam int STEADY_FIRST_PAGE = 64;
  localparam int STEADY_PAGES = 16;
  localparam int STEADY_LINES = 16;

  // Tenant 0 writes 8-line groups over lines 8 to 63 of the pages of one cache set
  localparam int CHURN_TENANT = 0;
  localparam int CHURN_PAGE = 5;
  localparam int CHURN_LINES = 8;
  localparam int CHURN_FIRST_LINE = 8;
  localparam int CHURN_GROUPS = (LINES_PER_PAGE - CHURN_FIRST_LINE) / CHURN_LINES;
  localparam int PARTITION_PAGES = 256;

  // Limits of the case
  localparam int BEAT_PERCENT = 90;
  localparam int LATENCY_FACTOR = 2;
  localparam int LATENCY_SLACK = 100;

  localparam string NAME = "held_updates_churn";

  localparam int DRAM_LATENCY = 24;
  localparam int DRAM_SPREAD = 16;

  class churn_state;
    longint phase_start[2];
    longint phase_end;
    bit stop;
    int running;

    // Pages of the steady tenant with a write in flight, one per stream
    int steady_page[STREAMS];

    // Slot of the next churn write. Slots go round the pages, then the line groups.
    int churn_next;
    int churn_pages[$];

    // Per phase: writes completed, slowest from the completing handshake and from issue to B
    int writes[2][NUM_TENANTS];
    longint worst_handshake[2][NUM_TENANTS];
    longint worst_issue[2][NUM_TENANTS];
    longint total_issue[2][NUM_TENANTS];

    // W beats at the memory port by the tenant field of their AW, all classes and data alone
    longint w_beats[2][NUM_TENANTS];
    longint data_beats[2][NUM_TENANTS];

    // Mapping entry fills (AR) and write-backs (AW) of host requests
    longint fills[2][NUM_TENANTS];
    longint write_backs[2][NUM_TENANTS];

    function int phase_of(longint cycle);
      if (cycle >= phase_start[ALONE] && cycle < phase_start[BESIDE]) return ALONE;
      if (cycle >= phase_start[BESIDE] && cycle < phase_end) return BESIDE;
      return -1;
    endfunction

    // A write counts in the phase in which it was issued
    function void record(axi_txn t);
      int phase = t.t_issue >= phase_start[BESIDE] ? BESIDE : ALONE;
      longint handshake = t.t_w_done > t.t_accept ? t.t_w_done : t.t_accept;
      writes[phase][t.port]++;
      total_issue[phase][t.port] += t.t_done - t.t_issue;
      if (t.t_done - handshake > worst_handshake[phase][t.port])
        worst_handshake[phase][t.port] = t.t_done - handshake;
      if (t.t_done - t.t_issue > worst_issue[phase][t.port])
        worst_issue[phase][t.port] = t.t_done - t.t_issue;
    endfunction

    function real mean_issue(int phase, int tenant);
      return writes[phase][tenant] == 0 ? 0.0 :
          real'(total_issue[phase][tenant]) / real'(writes[phase][tenant]);
    endfunction

    function longint port_beats(int phase);
      longint sum = 0;
      for (int t = 0; t < NUM_TENANTS; t++) sum += w_beats[phase][t];
      return sum;
    endfunction

    function longint issue_limit();
      return LATENCY_FACTOR * worst_issue[ALONE][STEADY_TENANT] + LATENCY_SLACK;
    endfunction

    function longint handshake_limit();
      return LATENCY_FACTOR * worst_handshake[ALONE][STEADY_TENANT] + LATENCY_SLACK;
    endfunction
  endclass

  // W beats follow AW order and are never interleaved, so each beat belongs to the oldest AW
  // whose data has not all crossed. A beat may cross before its AW and waits for it here.
  task automatic watch_port(tb_env env, churn_state state);
    virtual tb_mem_if vif;
    bit [MEM_USER_W-1:0] users[$];
    longint beat_cycle[$];
    bit beat_last[$];
    vif = env.dram.vif;
    forever begin
      @(posedge env.dram.vif.clk);
      if (!vif.rst_n) begin
        users.delete();
        beat_cycle.delete();
        beat_last.delete();
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        int phase = state.phase_of(tb_cycle);
        users.push_back(vif.awuser);
        if (phase >= 0 && vif.awuser[4:3] == CLASS_META && !vif.awuser[2])
          state.write_backs[phase][int'(vif.awuser[1:0])]++;
      end
      if (vif.arvalid && vif.arready) begin
        int phase = state.phase_of(tb_cycle);
        if (phase >= 0 && vif.aruser[4:3] == CLASS_META && !vif.aruser[2])
          state.fills[phase][int'(vif.aruser[1:0])]++;
      end
      if (vif.wvalid && vif.wready) begin
        beat_cycle.push_back(tb_cycle);
        beat_last.push_back(vif.wlast);
      end
      while (users.size() > 0 && beat_cycle.size() > 0) begin
        int phase = state.phase_of(beat_cycle.pop_front());
        int tenant = int'(users[0][1:0]);
        if (phase >= 0) begin
          state.w_beats[phase][tenant]++;
          if (users[0][4:3] == CLASS_DATA) state.data_beats[phase][tenant]++;
        end
        if (beat_last.pop_front()) void'(users.pop_front());
      end
    end
  endtask

  // The first random_lines lines random, the rest zero
  function automatic axi_txn page_write(tb_env env, int port, int page, int line, int lines,
                                        int random_lines, int id);
    axi_txn t = env.new_txn(port, 1'b1, env.page_of(port, page), 64 * line, lines - 1);
    t.id = HOST_ID_W'(id);
    for (int k = 0; k < lines; k++) t.wdata[k] = k < random_lines ? env.rng.wide() : '0;
    return t;
  endfunction

  task automatic wait_done(tb_env env, axi_txn t);
    while (t.t_done == 0) env.cycles(1);
  endtask

  // Each stream keeps one write in flight on its own ID, on a page no other stream has in flight,
  // so no write of the steady tenant waits behind another of its own
  task automatic steady_stream(tb_env env, churn_state state, int stream);
    state.running++;
    while (!state.stop) begin
      int page;
      bit taken;
      axi_txn t;
      do begin
        page  = STEADY_FIRST_PAGE + int'(env.rng.range(0, STEADY_PAGES - 1));
        taken = 1'b0;
        foreach (state.steady_page[s]) if (s != stream && state.steady_page[s] == page) taken = 1;
      end while (taken);
      state.steady_page[stream] = page;
      t = page_write(env, STEADY_TENANT, page, 0, STEADY_LINES, STEADY_LINES, stream);
      env.master[STEADY_TENANT].push(t);
      wait_done(env, t);
      state.steady_page[stream] = -1;
      state.record(t);
    end
    state.running--;
  endtask

  // The churn slots take the pages in turn, so the lookups alternate between two entries that
  // share the tenant's one way, and a zero bit often changes after its entry was evicted. Once
  // every line group of every page has been written, the next round writes zeros over the same
  // groups and the one after writes random lines again, because a line's zero bit changes only
  // when the line turns zero or nonzero.
  task automatic churn_stream(tb_env env, churn_state state, int stream);
    state.running++;
    while (!state.stop) begin
      int slot = state.churn_next++;
      int pages = state.churn_pages.size();
      int line = CHURN_FIRST_LINE + CHURN_LINES * ((slot / pages) % CHURN_GROUPS);
      bit zeros = (slot / (pages * CHURN_GROUPS)) % 2 == 1;
      int random_lines = zeros ? 0 : CHURN_LINES;
      axi_txn t = page_write(env, CHURN_TENANT, state.churn_pages[slot%pages], line, CHURN_LINES,
                             random_lines, stream);
      env.master[CHURN_TENANT].push(t);
      wait_done(env, t);
      state.record(t);
    end
    state.running--;
  endtask

  task automatic read_misses(tb_env env, output longint unsigned misses[NUM_TENANTS]);
    for (int t = 0; t < NUM_TENANTS; t++) env.read_counter(t, CNT_XLAT_MISS, misses[t]);
  endtask

  task automatic test_held_updates_churn(tb_env env);
    churn_state state = new();
    longint unsigned misses_before[NUM_TENANTS];
    longint unsigned misses_after[NUM_TENANTS];
    longint alone_beats;
    longint beside_beats;
    longint beat_floor;
    real share;
    bit beats_ok;
    bit latency_ok;

    env.setup(PARTITION_PAGES);

    // Pages of the churn tenant in the cache set of its page 5. HPN bits 6:0 select the set, and
    // the partitions start on a multiple of 128 pages.
    for (int page = 0; page < PARTITION_PAGES; page++)
      if ((page - CHURN_PAGE) % CACHE_SETS == 0) state.churn_pages.push_back(page);
    foreach (state.steady_page[s]) state.steady_page[s] = -1;

    // Preload: lines 0 to 7 random and the rest zero, and whole random pages
    foreach (state.churn_pages[i]) begin
      int page = state.churn_pages[i];
      env.issue(page_write(env, CHURN_TENANT, page, 0, LINES_PER_PAGE, CHURN_FIRST_LINE, 0));
    end
    for (int page = STEADY_FIRST_PAGE; page < STEADY_FIRST_PAGE + STEADY_PAGES; page++)
      env.issue(page_write(env, STEADY_TENANT, page, 0, LINES_PER_PAGE, LINES_PER_PAGE, 0));
    env.wait_idle();

    // One relayout now takes each churn page to 64 B slots, so no write of the churn overflows,
    // and zeros written back leave lines 8 to 63 zero again
    foreach (state.churn_pages[i]) begin
      int page = state.churn_pages[i];
      env.issue(page_write(env, CHURN_TENANT, page, CHURN_FIRST_LINE, CHURN_LINES, CHURN_LINES, 0));
      env.issue(page_write(env, CHURN_TENANT, page, CHURN_FIRST_LINE, CHURN_LINES, 0, 0));
    end
    env.wait_idle();

    // The rewrite jobs leave both churn entries in the set, and while both are there no lookup
    // of the churn misses. A flush, reset and RESTORE empty the cache, so the churn entries come
    // back only through the churn tenant's own misses, into its one way.
    env.flush_block();
    env.reset_block(10);
    env.restore_block(PARTITION_PAGES);
    env.write_reg(env.tenant_reg(CHURN_TENANT, TREG_WAY_MASK), 32'h01);
    env.read_back(STEADY_TENANT, env.page_of(STEADY_TENANT, STEADY_FIRST_PAGE), STEADY_PAGES);
    env.wait_idle();
    env.wait_status(ST_IDLE, 1'b1, "held_updates_churn preload");

    // Steady tenant alone, then beside the churn
    env.dram.base_latency = DRAM_LATENCY;
    env.dram.extra_latency = DRAM_SPREAD;
    env.dram.write_latency = DRAM_LATENCY;
    env.dram.write_extra = DRAM_SPREAD;
    fork
      watch_port(env, state);
    join_none
    state.phase_start[ALONE] = tb_cycle + 1;
    state.phase_start[BESIDE] = state.phase_start[ALONE] + PHASE_CYCLES;
    state.phase_end = state.phase_start[BESIDE] + PHASE_CYCLES;
    env.cycles(1);
    for (int s = 0; s < STREAMS; s++) begin
      automatic int stream = s;
      fork
        steady_stream(env, state, stream);
      join_none
    end

    while (tb_cycle < state.phase_start[BESIDE]) env.cycles(1);
    for (int s = 0; s < STREAMS; s++) begin
      automatic int stream = s;
      fork
        churn_stream(env, state, stream);
      join_none
    end
    read_misses(env, misses_before);

    while (tb_cycle < state.phase_end) env.cycles(1);
    state.stop = 1'b1;
    read_misses(env, misses_after);
    while (state.running > 0) env.cycles(1);
    env.wait_idle();
    env.wait_status(ST_IDLE, 1'b1, "held_updates_churn drain");

    // Figures
    for (int phase = ALONE; phase <= BESIDE; phase++)
      $display("%s: %s, tenant %0d: %0d W beats (%0d data), %0d writes, %s %0d %s %0d", NAME,
               phase == ALONE ? "alone" : "beside the churn", STEADY_TENANT,
               state.w_beats[phase][STEADY_TENANT], state.data_beats[phase][STEADY_TENANT],
               state.writes[phase][STEADY_TENANT], "slowest from the completing handshake to B",
               state.worst_handshake[phase][STEADY_TENANT], "and from issue",
               state.worst_issue[phase][STEADY_TENANT]);
    for (int phase = ALONE; phase <= BESIDE; phase++)
      $display("%s: %s, tenant %0d: %.1f cycles from issue to B on average, %0d W beats %s",
               NAME, phase == ALONE ? "alone" : "beside the churn", STEADY_TENANT,
               state.mean_issue(phase, STEADY_TENANT), state.port_beats(phase),
               "of all tenants at the memory port");
    $display("%s: churn, tenant %0d: %0d W beats (%0d data), %0d writes on %0d %s %0d", NAME,
             CHURN_TENANT, state.w_beats[BESIDE][CHURN_TENANT],
             state.data_beats[BESIDE][CHURN_TENANT], state.writes[BESIDE][CHURN_TENANT],
             state.churn_pages.size(), "pages, slowest from issue to B",
             state.worst_issue[BESIDE][CHURN_TENANT]);
    for (int t = CHURN_TENANT; t <= STEADY_TENANT; t++)
      $display("held_updates_churn: churn, tenant %0d: %0d XLAT_MISS, %0d %s, %0d write-backs", t,
               misses_after[t] - misses_before[t], state.fills[BESIDE][t],
               "entry fills at the memory port", state.write_backs[BESIDE][t]);

    // Checks
    alone_beats = state.w_beats[ALONE][STEADY_TENANT];
    beside_beats = state.w_beats[BESIDE][STEADY_TENANT];
    if (state.writes[ALONE][STEADY_TENANT] == 0 || alone_beats == 0)
      tb_error("held_updates_churn: tenant 1 completed no write alone, so nothing is compared");
    if (state.writes[BESIDE][CHURN_TENANT] == 0)
      tb_error("held_updates_churn: tenant 0 completed no write, so nothing churned");
    beat_floor = (alone_beats * BEAT_PERCENT + 99) / 100;
    beats_ok = beside_beats >= beat_floor;
    latency_ok = state.worst_handshake[BESIDE][STEADY_TENANT] <= state.handshake_limit() &&
        state.worst_issue[BESIDE][STEADY_TENANT] <= state.issue_limit();
    if (!beats_ok)
      tb_error($sformatf("held_updates_churn: tenant 1 moved %0d W beats beside the churn, %s %0d",
                         beside_beats, "at least", beat_floor));
    if (!latency_ok)
      tb_error($sformatf(
               "held_updates_churn: tenant 1 took %0d cycles (limit %0d) and %0d from issue (%0d)",
               state.worst_handshake[BESIDE][STEADY_TENANT], state.handshake_limit(),
               state.worst_issue[BESIDE][STEADY_TENANT], state.issue_limit()));
    share = alone_beats == 0 ? 0.0 : 100.0 * real'(beside_beats) / real'(alone_beats);
    $display("%s: tenant 1 kept %0d of %0d W beats (%.1f %%), slowest %0d (%0d): %s", NAME,
             beside_beats, alone_beats, share, state.worst_handshake[BESIDE][STEADY_TENANT],
             state.handshake_limit(), beats_ok && latency_ok ? "PASS" : "FAIL");

    // Every page ends in a 4 KB chunk of 64 B slots with no exception capacity
    foreach (state.churn_pages[i]) begin
      longint unsigned hpn = env.page_of(CHURN_TENANT, state.churn_pages[i]);
      env.expect_layout(CHURN_TENANT, hpn, "hot", 64, 6, 0);
      env.issue(env.new_txn(CHURN_TENANT, 1'b0, hpn, 0, LINES_PER_PAGE - 1));
    end
    for (int page = STEADY_FIRST_PAGE; page < STEADY_FIRST_PAGE + STEADY_PAGES; page++)
      env.expect_layout(STEADY_TENANT, env.page_of(STEADY_TENANT, page), "hot", 64, 6, 0);
    env.read_back(STEADY_TENANT, env.page_of(STEADY_TENANT, STEADY_FIRST_PAGE), STEADY_PAGES);
    env.wait_idle();
  endtask

  task automatic run_churn_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "held_updates_churn": test_held_updates_churn(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
