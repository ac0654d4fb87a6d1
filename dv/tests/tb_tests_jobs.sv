// Top-level tests of job progress under a tenant's own load and of allocator write errors
package tb_tests_jobs_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;
  import tb_bounds_pkg::*;

  function automatic longint larger(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Within a tenant's jobs, the background turn gives a ready background request a grant cycle
  // after at most K foreground grant cycles. A job without a request ready spends at most its
  // on-chip steps and one response wait between two accesses, and two jobs of the tenant can do
  // so at once, so that is what a run of foreground grant cycles may add.
  function automatic longint turn_run_bound(longint read_latency, longint write_latency);
    return BG_TURN + 2 * (JOB_ONCHIP + larger(read_latency, write_latency));
  endfunction

  // Load of the starvation tests. Tenant 0 may hold 16 reserved and 32 shared trackers, and its
  // reads use IDs that no checked request uses, so none of them waits behind a parked read.
  localparam int SATURATE_FIRST = 16;
  localparam int SATURATE_PAGES = 8;
  localparam int SATURATE_LIMIT = 48;
  localparam int SATURATE_ID_FIRST = 16;
  localparam int SATURATE_IDS = 32;
  localparam int STARVE_PAGES = 64;
  localparam int WARM_CYCLES = 2000;
  localparam int TIGHT_PAGE = 32;
  localparam int COLD_PAGE = 0;

  // The checked requests must complete while tenant 0 keeps reading. A memory port that lets a
  // tenant's reads hold its own jobs back keeps them waiting for as long as the reads go on, so
  // the watchdog is what ends such a run. We set it at 100,000 cycles, far above the few hundred
  // a job takes under this load and far below the specification's bounds (a single job access
  // alone may take about 670,000 cycles).
  localparam longint STARVE_WATCHDOG = 100000;

  // Allocator write errors, in parts per 10,000 of its writes to records and chunk headers
  localparam int ALLOC_WRITE_ERROR_RATE = 300;
  localparam int CHURN_FRAMES = 160;
  localparam int CHURN_OPS = 60;
  localparam int SPARE_TIGHT = 20;
  localparam int SPARE_ZERO = 63;
  localparam int SPARE_COLD = 14;

  // Fence bits of STATUS and IRQ_STATUS
  localparam int ST_ALLOC_FENCED = 13;
  localparam int IRQ_ALLOC_FENCE = 8;

  function automatic longint write_latency(axi_txn t);
    return t.t_done - (t.t_w_done > t.t_accept ? t.t_w_done : t.t_accept);
  endfunction

  function automatic longint read_latency(axi_txn t);
    return t.t_done - t.t_accept;
  endfunction

  // Job starvation

  class starve_state;
    bit stop;
    int unsigned reads;
  endclass

  // Single-line reads of raw pages that stay in the translation cache, kept at the tenant's
  // tracker limit
  task automatic saturate_reads(tb_env env, int port, starve_state state);
    while (!state.stop) begin
      longint unsigned hpn = env.page_of(port, SATURATE_FIRST + int'(env.rng.range(0, SATURATE_PAGES - 1)));
      axi_txn t = env.new_txn(port, 1'b0, hpn, 64 * int'(env.rng.range(0, 63)), 0);
      t.id = HOST_ID_W'(SATURATE_ID_FIRST + int'(env.rng.range(0, SATURATE_IDS - 1)));
      while (env.master[port].outstanding >= SATURATE_LIMIT && !state.stop) env.cycles(1);
      if (state.stop) break;
      env.master[port].push(t);
      state.reads++;
    end
  endtask

  task automatic wait_done(tb_env env, axi_txn waited[$], longint limit, output bit done);
    longint start = tb_cycle;
    forever begin
      done = 1'b1;
      foreach (waited[i]) if (waited[i].t_done == 0) done = 1'b0;
      if (done || tb_cycle - start >= limit) return;
      env.cycles(10);
    end
  endtask

  function automatic longint last_done(axi_txn waited[$]);
    longint last = 0;
    foreach (waited[i]) last = larger(last, waited[i].t_done);
    return last;
  endfunction

  // Pages 0 to 15 of tenants 0 and 1 start COLD. Tenant 0 has raw pages to read and a tight page
  // to overflow, and tenant 1 a tight page of its own. Writing the raw pages leaves their entries
  // in the translation cache.
  task automatic starve_setup(tb_env env);
    env.program_tenants(STARVE_PAGES, 16'h100);
    tb_tests_cold_pkg::preload_cold_tenants(env, 2);
    env.write_reg(env.tenant_reg(0, TREG_SHARED_TRK_CAP), 32);
    for (int page = SATURATE_FIRST; page < SATURATE_FIRST + SATURATE_PAGES; page++)
      env.issue(tb_tests_release_pkg::raw_page(env, 0, env.page_of(0, page)));
    for (int t = 0; t < 2; t++)
      env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, TIGHT_PAGE)));
    env.wait_idle();
  endtask

  // Tenant 0 saturates the memory port with reads while its relayout and promotion run. Tenant 1
  // then parks a COLD read and an overflowing write, and tenant 0 writes a second line on its
  // relayout's page. The load goes on until the checked requests complete or the watchdog fires.
  task automatic job_starve(tb_env env, string name, bit check_own);
    int weights[NUM_TENANTS] = '{default: 1};
    starve_state state = new();
    axi_txn overflow;
    axi_txn own_cold;
    axi_txn own_write;
    axi_txn other[$];
    axi_txn checked[$];
    axi_txn every[$];
    bit done;
    bit fired;
    int unsigned completed_start;
    longint load_start;
    longint load_end;
    longint started;
    longint other_worst = 0;
    longint own_latency;
    longint jobs_start;
    longint jobs_end;
    longint other_issue;
    longint read_worst;
    longint write_worst;
    longint access = 0;
    longint parked;
    longint hold;
    longint run_bound;
    real read_rate;
    real beat_rate;

    // The port watchdog must not fire before the test's own
    env.watchdog_cycles = int'(2 * STARVE_WATCHDOG);
    tb_tests_cold_pkg::cold_wait_cycles = int'(2 * STARVE_WATCHDOG);
    starve_setup(env);

    // Short memory latency, so the reads are limited by the block and not by the memory
    env.dram.base_latency = 4;
    env.dram.extra_latency = 0;
    fork
      saturate_reads(env, 0, state);
    join_none
    env.cycles(WARM_CYCLES);
    env.dram.beats_by_tenant = '{default: 0};
    env.dram.beats_total = 0;
    env.dram.measure_from = tb_cycle;
    env.dram.measure_to = -1;
    env.dram.max_read_latency = '{default: 0};
    env.dram.max_write_latency = '{default: 0};
    load_start = tb_cycle;
    completed_start = env.master[0].completed;

    // Tenant 0's two jobs take both buffers
    overflow = tb_tests_cold_pkg::random_line_write(env, 0, env.page_of(0, TIGHT_PAGE), 5);
    own_cold = env.new_txn(0, 1'b0, env.page_of(0, COLD_PAGE), 64 * 9, 0);
    env.master[0].push(overflow);
    env.master[0].push(own_cold);
    while (!overflow.accepted || !own_cold.accepted) env.cycles(1);
    env.dram.fg_since_bg = '{default: 0};
    env.dram.fg_since_bg_peak = '{default: 0};
    env.dram.watch_bg_turn = 1'b1;
    jobs_start = tb_cycle;
    env.cycles(300);
    other_issue = tb_cycle;

    // Waiting behind them
    own_write = tb_tests_cold_pkg::random_line_write(env, 0, env.page_of(0, TIGHT_PAGE), 40);
    env.master[0].push(own_write);
    other.push_back(env.new_txn(1, 1'b0, env.page_of(1, COLD_PAGE), 64 * 21, 0));
    other.push_back(tb_tests_cold_pkg::random_line_write(env, 1, env.page_of(1, TIGHT_PAGE), 7));
    foreach (other[i]) env.master[1].push(other[i]);
    while (!own_write.accepted || !other[0].accepted || !other[1].accepted) env.cycles(1);
    started = tb_cycle;

    // Tenant 0's jobs hold both buffers until its relayout's B or tenant 1's first job request
    fork
      begin
        while (overflow.t_done == 0 && env.dram.last_bg_request[1] < other_issue) env.cycles(1);
        env.dram.watch_bg_turn = 1'b0;
        jobs_end = tb_cycle;
      end
    join_none

    // Load until the checked requests complete
    if (check_own) checked.push_back(own_write);
    else checked = other;
    wait_done(env, checked, STARVE_WATCHDOG, done);
    load_end = tb_cycle;
    fired = !done;
    read_rate = real'(env.master[0].completed - completed_start) / real'(load_end - load_start);
    beat_rate = real'(env.dram.beats_by_tenant[0]) / real'(load_end - load_start);
    $display("%s: tenant 0 read %0.2f lines and moved %0.2f port beats per cycle over %0d cycles, port beats %0d %0d %0d %0d",
             name, read_rate, beat_rate, load_end - load_start, env.dram.beats_by_tenant[0],
             env.dram.beats_by_tenant[1], env.dram.beats_by_tenant[2], env.dram.beats_by_tenant[3]);
    if (fired) begin
      tb_error($sformatf("watchdog: %s: checked requests still waiting at cycle %0d, %0d cycles after the parks, under tenant 0's reads",
                         name, load_end, load_end - started));
      foreach (checked[i])
        if (checked[i].t_done == 0)
          $display("%s: still waiting %s accepted at %0d", name, checked[i].describe(),
                   checked[i].t_accept);
    end
    state.stop = 1'b1;
    while (env.dram.watch_bg_turn) env.cycles(1);
    every = {other, own_write, overflow, own_cold};
    wait_done(env, every, STARVE_WATCHDOG, done);
    if (!done) tb_error($sformatf("%s: parked requests did not end once the load stopped", name));
    else if (fired)
      $display("%s: the parked requests ended at cycle %0d, %0d cycles after tenant 0's reads stopped",
               name, last_done(every), last_done(every) - load_end);

    // Bounds with R and W the longest latencies the DRAM model gave
    read_worst = 0;
    write_worst = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      read_worst = larger(read_worst, env.dram.max_read_latency[t]);
      write_worst = larger(write_worst, env.dram.max_write_latency[t]);
    end
    for (int t = 0; t < 2; t++) access = larger(access, access_bound(weights, t, read_worst, write_worst));
    parked = parked_bound(job_bound(PROMOTION_ACCESSES, access));
    hold = job_bound(RELAYOUT_ACCESSES, access);
    run_bound = turn_run_bound(read_worst, write_worst);

    foreach (other[i]) begin
      longint latency = other[i].t_done == 0 ? -1 :
          other[i].write ? write_latency(other[i]) : read_latency(other[i]);
      $display("%s: tenant 1 %s took %0d cycles, parked bound 19 T = %0d", name, other[i].describe(),
               latency, parked);
      other_worst = larger(other_worst, latency);
    end
    own_latency = own_write.t_done == 0 ? -1 : write_latency(own_write);
    $display("%s: tenant 0's write on its relayout's page took %0d cycles, relayout bound %0d; relayout %0d cycles, promotion read %0d",
             name, own_latency, hold, overflow.t_done == 0 ? -1 : write_latency(overflow),
             own_cold.t_done == 0 ? -1 : read_latency(own_cold));
    $display("%s: while tenant 0's jobs ran (%0d cycles), at most %0d of its foreground grant cycles came between two background ones, limit %0d from K = %0d",
             name, jobs_end - jobs_start, env.dram.fg_since_bg_peak[0], run_bound, BG_TURN);
    $display("%s: R %0d, W %0d, G %0d, P %0d", name, read_worst, write_worst,
             background_bound(weights, 0, read_worst, write_worst), access);
    if (env.dram.fg_since_bg_peak[0] > run_bound)
      tb_error($sformatf("%s: tenant 0 had %0d foreground grant cycles in a row while its jobs waited, limit %0d",
                         name, env.dram.fg_since_bg_peak[0], run_bound));
    if (!check_own && other_worst > parked)
      tb_error($sformatf("%s: a parked request of tenant 1 took %0d cycles, bound %0d", name,
                         other_worst, parked));
    if (check_own && own_latency > hold)
      tb_error($sformatf("%s: tenant 0's write on its relayout's page took %0d cycles, bound %0d",
                         name, own_latency, hold));

    tb_tests_cold_pkg::wait_quiet(env, name);
    for (int t = 0; t < 2; t++) begin
      env.read_back(t, env.page_of(t, COLD_PAGE), 1);
      env.read_back(t, env.page_of(t, TIGHT_PAGE), 1);
    end
    env.read_back(0, env.page_of(0, SATURATE_FIRST), 2);
    env.wait_idle();
    env.expect_layout(0, env.page_of(0, COLD_PAGE), "hot", -1, -1, -1);
    env.expect_layout(1, env.page_of(1, COLD_PAGE), "hot", -1, -1, -1);
  endtask

  task automatic test_job_starve_other(tb_env env);
    job_starve(env, "job_starve_other", 1'b0);
  endtask

  task automatic test_job_starve_own(tb_env env);
    job_starve(env, "job_starve_own", 1'b1);
  endtask

  // Chunk ownership in the DRAM image

  typedef struct {
    longint unsigned addr;
    longint unsigned size;
    string what;
  } chunk_t;

  function automatic bit [255:0] entry_of(tb_env env, longint unsigned hpn);
    longint unsigned addr = (longint'(env.map_base) << 12) + 32 * hpn;
    bit [DATA_W-1:0] beat = env.dram.peek(addr >> 6);
    return beat[256*int'(hpn%2)+:256];
  endfunction

  function automatic bit [7:0] byte_at(tb_env env, longint unsigned addr);
    bit [DATA_W-1:0] beat = env.dram.peek(addr >> 6);
    return beat[8*int'(addr%64)+:8];
  endfunction

  function automatic longint unsigned value_at(tb_env env, longint unsigned addr, int bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | byte_at(env, addr + i);
    return value;
  endfunction

  class chunk_map;
    chunk_t chunks[longint unsigned];
    int problems;

    function void add(longint unsigned addr, longint unsigned size, string what);
      chunk_t chunk;
      if (chunks.exists(addr)) begin
        problems++;
        tb_error($sformatf("ownership: chunk %09h of %0d B is held by %s and by %s", addr, size,
                           chunks[addr].what, what));
        return;
      end
      chunk.addr = addr;
      chunk.size = size;
      chunk.what = what;
      chunks[addr] = chunk;
    endfunction
  endclass

  // Every chunk of a carved frame is referenced by exactly one entry or lies on exactly one free
  // list. Entries are walked in the partitions, lists from the control block the last FLUSH wrote.
  // A FLUSH under the fence leaves no control block to trust, so without the lists the chunks are
  // only held to the data area.
  task automatic check_ownership(tb_env env, string name, bit lists, output int problems);
    chunk_map map = new();
    longint unsigned ctrl = longint'(env.ctrl_base) << 12;
    longint unsigned data_base = longint'(env.data_base) << 12;
    longint unsigned frontier = lists ? value_at(env, ctrl + 4, 4) :
        longint'(env.data_limit) - longint'(env.data_base);
    longint unsigned covered = 0;
    longint unsigned end_of_last = 0;
    string last_what = "";
    int entries = 0;
    int listed = 0;

    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (longint unsigned hpn = env.model.part_base[t]; hpn < env.model.part_limit[t]; hpn++) begin
        bit [255:0] entry = entry_of(env, hpn);
        string what = $sformatf("tenant %0d page %0h", t, hpn);
        if (entry[1:0] == 2'd1) begin
          map.add(longint'(entry[100:72]) << 6, longint'(64) << entry[103:101], what);
          entries++;
        end else if (entry[1:0] == 2'd2) begin
          for (int b = 0; b < 4; b++) begin
            int length = int'(entry[101+40*b+:11]);
            longint unsigned size = 64;
            if (length == 0) continue;
            while (size < longint'(length)) size *= 2;
            map.add(longint'(entry[72+40*b+:29]) << 6, size, $sformatf("%s block %0d", what, b));
            entries++;
          end
        end
      end
    end

    if (lists) begin
      for (int list = 0; list < 25; list++) begin
        longint unsigned head = value_at(env, ctrl + 64 + 8 * list, 4);
        longint unsigned count = value_at(env, ctrl + 68 + 8 * list, 4);
        longint unsigned size = longint'(64) << (list == 24 ? 6 : list % 6);
        longint unsigned pointer = head;
        int walked = 0;
        while (pointer != 0 && walked <= int'(count)) begin
          map.add(pointer << 6, size, $sformatf("free list %0d node %0d", list, walked));
          pointer = value_at(env, pointer << 6, 4);
          walked++;
          listed++;
        end
        if (walked != int'(count) || pointer != 0) begin
          map.problems++;
          tb_error($sformatf("%s: free list %0d has count %0d, its walk found %0d nodes", name,
                             list, count, walked));
        end
      end
    end

    foreach (map.chunks[addr]) begin
      if (addr < end_of_last) begin
        map.problems++;
        tb_error($sformatf("%s: chunk %09h of %s overlaps the chunk of %s", name, addr,
                           map.chunks[addr].what, last_what));
      end
      if (addr < data_base || addr + map.chunks[addr].size > data_base + (frontier << 12)) begin
        map.problems++;
        tb_error($sformatf("%s: chunk %09h of %s lies outside the %s", name, addr,
                           map.chunks[addr].what, lists ? "carved frames" : "data area"));
      end
      if (addr + map.chunks[addr].size > end_of_last) begin
        end_of_last = addr + map.chunks[addr].size;
        last_what = map.chunks[addr].what;
      end
      covered += map.chunks[addr].size;
    end
    if (lists && map.problems == 0 && covered != frontier << 12) begin
      map.problems++;
      tb_error($sformatf("%s: %0d of the %0d bytes of carved frames are neither held nor listed",
                         name, (frontier << 12) - covered, frontier << 12));
    end
    $display("%s: ownership walk over %0d frames, %0d chunks of entries, %0d listed, %0d problems",
             name, frontier, entries, listed, map.problems);
    problems = map.problems;
  endtask

  // Allocator write errors

  // Relayouts of tight pages, first writes to ZERO pages, promotions of COLD pages and reads
  task automatic churn(tb_env env, int t, int ops, int round);
    for (int i = 0; i < ops; i++) begin
      int pick = int'(env.rng.range(0, 99));
      axi_txn txn;
      if (pick < 35) begin
        txn = tb_tests_cold_pkg::random_line_write(env, t, env.page_of(t, 16 + int'(env.rng.range(0, 3))),
                                                   int'(env.rng.range(0, 63)));
      end else if (pick < 55) begin
        longint unsigned hpn = env.page_of(t, 24 + 8 * round + int'(env.rng.range(0, 7)));
        txn = env.new_txn(t, 1'b1, hpn, 64 * int'(env.rng.range(0, 63)), 0);
        txn.wdata[0] = env.rng.percent(50) ? tb_tests_cold_pkg::repeat_word(env.rng.next()) :
            env.rng.wide();
      end else if (pick < 75) begin
        txn = env.new_txn(t, 1'b0, env.page_of(t, 4 * round + int'(env.rng.range(0, 3))),
                          64 * int'(env.rng.range(0, 63)), 0);
      end else if (pick < 85) begin
        txn = env.new_txn(t, 1'b1, env.page_of(t, 24 + 8 * round + int'(env.rng.range(0, 7))),
                          64 * int'(env.rng.range(0, 63)), 0);
        txn.wdata[0] = '0;
      end else begin
        txn = env.new_txn(t, 1'b0, env.page_of(t, 16 + int'(env.rng.range(0, 31))),
                          64 * int'(env.rng.range(0, 60)), 3);
      end
      env.issue(txn);
      env.cycles(int'(env.rng.range(0, 40)));
    end
  endtask

  task automatic counter_sum(tb_env env, counter_e k, output longint unsigned total);
    longint unsigned value;
    total = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.read_counter(t, k, value);
      total += value;
    end
  endtask

  task automatic host_errors(tb_env env, output int unsigned total);
    total = 0;
    foreach (env.master[p]) total += env.master[p].slverr_seen;
  endtask

  task automatic expect_status(tb_env env, int bit_index, bit value, string what);
    bit [31:0] status;
    env.read_reg(REG_STATUS, status);
    if (status[bit_index] != value)
      tb_error($sformatf("%s: STATUS bit %0d is %0d, expected %0d (STATUS %08h)", what, bit_index,
                         status[bit_index], value, status));
  endtask

  task automatic expect_irq(tb_env env, int bit_index, bit value, string what);
    bit [31:0] pending;
    env.read_reg(REG_IRQ_STATUS, pending);
    if (pending[bit_index] != value)
      tb_error($sformatf("%s: IRQ_STATUS bit %0d is %0d, expected %0d (IRQ_STATUS %08h)", what,
                         bit_index, pending[bit_index], value, pending));
  endtask

  // Under the fence every job that needs a chunk fails with SLVERR on its parked writes and counts
  // once in JOB_ERRORS, never in ERR_SPACE or PROMO_SKIPPED
  task automatic fenced_jobs(tb_env env, string name);
    axi_txn writes[$];
    longint unsigned jobs_before[NUM_TENANTS];
    longint unsigned memory_before[NUM_TENANTS];
    longint unsigned usage_before[NUM_TENANTS];
    longint unsigned bytes_before[NUM_TENANTS];
    int unsigned slverr_before[NUM_TENANTS];
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tb_tests_release_pkg::usage_of(env, t, usage_before[t], bytes_before[t]);
      env.read_counter(t, CNT_JOB_ERRORS, jobs_before[t]);
      env.read_counter(t, CNT_ERR_MEMORY, memory_before[t]);
      slverr_before[t] = env.master[t].slverr_seen;
      writes.push_back(tb_tests_cold_pkg::random_line_write(env, t, env.page_of(t, SPARE_TIGHT), 11));
      writes.push_back(tb_tests_cold_pkg::random_line_write(env, t, env.page_of(t, SPARE_ZERO), 2));
    end
    foreach (writes[i]) env.issue(writes[i]);
    for (int t = 0; t < NUM_TENANTS; t++)
      env.issue(env.new_txn(t, 1'b0, env.page_of(t, SPARE_COLD), 64 * 30, 0));
    tb_tests_cold_pkg::wait_quiet(env, name);
    foreach (writes[i])
      if (writes[i].resp_seen != RESP_SLVERR)
        tb_error($sformatf("%s: %s needs a chunk under the fence and ended OKAY", name,
                           writes[i].describe()));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      longint unsigned jobs;
      longint unsigned memory;
      env.read_counter(t, CNT_JOB_ERRORS, jobs);
      env.read_counter(t, CNT_ERR_MEMORY, memory);
      if (jobs - jobs_before[t] != 3)
        tb_error($sformatf("%s: tenant %0d JOB_ERRORS rose by %0d for a relayout, a first write and a promotion under the fence",
                           name, t, jobs - jobs_before[t]));
      if (memory - memory_before[t] != env.master[t].slverr_seen - slverr_before[t])
        tb_error($sformatf("%s: tenant %0d ERR_MEMORY rose by %0d for %0d SLVERR responses", name,
                           t, memory - memory_before[t], env.master[t].slverr_seen - slverr_before[t]));

      // Refused before they took anything, so the figures are as they were
      tb_tests_release_pkg::expect_usage(env, t, usage_before[t], bytes_before[t], name);
    end
  endtask

  task automatic test_alloc_write_error(tb_env env);
    string name = "alloc_write_error";
    longint unsigned space_errors;
    longint unsigned skipped;
    longint unsigned job_errors;
    longint unsigned memory_errors;
    longint unsigned promotions;
    longint unsigned relayouts;
    int unsigned slverr_count;
    int unsigned slverr_before;
    int problems;
    bit [31:0] status;
    bit [DATA_W-1:0] control;

    env.watchdog_cycles = 200000;
    tb_tests_cold_pkg::cold_wait_cycles = 200000;
    env.data_limit = env.data_base + CHURN_FRAMES;
    env.write_reg(REG_DATA_LIMIT, env.data_limit);
    env.program_tenants(64, 16'h100);
    tb_tests_cold_pkg::preload_cold_tenants(env, NUM_TENANTS);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int page = 16; page < 20; page++)
        env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, page)));
      env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, SPARE_TIGHT)));
    end
    env.wait_idle();
    env.write_reg(REG_IRQ_STATUS, '1);
    env.write_reg(REG_IRQ_ENABLE, (32'(1) << IRQ_META_ERR) | (32'(1) << IRQ_ALLOC_FENCE));

    // Without errors the lists in DRAM must account for every chunk
    fork
      churn(env, 0, CHURN_OPS, 0);
      churn(env, 1, CHURN_OPS, 0);
      churn(env, 2, CHURN_OPS, 0);
      churn(env, 3, CHURN_OPS, 0);
    join
    tb_tests_cold_pkg::wait_quiet(env, name);
    env.flush_block();
    check_ownership(env, {name, " before errors"}, 1'b1, problems);
    env.dram.dump($sformatf("%s/dram_flush0.img", env.out_dir));
    env.resume_jobs();
    expect_status(env, ST_ALLOC_FENCED, 1'b0, {name, " before errors"});

    // Errors on records and chunk headers only, never on the control block
    env.model.errors_expected = 1'b1;
    env.dram.alloc_error_low = '{longint'(env.rec_base) << 12, longint'(env.data_base) << 12};
    env.dram.alloc_error_high = '{longint'(env.ctrl_base) << 12, longint'(env.data_limit) << 12};
    env.dram.alloc_write_error_rate = ALLOC_WRITE_ERROR_RATE;
    fork
      churn(env, 0, CHURN_OPS, 1);
      churn(env, 1, CHURN_OPS, 1);
      churn(env, 2, CHURN_OPS, 1);
      churn(env, 3, CHURN_OPS, 1);
    join
    tb_tests_cold_pkg::wait_quiet(env, name);
    $display("%s: %0d allocator writes answered with an error, the first at cycle %0d", name,
             env.dram.alloc_write_errors, env.dram.alloc_write_error_first);
    if (env.dram.alloc_write_errors == 0) begin
      tb_error($sformatf("%s: no allocator write failed", name));
      return;
    end

    // Fenced: status, interrupt, and a FLUSH that leaves no image to restore
    env.read_reg(REG_STATUS, status);
    $display("%s: STATUS %08h after the errors", name, status);
    expect_status(env, ST_META_ERR, 1'b1, {name, " fenced"});
    expect_status(env, ST_ALLOC_FENCED, 1'b1, {name, " fenced"});
    expect_irq(env, IRQ_META_ERR, 1'b1, {name, " fenced"});
    expect_irq(env, IRQ_ALLOC_FENCE, 1'b1, {name, " fenced"});
    if (!env.ctl.irq) tb_error($sformatf("%s: no interrupt with META_ERR and ALLOC_FENCE enabled", name));
    env.flush_block();
    control = env.dram.peek(longint'(env.ctrl_base) << 6);
    if (control[31:0] != 0)
      tb_error($sformatf("%s: FLUSH under the fence wrote the magic word %08h", name, control[31:0]));
    check_ownership(env, {name, " fenced"}, 1'b0, problems);
    env.resume_jobs();

    // The interrupt is not raised again while the fence holds, even on further errors
    env.write_reg(REG_IRQ_STATUS, '1);
    env.dram.alloc_write_error_rate = 10000;
    fenced_jobs(env, {name, " jobs under the fence"});
    env.dram.alloc_write_error_rate = 0;
    expect_irq(env, IRQ_ALLOC_FENCE, 1'b0, {name, " errors while fenced"});
    expect_status(env, ST_ALLOC_FENCED, 1'b1, {name, " errors while fenced"});
    expect_status(env, ST_MIG_ERR, 1'b1, {name, " jobs failed under the fence"});

    // Counters over the whole error phase
    counter_sum(env, CNT_ERR_SPACE, space_errors);
    counter_sum(env, CNT_PROMO_SKIPPED, skipped);
    counter_sum(env, CNT_JOB_ERRORS, job_errors);
    counter_sum(env, CNT_ERR_MEMORY, memory_errors);
    counter_sum(env, CNT_PROMOTIONS, promotions);
    counter_sum(env, CNT_RELAYOUTS, relayouts);
    host_errors(env, slverr_count);
    $display("%s: %0d promotions, %0d relayouts, JOB_ERRORS %0d, ERR_MEMORY %0d, ERR_SPACE %0d, PROMO_SKIPPED %0d, %0d host SLVERR",
             name, promotions, relayouts, job_errors, memory_errors, space_errors, skipped,
             slverr_count);
    if (space_errors != 0 || skipped != 0)
      tb_error($sformatf("%s: ERR_SPACE %0d and PROMO_SKIPPED %0d with no space or quota short", name,
                         space_errors, skipped));
    if (memory_errors != slverr_count)
      tb_error($sformatf("%s: ERR_MEMORY adds up to %0d, %0d requests got SLVERR", name,
                         memory_errors, slverr_count));

    // Every tenant's data, with the lines of failed writes left undefined
    for (int t = 0; t < NUM_TENANTS; t++) env.read_back(t, env.page_of(t, 0), 48);
    env.wait_idle();

    // The fenced image cannot be restored, and INIT lifts the fence
    env.model.ready = 1'b0;
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE");
    expect_status(env, ST_RESTORE_ERR, 1'b1, {name, " RESTORE of the fenced flush"});
    expect_status(env, ST_READY, 1'b0, {name, " RESTORE of the fenced flush"});
    expect_status(env, ST_ALLOC_FENCED, 1'b1, {name, " RESTORE of the fenced flush"});
    env.init_block();
    expect_status(env, ST_ALLOC_FENCED, 1'b0, {name, " after INIT"});

    // Usable again: first writes, relayouts and splits with no error
    host_errors(env, slverr_before);
    counter_sum(env, CNT_JOB_ERRORS, job_errors);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int page = 0; page < 4; page++)
        env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, page)));
      for (int page = 4; page < 8; page++)
        env.issue(tb_tests_isolation_pkg::one_line(env, t, env.page_of(t, page), page, env.rng.wide()));
    end
    env.wait_idle();
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int page = 0; page < 4; page++)
        env.issue(tb_tests_cold_pkg::random_line_write(env, t, env.page_of(t, page), 3 * page));
    tb_tests_cold_pkg::wait_quiet(env, {name, " after INIT"});
    for (int t = 0; t < NUM_TENANTS; t++) env.read_back(t, env.page_of(t, 0), 8);
    env.wait_idle();
    host_errors(env, slverr_count);
    if (slverr_count != slverr_before)
      tb_error($sformatf("%s: %0d requests got SLVERR after INIT", name, slverr_count - slverr_before));
    begin
      longint unsigned later;
      counter_sum(env, CNT_JOB_ERRORS, later);
      if (later != job_errors)
        tb_error($sformatf("%s: %0d jobs failed after INIT", name, later - job_errors));
    end
    env.flush_block();
    check_ownership(env, {name, " after INIT"}, 1'b1, problems);
    env.resume_jobs();
  endtask

  task automatic run_jobs_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "job_starve_other": test_job_starve_other(env);
      "job_starve_own": test_job_starve_own(env);
      "alloc_write_error": test_alloc_write_error(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
