// Top-level tests of tenant isolation, counters under errors, allocator errors and job rate
package tb_tests_isolation_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;
  import tb_bounds_pkg::*;

  localparam longint unsigned MAP_TABLE_BYTES = longint'(32) << HPN_W;

  // Stimulus helpers
  function automatic bit [DATA_W-1:0] rep8_line(bit [63:0] word);
    bit [DATA_W-1:0] line;
    for (int j = 0; j < 8; j++) line[64*j+:64] = word;
    return line;
  endfunction

  function automatic axi_txn one_line(tb_env env, int port, longint unsigned hpn, int line,
                                      bit [DATA_W-1:0] data);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 64 * line, 0);
    t.wdata[0] = data;
    return t;
  endfunction

  // Every line REP8, so the chooser gives S = 16 in 1 KB with no exception capacity
  function automatic axi_txn tight_page(tb_env env, int port, longint unsigned hpn);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) t.wdata[k] = rep8_line(env.rng.next());
    return t;
  endfunction

  // Lines 0 to lines-1 random, the rest untouched
  function automatic axi_txn random_lines(tb_env env, int port, longint unsigned hpn, int lines);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, lines - 1);
    for (int k = 0; k < lines; k++) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  task automatic read_figure(tb_env env, bit [15:0] low_addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(low_addr, low);
    env.read_reg(low_addr + 4, high);
    value = {high[3:0], low};
  endtask

  task automatic wait_port(tb_env env, int port, int limit = 400000);
    int waited = 0;
    while (env.master[port].outstanding > 0 && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    if (env.master[port].outstanding > 0)
      tb_error($sformatf("port %0d still busy after %0d cycles", port, limit));
  endtask

  // Free bytes as the last flush left them in the control block
  function automatic longint unsigned flushed_free_bytes(tb_env env);
    bit [DATA_W-1:0] beat = env.dram.peek(longint'(env.ctrl_base) << 6);
    return beat[127:64];
  endfunction

  // Foreground metadata reads at the memory port, matched to the host reads that need them
  class meta_monitor;
    axi_txn reads[NUM_TENANTS][$];
    longint last_meta[NUM_TENANTS];
    longint worst_wait[NUM_TENANTS];
    longint total_wait[NUM_TENANTS];
    int fills[NUM_TENANTS];
    int without_fill[NUM_TENANTS];
    longint worst_stall[NUM_TENANTS];
    bit stop;

    function void take(tb_env env, tb_dram_burst burst);
      int t = burst.tenant();
      longint unsigned table_base = longint'(env.map_base) << 12;
      longint unsigned first_hpn;
      longint unsigned last_hpn;
      if (burst.user[4:3] != CLASS_META || burst.background()) return;
      if (burst.addr < table_base || burst.addr >= table_base + MAP_TABLE_BYTES) return;
      first_hpn = (longint'(burst.addr) - table_base) >> 5;
      last_hpn  = first_hpn + 2 * (longint'(burst.len) + 1) - 1;
      last_meta[t] = burst.t_accept;
      for (int i = reads[t].size() - 1; i >= 0; i--) begin
        axi_txn r = reads[t][i];
        longint unsigned hpn = longint'(r.addr[35:12]);
        if (r.accepted && r.t_accept <= burst.t_accept && hpn >= first_hpn && hpn <= last_hpn)
        begin
          longint waited = burst.t_accept - r.t_accept;
          if (waited > worst_wait[t]) worst_wait[t] = waited;
          total_wait[t] += waited;
          fills[t]++;
          reads[t].delete(i);
        end
      end
    endfunction

    task automatic run(tb_env env);
      while (!stop) begin
        @(negedge env.ctl.clk);
        while (env.dram.ar_log.size() > 0) take(env, env.dram.ar_log.pop_front());
        for (int t = 0; t < NUM_TENANTS; t++) begin
          longint oldest = -1;
          for (int i = reads[t].size() - 1; i >= 0; i--) begin
            if (reads[t][i].t_done != 0) begin
              without_fill[t]++;
              reads[t].delete(i);
            end else if (reads[t][i].accepted && (oldest < 0 || reads[t][i].t_accept < oldest)) begin
              oldest = reads[t][i].t_accept;
            end
          end
          if (oldest >= 0) begin
            longint since = oldest > last_meta[t] ? oldest : last_meta[t];
            if (tb_cycle - since > worst_stall[t]) worst_stall[t] = tb_cycle - since;
          end
        end
      end
    endtask
  endclass

  // Three reads in flight match the tenant's three miss registers, so a read's wait for its fill
  // is the block's and not its own queue's
  task automatic miss_reader(tb_env env, meta_monitor monitor, int port, int pages,
                             int first = 0);
    while (!env.stop_traffic) begin
      longint unsigned hpn = env.page_of(port, int'(env.rng.range(first, pages - 1)));
      axi_txn t = env.new_txn(port, 1'b0, hpn, 64 * int'(env.rng.range(0, 63)), 0);
      while (env.master[port].ar_queue.size() + env.master[port].reads.size() >= 3) env.cycles(1);
      monitor.reads[port].push_back(t);
      env.master[port].push(t);
    end
  endtask

  // Tenant 0 keeps both job buffers busy with relayouts at the smallest background share, and
  // the DRAM model answers migration reads late, so the limiter stays full. Tenant 0 overflows
  // one more page every 2,500 cycles while every tenant reads at random far beyond the
  // translation cache.
  task automatic test_fg_behind_bg(tb_env env);
    int pages = 8192;
    int overflows = 12;
    int weights[NUM_TENANTS] = '{default: 1};
    meta_monitor monitor = new();
    axi_txn parked[$];
    bit [31:0] share;
    env.watchdog_cycles = 200000;
    env.setup(pages);
    for (int page = 0; page < overflows; page++)
      env.issue(tight_page(env, 0, env.page_of(0, page)));
    env.wait_idle();

    env.write_reg(REG_BG_SHARE, 32'd16);
    env.read_reg(REG_BG_SHARE, share);
    env.dram.bg_share = 16;
    env.dram.migr_read_extra = 20000;

    env.stop_traffic = 1'b0;
    env.dram.log_ar = 1'b1;
    env.dram.measure_from = tb_cycle + 1000;
    env.dram.measure_to = env.dram.measure_from + 32000;
    fork
      monitor.run(env);
      miss_reader(env, monitor, 0, pages, overflows);
      miss_reader(env, monitor, 1, pages);
      miss_reader(env, monitor, 2, pages);
      miss_reader(env, monitor, 3, pages);

      // Single-line writes, so tenant 0's write buffer never fills and holds back its reads,
      // which take their trackers in handshake order with them. Its reads keep off these pages,
      // because a read of a page under a relayout waits for the job.
      for (int page = 0; page < overflows; page++) begin
        axi_txn t = one_line(env, 0, env.page_of(0, page), int'(env.rng.range(0, 63)),
                             env.rng.wide());
        parked.push_back(t);
        env.master[0].push(t);
        env.cycles(2500);
      end
      begin
        while (tb_cycle < env.dram.measure_to) env.cycles(100);
        env.stop_traffic = 1'b1;
        for (int p = 1; p < NUM_TENANTS; p++) wait_port(env, p);
        while (env.master[0].ar_queue.size() + env.master[0].reads.size() > 0) env.cycles(1);
        monitor.stop = 1'b1;
      end
    join
    env.dram.log_ar = 1'b0;
    env.dram.ar_log.delete();

    begin
      int done = 0;
      foreach (parked[i]) if (parked[i].t_done != 0) done++;
      $display("fg_behind_bg: BG_SHARE %0d, %0d of %0d relayouts done in the window", share, done,
               overflows);
    end
    for (int p = 0; p < NUM_TENANTS; p++) begin
      real share_all = env.dram.beats_total == 0 ? 0.0 :
          100.0 * real'(env.dram.beats_by_tenant[p]) / real'(env.dram.beats_total);
      $display(
          "fg_behind_bg: tenant %0d %0d fills, worst wait %0d cycles from AR to its fill, mean %.1f, %0d reads without a fill, longest stall of its misses %0d cycles",
          p, monitor.fills[p], monitor.worst_wait[p],
          monitor.fills[p] == 0 ? 0.0 : real'(monitor.total_wait[p]) / real'(monitor.fills[p]),
          monitor.without_fill[p], monitor.worst_stall[p]);
      $display("fg_behind_bg: tenant %0d %0d beats, %.2f%% of the port, target 25%% +/- 5%%", p,
               env.dram.beats_by_tenant[p], share_all);
      if (monitor.fills[p] == 0)
        tb_error($sformatf("fg_behind_bg: tenant %0d made no metadata read in the window", p));
      if (share_all < 20.0 || share_all > 30.0)
        tb_error($sformatf("fg_behind_bg: tenant %0d has %.2f%% of the beats while tenant 0 churns",
                           p, share_all));
    end

    // Tenant 0 has job writes waiting at the port, which the fill bound leaves out
    for (int p = 1; p < NUM_TENANTS; p++) begin
      longint bound = fill_bound(weights, p) + env.dram.max_read_latency[p];
      $display("fg_behind_bg: tenant %0d fills within %0d cycles (F %0d plus R %0d)", p, bound,
               fill_bound(weights, p), env.dram.max_read_latency[p]);
      if (monitor.worst_wait[p] > bound)
        tb_error($sformatf("fg_behind_bg: a fill of tenant %0d waited %0d cycles, bound %0d", p,
                           monitor.worst_wait[p], bound));
    end

    // Let the jobs finish at the default share and read the pages back
    env.dram.migr_read_extra = 0;
    env.write_reg(REG_BG_SHARE, 32'd1024);
    env.dram.bg_share = 1024;
    env.wait_idle();
    env.read_back(0, env.page_of(0, 0), overflows);
    env.wait_idle();
  endtask

  class txn_log;
    axi_txn txns[$];
  endclass

  // Each write flips its line between zero and nonzero, so each one sets or clears a zero bit.
  // With rep8 set the nonzero lines are REP8, which fit every slot size but 0.
  task automatic flip_writer(tb_env env, int port, int pages, int limit, bit rep8,
                             txn_log watched);
    bit zero_now[int];
    while (!env.stop_traffic) begin
      int page = int'(env.rng.range(0, pages - 1));
      int line = int'(env.rng.range(0, 1));
      int key = 2 * page + line;
      bit [DATA_W-1:0] data = rep8 ? rep8_line(env.rng.next() | 64'h1) : env.rng.wide();
      axi_txn t;
      zero_now[key] = zero_now.exists(key) ? !zero_now[key] : 1'b1;
      t = one_line(env, port, env.page_of(port, page), line, zero_now[key] ? '0 : data);
      while (env.master[port].outstanding >= limit) env.cycles(1);
      env.master[port].push(t);
      watched.txns.push_back(t);
    end
  endtask

  // Tenant 0 fills its miss registers with writes that change mapping fields, on pages that
  // thrash its one cache way and whose fills the DRAM answers 80,000 cycles late. Tenants 1 to 3
  // flip zero bits of lines that fit their pages' slots, one write at a time, so each of their
  // writes needs exactly one field update and no exception claim.
  task automatic test_update_hol(tb_env env);
    int own_pages = 256;
    int other_pages = 4;
    int updates = 1;
    int weights[NUM_TENANTS] = '{default: 1};
    longint window_end;
    txn_log watched[NUM_TENANTS];
    foreach (watched[p]) watched[p] = new();
    env.watchdog_cycles = 200000;
    env.setup(512);
    env.write_reg(env.tenant_reg(0, TREG_WAY_MASK), 32'h01);

    // Tenant 0 pages S = 0 in 128 B with lines 0 and 1 as exceptions, the others S = 16 in 1 KB
    for (int page = 0; page < own_pages; page++) begin
      axi_txn t = env.new_txn(0, 1'b1, env.page_of(0, page), 0, 1);
      t.wdata[0] = env.rng.wide();
      t.wdata[1] = env.rng.wide();
      env.issue(t);
    end
    for (int p = 1; p < NUM_TENANTS; p++)
      for (int page = 0; page < other_pages; page++)
        env.issue(tight_page(env, p, env.page_of(p, page)));
    env.wait_idle();

    env.dram.tenant_read_extra[0] = 80000;
    env.stop_traffic = 1'b0;
    window_end = tb_cycle + 90000;
    fork
      flip_writer(env, 0, own_pages, 8, 1'b0, watched[0]);
      flip_writer(env, 1, other_pages, 1, 1'b1, watched[1]);
      flip_writer(env, 2, other_pages, 1, 1'b1, watched[2]);
      flip_writer(env, 3, other_pages, 1, 1'b1, watched[3]);
      begin
        while (tb_cycle < window_end) env.cycles(100);
        env.stop_traffic = 1'b1;
        env.dram.tenant_read_extra[0] = 0;
        env.dram.release_reads(0);
      end
    join
    env.wait_idle();

    for (int p = 0; p < NUM_TENANTS; p++) begin
      longint bound = write_bound(weights, p, updates, env.dram.max_read_latency[p],
                                  env.dram.max_write_latency[p]);
      longint worst = 0;
      longint total = 0;
      int count = 0;
      for (int i = 0; i < watched[p].txns.size(); i++) begin
        axi_txn t = watched[p].txns[i];
        longint latency = t.t_done - (t.t_w_done > t.t_accept ? t.t_w_done : t.t_accept);
        if (latency > worst) worst = latency;
        total += latency;
        count++;
      end
      $display("update_hol: tenant %0d %0d writes, worst %0d cycles to B, mean %.1f", p, count,
               worst, count == 0 ? 0.0 : real'(total) / real'(count));
      if (p > 0)
        $display("update_hol: tenant %0d %s", p,
                 write_bound_terms(weights, p, updates, env.dram.max_read_latency[p],
                                   env.dram.max_write_latency[p]));
      if (count == 0) tb_error($sformatf("update_hol: tenant %0d wrote nothing", p));
      if (p > 0 && worst > bound)
        tb_error($sformatf("update_hol: a write of tenant %0d took %0d cycles to its B, bound %0d",
                           p, worst, bound));
    end
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), other_pages);
    env.wait_idle();
  endtask

  // Memory errors reported by the hot unit and by a job of one tenant in the same cycles
  task automatic test_err_memory_two_paths(tb_env env);
    int jobs = 24;
    longint unsigned counted[NUM_TENANTS];
    int unsigned failed_writes = 0;
    axi_txn overflows[$];
    env.setup(64);
    for (int page = 0; page < 3; page++) env.issue(tight_page(env, 0, env.page_of(0, page)));
    env.wait_idle();

    // Every tenant-data read and every job read or write of the block fails from here on
    env.model.errors_expected = 1'b1;
    env.dram.class_read_error_rate[CLASS_DATA] = 10000;
    env.dram.class_read_error_rate[CLASS_MIGR] = 10000;
    env.dram.class_write_error_rate[CLASS_MIGR] = 10000;
    env.max_outstanding = 16;
    env.stop_traffic = 1'b0;

    // A short memory latency lets the read errors come about once a cycle
    env.dram.base_latency = 4;
    env.dram.extra_latency = 0;
    fork
      while (!env.stop_traffic)
        env.issue(env.new_txn(0, 1'b0, env.page_of(0, 2), 64 * int'(env.rng.range(0, 63)), 0));
      begin
        env.cycles(300);
        for (int job = 0; job < jobs; job++) begin
          axi_txn t = one_line(env, 0, env.page_of(0, job % 2), int'(env.rng.range(0, 63)),
                               env.rng.wide());
          overflows.push_back(t);
          env.master[0].push(t);
          env.cycles(int'(env.rng.range(150, 400)));
        end
        // The tenant's own reads can hold its jobs back, so they stop soon after the last write
        for (int waited = 0; overflows[jobs-1].t_done == 0 && waited < 3000; waited += 10)
          env.cycles(10);
        env.stop_traffic = 1'b1;
      end
    join
    env.wait_idle();
    env.dram.clear_errors();

    foreach (overflows[i]) if (overflows[i].resp_seen != RESP_OKAY) failed_writes++;
    for (int t = 0; t < NUM_TENANTS; t++) env.read_counter(t, CNT_ERR_MEMORY, counted[t]);
    $display(
        "err_memory_two_paths: tenant 0 saw %0d SLVERR (%0d of %0d parked writes), ERR_MEMORY %0d",
        env.master[0].slverr_seen, failed_writes, jobs, counted[0]);
    if (failed_writes == 0) tb_error("err_memory_two_paths: no job failed, so only one path ran");
    if (counted[0] != env.master[0].slverr_seen)
      tb_error($sformatf(
               "err_memory_two_paths: ERR_MEMORY of tenant 0 reads %0d, %0d requests got SLVERR",
               counted[0],
               env.master[0].slverr_seen
               ));
    for (int t = 1; t < NUM_TENANTS; t++)
      if (counted[t] != 0)
        tb_error($sformatf("err_memory_two_paths: ERR_MEMORY of tenant %0d reads %0d", t, counted[t]));
    env.read_back(0, env.page_of(0, 0), 3);
    env.wait_idle();
  endtask

  // A job's allocator accesses fail one at a time. A job that fails gives back what it took, a
  // failed write fences the allocator but changes no outcome of the job it hits, and every image
  // flushed after a failed read accounts for every chunk. Each trial flushes before its job, so
  // the job's first access is the closing write of the control block. An error on it refuses
  // the allocation (allocator specification, Image flag), and the job fails with nothing changed.
  typedef enum int {
    ALLOC_CARVE,
    ALLOC_SPLIT,
    ALLOC_FREE_MERGE
  } alloc_case_e;

  typedef struct {
    longint unsigned free_bytes;
    longint unsigned usage;
    longint unsigned chunk_bytes;
    longint unsigned space_errors;
    longint unsigned job_errors;
  } alloc_figures_t;

  task automatic alloc_figures(tb_env env, output alloc_figures_t figures);
    env.flush_block();
    env.resume_jobs();
    figures.free_bytes = flushed_free_bytes(env);
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), figures.usage);
    read_figure(env, env.tenant_reg(0, TREG_CHUNK_BYTES_LO), figures.chunk_bytes);
    env.read_counter(0, CNT_ERR_SPACE, figures.space_errors);
    env.read_counter(0, CNT_JOB_ERRORS, figures.job_errors);
  endtask

  function automatic string show(alloc_figures_t figures);
    return $sformatf("free bytes %0d USAGE %0d CHUNK_BYTES %0d ERR_SPACE %0d JOB_ERRORS %0d",
                     figures.free_bytes, figures.usage, figures.chunk_bytes, figures.space_errors,
                     figures.job_errors);
  endfunction

  // Starts from INIT, so every trial of one case runs the same job. Index -1 arms nothing and
  // counts the job's allocator accesses.
  task automatic alloc_trial(tb_env env, alloc_case_e kind, int index, inout int images,
                             output alloc_figures_t prior, output alloc_figures_t after,
                             output int accesses, output bit failed);
    axi_txn t;
    env.init_block();
    env.model.errors_expected = 1'b1;
    if (kind != ALLOC_CARVE) begin
      env.issue(tight_page(env, 0, env.page_of(0, 0)));
      env.wait_idle();
    end
    alloc_figures(env, prior);

    // Records, control block and data area: every allocator access, and no mapping entry
    env.dram.arm_error(index < 0 ? 1 << 30 : index, longint'(env.rec_base) << 12,
                       longint'(env.data_limit) << 12);
    case (kind)
      ALLOC_CARVE: t = tight_page(env, 0, env.page_of(0, 1));
      ALLOC_SPLIT: t = random_lines(env, 0, env.page_of(0, 1), 1);
      default: t = random_lines(env, 0, env.page_of(0, 0), 9);
    endcase
    env.issue(t);
    env.wait_idle();

    // The old chunk is freed after the write's B, so wait for the block to be idle
    env.wait_status(ST_IDLE, 1'b1, "alloc_error_exact");
    accesses = env.dram.armed_seen;
    env.dram.clear_errors();
    alloc_figures(env, after);
    failed = t.resp_seen != RESP_OKAY;

    // A write that failed may leave a stale header or record, so only read errors get an image
    if (index >= 0 && env.dram.armed_hit >= 0 && !env.dram.armed_hit_write)
      env.dram.dump($sformatf("%s/dram_error%0d.img", env.out_dir, images++));
  endtask

  task automatic test_alloc_error_exact(tb_env env);
    int images = 0;
    env.setup(64);
    for (int kind = ALLOC_CARVE; kind <= ALLOC_FREE_MERGE; kind++) begin
      alloc_case_e name = alloc_case_e'(kind);
      alloc_figures_t prior;
      alloc_figures_t clean;
      alloc_figures_t after;
      int accesses;
      int unused;
      bit failed;
      alloc_trial(env, name, -1, images, prior, clean, accesses, failed);
      $display("alloc_error_exact: %s without errors, %0d allocator accesses, %s", name.name(),
               accesses, show(clean));
      if (failed) tb_error($sformatf("alloc_error_exact: %s failed with no error", name.name()));
      if (accesses == 0)
        tb_error($sformatf("alloc_error_exact: %s made no allocator access", name.name()));
      for (int index = 0; index < accesses; index++) begin
        bit write_error;
        bit closing;
        alloc_trial(env, name, index, images, prior, after, unused, failed);
        write_error = env.dram.armed_hit_write;
        $display("alloc_error_exact: %s, %s %0d failed, job %s, %s", name.name(),
                 write_error ? "write" : "read", index, failed ? "failed" : "done", show(after));
        closing = write_error && env.dram.armed_hit_addr == longint'(env.ctrl_base) << 12;
        if (env.dram.armed_hit >= 0 && closing != (index == 0))
          tb_error($sformatf("alloc_error_exact: %s access %0d %s the closing write", name.name(),
                             index, closing ? "is" : "is not"));
        if (env.dram.armed_hit < 0) begin
          tb_error($sformatf("alloc_error_exact: %s access %0d was not made", name.name(), index));
        end else if (closing) begin
          bit [31:0] status;
          env.read_reg(REG_STATUS, status);
          if (!status[13])
            tb_error($sformatf("alloc_error_exact: %s closing write left ALLOC_FENCED clear",
                               name.name()));
          if (!failed || after.free_bytes != prior.free_bytes || after.usage != prior.usage ||
              after.chunk_bytes != prior.chunk_bytes ||
              after.space_errors != prior.space_errors ||
              after.job_errors != prior.job_errors + 1)
            tb_error($sformatf("alloc_error_exact: %s closing write failed, %s prior it",
                               name.name(), show(prior)));
        end else if (write_error) begin
          // The write fences the allocator, so a free after it is kept unmerged and its frame
          // can stay charged
          bit [31:0] status;
          env.read_reg(REG_STATUS, status);
          if (!status[13])
            tb_error($sformatf("alloc_error_exact: %s write %0d left ALLOC_FENCED clear",
                               name.name(), index));
          if (failed || after.free_bytes != clean.free_bytes || after.usage < clean.usage ||
              after.usage > clean.usage + 4096 || after.chunk_bytes != clean.chunk_bytes ||
              after.space_errors != prior.space_errors)
            tb_error($sformatf("alloc_error_exact: %s write %0d changed the outcome", name.name(),
                               index));
        end else if (failed) begin
          if (after.free_bytes != prior.free_bytes || after.usage != prior.usage ||
              after.chunk_bytes != prior.chunk_bytes ||
              after.space_errors != prior.space_errors ||
              after.job_errors != prior.job_errors + 1)
            tb_error($sformatf("alloc_error_exact: %s read %0d failed the job, %s prior it",
                               name.name(), index, show(prior)));
        end else if (after.free_bytes != clean.free_bytes ||
                     after.chunk_bytes != clean.chunk_bytes || after.usage < clean.usage ||
                     after.usage > clean.usage + 4096 ||
                     after.space_errors != prior.space_errors) begin
          tb_error($sformatf("alloc_error_exact: %s read %0d in a free, %s without the error",
                             name.name(), index, show(clean)));
        end
      end
    end

    // A write answered with an error may have left a stale header, so start clean for the image
    env.init_block();
    env.issue(tight_page(env, 0, env.page_of(0, 0)));
    env.wait_idle();
    env.read_back(0, env.page_of(0, 0), 2);
    env.wait_idle();
  endtask

  // Two relayouts of one tenant each need a new frame while the quota has room for one
  task automatic test_quota_race(tb_env env);
    longint unsigned quota = 2 * 4096;
    longint unsigned usage;
    longint unsigned peak;
    longint unsigned refusals;
    longint unsigned space_errors;
    env.setup(64);
    for (int round = 0; round < 3; round++) begin
      axi_txn racers[2];
      bit [DATA_W-1:0] old_lines[2][9];
      int won = 0;
      bit busy = 1'b1;
      env.init_block();
      env.set_quota(0, quota);

      // pages A and B share one frame, 1 KB each
      for (int page = 0; page < 2; page++) begin
        axi_txn t = tight_page(env, 0, env.page_of(0, page));
        for (int k = 0; k < 9; k++) old_lines[page][k] = t.wdata[k];
        env.issue(t);
        env.wait_idle();
      end

      // Nine random lines make each page raw, a whole 4 KB chunk
      env.model.errors_expected = 1'b1;
      peak = 0;
      for (int page = 0; page < 2; page++) begin
        racers[page] = random_lines(env, 0, env.page_of(0, page), 9);
        env.issue(racers[page]);
        if (page == 0) env.cycles(round * 20);
      end
      while (busy) begin
        read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
        if (usage > peak) peak = usage;
        busy = env.master[0].outstanding > 0;
      end
      env.model.errors_expected = 1'b0;

      // The refused page keeps its old lines
      for (int page = 0; page < 2; page++) begin
        if (racers[page].resp_seen == RESP_OKAY) won++;
        else begin
          for (int k = 0; k < 9; k++) begin
            longint key = env.model.line_key(0, (env.page_of(0, page) << 12) + 64 * k);
            env.model.line_data[key] = old_lines[page][k];
            env.model.line_unknown[key] = '0;
          end
        end
      end
      env.read_counter(0, CNT_QUOTA_REFUSALS, refusals);
      env.read_counter(0, CNT_ERR_SPACE, space_errors);
      read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
      $display("quota_race: round %0d gap %0d, %0d of 2 rewrites done, USAGE peak %0d end %0d, QUOTA_REFUSALS %0d, ERR_SPACE %0d",
               round, round * 20, won, peak, usage, refusals, space_errors);
      if (won != 1) tb_error($sformatf("quota_race: round %0d, %0d rewrites done, expected 1", round, won));
      if (peak > quota) tb_error($sformatf("quota_race: USAGE reached %0d, QUOTA %0d", peak, quota));
      if (usage != quota) tb_error($sformatf("quota_race: USAGE %0d after the race, expected %0d", usage, quota));
      if (refusals != longint'(round + 1) || space_errors != longint'(round + 1))
        tb_error($sformatf("quota_race: QUOTA_REFUSALS %0d and ERR_SPACE %0d after round %0d, expected %0d",
                           refusals, space_errors, round, round + 1));
      env.read_back(0, env.page_of(0, 0), 2);
      env.wait_idle();
    end
    env.set_quota(0, 0);
  endtask

  // Rewrite job of a whole page at the default share with no other traffic
  task automatic test_measure_job_rate(tb_env env);
    int pages = 4;
    longint job_span = 0;
    longint write_span = 0;
    longint with_job = 0;
    longint without_job = 0;
    int read_beats = 0;
    int write_beats = 0;
    int data_beats = 0;
    env.dram.extra_latency = 0;
    env.dram.write_extra = 0;
    env.setup(64);
    for (int i = 0; i < pages; i++) begin
      axi_txn plain;
      axi_txn overflow;
      env.issue(random_lines(env, 0, env.page_of(0, 2 * i), 64));
      env.issue(tight_page(env, 0, env.page_of(0, 2 * i + 1)));
      env.wait_idle();
      env.cycles(100);

      // The same whole-page write on a raw page and on a page that must be laid out again
      plain = random_lines(env, 0, env.page_of(0, 2 * i), 64);
      env.issue(plain);
      env.wait_idle();
      env.cycles(100);
      env.dram.clear_bg_span();
      overflow = random_lines(env, 0, env.page_of(0, 2 * i + 1), 64);
      env.issue(overflow);
      env.wait_idle();
      env.cycles(100);
      with_job += overflow.t_done - overflow.t_accept;
      without_job += plain.t_done - plain.t_accept;
      job_span += env.dram.bg_last_beat - env.dram.bg_first_request + 1;
      write_span += env.dram.migr_last_w - env.dram.migr_first_w + 1;
      read_beats += env.dram.bg_r_beats;
      write_beats += env.dram.bg_w_beats;
      data_beats += env.dram.migr_w_beats;
      $display("measure-job-rate: page %0d AW to B %0d with the job, %0d without, background %0d cycles, %0d R and %0d W beats, %0d chunk W beats over %0d cycles",
               i, overflow.t_done - overflow.t_accept, plain.t_done - plain.t_accept,
               env.dram.bg_last_beat - env.dram.bg_first_request + 1, env.dram.bg_r_beats,
               env.dram.bg_w_beats, env.dram.migr_w_beats,
               env.dram.migr_last_w - env.dram.migr_first_w + 1);
    end
    $display("measure-job-rate: rewrite job %.1f cycles per 4 KB page (AW to B %.1f minus %.1f without the job), BG_SHARE 1024, no host traffic",
             real'(with_job - without_job) / pages, real'(with_job) / pages,
             real'(without_job) / pages);
    $display("measure-job-rate: background traffic %.1f cycles per page from its first request to its last beat, for %.1f R and %.1f W beats; the %.1f W beats of the chunk spread over %.1f cycles",
             real'(job_span) / pages, real'(read_beats) / pages, real'(write_beats) / pages,
             real'(data_beats) / pages, real'(write_span) / pages);
    env.read_back(0, env.page_of(0, 0), 2 * pages);
    env.wait_idle();
  endtask

  function automatic bit has_test(string name);
    return name == "fg_behind_bg" || name == "update_hol" || name == "err_memory_two_paths" ||
        name == "alloc_error_exact" || name == "quota_race" || name == "measure_job_rate";
  endfunction

  task automatic run_test(tb_env env);
    case (env.test_name)
      "fg_behind_bg": test_fg_behind_bg(env);
      "update_hol": test_update_hol(env);
      "err_memory_two_paths": test_err_memory_two_paths(env);
      "alloc_error_exact": test_alloc_error_exact(env);
      "quota_race": test_quota_race(env);
      "measure_job_rate": test_measure_job_rate(env);
      default: tb_error($sformatf("unknown test %s", env.test_name));
    endcase
  endtask

endpackage
