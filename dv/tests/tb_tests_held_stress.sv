// Top-level random stress of hot-page writes whose field updates wait on slow entry fills
package tb_tests_held_stress_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  // Partitions start at a multiple of the 128 cache sets, so page index i of every tenant falls
  // in set i mod 128, and pages 128 apart compete for the tenant's one or two ways
  localparam int PARTITION_PAGES = 2048;
  localparam int FIRST_PAGE = 'h1000;
  localparam int GENERATIONS = PARTITION_PAGES / CACHE_SETS;
  localparam int SETS_USED = 3;

  localparam int STRESS_REQUESTS = 1500;
  localparam int RESET_ROUND_REQUESTS = 400;
  localparam int HOLD_CYCLES = 64;
  localparam int DELAY_MIN = 200;
  localparam int DELAY_MAX = 3000;
  localparam int PHASE_MIN = 2000;
  localparam int PHASE_MAX = 6000;
  localparam int ROTATE_PER_THOUSAND = 12;
  localparam int IDLE_POLLS = 4000;
  localparam int FILL_WAIT_CYCLES = 100000;

  localparam bit [15:0] REG_RELEASE_TENANT = 16'h050;
  localparam bit [15:0] REG_RELEASE_FIRST = 16'h054;
  localparam bit [15:0] REG_RELEASE_LIMIT = 16'h058;
  localparam bit [15:0] REG_RELEASE_NEXT = 16'h05c;

  typedef enum int {
    LINE_REP8,
    LINE_DELTA,
    LINE_WIDE,
    LINE_ZERO,
    LINE_RANDOM
  } line_kind_e;

  typedef enum int {
    STYLE_REP8,
    STYLE_DELTA,
    STYLE_WIDE,
    STYLE_SPARSE
  } page_style_e;

  // One write as issued, with what the model said of its lines at the time
  class held_write;
    axi_txn txn;
    int tenant;
    longint unsigned hpn;
    bit update;
  endclass

  // Working set of one tenant: more pages in each of SETS_USED sets than the tenant has ways.
  // Every tenant uses the same sets, because jobs install entries in any way, and an entry
  // outside the tenant's own ways is then evicted only by the misses of the others.
  class held_tenant;
    int port;
    int ways;
    bit [7:0] way_mask;
    int limit;
    int slot_set[$];
    longint unsigned slot_page[$];
    page_style_e slot_style[$];
    int next_generation[int];
    longint unsigned used_pages[$];
    axi_txn last_write;
  endclass

  class held_run;
    held_tenant tenants[NUM_TENANTS];
    axi_txn issued[$];
    held_write writes[$];
    int rotations;
    int phases;
    tb_dram_burst reset_fill;
    longint reset_cycle;
  endclass

  // Lines of known slot fit
  function automatic bit [DATA_W-1:0] make_line(tb_env env, line_kind_e kind);
    bit [DATA_W-1:0] line = '0;
    bit [63:0] base = env.rng.next() | 64'h1;
    case (kind)
      LINE_REP8: for (int j = 0; j < 8; j++) line[64*j+:64] = base;
      LINE_DELTA: begin
        line[63:0] = base;
        for (int j = 1; j < 8; j++) line[64*j+:64] = base + 64'(signed'(8'(env.rng.next())));
      end
      LINE_WIDE: begin
        line[63:0] = base;
        for (int j = 1; j < 8; j++) line[64*j+:64] = base + 64'(signed'(20'(env.rng.next())));
      end
      LINE_RANDOM: line = env.rng.wide();
      default: line = '0;
    endcase
    return line;
  endfunction

  // A 32 B slot holds a line that REP8, B8D1, B4D1, B8D2 or B8D3 encodes
  function automatic bit fits_32b_slot(bit [DATA_W-1:0] line);
    bit b8d3 = 1'b1;
    bit b4d1 = 1'b1;
    for (int j = 1; j < 8; j++) begin
      longint delta = longint'(line[64*j+:64] - line[63:0]);
      if (delta < -8388608 || delta > 8388607) b8d3 = 1'b0;
    end
    for (int j = 1; j < 16; j++) begin
      int delta = int'(line[32*j+:32] - line[31:0]);
      if (delta < -128 || delta > 127) b4d1 = 1'b0;
    end
    return b8d3 || b4d1;
  endfunction

  function automatic line_kind_e fitting_kind(tb_env env, page_style_e style);
    if (style == STYLE_WIDE && env.rng.percent(60)) return LINE_WIDE;
    return env.rng.percent(50) ? LINE_REP8 : LINE_DELTA;
  endfunction

  function automatic bit [DATA_W-1:0] model_line(tb_env env, int port, longint unsigned addr);
    longint key = env.model.line_key(port, addr);
    return env.model.line_data.exists(key) ? env.model.line_data[key] : '0;
  endfunction

  function automatic int burst_lines(tb_env env, int longest);
    int pick = int'(env.rng.range(0, 99));
    if (pick < 45 || longest < 2) return 1;
    if (pick < 75 || longest < 5) return int'(env.rng.range(2, longest < 4 ? longest : 4));
    return int'(env.rng.range(5, longest));
  endfunction

  function automatic bit [STRB_W-1:0] partial_mask(tb_env env);
    bit [STRB_W-1:0] mask = '0;
    int first;
    int last;
    case (env.rng.range(0, 2))
      0: mask = env.rng.next();
      1: begin
        first = int'(env.rng.range(0, STRB_W - 1));
        last  = int'(env.rng.range(first, STRB_W - 1));
        for (int b = first; b <= last; b++) mask[b] = 1'b1;
      end
      default: for (int w = 0; w < 8; w++) if (env.rng.percent(40)) mask[8*w+:8] = '1;
    endcase
    first = int'(env.rng.range(0, STRB_W - 1));
    if (mask == '0) mask[first] = 1'b1;
    if (mask == '1) mask[first] = 1'b0;
    return mask;
  endfunction

  // A whole page whose layout the chooser makes compressed, so later lines can claim exceptions
  // or overflow it
  function automatic axi_txn styled_page(tb_env env, int port, longint unsigned hpn,
                                         page_style_e style);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    int odd_lines[$];
    int odd_count;
    case (style)
      STYLE_DELTA: odd_count = 2;
      STYLE_WIDE: odd_count = 1;
      STYLE_SPARSE: odd_count = 4;
      default: odd_count = 0;
    endcase
    for (int i = 0; i < odd_count; i++) odd_lines.push_back(int'(env.rng.range(0, 63)));
    for (int k = 0; k < 64; k++) begin
      line_kind_e kind;
      case (style)
        STYLE_REP8: kind = LINE_REP8;
        STYLE_SPARSE: kind = LINE_ZERO;
        default: kind = env.rng.percent(10) ? LINE_ZERO : fitting_kind(env, style);
      endcase
      foreach (odd_lines[i]) if (odd_lines[i] == k) kind = LINE_RANDOM;
      t.wdata[k] = make_line(env, kind);
    end
    return t;
  endfunction

  function automatic longint unsigned entry_beat(tb_env env, longint unsigned hpn);
    return (longint'(env.map_base) << 12) + ((32 * hpn) & ~longint'(63));
  endfunction

  // Working sets, way masks and weights, and backpressure at both ends
  function automatic held_run plan_run(tb_env env);
    held_run run = new();
    int next_way = 0;
    int sets[SETS_USED];
    for (int s = 0; s < SETS_USED; s++) begin
      bit fresh;
      do begin
        fresh = 1'b1;
        sets[s] = int'(env.rng.range(0, CACHE_SETS - 1));
        for (int r = 0; r < s; r++) if (sets[r] == sets[s]) fresh = 1'b0;
      end while (!fresh);
    end
    for (int p = 0; p < NUM_TENANTS; p++) begin
      held_tenant tenant = new();
      int per_set;
      tenant.port = p;
      tenant.ways = int'(env.rng.range(1, 2));
      tenant.way_mask = 8'(((1 << tenant.ways) - 1) << next_way);
      next_way += tenant.ways;
      tenant.limit = int'(env.rng.range(4, 16));
      per_set = tenant.ways + int'(env.rng.range(2, 3));
      for (int s = 0; s < SETS_USED; s++) begin
        tenant.next_generation[sets[s]] = 0;
        for (int j = 0; j < per_set; j++) begin
          tenant.slot_set.push_back(sets[s]);
          tenant.slot_page.push_back(0);
          tenant.slot_style.push_back(STYLE_REP8);
        end
      end
      env.master[p].rready_percent = int'(env.rng.range(60, 100));
      env.master[p].bready_percent = int'(env.rng.range(60, 100));
      run.tenants[p] = tenant;
    end
    env.dram.extra_latency = int'(env.rng.range(16, 64));
    env.dram.log_delayed = 1'b1;
    return run;
  endfunction

  task automatic configure(tb_env env, held_run run);
    env.setup(PARTITION_PAGES, FIRST_PAGE);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      env.write_reg(env.tenant_reg(p, TREG_WAY_MASK), 32'(run.tenants[p].way_mask));
      env.set_weight(p, int'(env.rng.range(1, 3)));
    end
  endtask

  // A slot takes the next unused page of its set, written whole
  function automatic axi_txn rotate(tb_env env, held_tenant tenant, int slot);
    int set = tenant.slot_set[slot];
    longint unsigned hpn;
    hpn = env.page_of(tenant.port, set + CACHE_SETS * tenant.next_generation[set]);
    tenant.next_generation[set]++;
    tenant.slot_page[slot] = hpn;
    tenant.slot_style[slot] = page_style_e'(env.rng.range(0, 3));
    tenant.used_pages.push_back(hpn);
    return styled_page(env, tenant.port, hpn, tenant.slot_style[slot]);
  endfunction

  function automatic bit can_rotate(held_tenant tenant, int slot);
    return tenant.next_generation[tenant.slot_set[slot]] < GENERATIONS;
  endfunction

  // Reads of random lines, or of the lines of the tenant's last write
  function automatic axi_txn read_request(tb_env env, held_tenant tenant, int slot);
    longint unsigned hpn = tenant.slot_page[slot];
    int first;
    int lines;
    axi_txn t;
    if (tenant.last_write != null && env.rng.percent(50)) begin
      t = env.new_txn(tenant.port, 1'b0, longint'(tenant.last_write.addr[35:12]),
                      int'(tenant.last_write.addr[11:0]), int'(tenant.last_write.len));
      return t;
    end
    lines = env.rng.percent(5) ? 64 : burst_lines(env, 16);
    first = int'(env.rng.range(0, 64 - lines));
    return env.new_txn(tenant.port, 1'b0, hpn, 64 * first, lines - 1);
  endfunction

  // Full-strobe fitting lines, zeros, zero flips, lines that fit no slot, or partial strobes
  function automatic axi_txn write_request(tb_env env, held_tenant tenant, int slot);
    longint unsigned hpn = tenant.slot_page[slot];
    page_style_e style = tenant.slot_style[slot];
    int pick = int'(env.rng.range(0, 99));
    int lines = burst_lines(env, pick < 52 ? 16 : (pick < 75 ? 4 : 8));
    int first;
    axi_txn t;
    first = int'(env.rng.range(0, 64 - lines));
    t = env.new_txn(tenant.port, 1'b1, hpn, 64 * first, lines - 1);
    for (int k = 0; k < lines; k++) begin
      longint unsigned addr = (hpn << 12) + 64 * (first + k);
      t.wstrb[k] = '1;
      if (pick < 40) t.wdata[k] = make_line(env, fitting_kind(env, style));
      else if (pick < 52) t.wdata[k] = '0;
      else if (pick < 67) begin
        bit zero_now = model_line(env, tenant.port, addr) == '0;
        t.wdata[k] = zero_now ? make_line(env, fitting_kind(env, style)) : '0;
      end else if (pick < 75) begin
        t.wdata[k] = env.rng.percent(70) ? make_line(env, LINE_RANDOM) :
            make_line(env, fitting_kind(env, style));
      end else begin
        int data_pick = int'(env.rng.range(0, 99));
        t.wstrb[k] = partial_mask(env);
        if (data_pick < 50) t.wdata[k] = make_line(env, fitting_kind(env, style));
        else if (data_pick < 80) t.wdata[k] = make_line(env, LINE_RANDOM);
        else t.wdata[k] = '0;
      end
    end
    if (env.rng.percent(20)) t.w_delay = int'(env.rng.range(1, 30));
    return t;
  endfunction

  // A line needs a field update if its zero state changes, or if it is nonzero and fits no 16
  // or 32 B slot (an exception claim, unless the line holds one or the page is raw)
  function automatic bit needs_update(tb_env env, axi_txn t);
    for (int k = 0; k < t.beats(); k++) begin
      longint unsigned addr = beat_addr(t, k) & ~64'd63;
      bit [DATA_W-1:0] old_line = model_line(env, t.port, addr);
      bit [DATA_W-1:0] new_line = old_line;
      for (int b = 0; b < STRB_W; b++) if (t.wstrb[k][b]) new_line[8*b+:8] = t.wdata[k][8*b+:8];
      if ((old_line == '0) != (new_line == '0)) return 1'b1;
      if (new_line != '0 && !fits_32b_slot(new_line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send(tb_env env, held_run run, held_tenant tenant, axi_txn t);
    while (env.master[tenant.port].outstanding >= tenant.limit) env.cycles(1);
    if (t.write) begin
      held_write w = new();
      w.txn = t;
      w.tenant = tenant.port;
      w.hpn = longint'(t.addr[35:12]);
      w.update = needs_update(env, t);
      run.writes.push_back(w);
      tenant.last_write = t;
    end
    env.master[tenant.port].push(t);
    run.issued.push_back(t);
  endtask

  // Every slot's first page, written whole on all ports at once
  task automatic preload(tb_env env, held_run run);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      held_tenant tenant = run.tenants[p];
      foreach (tenant.slot_page[slot]) send(env, run, tenant, rotate(env, tenant, slot));
    end
    env.wait_idle();
  endtask

  task automatic tenant_traffic(tb_env env, held_run run, int port, int requests);
    held_tenant tenant = run.tenants[port];
    for (int i = 0; i < requests && !env.stop_traffic; i++) begin
      int slot = int'(env.rng.range(0, tenant.slot_page.size() - 1));
      if (env.rng.range(0, 999) < ROTATE_PER_THOUSAND && can_rotate(tenant, slot)) begin
        send(env, run, tenant, rotate(env, tenant, slot));
        run.rotations++;
      end else if (env.rng.percent(30)) begin
        send(env, run, tenant, read_request(env, tenant, slot));
      end else begin
        send(env, run, tenant, write_request(env, tenant, slot));
      end
      if (env.rng.percent(10)) env.cycles(int'(env.rng.range(1, 40)));
    end
  endtask

  task automatic all_traffic(tb_env env, held_run run, int requests);
    fork
      tenant_traffic(env, run, 0, requests);
      tenant_traffic(env, run, 1, requests);
      tenant_traffic(env, run, 2, requests);
      tenant_traffic(env, run, 3, requests);
    join
  endtask

  // Every phase delays the fills of one or two pages of most tenants and picks the DRAM's
  // backpressure, from none to write channels that take a beat in one cycle of four
  task automatic change_phases(tb_env env, held_run run);
    while (!env.stop_traffic) begin
      env.dram.clear_slow_reads();
      for (int p = 0; p < NUM_TENANTS; p++) begin
        held_tenant tenant = run.tenants[p];
        int pages = env.rng.percent(20) ? 0 : int'(env.rng.range(1, 2));
        for (int i = 0; i < pages; i++) begin
          int slot = int'(env.rng.range(0, tenant.slot_page.size() - 1));
          longint unsigned beat = entry_beat(env, tenant.slot_page[slot]);
          env.dram.slow_reads(beat, beat + 64, int'(env.rng.range(DELAY_MIN, DELAY_MAX)));
        end
      end
      case (env.rng.range(0, 3))
        0: begin
          env.dram.ar_ready_percent = 100;
          env.dram.aw_ready_percent = 100;
          env.dram.w_ready_percent  = 100;
        end
        1: begin
          env.dram.ar_ready_percent = 70;
          env.dram.aw_ready_percent = 70;
          env.dram.w_ready_percent  = 70;
        end
        2: begin
          env.dram.ar_ready_percent = 90;
          env.dram.aw_ready_percent = 30;
          env.dram.w_ready_percent  = 25;
        end
        default: begin
          env.dram.ar_ready_percent = 40;
          env.dram.aw_ready_percent = 80;
          env.dram.w_ready_percent  = 80;
        end
      endcase
      env.dram.write_extra = env.rng.percent(25) ? 400 : 8;
      run.phases++;
      for (int c = int'(env.rng.range(PHASE_MIN, PHASE_MAX)); c > 0 && !env.stop_traffic; c -= 50)
        env.cycles(50);
    end
    env.dram.clear_slow_reads();
    env.dram.ar_ready_percent = 100;
    env.dram.aw_ready_percent = 100;
    env.dram.w_ready_percent  = 100;
    env.dram.write_extra = 8;
  endtask

  // A write waited for a fill when a delayed read of its page's entry beat was under way after
  // the write had its data, returned over HOLD_CYCLES later, and the B came after it. The ports
  // cannot tell a lookup's fill from a field update's.
  task automatic report_holds(tb_env env, held_run run, string name);
    tb_dram_burst fills[longint unsigned][$];
    bit behind[int];
    int held = 0;
    int held_update = 0;
    int updates = 0;
    longint longest = 0;
    int fills_done = 0;
    foreach (env.dram.delayed_log[i]) begin
      tb_dram_burst fill = env.dram.delayed_log[i];
      if (fill.r_done < 0) continue;
      fills[fill.addr].push_back(fill);
      fills_done++;
    end
    foreach (run.writes[i]) begin
      held_write w = run.writes[i];
      longint unsigned beat = entry_beat(env, w.hpn);
      longint ready = w.txn.t_w_done > w.txn.t_accept ? w.txn.t_w_done : w.txn.t_accept;
      tb_dram_burst blocker = null;
      tb_dram_burst candidates[$];
      if (w.update) updates++;
      if (!w.txn.accepted || w.txn.t_done == 0 || !fills.exists(beat)) continue;
      candidates = fills[beat];
      foreach (candidates[j]) begin
        tb_dram_burst fill = candidates[j];
        if (fill.t_accept <= w.txn.t_done && fill.r_done >= ready + HOLD_CYCLES &&
            fill.r_done <= w.txn.t_done)
          blocker = fill;
      end
      if (blocker == null) continue;
      held++;
      if (w.update) held_update++;
      if (w.txn.t_done - ready > longest) longest = w.txn.t_done - ready;

      // Writes of other pages of the tenant that were ready well before the fill returned and
      // completed after it
      foreach (run.writes[k]) begin
        held_write other = run.writes[k];
        longint other_ready;
        if (other.tenant != w.tenant || other.hpn == w.hpn || !other.txn.accepted) continue;
        other_ready = other.txn.t_w_done > other.txn.t_accept ? other.txn.t_w_done :
            other.txn.t_accept;
        if (other_ready >= ready && other_ready + HOLD_CYCLES <= blocker.r_done &&
            other.txn.t_done > blocker.r_done)
          behind[other.txn.serial] = 1'b1;
      end
    end
    $display("%s: %0d delayed entry reads answered, %0d writes, %0d with a field update by the model",
             name, fills_done, run.writes.size(), updates);
    $display("%s: %0d writes waited over %0d cycles for a delayed fill of their page's entry, %0d of them with a field update, longest %0d cycles from data to B",
             name, held, HOLD_CYCLES, held_update, longest);
    $display("%s: %0d writes to other pages of the same tenant were ready over %0d cycles before such a fill returned and ended after it",
             name, behind.num(), HOLD_CYCLES);
    if (held_update == 0)
      tb_error($sformatf("%s: no write with a field update waited on a delayed fill", name));
  endtask

  task automatic report_counters(tb_env env, string name);
    longint unsigned relayouts_total = 0;
    for (int p = 0; p < NUM_TENANTS; p++) begin
      longint unsigned relayouts;
      longint unsigned misses;
      longint unsigned hits;
      env.read_counter(p, CNT_RELAYOUTS, relayouts);
      env.read_counter(p, CNT_XLAT_MISS, misses);
      env.read_counter(p, CNT_XLAT_HIT, hits);
      relayouts_total += relayouts;
      $display("%s: tenant %0d RELAYOUTS %0d, XLAT_MISS %0d, XLAT_HIT %0d", name, p, relayouts,
               misses, hits);
    end
    if (relayouts_total == 0) tb_error($sformatf("%s: no overflow relayout happened", name));
  endtask

  task automatic wait_status_idle(tb_env env, string what, output bit [31:0] status);
    for (int i = 0; i < IDLE_POLLS; i++) begin
      env.read_reg(REG_STATUS, status);
      if (status[ST_IDLE]) return;
    end
    tb_error($sformatf("%s: STATUS.IDLE still clear after %0d reads (STATUS %08h)", what, IDLE_POLLS,
                       status));
  endtask

  // Every request accepted since the last reset answered once, every page read back
  task automatic drain_and_check(tb_env env, held_run run, string name);
    bit [31:0] status;
    int unanswered = 0;
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) begin
      held_tenant tenant = run.tenants[p];
      foreach (tenant.used_pages[i]) begin
        axi_txn t = env.new_txn(p, 1'b0, tenant.used_pages[i], 0, 63);
        while (env.master[p].outstanding >= 16) env.cycles(1);
        env.master[p].push(t);
        run.issued.push_back(t);
      end
    end
    env.wait_idle();
    foreach (run.issued[i]) begin
      if (!run.issued[i].accepted || run.issued[i].t_done == 0) begin
        unanswered++;
        if (unanswered <= 5)
          tb_error($sformatf("%s: %s was never answered", name, run.issued[i].describe()));
      end
    end
    if (unanswered > 0) tb_error($sformatf("%s: %0d requests never answered", name, unanswered));
    wait_status_idle(env, name, status);
    $display("%s: %0d requests answered, %0d page rotations, %0d phases, STATUS %08h", name,
             run.issued.size(), run.rotations, run.phases, status);
  endtask

  task automatic test_held_stress(tb_env env);
    held_run run = plan_run(env);
    configure(env, run);
    preload(env, run);
    env.stop_traffic = 1'b0;
    fork
      begin
        all_traffic(env, run, STRESS_REQUESTS);
        env.stop_traffic = 1'b1;
      end
      change_phases(env, run);
    join
    drain_and_check(env, run, "held_stress");
    report_holds(env, run, "held_stress");
    report_counters(env, "held_stress");
  endtask

  // Reset in mid-traffic

  // Waits for a delayed entry read whose data is still far off, then resets at a random cycle
  // before that data is due
  task automatic reset_at_delayed_fill(tb_env env, held_run run);
    tb_dram_burst fill = null;
    longint deadline;
    env.cycles(int'(env.rng.range(3000, 12000)));
    deadline = tb_cycle + FILL_WAIT_CYCLES;
    while (fill == null && tb_cycle < deadline) begin
      foreach (env.dram.reads[i]) begin
        if (env.dram.reads[i].delayed_by > 0 && env.dram.reads[i].ready_at > tb_cycle + 8) begin
          fill = env.dram.reads[i];
          break;
        end
      end
      if (fill == null) env.cycles(1);
    end
    if (fill == null) begin
      tb_error($sformatf("held_stress_reset: no delayed entry read outstanding within %0d cycles",
                         FILL_WAIT_CYCLES));
    end else begin
      longint room = fill.ready_at - tb_cycle - 4;
      if (room > 500) room = 500;
      env.cycles(int'(env.rng.range(0, int'(room))));
    end
    run.reset_fill = fill;
    run.reset_cycle = tb_cycle;
    env.set_reset(1'b1);
  endtask

  task automatic expect_reg(tb_env env, bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_reg(addr, value);
    if (value != expected)
      tb_error($sformatf("held_stress_reset: %s at %03h reads %08h after reset, expected %08h", what,
                         addr, value, expected));
  endtask

  // Registers at their reset values, and counters holding only the accesses made since
  task automatic check_after_reset(tb_env env, int port, int other);
    bit [31:0] status;
    wait_status_idle(env, "held_stress_reset", status);
    if (status != 32'h100)
      tb_error($sformatf("held_stress_reset: STATUS %08h after reset, expected 00000100", status));
    expect_reg(env, REG_ID, 32'h494d_4301, "ID");
    expect_reg(env, REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(env, REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(env, REG_TENANT_EN, 0, "TENANT_EN");
    expect_reg(env, REG_MAP_BASE, DEF_MAP_BASE, "MAP_BASE");
    expect_reg(env, REG_REC_BASE, DEF_REC_BASE, "REC_BASE");
    expect_reg(env, REG_CTRL_BASE, DEF_CTRL_BASE, "CTRL_BASE");
    expect_reg(env, REG_DATA_BASE, DEF_DATA_BASE, "DATA_BASE");
    expect_reg(env, REG_DATA_LIMIT, DEF_DATA_LIMIT, "DATA_LIMIT");
    expect_reg(env, REG_BG_SHARE, 1024, "BG_SHARE");
    expect_reg(env, REG_EPOCH_CYCLES, 0, "EPOCH_CYCLES");
    expect_reg(env, REG_WMARK_STATUS, 0, "WMARK_STATUS");
    expect_reg(env, REG_EPOCH_COUNT, 0, "EPOCH_COUNT");
    expect_reg(env, REG_EPOCH_SKIPPED, 0, "EPOCH_SKIPPED");
    expect_reg(env, REG_RELEASE_TENANT, 0, "RELEASE_TENANT");
    expect_reg(env, REG_RELEASE_FIRST, 0, "RELEASE_FIRST");
    expect_reg(env, REG_RELEASE_LIMIT, 0, "RELEASE_LIMIT");
    expect_reg(env, REG_RELEASE_NEXT, 0, "RELEASE_NEXT");
    if (env.ctl.irq !== 1'b0) tb_error("held_stress_reset: o_irq set after reset");
    for (int t = 0; t < NUM_TENANTS; t++) begin
      expect_reg(env, env.tenant_reg(t, TREG_PART_BASE), 0, $sformatf("tenant %0d PART_BASE", t));
      expect_reg(env, env.tenant_reg(t, TREG_PART_LIMIT), 0, $sformatf("tenant %0d PART_LIMIT", t));
      expect_reg(env, env.tenant_reg(t, TREG_WEIGHT), 1, $sformatf("tenant %0d WEIGHT", t));
      expect_reg(env, env.tenant_reg(t, TREG_WAY_MASK), 0, $sformatf("tenant %0d WAY_MASK", t));
      expect_reg(env, env.tenant_reg(t, TREG_SHARED_TRK_CAP), 8,
                 $sformatf("tenant %0d SHARED_TRK_CAP", t));
      expect_reg(env, env.tenant_reg(t, TREG_USAGE_LO), 0, $sformatf("tenant %0d USAGE_LO", t));
      expect_reg(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), 0,
                 $sformatf("tenant %0d CHUNK_BYTES_LO", t));
      expect_reg(env, env.tenant_reg(t, TREG_DEMOTE_TOKENS), 16,
                 $sformatf("tenant %0d DEMOTE_TOKENS", t));
      expect_reg(env, env.tenant_reg(t, TREG_TOKENS_LEFT), 0, $sformatf("tenant %0d TOKENS_LEFT", t));
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        longint unsigned value;
        longint unsigned expected = 0;
        counter_e counter = counter_e'(k);
        if (t == port && (counter == CNT_HOST_RD || counter == CNT_HOST_WR)) expected = 1;
        if (t == port && counter == CNT_ERR_DISABLED) expected = 2;
        if (t == other && (counter == CNT_HOST_RD || counter == CNT_ERR_DISABLED)) expected = 1;
        env.read_counter(t, counter, value);
        if (value != expected)
          tb_error($sformatf("held_stress_reset: tenant %0d %s reads %0d after reset, expected %0d",
                             t, counter.name(), value, expected));
      end
    end
  endtask

  // No flush since INIT closed the control block, so RESTORE finds no image
  task automatic restore_refused(tb_env env);
    bit [31:0] status;
    bit [31:0] irq_status;
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE after reset");
    env.read_reg(REG_STATUS, status);
    env.read_reg(REG_IRQ_STATUS, irq_status);
    if (!status[ST_RESTORE_ERR] || status[ST_READY])
      tb_error($sformatf("held_stress_reset: RESTORE with no flushed image left STATUS %08h", status));
    if (!irq_status[IRQ_RESTORE_DONE])
      tb_error($sformatf("held_stress_reset: IRQ_STATUS %08h after RESTORE", irq_status));
    env.write_reg(REG_IRQ_STATUS, '1);
  endtask

  task automatic test_held_stress_reset(tb_env env);
    held_run run = plan_run(env);
    axi_txn read;
    axi_txn write;
    axi_txn other_read;
    int port;
    int other;
    longint unsigned hpn;
    longint released;
    configure(env, run);
    env.write_reg(REG_BG_SHARE, 2048);
    env.write_reg(REG_IRQ_ENABLE, 32'h1ff);
    for (int t = 0; t < NUM_TENANTS; t++) env.write_reg(env.tenant_reg(t, TREG_DEMOTE_TOKENS), 4);
    preload(env, run);

    // Traffic until the reset, which drops every request in flight on both ends
    env.stop_traffic = 1'b0;
    fork
      begin : traffic_then_reset
        fork
          all_traffic(env, run, 1000000);
          change_phases(env, run);
          reset_at_delayed_fill(env, run);
        join_any
        disable fork;
      end
    join
    foreach (env.master[p]) env.master[p].abort();
    run.issued.delete();
    run.writes.delete();
    env.dram.clear_slow_reads();
    env.dram.ar_ready_percent = 100;
    env.dram.aw_ready_percent = 100;
    env.dram.w_ready_percent = 100;

    // A read and a write of the page whose fill was cut off, and a read on the next port, all
    // valid in the first cycle after reset
    if (run.reset_fill != null) begin
      port = run.reset_fill.tenant();
      hpn  = (longint'(run.reset_fill.addr) - (longint'(env.map_base) << 12)) >> 5;
      $display("held_stress_reset: reset at cycle %0d with the entry read of page %06h (tenant %0d) due at %0d",
               run.reset_cycle, hpn, port, run.reset_fill.ready_at);
    end else begin
      port = 0;
      hpn  = env.page_of(0, 0);
    end
    other = (port + 1) % NUM_TENANTS;
    read = env.new_txn(port, 1'b0, hpn, 0, 3);
    write = env.new_txn(port, 1'b1, hpn, 64, 1);
    other_read = env.new_txn(other, 1'b0, env.page_of(other, 0), 0, 0);
    env.master[port].push(write);
    env.master[port].push(read);
    env.master[other].push(other_read);
    env.cycles(int'(env.rng.range(2, 10)));
    env.set_reset(1'b0);
    released = tb_cycle;
    env.wait_idle();
    $display("held_stress_reset: after the reset ended at cycle %0d, AW at %0d, AR at %0d and %0d",
             released, write.t_accept, read.t_accept, other_read.t_accept);
    check_after_reset(env, port, other);
    restore_refused(env);

    // INIT, then the same stress on the same pages, which read zeros first
    run.phases = 0;
    configure(env, run);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      held_tenant tenant = run.tenants[p];
      foreach (tenant.used_pages[i]) begin
        axi_txn t = env.new_txn(p, 1'b0, tenant.used_pages[i], 0, 63);
        send(env, run, tenant, t);
      end
    end
    env.wait_idle();
    foreach (run.tenants[p]) begin
      held_tenant tenant = run.tenants[p];
      foreach (tenant.slot_page[slot])
        send(env, run, tenant, styled_page(env, p, tenant.slot_page[slot], tenant.slot_style[slot]));
    end
    env.wait_idle();
    env.stop_traffic = 1'b0;
    fork
      begin
        all_traffic(env, run, RESET_ROUND_REQUESTS);
        env.stop_traffic = 1'b1;
      end
      change_phases(env, run);
    join
    drain_and_check(env, run, "held_stress_reset");
    report_holds(env, run, "held_stress_reset");
  endtask

  task automatic run_held_stress_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "held_stress": test_held_stress(env);
      "held_stress_reset": test_held_stress_reset(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
