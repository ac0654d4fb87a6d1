// Top-level tests of the four proved properties on traces longer than the proofs reach
package tb_tests_props_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  typedef bit [DATA_W-1:0] line_map_t[longint];

  // Page release registers
  localparam bit [15:0] REG_RELEASE_NEXT = 16'h05c;
  localparam int ST_RELEASE_BUSY = 10;

  // Stimulus helpers

  // Every request of the port has passed its address handshake
  task automatic wait_accepted(tb_env env, int port);
    while (env.master[port].outstanding !=
           env.master[port].reads.size() + env.master[port].writes.size())
      env.cycles(1);
  endtask

  function automatic axi_txn full_lines(tb_env env, int port, longint unsigned hpn, int line,
                                        int beats);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 64 * line, beats - 1);
    for (int k = 0; k < beats; k++) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  function automatic axi_txn line_reads(tb_env env, int port, longint unsigned hpn, int line,
                                        int beats);
    return env.new_txn(port, 1'b0, hpn, 64 * line, beats - 1);
  endfunction

  // A few REP8 lines in a page of zeros, which needs a chunk of 64 to 256 B
  function automatic axi_txn sparse_page(tb_env env, int port, longint unsigned hpn, int lines);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) t.wdata[k] = '0;
    for (int i = 0; i < lines; i++)
      t.wdata[env.rng.range(0, 63)] = tb_tests_cold_pkg::repeat_word(env.rng.next());
    return t;
  endfunction

  function automatic axi_txn page_of_kind(tb_env env, int port, longint unsigned hpn, int kind);
    case (kind % 5)
      0: return tb_tests_release_pkg::raw_page(env, port, hpn);
      1: return tb_tests_isolation_pkg::tight_page(env, port, hpn);
      2: return tb_tests_cold_pkg::candidate_page(env, port, hpn, tb_tests_cold_pkg::CANDIDATE_PLAIN);
      3: return sparse_page(env, port, hpn, 2);
      default: return sparse_page(env, port, hpn, 9);
    endcase
  endfunction

  // A release in progress: the pages below released_below are done, and kept holds the lines of
  // the range as they were at the CTRL write, for reads that may fall before the release
  class release_state;
    longint unsigned released_below;
    line_map_t kept;

    function void keep_pages(tb_env env, int t, longint unsigned first, longint unsigned limit);
      for (longint unsigned hpn = first; hpn < limit; hpn++)
      for (longint unsigned line = 0; line < 64; line++) begin
        longint key = env.model.line_key(t, (hpn << 12) + 64 * line);
        kept[key] = env.model.line_data.exists(key) ? env.model.line_data[key] : '0;
      end
    endfunction

    function void allow_old(tb_env env, axi_txn t);
      int beats = int'(t.len) + 1;
      t.alt_data.delete();
      for (int k = 0; k < beats; k++) begin
        longint key = env.model.line_key(t.port, beat_addr(t, k) & ~64'd63);
        t.alt_data.push_back(kept.exists(key) ? kept[key] : '0);
      end
    endfunction
  endclass

  task automatic print_jobs(tb_env env, string name);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tb_tests_cold_pkg::job_counts_t counts;
      longint unsigned usage;
      longint unsigned chunk_bytes;
      tb_tests_cold_pkg::job_counts(env, t, counts);
      tb_tests_cold_pkg::read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), usage);
      tb_tests_cold_pkg::read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), chunk_bytes);
      $display(
          "%s: tenant %0d promotions %0d, relayouts %0d, demotions %0d, abandoned %0d, job errors %0d, USAGE %0d, CHUNK_BYTES %0d",
          name, t, counts.promotions, counts.relayouts, counts.demotions, counts.abandoned,
          counts.job_errors, usage, chunk_bytes);
    end
  endtask

  // Pages 0 to 15 of every tenant start COLD, with no demotion
  task automatic preload_cold_all(tb_env env, longint unsigned pages);
    env.program_tenants(pages, 16'h100);
    tb_tests_cold_pkg::preload_cold_tenants(env, NUM_TENANTS);
  endtask

  // Long same-ID sequences

  // Requests accepted and not yet answered on each port, at most
  class flight_monitor;
    int peak[NUM_TENANTS];
    bit stop;

    task automatic run(tb_env env);
      while (!stop) begin
        @(negedge env.ctl.clk);
        for (int p = 0; p < NUM_TENANTS; p++) begin
          int accepted = env.master[p].reads.size() + env.master[p].writes.size();
          if (accepted > peak[p]) peak[p] = accepted;
        end
      end
    endtask
  endclass

  // Two 8-beat reads of IDs 0 and 1 park on a COLD page nobody else touches. Then the tenant is
  // disabled, and a run of requests on the same IDs must get SLVERR behind the parked reads.
  task automatic disabled_run(tb_env env, int port, semaphore enables, output bit parked_then);
    axi_txn parked[2];
    wait_accepted(env, port);
    for (int id = 0; id < 2; id++) begin
      parked[id] = line_reads(env, port, env.page_of(port, 12 + port % 4), 8 * id, 8);
      parked[id].id = HOST_ID_W'(id);
      env.master[port].push(parked[id]);
    end
    wait_accepted(env, port);
    enables.get();
    env.enable_tenants(env.model.tenant_en & ~(NUM_TENANTS'(1) << port));
    env.cycles(8);
    parked_then = parked[0].t_done == 0 && parked[1].t_done == 0;
    for (int i = 0; i < 24; i++) begin
      axi_txn t = env.random_txn(port, env.rng.percent(50),
                                 env.page_of(port, int'(env.rng.range(16, 31))));
      env.master[port].push(t);
    end
    wait_accepted(env, port);
    env.cycles(8);
    env.enable_tenants(env.model.tenant_en | (NUM_TENANTS'(1) << port));
    env.cycles(8);
    enables.put();
  endtask

  task automatic same_id_port(tb_env env, int port, int requests, int limit, int disable_at,
                              semaphore enables, output bit parked_then);
    parked_then = 1'b0;
    for (int i = 0; i < requests; i++) begin
      axi_txn t;
      int pick = int'(env.rng.range(0, 99));
      bit write = env.rng.percent(40);
      if (i == disable_at) disabled_run(env, port, enables, parked_then);
      if (pick < 6) begin
        t = env.random_txn(port, write,
                           env.page_of((port + 1) % NUM_TENANTS, int'(env.rng.range(16, 31))), 2);
      end else if (pick < 10) begin
        t = env.random_txn(port, write, env.page_of(port, int'(env.rng.range(16, 31))), 2);
        t.addr[HOST_ADDR_W-1:36] = 4'(env.rng.range(1, 15));
      end else if (pick < 13) begin
        t = env.random_txn(port, write, env.page_of(port, int'(env.rng.range(16, 31))), 2);
        t.burst = BURST_FIXED;
        t.addr  = t.addr & ~((HOST_ADDR_W'(1) << t.size) - 1);
      end else if (pick < 45) begin
        t = env.random_txn(port, write, env.page_of(port, int'(env.rng.range(0, 11))), 2);
      end else begin
        t = env.random_txn(port, write, env.page_of(port, int'(env.rng.range(16, 31))), 2);
      end
      while (env.master[port].outstanding >= limit) env.cycles(1);
      env.master[port].push(t);
    end
  endtask

  // IDs 0 and 1 only, slow DRAM and R and B backpressure keep every tracker of a tenant taken
  // with more requests queued behind them. COLD pages park in mid-sequence, and SLVERR requests
  // (partition, 64 GiB, FIXED, disabled tenant) sit between OKAY ones of the same ID.
  task automatic test_same_id_full(tb_env env);
    int requests = 250;
    int limit = 56;
    int caps[NUM_TENANTS];
    semaphore enables = new(1);
    flight_monitor monitor = new();
    bit parked_then[NUM_TENANTS];
    preload_cold_all(env, 64);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      caps[t] = env.seed % 2 == 0 ? (t == 0 ? 32 : 0) : 8;
      env.write_reg(env.tenant_reg(t, TREG_SHARED_TRK_CAP), 32'(caps[t]));
    end
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int page = 16; page < 32; page++) env.issue(page_of_kind(env, t, env.page_of(t, page), page));
    env.wait_idle();

    // Short bursts, so the 64-line buffers of a tenant hold more requests than its trackers
    env.id_max = 1;
    env.wrap_percent = 4;
    env.dram.base_latency = 100;
    env.dram.extra_latency = 100;
    foreach (env.master[p]) begin
      env.master[p].rready_percent = 50;
      env.master[p].bready_percent = 50;
    end
    env.watchdog_cycles = 100000;
    $display("same_id_full: traffic from cycle %0d", tb_cycle);
    fork
      monitor.run(env);
      begin
        fork
          same_id_port(env, 0, requests, limit, -1, enables, parked_then[0]);
          same_id_port(env, 1, requests, limit, -1, enables, parked_then[1]);
          same_id_port(env, 2, requests, limit, 80, enables, parked_then[2]);
          same_id_port(env, 3, requests, limit, 170, enables, parked_then[3]);
        join
        env.wait_idle();
        monitor.stop = 1'b1;
      end
    join
    $display("same_id_full: traffic done at cycle %0d", tb_cycle);
    foreach (env.master[p]) begin
      env.master[p].rready_percent = 100;
      env.master[p].bready_percent = 100;
    end

    for (int p = 0; p < NUM_TENANTS; p++) begin
      $display("same_id_full: port %0d shared cap %0d, at most %0d requests accepted and unanswered, %0d of %0d requests SLVERR",
               p, caps[p], monitor.peak[p], env.model.port_errors[p], env.master[p].completed);
      if (monitor.peak[p] < 16 + caps[p])
        tb_error($sformatf("same_id_full: port %0d never had its %0d trackers taken (peak %0d)", p,
                           16 + caps[p], monitor.peak[p]));
    end
    for (int p = 2; p < NUM_TENANTS; p++) begin
      if (parked_then[p]) cover_hit("tenant disabled behind parked same-ID reads");
      else $display("same_id_full: port %0d parked reads had finished before the disable", p);
    end
    env.check_port_errors();
    print_jobs(env, "same_id_full");
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 32);
    env.wait_idle();
  endtask

  // Jobs of every kind under traffic

  // Clusters of ten requests on one page, a write in the middle, so that reads of the page are
  // in flight when the write starts its job and when the job asks for the hold
  task automatic hammer_port(tb_env env, int port, int requests, release_state releasing);
    int issued = 0;
    while (issued < requests) begin
      axi_txn t;
      int pick = int'(env.rng.range(0, 99));
      int page;
      if (pick < 25) page = int'(env.rng.range(0, 15));
      else if (pick < 45) page = int'(env.rng.range(16, 23));
      else if (pick < 60) page = int'(env.rng.range(24, 31));
      else if (pick < 75) page = int'(env.rng.range(32, 39));
      else page = int'(env.rng.range(64, 71));

      for (int k = 0; k < 10 && issued < requests; k++) begin
        bit write = k == 4 || (k > 4 && env.rng.percent(15));

        // Tenant 1 writes a page under release only once it is released, and a read before that
        // may see the page before the release
        if (port == 1 && page >= 32 && page < 40 && env.page_of(1, page) >= releasing.released_below)
          write = 1'b0;
        if (write && page >= 16 && page < 24 && k == 4)
          t = tb_tests_cold_pkg::random_line_write(env, port, env.page_of(port, page),
                                                   int'(env.rng.range(0, 63)));
        else t = env.random_txn(port, write, env.page_of(port, page), 4);
        if (port == 1 && page >= 32 && page < 40 && env.page_of(1, page) >= releasing.released_below)
          releasing.allow_old(env, t);
        while (env.master[port].outstanding >= 24) env.cycles(1);
        env.master[port].push(t);
        issued++;
      end
    end
    $display("jobs_hammer: port %0d issued its last request at cycle %0d", port, tb_cycle);
  endtask

  // Promotions of preloaded COLD pages, relayouts of 1 KB pages, first writes to ZERO pages,
  // demotions and a page release all hold pages while every port hammers those same pages
  task automatic test_jobs_hammer(tb_env env);
    int pages = 128;
    int requests = 250;
    longint unsigned first;
    release_state releasing = new();
    bit [31:0] status;
    bit [31:0] next;
    bit ok;
    preload_cold_all(env, pages);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int page = 16; page < 24; page++)
        env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, page)));
      for (int page = 32; page < 40; page++)
        env.issue(tb_tests_release_pkg::raw_page(env, t, env.page_of(t, page)));
      for (int page = 64; page < 72; page++)
        env.issue(tb_tests_cold_pkg::candidate_page(env, t, env.page_of(t, page),
                                                    tb_tests_cold_pkg::CANDIDATE_PLAIN));
    end
    env.wait_idle();

    // The first epoch after RESTORE only clears. A read in region 0 between the two epochs keeps
    // it, so the second one queues demotions in region 1 alone. Two tokens per tenant let the
    // scan end while most of its demotions still wait for a buffer.
    for (int t = 0; t < NUM_TENANTS; t++) tb_tests_cold_pkg::set_tokens(env, t, 2);
    tb_tests_cold_pkg::epoch(env);
    tb_tests_cold_pkg::wait_scan(env, "jobs_hammer, first epoch", ok);
    if (!ok) return;
    for (int t = 0; t < NUM_TENANTS; t++) env.issue(line_reads(env, t, env.page_of(t, 16), 0, 1));
    env.wait_idle();
    tb_tests_cold_pkg::epoch(env);
    tb_tests_cold_pkg::wait_scan(env, "jobs_hammer, second epoch", ok);
    if (!ok) return;

    first = env.page_of(1, 32);
    releasing.released_below = first;
    releasing.keep_pages(env, 1, first, first + 8);
    tb_tests_release_pkg::start_release(env, 1, first, first + 8);
    env.watchdog_cycles = 100000;
    env.dram.extra_latency = 200;
    fork
      hammer_port(env, 0, requests, releasing);
      hammer_port(env, 1, requests, releasing);
      hammer_port(env, 2, requests, releasing);
      hammer_port(env, 3, requests, releasing);
      begin
        longint start = tb_cycle;
        forever begin
          env.read_reg(REG_STATUS, status);
          env.read_reg(REG_RELEASE_NEXT, next);
          if (!status[ST_RELEASE_BUSY]) break;
          if (next[23:0] > releasing.released_below) begin
            releasing.released_below = next[23:0];
            $display("jobs_hammer: RELEASE_NEXT %0h at cycle %0d", next[23:0], tb_cycle);
          end
          if (tb_cycle - start > 200000) begin
            tb_error("jobs_hammer: RELEASE_BUSY set for 200,000 cycles");
            break;
          end
          env.cycles(10);
        end
        releasing.released_below = first + 8;
        $display("jobs_hammer: release of 8 pages ended after %0d cycles", tb_cycle - start);
      end
    join
    env.dram.extra_latency = 16;
    tb_tests_cold_pkg::wait_quiet(env, "jobs_hammer");
    print_jobs(env, "jobs_hammer");
    tb_tests_release_pkg::expect_released(env, 1, 8, "jobs_hammer");
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tb_tests_cold_pkg::job_counts_t counts;
      tb_tests_cold_pkg::job_counts(env, t, counts);
      if (counts.promotions == 0 || counts.relayouts == 0 ||
          counts.demotions + counts.abandoned == 0)
        tb_error($sformatf(
                 "jobs_hammer: tenant %0d ran %0d promotions, %0d relayouts and %0d demotions",
                 t, counts.promotions, counts.relayouts, counts.demotions + counts.abandoned));
      if (counts.job_errors != 0)
        tb_error($sformatf("jobs_hammer: tenant %0d JOB_ERRORS %0d", t, counts.job_errors));
    end

    // The COLD pages left are checked in the image, so only the others are read back here
    for (int p = 0; p < NUM_TENANTS; p++) begin
      env.read_back(p, env.page_of(p, 16), 24);
      env.read_back(p, env.page_of(p, 64), 8);
    end
    env.wait_idle();
  endtask

  // Allocator churn

  // Each round lays out pages of five kinds, demotes them, promotes half, overflows some and
  // releases others, in a data area small enough that the rounds only fit if every free returns
  // its chunk and merges it
  task automatic test_alloc_churn(tb_env env);
    int pages = 8;
    int rounds = 2;
    longint unsigned frames = 32;
    longint unsigned usage;
    longint unsigned chunk_bytes;
    bit ok;
    env.data_limit = env.data_base + 32'(frames);
    env.write_reg(REG_DATA_LIMIT, env.data_limit);
    env.setup(64);

    // B arrives 200 to 600 cycles after a write, so a freed chunk is often handed out again while
    // the writes of its free still wait
    env.dram.write_latency = 200;
    env.dram.write_extra = 400;
    tb_tests_cold_pkg::cold_wait_cycles = 120000;
    for (int t = 0; t < NUM_TENANTS; t++) tb_tests_cold_pkg::set_tokens(env, t, 3);
    for (int round = 0; round < rounds; round++) begin
      string name = $sformatf("alloc_churn round %0d", round);
      for (int t = 0; t < NUM_TENANTS; t++)
        for (int page = 0; page < pages; page++)
          env.issue(page_of_kind(env, t, env.page_of(t, page), page + round + t));
      env.wait_idle();

      // Two epochs demote three pages per tenant, the first after INIT only clears
      tb_tests_cold_pkg::epoch(env);
      tb_tests_cold_pkg::wait_scan(env, name, ok);
      if (!ok) return;
      tb_tests_cold_pkg::epoch(env);
      tb_tests_cold_pkg::wait_scan(env, name, ok);
      if (!ok) return;
      tb_tests_cold_pkg::wait_quiet(env, name);

      // Promotions of half, overflows of a 1 KB page, and releases
      for (int t = 0; t < NUM_TENANTS; t++)
        for (int page = 0; page < pages / 2; page++)
          env.issue(line_reads(env, t, env.page_of(t, page), int'(env.rng.range(0, 63)), 1));
      env.wait_idle();
      for (int t = 0; t < NUM_TENANTS; t++)
        env.issue(tb_tests_cold_pkg::random_line_write(env, t, env.page_of(t, 0), 5, 3));
      tb_tests_cold_pkg::wait_quiet(env, name);
      tb_tests_release_pkg::release_range(env, round % NUM_TENANTS, env.page_of(round % 4, 6),
                                          env.page_of(round % 4, pages), name, ok);
      if (!ok) return;
      tb_tests_release_pkg::release_range(env, (round + 2) % NUM_TENANTS,
                                          env.page_of((round + 2) % 4, 0),
                                          env.page_of((round + 2) % 4, 3), name, ok);
      if (!ok) return;

      env.flush_block();
      env.dram.dump($sformatf("%s/dram_flush%0d.img", env.out_dir, round));
      env.resume_jobs();
      print_jobs(env, name);
    end

    // Everything released: no chunk and no charge is left, and the whole area is free again
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tb_tests_release_pkg::release_range(env, t, env.page_of(t, 0), env.page_of(t, 64),
                                          "alloc_churn, final release", ok);
      if (!ok) return;
    end
    for (int t = 0; t < NUM_TENANTS; t++)
      tb_tests_release_pkg::expect_usage(env, t, 0, 0, "alloc_churn, all released");
    env.flush_block();
    begin
      longint unsigned free_bytes = tb_tests_isolation_pkg::flushed_free_bytes(env);
      $display("alloc_churn: free bytes %0d of %0d after the final release", free_bytes,
               frames * 4096);
      if (free_bytes != frames * 4096)
        tb_error($sformatf("alloc_churn: free bytes %0d after every page was released, area %0d",
                           free_bytes, frames * 4096));
    end
    env.resume_jobs();

    // The freed space serves again
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int page = 0; page < pages; page++)
        env.issue(page_of_kind(env, t, env.page_of(t, page), page));
    env.wait_idle();
    for (int t = 0; t < NUM_TENANTS; t++) env.read_back(t, env.page_of(t, 0), pages);
    env.wait_idle();
    print_jobs(env, "alloc_churn, end");
  endtask

  // Grant and fill waits at unequal and equal weights

  class wait_state;
    bit paused;
    bit reading;
    axi_txn lone_writes[$];
  endclass

  // Three single-line reads in flight over pages far beyond the translation cache, one per miss
  // register, so a read's wait for its fill is the block's and not its own queue's
  task automatic fill_reader(tb_env env, tb_tests_isolation_pkg::meta_monitor monitor, int port,
                             int first, int pages, wait_state state);
    while (!env.stop_traffic) begin
      longint unsigned hpn = env.page_of(port, int'(env.rng.range(first, pages - 1)));
      axi_txn t = line_reads(env, port, hpn, int'(env.rng.range(0, 63)), 1);
      state.reading = 1'b0;
      while (state.paused) env.cycles(1);
      state.reading = 1'b1;
      while (env.master[port].ar_queue.size() + env.master[port].reads.size() >= 3) env.cycles(1);
      monitor.reads[port].push_back(t);
      env.master[port].push(t);
    end
    state.reading = 1'b0;
  endtask

  // Reads of up to 16 lines anywhere, and writes of whole nonzero lines into raw pages, so the
  // tenant's writes need no field update
  task automatic saturator(tb_env env, int port, int pages, int raw_first, int raw_pages);
    while (!env.stop_traffic) begin
      axi_txn t;
      int beats = int'(env.rng.range(1, 16));
      int line = int'(env.rng.range(0, 64 - beats));
      if (env.rng.percent(35))
        t = full_lines(env, port, env.page_of(port, raw_first + int'(env.rng.range(0, raw_pages - 1))),
                       line, beats);
      else if (env.rng.percent(50))
        t = line_reads(env, port, env.page_of(port, raw_first + int'(env.rng.range(0, raw_pages - 1))),
                       line, beats);
      else t = line_reads(env, port, env.page_of(port, int'(env.rng.range(0, pages - 1))), line, beats);
      while (env.master[port].outstanding >= 48) env.cycles(1);
      env.master[port].push(t);
    end
  endtask

  // A random line into a 1 KB page overflows it, so a rewrite job runs in the background
  task automatic overflower(tb_env env, int port, int tight_first, int tight_pages);
    while (!env.stop_traffic) begin
      env.master[port].push(tb_tests_cold_pkg::random_line_write(
          env, port, env.page_of(port, tight_first + int'(env.rng.range(0, tight_pages - 1))),
          int'(env.rng.range(0, 63))));
      env.cycles(int'(env.rng.range(1500, 3000)));
    end
  endtask

  // Every 2,500 cycles tenant 0 stops reading, and once nothing of it is left in the block it
  // writes 16 whole lines into one of its raw pages
  task automatic lone_writer(tb_env env, int raw_first, int raw_pages, wait_state state,
                             longint window_end);
    while (tb_cycle + 4000 < window_end) begin
      axi_txn t;
      env.cycles(2500);
      state.paused = 1'b1;
      while (state.reading || env.master[0].outstanding > 0) env.cycles(1);
      t = full_lines(env, 0, env.page_of(0, raw_first + int'(env.rng.range(0, raw_pages - 1))),
                     16 * int'(env.rng.range(0, 3)), 16);
      state.lone_writes.push_back(t);
      env.master[0].push(t);
      while (t.t_done == 0) env.cycles(1);
      state.paused = 1'b0;
    end
  endtask

  task automatic grant_phase(tb_env env, int weights[NUM_TENANTS], string name, int pages,
                             longint window);
    tb_tests_isolation_pkg::meta_monitor monitor = new();
    wait_state state = new();
    longint window_end;
    for (int t = 0; t < NUM_TENANTS; t++) env.set_weight(t, weights[t]);
    env.dram.beats_by_tenant = '{default: 0};
    env.dram.beats_total = 0;
    env.dram.measure_from = tb_cycle;
    env.dram.measure_to = tb_cycle + window;
    env.dram.max_read_latency = '{default: 0};
    env.dram.max_write_latency = '{default: 0};
    env.stop_traffic = 1'b0;
    env.dram.log_ar = 1'b1;
    window_end = tb_cycle + window;
    fork
      monitor.run(env);
      fill_reader(env, monitor, 0, 64, pages, state);
      lone_writer(env, 16, 16, state, window_end);
      saturator(env, 1, pages, 16, 16);
      saturator(env, 2, pages, 16, 16);
      saturator(env, 3, pages, 16, 16);
      overflower(env, 1, 0, 8);
      overflower(env, 2, 0, 8);
      overflower(env, 3, 0, 8);
      begin
        while (tb_cycle < window_end) env.cycles(100);
        env.stop_traffic = 1'b1;
        wait_accepted(env, 0);
        while (env.master[0].reads.size() > 0) env.cycles(1);
        monitor.stop = 1'b1;
      end
    join
    env.wait_idle();
    env.dram.log_ar = 1'b0;
    env.dram.ar_log.delete();

    $display("%s: tenant 0 %0d fills, worst wait %0d cycles from AR to its fill, mean %.1f, longest stall of its misses %0d",
             name, monitor.fills[0], monitor.worst_wait[0],
             monitor.fills[0] == 0 ? 0.0 : real'(monitor.total_wait[0]) / real'(monitor.fills[0]),
             monitor.worst_stall[0]);
    begin
      longint fill = tb_bounds_pkg::fill_bound(weights, 0) + env.dram.max_read_latency[0];
      longint write = tb_bounds_pkg::write_bound(weights, 0, 0, env.dram.max_read_latency[0],
                                                 env.dram.max_write_latency[0]);
      longint worst = 0;
      $display("%s: tenant 0 N %0d, fill bound F + R = %0d", name,
               tb_bounds_pkg::grant_bound(weights, 0), fill);
      $display("%s: tenant 0 %s", name,
               tb_bounds_pkg::write_bound_terms(weights, 0, 0, env.dram.max_read_latency[0],
                                                env.dram.max_write_latency[0]));
      if (monitor.fills[0] < 20)
        tb_error($sformatf("%s: tenant 0 made only %0d fills", name, monitor.fills[0]));
      if (monitor.worst_wait[0] > fill)
        tb_error($sformatf("%s: a fill of tenant 0 waited %0d cycles, bound %0d", name,
                           monitor.worst_wait[0], fill));
      foreach (state.lone_writes[i]) begin
        axi_txn t = state.lone_writes[i];
        longint latency = t.t_done - (t.t_w_done > t.t_accept ? t.t_w_done : t.t_accept);
        if (latency > worst) worst = latency;
      end
      $display("%s: tenant 0 %0d lone writes of 16 lines, worst %0d cycles to B", name,
               state.lone_writes.size(), worst);
      if (state.lone_writes.size() < 3)
        tb_error($sformatf("%s: only %0d lone writes", name, state.lone_writes.size()));
      if (worst > write)
        tb_error($sformatf("%s: a lone write of tenant 0 took %0d cycles to B, bound %0d", name,
                           worst, write));
    end
    for (int p = 0; p < NUM_TENANTS; p++)
      $display("%s: tenant %0d %0d beats in the window", name, p, env.dram.beats_by_tenant[p]);
  endtask

  // Tenant 0 reads through fills and writes alone at weight 1 while tenants 1 to 3 saturate the
  // port at weight 15 with reads, writes and rewrite jobs at the largest background share, then
  // the same at equal weights, and at unequal weights again with the smallest share
  task automatic test_grant_waits(tb_env env);
    int pages = 4096;
    int skewed[NUM_TENANTS] = '{1, 15, 15, 15};
    int equal[NUM_TENANTS] = '{default: 1};
    bit [31:0] share;
    env.watchdog_cycles = 200000;
    env.setup(pages);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int page = 0; page < 8; page++)
        env.issue(tb_tests_isolation_pkg::tight_page(env, t, env.page_of(t, page)));
      for (int page = 16; page < 32; page++)
        env.issue(tb_tests_release_pkg::raw_page(env, t, env.page_of(t, page)));
    end
    env.wait_idle();

    env.write_reg(REG_BG_SHARE, 32'h1fff);
    env.read_reg(REG_BG_SHARE, share);
    env.dram.bg_share = int'(share);
    $display("grant_waits: BG_SHARE written 0x1fff reads %0d", share);
    grant_phase(env, skewed, "grant_waits 1,15,15,15", pages, 15000);
    grant_phase(env, equal, "grant_waits 1,1,1,1", pages, 15000);

    // At the smallest share the rewrite jobs' requests wait at the limiter while the others run
    env.write_reg(REG_BG_SHARE, 32'd16);
    env.dram.bg_share = 16;
    grant_phase(env, skewed, "grant_waits 1,15,15,15 at BG_SHARE 16", pages, 15000);
    tb_tests_cold_pkg::wait_quiet(env, "grant_waits");
    for (int t = 0; t < NUM_TENANTS; t++) env.read_back(t, env.page_of(t, 0), 32);
    env.wait_idle();
  endtask

  task automatic run_props_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "same_id_full": test_same_id_full(env);
      "jobs_hammer": test_jobs_hammer(env);
      "alloc_churn": test_alloc_churn(env);
      "grant_waits": test_grant_waits(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
