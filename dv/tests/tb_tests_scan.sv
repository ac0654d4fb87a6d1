// Top-level tests of the epoch scanner, the demotion stop window and churn under promotions
package tb_tests_scan_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_cold_pkg::*;

  // Churn with promotions and demotions

  localparam int CHURN_REGIONS = 4;
  localparam int CHURN_PAGES = 8;
  localparam int CHURN_EPOCH_CYCLES = 10000;
  localparam longint CHURN_WINDOW = 100000;

  // Tenant 0's partition runs from the last 8 pages of one region to the first 8 of the fourth,
  // so a clear region at either end costs only 8 lookups
  localparam longint unsigned CHURN_PART_BASE = 16'h1000 + 64 - CHURN_PAGES;
  localparam longint unsigned CHURN_PART_LIMIT = 16'h1000 + 64 * (CHURN_REGIONS - 1) + CHURN_PAGES;

  function automatic int churn_page(int region, int page);
    return region == 0 ? page : CHURN_PAGES + 64 * (region - 1) + page;
  endfunction

  // Tenant 0 reads the pages of one region per started epoch, so each region lies idle for a
  // whole epoch, is demoted at the next one and promoted again when its turn comes
  task automatic rotating_reader(tb_env env, ref int region, ref bit stop);
    while (!stop) begin
      int page = churn_page(region, int'(env.rng.range(0, CHURN_PAGES - 1)));
      env.issue(env.new_txn(0, 1'b0, env.page_of(0, page), 64 * int'(env.rng.range(0, 63)), 0));
    end
  endtask

  task automatic test_measure_churn_promote(tb_env env);
    real share[NUM_TENANTS];
    job_counts_t first;
    job_counts_t last;
    longint unsigned usage;
    longint unsigned promotions;
    longint unsigned demotions;
    bit [31:0] epochs_first;
    bit [31:0] epochs_last;
    bit [31:0] skipped_first;
    bit [31:0] skipped_last;
    longint unsigned background_first;
    longint unsigned background_last;
    int region = 0;
    bit stop = 1'b0;
    bit pass;

    env.watchdog_cycles = 60000;
    env.program_tenants(64, 16'h100);
    env.set_partition(0, CHURN_PART_BASE, CHURN_PART_LIMIT);
    env.init_block();
    env.enable_tenants('1);
    // One token more than a region holds, so no scan takes the last one and every pass starts
    // at the partition's start
    set_tokens(env, 0, CHURN_PAGES + 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);

    // Raw 4 KB pages for tenant 0, so each promotion takes a frame and each demotion frees one
    for (int r = 0; r < CHURN_REGIONS; r++)
      for (int i = 0; i < CHURN_PAGES; i++)
        env.issue(candidate_page(env, 0, env.page_of(0, churn_page(r, i)), CANDIDATE_PLAIN));
    for (int t = 1; t < NUM_TENANTS; t++)
      for (int i = 0; i < 32; i++)
        env.issue(candidate_page(env, t, env.page_of(t, i), CANDIDATE_TIGHT));
    env.wait_idle();
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
    env.set_quota(0, usage);
    $display("measure-churn-promote: tenant 0 QUOTA %0d B, all %0d pages HOT", usage,
             CHURN_REGIONS * CHURN_PAGES);

    // Three epochs to settle, then the window
    env.max_outstanding = 32;
    env.write_reg(REG_EPOCH_CYCLES, CHURN_EPOCH_CYCLES);
    env.dram.measure_from = tb_cycle + 3 * CHURN_EPOCH_CYCLES;
    env.dram.measure_to = env.dram.measure_from + CHURN_WINDOW;
    fork
      rotating_reader(env, region, stop);
      reader(env, 1, 0, 32, stop);
      reader(env, 2, 0, 32, stop);
      reader(env, 3, 0, 32, stop);
      begin
        bit started = 1'b0;
        bit [31:0] count;
        while (tb_cycle < env.dram.measure_to) begin
          env.read_reg(REG_EPOCH_COUNT, count);
          region = int'(count % CHURN_REGIONS);
          if (!started && tb_cycle >= env.dram.measure_from) begin
            started = 1'b1;
            background_first = env.dram.bg_beats;
            job_counts(env, 0, first);
            epochs_first = count;
            env.read_reg(REG_EPOCH_SKIPPED, skipped_first);
          end
          env.cycles(50);
        end
        background_last = env.dram.bg_beats;
        job_counts(env, 0, last);
        env.read_reg(REG_EPOCH_COUNT, epochs_last);
        env.read_reg(REG_EPOCH_SKIPPED, skipped_last);
        stop = 1'b1;
      end
    join
    env.write_reg(REG_EPOCH_CYCLES, 0);
    wait_quiet(env, "measure_churn_promote");

    promotions = last.promotions - first.promotions;
    demotions = last.demotions - first.demotions;
    pass = env.dram.beats_total > 0 && promotions > 0 && demotions > 0;
    if (!churn_shares(env, "measure-churn-promote", share)) pass = 1'b0;
    $display("measure-churn-promote: in the window tenant 0 had %0d promotions, %0d demotions, %0d promotions skipped, %0d demotions given up, %0d job errors",
             promotions, demotions, last.skipped - first.skipped, last.abandoned - first.abandoned,
             last.job_errors - first.job_errors);
    $display("measure-churn-promote: %0d epochs started and %0d skipped in the window, EPOCH_CYCLES %0d",
             epochs_last - epochs_first, skipped_last - skipped_first, CHURN_EPOCH_CYCLES);
    $display("measure-churn-promote: %0d background beats in the window, all of them tenant 0's jobs",
             background_last - background_first);
    $display(
        "measure-churn-promote: %0d beats in %0d cycles, target tenants 1 to 3 at least 23.75%%: %s",
        env.dram.beats_total, CHURN_WINDOW, pass ? "PASS" : "FAIL");
    if (promotions == 0 || demotions == 0)
      tb_error("measure-churn-promote: no promotion or no demotion in the window");
    if (!pass) tb_error("measure-churn-promote: a share of tenants 1 to 3 outside its band");
  endtask

  // Scanner helpers

  // Tenant 0 page at an offset of one of its regions (setup_cold puts its partition at 0x1000)
  function automatic int region_page(int region, int offset);
    return 64 * region + offset;
  endfunction

  function automatic longint unsigned entry_beat(tb_env env, longint unsigned hpn);
    return ((longint'(env.map_base) << 12) + 32 * hpn) >> 6;
  endfunction

  // Entry type in DRAM after a flush has written back the cached entries, then jobs resumed
  task automatic entry_types(tb_env env, longint unsigned hpn[$], output int kind[$]);
    env.flush_block();
    kind.delete();
    foreach (hpn[i]) begin
      bit [DATA_W-1:0] beat = env.dram.peek(entry_beat(env, hpn[i]));
      kind.push_back(int'(beat[256*int'(hpn[i]%2)+:2]));
    end
    env.resume_jobs();
  endtask

  function automatic string type_name(int kind);
    case (kind)
      0: return "ZERO";
      1: return "HOT";
      2: return "COLD";
      default: return "type 3";
    endcase
  endfunction

  task automatic expect_types(tb_env env, string what, longint unsigned hpn[$], int expected[$]);
    int kind[$];
    entry_types(env, hpn, kind);
    foreach (hpn[i])
      if (kind[i] != expected[i])
        tb_error($sformatf("%s: page %0h is %s, expected %s", what, hpn[i], type_name(kind[i]),
                           type_name(expected[i])));
  endtask

  // SCAN_BUSY clear within a limit; the cycles from the call to the clear come back
  task automatic wait_scan_within(tb_env env, longint limit, string what, output bit ok,
                                  output longint cycles);
    bit [31:0] status;
    longint start = tb_cycle;
    ok = 1'b0;
    env.cycles(2);
    while (tb_cycle - start < limit) begin
      env.read_reg(REG_STATUS, status);
      if (!status[ST_SCAN_BUSY]) begin
        ok = 1'b1;
        cycles = tb_cycle - start;
        return;
      end
    end
    cycles = tb_cycle - start;
    tb_error($sformatf("%s: STATUS.SCAN_BUSY still set after %0d cycles", what, limit));
  endtask

  task automatic scan_busy(tb_env env, output bit busy);
    bit [31:0] status;
    env.read_reg(REG_STATUS, status);
    busy = status[ST_SCAN_BUSY];
  endtask

  // One epoch from idle, which clears the access bits that the set-up writes made
  task automatic clearing_epoch(tb_env env, string what, output bit ok);
    env.wait_idle();
    epoch(env);
    wait_scan(env, {what, ", clearing epoch"}, ok);
  endtask

  task automatic one_epoch(tb_env env, string what, output bit ok);
    epoch(env);
    wait_scan(env, what, ok);
    if (ok) wait_quiet(env, what);
  endtask

  // Migration writes issued, then none for a while, so every chunk write of a job is in
  task automatic wait_migr_writes_settled(tb_env env, int quiet, output bit seen);
    longint start = tb_cycle;
    longint last_change = tb_cycle;
    longint unsigned issued = env.dram.bg_bursts[1][CLASS_MIGR];
    seen = 1'b0;
    while (tb_cycle - start < cold_wait_cycles) begin
      env.cycles(1);
      if (env.dram.bg_bursts[1][CLASS_MIGR] != issued) begin
        issued = env.dram.bg_bursts[1][CLASS_MIGR];
        last_change = tb_cycle;
      end
      if (env.dram.held_migr_b() > 0 && tb_cycle - last_change >= quiet) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  // Writes of candidate pages for tenant 0, then idle
  task automatic hot_pages(tb_env env, longint unsigned hpn[$],
                           candidate_e kind = CANDIDATE_PLAIN);
    foreach (hpn[i]) env.issue(candidate_page(env, 0, hpn[i], kind));
    env.wait_idle();
  endtask

  function automatic void expect_all(tb_env env, longint unsigned hpn[$], string kind);
    foreach (hpn[i])
      if (kind == "hot") env.expect_layout(0, hpn[i], "hot", -1, -1, -1);
      else env.expect_layout(0, hpn[i], kind);
  endfunction

  // A page turning HOT in a region while the scan is in it

  // Page A of region 1 is HOT. A whole-page write to ZERO page B of the region starts a rewrite,
  // whose chunk write is held at the DRAM until the scanner's first lookup in region 1 is seen,
  // so the rewrite commits HOT while the scan is in the region. B must then be looked up by
  // this scan or by the next one, which demotes it.
  task automatic test_scan_hot_during_scan(tb_env env);
    longint unsigned page_a;
    longint unsigned page_b;
    longint unsigned first_entry;
    longint unsigned last_entry;
    longint released_at = -1;
    int lookups_before = 0;
    int lookups_after = 0;
    bit ok;
    bit seen;
    axi_txn first_write;
    setup_cold(env, 4);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    page_a = env.page_of(0, region_page(1, 0));
    page_b = env.page_of(0, region_page(1, 63));
    first_entry = entry_beat(env, env.page_of(0, region_page(1, 0)));
    last_entry = entry_beat(env, env.page_of(0, region_page(1, 63)));
    hot_pages(env, '{page_a});

    // B's rewrite waits for its chunk B across the clearing epoch
    env.dram.hold_migr_b = 1'b1;
    first_write = candidate_page(env, 0, page_b, CANDIDATE_PLAIN);
    env.issue(first_write);
    wait_migr_writes_settled(env, 200, seen);
    if (!seen) begin
      tb_error("scan_hot_during_scan: the first write to the ZERO page wrote no chunk");
      return;
    end
    epoch(env);
    wait_scan(env, "scan_hot_during_scan, clearing epoch", ok);
    if (!ok) return;

    env.dram.log_ar = 1'b1;
    env.dram.ar_log.delete();
    epoch(env);
    begin
      longint start = tb_cycle;
      while (released_at < 0 && tb_cycle - start < cold_wait_cycles) begin
        env.cycles(1);
        while (env.dram.ar_log.size() > 0) begin
          tb_dram_burst burst = env.dram.ar_log.pop_front();
          longint unsigned beat = longint'(burst.addr) >> 6;
          if (burst.background() && burst.user[4:3] == CLASS_META && beat >= first_entry &&
              beat <= last_entry)
            lookups_before++;
        end
        if (lookups_before > 0) begin
          env.dram.hold_migr_b = 1'b0;
          env.dram.release_migr_b();
          released_at = tb_cycle;
        end
      end
    end
    if (released_at >= 0) cover_hit("page turned HOT while the scan is in its region");
    if (released_at < 0) begin
      tb_error("scan_hot_during_scan: no scanner lookup in region 1 reached the DRAM");
      env.dram.hold_migr_b = 1'b0;
      env.dram.release_migr_b();
    end
    wait_scan(env, "scan_hot_during_scan, second epoch", ok);
    foreach (env.dram.ar_log[i]) begin
      longint unsigned beat = longint'(env.dram.ar_log[i].addr) >> 6;
      if (env.dram.ar_log[i].background() && env.dram.ar_log[i].user[4:3] == CLASS_META &&
          beat >= first_entry && beat <= last_entry && env.dram.ar_log[i].t_accept > released_at)
        lookups_after++;
    end
    env.dram.log_ar = 1'b0;
    env.dram.ar_log.delete();
    env.wait_idle();
    wait_quiet(env, "scan_hot_during_scan");
    $display("scan_hot_during_scan: chunk B released at %0d after a region 1 lookup, %0d region 1 metadata reads after it",
             released_at, lookups_after);

    // The next epoch sees region 1 clear again, unless the write's mark fell in this scan
    for (int round = 3; round <= 4; round++) begin
      int lookups = 0;
      job_counts_t counts;
      env.dram.log_ar = 1'b1;
      one_epoch(env, $sformatf("scan_hot_during_scan, epoch %0d", round), ok);
      foreach (env.dram.ar_log[i]) begin
        longint unsigned beat = longint'(env.dram.ar_log[i].addr) >> 6;
        if (env.dram.ar_log[i].background() && env.dram.ar_log[i].user[4:3] == CLASS_META &&
            beat >= first_entry && beat <= last_entry)
          lookups++;
      end
      env.dram.log_ar = 1'b0;
      env.dram.ar_log.delete();
      job_counts(env, 0, counts);
      $display("scan_hot_during_scan: epoch %0d: %0d region 1 metadata reads, %0d demoted and %0d given up so far",
               round, lookups, counts.demotions, counts.abandoned);
    end
    expect_count(env, 0, CNT_DEMOTIONS, 2, "scan_hot_during_scan, A and B demoted");
    expect_types(env, "scan_hot_during_scan", '{page_a, page_b}, '{2, 2});
    env.read_back(0, page_b, 1);
    env.wait_idle();
  endtask

  // Marks on every cycle during a scan

  // Region 1 holds two HOT pages, and a ZERO page of it is read back to back from before the
  // epoch until its scan ends. Zero reads need no DRAM access, so port 0 takes one about every
  // second cycle. Region 2's two HOT pages are idle. Only region 2 may be demoted in this epoch,
  // nothing in the next (the marks met the clear), and region 1 in the one after.
  task automatic test_scan_marks_every_cycle(tb_env env);
    longint unsigned busy_pages[$];
    longint unsigned idle_pages[$];
    bit ok;
    setup_cold(env, 3);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 2; i++) begin
      busy_pages.push_back(env.page_of(0, region_page(1, i)));
      idle_pages.push_back(env.page_of(0, region_page(2, i)));
    end
    hot_pages(env, busy_pages);
    hot_pages(env, idle_pages);
    env.max_outstanding = 32;
    clearing_epoch(env, "scan_marks_every_cycle", ok);
    if (!ok) return;

    reads_through_scan(env, env.page_of(0, region_page(1, 10)), "scan_marks_every_cycle, marked epoch",
                       ok);
    env.wait_idle();
    wait_quiet(env, "scan_marks_every_cycle");
    expect_count(env, 0, CNT_DEMOTIONS, 2, "scan_marks_every_cycle, region 2 only");
    one_epoch(env, "scan_marks_every_cycle, epoch after the marks", ok);
    expect_count(env, 0, CNT_DEMOTIONS, 2, "scan_marks_every_cycle, marks kept through the clear");
    one_epoch(env, "scan_marks_every_cycle, idle epoch", ok);
    expect_count(env, 0, CNT_DEMOTIONS, 4, "scan_marks_every_cycle, region 1 at last");
    expect_all(env, busy_pages, "cold");
    expect_all(env, idle_pages, "cold");
  endtask

  // Tokens running out in mid-region

  // Six HOT pages in region 1 and two tokens per epoch. Each epoch must demote the next two in
  // ascending HPN order, since the region keeps its hot bit while HOT pages are left, and the
  // fourth epoch finds nothing. DRAM reads take 64 to 264 cycles, so lookup answers come back
  // out of order.
  task automatic test_scan_tokens_mid_region(tb_env env);
    int offsets[6] = '{3, 9, 17, 30, 41, 60};
    longint unsigned pages[$];
    int expected[$];
    int tokens;
    bit ok;
    env.dram.extra_latency = 200;
    setup_cold(env, 2);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    foreach (offsets[i]) pages.push_back(env.page_of(0, region_page(1, offsets[i])));
    hot_pages(env, pages);
    set_tokens(env, 0, 2);
    clearing_epoch(env, "scan_tokens_mid_region", ok);
    if (!ok) return;
    for (int round = 1; round <= 4; round++) begin
      string what = $sformatf("scan_tokens_mid_region, epoch %0d", round);
      one_epoch(env, what, ok);
      if (!ok) return;
      tokens_left(env, 0, tokens);
      if (tokens != (round <= 3 ? 0 : 2))
        tb_error($sformatf("%s: TOKENS_LEFT %0d, expected %0d", what, tokens, round <= 3 ? 0 : 2));
      expect_count(env, 0, CNT_DEMOTIONS, 2 * (round <= 3 ? round : 3), what);
      expected.delete();
      foreach (pages[i]) expected.push_back(i < 2 * round ? 2 : 1);
      expect_types(env, what, pages, expected);
    end
    expect_all(env, pages, "cold");
  endtask

  // Resume points

  // Region 1 holds a random page at offset 3, whose demotion gives up for size, and demotable
  // pages at 9 and 17, with one token per epoch. Each pass must start after the page that took
  // the last token, so the random page cannot keep the others from their demotion.
  task automatic test_scan_resume_point(tb_env env);
    longint unsigned stuck;
    longint unsigned pages[$];
    int abandoned[4] = '{1, 1, 1, 2};
    int demoted[4] = '{0, 1, 2, 2};
    bit ok;
    setup_cold(env, 2);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    stuck = env.page_of(0, region_page(1, 3));
    pages = '{env.page_of(0, region_page(1, 9)), env.page_of(0, region_page(1, 17))};
    env.issue(random_line_write(env, 0, stuck, 0, 64));
    hot_pages(env, pages);
    set_tokens(env, 0, 1);
    clearing_epoch(env, "scan_resume_point", ok);
    if (!ok) return;
    for (int round = 0; round < 4; round++) begin
      string what = $sformatf("scan_resume_point, epoch %0d", round + 1);
      one_epoch(env, what, ok);
      if (!ok) return;
      expect_count(env, 0, CNT_DEMO_ABANDONED, abandoned[round], what);
      expect_count(env, 0, CNT_DEMOTIONS, demoted[round], what);
    end
    expect_types(env, "scan_resume_point", '{stuck, pages[0], pages[1]}, '{1, 2, 2});
    env.expect_layout(0, stuck, "hot", -1, -1, -1);
    expect_all(env, pages, "cold");
  endtask

  // Abandoned and failed demotions leave the region a candidate

  // Region 1 holds HOT pages P0 and P1 and both are queued. P0's demotion is stopped by a write
  // accepted while its chunk writes wait for their B. The write's mark makes the next epoch
  // skip the region, and the one after must demote P0, because its give-up set the hot bit again.
  task automatic test_scan_abandoned_candidate(tb_env env);
    longint unsigned pages[$];
    job_counts_t earlier;
    job_counts_t later;
    axi_txn write;
    bit ok;
    bit seen;
    setup_cold(env, 2);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    pages = '{env.page_of(0, region_page(1, 0)), env.page_of(0, region_page(1, 5))};
    hot_pages(env, pages);
    clearing_epoch(env, "scan_abandoned_candidate", ok);
    if (!ok) return;

    job_counts(env, 0, earlier);
    env.dram.hold_migr_b = 1'b1;
    epoch(env);
    wait_migr_writes_settled(env, 300, seen);
    if (!seen) begin
      tb_error("scan_abandoned_candidate: P0's demotion wrote no chunk");
      env.dram.hold_migr_b = 1'b0;
      env.dram.release_migr_b();
      return;
    end
    write = random_line_write(env, 0, pages[0], 12);
    env.issue(write);
    while (!write.accepted) env.cycles(1);
    env.cycles(4);
    env.dram.hold_migr_b = 1'b0;
    env.dram.release_migr_b();
    wait_scan(env, "scan_abandoned_candidate, demoting epoch", ok);
    env.wait_idle();
    wait_quiet(env, "scan_abandoned_candidate");
    job_counts(env, 0, later);
    $display("scan_abandoned_candidate: %0d demoted, %0d gave up, %0d promoted",
             later.demotions - earlier.demotions, later.abandoned - earlier.abandoned,
             later.promotions - earlier.promotions);
    if (later.abandoned - earlier.abandoned != 1 || later.demotions - earlier.demotions != 1)
      tb_error("scan_abandoned_candidate: expected P0 to give up and P1 to be demoted");
    expect_types(env, "scan_abandoned_candidate, after the give-up", pages, '{1, 2});

    one_epoch(env, "scan_abandoned_candidate, marked epoch", ok);
    expect_count(env, 0, CNT_DEMOTIONS, later.demotions, "scan_abandoned_candidate, region marked");
    one_epoch(env, "scan_abandoned_candidate, idle epoch", ok);
    expect_count(env, 0, CNT_DEMOTIONS, later.demotions + 1,
                 "scan_abandoned_candidate, P0 demoted at last");
    expect_all(env, pages, "cold");
  endtask

  // P0's demotion draws an error response on its first chunk read and fails. No request marks
  // the region, so the very next epoch must demote P0.
  task automatic test_scan_failed_candidate(tb_env env);
    longint unsigned pages[$];
    job_counts_t earlier;
    job_counts_t later;
    bit [31:0] status;
    bit ok;
    env.model.errors_expected = 1'b1;
    setup_cold(env, 2);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    pages = '{env.page_of(0, region_page(1, 0)), env.page_of(0, region_page(1, 5))};
    hot_pages(env, pages);
    clearing_epoch(env, "scan_failed_candidate", ok);
    if (!ok) return;

    job_counts(env, 0, earlier);
    env.dram.bg_error_write = 1'b0;
    env.dram.bg_error_skip = 0;
    env.dram.bg_error_class = int'(CLASS_MIGR);
    one_epoch(env, "scan_failed_candidate, failing epoch", ok);
    env.dram.bg_error_class = -1;
    job_counts(env, 0, later);
    env.read_reg(REG_STATUS, status);
    $display("scan_failed_candidate: %0d demoted, %0d job errors, STATUS %08h",
             later.demotions - earlier.demotions, later.job_errors - earlier.job_errors, status);
    if (later.job_errors - earlier.job_errors != 1 || !status[ST_MIG_ERR])
      tb_error("scan_failed_candidate: the error response did not fail one demotion");
    if (later.demotions - earlier.demotions != 1)
      tb_error($sformatf("scan_failed_candidate: %0d demotions in the failing epoch, expected 1",
                         later.demotions - earlier.demotions));
    expect_types(env, "scan_failed_candidate, after the failure", pages, '{1, 2});

    one_epoch(env, "scan_failed_candidate, next epoch", ok);
    expect_count(env, 0, CNT_DEMOTIONS, later.demotions + 1,
                 "scan_failed_candidate, P0 demoted in the next epoch");
    expect_all(env, pages, "cold");
  endtask

  // FLUSH, INIT, RESTORE and reset during a scan

  // One HOT page in each of 16 regions, all demoted by one scan, which is long because the
  // demotion queue holds four. The 17th token is never taken, so the resume point stays at the
  // partition's start.
  task automatic sixteen_candidates(tb_env env, string what, output longint unsigned pages[$],
                                    output bit ok);
    setup_cold(env, 16);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    set_tokens(env, 0, 17);
    pages.delete();
    for (int r = 0; r < 16; r++) pages.push_back(env.page_of(0, region_page(r, r)));
    hot_pages(env, pages);
    clearing_epoch(env, what, ok);
  endtask

  // FLUSH stops the scan before its next lookup and RESUME lets it go on with the same
  // candidates, so all 16 pages are demoted. Nothing is demoted while the jobs are paused. The
  // mid-scan image is checked for structure only, so the final types are read from DRAM rather
  // than set as layout expectations, which would apply to it too.
  task automatic test_scan_flush_resume(tb_env env);
    longint unsigned pages[$];
    int expected[$];
    longint unsigned paused;
    longint unsigned later;
    bit busy;
    bit ok;
    bit seen;
    sixteen_candidates(env, "scan_flush_resume", pages, ok);
    if (!ok) return;
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) begin
      tb_error("scan_flush_resume: no demotion started");
      return;
    end
    env.flush_block();
    env.dram.dump({env.out_dir, "/dram_flush0.img"});
    scan_busy(env, busy);
    env.read_counter(0, CNT_DEMOTIONS, paused);
    env.cycles(3000);
    env.read_counter(0, CNT_DEMOTIONS, later);
    $display("scan_flush_resume: FLUSH done with SCAN_BUSY %0d and %0d demotions", busy, paused);
    if (later != paused)
      tb_error($sformatf("scan_flush_resume: DEMOTIONS went from %0d to %0d with the jobs paused",
                         paused, later));
    if (!busy && paused < 16)
      tb_error($sformatf("scan_flush_resume: SCAN_BUSY clear after FLUSH with %0d of 16 demoted",
                         paused));
    env.resume_jobs();
    wait_scan(env, "scan_flush_resume, after RESUME", ok);
    wait_count(env, 0, CNT_DEMOTIONS, 16, "scan_flush_resume", ok);
    wait_quiet(env, "scan_flush_resume");
    expect_count(env, 0, CNT_DEMOTIONS, 16, "scan_flush_resume, every candidate once");
    expected.delete();
    foreach (pages[i]) expected.push_back(2);
    expect_types(env, "scan_flush_resume", pages, expected);
  endtask

  // After RESTORE every hot bit is set, so the second epoch's scan looks up every page of the
  // 16 regions. RESTORE and then INIT are written while such a scan runs.
  task automatic restore_scan(tb_env env, string what, output bit ok);
    epoch(env);
    wait_scan(env, {what, ", first epoch after RESTORE"}, ok);
    if (!ok) return;
    epoch(env);
    env.cycles(300);
  endtask

  task automatic restore_now(tb_env env, string what);
    bit [31:0] status;
    env.model.ready = 1'b0;
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, {what, ", RESTORE"});
    env.read_reg(REG_STATUS, status);
    if (!status[ST_READY])
      tb_error($sformatf("%s: RESTORE left READY clear (%08h)", what, status));
    env.model.ready = 1'b1;
  endtask

  task automatic test_scan_init_restore(tb_env env);
    longint unsigned pages[$];
    longint unsigned fresh;
    bit busy;
    bit ok;
    setup_cold(env, 16);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    pages = '{env.page_of(0, region_page(15, 0)), env.page_of(0, region_page(15, 1))};
    hot_pages(env, pages);
    env.flush_block();
    env.resume_jobs();

    // Reset, then RESTORE of the flushed image
    env.reset_block(10);
    env.program_tenants(64, 16'h100);
    env.set_partition(0, 16'h1000, 16'h1000 + 64 * 16);
    restore_now(env, "scan_init_restore");
    env.enable_tenants('1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);

    // RESTORE while the scan of every region runs
    restore_scan(env, "scan_init_restore", ok);
    if (!ok) return;
    scan_busy(env, busy);
    if (!busy) tb_error("scan_init_restore: the scan after RESTORE ended within 300 cycles");
    restore_now(env, "scan_init_restore, during a scan");
    wait_scan(env, "scan_init_restore, scan with RESTORE", ok);
    wait_quiet(env, "scan_init_restore");
    one_epoch(env, "scan_init_restore, first epoch after the second RESTORE", ok);
    one_epoch(env, "scan_init_restore, second epoch after the second RESTORE", ok);
    expect_count(env, 0, CNT_DEMOTIONS, 2, "scan_init_restore, both pages once");
    expect_types(env, "scan_init_restore, after RESTORE", pages, '{2, 2});

    // INIT while the scan of every region runs, then every page is zero and the scanner works
    env.flush_block();
    restore_now(env, "scan_init_restore, before INIT");
    env.resume_jobs();
    restore_scan(env, "scan_init_restore, INIT", ok);
    if (!ok) return;
    scan_busy(env, busy);
    if (!busy) tb_error("scan_init_restore: the scan before INIT ended within 300 cycles");
    env.init_block();
    wait_scan(env, "scan_init_restore, scan with INIT", ok);
    wait_quiet(env, "scan_init_restore, after INIT");
    env.read_back(0, pages[0], 2);
    env.wait_idle();
    fresh = env.page_of(0, region_page(3, 7));
    hot_pages(env, '{fresh});
    one_epoch(env, "scan_init_restore, first epoch after INIT", ok);
    one_epoch(env, "scan_init_restore, second epoch after INIT", ok);
    expect_count(env, 0, CNT_DEMOTIONS, 3, "scan_init_restore, a new page demoted after INIT");
    expect_all(env, pages, "zero");
    env.expect_layout(0, fresh, "cold");
  endtask

  // Reset while the scan is queuing demotions, with requests valid in the first cycle after it.
  // After INIT a new page is demoted by the second epoch.
  task automatic test_scan_reset(tb_env env);
    longint unsigned pages[$];
    longint unsigned fresh;
    bit busy;
    bit ok;
    bit seen;
    sixteen_candidates(env, "scan_reset", pages, ok);
    if (!ok) return;
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    scan_busy(env, busy);
    if (!seen || !busy) tb_error("scan_reset: no scan with a demotion running");
    reset_now(env, "in mid-scan");

    setup_cold(env, 16);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    fresh = env.page_of(0, region_page(9, 2));
    hot_pages(env, '{fresh});
    clearing_epoch(env, "scan_reset, after INIT", ok);
    if (!ok) return;
    one_epoch(env, "scan_reset, second epoch after INIT", ok);
    expect_count(env, 0, CNT_DEMOTIONS, 1, "scan_reset, one page after the reset");
    env.expect_layout(0, fresh, "cold");
  endtask

  // An epoch ending mid-scan

  // The epoch timer expires every 2,000 cycles while the scan of 16 candidates runs. Each such
  // epoch is skipped and counted, the tokens are not refilled, and the running scan still
  // demotes exactly its 16 pages.
  task automatic test_scan_epoch_mid_scan(tb_env env);
    longint unsigned pages[$];
    bit [31:0] count_before;
    bit [31:0] skipped_before;
    bit [31:0] count;
    bit [31:0] skipped;
    longint scan_cycles;
    int tokens;
    bit ok;
    sixteen_candidates(env, "scan_epoch_mid_scan", pages, ok);
    if (!ok) return;
    env.read_reg(REG_EPOCH_COUNT, count_before);
    env.read_reg(REG_EPOCH_SKIPPED, skipped_before);
    epoch(env);
    env.write_reg(REG_EPOCH_CYCLES, 2000);
    wait_scan_within(env, cold_wait_cycles, "scan_epoch_mid_scan", ok, scan_cycles);
    env.write_reg(REG_EPOCH_CYCLES, 0);
    if (!ok) return;
    env.read_reg(REG_EPOCH_COUNT, count);
    env.read_reg(REG_EPOCH_SKIPPED, skipped);
    tokens_left(env, 0, tokens);
    $display("scan_epoch_mid_scan: scan of %0d cycles, EPOCH_COUNT +%0d, EPOCH_SKIPPED +%0d, TOKENS_LEFT %0d",
             scan_cycles, count - count_before, skipped - skipped_before, tokens);
    if (count - count_before == 1) begin
      if (skipped - skipped_before < scan_cycles / 2000 - 1 ||
          skipped - skipped_before > scan_cycles / 2000 + 1)
        tb_error($sformatf("scan_epoch_mid_scan: %0d epochs skipped in a scan of %0d cycles",
                           skipped - skipped_before, scan_cycles));
      if (tokens != 1)
        tb_error($sformatf("scan_epoch_mid_scan: TOKENS_LEFT %0d, expected 1 (refilled?)",
                           tokens));
      if (skipped != skipped_before) cover_hit("epoch skipped while a scan runs");
    end else begin
      tb_error($sformatf("scan_epoch_mid_scan: EPOCH_COUNT rose by %0d, expected 1",
                         count - count_before));
    end
    wait_count(env, 0, CNT_DEMOTIONS, 16, "scan_epoch_mid_scan", ok);
    wait_quiet(env, "scan_epoch_mid_scan");
    expect_count(env, 0, CNT_DEMOTIONS, 16, "scan_epoch_mid_scan, each candidate once");
    expect_all(env, pages, "cold");
  endtask

  // The demotion's stop window

  localparam int CLOSE_ROUNDS = 4;
  localparam string CLOSE_NAME[CLOSE_ROUNDS] = '{
      "write in the cycle of the last chunk B",
      "write in the cycle after the last chunk B",
      "read in the cycle of the last chunk B",
      "read in the cycle after the last chunk B"
  };

  // Every chunk B of the demotion is held. All but the last are then answered, and the last is
  // answered in the cycle chosen for the request's handshake or one cycle before it. A request
  // in the window stops the demotion and runs on the HOT page. One after it parks and is served
  // by the promotion.
  task automatic test_demote_window_close(tb_env env);
    for (int round = 0; round < CLOSE_ROUNDS; round++) begin
      longint unsigned hpn;
      longint unsigned writes;
      bit in_window = round % 2 == 0;
      job_counts_t earlier;
      job_counts_t later;
      axi_txn request;
      bit ok;
      bit seen;
      bit ended;
      int held;
      string what = $sformatf("demote_window_close, %s", CLOSE_NAME[round]);

      // A fresh INIT per round, so no earlier page and no resume point competes for the token
      setup_cold(env, 1);
      for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
      hpn = env.page_of(0, 0);
      hot_pages(env, '{hpn});
      job_counts(env, 0, earlier);
      env.dram.hold_migr_b = 1'b1;
      one_demotion_epochs(env, what, ok);
      if (!ok) return;
      wait_migr_writes_settled(env, 400, seen);
      if (!seen) begin
        tb_error({what, ": the demotion wrote no chunk"});
        env.dram.hold_migr_b = 1'b0;
        env.dram.release_migr_b();
        return;
      end
      env.dram.release_migr_b(1);
      env.cycles(200);
      if (env.dram.held_migr_b() != 1)
        tb_error($sformatf("%s: %0d chunk writes still held, expected 1", what,
                           env.dram.held_migr_b()));
      writes = env.dram.bg_bursts[1][CLASS_MIGR];
      env.dram.held_b_at = -1;

      // Request aimed at the held B
      request = round < 2 ? random_line_write(env, 0, hpn, 21) :
          env.new_txn(0, 1'b0, hpn, 64 * 21, 0);
      env.dram.release_migr_b();
      if (!in_window) env.cycles(1);
      env.master[0].push(request);

      // The hold stays on until the demotion ends, so a chunk write after the B aimed at stays
      // held and is caught. The promotion that may follow writes only after that end.
      ended = 1'b0;
      begin
        longint start = tb_cycle;
        while (!ended && tb_cycle - start < cold_wait_cycles) begin
          job_counts(env, 0, later);
          ended = later.demotions != earlier.demotions || later.abandoned != earlier.abandoned;
          if (!ended && env.dram.held_migr_b() > 0) break;
        end
      end
      held = env.dram.held_migr_b();
      env.dram.hold_migr_b = 1'b0;
      env.dram.release_migr_b();
      wait_quiet(env, what);
      job_counts(env, 0, later);
      $display("%s: B at %0d, handshake at %0d: %0d demoted, %0d gave up, %0d promoted, %s",
               what, env.dram.held_b_at, request.t_accept, later.demotions - earlier.demotions,
               later.abandoned - earlier.abandoned, later.promotions - earlier.promotions,
               request.resp_seen == RESP_OKAY ? "OKAY" : "SLVERR");
      if (!ended) begin
        tb_error($sformatf("%s: the demotion did not end, with %0d chunk writes held after the B aimed at",
                           what, held));
      end else if (env.dram.held_b_writes != writes) begin
        tb_error($sformatf("%s: %0d migration writes issued between the settle and the B aimed at",
                           what, env.dram.held_b_writes - writes));
      end else if (request.t_accept != env.dram.held_b_at + (in_window ? 0 : 1)) begin
        tb_error($sformatf("%s: handshake %0d cycles after the last chunk B, not the cycle aimed at",
                           what, request.t_accept - env.dram.held_b_at));
      end else if (in_window) begin
        cover_hit("request in the cycle of a demotion's last chunk B");
        if (later.abandoned - earlier.abandoned != 1 || later.demotions != earlier.demotions ||
            later.promotions != earlier.promotions)
          tb_error({what, ": the demotion was not stopped, or a promotion followed"});
      end else begin
        cover_hit("request in the cycle after a demotion's last chunk B");
        if (later.demotions - earlier.demotions != 1 || later.abandoned != earlier.abandoned ||
            later.promotions - earlier.promotions != 1)
          tb_error({what, ": the demotion did not commit with the request served by a promotion"});
      end
      env.read_back(0, hpn, 1);
      env.wait_idle();
      if (round == CLOSE_ROUNDS - 1) env.expect_layout(0, hpn, "hot", -1, -1, -1);
    end
  endtask

  // The opening edge: the page's entry is not cached, so the scanner reads it from DRAM, and the
  // request is presented at that read. Its access cannot finish before the grant: a write whose
  // W data waits until the demotion's first chunk read must stop the demotion. A read may fall
  // on either side, with its data right.
  task automatic evict_entries(tb_env env);
    for (int i = 0; i < 2048; i++)
      env.issue(env.new_txn(1, 1'b0, env.page_of(1, i), 64 * (i % 64), 0));
    env.wait_idle();
  endtask

  task automatic test_demote_window_open(tb_env env);
    env.max_outstanding = 32;
    for (int round = 0; round < 2; round++) begin
      longint unsigned hpn;
      longint unsigned beat;
      bit write = round == 0;
      string what = $sformatf("demote_window_open, %s at the lookup", write ? "write" : "read");
      job_counts_t earlier;
      job_counts_t later;
      axi_txn request;
      longint lookup_at = -1;
      longint chunk_read_at = -1;
      bit ok;
      env.program_tenants(64, 16'h100);
      env.set_partition(0, 16'h1000, 16'h1000 + 64);
      env.set_partition(1, 16'h4000, 16'h4000 + 2048);
      env.init_block();
      env.enable_tenants('1);
      for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
      hpn = env.page_of(0, 0);
      beat = entry_beat(env, hpn);
      hot_pages(env, '{hpn});
      set_tokens(env, 0, 0);
      clearing_epoch(env, what, ok);
      if (!ok) return;
      evict_entries(env);
      job_counts(env, 0, earlier);
      set_tokens(env, 0, 1);
      request = write ? random_line_write(env, 0, hpn, 33) : env.new_txn(0, 1'b0, hpn, 64 * 33, 0);
      request.w_withhold = write;
      env.dram.log_ar = 1'b1;
      env.dram.ar_log.delete();
      epoch(env);
      begin
        longint start = tb_cycle;
        // W waits for the first chunk read, or 2,000 cycles if the demotion gives up before it
        while (chunk_read_at < 0 && tb_cycle - start < cold_wait_cycles &&
               (lookup_at < 0 || tb_cycle - lookup_at < 2000)) begin
          env.cycles(1);
          while (env.dram.ar_log.size() > 0) begin
            tb_dram_burst burst = env.dram.ar_log.pop_front();
            if (!burst.background()) continue;
            if (lookup_at < 0 && burst.user[4:3] == CLASS_META && longint'(burst.addr) >> 6 == beat)
            begin
              lookup_at = tb_cycle;
              env.master[0].push(request);
              cover_hit("request at the scanner's read of an uncached entry");
            end else if (lookup_at >= 0 && burst.user[4:3] == CLASS_MIGR) begin
              chunk_read_at = tb_cycle;
            end
          end
        end
      end
      env.dram.log_ar = 1'b0;
      env.dram.ar_log.delete();
      request.w_withhold = 1'b0;
      if (lookup_at < 0) begin
        tb_error({what, ": no scanner read of the entry reached the DRAM, so the entry was cached"});
        return;
      end
      wait_scan(env, what, ok);
      env.wait_idle();
      wait_quiet(env, what);
      job_counts(env, 0, later);
      $display("%s: entry read at %0d, handshake at %0d, first chunk read at %0d: %0d demoted, %0d gave up, %0d promoted",
               what, lookup_at, request.t_accept, chunk_read_at,
               later.demotions - earlier.demotions,
               later.abandoned - earlier.abandoned, later.promotions - earlier.promotions);
      if (later.demotions - earlier.demotions + later.abandoned - earlier.abandoned != 1)
        tb_error({what, ": expected exactly one demotion to end"});
      if (write && (later.abandoned - earlier.abandoned != 1 ||
                    later.promotions != earlier.promotions))
        tb_error({what, ": a write outstanding at the grant did not stop the demotion"});
      if (!write && later.promotions != earlier.promotions)
        tb_error({what, ": a promotion followed, so the read was taken as after the window"});
      env.read_back(0, hpn, 1);
      env.wait_idle();
      wait_quiet(env, what);
    end
    env.expect_layout(0, env.page_of(0, 0), "hot", -1, -1, -1);
  endtask

  // Scan time with four 16 GiB partitions

  localparam int SCAN_TENANT_PAGES_LOG = 22;
  localparam int SCAN_HOT_REGIONS = 64;
  localparam int SCAN_WORDS = 4096;
  localparam int SCAN_WRITE_LINE = 9;
  localparam longint SCAN_LIMIT = 1000000;
  localparam longint SCAN_CLEAR_LIMIT = 100000;

  function automatic longint unsigned scan_part_base(int t);
    return longint'(t) << SCAN_TENANT_PAGES_LOG;
  endfunction

  // Candidate k of a tenant: region k * 1024 + k, so the regions spread over the partition and
  // their pages over the cache's index bits. Every tenant gets one token more than it has
  // candidates, so its last token is never taken and every pass starts at the partition's start.
  function automatic longint unsigned scan_hot_page(int t, int k);
    return scan_part_base(t) + 64 * (1024 * k + k) + (5 * k) % 64;
  endfunction

  // One nonzero line, then zeros over it: a HOT page with slot size 0 and every zero bit set,
  // whose demotion reads and writes no chunk and so is the shortest there is
  task automatic scan_page(tb_env env, int t, longint unsigned hpn);
    axi_txn nonzero = env.new_txn(t, 1'b1, hpn, 64 * SCAN_WRITE_LINE, 0);
    axi_txn zeros = env.new_txn(t, 1'b1, hpn, 64 * SCAN_WRITE_LINE, 0);
    nonzero.wdata[0] = repeat_word(env.rng.next());
    zeros.wdata[0] = '0;
    env.issue(nonzero);
    env.issue(zeros);
  endtask

  task automatic build_scan_pages(tb_env env, int regions);
    for (int k = 0; k < regions; k++)
      for (int t = 0; t < NUM_TENANTS; t++) scan_page(env, t, scan_hot_page(t, k));
    env.wait_idle();
    wait_quiet(env, "measure_scan, pages");
  endtask

  task automatic demotions_total(tb_env env, output longint unsigned total);
    longint unsigned value;
    total = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.read_counter(t, CNT_DEMOTIONS, value);
      total += value;
    end
  endtask

  // Time per demotion of the pages the measurement uses, from eight queued at once in one region
  // of tenant 0 whose entries are all cached, so that lookups never pace them
  localparam int CALIBRATION_REGION = 30000;
  localparam int CALIBRATION_PAGES = 8;

  task automatic demotion_cycles(tb_env env, output real per_demotion, output bit ok);
    longint unsigned first = scan_part_base(0) + 64 * CALIBRATION_REGION;
    longint unsigned base;
    longint unsigned total;
    longint start;
    longint first_done = -1;
    longint last_done = -1;
    for (int i = 0; i < CALIBRATION_PAGES; i++) scan_page(env, 0, first + i);
    env.wait_idle();
    wait_quiet(env, "measure_scan, calibration pages");
    for (int i = 0; i < 64; i++) env.issue(env.new_txn(0, 1'b0, first + i, 0, 0));
    clearing_epoch(env, "measure_scan, calibration", ok);
    if (!ok) return;
    set_tokens(env, 0, CALIBRATION_PAGES + 1);
    env.read_counter(0, CNT_DEMOTIONS, base);
    epoch(env);
    start = tb_cycle;
    while (last_done < 0 && tb_cycle - start < cold_wait_cycles) begin
      env.read_counter(0, CNT_DEMOTIONS, total);
      if (first_done < 0 && total >= base + 1) first_done = tb_cycle;
      if (total >= base + CALIBRATION_PAGES) last_done = tb_cycle;
    end
    ok = last_done >= 0;
    if (!ok) begin
      job_counts_t counts;
      bit [31:0] status;
      job_counts(env, 0, counts);
      env.read_reg(REG_STATUS, status);
      tb_error($sformatf("measure_scan, calibration: %0d of %0d demotions after %0d cycles (DEMO_ABANDONED %0d, JOB_ERRORS %0d, STATUS %08h)",
                         total - base, CALIBRATION_PAGES, cold_wait_cycles, counts.abandoned,
                         counts.job_errors, status));
      return;
    end
    per_demotion = real'(last_done - first_done) / real'(CALIBRATION_PAGES - 1);
    wait_scan(env, "measure_scan, calibration", ok);
    wait_quiet(env, "measure_scan, calibration");
    set_tokens(env, 0, SCAN_HOT_REGIONS + 1);
    $display("measure-scan: D = %.0f cycles per demotion, from %0d demotions back to back",
             per_demotion, CALIBRATION_PAGES);
  endtask

  // One measured epoch, from the EPOCH write until SCAN_BUSY clears, against the larger of
  // V + 4P + 16 + L max(1/r, T/4) with r = 1 and L = 64 C, and (H - 5) D. The caller gives the
  // lookup cycles per candidate region, max(1/r, T/4) summed over its 64 pages.
  task automatic timed_scan(tb_env env, string what, int candidates, real region_cycles,
                            real per_demotion, output bit ok);
    bit [31:0] status;
    longint unsigned base;
    longint unsigned total;
    longint start;
    longint scan_end = -1;
    longint all_done = -1;
    int demotions = candidates;
    real lookup_term;
    real queue_term;
    real bound;
    demotions_total(env, base);
    epoch(env);
    start = tb_cycle;
    ok = 1'b0;
    while (tb_cycle - start < SCAN_LIMIT && (scan_end < 0 || all_done < 0)) begin
      env.read_reg(REG_STATUS, status);
      if (scan_end < 0 && !status[ST_SCAN_BUSY]) scan_end = tb_cycle;
      if (all_done < 0) begin
        demotions_total(env, total);
        if (total >= base + demotions) all_done = tb_cycle;
      end
    end
    if (scan_end < 0) begin
      tb_error($sformatf("%s: STATUS.SCAN_BUSY still set after %0d cycles (watchdog)", what,
                         SCAN_LIMIT));
      return;
    end
    if (all_done < 0) begin
      tb_error($sformatf("%s: %0d of %0d demotions after %0d cycles", what, total - base,
                         demotions, SCAN_LIMIT));
      return;
    end
    ok = 1'b1;
    wait_quiet(env, what);

    lookup_term = real'(SCAN_WORDS + 4 * NUM_TENANTS + 16) + real'(candidates) * region_cycles;
    queue_term = demotions > 5 ? real'(demotions - 5) * per_demotion : 0.0;
    bound = lookup_term > queue_term ? lookup_term : queue_term;
    $display("measure-scan: %s: %0d candidate regions, %0d cycles from the EPOCH write until SCAN_BUSY cleared (polled every ~36 cycles)",
             what, candidates, scan_end - start);
    $display("measure-scan: %s: formula %.0f cycles (lookups %.0f, queue %0d x %.0f = %.0f): %s",
             what, bound, lookup_term, demotions - 5, per_demotion, queue_term,
             real'(scan_end - start) <= bound ? "PASS" : "FAIL");
    if (real'(scan_end - start) > bound)
      tb_error($sformatf("%s: scan of %0d cycles above the formula's %.0f", what,
                         scan_end - start, bound));
  endtask

  task automatic scan_runs(tb_env env, output bit ok);
    longint scan_cycles;
    real per_demotion;

    // Small partitions for INIT, which clears every hot bit, then the full ones. The mapping
    // table beyond them is the DRAM model's zeros, so those pages read ZERO.
    for (int t = 0; t < NUM_TENANTS; t++)
      env.set_partition(t, scan_part_base(t), scan_part_base(t) + 64);
    env.init_block();
    for (int t = 0; t < NUM_TENANTS; t++)
      env.set_partition(t, scan_part_base(t), t == NUM_TENANTS - 1 ? 24'hff_ffff :
                        scan_part_base(t + 1));
    env.enable_tenants('1);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, SCAN_HOT_REGIONS + 1);

    // The first epoch after INIT clears the access bits only
    epoch(env);
    wait_scan_within(env, SCAN_CLEAR_LIMIT, "measure_scan, first epoch after INIT", ok,
                     scan_cycles);
    if (!ok) return;
    $display("measure-scan: first epoch after INIT, no candidates: %0d cycles", scan_cycles);
    demotion_cycles(env, per_demotion, ok);
    if (!ok) return;
    build_scan_pages(env, SCAN_HOT_REGIONS);

    // HOT pages touched before the clearing epoch, so their entries are cached. The other 63
    // pages of each candidate region were never accessed and are not.
    for (int k = 0; k < SCAN_HOT_REGIONS; k++)
      for (int t = 0; t < NUM_TENANTS; t++)
        env.issue(env.new_txn(t, 1'b0, scan_hot_page(t, k), 0, 0));
    clearing_epoch(env, "measure_scan", ok);
    if (!ok) return;
    timed_scan(env, "HOT entries cached", NUM_TENANTS * SCAN_HOT_REGIONS, 63.0 * 18.0 + 1.25,
               per_demotion, ok);
    if (!ok) return;

    // Not cached: 2,048 other entries read after the clearing epoch, in regions that the scan
    // then finds accessed
    build_scan_pages(env, SCAN_HOT_REGIONS);
    clearing_epoch(env, "measure_scan", ok);
    if (!ok) return;
    for (int i = 0; i < 512; i++)
      for (int t = 0; t < NUM_TENANTS; t++)
        env.issue(env.new_txn(t, 1'b0, scan_part_base(t) + 64 * 40000 + i, 64 * (i % 64), 0));
    env.wait_idle();
    timed_scan(env, "not cached", NUM_TENANTS * SCAN_HOT_REGIONS, 64.0 * 18.0, per_demotion, ok);
    if (!ok) return;

    // Every entry of two candidate regions per tenant cached, 512 in all
    build_scan_pages(env, 2);
    for (int k = 0; k < 2; k++)
      for (int t = 0; t < NUM_TENANTS; t++)
        for (int i = 0; i < 64; i++)
          env.issue(env.new_txn(t, 1'b0, scan_part_base(t) + 64 * (1024 * k + k) + i, 0, 0));
    clearing_epoch(env, "measure_scan", ok);
    if (!ok) return;
    timed_scan(env, "every entry cached", NUM_TENANTS * 2, 64.0 * 1.25, per_demotion, ok);
  endtask

  // The image check covers the 64 pages that INIT wrote per tenant, which hold candidate 0
  task automatic test_measure_scan(tb_env env);
    bit ok;
    env.dram.extra_latency = 0;
    env.max_outstanding = 32;
    env.watchdog_cycles = 200000;
    scan_runs(env, ok);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.model.part_base[t] = HPN_W'(scan_part_base(t));
      env.model.part_limit[t] = HPN_W'(scan_part_base(t) + 64);
    end
    if (ok) env.expect_layout(0, scan_hot_page(0, 0), "cold");
  endtask

  localparam int NUM_SCAN_TESTS = 14;
  localparam string SCAN_TESTS[NUM_SCAN_TESTS] = '{
      "measure_churn_promote",
      "measure_scan",
      "scan_hot_during_scan",
      "scan_marks_every_cycle",
      "scan_tokens_mid_region",
      "scan_resume_point",
      "scan_abandoned_candidate",
      "scan_failed_candidate",
      "scan_flush_resume",
      "scan_init_restore",
      "scan_reset",
      "scan_epoch_mid_scan",
      "demote_window_close",
      "demote_window_open"
  };

  function automatic bit has_test(string name);
    foreach (SCAN_TESTS[i]) if (SCAN_TESTS[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_scan_test(tb_env env, output bit found);
    found = has_test(env.test_name);
    case (env.test_name)
      "measure_churn_promote": test_measure_churn_promote(env);
      "measure_scan": test_measure_scan(env);
      "scan_hot_during_scan": test_scan_hot_during_scan(env);
      "scan_marks_every_cycle": test_scan_marks_every_cycle(env);
      "scan_tokens_mid_region": test_scan_tokens_mid_region(env);
      "scan_resume_point": test_scan_resume_point(env);
      "scan_abandoned_candidate": test_scan_abandoned_candidate(env);
      "scan_failed_candidate": test_scan_failed_candidate(env);
      "scan_flush_resume": test_scan_flush_resume(env);
      "scan_init_restore": test_scan_init_restore(env);
      "scan_reset": test_scan_reset(env);
      "scan_epoch_mid_scan": test_scan_epoch_mid_scan(env);
      "demote_window_close": test_demote_window_close(env);
      "demote_window_open": test_demote_window_open(env);
      default: ;
    endcase
  endtask

endpackage
