// Top-level tests of the tenant weights at the memory port
package tb_tests_weights_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  // Loads of the weight tests. A scattered load reads random lines of random pages of the tenant's
  // own, aligned so that a request stays in its page. The others take line 0 of the next page.
  // A load with a nonzero taken_percent proves the port the bottleneck by the AR channel alone:
  // an address must be taken in at least that share of the cycles with ARREADY high.
  typedef struct packed {
    int pages;
    int outstanding;
    int lines;
    bit mixed;
    bit scattered;
    int ready_percent;
    int warm_cycles;
    int window_cycles;
    int taken_percent;
  } weight_load_t;

  localparam weight_load_t READ_LOAD = '{
      pages: 16,
      outstanding: 10,
      lines: 16,
      mixed: 1'b0,
      scattered: 1'b0,
      ready_percent: 3,
      warm_cycles: 4000,
      window_cycles: 26000,
      taken_percent: 0
  };
  localparam weight_load_t MIXED_LOAD = '{
      pages: 16,
      outstanding: 10,
      lines: 16,
      mixed: 1'b1,
      scattered: 1'b0,
      ready_percent: 12,
      warm_cycles: 4000,
      window_cycles: 40000,
      taken_percent: 0
  };
  localparam weight_load_t LINE_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 1,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 20,
      warm_cycles: 5000,
      window_cycles: 30000,
      taken_percent: 0
  };
  localparam weight_load_t SHORT_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 4,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 10,
      warm_cycles: 5000,
      window_cycles: 30000,
      taken_percent: 0
  };

  // One-line reads with ARREADY high in most cycles, where few address waits are left to show
  // that the port is the bottleneck
  localparam weight_load_t LINE_PORT_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 1,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 55,
      warm_cycles: 5000,
      window_cycles: 60000,
      taken_percent: 95
  };
  localparam weight_load_t LINE_PORT70_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 1,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 70,
      warm_cycles: 5000,
      window_cycles: 60000,
      taken_percent: 95
  };
  localparam weight_load_t LINE_PORT90_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 1,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 90,
      warm_cycles: 5000,
      window_cycles: 60000,
      taken_percent: 95
  };
  localparam weight_load_t LINE_PORT95_LOAD = '{
      pages: 64,
      outstanding: 40,
      lines: 1,
      mixed: 1'b0,
      scattered: 1'b1,
      ready_percent: 95,
      warm_cycles: 5000,
      window_cycles: 60000,
      taken_percent: 95
  };

  localparam int READ_LATENCY = 24;
  localparam int LATENCY_SPREAD = 16;

  // We hold every weighted share to the requirements' band at equal weights, 3 points either
  // way, since the memory port specification states the weighted shares without a band. A round
  // of the deficit round robin at weights 1 to 4 is 640 beats. The one-line load carries only
  // about 6,000 beats, so a turn of tenant 3 cut at an edge of its window can move that share by
  // up to 2.6 points. The other windows hold 18 rounds or more.
  localparam real BAND = 3.0;

  // The port limits the tenants when a request waits on the DRAM's ARREADY or AWREADY in most
  // cycles, or when the R or W channel carries a beat in nearly every cycle. In the mixed load it
  // is mostly AWREADY, since the lines of a host write may reach the port in several bursts. The
  // reads then follow the writes, because every tenant has only ten requests in flight.
  localparam real WAIT_PERCENT = 50.0;
  localparam real BEATS_PER_CYCLE = 0.9;

  typedef struct {
    longint cycles;
    longint ar_wait;
    longint aw_wait;
    longint any_wait;
    longint ar_ready;
    longint ar_taken;
    longint r_beats;
    longint w_beats;
  } port_load_t;

  // Every page HOT in a 4 KB chunk of random lines with 64-byte slots, one frame each, written
  // straight into DRAM with the allocator's state in the control block for RESTORE
  task automatic restore_pages(tb_env env, int pages);
    longint unsigned frames = longint'(env.data_limit) - longint'(env.data_base);
    longint unsigned ctrl = longint'(env.ctrl_base) << 12;
    int used = pages * NUM_TENANTS;
    byte unsigned bytes[$];
    bit [31:0] status;

    env.program_tenants(pages, 16'h100);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int i = 0; i < pages; i++) begin
        longint unsigned hpn = env.page_of(t, i);
        longint unsigned chunk = (longint'(env.data_base) + pages * t + i) << 12;
        bit [255:0] entry = '0;

        entry[1:0] = 2'd1;
        entry[3:2] = 2'(t);
        entry[100:72] = 29'(chunk >> 6);
        entry[103:101] = 3'd6;
        entry[105:104] = 2'd3;
        bytes.delete();
        for (int k = 0; k < 32; k++) bytes.push_back(entry[8*k+:8]);
        tb_tests_cold_pkg::put_bytes(env, (longint'(env.map_base) << 12) + 32 * hpn, bytes);

        for (int line = 0; line < 64; line++) begin
          bit [DATA_W-1:0] data = env.rng.wide();
          env.dram.poke((chunk >> 6) + line, data, '1);
          env.model.line_data[env.model.line_key(t, (hpn<<12)+64*line)] = data;
        end
        env.expect_layout(t, hpn, "hot", 64, 6, 0);
      end
    end

    // Frames carved and held whole, no list holds a chunk
    bytes.delete();
    repeat (16 * used) bytes.push_back(0);
    for (int f = 0; f < used; f++) bytes[16*f+15] = 8'h80;
    tb_tests_cold_pkg::put_bytes(env, longint'(env.rec_base) << 12, bytes);

    bytes.delete();
    repeat (320) bytes.push_back(0);
    tb_tests_cold_pkg::put_bytes(env, ctrl, bytes);
    tb_tests_cold_pkg::put_value(env, ctrl, 32'h4143_4d49, 4);
    tb_tests_cold_pkg::put_value(env, ctrl + 4, used, 4);
    tb_tests_cold_pkg::put_value(env, ctrl + 8, (frames - used) * 4096, 8);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tb_tests_cold_pkg::put_value(env, ctrl + 16 + 8 * t, pages * 4096, 8);
      tb_tests_cold_pkg::put_value(env, ctrl + 264 + 8 * t, pages * 4096, 8);
    end

    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE");
    env.read_reg(REG_STATUS, status);
    if (!status[ST_READY] || status[ST_RESTORE_ERR])
      tb_error($sformatf("RESTORE of the HOT pages left STATUS %08h", status));
    env.model.ready = 1'b1;
    env.enable_tenants('1);
  endtask

  // In the 16-line loads every request takes lines 0 to 15 of the tenant's next page and the next
  // ID, so the ten requests in flight share neither a page nor an ID and none waits behind
  // another. Reads and writes alternate in the mixed load. A random choice of page, ID or
  // direction gave the tenants up to 6 points apart at equal weights, because a write costs far
  // more time than a read and a request held by a conflict stalls its tenant. The scattered loads
  // are reads only, which never conflict, so their pages and lines are random.
  task automatic tenant_traffic(tb_env env, int port, weight_load_t traffic);
    for (int serial = 0; !env.stop_traffic; serial++) begin
      int index = serial % traffic.pages;
      int line = 0;
      bit write = traffic.mixed && serial % 2 == 1;
      axi_txn t;

      if (traffic.scattered) begin
        index = int'(env.rng.range(0, traffic.pages - 1));
        line  = traffic.lines * int'(env.rng.range(0, LINES_PER_PAGE / traffic.lines - 1));
      end
      t = env.new_txn(port, write, env.page_of(port, index), 64 * line, traffic.lines - 1);
      t.id = HOST_ID_W'(serial % traffic.pages);
      if (write) for (int k = 0; k < traffic.lines; k++) t.wdata[k] = env.rng.wide();
      env.issue(t);
    end
  endtask

  task automatic watch_port(tb_env env, longint from, longint to, ref port_load_t load);
    while (tb_cycle < to) begin
      @(posedge env.dram.vif.clk);
      if (tb_cycle >= from && tb_cycle < to) begin
        load.cycles++;
        if (env.dram.vif.arvalid && !env.dram.vif.arready) load.ar_wait++;
        if (env.dram.vif.awvalid && !env.dram.vif.awready) load.aw_wait++;
        if (env.dram.vif.arvalid && !env.dram.vif.arready ||
            env.dram.vif.awvalid && !env.dram.vif.awready)
          load.any_wait++;
        if (env.dram.vif.arready) load.ar_ready++;
        if (env.dram.vif.arvalid && env.dram.vif.arready) load.ar_taken++;
        if (env.dram.vif.rvalid && env.dram.vif.rready) load.r_beats++;
        if (env.dram.vif.wvalid && env.dram.vif.wready) load.w_beats++;
      end
    end
  endtask

  function automatic real percent_of(longint part, longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  task automatic measure_weights(tb_env env, string name, int weights[NUM_TENANTS],
                                 weight_load_t traffic);
    port_load_t load = '{default: 0};
    int weight_sum = 0;
    bit pass = 1'b1;
    bit port_bound;
    longint start;

    restore_pages(env, traffic.pages);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.set_weight(t, weights[t]);
      weight_sum += weights[t];
    end

    env.dram.base_latency = READ_LATENCY;
    env.dram.extra_latency = LATENCY_SPREAD;
    env.dram.write_latency = READ_LATENCY;
    env.dram.write_extra = LATENCY_SPREAD;
    env.dram.ar_ready_percent = traffic.ready_percent;
    env.dram.aw_ready_percent = traffic.mixed ? traffic.ready_percent : 100;
    env.dram.beats_by_tenant = '{default: 0};
    env.dram.beats_total = 0;
    env.max_outstanding = traffic.outstanding;
    env.stop_traffic = 1'b0;
    start = tb_cycle;
    $display("measure-weights: %s set-up done at cycle %0d", name, start);
    env.dram.measure_from = start + traffic.warm_cycles;
    env.dram.measure_to   = env.dram.measure_from + traffic.window_cycles;
    fork
      tenant_traffic(env, 0, traffic);
      tenant_traffic(env, 1, traffic);
      tenant_traffic(env, 2, traffic);
      tenant_traffic(env, 3, traffic);
      watch_port(env, env.dram.measure_from, env.dram.measure_to, load);
      begin
        while (tb_cycle < env.dram.measure_to) env.cycles(100);
        env.stop_traffic = 1'b1;
      end
    join

    // Drain at full speed
    env.dram.ar_ready_percent = 100;
    env.dram.aw_ready_percent = 100;
    env.wait_idle();

    for (int t = 0; t < NUM_TENANTS; t++) begin
      real expected = 100.0 * real'(weights[t]) / real'(weight_sum);
      real share = percent_of(
          longint'(env.dram.beats_by_tenant[t]), longint'(env.dram.beats_total)
      );
      bit in_band = share >= expected - BAND && share <= expected + BAND;
      $display(
          "measure-weights: %s tenant %0d weight %0d %0d beats, %.2f%%, target %.1f%% +/- %.0f",
          name, t, weights[t], env.dram.beats_by_tenant[t], share, expected, BAND);
      if (!in_band) begin
        pass = 1'b0;
        tb_error($sformatf(
                 "%s: tenant %0d got %.2f%% of the beats, target %.1f%% +/- %.0f",
                 name,
                 t,
                 share,
                 expected,
                 BAND
                 ));
      end
    end

    // Load at the port
    $display(
        "measure-weights: %s ARVALID waited in %.1f%%, AWVALID in %.1f%% and either in %.1f%% of %0d cycles, R %.3f and W %.3f beats per cycle",
        name, percent_of(load.ar_wait, load.cycles), percent_of(load.aw_wait, load.cycles),
        percent_of(load.any_wait, load.cycles), load.cycles,
        real'(load.r_beats) / real'(load.cycles), real'(load.w_beats) / real'(load.cycles));
    $display(
        "measure-weights: %s AR taken in %0d of %0d cycles with ARREADY high (%.2f%%), ARVALID waited in %0d cycles",
        name, load.ar_taken, load.ar_ready, percent_of(load.ar_taken, load.ar_ready), load.ar_wait);
    if (traffic.taken_percent > 0) begin
      port_bound = percent_of(load.ar_taken, load.ar_ready) >= real'(traffic.taken_percent);
    end else begin
      port_bound = percent_of(load.any_wait, load.cycles) >= WAIT_PERCENT ||
          real'(load.r_beats) >= BEATS_PER_CYCLE * real'(load.cycles) ||
          real'(load.w_beats) >= BEATS_PER_CYCLE * real'(load.cycles);
    end
    if (!port_bound) begin
      pass = 1'b0;
      tb_error($sformatf(
               "%s: the memory port was not the bottleneck, so the shares show nothing", name));
    end
    $display("measure-weights: %s %0d beats in %0d cycles, %s %0d%% of cycles: %s", name,
             env.dram.beats_total, traffic.window_cycles,
             traffic.mixed ? "ARREADY and AWREADY" : "ARREADY", traffic.ready_percent,
             pass ? "PASS" : "FAIL");
  endtask

  task automatic run_weights_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "weighted_reads": measure_weights(env, env.test_name, '{1, 2, 3, 4}, READ_LOAD);
      "weighted_mixed": measure_weights(env, env.test_name, '{1, 2, 3, 4}, MIXED_LOAD);
      "weighted_lines": measure_weights(env, env.test_name, '{1, 2, 3, 4}, LINE_LOAD);
      "weighted_short": measure_weights(env, env.test_name, '{1, 2, 3, 4}, SHORT_LOAD);
      "weighted_lines_port": measure_weights(env, env.test_name, '{1, 2, 3, 4}, LINE_PORT_LOAD);
      "weighted_lines_port70": measure_weights(env, env.test_name, '{1, 2, 3, 4}, LINE_PORT70_LOAD);
      "weighted_lines_port90": measure_weights(env, env.test_name, '{1, 2, 3, 4}, LINE_PORT90_LOAD);
      "weighted_lines_port95": measure_weights(env, env.test_name, '{1, 2, 3, 4}, LINE_PORT95_LOAD);
      "weighted_equal": measure_weights(env, env.test_name, '{1, 1, 1, 1}, READ_LOAD);
      "weighted_equal_mixed": measure_weights(env, env.test_name, '{1, 1, 1, 1}, MIXED_LOAD);
      default: found = 1'b0;
    endcase
  endtask

endpackage
