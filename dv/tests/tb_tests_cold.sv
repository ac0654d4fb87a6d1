// Top-level tests of cold pages, demotion, promotion and the epoch scanner
package tb_tests_cold_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;

  // Longest wait for a scan, a counter or the block going idle
  int cold_wait_cycles = 60000;

  typedef enum int {
    CANDIDATE_PLAIN,
    CANDIDATE_ZERO_BLOCK,
    CANDIDATE_RAW_BLOCK,
    CANDIDATE_TIGHT
  } candidate_e;

  typedef struct {
    longint unsigned demotions;
    longint unsigned abandoned;
    longint unsigned promotions;
    longint unsigned skipped;
    longint unsigned relayouts;
    longint unsigned job_errors;
    longint unsigned err_memory;
    longint unsigned err_space;
    longint unsigned cold_lines;
  } job_counts_t;

  // Lines

  // Cycle of the first background burst of a class and direction after the watch starts
  class burst_watch;
    longint at = -1;
  endclass

  task automatic watch_bg_burst(tb_env env, bit write, imc_pkg::mem_class_e mclass,
                                burst_watch watch);
    fork
      begin
        longint unsigned base = env.dram.bg_bursts[write][mclass];
        longint start = tb_cycle;
        while (env.dram.bg_bursts[write][mclass] == base && tb_cycle - start < cold_wait_cycles)
          env.cycles(1);
        if (env.dram.bg_bursts[write][mclass] != base) watch.at = tb_cycle;
      end
    join_none
  endtask

  function automatic bit [DATA_W-1:0] repeat_word(bit [63:0] word);
    bit [DATA_W-1:0] line;
    for (int j = 0; j < 8; j++) line[64*j+:64] = word;
    return line;
  endfunction

  function automatic bit [DATA_W-1:0] repeat_pattern(bit [127:0] pattern);
    bit [DATA_W-1:0] line;
    for (int j = 0; j < 4; j++) line[128*j+:128] = pattern;
    return line;
  endfunction

  // A whole page that LZ4 shrinks far below its hot chunk. PLAIN lines repeat a 16-byte pattern
  // that no slot encoding holds, so the page is stored raw in 4 KB and each block compresses to
  // about 100 bytes. TIGHT lines are REP8 of one word per block, a 1 KB page with no exception
  // capacity, so any random line overflows it.
  function automatic axi_txn candidate_page(tb_env env, int port, longint unsigned hpn,
                                            candidate_e kind);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 0, 63);
    for (int b = 0; b < 4; b++) begin
      bit [127:0] pattern = {env.rng.next(), env.rng.next()};
      bit [63:0] word = env.rng.next();
      for (int i = 0; i < 16; i++) begin
        bit [DATA_W-1:0] line;
        if (kind == CANDIDATE_TIGHT) begin
          line = repeat_word(word);
        end else begin
          line = repeat_pattern(pattern);
          line[7:0] = 8'(16 * b + i);
        end
        if (kind == CANDIDATE_ZERO_BLOCK && b == 3) line = '0;
        if (kind == CANDIDATE_RAW_BLOCK && b == 2) line = env.rng.wide();
        t.wdata[16*b+i] = line;
      end
    end
    return t;
  endfunction

  function automatic axi_txn random_line_write(tb_env env, int port, longint unsigned hpn,
                                               int line, int beats = 1);
    axi_txn t = env.new_txn(port, 1'b1, hpn, 64 * line, beats - 1);
    for (int k = 0; k < beats; k++) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  // Old contents of the lines of a write that may end SLVERR and keep them, which the model
  // gets back if it does. Only for lines no other write touches meanwhile.
  class kept_lines;
    axi_txn write;
    longint keys[$];
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] unknown[$];
    bit existed[$];
  endclass

  function automatic kept_lines keep_lines(tb_env env, axi_txn t);
    kept_lines kept = new();
    longint unsigned first;
    longint unsigned last;
    kept.write = t;
    burst_span(t, first, last);
    for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
      longint key = env.model.line_key(t.port, line << 6);
      kept.keys.push_back(key);
      kept.existed.push_back(env.model.line_data.exists(key));
      kept.data.push_back(env.model.line_data.exists(key) ? env.model.line_data[key] : '0);
      kept.unknown.push_back(env.model.line_unknown.exists(key) ? env.model.line_unknown[key] : '0
                             );
    end
    return kept;
  endfunction

  function automatic void settle_lines(tb_env env, kept_lines kept);
    if (kept.write.resp_seen == RESP_OKAY) return;
    foreach (kept.keys[i]) begin
      if (kept.existed[i]) env.model.line_data[kept.keys[i]] = kept.data[i];
      else env.model.line_data.delete(kept.keys[i]);
      if (kept.unknown[i] != 0) env.model.line_unknown[kept.keys[i]] = kept.unknown[i];
      else env.model.line_unknown.delete(kept.keys[i]);
    end
  endfunction

  // Registers and counters

  // Tenant 0 gets as many regions as asked, the others one region each
  task automatic setup_cold(tb_env env, int regions);
    env.program_tenants(64, 16'h100);
    env.set_partition(0, 16'h1000, 16'h1000 + 64 * regions);
    env.init_block();
    env.enable_tenants('1);
  endtask

  task automatic epoch(tb_env env);
    env.write_reg(REG_CTRL, 32'(1) << CTRL_EPOCH);
  endtask

  task automatic set_tokens(tb_env env, int t, int tokens);
    env.write_reg(env.tenant_reg(t, TREG_DEMOTE_TOKENS), 32'(tokens));
  endtask

  task automatic tokens_left(tb_env env, int t, output int tokens);
    bit [31:0] value;
    env.read_reg(env.tenant_reg(t, TREG_TOKENS_LEFT), value);
    tokens = int'(value[15:0]);
  endtask

  task automatic read_figure(tb_env env, bit [15:0] low_addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(low_addr, low);
    env.read_reg(low_addr + 4, high);
    value = {high[3:0], low};
  endtask

  task automatic job_counts(tb_env env, int t, output job_counts_t counts);
    env.read_counter(t, CNT_DEMOTIONS, counts.demotions);
    env.read_counter(t, CNT_DEMO_ABANDONED, counts.abandoned);
    env.read_counter(t, CNT_PROMOTIONS, counts.promotions);
    env.read_counter(t, CNT_PROMO_SKIPPED, counts.skipped);
    env.read_counter(t, CNT_RELAYOUTS, counts.relayouts);
    env.read_counter(t, CNT_JOB_ERRORS, counts.job_errors);
    env.read_counter(t, CNT_ERR_MEMORY, counts.err_memory);
    env.read_counter(t, CNT_ERR_SPACE, counts.err_space);
    env.read_counter(t, CNT_COLD_LINE_RD, counts.cold_lines);
  endtask

  task automatic expect_count(tb_env env, int t, counter_e k, longint unsigned expected,
                              string what);
    longint unsigned value;
    env.read_counter(t, k, value);
    if (value != expected)
      tb_error($sformatf(
               "%s: tenant %0d %s reads %0d, expected %0d", what, t, k.name(), value, expected));
  endtask

  // The scan bit may rise a few cycles after the EPOCH write
  task automatic wait_scan(tb_env env, string what, output bit ok);
    bit [31:0] status;
    longint start;
    env.cycles(8);
    start = tb_cycle;
    ok = 1'b0;
    while (tb_cycle - start < cold_wait_cycles) begin
      env.read_reg(REG_STATUS, status);
      if (!status[ST_SCAN_BUSY]) begin
        ok = 1'b1;
        return;
      end
    end
    tb_error($sformatf("%s: STATUS.SCAN_BUSY still set after %0d cycles", what, cold_wait_cycles));
  endtask

  task automatic wait_count(tb_env env, int t, counter_e k, longint unsigned target, string what,
                            output bit ok);
    longint unsigned value;
    longint start = tb_cycle;
    ok = 1'b0;
    while (tb_cycle - start < cold_wait_cycles) begin
      env.read_counter(t, k, value);
      if (value >= target) begin
        ok = 1'b1;
        return;
      end
      env.cycles(20);
    end
    tb_error($sformatf(
             "%s: tenant %0d %s reads %0d after %0d cycles, expected %0d",
             what,
             t,
             k.name(),
             value,
             cold_wait_cycles,
             target
             ));
  endtask

  // Ports idle, then no job or memory access left in flight
  task automatic wait_quiet(tb_env env, string what);
    bit [31:0] status;
    longint start;
    env.wait_idle();
    start = tb_cycle;
    while (tb_cycle - start < cold_wait_cycles) begin
      env.read_reg(REG_STATUS, status);
      if (status[ST_IDLE]) return;
      env.cycles(20);
    end
    tb_error($sformatf("%s: STATUS.IDLE clear %0d cycles after the ports went idle", what,
                       cold_wait_cycles));
  endtask

  // Pages written and left alone are demoted by the second epoch after the writes, because the
  // first one clears the access bits that the writes set
  task automatic demote_pages(tb_env env, int t, int pages, string what, output bit ok,
                             input bit quiet = 1'b1);
    longint unsigned earlier;
    if (quiet) env.wait_idle();
    env.read_counter(t, CNT_DEMOTIONS, earlier);
    epoch(env);
    wait_scan(env, {what, ", first epoch"}, ok);
    if (!ok) return;
    epoch(env);
    wait_count(env, t, CNT_DEMOTIONS, earlier + pages, {what, ", demotions"}, ok);
    if (ok && quiet) wait_quiet(env, what);
  endtask

  // The clearing epoch of a round runs with no tokens, so no page of an earlier round is
  // demoted, and the next one with one token for the page of this round
  task automatic one_demotion_epochs(tb_env env, string what, output bit ok);
    set_tokens(env, 0, 0);
    epoch(env);
    wait_scan(env, what, ok);
    set_tokens(env, 0, 1);
    if (ok) epoch(env);
  endtask

  task automatic wait_bg_burst(tb_env env, bit write, imc_pkg::mem_class_e mclass, int bursts,
                               output bit seen);
    longint unsigned target = env.dram.bg_bursts[write][mclass] + bursts;
    longint start = tb_cycle;
    while (env.dram.bg_bursts[write][mclass] < target && tb_cycle - start < cold_wait_cycles)
      env.cycles(1);
    seen = env.dram.bg_bursts[write][mclass] >= target;
  endtask

  task automatic wait_bg_b(tb_env env, int responses, output bit seen);
    longint unsigned target = env.dram.bg_b_done[CLASS_MIGR] + responses;
    longint start = tb_cycle;
    while (env.dram.bg_b_done[CLASS_MIGR] < target && tb_cycle - start < cold_wait_cycles)
      env.cycles(1);
    seen = env.dram.bg_b_done[CLASS_MIGR] >= target;
  endtask

  // Block writes may be merged into fewer bursts, so we wait until every one issued so far has
  // its B
  task automatic wait_bg_writes_done(tb_env env, output bit seen);
    longint unsigned issued = env.dram.bg_bursts[1][CLASS_MIGR];
    longint start = tb_cycle;
    seen = 1'b0;
    while (tb_cycle - start < cold_wait_cycles) begin
      if (env.dram.bg_bursts[1][CLASS_MIGR] > issued &&
          env.dram.bg_b_done[CLASS_MIGR] == env.dram.bg_bursts[1][CLASS_MIGR]) begin
        seen = 1'b1;
        return;
      end
      env.cycles(1);
    end
  endtask


  // Cold pages written straight into DRAM

  // Bytes into the DRAM model, beat by beat
  task automatic put_bytes(tb_env env, longint unsigned addr, byte unsigned data[$]);
    foreach (data[i]) begin
      longint unsigned byte_addr = addr + i;
      bit [DATA_W-1:0] beat = '0;
      bit [STRB_W-1:0] strb = '0;
      bit [5:0] lane = 6'(byte_addr % 64);
      beat[8*lane+:8] = data[i];
      strb[lane] = 1'b1;
      env.dram.poke(byte_addr >> 6, beat, strb);
    end
  endtask

  task automatic put_value(tb_env env, longint unsigned addr, longint unsigned value, int bytes);
    byte unsigned data[$];
    for (int i = 0; i < bytes; i++) data.push_back(8'(value >> (8 * i)));
    put_bytes(env, addr, data);
  endtask

  // An LZ4 block of a 16-byte pattern repeated to 1,024 bytes: 16 literals, a match of 996 at
  // offset 16, and 12 literals, since the format wants the last 5 bytes and the 12 bytes after
  // the last match start as literals
  function automatic void pattern_stream(bit [127:0] pattern, ref byte unsigned stream[$]);
    stream.delete();
    stream.push_back(8'hff);
    stream.push_back(8'h01);
    for (int i = 0; i < 16; i++) stream.push_back(pattern[8*i+:8]);
    stream.push_back(8'h10);
    stream.push_back(8'h00);
    stream.push_back(8'd255);
    stream.push_back(8'd255);
    stream.push_back(8'd255);
    stream.push_back(8'd212);
    stream.push_back(8'hc0);
    for (int i = 4; i < 16; i++) stream.push_back(pattern[8*i+:8]);
  endfunction

  // Sixteen pages of four 64 B blocks fill frame t for each of the first tenants. The allocator
  // state goes into the control block and RESTORE loads it, so pages 0 to 15 of those tenants
  // start COLD with no demotion.
  localparam int PRELOADED_PAGES = 16;
  localparam int PRELOADED_STREAM = 37;

  task automatic preload_cold_tenants(tb_env env, int tenants);
    longint unsigned frames = longint'(env.data_limit) - longint'(env.data_base);
    longint unsigned ctrl = longint'(env.ctrl_base) << 12;
    byte unsigned bytes[$];
    bit [31:0] status;

    // Every entry of the partitions ZERO, as INIT would leave them
    for (int t = 0; t < NUM_TENANTS; t++)
      for (longint unsigned hpn = env.model.part_base[t]; hpn < env.model.part_limit[t]; hpn += 2)
        env.dram.poke(((longint'(env.map_base) << 12) + 32 * hpn) >> 6, '0, '1);

    for (int t = 0; t < tenants; t++) begin
      longint unsigned frame = (longint'(env.data_base) + t) << 12;
      for (int page = 0; page < PRELOADED_PAGES; page++) begin
        longint unsigned hpn = env.page_of(t, page);
        bit [255:0] entry = 256'd2 | (256'(t) << 2);
        for (int b = 0; b < 4; b++) begin
          bit [127:0] pattern = {env.rng.next(), env.rng.next()};
          longint unsigned chunk = frame + 64 * (4 * page + b);
          pattern_stream(pattern, bytes);
          put_bytes(env, chunk, bytes);
          entry[72+40*b+:29] = 29'(chunk >> 6);
          entry[101+40*b+:11] = 11'(PRELOADED_STREAM);
          for (int i = 0; i < 16; i++)
            env.model.line_data[env.model.line_key(t, (hpn << 12) + 64 * (16 * b + i))] =
                repeat_pattern(pattern);
        end
        bytes.delete();
        for (int i = 0; i < 32; i++) bytes.push_back(entry[8*i+:8]);
        put_bytes(env, (longint'(env.map_base) << 12) + 32 * hpn, bytes);
      end
    end

    // The tenants' frames carved and full, no list holds a chunk
    bytes.delete();
    repeat (16 * tenants) bytes.push_back(0);
    for (int f = 0; f < tenants; f++) bytes[16*f+15] = 8'h80;
    put_bytes(env, longint'(env.rec_base) << 12, bytes);

    bytes.delete();
    repeat (320) bytes.push_back(0);
    put_bytes(env, ctrl, bytes);
    put_value(env, ctrl, 32'h4143_4d49, 4);
    put_value(env, ctrl + 4, tenants, 4);
    put_value(env, ctrl + 8, (frames - tenants) * 4096, 8);
    for (int t = 0; t < tenants; t++) begin
      put_value(env, ctrl + 16 + 8 * t, 4096, 8);
      put_value(env, ctrl + 264 + 8 * t, 4096, 8);
    end

    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE");
    env.read_reg(REG_STATUS, status);
    if (!status[ST_READY])
      tb_error($sformatf("preload_cold: RESTORE left READY clear (%08h)", status));
    env.model.ready = 1'b1;
    env.enable_tenants('1);
  endtask

  task automatic preload_cold(tb_env env);
    env.program_tenants(64, 16'h100);
    env.set_partition(0, 16'h1000, 16'h1000 + 64);
    preload_cold_tenants(env, 1);
  endtask

  // Cold read, then promotion
  task automatic test_cold_read(tb_env env);
    longint unsigned hpn[4];
    axi_txn first;
    bit ok;
    setup_cold(env, 2);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 4; i++) begin
      hpn[i] = env.page_of(0, 64 + i);
      env.issue(candidate_page(env, 0, hpn[i], candidate_e'(i)));
    end
    demote_pages(env, 0, 4, "cold_read", ok);
    if (!ok) return;
    expect_count(env, 0, CNT_DEMO_ABANDONED, 0, "cold_read");

    // One line of block 2, then a whole page
    first = env.new_txn(0, 1'b0, hpn[0], 64 * 37, 0);
    env.issue(first);
    env.issue(env.new_txn(0, 1'b0, hpn[2], 0, 63));
    env.wait_idle();
    $display("cold_read: single-line cold read answered %0d cycles after its AR",
             first.t_first - first.t_accept);
    wait_count(env, 0, CNT_PROMOTIONS, 2, "cold_read promotions", ok);
    wait_quiet(env, "cold_read");

    // Hot again
    env.issue(env.new_txn(0, 1'b0, hpn[0], 0, 63));
    env.wait_idle();
    expect_count(env, 0, CNT_COLD_LINE_RD, 65, "cold_read");
    expect_count(env, 0, CNT_PROMOTIONS, 2, "cold_read");
    expect_count(env, 0, CNT_PROMO_SKIPPED, 0, "cold_read");
    env.expect_layout(0, hpn[0], "hot", -1, -1, -1);
    env.expect_layout(0, hpn[2], "hot", -1, -1, -1);
    env.expect_layout(0, hpn[1], "cold");
    env.expect_layout(0, hpn[3], "cold");
  endtask

  // Writes to cold pages park and are merged into the promotion
  task automatic test_cold_write(tb_env env);
    longint unsigned hpn[4];
    bit ok;
    axi_txn partial;
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 4; i++) begin
      hpn[i] = env.page_of(0, 8 + i);
      env.issue(candidate_page(env, 0, hpn[i], candidate_e'(i)));
    end
    demote_pages(env, 0, 4, "cold_write", ok);
    if (!ok) return;

    // Partial strobes on one line, then a read of it
    partial = random_line_write(env, 0, hpn[0], 3);
    partial.wstrb[0] = env.rng.wide() [STRB_W-1:0];
    env.issue(partial);
    env.issue(env.new_txn(0, 1'b0, hpn[0], 64 * 3, 0));

    // Eight lines in one burst, a line of the zero block, and the whole page read behind them
    env.issue(random_line_write(env, 0, hpn[1], 0, 8));
    env.issue(random_line_write(env, 0, hpn[1], 60));
    env.issue(env.new_txn(0, 1'b0, hpn[1], 0, 63));

    // Zeros over the raw block
    begin
      axi_txn zeros = env.new_txn(0, 1'b1, hpn[2], 64 * 32, 15);
      foreach (zeros.wdata[k]) zeros.wdata[k] = '0;
      env.issue(zeros);
    end

    // Narrow, WRAP and unaligned bursts on the tight page
    env.narrow_percent = 50;
    env.wrap_percent = 30;
    env.partial_percent = 30;
    for (int i = 0; i < 8; i++) env.issue(env.random_txn(0, i % 3 != 2, hpn[3], 8));

    env.wait_idle();
    wait_count(env, 0, CNT_PROMOTIONS, 4, "cold_write promotions", ok);
    wait_quiet(env, "cold_write");
    expect_count(env, 0, CNT_PROMOTIONS, 4, "cold_write, one promotion per page");
    env.read_back(0, hpn[0], 1);
    env.read_back(0, hpn[1], 3);
    env.wait_idle();
    foreach (hpn[i]) env.expect_layout(0, hpn[i], "hot", -1, -1, -1);
  endtask

  // Phases of a demotion, told apart by its traffic at the memory port
  localparam int NUM_PHASES = 7;
  localparam string PHASE_NAME[NUM_PHASES] = '{
      "at the EPOCH write",
      "at the first background metadata read",
      "at the first line read",
      "400 cycles into compression",
      "at the first block write",
      "at the first block write's B",
      "once every block write has its B"
  };

  task automatic wait_phase(tb_env env, int phase, output bit seen);
    seen = 1'b1;
    case (phase)
      0: ;
      1: wait_bg_burst(env, 1'b0, CLASS_META, 1, seen);
      2: wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
      3: begin
        wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
        env.cycles(400);
      end
      4: wait_bg_burst(env, 1'b1, CLASS_MIGR, 1, seen);
      5: wait_bg_b(env, 1, seen);
      default: wait_bg_writes_done(env, seen);
    endcase
  endtask

  // A write on a page under demotion, at each phase. A write accepted before the demotion's
  // first block B is surely before its commit, so the demotion must give up. Later it may
  // already be committed, and then the write parks and the page is promoted again.
  task automatic write_during_demotion(tb_env env, candidate_e kind, int lines, string name);
    int gave_up = 0;
    env.dram.write_latency = 200;
    setup_cold(env, NUM_PHASES);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      // Each round has its own region, below the earlier ones, so its page takes the one token
      longint unsigned hpn = env.page_of(0, 64 * (NUM_PHASES - 1 - phase));
      job_counts_t earlier;
      job_counts_t later;
      bit ok;
      bit seen;
      bit early;
      bit held;
      longint unsigned block_b;
      axi_txn write;
      burst_watch line_read = new();
      // A read that finds its page COLD is answered before its promotion commits, so the
      // previous round's read-back can leave a job running after the ports are idle
      env.issue(candidate_page(env, 0, hpn, kind));
      wait_quiet(env, name);
      job_counts(env, 0, earlier);
      block_b = env.dram.bg_b_done[CLASS_MIGR];
      one_demotion_epochs(env, name, ok);
      if (!ok) return;
      watch_bg_burst(env, 1'b0, CLASS_MIGR, line_read);
      wait_phase(env, phase, seen);
      if (!seen) begin
        tb_error($sformatf("%s: no demotion traffic %s", name, PHASE_NAME[phase]));
        return;
      end
      // Accepted before the demotion's first block B, so surely before its commit
      write = random_line_write(env, 0, hpn, 0, lines);
      env.issue(write);
      while (!write.accepted) env.cycles(1);
      early = env.dram.bg_b_done[CLASS_MIGR] == block_b;
      wait_quiet(env, name);
      job_counts(env, 0, later);

      // A write that ends more than 200 cycles after the demotion's first line read waited
      // under its hold. One that had finished its access before the hold can still see its B
      // a few cycles after that read.
      held = line_read.at >= 0 && write.t_done > line_read.at + 200;
      $display("%s: write %s: %0d demoted, %0d gave up, %0d promoted, %0d relaid out", name,
               PHASE_NAME[phase], later.demotions - earlier.demotions,
               later.abandoned - earlier.abandoned, later.promotions - earlier.promotions,
               later.relayouts - earlier.relayouts);
      if (later.demotions - earlier.demotions + later.abandoned - earlier.abandoned > 1)
        tb_error($sformatf("%s: more than one demotion ended in one round", name));
      if (held && later.demotions - earlier.demotions != later.promotions - earlier.promotions)
        tb_error($sformatf("%s: write %s: a demotion committed without the write's promotion",
                           name, PHASE_NAME[phase]));
      if (early && held && later.demotions != earlier.demotions)
        tb_error($sformatf("%s: write %s, accepted before any block B, did not stop the demotion",
                           name, PHASE_NAME[phase]));
      if (early && phase >= 2 && phase <= 4 && later.abandoned - earlier.abandoned != 1)
        tb_error($sformatf("%s: write %s, before the commit, did not make the demotion give up",
                           name, PHASE_NAME[phase]));
      if (lines > 1 && later.abandoned > earlier.abandoned &&
          later.relayouts - earlier.relayouts != 1)
        tb_error($sformatf("%s: the overflowing write after the demotion gave up made %0d relayouts",
                           name, later.relayouts - earlier.relayouts));
      if (later.abandoned > earlier.abandoned) begin
        gave_up++;
        cover_hit("write during a demotion made it give up");
      end
      env.read_back(0, hpn, 1);
      env.wait_idle();
      env.expect_layout(0, hpn, "hot", -1, -1, -1);
    end
    $display("%s: %0d of %0d demotions gave up", name, gave_up, NUM_PHASES);
  endtask

  task automatic test_demote_write_phase(tb_env env);
    write_during_demotion(env, CANDIDATE_PLAIN, 1, "demote_write_phase");
  endtask

  // The write overflows the tight page, so its relayout is queued behind the demotion
  task automatic test_relayout_behind_demotion(tb_env env);
    write_during_demotion(env, CANDIDATE_TIGHT, 8, "relayout_behind_demotion");
  endtask

  // Reads arriving before and during a promotion
  task automatic test_cold_queued_reads(tb_env env);
    longint unsigned first_page;
    longint unsigned second_page;
    bit ok;
    bit seen;
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    first_page  = env.page_of(0, 0);
    second_page = env.page_of(0, 1);
    env.issue(candidate_page(env, 0, first_page, CANDIDATE_PLAIN));
    env.issue(candidate_page(env, 0, second_page, CANDIDATE_RAW_BLOCK));
    demote_pages(env, 0, 2, "cold_queued_reads", ok);
    if (!ok) return;
    env.id_max = 7;
    env.narrow_percent = 30;
    env.wrap_percent = 20;

    // A line of the last block first, then reads queued while the promotion runs
    env.issue(env.new_txn(0, 1'b0, first_page, 64 * 50, 0));
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) tb_error("cold_queued_reads: the cold read started no block read");
    for (int i = 0; i < 10; i++) begin
      env.issue(env.random_txn(0, 1'b0, first_page, 8));
      env.cycles(int'(env.rng.range(0, 60)));
    end
    env.issue(random_line_write(env, 0, first_page, 7));
    env.issue(env.new_txn(0, 1'b0, first_page, 64 * 7, 0));
    env.issue(env.new_txn(0, 1'b0, first_page, 0, 63));
    env.wait_idle();
    wait_quiet(env, "cold_queued_reads");
    expect_count(env, 0, CNT_PROMOTIONS, 1, "cold_queued_reads, first page");

    // Sixteen reads of every block at once
    for (int i = 0; i < 16; i++)
      env.issue(env.new_txn(0, 1'b0, second_page, 64 * (4 * i + int'(env.rng.range(0, 3))), 0));
    env.wait_idle();
    wait_quiet(env, "cold_queued_reads");
    expect_count(env, 0, CNT_PROMOTIONS, 2, "cold_queued_reads, second page");
  endtask

  // Token budgets running out, refilled at the next epoch and never carried over
  task automatic check_tokens(tb_env env, string what, int expected[NUM_TENANTS]);
    int tokens;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tokens_left(env, t, tokens);
      if (tokens != expected[t])
        tb_error($sformatf("demote_tokens: tenant %0d TOKENS_LEFT %0d %s, expected %0d", t, tokens,
                           what, expected[t]));
    end
  endtask

  task automatic test_demote_tokens(tb_env env);
    int budget[NUM_TENANTS] = '{3, 0, 16, 16};
    bit ok;
    setup_cold(env, 1);
    foreach (budget[t]) set_tokens(env, t, budget[t]);
    for (int i = 0; i < 6; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, i), candidate_e'(i % 3)));
    for (int t = 1; t < 3; t++)
      for (int i = 0; i < 2; i++)
        env.issue(candidate_page(env, t, env.page_of(t, 10 + i), CANDIDATE_TIGHT));
    env.wait_idle();
    epoch(env);
    wait_scan(env, "demote_tokens, first epoch", ok);
    if (!ok) return;

    epoch(env);
    wait_scan(env, "demote_tokens, second epoch", ok);
    check_tokens(env, "after the second epoch", '{0, 0, 14, 16});
    wait_count(env, 0, CNT_DEMOTIONS, 3, "demote_tokens", ok);
    if (!ok) return;
    wait_count(env, 2, CNT_DEMOTIONS, 2, "demote_tokens", ok);
    if (!ok) return;
    wait_quiet(env, "demote_tokens");
    expect_count(env, 0, CNT_DEMOTIONS, 3, "demote_tokens, three tokens");
    expect_count(env, 1, CNT_DEMOTIONS, 0, "demote_tokens, no token");
    expect_count(env, 2, CNT_DEMOTIONS, 2, "demote_tokens, tokens to spare");

    // Refilled, so tenant 0 demotes its other three and tenant 2 is back at 16
    epoch(env);
    wait_scan(env, "demote_tokens, third epoch", ok);
    check_tokens(env, "after the third epoch", '{0, 0, 16, 16});
    wait_count(env, 0, CNT_DEMOTIONS, 6, "demote_tokens", ok);
    wait_quiet(env, "demote_tokens");
    expect_count(env, 0, CNT_DEMOTIONS, 6, "demote_tokens, after the refill");
    expect_count(env, 1, CNT_DEMOTIONS, 0, "demote_tokens, after the refill");
    for (int i = 0; i < 6; i++) env.expect_layout(0, env.page_of(0, i), "cold");
    for (int i = 0; i < 2; i++) begin
      env.expect_layout(1, env.page_of(1, 10 + i), "hot", -1, -1, -1);
      env.expect_layout(2, env.page_of(2, 10 + i), "cold");
    end
  endtask

  // An epoch that starts during a scan or with the jobs paused is skipped, and the timer
  task automatic test_epoch_skip(tb_env env);
    bit [31:0] status;
    bit [31:0] count_before;
    bit [31:0] skipped_before;
    bit [31:0] count;
    bit [31:0] skipped;
    int tokens;
    bit ok;
    bit seen;
    setup_cold(env, 16);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 2; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, i), CANDIDATE_TIGHT));
    env.wait_idle();
    epoch(env);
    wait_scan(env, "epoch_skip, first epoch", ok);
    if (!ok) return;
    env.read_reg(REG_EPOCH_COUNT, count_before);
    env.read_reg(REG_EPOCH_SKIPPED, skipped_before);

    // The scan queues its two demotions in region 0 and goes on through 15 more regions
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    env.read_reg(REG_STATUS, status);
    if (!seen || !status[ST_SCAN_BUSY]) begin
      tb_error($sformatf("epoch_skip: scan not running when the demotions started (STATUS %08h)",
                         status));
      return;
    end
    epoch(env);
    wait_scan(env, "epoch_skip, second epoch", ok);
    env.read_reg(REG_EPOCH_COUNT, count);
    env.read_reg(REG_EPOCH_SKIPPED, skipped);
    tokens_left(env, 0, tokens);
    if (count != count_before + 1 || skipped != skipped_before + 1)
      tb_error($sformatf("epoch_skip: EPOCH_COUNT %0d to %0d, EPOCH_SKIPPED %0d to %0d, expected +1 each",
                         count_before, count, skipped_before, skipped));
    if (tokens != 14)
      tb_error($sformatf("epoch_skip: TOKENS_LEFT %0d, expected 14 (the skipped epoch refilled?)",
                         tokens));
    else cover_hit("epoch skipped while a scan runs");
    wait_count(env, 0, CNT_DEMOTIONS, 2, "epoch_skip", ok);
    wait_quiet(env, "epoch_skip");

    // Jobs paused by a flush
    env.flush_block();
    epoch(env);
    env.cycles(20);
    env.read_reg(REG_EPOCH_COUNT, count_before);
    env.read_reg(REG_EPOCH_SKIPPED, skipped);
    if (count_before != count || skipped != skipped_before + 2)
      tb_error($sformatf("epoch_skip: EPOCH with jobs paused gave EPOCH_COUNT %0d, EPOCH_SKIPPED %0d",
                         count_before, skipped));
    env.resume_jobs();

    // The timer
    env.write_reg(REG_EPOCH_CYCLES, 3000);
    env.cycles(12000);
    env.write_reg(REG_EPOCH_CYCLES, 0);
    wait_scan(env, "epoch_skip, timer", ok);
    env.read_reg(REG_EPOCH_COUNT, count_before);
    env.read_reg(REG_EPOCH_SKIPPED, skipped_before);
    $display("epoch_skip: timer of 3,000 cycles over 12,000 cycles: %0d epochs, %0d skipped",
             count_before - count, skipped_before - skipped);
    if (count_before + skipped_before - count - skipped < 3 ||
        count_before + skipped_before - count - skipped > 5)
      tb_error("epoch_skip: a timer of 3,000 cycles should start 3 to 5 epochs in 12,000 cycles");
    wait_quiet(env, "epoch_skip");
    for (int i = 0; i < 2; i++) env.expect_layout(0, env.page_of(0, i), "cold");
  endtask

  // More jobs than buffers: promotions on two tenants, a first write and an overflow
  task automatic test_both_buffers(tb_env env);
    longint start;
    bit ok;
    env.dram.extra_latency = 200;
    setup_cold(env, 1);
    set_tokens(env, 2, 0);
    set_tokens(env, 3, 0);
    for (int t = 0; t < 2; t++)
      for (int i = 0; i < 2; i++)
        env.issue(candidate_page(env, t, env.page_of(t, i), candidate_e'(2 * t + i)));
    env.issue(candidate_page(env, 3, env.page_of(3, 0), CANDIDATE_TIGHT));
    env.wait_idle();
    epoch(env);
    wait_scan(env, "both_buffers, first epoch", ok);
    if (!ok) return;
    epoch(env);
    wait_count(env, 0, CNT_DEMOTIONS, 2, "both_buffers", ok);
    if (!ok) return;
    wait_count(env, 1, CNT_DEMOTIONS, 2, "both_buffers", ok);
    if (!ok) return;
    wait_quiet(env, "both_buffers");

    start = tb_cycle;
    for (int i = 0; i < 2; i++) begin
      env.issue(env.new_txn(0, 1'b0, env.page_of(0, i), 64 * 20, 3));
      env.issue(env.new_txn(1, 1'b0, env.page_of(1, i), 0, 63));
      env.issue(random_line_write(env, 1, env.page_of(1, i), 40));
    end
    env.issue(random_line_write(env, 2, env.page_of(2, 5), 9));
    env.issue(random_line_write(env, 3, env.page_of(3, 0), 12, 2));
    env.issue(env.new_txn(2, 1'b0, env.page_of(2, 5), 0, 15));
    env.issue(env.new_txn(3, 1'b0, env.page_of(3, 0), 0, 15));
    env.wait_idle();
    $display("both_buffers: six jobs done in %0d cycles", tb_cycle - start);
    wait_quiet(env, "both_buffers");
    expect_count(env, 0, CNT_PROMOTIONS, 2, "both_buffers");
    expect_count(env, 1, CNT_PROMOTIONS, 2, "both_buffers");
    expect_count(env, 3, CNT_RELAYOUTS, 1, "both_buffers");
    for (int t = 0; t < 2; t++) env.read_back(t, env.page_of(t, 0), 2);
    env.wait_idle();
  endtask

  // Flush during a promotion and during a demotion, then reset and RESTORE
  task automatic test_flush_cold(tb_env env);
    bit [31:0] status;
    bit ok;
    bit seen;
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 4; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, i), candidate_e'(i)));
    demote_pages(env, 0, 4, "flush_cold", ok);
    if (!ok) return;

    // Promotions under way
    env.issue(env.new_txn(0, 1'b0, env.page_of(0, 0), 0, 63));
    env.issue(random_line_write(env, 0, env.page_of(0, 1), 17));
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    env.flush_block();
    env.read_reg(REG_STATUS, status);
    if (!status[ST_JOBS_PAUSED])
      tb_error($sformatf("flush_cold: STATUS.JOBS_PAUSED clear after FLUSH (%08h)", status));
    env.dram.dump({env.out_dir, "/dram_flush0.img"});
    env.resume_jobs();
    wait_quiet(env, "flush_cold");

    // A demotion under way, with the ports idle
    for (int i = 8; i < 10; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, i), CANDIDATE_PLAIN));
    env.wait_idle();
    epoch(env);
    wait_scan(env, "flush_cold", ok);
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) tb_error("flush_cold: no demotion started");
    env.flush_block();
    env.dram.dump({env.out_dir, "/dram_flush1.img"});

    // The flushed image alone brings every page back
    env.reset_block(10);
    env.program_tenants(64, 16'h100);
    env.set_partition(0, 16'h1000, 16'h1000 + 64);
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE");
    env.read_reg(REG_STATUS, status);
    if (!status[ST_READY]) tb_error($sformatf("flush_cold: RESTORE left READY clear (%08h)", status));
    env.model.ready = 1'b1;
    env.enable_tenants('1);
    env.read_back(0, env.page_of(0, 0), 10);
    env.wait_idle();
  endtask

  // Error responses on every phase of a promotion and of a demotion, and a malformed block
  typedef struct {
    bit write;
    imc_pkg::mem_class_e mclass;
    int skip;
  } error_spot_t;

  localparam int NUM_SPOTS = 6;

  function automatic error_spot_t error_spot(int index);
    case (index)
      0: return '{1'b0, CLASS_META, 0};
      1: return '{1'b0, CLASS_MIGR, 0};
      2: return '{1'b0, CLASS_MIGR, 2};
      3: return '{1'b1, CLASS_MIGR, 0};
      4: return '{1'b1, CLASS_META, 0};
      default: return '{1'b0, CLASS_META, 2};
    endcase
  endfunction

  function automatic string spot_name(error_spot_t spot);
    return $sformatf("%s %s burst %0d", spot.mclass == CLASS_META ? "metadata" : "migration",
                     spot.write ? "write" : "read", spot.skip + 1);
  endfunction

  task automatic arm_error(tb_env env, error_spot_t spot);
    env.dram.bg_error_write = spot.write;
    env.dram.bg_error_skip = spot.skip;
    env.dram.bg_error_class = int'(spot.mclass);
  endtask

  // A job that drew the error must have aborted once and changed nothing. Metadata traffic may
  // be a free after the commit, which the specification does not cover, so such an error is
  // only reported when the job committed and failed no request.
  task automatic check_aborted(tb_env env, string what, job_counts_t earlier, job_counts_t later,
                               int unsigned fired, int unsigned host_errors,
                               bit after_commit_allowed = 1'b0);
    bit [31:0] status;
    $display("job error %s: %0d fired, JOB_ERRORS +%0d, %0d SLVERR at the port, ERR_MEMORY +%0d",
             what, fired, later.job_errors - earlier.job_errors, host_errors,
             later.err_memory - earlier.err_memory);
    $display("job error %s: ERR_SPACE +%0d, PROMOTIONS +%0d, DEMOTIONS +%0d", what,
             later.err_space - earlier.err_space, later.promotions - earlier.promotions,
             later.demotions - earlier.demotions);
    if (later.err_memory - earlier.err_memory != host_errors)
      tb_error($sformatf("%s: ERR_MEMORY rose by %0d for %0d SLVERR responses", what,
                         later.err_memory - earlier.err_memory, host_errors));
    if (fired == 0) begin
      tb_error($sformatf("%s: the armed error never fired, so the case tested nothing", what));
      return;
    end
    if (after_commit_allowed && host_errors == 0 && later.job_errors == earlier.job_errors &&
        later.demotions + later.promotions > earlier.demotions + earlier.promotions) begin
      $display("job error %s: landed after the commit, not checked", what);
      return;
    end
    cover_hit("job aborted by an error response");
    if (later.job_errors - earlier.job_errors != 1)
      tb_error($sformatf("%s: JOB_ERRORS rose by %0d, expected 1", what,
                         later.job_errors - earlier.job_errors));
    env.read_reg(REG_STATUS, status);
    if (!status[ST_MIG_ERR]) tb_error($sformatf("%s: STATUS.MIG_ERR clear", what));
  endtask

  // Fence bits of STATUS and IRQ_STATUS
  localparam int ST_ALLOC_FENCED = 13;
  localparam int IRQ_ALLOC_FENCE = 8;

  // INIT, then COLD pages in region 7, one per spot and one for the malformed block. INIT keeps
  // DEMOTE_TOKENS, so tenant 0 gets its reset value of 16 back for the seven demotions.
  task automatic job_error_pages(tb_env env, int first);
    bit ok;
    setup_cold(env, 8);
    set_tokens(env, 0, 16);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i <= NUM_SPOTS; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, first + i), candidate_e'(i % 3)));
    demote_pages(env, 0, NUM_SPOTS + 1, "cold_job_error", ok);
  endtask

  // A metadata write error can land on an allocator write and fence the allocator, and every
  // later case would then fail on the fence instead of its own error. A fenced case must show
  // the fence in STATUS and IRQ_STATUS, and we start over from INIT before the next one, with
  // the COLD pages made again from page first on, or preloaded again by RESTORE.
  task automatic after_fence(tb_env env, string what, error_spot_t spot, int first,
                             bit preloaded = 1'b0);
    bit [31:0] status;
    bit [31:0] pending;
    env.read_reg(REG_STATUS, status);
    if (!status[ST_ALLOC_FENCED]) return;
    env.read_reg(REG_IRQ_STATUS, pending);
    $display("job error %s: fenced the allocator, STATUS %08h, IRQ_STATUS %08h, INIT again",
             what, status, pending);
    if (!(spot.write && spot.mclass == CLASS_META))
      tb_error($sformatf("%s: the allocator fenced without an error on a metadata write", what));
    if (!status[ST_META_ERR] || !pending[IRQ_META_ERR] || !pending[IRQ_ALLOC_FENCE])
      tb_error($sformatf("%s: fenced with STATUS %08h and IRQ_STATUS %08h", what, status,
                         pending));
    env.write_reg(REG_IRQ_STATUS, '1);
    if (preloaded) begin
      env.init_block();
      preload_cold(env);
      for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    end else begin
      job_error_pages(env, first);
    end
    env.read_reg(REG_STATUS, status);
    if (status[ST_ALLOC_FENCED])
      tb_error($sformatf("%s: STATUS %08h still fenced after INIT", what, status));
  endtask

  // One error spot per COLD page from page first on, each with a read and a write behind it
  task automatic promotion_errors(tb_env env, int first, bit preloaded = 1'b0);
    job_counts_t earlier;
    job_counts_t later;
    longint unsigned hpn;
    int unsigned fired;
    int unsigned host_errors;
    axi_txn round[$];
    for (int i = 0; i < NUM_SPOTS; i++) begin
      axi_txn write;
      kept_lines kept;
      hpn = env.page_of(0, first + i);
      job_counts(env, 0, earlier);
      fired = env.dram.bg_error_fired;
      arm_error(env, error_spot(i));
      write = random_line_write(env, 0, hpn, 3);
      kept  = keep_lines(env, write);
      round.delete();
      round.push_back(env.new_txn(0, 1'b0, hpn, 64 * 40, 1));
      round.push_back(write);
      round.push_back(env.new_txn(0, 1'b0, hpn, 64 * 3, 0));
      foreach (round[k]) env.issue(round[k]);
      wait_quiet(env, "cold_job_error");
      settle_lines(env, kept);
      env.dram.bg_error_class = -1;
      job_counts(env, 0, later);
      host_errors = 0;
      foreach (round[k]) if (round[k].resp_seen != RESP_OKAY) host_errors++;
      check_aborted(env, {"promotion, ", spot_name(error_spot(i))}, earlier, later,
                    env.dram.bg_error_fired - fired, host_errors,
                    error_spot(i).mclass == CLASS_META);
      foreach (round[k])
        if (round[k].resp_seen != RESP_OKAY) $display("  SLVERR: %s", round[k].describe());
      after_fence(env, {"promotion, ", spot_name(error_spot(i))}, error_spot(i), first, preloaded);
      env.read_back(0, hpn, 1);
      wait_quiet(env, "cold_job_error");
    end
  endtask

  // Block 0 of a COLD page overwritten with 0xFF bytes in the DRAM model, and put back afterwards
  task automatic malformed_block(tb_env env, longint unsigned hpn);
    job_counts_t earlier;
    job_counts_t later;
    longint unsigned entry_index;
    bit [DATA_W-1:0] beat;
    bit [255:0] entry;
    longint unsigned pointer;
    int length;
    bit [DATA_W-1:0] saved[$];
    axi_txn read;
    env.flush_block();
    env.resume_jobs();
    entry_index = ((longint'(env.map_base) << 12) + 32 * hpn) >> 6;
    beat = env.dram.peek(entry_index);
    entry = beat[256*int'(hpn % 2)+:256];
    pointer = entry[100:72];
    length = int'(entry[111:101]);
    if (entry[1:0] != 2'd2 || length == 0 || length == 1024) begin
      tb_error($sformatf("cold_job_error: page %0h entry %064h is not COLD with a stream in block 0",
                         hpn, entry));
      return;
    end
    for (int k = 0; k < (length + 63) / 64; k++) begin
      saved.push_back(env.dram.peek(pointer + k));
      env.dram.poke(pointer + k, '1, '1);
    end
    job_counts(env, 0, earlier);
    read = env.new_txn(0, 1'b0, hpn, 64 * 5, 0);
    env.issue(read);
    wait_quiet(env, "cold_job_error");
    job_counts(env, 0, later);
    if (read.resp_seen != RESP_SLVERR)
      tb_error("cold_job_error: read of a malformed block answered OKAY");
    check_aborted(env, "malformed block", earlier, later, 1, read.resp_seen != RESP_OKAY);
    foreach (saved[k]) env.dram.poke(pointer + k, saved[k], '1);
    env.read_back(0, hpn, 1);
    env.wait_idle();
  endtask

  // A scanner lookup that draws an error response. Page 4 of tenant 0 is HOT in a region whose
  // hot bit is set, and its entry is evicted by tenant 1's reads, so the lookup of the next
  // epoch reads it from DRAM with a token available. Every read of the entry's beat fails during
  // that scan, because the lookup of page 5 may read the same beat first.
  task automatic scanner_lookup_error(tb_env env);
    string what = "cold_job_error, scanner lookup";
    job_counts_t earlier;
    job_counts_t later;
    longint unsigned hpn;
    longint unsigned entry_index;
    bit [DATA_W-1:0] beat;
    bit [31:0] status;
    bit [31:0] pending;
    longint unsigned injected;
    int entry_reads = 0;
    int tokens;
    int outstanding = env.max_outstanding;
    bit ok;
    env.program_tenants(64, 16'h100);
    env.set_partition(0, 16'h1000, 16'h1000 + 64);
    env.set_partition(1, 16'h4000, 16'h4000 + 2048);
    env.init_block();
    env.enable_tenants('1);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    hpn = env.page_of(0, 4);
    entry_index = ((longint'(env.map_base) << 12) + 32 * hpn) >> 6;
    env.issue(candidate_page(env, 0, hpn, CANDIDATE_PLAIN));
    env.wait_idle();

    // Clearing epoch without tokens, so no lookup
    epoch(env);
    wait_scan(env, {what, ", clearing epoch"}, ok);
    if (!ok) return;

    // Eviction of the entry
    env.max_outstanding = 32;
    for (int i = 0; i < 2048; i++)
      env.issue(env.new_txn(1, 1'b0, env.page_of(1, i), 64 * (i % 64), 0));
    env.max_outstanding = outstanding;
    wait_quiet(env, what);

    // Scan with one token and the entry's beat failing
    job_counts(env, 0, earlier);
    env.write_reg(REG_IRQ_STATUS, '1);
    set_tokens(env, 0, 1);
    injected = env.dram.errors_injected;
    env.dram.add_error_range(entry_index << 6, (entry_index + 1) << 6, 1'b1, 1'b0);
    env.dram.log_ar = 1'b1;
    env.dram.ar_log.delete();
    epoch(env);
    wait_scan(env, what, ok);
    wait_quiet(env, what);
    void'(env.dram.error_low.pop_back());
    void'(env.dram.error_high.pop_back());
    void'(env.dram.error_on_read.pop_back());
    void'(env.dram.error_on_write.pop_back());
    env.dram.log_ar = 1'b0;
    foreach (env.dram.ar_log[i])
      if (longint'(env.dram.ar_log[i].addr) >> 6 == entry_index) entry_reads++;
    env.dram.ar_log.delete();
    job_counts(env, 0, later);
    tokens_left(env, 0, tokens);
    env.read_reg(REG_STATUS, status);
    env.read_reg(REG_IRQ_STATUS, pending);
    $display("job error scanner lookup: %0d reads of the entry failed, STATUS %08h, IRQ_STATUS %08h, %0d token left",
             entry_reads, status, pending, tokens);
    if (entry_reads == 0 || env.dram.errors_injected == injected) begin
      tb_error($sformatf("%s: no scanner read of page %0h's entry reached the DRAM", what, hpn));
      return;
    end
    if (!status[ST_META_ERR] || !pending[IRQ_META_ERR] || status[ST_MIG_ERR])
      tb_error($sformatf("%s: STATUS %08h and IRQ_STATUS %08h, expected META_ERR and no MIG_ERR",
                         what, status, pending));
    if (later.job_errors != earlier.job_errors)
      tb_error($sformatf("%s: JOB_ERRORS rose by %0d", what, later.job_errors - earlier.job_errors));
    if (later.demotions != earlier.demotions || later.abandoned != earlier.abandoned ||
        tokens != 1)
      tb_error($sformatf("%s: a demotion was queued (DEMOTIONS +%0d, DEMO_ABANDONED +%0d, %0d token left)",
                         what, later.demotions - earlier.demotions,
                         later.abandoned - earlier.abandoned, tokens));

    // Page still HOT, and its data right
    env.flush_block();
    env.resume_jobs();
    beat = env.dram.peek(entry_index);
    if (beat[256*int'(hpn%2)+:2] != 2'd1)
      tb_error($sformatf("%s: page %0h is type %0d, expected HOT", what, hpn,
                         beat[256*int'(hpn%2)+:2]));
    env.read_back(0, hpn, 1);
    env.wait_idle();
  endtask

  task automatic test_cold_job_error(tb_env env);
    job_counts_t earlier;
    job_counts_t later;
    longint unsigned hpn;
    int unsigned fired;
    bit ok;
    env.model.errors_expected = 1'b1;

    scanner_lookup_error(env);

    // Promotions of the COLD pages in region 7
    job_error_pages(env, 7 * 64);
    promotion_errors(env, 7 * 64);

    // Demotions: one page per spot, in regions 5 down to 0, one token an epoch. Migration errors
    // are armed before the epoch, because the demotion may read its page before the scan ends.
    // Metadata errors are armed after the scan, so the scanner's lookups never draw them.
    for (int i = 0; i < NUM_SPOTS; i++) begin
      error_spot_t spot = error_spot(i);
      string what = {"demotion, ", spot_name(spot)};
      hpn = env.page_of(0, 64 * (NUM_SPOTS - 1 - i));
      env.issue(candidate_page(env, 0, hpn, CANDIDATE_PLAIN));
      env.wait_idle();
      job_counts(env, 0, earlier);
      fired = env.dram.bg_error_fired;
      set_tokens(env, 0, 0);
      epoch(env);
      wait_scan(env, "cold_job_error", ok);
      set_tokens(env, 0, 1);
      if (spot.mclass == CLASS_MIGR) arm_error(env, spot);
      epoch(env);
      wait_scan(env, "cold_job_error", ok);
      if (spot.mclass != CLASS_MIGR) arm_error(env, spot);
      wait_quiet(env, "cold_job_error");
      env.dram.bg_error_class = -1;
      job_counts(env, 0, later);
      check_aborted(env, what, earlier, later, env.dram.bg_error_fired - fired, 0,
                    spot.mclass == CLASS_META);
      if (env.dram.bg_error_fired != fired && later.demotions != earlier.demotions &&
          later.job_errors != earlier.job_errors)
        tb_error($sformatf("%s: committed after an error response", what));
      after_fence(env, what, spot, 7 * 64);
    end

    malformed_block(env, env.page_of(0, 7 * 64 + NUM_SPOTS));
  endtask

  // Single-line reads of one page as fast as the port takes them, from before an epoch until its
  // scan has ended
  task automatic reads_through_scan(tb_env env, longint unsigned hpn, string what, output bit ok);
    bit stop = 1'b0;
    fork
      begin
        int line = 0;
        while (!stop) begin
          env.issue(env.new_txn(0, 1'b0, hpn, 64 * line, 0));
          line = (line + 1) % 64;
        end
      end
      begin
        int unsigned reads_before;
        longint start;
        env.cycles(100);
        reads_before = env.model.accepted_reads;
        start = tb_cycle;
        epoch(env);
        wait_scan(env, what, ok);
        stop = 1'b1;
        $display("%s: %0d reads accepted in the %0d cycles of the scan", what,
                 env.model.accepted_reads - reads_before, tb_cycle - start);
      end
    join
  endtask

  // Marks on every cycle during a scan are kept for the next epoch
  task automatic test_marks_during_scan(tb_env env);
    bit ok;
    setup_cold(env, 4);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    env.max_outstanding = 32;
    for (int i = 0; i < 2; i++) begin
      env.issue(candidate_page(env, 0, env.page_of(0, 64 + i), CANDIDATE_PLAIN));
      env.issue(candidate_page(env, 0, env.page_of(0, 128 + i), CANDIDATE_TIGHT));
    end
    env.wait_idle();
    epoch(env);
    wait_scan(env, "marks_during_scan, first epoch", ok);
    if (!ok) return;

    // Single-line reads of a ZERO page in region 1, one a cycle, across the whole second scan
    reads_through_scan(env, env.page_of(0, 66), "marks_during_scan, second epoch", ok);
    env.wait_idle();
    wait_count(env, 0, CNT_DEMOTIONS, 2, "marks_during_scan", ok);
    if (!ok) return;
    wait_quiet(env, "marks_during_scan");
    expect_count(env, 0, CNT_DEMOTIONS, 2, "marks_during_scan, region 2 only");

    // Region 1 counts as accessed in the third epoch, and is demoted in the fourth
    epoch(env);
    wait_scan(env, "marks_during_scan, third epoch", ok);
    wait_quiet(env, "marks_during_scan");
    expect_count(env, 0, CNT_DEMOTIONS, 2, "marks_during_scan, marks kept through the clear");
    epoch(env);
    wait_scan(env, "marks_during_scan, fourth epoch", ok);
    wait_count(env, 0, CNT_DEMOTIONS, 4, "marks_during_scan", ok);
    wait_quiet(env, "marks_during_scan");
    for (int i = 0; i < 2; i++) begin
      env.expect_layout(0, env.page_of(0, 64 + i), "cold");
      env.expect_layout(0, env.page_of(0, 128 + i), "cold");
    end
  endtask

  // Reads on all ports as fast as they go, until stopped
  task automatic reader(tb_env env, int port, int first, int pages, ref bit stop);
    while (!stop) begin
      longint unsigned hpn = env.page_of(port, first + int'(env.rng.range(0, pages - 1)));
      env.issue(env.new_txn(port, 1'b0, hpn, 64 * int'(env.rng.range(0, 63)), 0));
    end
  endtask

  // The background window at the port under saturating reads and a slow DRAM
  task automatic test_bg_window_cold(tb_env env);
    int share = 256;
    bit ok;
    bit stop = 1'b0;
    env.dram.extra_latency = 300;
    env.dram.ar_ready_percent = 60;
    env.dram.bg_share = share;
    env.watchdog_cycles = 200000;
    preload_cold(env);
    env.write_reg(REG_BG_SHARE, 32'(share));
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int i = 0; i < 6; i++)
      env.issue(candidate_page(env, 0, env.page_of(0, 20 + i), candidate_e'(i % 4)));
    for (int t = 1; t < NUM_TENANTS; t++)
      for (int i = 0; i < 16; i++)
        env.issue(candidate_page(env, t, env.page_of(t, i), CANDIDATE_TIGHT));
    env.wait_idle();
    env.max_outstanding = 32;

    // Eight preloaded COLD pages promoted. Tenant 0's partition is one region, so the second
    // epoch demotes all 14 HOT pages in HPN order, the eight promoted ones first, and only then
    // do the reads of pages 20 to 25 park and promote them again.
    fork
      reader(env, 1, 0, 16, stop);
      reader(env, 2, 0, 16, stop);
      reader(env, 3, 0, 16, stop);
      begin
        for (int i = 0; i < 8; i++) env.issue(env.new_txn(0, 1'b0, env.page_of(0, i), 0, 63));
        wait_count(env, 0, CNT_PROMOTIONS, 8, "bg_window_cold", ok);
        if (ok) demote_pages(env, 0, 14, "bg_window_cold", ok, 1'b0);
        if (ok) begin
          for (int i = 0; i < 6; i++)
            env.issue(env.new_txn(0, 1'b0, env.page_of(0, 20 + i), 0, 63));
          wait_count(env, 0, CNT_PROMOTIONS, 14, "bg_window_cold", ok);
        end
        stop = 1'b1;
      end
    join
    wait_quiet(env, "bg_window_cold");
    $display("bg_window_cold: %0d background beats, peak window %0d, share %0d",
             env.dram.bg_beats, env.dram.bg_window_peak, share);
    if (env.dram.bg_beats == 0) tb_error("bg_window_cold: no background traffic was seen");
  endtask

  // Page lock model, message model: a job releases its hold and the next job on the page asks
  // for one at once. A read lands 0 to 40 cycles after the demotion's block writes have their B,
  // so some park right behind its commit and queue a promotion.
  task automatic test_model_back_to_back_jobs(tb_env env);
    int offsets[6] = '{0, 2, 5, 10, 20, 40};
    env.dram.write_latency = 100;
    setup_cold(env, 6);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    foreach (offsets[round]) begin
      longint unsigned hpn = env.page_of(0, 64 * (5 - round));
      job_counts_t earlier;
      job_counts_t later;
      bit ok;
      bit seen;
      env.issue(candidate_page(env, 0, hpn, CANDIDATE_PLAIN));
      env.wait_idle();
      job_counts(env, 0, earlier);
      one_demotion_epochs(env, "model_back_to_back_jobs", ok);
      if (!ok) return;
      wait_bg_writes_done(env, seen);
      if (!seen) begin
        tb_error("model_back_to_back_jobs: the demotion wrote no blocks");
        return;
      end
      env.cycles(offsets[round]);
      env.issue(env.new_txn(0, 1'b0, hpn, 0, 63));
      env.issue(random_line_write(env, 0, hpn, 9));
      wait_quiet(env, "model_back_to_back_jobs");
      job_counts(env, 0, later);
      $display("model_back_to_back_jobs: read %0d cycles after the last block B: %0d demoted, %0d gave up, %0d promoted",
               offsets[round], later.demotions - earlier.demotions,
               later.abandoned - earlier.abandoned, later.promotions - earlier.promotions);
      if (later.demotions - earlier.demotions != later.promotions - earlier.promotions)
        tb_error("model_back_to_back_jobs: a demotion committed and no promotion followed");
      if (later.demotions > earlier.demotions) cover_hit("promotion right behind a demotion");
      env.read_back(0, hpn, 1);
      env.wait_idle();
    end
  endtask

  // Page lock model, message model: a request that parks, replays and parks again before the
  // rewrite starts. Reads and writes of one line of a COLD page back to back, jobs at the
  // smallest background share. The page is loaded by RESTORE, so no demotion is needed.
  task automatic test_model_repeated_parking(tb_env env);
    longint unsigned hpn;
    bit ok;
    env.watchdog_cycles = 100000;
    preload_cold(env);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    hpn = env.page_of(0, 0);
    env.write_reg(REG_BG_SHARE, 0);
    env.dram.bg_share = 16;
    env.id_max = 3;
    for (int i = 0; i < 24; i++) begin
      if (i % 2 == 0) env.issue(random_line_write(env, 0, hpn, 5 + i % 3));
      else env.issue(env.new_txn(0, 1'b0, hpn, 64 * 5, 0));
    end
    env.wait_idle();
    wait_quiet(env, "model_repeated_parking");
    expect_count(env, 0, CNT_PROMOTIONS, 1, "model_repeated_parking, one merged promotion");
    env.read_back(0, hpn, 1);
    env.wait_idle();
  endtask

  // Quota edge with a demotion in flight: tenant 0 holds one raw page of 4 KB with a QUOTA
  // 2 KB above that. A first write to a ZERO page needs a frame and is refused before the
  // demotion, and fits in the demotion's frame after its free.
  task automatic test_quota_demotion(tb_env env);
    longint unsigned usage;
    longint unsigned quota = 4096 + 2048;
    axi_txn refused;
    axi_txn during;
    axi_txn after_free;
    kept_lines kept;
    bit ok;
    bit seen;
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    env.issue(candidate_page(env, 0, env.page_of(0, 0), CANDIDATE_PLAIN));
    env.wait_idle();
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
    if (usage != 4096) tb_error($sformatf("quota_demotion: USAGE %0d with one raw page", usage));
    env.set_quota(0, quota);

    refused = random_line_write(env, 0, env.page_of(0, 5), 2);
    refused.refusal_expected = 1'b1;
    env.issue(refused);
    env.wait_idle();
    expect_count(env, 0, CNT_QUOTA_REFUSALS, 1, "quota_demotion, before the demotion");

    // During the demotion either outcome is allowed, but a refused write keeps its zeros
    epoch(env);
    wait_scan(env, "quota_demotion", ok);
    if (!ok) return;
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) begin
      tb_error("quota_demotion: no demotion started");
      return;
    end
    env.model.errors_expected = 1'b1;
    during = random_line_write(env, 0, env.page_of(0, 6), 4);
    kept = keep_lines(env, during);
    env.issue(during);
    env.wait_idle();
    settle_lines(env, kept);
    env.model.errors_expected = 1'b0;
    $display("quota_demotion: first write during the demotion ended %s",
             during.resp_seen == RESP_OKAY ? "OKAY" : "SLVERR");
    wait_count(env, 0, CNT_DEMOTIONS, 1, "quota_demotion", ok);
    if (!ok) return;
    wait_quiet(env, "quota_demotion");

    after_free = random_line_write(env, 0, env.page_of(0, 7), 6);
    env.issue(after_free);
    env.wait_idle();
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
    if (usage != 4096)
      tb_error($sformatf("quota_demotion: USAGE %0d after the demotion, expected one frame", usage));
    env.read_back(0, env.page_of(0, 5), 3);
    env.wait_idle();
    env.expect_layout(0, env.page_of(0, 0), "cold");
    env.expect_layout(0, env.page_of(0, 5), "zero");
  endtask

  // Each tenant's share of the port's beats. Tenants 1 to 3 must stay within 5 % of 25 %, above
  // it only by what tenant 0 left unused.
  function automatic bit churn_shares(tb_env env, string name, output real share[NUM_TENANTS]);
    bit in_band = 1'b1;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      share[t] = env.dram.beats_total == 0 ? 0.0 :
          100.0 * real'(env.dram.beats_by_tenant[t]) / real'(env.dram.beats_total);
      $display("%s: tenant %0d %0d beats, %.2f%%", name, t, env.dram.beats_by_tenant[t],
               share[t]);
    end
    for (int t = 1; t < NUM_TENANTS; t++) begin
      real ceiling = 25.0 * 1.05 + (share[0] < 25.0 ? 25.0 - share[0] : 0.0);
      if (share[t] < 25.0 * 0.95 || share[t] > ceiling) in_band = 1'b0;
    end
    return in_band;
  endfunction

  // Share of the other tenants while tenant 0 churns promotions at its quota
  task automatic test_measure_churn_share(tb_env env);
    real share[NUM_TENANTS];
    bit pass;
    bit stop = 1'b0;
    longint unsigned usage;
    longint unsigned skipped;
    longint unsigned promoted;
    // Sixteen COLD pages loaded by RESTORE, whose promotions each need a new 4 KB frame
    preload_cold(env);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int i = t == 0 ? 16 : 0; i < 32; i++)
        env.issue(candidate_page(env, t, env.page_of(t, i), CANDIDATE_TIGHT));
    env.wait_idle();
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
    env.set_quota(0, usage);

    // Skipped promotions fail no read, so nothing needs marking in the model
    env.max_outstanding = 32;
    env.dram.measure_from = tb_cycle + 5000;
    env.dram.measure_to = env.dram.measure_from + 100000;
    fork
      reader(env, 0, 0, 32, stop);
      reader(env, 1, 0, 32, stop);
      reader(env, 2, 0, 32, stop);
      reader(env, 3, 0, 32, stop);
      begin
        while (tb_cycle < env.dram.measure_to) env.cycles(100);
        stop = 1'b1;
      end
    join
    wait_quiet(env, "measure_churn_share");
    env.read_counter(0, CNT_PROMO_SKIPPED, skipped);
    env.read_counter(0, CNT_PROMOTIONS, promoted);
    // Above the band only by what tenant 0 left unused
    pass = env.dram.beats_total > 0 && skipped > 0;
    if (!churn_shares(env, "measure-churn-share", share)) pass = 1'b0;
    $display("measure-churn-share: tenant 0 %0d promotions, %0d skipped at its quota", promoted,
             skipped);
    $display(
        "measure-churn-share: %0d beats in 100000 cycles, target tenants 1 to 3 at least 23.75%%: %s",
        env.dram.beats_total, pass ? "PASS" : "FAIL");
    if (!pass) tb_error("measure-churn-share: a share outside its band, or no skipped promotion");
  endtask

  // Reset in mid-promotion and in mid-demotion, with an access in the first cycle after each
  task automatic reset_now(tb_env env, string what);
    env.set_reset(1'b1);
    env.master[0].push(env.new_txn(0, 1'b0, env.page_of(0, 0), 0, 0));
    env.master[1].push(env.new_txn(1, 1'b1, env.page_of(1, 0), 0, 0));
    env.cycles(4);
    env.set_reset(1'b0);
    env.wait_idle();
    $display("reset_mid_job: reset %s", what);
  endtask

  task automatic test_reset_mid_job(tb_env env);
    bit ok;
    bit seen;
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    env.issue(candidate_page(env, 0, env.page_of(0, 0), CANDIDATE_PLAIN));
    demote_pages(env, 0, 1, "reset_mid_job", ok);
    if (!ok) return;
    env.issue(env.new_txn(0, 1'b0, env.page_of(0, 0), 0, 63));
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) tb_error("reset_mid_job: the promotion read no block");
    reset_now(env, "in mid-promotion");

    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    env.issue(candidate_page(env, 0, env.page_of(0, 1), CANDIDATE_PLAIN));
    env.wait_idle();
    epoch(env);
    wait_scan(env, "reset_mid_job", ok);
    epoch(env);
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) tb_error("reset_mid_job: no demotion started");
    reset_now(env, "in mid-demotion");

    // Jobs run again after INIT
    setup_cold(env, 1);
    for (int t = 1; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    env.issue(candidate_page(env, 0, env.page_of(0, 2), CANDIDATE_RAW_BLOCK));
    demote_pages(env, 0, 1, "reset_mid_job, after reset", ok);
    env.read_back(0, env.page_of(0, 0), 3);
    env.wait_idle();
    wait_quiet(env, "reset_mid_job");
    expect_count(env, 0, CNT_PROMOTIONS, 1, "reset_mid_job, after reset");
  endtask

  // Promotion of preloaded COLD pages: a cold read, writes, reads queued on a promotion, an
  // error on every phase, a malformed block, a flush and a reset during a promotion
  task automatic test_promote_preloaded(tb_env env);
    longint unsigned page[PRELOADED_PAGES];
    axi_txn first;
    bit ok;
    bit seen;
    preload_cold(env);
    foreach (page[i]) page[i] = env.page_of(0, i);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);

    // One line, then the page hot
    first = env.new_txn(0, 1'b0, page[0], 64 * 21, 0);
    env.issue(first);
    env.wait_idle();
    wait_count(env, 0, CNT_PROMOTIONS, 1, "promote_preloaded", ok);
    if (!ok) return;
    wait_quiet(env, "promote_preloaded");
    expect_count(env, 0, CNT_COLD_LINE_RD, 1, "promote_preloaded");
    $display("promote_preloaded: single-line cold read answered %0d cycles after its AR",
             first.t_first - first.t_accept);

    // Writes with partial strobes and reads queued behind and during the promotion
    env.id_max = 7;
    env.narrow_percent = 30;
    env.wrap_percent = 20;
    env.partial_percent = 40;
    env.issue(random_line_write(env, 0, page[1], 50));
    for (int i = 0; i < 12; i++) begin
      env.issue(env.random_txn(0, i % 3 == 0, page[1], 8));
      env.cycles(int'(env.rng.range(0, 40)));
    end
    env.wait_idle();
    wait_quiet(env, "promote_preloaded");
    expect_count(env, 0, CNT_PROMOTIONS, 2, "promote_preloaded, one promotion per page");

    // Both buffers busy: four pages promoted at once
    for (int i = 2; i < 6; i++) env.issue(env.new_txn(0, 1'b0, page[i], 64 * 16 * (i % 4), 15));
    env.wait_idle();
    wait_quiet(env, "promote_preloaded");
    expect_count(env, 0, CNT_PROMOTIONS, 6, "promote_preloaded, four at once");

    // FLUSH while a page is promoted
    env.issue(env.new_txn(0, 1'b0, page[6], 0, 63));
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    env.flush_block();
    env.dram.dump({env.out_dir, "/dram_flush0.img"});
    env.resume_jobs();
    wait_quiet(env, "promote_preloaded");
    env.read_back(0, page[0], 7);
    env.wait_idle();
    wait_quiet(env, "promote_preloaded");

    // Errors and a malformed block
    env.model.errors_expected = 1'b1;
    promotion_errors(env, 7, 1'b1);
    malformed_block(env, page[13]);
    env.read_back(0, page[7], 7);
    env.wait_idle();
    wait_quiet(env, "promote_preloaded");

    // Reset while a page is promoted, a read valid in the first cycle after it, then INIT
    env.issue(env.new_txn(0, 1'b0, page[14], 0, 63));
    wait_bg_burst(env, 1'b0, CLASS_MIGR, 1, seen);
    if (!seen) tb_error("promote_preloaded: the promotion read no block");
    reset_now(env, "in mid-promotion");
    setup_cold(env, 1);
    env.issue(random_line_write(env, 0, page[0], 3));
    env.read_back(0, page[0], 2);
    env.wait_idle();
  endtask

  // A promotion refused by the quota is skipped: reads answered OKAY, writes SLVERR with their
  // old data, the page still COLD
  task automatic test_promotion_skipped(tb_env env);
    longint unsigned usage;
    longint unsigned hpn;
    longint unsigned skipped;
    longint unsigned refusals;
    axi_txn write;
    bit ok;
    preload_cold(env);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);
    hpn = env.page_of(0, 0);
    read_figure(env, env.tenant_reg(0, TREG_USAGE_LO), usage);
    env.set_quota(0, usage);

    env.issue(env.new_txn(0, 1'b0, hpn, 64 * 10, 0));
    write = random_line_write(env, 0, hpn, 3);
    write.refusal_expected = 1'b1;
    env.issue(write);
    env.issue(env.new_txn(0, 1'b0, hpn, 0, 63));
    env.wait_idle();
    wait_quiet(env, "promotion_skipped");
    env.read_counter(0, CNT_PROMO_SKIPPED, skipped);
    env.read_counter(0, CNT_QUOTA_REFUSALS, refusals);
    $display("promotion_skipped: %0d promotions skipped, %0d quota refusals", skipped, refusals);
    if (skipped == 0) tb_error("promotion_skipped: PROMO_SKIPPED reads 0");
    if (refusals != skipped)
      tb_error($sformatf("promotion_skipped: QUOTA_REFUSALS %0d for %0d skipped promotions",
                         refusals, skipped));
    expect_count(env, 0, CNT_PROMOTIONS, 0, "promotion_skipped");
    expect_count(env, 0, CNT_JOB_ERRORS, 0, "promotion_skipped");

    // Reads spread over fourteen COLD pages, so skipped promotions follow each other
    env.max_outstanding = 32;
    env.id_max = 3;
    for (int i = 0; i < 300; i++)
      env.issue(env.new_txn(0, 1'b0, env.page_of(0, 2 + int'(env.rng.range(0, 13))),
                            64 * int'(env.rng.range(0, 63)), 0));
    env.wait_idle();
    wait_quiet(env, "promotion_skipped");
    expect_count(env, 0, CNT_PROMOTIONS, 0, "promotion_skipped, many pages");

    // With the quota lifted the next read promotes the page
    env.set_quota(0, 0);
    env.read_back(0, env.page_of(0, 1), 1);
    env.wait_idle();
    wait_count(env, 0, CNT_PROMOTIONS, 1, "promotion_skipped, quota lifted", ok);
    env.expect_layout(0, hpn, "cold");
  endtask

  task automatic run_cold_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "cold_read": test_cold_read(env);
      "cold_write": test_cold_write(env);
      "demote_write_phase": test_demote_write_phase(env);
      "relayout_behind_demotion": test_relayout_behind_demotion(env);
      "cold_queued_reads": test_cold_queued_reads(env);
      "demote_tokens": test_demote_tokens(env);
      "epoch_skip": test_epoch_skip(env);
      "both_buffers": test_both_buffers(env);
      "flush_cold": test_flush_cold(env);
      "cold_job_error": test_cold_job_error(env);
      "marks_during_scan": test_marks_during_scan(env);
      "bg_window_cold": test_bg_window_cold(env);
      "model_back_to_back_jobs": test_model_back_to_back_jobs(env);
      "model_repeated_parking": test_model_repeated_parking(env);
      "quota_demotion": test_quota_demotion(env);
      "measure_churn_share": test_measure_churn_share(env);
      "reset_mid_job": test_reset_mid_job(env);
      "promote_preloaded": test_promote_preloaded(env);
      "promotion_skipped": test_promotion_skipped(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
