// Top-level tests of one tenant's held field updates beside another tenant's writes
package tb_tests_held_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  localparam int PARTITION_PAGES = 256;
  localparam longint unsigned FIRST_PAGE = 'h1000;

  // Pages 5 and 133 of a held tenant share a cache set, and its one way holds either entry
  localparam int HELD_PAGE = 5;
  localparam int EVICTING_PAGE = 133;
  localparam int HELD_WRITES = 7;
  localparam int HELD_LINES = 8;
  localparam int HELD_FILL_CYCLES = 6000;
  localparam int HOLD_CHECK_CYCLES = 400;

  // Tenant 1 streams over its pages 64 to 79
  localparam int STREAMER = 1;
  localparam int STREAM_FIRST = 64;
  localparam int STREAM_LAST = 79;
  localparam int STREAM_WRITES = 4;
  localparam int STREAM_LINES = 16;
  localparam int WINDOW_CYCLES = 3000;

  // Beside the held updates tenant 1 keeps at least 90 % of its W beats (the spread of the DRAM
  // model's latency), and its slowest write stays within twice its slowest alone plus 100 cycles
  localparam int KEEP_PERCENT = 90;
  localparam int SLOWEST_SLACK = 100;

  class held_tenant;
    int port;
    int way;
    axi_txn read;
    axi_txn writes[$];
  endclass

  class stream_log;
    axi_txn writes[$];
  endclass

  class r_capture;
    bit seen;
    bit [DATA_W-1:0] data;
  endclass

  typedef struct {
    int writes;
    int unfinished;
    longint unsigned w_beats;
    longint slowest;
  } stream_figures_t;

  function automatic axi_txn random_write(tb_env env, int port, longint unsigned hpn, int line,
                                          int lines);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 64 * line, lines - 1);
    foreach (t.wdata[k]) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  // Lines 0 to 7 random and the rest zero, so the chooser gives S = 0 in 512 B with all eight
  // exceptions taken
  function automatic axi_txn eight_line_page(tb_env env, int port, longint unsigned hpn);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    foreach (t.wdata[k]) t.wdata[k] = k < HELD_LINES ? env.rng.wide() : '0;
    return t;
  endfunction

  function automatic longint unsigned entry_addr(tb_env env, longint unsigned hpn);
    return (longint'(env.map_base) << 12) + 32 * hpn;
  endfunction

  // The pages, and each held tenant's page 5 cached in its own way
  task automatic setup_pages(tb_env env, held_tenant held[$]);
    env.setup(PARTITION_PAGES, FIRST_PAGE);
    foreach (held[i])
      env.write_reg(env.tenant_reg(held[i].port, TREG_WAY_MASK), 32'(1) << held[i].way);
    foreach (held[i]) begin
      env.issue(eight_line_page(env, held[i].port, env.page_of(held[i].port, HELD_PAGE)));
      env.issue(eight_line_page(env, held[i].port, env.page_of(held[i].port, EVICTING_PAGE)));
    end
    for (int page = STREAM_FIRST; page <= STREAM_LAST; page++)
      env.issue(random_write(env, STREAMER, env.page_of(STREAMER, page), 0, 64));
    env.wait_idle();
    env.wait_status(ST_IDLE, 1'b1, env.test_name);

    foreach (held[i])
      env.issue(env.new_txn(held[i].port, 1'b0, env.page_of(held[i].port, HELD_PAGE), 0, 0));
    env.wait_idle();
  endtask

  function automatic void start_window(tb_env env, int cycles);
    env.dram.measure_from = tb_cycle;
    env.dram.measure_to = tb_cycle + cycles;
    env.dram.w_beats_by_tenant = '{default: 0};
    env.dram.beats_by_tenant = '{default: 0};
    env.dram.beats_total = 0;
  endfunction

  // Four 16-line writes of random data in flight, each on line 0 of a random page
  task automatic stream_writes(tb_env env, longint stop_at, stream_log sent);
    while (tb_cycle < stop_at) begin
      if (env.master[STREAMER].outstanding < STREAM_WRITES) begin
        longint unsigned hpn = env.page_of(STREAMER, int'(env.rng.range(STREAM_FIRST, STREAM_LAST)));
        axi_txn t = random_write(env, STREAMER, hpn, 0, STREAM_LINES);
        env.master[STREAMER].push(t);
        sent.writes.push_back(t);
      end else begin
        env.cycles(1);
      end
    end
  endtask

  function automatic stream_figures_t stream_figures(tb_env env, stream_log sent);
    stream_figures_t figures = '{default: 0};
    figures.writes  = sent.writes.size();
    figures.w_beats = env.dram.w_beats_by_tenant[STREAMER];
    foreach (sent.writes[i]) begin
      axi_txn t = sent.writes[i];
      if (t.t_done == 0) figures.unfinished++;
      else if (t.t_done - t.t_accept > figures.slowest) figures.slowest = t.t_done - t.t_accept;
    end
    return figures;
  endfunction

  task automatic wait_port(tb_env env, int port, int limit = 400000);
    int waited = 0;
    while (env.master[port].outstanding > 0 && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    if (env.master[port].outstanding > 0)
      tb_error($sformatf("%s: port %0d still busy after %0d cycles", env.test_name, port, limit));
  endtask

  // One window of tenant 1's writes, left in flight when a reset follows
  task automatic stream_window(tb_env env, int cycles, bit drain, output stream_figures_t figures);
    stream_log sent = new();
    start_window(env, cycles);
    stream_writes(env, tb_cycle + cycles, sent);
    if (drain) wait_port(env, STREAMER);
    figures = stream_figures(env, sent);
  endtask

  // Each held tenant's entry read answers late, its read of page 133 evicts page 5's entry and
  // its seven writes over page 5's zero lines wait for the held fill. The writes go out once the
  // read's AR is taken, because a write and a read taken in one cycle are ordered write first.
  task automatic hold_updates(tb_env env, held_tenant held[$]);
    longint issued;
    foreach (held[i]) begin
      longint unsigned entry = entry_addr(env, env.page_of(held[i].port, HELD_PAGE));
      env.dram.delay_reads(entry, entry + 32, HELD_FILL_CYCLES);
    end

    foreach (held[i]) begin
      held[i].read = env.new_txn(held[i].port, 1'b0, env.page_of(held[i].port, EVICTING_PAGE),
                                 0, 0);
      env.master[held[i].port].push(held[i].read);
    end
    foreach (held[i]) begin
      int waited = 0;
      while (!held[i].read.accepted && waited++ < 1000) env.cycles(1);
      if (!held[i].read.accepted)
        tb_error($sformatf("%s: tenant %0d's read of page %0d not taken in 1,000 cycles",
                           env.test_name, held[i].port, EVICTING_PAGE));
    end
    foreach (held[i]) begin
      for (int k = 1; k <= HELD_WRITES; k++) begin
        axi_txn t = random_write(env, held[i].port, env.page_of(held[i].port, HELD_PAGE),
                                 HELD_LINES * k, HELD_LINES);
        held[i].writes.push_back(t);
        env.master[held[i].port].push(t);
      end
    end
    issued = tb_cycle;

    env.cycles(HOLD_CHECK_CYCLES);
    foreach (held[i]) begin
      int finished = 0;
      foreach (held[i].writes[k]) if (held[i].writes[k].t_done != 0) finished++;
      $display("%s: tenant %0d after %0d cycles, %0d of %0d writes finished, entry reads held %0d (first AR at %0d, writes issued at %0d)",
               env.test_name, held[i].port, HOLD_CHECK_CYCLES, finished, HELD_WRITES,
               env.dram.delay_r_hits[i], env.dram.delay_r_first[i], issued);
      if (finished > 0)
        tb_error($sformatf(
                 "%s: %0d of tenant %0d's writes over zero lines finished within %0d cycles, so their field updates did not wait for the held fill and the test does not test the rule",
                 env.test_name, finished, held[i].port, HOLD_CHECK_CYCLES));
      if (env.dram.delay_r_hits[i] == 0)
        tb_error($sformatf(
                 "%s: no read of tenant %0d's page %0d entry reached the DRAM model in %0d cycles, so nothing waited for a held fill and the test does not test the rule",
                 env.test_name, held[i].port, HELD_PAGE, HOLD_CHECK_CYCLES));
    end
  endtask

  function automatic void show_window(tb_env env, string window, int cycles,
                                     stream_figures_t figures);
    $display("%s: tenant %0d %s, %0d W beats in %0d cycles, %0d writes, slowest %0d cycles from AW to B%s",
             env.test_name, STREAMER, window, figures.w_beats, cycles, figures.writes,
             figures.slowest,
             figures.unfinished > 0 ? $sformatf(", %0d not finished", figures.unfinished) : "");
  endfunction

  // The window beside the held updates against the one alone
  function automatic void check_streamer(tb_env env, stream_figures_t alone,
                                         stream_figures_t beside);
    longint unsigned beat_floor = (alone.w_beats * KEEP_PERCENT + 99) / 100;
    longint slowest_bound = 2 * alone.slowest + SLOWEST_SLACK;
    bit pass = beside.w_beats >= beat_floor && beside.slowest <= slowest_bound;
    $display("%s: tenant %0d beside held updates %0d W beats (at least %0d), slowest write %0d cycles (at most %0d): %s",
             env.test_name, STREAMER, beside.w_beats, beat_floor, beside.slowest, slowest_bound,
             pass ? "PASS" : "FAIL");
    if (beside.w_beats < beat_floor)
      tb_error($sformatf("%s: tenant %0d moved %0d W beats beside the held updates, %0d alone",
                         env.test_name, STREAMER, beside.w_beats, alone.w_beats));
    if (beside.slowest > slowest_bound)
      tb_error($sformatf(
               "%s: a write of tenant %0d took %0d cycles beside the held updates, %0d at most alone",
               env.test_name, STREAMER, beside.slowest, alone.slowest));
    if (beside.unfinished > 0)
      tb_error($sformatf("%s: %0d writes of tenant %0d did not finish", env.test_name,
                         beside.unfinished, STREAMER));
  endfunction

  function automatic void check_held_done(tb_env env, held_tenant held[$]);
    foreach (held[i]) begin
      int okay = 0;
      longint last = 0;
      bit read_okay = held[i].read.t_done != 0 && held[i].read.resp_seen == RESP_OKAY;
      foreach (held[i].writes[k]) begin
        if (held[i].writes[k].t_done != 0 && held[i].writes[k].resp_seen == RESP_OKAY) okay++;
        if (held[i].writes[k].t_done > last) last = held[i].writes[k].t_done;
      end
      $display("%s: tenant %0d read OKAY %0d, %0d of %0d writes OKAY, the last at cycle %0d",
               env.test_name, held[i].port, read_okay, okay, HELD_WRITES, last);
      if (!read_okay)
        tb_error($sformatf("%s: tenant %0d's read of page %0d did not complete OKAY",
                           env.test_name, held[i].port, EVICTING_PAGE));
      if (okay != HELD_WRITES)
        tb_error($sformatf("%s: %0d of tenant %0d's writes completed OKAY", env.test_name, okay,
                           held[i].port));
    end
  endfunction

  function automatic void slow_dram(tb_env env);
    env.dram.base_latency = 24;
    env.dram.extra_latency = 16;
    env.dram.write_latency = 24;
    env.dram.write_extra = 16;
    env.dram.ar_ready_percent = 100;
    env.dram.aw_ready_percent = 100;
    env.dram.w_ready_percent = 100;
  endfunction

  function automatic held_tenant new_held(int port, int way);
    held_tenant held = new();
    held.port = port;
    held.way  = way;
    return held;
  endfunction

  // Tenant 1's writes alone and while the tenants of held_ports wait for their fills
  task automatic test_held_updates(tb_env env, int held_ports[$]);
    held_tenant held[$];
    stream_figures_t alone;
    stream_figures_t beside;
    foreach (held_ports[i]) held.push_back(new_held(held_ports[i], i));
    env.watchdog_cycles = 4 * HELD_FILL_CYCLES;
    setup_pages(env, held);

    slow_dram(env);
    stream_window(env, WINDOW_CYCLES, 1'b1, alone);
    show_window(env, "alone", WINDOW_CYCLES, alone);

    hold_updates(env, held);

    stream_window(env, WINDOW_CYCLES, 1'b1, beside);
    show_window(env, "beside held updates", WINDOW_CYCLES, beside);
    env.dram.clear_read_delays();
    check_streamer(env, alone, beside);

    env.wait_idle();
    env.wait_status(ST_IDLE, 1'b1, env.test_name);
    check_held_done(env, held);

    // Page 5 is laid out again raw, and no other page changes its layout
    foreach (held[i]) begin
      env.expect_layout(held[i].port, env.page_of(held[i].port, HELD_PAGE), "hot", 64, 6, 0);
      env.expect_layout(held[i].port, env.page_of(held[i].port, EVICTING_PAGE), "hot", 0, 3, 8);
      env.read_back(held[i].port, env.page_of(held[i].port, HELD_PAGE), 1);
      env.read_back(held[i].port, env.page_of(held[i].port, EVICTING_PAGE), 1);
    end
    for (int page = STREAM_FIRST; page <= STREAM_LAST; page++)
      env.expect_layout(STREAMER, env.page_of(STREAMER, page), "hot", 64, 6, 0);
    env.read_back(STREAMER, env.page_of(STREAMER, STREAM_FIRST), STREAM_LAST - STREAM_FIRST + 1);
    env.wait_idle();
  endtask

  // R data of the first beat with the given ID on a port
  task automatic watch_r(tb_env env, int port, bit [HOST_ID_W-1:0] id, int limit,
                         r_capture capture);
    for (int waited = 0; waited < limit; waited++) begin
      @(posedge env.ctl.clk);
      if (env.master[port].vif.rvalid && env.master[port].vif.rready &&
          env.master[port].vif.rid == id) begin
        capture.seen = 1'b1;
        capture.data = env.master[port].vif.rdata;
        break;
      end
    end
  endtask

  // Reset halfway through the second window, with a read of tenant 1 valid in the first cycle
  // after it.
  // Every tenant is disabled after reset, so the read gets SLVERR with zero data, nothing reaches
  // the memory port, and the counters start from zero.
  task automatic test_held_updates_reset(tb_env env);
    held_tenant held[$];
    stream_figures_t alone;
    stream_figures_t half;
    axi_txn probe;
    r_capture probe_beat = new();
    longint unsigned memory_bursts;
    longint released;
    bit [31:0] status;
    longint unsigned value;
    held.push_back(new_held(0, 0));
    env.watchdog_cycles = 4 * HELD_FILL_CYCLES;
    setup_pages(env, held);

    slow_dram(env);
    stream_window(env, WINDOW_CYCLES, 1'b1, alone);
    show_window(env, "alone", WINDOW_CYCLES, alone);
    hold_updates(env, held);
    stream_window(env, WINDOW_CYCLES / 2, 1'b0, half);
    show_window(env, "before the reset", WINDOW_CYCLES / 2, half);

    env.dram.clear_read_delays();
    env.set_reset(1'b1);
    env.cycles(8);
    probe = env.new_txn(STREAMER, 1'b0, env.page_of(STREAMER, STREAM_FIRST), 0, 0);
    env.master[STREAMER].push(probe);
    memory_bursts = env.dram.read_bursts + env.dram.write_bursts;
    fork
      watch_r(env, STREAMER, probe.id, 1000, probe_beat);
    join_none
    env.set_reset(1'b0);
    released = tb_cycle;
    wait_port(env, STREAMER, 1000);

    $display("%s: reset ended at cycle %0d, tenant %0d's read taken at %0d with RRESP %0d",
             env.test_name, released, STREAMER, probe.t_accept, probe.resp_seen);
    if (probe.t_done == 0 || probe.resp_seen != RESP_SLVERR)
      tb_error($sformatf("%s: the read after reset did not complete with SLVERR", env.test_name));
    else if (!probe_beat.seen || probe_beat.data != '0)
      tb_error($sformatf("%s: the SLVERR read after reset carried nonzero data", env.test_name));
    if (env.dram.read_bursts + env.dram.write_bursts != memory_bursts)
      tb_error($sformatf("%s: %0d memory bursts after reset with every tenant disabled",
                         env.test_name, env.dram.read_bursts + env.dram.write_bursts - memory_bursts));
    env.read_reg(REG_STATUS, status);
    if (status != 32'h100)
      tb_error($sformatf("%s: STATUS %08h after reset, expected 00000100", env.test_name, status));
    env.read_counter(STREAMER, CNT_HOST_RD, value);
    if (value != 1)
      tb_error($sformatf("%s: HOST_RD of tenant %0d reads %0d after reset and one read",
                         env.test_name, STREAMER, value));
    env.read_counter(STREAMER, CNT_ERR_DISABLED, value);
    if (value != 1)
      tb_error($sformatf("%s: ERR_DISABLED of tenant %0d reads %0d after reset and one read",
                         env.test_name, STREAMER, value));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.read_counter(t, CNT_HOST_WR, value);
      if (value != 0)
        tb_error($sformatf("%s: HOST_WR of tenant %0d reads %0d after reset", env.test_name, t,
                           value));
    end

    // Software starts again from INIT, and every page reads as zeros
    env.setup(PARTITION_PAGES, FIRST_PAGE);
    env.read_back(0, env.page_of(0, HELD_PAGE), 1);
    env.read_back(STREAMER, env.page_of(STREAMER, STREAM_FIRST), 4);
    env.wait_idle();
    env.issue(eight_line_page(env, 0, env.page_of(0, HELD_PAGE)));
    env.expect_layout(0, env.page_of(0, HELD_PAGE), "hot", 0, 3, 8);
    for (int page = STREAM_FIRST; page < STREAM_FIRST + 4; page++) begin
      env.issue(random_write(env, STREAMER, env.page_of(STREAMER, page), 0, 64));
      env.expect_layout(STREAMER, env.page_of(STREAMER, page), "hot", 64, 6, 0);
    end
    env.wait_idle();
    env.read_back(0, env.page_of(0, HELD_PAGE), 1);
    env.read_back(STREAMER, env.page_of(STREAMER, STREAM_FIRST), 4);
    env.wait_idle();
  endtask

  task automatic run_held_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "held_updates_top": begin
        int ports[$] = {0};
        test_held_updates(env, ports);
      end
      "held_updates_two": begin
        int ports[$] = {0, 2};
        test_held_updates(env, ports);
      end
      "held_updates_reset": test_held_updates_reset(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
