// Top-level tests of the page release command
package tb_tests_release_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_cold_pkg::*;

  // Release registers and bits
  localparam bit [15:0] REG_RELEASE_TENANT = 16'h050;
  localparam bit [15:0] REG_RELEASE_FIRST = 16'h054;
  localparam bit [15:0] REG_RELEASE_LIMIT = 16'h058;
  localparam bit [15:0] REG_RELEASE_NEXT = 16'h05c;
  localparam int CTRL_RELEASE = 5;
  localparam int ST_RELEASE_BUSY = 10;
  localparam int ST_RELEASE_DONE = 11;
  localparam int ST_RELEASE_ERR = 12;
  localparam int IRQ_RELEASE_DONE = 7;

  int release_wait_cycles = 80000;

  // Registers

  task automatic released_pages(tb_env env, int t, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    bit [15:0] addr = REG_COUNTER_BASE + REG_COUNTER_STRIDE * 16'(t) + 16'(8 * int'(CNT_RELEASED_PAGES));
    env.read_reg(addr, low);
    env.read_reg(addr + 4, high);
    value = {high, low};
  endtask

  task automatic expect_released(tb_env env, int t, longint unsigned expected, string what);
    longint unsigned value;
    released_pages(env, t, value);
    if (value != expected)
      tb_error($sformatf(
               "%s: tenant %0d RELEASED_PAGES reads %0d, expected %0d", what, t, value, expected));
  endtask

  task automatic usage_of(tb_env env, int t, output longint unsigned usage,
                          output longint unsigned chunk_bytes);
    read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), usage);
    read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), chunk_bytes);
  endtask

  task automatic expect_usage(tb_env env, int t, longint unsigned usage,
                              longint unsigned chunk_bytes, string what);
    longint unsigned seen_usage;
    longint unsigned seen_bytes;
    usage_of(env, t, seen_usage, seen_bytes);
    if (seen_usage != usage || seen_bytes != chunk_bytes)
      tb_error($sformatf(
               "%s: tenant %0d USAGE %0d and CHUNK_BYTES %0d, expected %0d and %0d",
               what,
               t,
               seen_usage,
               seen_bytes,
               usage,
               chunk_bytes
               ));
  endtask

  task automatic release_next(tb_env env, output longint unsigned next);
    bit [31:0] value;
    env.read_reg(REG_RELEASE_NEXT, value);
    next = value[23:0];
  endtask

  task automatic write_release(tb_env env, int t, longint unsigned first, longint unsigned limit,
                               bit [31:0] ctrl = 32'(1) << CTRL_RELEASE);
    env.write_reg(REG_RELEASE_TENANT, 32'(t));
    env.write_reg(REG_RELEASE_FIRST, 32'(first));
    env.write_reg(REG_RELEASE_LIMIT, 32'(limit));
    env.write_reg(REG_CTRL, ctrl);
  endtask

  // The model sees every page of the range zeroed at the CTRL write, which is right for every
  // request the test lets complete on either side of it
  task automatic start_release(tb_env env, int t, longint unsigned first, longint unsigned limit);
    write_release(env, t, first, limit);
    for (longint unsigned hpn = first; hpn < limit; hpn++) env.model.release_page(t, hpn);
  endtask

  task automatic check_release(tb_env env, string what, bit busy, bit done, bit error,
                               longint unsigned next);
    bit [31:0] status;
    longint unsigned seen_next;
    env.read_reg(REG_STATUS, status);
    release_next(env, seen_next);
    if (status[ST_RELEASE_BUSY] != busy || status[ST_RELEASE_DONE] != done ||
        status[ST_RELEASE_ERR] != error || seen_next != next)
      tb_error($sformatf(
               "%s: STATUS %08h RELEASE_NEXT %0h, expected BUSY %0d DONE %0d ERR %0d NEXT %0h",
               what,
               status,
               seen_next,
               busy,
               done,
               error,
               next
               ));
  endtask

  task automatic wait_release(tb_env env, string what, output bit ok);
    bit [31:0] status;
    longint start = tb_cycle;
    ok = 1'b0;
    while (tb_cycle - start < release_wait_cycles) begin
      env.read_reg(REG_STATUS, status);
      if (!status[ST_RELEASE_BUSY]) begin
        ok = 1'b1;
        return;
      end
      env.cycles(10);
    end
    tb_error($sformatf("%s: RELEASE_BUSY still set after %0d cycles", what, release_wait_cycles));
  endtask

  // The specification does not say that the frees of the last page have reached USAGE when
  // RELEASE_BUSY clears, so the figures are read once the block is idle
  task automatic settle(tb_env env, string what);
    wait_quiet(env, what);
  endtask

  task automatic release_range(tb_env env, int t, longint unsigned first, longint unsigned limit,
                               string what, output bit ok);
    start_release(env, t, first, limit);
    wait_release(env, what, ok);
    if (!ok) return;
    check_release(env, what, 1'b0, 1'b1, 1'b0, limit);
    settle(env, what);
  endtask

  // RELEASE_DONE in IRQ_STATUS and, enabled, on the interrupt line, then cleared
  task automatic check_done_irq(tb_env env, string what);
    bit [31:0] irq_status;
    env.read_reg(REG_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_RELEASE_DONE])
      tb_error($sformatf("%s: IRQ_STATUS %08h without RELEASE_DONE", what, irq_status));
    env.cycles(2);
    if (!env.ctl.irq) tb_error($sformatf("%s: o_irq low with RELEASE_DONE enabled", what));
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_RELEASE_DONE);
    env.cycles(2);
    if (env.ctl.irq) tb_error($sformatf("%s: o_irq still high after RELEASE_DONE was cleared", what));
  endtask

  // Mapping entry in the DRAM model, valid after a flush
  function automatic bit [255:0] entry_in_dram(tb_env env, longint unsigned hpn);
    longint unsigned addr = (longint'(env.map_base) << 12) + 32 * hpn;
    bit [DATA_W-1:0] line = env.dram.peek(addr >> 6);
    bit [5:0] lane = 6'(addr % 64);
    return line[8*lane+:256];
  endfunction

  // Stimulus

  function automatic axi_txn raw_page(tb_env env, int port, longint unsigned hpn);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  function automatic axi_txn line_read(tb_env env, int port, longint unsigned hpn, int line,
                                       int beats = 1);
    return env.new_txn(port, 1'b0, hpn, 64 * line, beats - 1);
  endfunction

  // Lines of some pages as they are before a release, for reads that may fall on either side
  typedef bit [DATA_W-1:0] line_map_t[longint];

  function automatic void keep_pages(tb_env env, int t, longint unsigned first,
                                     longint unsigned limit, ref line_map_t kept);
    for (longint unsigned hpn = first; hpn < limit; hpn++)
    for (longint unsigned line = 0; line < 64; line++) begin
      longint key = env.model.line_key(t, (hpn << 12) + 64 * line);
      if (env.model.line_data.exists(key)) kept[key] = env.model.line_data[key];
    end
  endfunction

  function automatic void allow_old(tb_env env, axi_txn t, ref line_map_t kept);
    t.alt_data.delete();
    for (int k = 0; k < t.beats(); k++) begin
      longint key = env.model.line_key(t.port, beat_addr(t, k) & ~64'd63);
      t.alt_data.push_back(kept.exists(key) ? kept[key] : '0);
    end
  endfunction

  // Tests

  // Tenant 0 at its quota with HOT and COLD pages: the low-space interrupt, a release, USAGE and
  // CHUNK_BYTES down by what the released pages held, and the refused writes accepted again
  task automatic test_release_quota(tb_env env);
    longint unsigned base;
    longint unsigned usage;
    longint unsigned chunk_bytes;
    bit [31:0] wmark;
    axi_txn refused[2];
    bit ok;
    env.data_limit = env.data_base + 8;
    env.write_reg(REG_DATA_LIMIT, env.data_limit);

    // Pages 0 to 15 COLD, their 64 B blocks filling frame 0
    preload_cold(env);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    base = env.page_of(0, 0);
    expect_usage(env, 0, 4096, 4096, "release_quota with the COLD pages");

    // Raw HOT pages 20, 22 and 24 take the tenant to a quota of four frames, and the free frames
    // fall below a watermark of five
    env.set_quota(0, 4 * 4096);
    env.write_reg(REG_IRQ_STATUS, '1);
    env.write_reg(REG_IRQ_ENABLE, (32'(1) << IRQ_LOW_SPACE) | (32'(1) << IRQ_RELEASE_DONE));
    env.write_reg(REG_FREE_WMARK_LO, 5 * 4096);
    env.write_reg(REG_FREE_WMARK_HI, 0);
    env.cycles(4);
    env.read_reg(REG_WMARK_STATUS, wmark);
    if (wmark[WMARK_LOW_SPACE]) tb_error("release_quota: LOW_SPACE with seven frames free");
    env.issue(raw_page(env, 0, base + 20));
    env.issue(raw_page(env, 0, base + 22));
    env.wait_idle();
    env.issue(raw_page(env, 0, base + 24));
    env.wait_idle();
    env.cycles(10);
    expect_usage(env, 0, 4 * 4096, 4 * 4096, "release_quota at the quota");
    env.read_reg(REG_WMARK_STATUS, wmark);
    if (!wmark[WMARK_LOW_SPACE])
      tb_error($sformatf("release_quota: WMARK_STATUS %08h without LOW_SPACE at four frames free",
                         wmark));
    begin
      bit [31:0] irq_status;
      env.read_reg(REG_IRQ_STATUS, irq_status);
      if (!irq_status[IRQ_LOW_SPACE])
        tb_error($sformatf("release_quota: IRQ_STATUS %08h without LOW_SPACE", irq_status));
      env.cycles(2);
      if (!env.ctl.irq) tb_error("release_quota: o_irq low with LOW_SPACE enabled");
      env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_LOW_SPACE);
    end

    // Raw pages on ZERO pages need a frame each and are refused
    for (int i = 0; i < 2; i++) begin
      refused[i] = raw_page(env, 0, base + 30 + i);
      refused[i].refusal_expected = 1'b1;
      env.issue(refused[i]);
    end
    env.wait_idle();
    expect_count(env, 0, CNT_QUOTA_REFUSALS, 2, "release_quota before the release");

    // Pages 0 to 23: 16 COLD, two HOT, six never written
    release_range(env, 0, base, base + 24, "release_quota", ok);
    if (!ok) return;
    check_done_irq(env, "release_quota");
    expect_released(env, 0, 18, "release_quota");
    expect_usage(env, 0, 4096, 4096, "release_quota after the release");
    env.read_reg(REG_WMARK_STATUS, wmark);
    if (wmark[WMARK_LOW_SPACE])
      tb_error($sformatf("release_quota: WMARK_STATUS %08h, LOW_SPACE with seven frames free",
                         wmark));

    // The same writes now fit
    for (int i = 0; i < 2; i++) env.issue(raw_page(env, 0, base + 30 + i));
    env.wait_idle();
    expect_count(env, 0, CNT_QUOTA_REFUSALS, 2, "release_quota after the release");
    expect_usage(env, 0, 3 * 4096, 3 * 4096, "release_quota, refused pages written again");
    env.read_back(0, base, 32);
    env.wait_idle();
    for (int i = 0; i < 24; i++) env.expect_layout(0, base + i, "zero");
    env.write_reg(REG_IRQ_ENABLE, '0);
  endtask

  // Requests on pages under release: one done before, a write withheld until after with a read
  // of its line behind it, reads while the release runs, and requests after it
  task automatic test_release_queued(tb_env env);
    longint unsigned base;
    longint unsigned next;
    line_map_t kept;
    axi_txn done_before;
    axi_txn held_write;
    axi_txn behind;
    axi_txn during[$];
    bit [31:0] status;
    longint start;
    bit ok;
    env.setup(64);
    env.dram.write_latency = 60;
    base = env.page_of(0, 0);
    for (int i = 0; i < 6; i++) env.issue(raw_page(env, 0, base + i));
    env.issue(raw_page(env, 1, env.page_of(1, 0)));
    env.wait_idle();

    done_before = line_read(env, 0, base, 3, 4);
    env.issue(done_before);
    env.wait_idle();

    held_write = random_line_write(env, 0, base + 1, 5, 2);
    held_write.wstrb[1] = env.rng.wide() [STRB_W-1:0];
    held_write.w_withhold = 1'b1;
    env.issue(held_write);
    behind = line_read(env, 0, base + 1, 4, 4);
    env.issue(behind);
    while (!held_write.accepted || !behind.accepted) env.cycles(1);
    env.cycles(20);

    keep_pages(env, 0, base, base + 6, kept);
    start_release(env, 0, base, base + 6);
    env.model.apply_write(held_write);
    env.model.expect_read(behind);

    // Reads of every page in the range while the release runs, and tenant 1 alongside
    for (int i = 0; i < 6; i++) begin
      axi_txn t = line_read(env, 0, base + i, 8 * i, 8);
      allow_old(env, t, kept);
      during.push_back(t);
      env.issue(t);
      env.issue(line_read(env, 1, env.page_of(1, 0), 8 * i, 8));
    end

    // W data once page 1 is released
    start = tb_cycle;
    forever begin
      env.read_reg(REG_STATUS, status);
      release_next(env, next);
      if (!status[ST_RELEASE_BUSY] || next > base + 1) break;
      if (tb_cycle - start > release_wait_cycles) begin
        tb_error("release_queued: page 1 was not released");
        break;
      end
    end
    if (behind.t_done != 0)
      tb_error("release_queued: the read behind a withheld write finished before its W data");
    held_write.w_withhold = 1'b0;
    wait_release(env, "release_queued", ok);
    if (!ok) return;
    check_release(env, "release_queued", 1'b0, 1'b1, 1'b0, base + 6);
    env.wait_idle();
    foreach (during[i])
      $display("release_queued: read of page %0d during the release saw the page %s", i,
               during[i].exp_missed ? "before it" : "after it");

    // After: zeros, the withheld write, and a write that lays a released page out again
    env.issue(random_line_write(env, 0, base + 2, 7));
    env.read_back(0, base, 6);
    env.wait_idle();
    expect_released(env, 0, 6, "release_queued");
    env.read_back(1, env.page_of(1, 0), 1);
    env.wait_idle();
    for (int i = 3; i < 6; i++) env.expect_layout(0, base + i, "zero");
  endtask

  // A release of a page under promotion, and of pages under demotion early and late
  task automatic test_release_migrating(tb_env env);
    longint unsigned base;
    longint unsigned usage;
    longint unsigned chunk_bytes;
    job_counts_t counts;
    axi_txn read;
    bit ok;
    bit seen;
    preload_cold(env);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    base = env.page_of(0, 0);

    // The promotion holds the page when the release is queued, so it runs first
    read = line_read(env, 0, base, 0, 64);
    env.issue(read);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) begin
      tb_error("release_migrating: the promotion read no block");
      return;
    end
    release_range(env, 0, base, base + 1, "release_migrating, promotion", ok);
    if (!ok) return;
    env.wait_idle();
    wait_quiet(env, "release_migrating, promotion");
    expect_count(env, 0, CNT_PROMOTIONS, 1, "release_migrating");
    expect_released(env, 0, 1, "release_migrating, promotion");
    expect_usage(env, 0, 4096, 15 * 256, "release_migrating, promotion");

    // The other preloaded pages go, so the demoted pages are all the tenant holds
    release_range(env, 0, base + 1, base + 16, "release_migrating, preloaded pages", ok);
    if (!ok) return;
    expect_usage(env, 0, 0, 0, "release_migrating, preloaded pages");

    // Demotions caught at their first line read and once every block write has its B
    for (int round = 0; round < 2; round++) begin
      longint unsigned hpn = base + 16 + round;
      env.issue(candidate_page(env, 0, hpn, CANDIDATE_PLAIN));
      env.wait_idle();
      epoch(env);
      wait_scan(env, "release_migrating", ok);
      if (!ok) return;
      epoch(env);
      if (round == 0) wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
      else wait_bg_writes_done(env, seen);
      if (!seen) begin
        tb_error($sformatf("release_migrating: demotion %0d not seen", round));
        return;
      end
      release_range(env, 0, hpn, hpn + 1, "release_migrating, demotion", ok);
      if (!ok) return;
      wait_quiet(env, "release_migrating, demotion");
      job_counts(env, 0, counts);
      $display("release_migrating: round %0d, %0d demotions and %0d given up so far", round,
               counts.demotions, counts.abandoned);
      expect_released(env, 0, 17 + round, "release_migrating, demotion");
      usage_of(env, 0, usage, chunk_bytes);
      if (usage != 0 || chunk_bytes != 0)
        tb_error($sformatf(
                 "release_migrating: USAGE %0d CHUNK_BYTES %0d after releasing the demoted page",
                 usage,
                 chunk_bytes
                 ));
    end
    if (counts.demotions + counts.abandoned != 2)
      tb_error($sformatf("release_migrating: %0d demotions and %0d given up, expected 2 in all",
                         counts.demotions, counts.abandoned));
    env.read_back(0, base + 15, 3);
    env.wait_idle();
    for (int i = 0; i < 18; i++) env.expect_layout(0, base + i, "zero");
  endtask

  // Ranges over ZERO pages, pages never written and an already released page
  task automatic test_release_zero_range(tb_env env);
    longint unsigned base;
    longint unsigned zero_lines;
    longint unsigned after;
    bit ok;
    env.setup(64);
    base = env.page_of(0, 0);
    env.issue(random_line_write(env, 0, base + 3, 0, 8));
    env.issue(random_line_write(env, 0, base + 9, 40, 2));
    env.issue(random_line_write(env, 0, base + 12, 63));
    begin
      axi_txn zeros = env.new_txn(0, 1'b1, base + 14, 0, 63);
      foreach (zeros.wdata[k]) zeros.wdata[k] = '0;
      env.issue(zeros);
    end
    env.wait_idle();

    release_range(env, 0, base + 12, base + 13, "release_zero_range, one page", ok);
    if (!ok) return;
    expect_released(env, 0, 1, "release_zero_range, one page");
    release_range(env, 0, base, base + 16, "release_zero_range, 16 pages", ok);
    if (!ok) return;
    expect_released(env, 0, 3, "release_zero_range, 16 pages");
    release_range(env, 0, base, base + 16, "release_zero_range, again", ok);
    if (!ok) return;
    release_range(env, 0, base + 16, base + 64, "release_zero_range, never written", ok);
    if (!ok) return;
    expect_released(env, 0, 3, "release_zero_range, nothing left to release");
    expect_usage(env, 0, 0, 0, "release_zero_range");

    env.read_counter(0, CNT_ZERO_LINE_RD, zero_lines);
    env.read_back(0, base + 3, 1);
    env.wait_idle();
    env.read_counter(0, CNT_ZERO_LINE_RD, after);
    if (after - zero_lines != 64)
      tb_error($sformatf("release_zero_range: ZERO_LINE_RD rose by %0d on a released page",
                         after - zero_lines));
    for (int i = 0; i < 16; i++) env.expect_layout(0, base + i, "zero");
  endtask

  // FLUSH in mid-release pauses it with the image half released, RESUME finishes it. A reset in
  // mid-release loses what the release did after the last flush.
  task automatic test_release_flush_reset(tb_env env);
    longint unsigned base;
    longint unsigned second;
    longint unsigned next;
    longint unsigned later;
    longint unsigned value;
    bit [31:0] status;
    longint start;
    int unsigned held;
    bit ok;
    env.setup(64);
    env.dram.write_latency = 40;
    base = env.page_of(0, 0);
    second = env.page_of(0, 32);
    for (int i = 0; i < 12; i++) env.issue(raw_page(env, 0, base + i));
    for (int i = 0; i < 8; i++) env.issue(raw_page(env, 0, second + i));
    env.wait_idle();

    start_release(env, 0, base, base + 12);
    env.cycles(int'(env.rng.range(0, 300)));
    env.flush_block();
    env.read_reg(REG_STATUS, status);
    release_next(env, next);
    $display("release_flush_reset: FLUSH done with RELEASE_NEXT at page %0d", next - base);
    if (!status[ST_RELEASE_BUSY] && next != base + 12)
      tb_error($sformatf("release_flush_reset: RELEASE_BUSY clear with RELEASE_NEXT %0h", next));
    if (next < base || next > base + 12)
      tb_error($sformatf("release_flush_reset: RELEASE_NEXT %0h outside the range", next));
    env.dram.dump({env.out_dir, "/dram_flush0.img"});
    for (longint unsigned hpn = base; hpn < base + 12; hpn++) begin
      bit [255:0] entry = entry_in_dram(env, hpn);
      if (hpn < next && entry != 0)
        tb_error($sformatf("release_flush_reset: page %0h below RELEASE_NEXT has entry type %0d",
                           hpn, entry[1:0]));
      if (hpn >= next && entry[1:0] != 2'd1)
        tb_error($sformatf("release_flush_reset: page %0h not reached has entry type %0d", hpn,
                           entry[1:0]));
    end
    env.cycles(2000);
    release_next(env, later);
    if (later != next)
      tb_error($sformatf("release_flush_reset: RELEASE_NEXT moved from %0h to %0h while paused",
                         next, later));
    env.resume_jobs();
    wait_release(env, "release_flush_reset", ok);
    if (!ok) return;
    check_release(env, "release_flush_reset after RESUME", 1'b0, 1'b1, 1'b0, base + 12);
    settle(env, "release_flush_reset");
    expect_released(env, 0, 12, "release_flush_reset");
    expect_usage(env, 0, 8 * 4096, 8 * 4096, "release_flush_reset");

    // Flushed with the second pages intact, then reset while the release's first page waits for
    // the closing write of the control block, whose B the DRAM model holds back. The page commits
    // nothing before that answer, so RESTORE must bring the flushed image back.
    env.flush_block();
    held = env.dram.withheld_writes;
    env.dram.hold_b(longint'(env.ctrl_base) << 12, (longint'(env.ctrl_base) << 12) + 5 * 64);
    env.resume_jobs();
    write_release(env, 0, second, second + 8);
    start = tb_cycle;
    while (env.dram.withheld_writes == held && tb_cycle - start < release_wait_cycles) env.cycles(1);
    if (env.dram.withheld_writes == held)
      tb_error("release_flush_reset: the second release made no closing write");
    env.cycles(int'(env.rng.range(0, 200)));
    release_next(env, next);
    if (next != second)
      tb_error($sformatf("release_flush_reset: RELEASE_NEXT moved to %0h before the close was answered",
                         next));
    env.set_reset(1'b1);
    env.dram.hold_b(0, 0);
    env.master[1].push(env.new_txn(1, 1'b0, env.page_of(1, 0), 0, 0));
    env.master[2].push(env.new_txn(2, 1'b1, env.page_of(2, 0), 0, 0));
    env.cycles(4);
    env.set_reset(1'b0);
    env.wait_idle();
    check_release(env, "release_flush_reset after reset", 1'b0, 1'b0, 1'b0, 0);
    released_pages(env, 0, value);
    if (value != 0)
      tb_error($sformatf("release_flush_reset: RELEASED_PAGES %0d after reset", value));

    // Refused before RESTORE, then the image of the last flush comes back
    write_release(env, 0, second, second + 8);
    env.cycles(2);
    check_release(env, "release_flush_reset, RELEASE before RESTORE", 1'b0, 1'b1, 1'b1, second);
    env.restore_block(64);
    env.read_back(0, second, 8);
    env.read_back(0, base, 2);
    env.wait_idle();
    release_range(env, 0, second, second + 2, "release_flush_reset after RESTORE", ok);
    if (!ok) return;
    expect_released(env, 0, 2, "release_flush_reset after RESTORE");
    expect_usage(env, 0, 6 * 4096, 6 * 4096, "release_flush_reset after RESTORE");
  endtask

  // Refused commands change nothing. A taken one copies its registers, and a RELEASE written while
  // it runs is ignored.
  task automatic test_release_refused(tb_env env);
    longint unsigned first;
    longint unsigned limit;
    longint unsigned usage;
    longint unsigned chunk_bytes;
    bit [31:0] status;
    bit ok;
    env.setup(64);
    first = env.model.part_base[1];
    limit = env.model.part_limit[1];
    for (int i = 0; i < 6; i++) env.issue(raw_page(env, 1, first + i));
    env.issue(raw_page(env, 2, env.page_of(2, 0)));
    env.wait_idle();
    usage_of(env, 1, usage, chunk_bytes);
    env.write_reg(REG_IRQ_STATUS, '1);
    env.write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_RELEASE_DONE);

    for (int i = 0; i < 6; i++) begin
      longint unsigned low = first;
      longint unsigned high = first + 2;
      string what;
      case (i)
        0: begin
          low  = first - 1;
          what = "RELEASE_FIRST below PART_BASE";
        end
        1: begin
          high = limit + 1;
          what = "RELEASE_LIMIT above PART_LIMIT";
        end
        2: begin
          high = first;
          what = "empty range";
        end
        3: begin
          low  = first + 2;
          high = first + 1;
          what = "RELEASE_FIRST above RELEASE_LIMIT";
        end
        4: begin
          low  = env.model.part_base[2];
          high = low + 1;
          what = "another tenant's pages";
        end
        default: begin
          env.enable_tenants(4'b1101);
          what = "tenant disabled";
        end
      endcase
      write_release(env, 1, low, high);
      env.cycles(2);
      check_release(env, {"release_refused, ", what}, 1'b0, 1'b1, 1'b1, low);
      check_done_irq(env, {"release_refused, ", what});
    end
    env.enable_tenants('1);
    expect_released(env, 1, 0, "release_refused, refused commands");
    expect_usage(env, 1, usage, chunk_bytes, "release_refused, refused commands");
    env.read_back(1, first, 6);
    env.wait_idle();

    // Taken: DONE and ERR clear at once. The registers, TENANT_EN and a second RELEASE written
    // while it runs change nothing.
    start_release(env, 1, first, first + 40);
    check_release(env, "release_refused, taken", 1'b1, 1'b0, 1'b0, first);
    write_release(env, 2, env.page_of(2, 0), env.page_of(2, 1));
    env.write_reg(REG_RELEASE_TENANT, 32'd3);
    env.write_reg(REG_RELEASE_LIMIT, 32'(first + 1));
    env.write_reg(REG_TENANT_EN, 32'hd);
    env.cycles(50);
    env.write_reg(REG_TENANT_EN, 32'hf);
    wait_release(env, "release_refused", ok);
    if (!ok) return;
    check_release(env, "release_refused, taken", 1'b0, 1'b1, 1'b0, first + 40);
    settle(env, "release_refused");
    check_done_irq(env, "release_refused, taken");
    expect_released(env, 1, 6, "release_refused, taken");
    expect_released(env, 2, 0, "release_refused, second RELEASE ignored");
    expect_usage(env, 1, 0, 0, "release_refused, taken");
    env.read_back(2, env.page_of(2, 0), 1);
    env.read_back(1, first, 2);
    env.wait_idle();

    // RELEASE with INIT in one write is refused and INIT runs
    write_release(env, 2, env.page_of(2, 0), env.page_of(2, 1),
                  (32'(1) << CTRL_RELEASE) | (32'(1) << CTRL_INIT));
    env.cycles(2);
    env.read_reg(REG_STATUS, status);
    if (status[ST_RELEASE_BUSY] || !status[ST_RELEASE_ERR])
      tb_error($sformatf("release_refused: STATUS %08h after RELEASE with INIT", status));
    env.wait_status(ST_INIT_BUSY, 1'b0, "INIT");
    env.model.clear();
    env.write_reg(REG_IRQ_ENABLE, '0);
    env.read_back(2, env.page_of(2, 0), 1);
    env.wait_idle();
  endtask

  // A long release leaves one job buffer to promotions: two COLD pages read while it runs are
  // promoted before it ends
  task automatic test_release_buffers(tb_env env);
    longint unsigned base;
    longint unsigned cold;
    longint done_at = 0;
    longint started;
    axi_txn reads[2];
    bit [31:0] status;
    bit ok;
    preload_cold(env);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    base = env.page_of(0, 16);
    cold = env.page_of(0, 0);
    for (int i = 0; i < 40; i++) env.issue(raw_page(env, 0, base + i));
    env.wait_idle();

    env.dram.write_latency = 150;
    start_release(env, 0, base, base + 40);
    started = tb_cycle;
    env.cycles(100);
    for (int i = 0; i < 2; i++) begin
      reads[i] = line_read(env, 0, cold + i, 0, 64);
      env.issue(reads[i]);
    end
    while (tb_cycle - started < release_wait_cycles) begin
      env.read_reg(REG_STATUS, status);
      if (!status[ST_RELEASE_BUSY]) begin
        done_at = tb_cycle;
        break;
      end
      env.cycles(10);
    end
    if (done_at == 0) begin
      tb_error("release_buffers: the release did not finish");
      return;
    end
    env.wait_idle();
    wait_quiet(env, "release_buffers");
    $display("release_buffers: release of 40 pages took %0d cycles, cold reads done at %0d and %0d",
             done_at - started, reads[0].t_done - started, reads[1].t_done - started);
    foreach (reads[i])
      if (reads[i].t_done == 0 || reads[i].t_done > done_at)
        tb_error($sformatf("release_buffers: cold read %0d finished after the release", i));
    expect_count(env, 0, CNT_PROMOTIONS, 2, "release_buffers");
    expect_released(env, 0, 40, "release_buffers");
    env.dram.write_latency = 8;
    env.read_back(0, base, 2);
    env.wait_idle();
    foreach (reads[i]) env.expect_layout(0, cold + i, "hot", -1, -1, -1);
  endtask

  task automatic run_release_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "release_quota": test_release_quota(env);
      "release_queued": test_release_queued(env);
      "release_migrating": test_release_migrating(env);
      "release_zero_range": test_release_zero_range(env);
      "release_flush_reset": test_release_flush_reset(env);
      "release_refused": test_release_refused(env);
      "release_buffers": test_release_buffers(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
