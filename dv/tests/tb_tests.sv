// Top-level tests, chosen with +test=NAME
package tb_tests_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  // Keep every port busy with random traffic on its own pages
  task automatic random_traffic(tb_env env, int requests, int pages, int write_percent = 50,
                                int max_beats = 16, bit [NUM_TENANTS-1:0] ports = '1);
    fork
      begin : port0
        if (ports[0]) port_traffic(env, 0, requests, pages, write_percent, max_beats);
      end
      begin : port1
        if (ports[1]) port_traffic(env, 1, requests, pages, write_percent, max_beats);
      end
      begin : port2
        if (ports[2]) port_traffic(env, 2, requests, pages, write_percent, max_beats);
      end
      begin : port3
        if (ports[3]) port_traffic(env, 3, requests, pages, write_percent, max_beats);
      end
    join
  endtask

  task automatic port_traffic(tb_env env, int port, int requests, int pages, int write_percent,
                              int max_beats);
    for (int i = 0; i < requests; i++) begin
      longint unsigned hpn = env.page_of(port, int'(env.rng.range(0, pages - 1)));
      env.issue(env.random_txn(port, env.rng.percent(write_percent), hpn, max_beats));
    end
  endtask

  function automatic axi_txn line_write(tb_env env, int port, longint unsigned hpn, int line,
                                        bit [DATA_W-1:0] data, int beats = 1);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 64 * line, beats - 1);
    for (int k = 0; k < beats; k++) t.wdata[k] = data;
    return t;
  endfunction

  function automatic bit [DATA_W-1:0] repeat_line(bit [63:0] word);
    bit [DATA_W-1:0] line;
    for (int j = 0; j < 8; j++) line[64*j+:64] = word;
    return line;
  endfunction

  // Smoke: whole pages and single lines on every port
  task automatic test_smoke(tb_env env);
    env.setup();
    for (int p = 0; p < NUM_TENANTS; p++) begin
      env.issue(env.new_txn(p, 1'b1, env.page_of(p, 0), 0, 63));
      env.issue(env.new_txn(p, 1'b1, env.page_of(p, 1), 64 * 5, 0));
      env.issue(env.new_txn(p, 1'b0, env.page_of(p, 2), 0, 63));
    end
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 3);
    env.wait_idle();
    env.flush_with_interrupt();
    env.resume_jobs();
  endtask

  // Partition, 64 GiB and disabled-tenant errors stay on the offending port
  task automatic test_partition(tb_env env);
    // TENANT_EN set before INIT has no effect until READY
    env.program_tenants(64, 16'h100);
    env.enable_tenants('1);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      env.issue(env.new_txn(p, 1'b0, env.page_of(p, 0), 0, 0));
      env.issue(env.new_txn(p, 1'b1, env.page_of(p, 1), 0, 0));
    end
    env.wait_idle();
    env.setup(64);
    fork
      random_traffic(env, 200, 16, 50, 8, 4'b1101);
      begin
        longint unsigned base = env.model.part_base[1];
        longint unsigned limit = env.model.part_limit[1];
        for (int i = 0; i < 40; i++) begin
          longint unsigned hpn;
          case (i % 5)
            0: hpn = base - 1;
            1: hpn = limit;
            2: hpn = env.model.part_base[2] + env.rng.range(0, 8);
            3: hpn = (longint'(1) << 24) + env.rng.range(0, 255);
            default: hpn = base + env.rng.range(0, 15);
          endcase
          if (i % 5 == 3) begin
            axi_txn t = env.random_txn(1, env.rng.percent(50), base, 4);
            t.addr[39:36] = 4'(env.rng.range(1, 15));
            env.issue(t);
          end else begin
            env.issue(env.random_txn(1, env.rng.percent(50), hpn, 4));
          end
        end
      end
    join
    env.wait_idle();
    env.check_port_errors();

    // Tenant 2 disabled: its writes must leave nothing behind
    env.enable_tenants(4'b1011);
    for (int i = 0; i < 30; i++)
      env.issue(env.random_txn(2, env.rng.percent(70), env.page_of(2, env.rng.range(0, 7)), 4));
    random_traffic(env, 100, 16, 50, 8, 4'b1011);
    env.wait_idle();
    env.check_port_errors();
    env.enable_tenants(4'b1111);
    env.read_back(2, env.page_of(2, 0), 8);
    env.wait_idle();
  endtask

  // FIXED bursts are refused, exclusive accesses run as normal ones
  task automatic test_fixed_exclusive(tb_env env);
    env.setup(64);
    for (int i = 0; i < 60; i++) begin
      int port = i % NUM_TENANTS;
      axi_txn t = env.random_txn(port, env.rng.percent(50), env.page_of(port, i % 8), 8);
      if (i % 3 == 0) begin
        t.burst = BURST_FIXED;
        t.addr  = t.addr & ~((HOST_ADDR_W'(1) << t.size) - 1);
      end else begin
        t.lock = 1'b1;
      end
      env.issue(t);
    end
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 8);
    env.wait_idle();
  endtask

  // WRAP, narrow and unaligned bursts with partial strobes
  task automatic test_wrap_narrow(tb_env env);
    env.narrow_percent = 70;
    env.wrap_percent = 40;
    env.unaligned_percent = 40;
    env.partial_percent = 50;
    env.setup(64);
    random_traffic(env, 300, 6, 50, 32);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 6);
    env.wait_idle();
  endtask

  // Mixed traffic with backpressure everywhere
  task automatic test_random(tb_env env);
    env.dram.interleave = env.seed % 2 == 0;
    env.w_delay_max = 40;
    foreach (env.master[p]) begin
      env.master[p].rready_percent = 60;
      env.master[p].bready_percent = 60;
      env.master[p].addr_gap_max   = 3;
      env.master[p].w_gap_percent  = 20;
    end
    env.dram.ar_ready_percent = 70;
    env.dram.aw_ready_percent = 70;
    env.dram.w_ready_percent = 70;
    env.dram.extra_latency = 64;
    env.setup(128);
    random_traffic(env, 600, 24, 50, 16);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 24);
    env.wait_idle();
  endtask

  // Many requests in flight on few pages: conflicts, overflows and relayouts all the time
  task automatic test_hot_spot(tb_env env);
    env.max_outstanding = 48;
    env.id_max = 1;
    env.narrow_percent = 0;
    env.wrap_percent = 30;
    env.partial_percent = 0;
    env.w_delay_max = 20;
    env.data_kind = DATA_MOSTLY_SMALL;
    env.dram.extra_latency = 200;
    env.dram.write_latency = 100;
    env.dram.write_extra = 400;
    foreach (env.master[p]) begin
      env.master[p].rready_percent = 80;
      env.master[p].bready_percent = 80;
    end
    env.setup(64);
    random_traffic(env, 500, 3, 60, 4);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 3);
    env.wait_idle();
  endtask

  // Same line and same page, second request 0 to 11 cycles after the first, same and other IDs
  task automatic test_back_to_back(tb_env env);
    env.setup(64);
    env.id_max = 0;
    for (int gap = 0; gap < 12; gap++) begin
      for (int kind = 0; kind < 6; kind++) begin
        int port = (gap + kind) % NUM_TENANTS;
        longint unsigned hpn = env.page_of(port, kind);
        int line = int'(env.rng.range(0, 63));
        int other = (kind >= 3) ? (line + 1 + int'(env.rng.range(0, 62))) % 64 : line;
        bit first_write = kind % 3 != 1;
        bit second_write = kind % 3 != 2;
        axi_txn first = env.new_txn(port, first_write, hpn, 64 * line, 0);
        axi_txn second = env.new_txn(port, second_write, hpn, 64 * other, 0);
        axi_txn third = env.new_txn(port, 1'b0, hpn, 64 * line, 0);
        first.id  = 0;
        second.id = HOST_ID_W'(gap % 2);
        third.id  = 0;
        env.issue(first);
        env.cycles(gap);
        env.issue(second);
        env.issue(third);
      end
      env.wait_idle();
    end

    // Three same-ID reads on consecutive cycles, then a write and a read of one line together
    for (int p = 0; p < NUM_TENANTS; p++) begin
      for (int i = 0; i < 3; i++) env.issue(env.new_txn(p, 1'b0, env.page_of(p, 8 + i), 0, 3));
      env.issue(env.new_txn(p, 1'b1, env.page_of(p, 12), 64 * 9, 0));
      env.issue(env.new_txn(p, 1'b0, env.page_of(p, 12), 64 * 9, 0));
    end
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 13);
    env.wait_idle();
  endtask

  // Pages laid out for compressible data with no exception left, then overwritten with noise
  task automatic make_tight_page(tb_env env, int port, longint unsigned hpn);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) t.wdata[k] = repeat_line(env.rng.next());
    env.issue(t);
  endtask

  // A write withheld on one page must not hold up another tenant
  task automatic test_withheld_wdata(tb_env env);
    longint start;
    env.setup(64);
    make_tight_page(env, 0, env.page_of(0, 0));
    make_tight_page(env, 0, env.page_of(0, 1));
    env.wait_idle();

    // Overflow both pages and withhold a later write on each
    env.data_kind = DATA_RANDOM;
    env.zero_line_percent = 0;
    env.watchdog_skip[0] = 1'b1;
    for (int page = 0; page < 2; page++)
      env.issue(env.new_txn(0, 1'b1, env.page_of(0, page), 0, 7));
    for (int page = 0; page < 2; page++) begin
      axi_txn held = env.new_txn(0, 1'b1, env.page_of(0, page), 64 * 20, 0);
      held.w_withhold = 1'b1;
      env.issue(held);
    end
    env.cycles(50);

    // Tenant 1 needs rewrite jobs of its own: first writes to zero pages and overflows
    start = tb_cycle;
    make_tight_page(env, 1, env.page_of(1, 0));
    for (int i = 1; i < 9; i++) env.issue(env.new_txn(1, 1'b1, env.page_of(1, i), 64 * i, 0));
    env.issue(env.new_txn(1, 1'b1, env.page_of(1, 0), 0, 3));
    env.read_back(1, env.page_of(1, 0), 9);
    while (env.master[1].outstanding > 0 && tb_cycle - start < 20000) env.cycles(1);
    if (env.master[1].outstanding > 0)
      tb_error($sformatf("tenant 1 not done %0d cycles after tenant 0 withheld W", tb_cycle - start
               ));
    else $display("withheld_wdata: tenant 1 finished in %0d cycles", tb_cycle - start);

    // A read of another line of a page with a withheld write goes ahead, one of the held line
    // waits for the data
    begin
      axi_txn other = env.new_txn(0, 1'b0, env.page_of(0, 0), 64 * 30, 0);
      axi_txn same = env.new_txn(0, 1'b0, env.page_of(0, 0), 64 * 20, 0);
      other.id = 8'h40;
      same.id  = 8'h41;
      env.issue(other);
      env.issue(same);
      start = tb_cycle;
      while (other.t_done == 0 && tb_cycle - start < 5000) env.cycles(1);
      if (other.t_done == 0) tb_error("read of another line waited on a withheld write");
      if (same.t_done != 0)
        tb_error("read of a line with a withheld write finished before its data");
    end

    // Let the data go and finish
    foreach (env.master[0].w_queue[i]) env.master[0].w_queue[i].w_withhold = 1'b0;
    env.watchdog_skip[0] = 1'b0;
    env.wait_idle();
    env.read_back(0, env.page_of(0, 0), 2);
    env.wait_idle();
  endtask

  // One tenant holding all its trackers and buffers costs the others nothing
  task automatic test_tenant_isolation(tb_env env);
    longint start;
    env.setup(64);
    env.max_outstanding = 96;
    env.watchdog_skip[0] = 1'b1;

    // Tenant 0 stalls writes without data and reads it will not take
    env.master[0].rready_percent = 0;
    for (int i = 0; i < 48; i++) begin
      axi_txn t = env.new_txn(0, 1'b1, env.page_of(0, i % 16), 64 * (i / 16), 0);
      t.w_withhold = 1'b1;
      env.issue(t);
      env.issue(env.new_txn(0, 1'b0, env.page_of(0, 16 + i % 16), 0, 3));
    end
    env.cycles(200);

    // The others run as usual
    start = tb_cycle;
    random_traffic(env, 150, 16, 50, 8, 4'b1110);
    while ((env.master[1].outstanding > 0 || env.master[2].outstanding > 0 ||
            env.master[3].outstanding > 0) && tb_cycle - start < 40000)
      env.cycles(1);
    if (env.master[1].outstanding + env.master[2].outstanding + env.master[3].outstanding > 0)
      tb_error("tenants 1 to 3 did not finish while tenant 0 held its trackers");
    else $display("tenant_isolation: tenants 1 to 3 finished in %0d cycles", tb_cycle - start);

    env.master[0].rready_percent = 100;
    foreach (env.master[0].w_queue[i]) env.master[0].w_queue[i].w_withhold = 1'b0;
    foreach (env.master[0].aw_queue[i]) env.master[0].aw_queue[i].w_withhold = 1'b0;
    env.watchdog_skip[0] = 1'b0;
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 16);
    env.wait_idle();
  endtask

  // Memory errors reach the host as SLVERR
  task automatic test_mem_error(tb_env env);
    int unsigned errors = 0;
    env.setup(64);
    random_traffic(env, 100, 8, 70, 8);
    env.wait_idle();
    env.model.errors_expected = 1'b1;

    // Errors on tenant-data reads, then on tenant-data writes
    env.dram.class_read_error_rate[CLASS_DATA] = 2000;
    random_traffic(env, 100, 8, 20, 8);
    env.wait_idle();
    env.dram.clear_errors();
    env.dram.class_write_error_rate[CLASS_DATA] = 2000;
    random_traffic(env, 60, 8, 80, 4);
    env.wait_idle();
    env.dram.clear_errors();
    foreach (env.master[p]) errors += env.master[p].allowed_errors;
    $display("mem_error: %0d error responses seen for %0d injected", errors,
             env.dram.errors_injected);
    if (errors == 0) tb_error("no injected memory error reached a host port");
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 8);
    env.wait_idle();
  endtask

  // Errors on the reads and writes of rewrite jobs abort them and fail their parked writes
  task automatic test_job_error(tb_env env);
    bit [31:0] status;
    int unsigned errors = 0;
    env.setup(64);
    for (int p = 0; p < NUM_TENANTS; p++)
      for (int page = 0; page < 6; page++) make_tight_page(env, p, env.page_of(p, page));
    env.wait_idle();
    env.model.errors_expected = 1'b1;
    env.dram.class_read_error_rate[CLASS_MIGR] = 3000;
    env.dram.class_write_error_rate[CLASS_MIGR] = 3000;
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_TENANTS; p++) begin
        for (int page = 0; page < 6; page++) begin
          env.issue(line_write(
                    env, p, env.page_of(p, page), int'(env.rng.range(0, 63)), env.rng.wide()));
          env.issue(env.new_txn(p, 1'b0, env.page_of(p, page), 0, 63));
        end
        env.issue(line_write(env, p, env.page_of(p, 8 + round), 5, env.rng.wide()));
      end
      env.wait_idle();
    end
    env.dram.clear_errors();
    foreach (env.master[p]) errors += env.master[p].allowed_errors;
    env.read_reg(REG_STATUS, status);
    $display("job_error: %0d error responses at the hosts, %0d injected, STATUS %08h", errors,
             env.dram.errors_injected, status);
    if (env.dram.errors_injected == 0) tb_error("job_error: no job access drew an injected error");
    else if (!status[ST_MIG_ERR])
      tb_error("job_error: errors injected on job traffic but STATUS.MIG_ERR clear");
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 11);
    env.wait_idle();
  endtask

  // Flush while rewrite jobs run, check that image, then resume
  task automatic test_flush_during_relayout(tb_env env);
    bit [31:0] status;
    env.setup(64);
    for (int p = 0; p < NUM_TENANTS; p++)
      for (int page = 0; page < 4; page++) make_tight_page(env, p, env.page_of(p, page));
    env.wait_idle();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_TENANTS; p++)
      for (int page = 0; page < 4; page++)
      env.issue(line_write(env, p, env.page_of(p, page), int'(env.rng.range(0, 63)), env.rng.wide()
                ));
      env.cycles(int'(env.rng.range(20, 200)));
      $display("flush_during_relayout: round %0d flush at cycle %0d", round, tb_cycle);
      env.flush_block();
      $display("flush_during_relayout: round %0d flush done at cycle %0d", round, tb_cycle);
      env.read_reg(REG_STATUS, status);
      if (!status[ST_JOBS_PAUSED])
        tb_error($sformatf("after FLUSH STATUS.JOBS_PAUSED clear (%08h)", status));
      env.dram.dump($sformatf("%s/dram_flush%0d.img", env.out_dir, round));
      env.resume_jobs();
      env.wait_idle();
    end
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 4);
    env.wait_idle();
  endtask

  // Data survives a reset after a completed flush with the ports idle
  task automatic test_flush_restore(tb_env env);
    env.setup(64);
    random_traffic(env, 300, 12, 60, 16);
    for (int p = 0; p < NUM_TENANTS; p++) make_tight_page(env, p, env.page_of(p, 20));
    env.wait_idle();
    env.flush_block();
    env.reset_block(10);
    env.restore_block(64);
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 12);
    env.read_back(0, env.page_of(0, 20), 1);
    env.wait_idle();
    random_traffic(env, 200, 16, 50, 16);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 16);
    env.wait_idle();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_traffic(tb_env env);
    axi_txn first;
    env.setup(64);
    fork
      begin : traffic_then_reset
        fork
          random_traffic(env, 400, 8, 50, 8);
          begin
            env.cycles(int'(env.rng.range(800, 3000)));
            env.reset_block(8);
          end
        join_any
        disable fork;
      end
    join
    foreach (env.master[p]) env.master[p].abort();

    // Queued before the reset ends, so AR is valid in the first cycle out of reset
    env.reset_block(6);
    first = env.new_txn(0, 1'b0, env.page_of(0, 0), 0, 0);
    env.set_reset(1'b1);
    env.master[1].push(env.new_txn(1, 1'b1, env.page_of(1, 0), 0, 0));
    env.master[0].push(first);
    env.cycles(4);
    env.set_reset(1'b0);
    env.wait_idle();
    $display("reset_traffic: read valid from the first cycle after reset, accepted at cycle %0d",
             first.t_accept);

    // Software starts again from INIT
    env.setup(64);
    random_traffic(env, 200, 8, 50, 8);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 8);
    env.wait_idle();
  endtask

  // DRAM of random content, then the same traffic as the random test
  task automatic test_random_init(tb_env env);
    env.dram.random_fill = 1'b1;
    env.setup(128);
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 16);
    env.wait_idle();
    random_traffic(env, 300, 16, 50, 16);
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 16);
    env.wait_idle();
  endtask

  // An exception overflow while reads queue on the same page
  task automatic test_overflow_reads(tb_env env);
    env.setup(64);
    env.id_max = 7;
    for (int p = 0; p < NUM_TENANTS; p++) make_tight_page(env, p, env.page_of(p, 0));
    env.wait_idle();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NUM_TENANTS; p++) begin
        longint unsigned hpn = env.page_of(p, 0);
        env.issue(line_write(env, p, hpn, int'(env.rng.range(0, 63)), env.rng.wide()));
        for (int r = 0; r < 6; r++)
        env.issue(env.new_txn(p, 1'b0, hpn, 64 * int'(env.rng.range(0, 63)), 0));
        env.issue(env.new_txn(p, 1'b0, hpn, 0, 63));
      end
      env.wait_idle();
    end
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 1);
    env.wait_idle();
  endtask

  // An all-zero page that becomes nonzero, with reads of it in flight
  task automatic test_zero_page(tb_env env);
    env.setup(64);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      longint unsigned hpn = env.page_of(p, 3);
      env.issue(env.new_txn(p, 1'b0, hpn, 0, 63));
      env.issue(line_write(env, p, hpn, 7, '0));
      env.issue(env.new_txn(p, 1'b0, hpn, 64 * 7, 0));
      env.issue(line_write(env, p, hpn, 9, repeat_line(64'h1234_5678_9abc_def0)));
      for (int r = 0; r < 4; r++) env.issue(env.new_txn(p, 1'b0, hpn, 64 * (8 + r), 0));
      env.issue(line_write(env, p, hpn, 40, env.rng.wide()));
      env.issue(env.new_txn(p, 1'b0, hpn, 0, 63));
      env.issue(line_write(env, p, env.page_of(p, 4), 0, '0, 64));
      env.expect_layout(p, hpn, "hot", 0, 1, 2);
      env.expect_layout(p, env.page_of(p, 4), "zero");
    end
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 3), 2);
    env.wait_idle();
  endtask

  // Writes land far later than reads while relayouts free and reuse chunks
  task automatic test_slow_writes_reuse(tb_env env);
    env.dram.write_latency = 1500;
    env.dram.write_extra = 1500;
    env.dram.extra_latency = 32;
    env.max_outstanding = 24;
    env.watchdog_cycles = 100000;
    env.setup(64);
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_TENANTS; p++) begin
        for (int page = 0; page < 4; page++) begin
          if ((round + page) % 2 == 0) make_tight_page(env, p, env.page_of(p, page));
          else begin
            env.issue(line_write(
                      env, p, env.page_of(p, page), int'(env.rng.range(0, 63)), env.rng.wide(), 1));
            env.issue(env.new_txn(p, 1'b0, env.page_of(p, page), 0, 63));
          end
        end
      end
      random_traffic(env, 40, 4, 60, 8);
    end
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 4);
    env.wait_idle();
  endtask

  // No 4096-cycle window holds more background beats than BG_SHARE
  task automatic test_bg_window(tb_env env);
    int share = 128;
    void'($value$plusargs("bg_share=%d", share));
    env.dram.extra_latency = 400;
    env.dram.ar_ready_percent = 50;
    env.dram.bg_share = share;
    env.watchdog_cycles = 200000;
    env.setup(64);
    env.write_reg(REG_BG_SHARE, 32'(share));
    fork
      begin
        for (int round = 0; round < 2; round++) begin
          for (int p = 0; p < 2; p++) begin
            for (int page = 0; page < 8; page++) begin
              make_tight_page(env, p, env.page_of(p, page));
              env.issue(line_write(env, p, env.page_of(p, page), page, env.rng.wide()));
            end
          end
        end
      end
      random_traffic(env, 400, 16, 30, 8, 4'b1100);
    join
    env.wait_idle();
    $display("bg_window: %0d background beats, peak window %0d, share %0d", env.dram.bg_beats,
             env.dram.bg_window_peak, share);
    if (env.dram.bg_beats == 0)
      tb_error("no background traffic was seen, so the window was not tested");
  endtask

  // Every port reads at random as fast as it can, and we count beats at the memory port
  task automatic reader(tb_env env, int port, int pages);
    while (!env.stop_traffic) begin
      longint unsigned hpn = env.page_of(port, int'(env.rng.range(0, pages - 1)));
      env.issue(env.new_txn(port, 1'b0, hpn, 64 * int'(env.rng.range(0, 63)), 0));
    end
  endtask

  task automatic saturate_reads(tb_env env, int pages, longint window,
                                output real share[NUM_TENANTS]);
    env.max_outstanding = 32;
    env.stop_traffic = 1'b0;
    env.dram.measure_from = tb_cycle + 5000;
    env.dram.measure_to = env.dram.measure_from + window;
    fork
      reader(env, 0, pages);
      reader(env, 1, pages);
      reader(env, 2, pages);
      reader(env, 3, pages);
      begin
        while (tb_cycle < env.dram.measure_to) env.cycles(100);
        env.stop_traffic = 1'b1;
      end
    join
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++)
      share[p] = env.dram.beats_total == 0 ? 0.0 :
          100.0 * real'(env.dram.beats_by_tenant[p]) / real'(env.dram.beats_total);
  endtask

  task automatic check_share(tb_env env, string name, real share[NUM_TENANTS], bit report);
    bit pass = env.dram.beats_total > 0;
    for (int p = 0; p < NUM_TENANTS; p++) begin
      $display("%s: tenant %0d %0d beats, %.2f%%", name, p, env.dram.beats_by_tenant[p], share[p]);
      if (share[p] < 22.0 || share[p] > 28.0) pass = 1'b0;
    end
    $display("%s: %0d beats in %0d cycles, target 25%% +/- 3%% each: %s", name,
             env.dram.beats_total, env.dram.measure_to - env.dram.measure_from,
             pass ? "PASS" : "FAIL");
    if (!pass && report) tb_error($sformatf("%s: share outside 25%% +/- 3%%", name));
  endtask

  // Prewritten hot pages that fit the translation cache
  task automatic warm_pages(tb_env env, int pages);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      for (int i = 0; i < pages; i++) begin
        make_tight_page(env, p, env.page_of(p, i));
        env.expect_layout(p, env.page_of(p, i), "hot", 16, 4, 0);
      end
    end
    env.wait_idle();
  endtask

  task automatic test_fair_miss(tb_env env);
    real share[NUM_TENANTS];
    env.setup(8192);
    warm_pages(env, 32);
    saturate_reads(env, 32, 30000, share);
    check_share(env, "fairness inside the cache", share, 1'b1);
    env.dram.beats_by_tenant = '{default: 0};
    env.dram.beats_total = 0;
    saturate_reads(env, 8192, 30000, share);
    check_share(env, "fairness beyond the cache", share, 1'b1);
  endtask

  task automatic test_measure_share(tb_env env);
    real share[NUM_TENANTS];
    env.setup(64);
    warm_pages(env, 32);
    saturate_reads(env, 32, 100000, share);
    check_share(env, "measure-share", share, 1'b1);
  endtask

  // Idle read that hits the cache and a hot line
  task automatic test_measure_latency(tb_env env);
    axi_txn t;
    longint added;
    bit measured;
    env.dram.extra_latency = 0;
    env.setup(64);
    make_tight_page(env, 0, env.page_of(0, 0));
    env.wait_idle();
    env.issue(env.new_txn(0, 1'b0, env.page_of(0, 0), 64 * 3, 0));
    env.wait_idle();
    env.cycles(200);
    t = env.new_txn(0, 1'b0, env.page_of(0, 0), 64 * 5, 0);
    env.issue(t);
    env.wait_idle();
    added = (t.t_first - t.t_accept) - env.dram.last_read_latency;
    measured = env.dram.last_read_accept >= t.t_accept;
    $display(
        "measure-latency: AR to first R %0d cycles, memory model %0d cycles, added %0d, target 16: %s",
        t.t_first - t.t_accept, env.dram.last_read_latency, added,
        measured && added <= 16 ? "PASS" : "FAIL");
    if (!measured)
      tb_error("measure-latency: the measured read made no memory access, so nothing was measured");
    else if (added > 16) tb_error($sformatf("measure-latency: %0d cycles added, target 16", added));
  endtask

  // Cases from the page lock models

  // Write and read of one line, the read 0 to 3 cycles behind, W data 20 cycles late
  task automatic test_model_read_after_write(tb_env env);
    env.setup(64);
    env.id_max = 3;
    for (int p = 0; p < 2; p++) begin
      make_tight_page(env, p, env.page_of(p, 0));
      env.issue(env.new_txn(p, 1'b1, env.page_of(p, 1), 0, 63));
    end
    env.wait_idle();
    for (int gap = 0; gap < 4; gap++) begin
      for (int p = 0; p < 2; p++) begin
        for (int page = 0; page < 2; page++) begin
          axi_txn write = page == 0 ? line_write(
              env, p, env.page_of(p, 0), 0, repeat_line(env.rng.next())
          ) : line_write(
              env, p, env.page_of(p, 1), 0, env.rng.wide()
          );
          axi_txn read = env.new_txn(p, 1'b0, env.page_of(p, page), 0, 0);
          write.w_delay = 20;
          env.issue(write);
          env.cycles(gap);
          env.issue(read);
          env.wait_idle();
          if (read.t_first <= write.t_w_done)
            tb_error($sformatf(
                     "port %0d page %0d gap %0d: read data at %0d, before the W beat at %0d",
                     p,
                     page,
                     gap,
                     read.t_first,
                     write.t_w_done
                     ));
        end
      end
    end
  endtask

  // Three same-ID reads whose DRAM reads come back third first and second last
  task automatic test_model_same_id_reads(tb_env env);
    env.setup(64);
    for (int p = 0; p < 2; p++) begin
      make_tight_page(env, p, env.page_of(p, 0));
      env.wait_idle();
      env.issue(env.new_txn(p, 1'b0, env.page_of(p, 0), 0, 1));
      env.wait_idle();
      begin
        axi_txn reads[3];
        env.dram.data_read_delays = '{0, 200, 0};
        reads[0] = env.new_txn(p, 1'b0, env.page_of(p, 0), 0, 0);
        reads[1] = env.new_txn(p, 1'b0, env.page_of(p, 0), 64, 0);
        reads[2] = env.new_txn(p, 1'b0, env.page_of(p, 0), 0, 0);
        foreach (reads[i]) reads[i].id = 8'h05;
        env.issue(reads[0]);
        env.cycles(2);
        env.issue(reads[1]);
        env.cycles(1);
        env.issue(reads[2]);
        env.wait_idle();
        if (!(reads[0].t_done < reads[1].t_done && reads[1].t_done < reads[2].t_done))
          tb_error($sformatf(
                   "port %0d: same-ID reads done at %0d, %0d, %0d",
                   p,
                   reads[0].t_done,
                   reads[1].t_done,
                   reads[2].t_done
                   ));
        // The case needs at least the delayed second read to reach the DRAM
        if (env.dram.data_read_delays.size() >= 2)
          tb_error($sformatf(
                   "port %0d: only %0d of the three reads reached the DRAM",
                   p,
                   3 - env.dram.data_read_delays.size()
                   ));
        env.dram.data_read_delays.delete();
      end
    end
  endtask

  // Space, quota and watermarks

  // Every line random, so the page takes a whole 4 KB chunk
  task automatic make_raw_page(tb_env env, int port, longint unsigned hpn, bit refused = 1'b0);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) t.wdata[k] = env.rng.wide();
    t.refusal_expected = refused;
    env.issue(t);
  endtask

  task automatic random_lines(tb_env env, int port, longint unsigned hpn, int lines,
                              bit refused = 1'b0);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, lines - 1);
    for (int k = 0; k < lines; k++) t.wdata[k] = env.rng.wide();
    t.refusal_expected = refused;
    env.issue(t);
  endtask

  task automatic read_figure(tb_env env, bit [15:0] low_addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(low_addr, low);
    env.read_reg(low_addr + 4, high);
    value = {high[3:0], low};
  endtask

  task automatic write_figure(tb_env env, bit [15:0] low_addr, longint unsigned value);
    env.write_reg(low_addr, value[31:0]);
    env.write_reg(low_addr + 4, value[63:32]);
  endtask

  task automatic expect_figure(tb_env env, int t, bit [15:0] offset, longint unsigned expected,
                               string what);
    longint unsigned value;
    read_figure(env, env.tenant_reg(t, offset), value);
    if (value != expected)
      tb_error($sformatf("%s: tenant %0d reads %0d, expected %0d", what, t, value, expected));
  endtask

  task automatic expect_counter(tb_env env, int t, counter_e k, longint unsigned expected);
    longint unsigned value;
    env.read_counter(t, k, value);
    if (value != expected)
      tb_error($sformatf(
               "tenant %0d counter %s reads %0d, expected %0d", t, k.name(), value, expected));
  endtask

  // Wait for the ports while USAGE of one tenant is read over and over
  task automatic wait_idle_under_quota(tb_env env, int t, longint unsigned quota);
    longint unsigned usage;
    longint unsigned peak = 0;
    bit busy = 1'b1;
    while (busy) begin
      read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), usage);
      if (usage > peak) peak = usage;
      busy = 1'b0;
      foreach (env.master[p]) if (env.master[p].outstanding > 0) busy = 1'b1;
    end
    if (peak > quota)
      tb_error($sformatf("tenant %0d USAGE reached %0d, QUOTA %0d", t, peak, quota));
  endtask

  task automatic check_irq_bit(tb_env env, int bit_index, bit expected, string what);
    bit [31:0] status;
    bit [31:0] enable;
    env.read_reg(REG_IRQ_STATUS, status);
    env.read_reg(REG_IRQ_ENABLE, enable);
    if (status[bit_index] != expected)
      tb_error($sformatf(
               "%s: IRQ_STATUS %08h, bit %0d should be %0d", what, status, bit_index, expected));
    env.cycles(2);
    if (env.ctl.irq !== |(status & enable))
      tb_error($sformatf(
               "%s: o_irq %0b with IRQ_STATUS %08h and IRQ_ENABLE %08h",
               what,
               env.ctl.irq,
               status,
               enable
               ));
  endtask

  task automatic check_wmark(tb_env env, bit [31:0] expected, string what);
    bit [31:0] wmark;
    env.read_reg(REG_WMARK_STATUS, wmark);
    if (wmark != expected)
      tb_error($sformatf("%s: WMARK_STATUS %08h, expected %08h", what, wmark, expected));
  endtask

  // BG_SHARE written as 0 holds 16, and rewrite jobs still finish under that share
  task automatic test_min_bg_share(tb_env env);
    bit [31:0] share;
    longint start;
    env.setup(64);
    env.write_reg(REG_BG_SHARE, 32'd0);
    env.read_reg(REG_BG_SHARE, share);
    if (share != 32'd16) tb_error($sformatf("BG_SHARE written 0 reads %0d, expected 16", share));
    env.dram.bg_share = 16;

    start = tb_cycle;
    for (int p = 0; p < 2; p++)
      for (int page = 0; page < 2; page++) make_tight_page(env, p, env.page_of(p, page));
    env.wait_idle();

    // One random line overflows each page, so every write parks on a relayout
    for (int p = 0; p < 2; p++)
      for (int page = 0; page < 2; page++)
        env.issue(line_write(env, p, env.page_of(p, page), 10 + page, env.rng.wide()));
    env.issue(env.new_txn(2, 1'b0, env.page_of(2, 0), 0, 63));
    env.wait_idle();
    for (int p = 0; p < 2; p++) env.read_back(p, env.page_of(p, 0), 2);
    env.wait_idle();
    $display("min_bg_share: jobs done in %0d cycles, %0d background beats, peak window %0d",
             tb_cycle - start, env.dram.bg_beats, env.dram.bg_window_peak);
    if (env.dram.bg_beats == 0)
      tb_error("no background traffic was seen, so the share was not tested");
  endtask

  // A rewrite that would take the charge past QUOTA is refused, other tenants carry on
  task automatic test_quota_refusal(tb_env env);
    longint unsigned quota = 3 * 4096;
    env.setup(64);
    env.set_quota(0, quota);

    for (int page = 0; page < 3; page++) make_raw_page(env, 0, env.page_of(0, page));
    wait_idle_under_quota(env, 0, quota);
    expect_figure(env, 0, TREG_USAGE_LO, quota, "USAGE with three 4 KB chunks");

    // A first write to a ZERO page needs a new frame, while a raw page takes a line in place
    random_lines(env, 0, env.page_of(0, 3), 1, 1'b1);
    env.issue(line_write(env, 0, env.page_of(0, 1), 5, env.rng.wide()));
    random_traffic(env, 120, 8, 60, 8, 4'b0010);
    wait_idle_under_quota(env, 0, quota);

    env.read_back(0, env.page_of(0, 0), 4);
    env.read_back(1, env.page_of(1, 0), 8);
    wait_idle_under_quota(env, 0, quota);
    expect_figure(env, 0, TREG_USAGE_LO, quota, "USAGE after the refusal");
    expect_counter(env, 0, CNT_QUOTA_REFUSALS, 1);
    expect_counter(env, 0, CNT_ERR_SPACE, 1);
    expect_counter(env, 1, CNT_QUOTA_REFUSALS, 0);
    expect_counter(env, 1, CNT_ERR_SPACE, 0);
    env.check_port_errors();
  endtask

  // A data area of four frames, filled, refuses new chunks to every tenant
  task automatic test_space_exhausted(tb_env env);
    longint unsigned chunk_bytes;
    longint unsigned after_zero;
    env.data_limit = env.data_base + 4;
    env.write_reg(REG_DATA_LIMIT, env.data_limit);
    env.setup(64);

    // Three raw pages and one all-REP8 page, which leaves 3 KB free on tenant 0's own lists
    for (int page = 0; page < 3; page++) make_raw_page(env, 0, env.page_of(0, page));
    make_tight_page(env, 0, env.page_of(0, 3));
    env.wait_idle();
    expect_figure(env, 0, TREG_USAGE_LO, 4 * 4096, "USAGE with the data area full");

    // No frame left for tenant 1 or for a 4 KB chunk, a 64 B chunk of tenant 0 still fits
    random_lines(env, 1, env.page_of(1, 0), 1, 1'b1);
    make_raw_page(env, 0, env.page_of(0, 4), 1'b1);
    env.issue(line_write(env, 0, env.page_of(0, 5), 2, env.rng.wide()));
    env.issue(line_write(env, 0, env.page_of(0, 0), 7, env.rng.wide()));
    env.wait_idle();
    expect_counter(env, 0, CNT_ERR_SPACE, 1);
    expect_counter(env, 1, CNT_ERR_SPACE, 1);
    expect_counter(env, 0, CNT_QUOTA_REFUSALS, 0);
    expect_counter(env, 1, CNT_QUOTA_REFUSALS, 0);
    expect_figure(env, 1, TREG_USAGE_LO, 0, "USAGE of a tenant that got no chunk");
    read_figure(env, env.tenant_reg(0, TREG_CHUNK_BYTES_LO), chunk_bytes);
    if (chunk_bytes != 3 * 4096 + 1024 + 64)
      tb_error($sformatf("tenant 0 CHUNK_BYTES %0d, expected %0d", chunk_bytes, 3 * 4096 + 1024 + 64
               ));

    // Zeros over a whole hot page only set its zero bits, so no frame comes free
    env.issue(line_write(env, 0, env.page_of(0, 1), 0, '0, 64));
    env.wait_idle();
    read_figure(env, env.tenant_reg(0, TREG_CHUNK_BYTES_LO), after_zero);
    if (after_zero != chunk_bytes)
      tb_error($sformatf(
               "CHUNK_BYTES went from %0d to %0d on a write of zeros", chunk_bytes, after_zero));
    random_lines(env, 1, env.page_of(1, 1), 1, 1'b1);
    env.wait_idle();
    expect_counter(env, 1, CNT_ERR_SPACE, 2);

    env.read_back(0, env.page_of(0, 0), 6);
    env.read_back(1, env.page_of(1, 0), 2);
    env.wait_idle();
    env.check_port_errors();
  endtask

  // LOW_SPACE and USAGE_WMARK: set as a condition starts, W1C, and set again by a new start
  task automatic test_low_space_irq(tb_env env);
    longint unsigned free_wmark = 12 * 4096;
    env.data_limit = env.data_base + 16;
    env.write_reg(REG_DATA_LIMIT, env.data_limit);
    env.setup(64);
    env.write_reg(REG_IRQ_STATUS, '1);
    env.write_reg(REG_IRQ_ENABLE, (32'(1) << IRQ_LOW_SPACE) | (32'(1) << IRQ_USAGE_WMARK));
    write_figure(env, REG_FREE_WMARK_LO, free_wmark);
    write_figure(env, env.tenant_reg(1, TREG_USAGE_WMARK_LO), 2 * 4096);
    write_figure(env, env.tenant_reg(2, TREG_USAGE_WMARK_LO), 4096);
    check_wmark(env, 0, "after INIT");
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b0, "after INIT");

    // Free frames fall to the watermark, then below it
    for (int page = 0; page < 4; page++) make_raw_page(env, 0, env.page_of(0, page));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, 0, "12 frames free, watermark 12 frames");
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b0, "12 frames free");
    make_raw_page(env, 0, env.page_of(0, 4));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, 32'(1) << WMARK_LOW_SPACE, "11 frames free");
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b1, "11 frames free");

    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_LOW_SPACE);
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b0, "LOW_SPACE cleared while it holds");
    make_raw_page(env, 0, env.page_of(0, 5));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, 32'(1) << WMARK_LOW_SPACE, "10 frames free");
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b0, "LOW_SPACE held on, no new start");

    // A watermark written while the condition holds starts it again
    write_figure(env, REG_FREE_WMARK_LO, 0);
    env.cycles(5);
    check_wmark(env, 0, "FREE_WMARK 0");
    env.write_reg(REG_FREE_WMARK_LO, free_wmark[31:0]);
    env.cycles(3);
    check_irq_bit(env, IRQ_LOW_SPACE, 1'b1, "FREE_WMARK written below the free bytes");
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_LOW_SPACE);

    // Tenant 1 passes its watermark, then tenant 2 while tenant 1 still holds
    for (int page = 0; page < 2; page++) make_raw_page(env, 1, env.page_of(1, page));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, 32'(1) << WMARK_LOW_SPACE, "tenant 1 at its watermark");
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b0, "tenant 1 at its watermark");
    make_raw_page(env, 1, env.page_of(1, 2));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, (32'(1) << WMARK_LOW_SPACE) | (32'(1) << (WMARK_USAGE_OVER + 1)),
                "tenant 1 above its watermark");
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b1, "tenant 1 above its watermark");
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_USAGE_WMARK);
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b0, "USAGE_WMARK cleared while tenant 1 holds");

    make_raw_page(env, 2, env.page_of(2, 0));
    env.wait_idle();
    env.cycles(10);
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b0, "tenant 2 at its watermark");
    make_raw_page(env, 2, env.page_of(2, 1));
    env.wait_idle();
    env.cycles(10);
    check_wmark(env, (32'(1) << WMARK_LOW_SPACE) | (32'(3) << (WMARK_USAGE_OVER + 1)),
                "tenants 1 and 2 above their watermarks");
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b1, "tenant 2 above its watermark");
    env.write_reg(REG_IRQ_STATUS, '1);
    check_irq_bit(env, IRQ_USAGE_WMARK, 1'b0, "all cleared");

    env.write_reg(REG_IRQ_ENABLE, '0);
    for (int p = 0; p < 3; p++) env.read_back(p, env.page_of(p, 0), 6);
    env.wait_idle();
  endtask

  // Chunks of several classes in one frame, and a class asked for while only larger ones are free
  task automatic test_class_empty(tb_env env);
    longint unsigned chunk_bytes;
    env.setup(64);

    // 1 KB, then 256 B split from the 1 KB buddy
    make_tight_page(env, 0, env.page_of(0, 0));
    env.wait_idle();
    random_lines(env, 0, env.page_of(0, 1), 4);
    env.wait_idle();

    // The 1 KB page shrinks to four lines and relays out into 256 B, which frees its 1 KB
    env.issue(line_write(env, 0, env.page_of(0, 0), 0, '0, 60));
    env.wait_idle();
    env.issue(line_write(env, 0, env.page_of(0, 0), 60, env.rng.wide()));
    env.wait_idle();

    // 64 B with only 512 B and larger free, then 512 B from the freed 1 KB
    random_lines(env, 0, env.page_of(0, 2), 1);
    env.wait_idle();
    random_lines(env, 0, env.page_of(0, 3), 8);
    env.wait_idle();

    expect_figure(env, 0, TREG_USAGE_LO, 4096, "USAGE with every chunk in one frame");
    read_figure(env, env.tenant_reg(0, TREG_CHUNK_BYTES_LO), chunk_bytes);
    if (chunk_bytes != 256 + 256 + 64 + 512)
      tb_error($sformatf("tenant 0 CHUNK_BYTES %0d, expected %0d", chunk_bytes, 256 + 256 + 64 + 512
               ));
    env.expect_layout(0, env.page_of(0, 0), "hot", 0, 2, 4);
    env.expect_layout(0, env.page_of(0, 1), "hot", 0, 2, 4);
    env.expect_layout(0, env.page_of(0, 2), "hot", 0, 0, 1);
    env.expect_layout(0, env.page_of(0, 3), "hot", 0, 3, 8);
    env.read_back(0, env.page_of(0, 0), 4);
    env.wait_idle();
  endtask

  task automatic run_test(tb_env env);
    env.cycles(20);
    env.set_reset(1'b0);
    if (tb_tests_isolation_pkg::has_test(env.test_name)) tb_tests_isolation_pkg::run_test(env);
    else
    case (env.test_name)
      "smoke": test_smoke(env);
      "partition": test_partition(env);
      "fixed_exclusive": test_fixed_exclusive(env);
      "wrap_narrow": test_wrap_narrow(env);
      "random": test_random(env);
      "back_to_back": test_back_to_back(env);
      "hot_spot": test_hot_spot(env);
      "withheld_wdata": test_withheld_wdata(env);
      "tenant_isolation": test_tenant_isolation(env);
      "mem_error": test_mem_error(env);
      "job_error": test_job_error(env);
      "flush_during_relayout": test_flush_during_relayout(env);
      "flush_restore": test_flush_restore(env);
      "reset_traffic": test_reset_traffic(env);
      "random_init": test_random_init(env);
      "overflow_reads": test_overflow_reads(env);
      "zero_page": test_zero_page(env);
      "slow_writes_reuse": test_slow_writes_reuse(env);
      "bg_window": test_bg_window(env);
      "fair_miss": test_fair_miss(env);
      "measure_share": test_measure_share(env);
      "model_read_after_write": test_model_read_after_write(env);
      "model_same_id_reads": test_model_same_id_reads(env);
      "measure_latency": test_measure_latency(env);
      "min_bg_share": test_min_bg_share(env);
      "quota_refusal": test_quota_refusal(env);
      "space_exhausted": test_space_exhausted(env);
      "low_space_irq": test_low_space_irq(env);
      "class_empty": test_class_empty(env);
      default: begin
        bit found;
        tb_tests_churn_pkg::run_churn_test(env, found);
        if (!found) tb_tests_cold_pkg::run_cold_test(env, found);
        if (!found) tb_tests_release_pkg::run_release_test(env, found);
        if (!found) tb_tests_props_pkg::run_props_test(env, found);
        if (!found) tb_tests_jobs_pkg::run_jobs_test(env, found);
        if (!found) tb_tests_scan_pkg::run_scan_test(env, found);
        if (!found) tb_tests_faults_pkg::run_faults_test(env, found);
        if (!found) tb_tests_weights_pkg::run_weights_test(env, found);
        if (!found) tb_tests_held_pkg::run_held_test(env, found);
        if (!found) tb_tests_held_stress_pkg::run_held_stress_test(env, found);
        if (!found) tb_error($sformatf("unknown test %s", env.test_name));
      end
    endcase
    env.finish();
  endtask

endpackage
