// Top-level tests of INIT, RESTORE, the APB port around reset, SCAN_BUSY, fill errors and raw COLD blocks
package tb_tests_faults_pkg;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_axi_master_pkg::*;
  import tb_dram_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_cold_pkg::*;
  import tb_tests_release_pkg::*;

  localparam bit [31:0] ID_VALUE = 32'h494D_4301;
  localparam int IRQ_ENABLE_VALUE = 32'h3f;

  // INIT bound. The hot-bit walk takes 4,096 cycles and INIT may or may not overlap it. Each table
  // beat is given four cycles at the memory port (AW, W and the slot's B), and the quiesce, the
  // command and the done reports get 512 cycles.
  localparam longint HOT_BIT_WORDS = 4096;
  localparam longint CYCLES_PER_TABLE_BEAT = 4;
  localparam longint INIT_OVERHEAD = 512;
  localparam longint unsigned TOP_LIMIT = 64'hFF_FFFF;

  // Layouts of the RESTORE tests, in tenant 0's 64 pages
  localparam int RESTORE_PAGES = 64;
  localparam longint unsigned FIRST_PAGE = 64'h100;
  localparam int LAYOUT_PAGES = 24;
  localparam int OVERFLOWED[6] = '{1, 2, 3, 5, 6, 7};
  localparam int LATE_OVERFLOWED[2] = '{9, 10};
  localparam int NEW_PAGES = 10;

  // Edges an access waits for PREADY around a reset
  localparam int RESET_ACCESS_EDGES = 4;
  localparam int AFTER_RESET_EDGES = 16;

  // INIT with a partition ending at PART_LIMIT 0xFFFFFF

  function automatic longint table_beats(tb_env env);
    longint beats = 0;
    for (int t = 0; t < NUM_TENANTS; t++)
      beats += (longint'(env.model.part_limit[t]) + 1) / 2 - longint'(env.model.part_base[t]) / 2;
    return beats;
  endfunction

  task automatic test_init_part_limit_max(tb_env env);
    longint unsigned map = longint'(env.map_base) << 12;
    longint bound;
    longint start;
    longint took;
    bit [31:0] status;
    bit [31:0] irq_status;
    bit done = 1'b0;
    axi_txn write;

    env.set_partition(0, 64'h1000, 64'h1010);
    env.set_partition(1, 64'hFF_FF00, TOP_LIMIT);
    env.set_partition(2, 64'h2000, 64'h2010);
    env.set_partition(3, 64'h3000, 64'h3010);
    for (int t = 0; t < NUM_TENANTS; t++)
      env.dram.allow_writes(map + 32 * longint'(env.model.part_base[t]),
                            map + 32 * longint'(env.model.part_limit[t]));
    // INIT first closes the image of the last flush, in the control block's first beat
    env.dram.allow_writes(longint'(env.ctrl_base) << 12, (longint'(env.ctrl_base) << 12) + 64);
    bound = HOT_BIT_WORDS + CYCLES_PER_TABLE_BEAT * table_beats(env) + INIT_OVERHEAD;

    env.write_reg(REG_IRQ_STATUS, '1);
    env.dram.watch_writes = 1'b1;
    start = tb_cycle;
    env.write_reg(REG_CTRL, 32'(1) << CTRL_INIT);
    while (tb_cycle - start < bound) begin
      env.read_reg(REG_STATUS, status);
      if (!status[ST_INIT_BUSY]) begin
        done = 1'b1;
        break;
      end
    end
    took = tb_cycle - start;
    env.dram.watch_writes = 1'b0;
    $display("init_part_limit_max: %0d table beats, bound %0d cycles, INIT_BUSY %s after %0d cycles, STATUS %08h",
             table_beats(env), bound, done ? "clear" : "still set", took, status);
    $display("init_part_limit_max: %0d beats written outside the partitions' entries, first at %09h, last at %09h",
             env.dram.stray_beats, env.dram.stray_first, env.dram.stray_last);
    if (env.dram.stray_beats > 0)
      tb_error($sformatf("init_part_limit_max: INIT wrote %0d beats outside the partitions' entries",
                         env.dram.stray_beats));
    if (!done) begin
      tb_error($sformatf("init_part_limit_max: INIT_BUSY still set %0d cycles after CTRL.INIT (STATUS %08h)",
                         took, status));
      return;
    end
    env.read_reg(REG_IRQ_STATUS, irq_status);
    if (!status[ST_READY] || !irq_status[IRQ_INIT_DONE])
      tb_error($sformatf("init_part_limit_max: INIT done with STATUS %08h and IRQ_STATUS %08h",
                         status, irq_status));
    if (!status[ST_READY]) return;
    env.model.clear();
    env.model.ready = 1'b1;
    env.enable_tenants('1);

    // The top partition's ends read zeros, then its last page takes a line
    env.issue(env.new_txn(1, 1'b0, TOP_LIMIT - 1, 0, 63));
    env.issue(env.new_txn(1, 1'b0, env.model.part_base[1], 0, 63));
    for (int t = 0; t < NUM_TENANTS; t += 2) env.read_back(t, env.model.part_base[t], 2);
    env.wait_idle();
    write = env.new_txn(1, 1'b1, TOP_LIMIT - 1, 64 * 9, 0);
    write.wdata[0] = env.rng.wide();
    env.issue(write);
    env.wait_idle();
    env.read_back(1, TOP_LIMIT - 1, 1);
    env.wait_idle();
  endtask

  // RESTORE after allocator changes since the last flush

  // Slot sizes 64, 0, 16 and 32 in turn. The slot-0 page has four random lines and a 256 B chunk
  // with room for four exceptions, the slot-16 page repeats one word per line (1 KB) and the
  // slot-32 page steps by 0x1000 per word, which only B8D2 holds (2 KB).
  function automatic axi_txn layout_page(tb_env env, longint unsigned hpn, int kind);
    axi_txn t = env.new_txn(0, 1'b1, hpn, 0, 63);
    for (int k = 0; k < 64; k++) begin
      bit [63:0] base = env.rng.next();
      bit [DATA_W-1:0] line = '0;
      case (kind % 4)
        0: line = env.rng.wide();
        1: if (k < 4) line = env.rng.wide();
        2: for (int j = 0; j < 8; j++) line[64*j+:64] = base;
        default: for (int j = 0; j < 8; j++) line[64*j+:64] = base + 64'(j) * 64'h1000;
      endcase
      t.wdata[k] = line;
    end
    return t;
  endfunction

  // Four random lines where the page holds zeros, more than its exceptions can take
  function automatic axi_txn overflow_write(tb_env env, longint unsigned hpn);
    axi_txn t = env.new_txn(0, 1'b1, hpn, 64 * 20, 3);
    for (int k = 0; k < 4; k++) t.wdata[k] = env.rng.wide();
    return t;
  endfunction

  task automatic write_layout_pages(tb_env env, string what);
    for (int i = 0; i < LAYOUT_PAGES; i++) env.issue(layout_page(env, env.page_of(0, i), i));
    env.wait_idle();
    foreach (OVERFLOWED[i]) env.issue(overflow_write(env, env.page_of(0, OVERFLOWED[i])));
    wait_quiet(env, what);
  endtask

  task automatic restore_refused(tb_env env, string what);
    bit [31:0] status;
    env.program_tenants(RESTORE_PAGES, FIRST_PAGE);
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, what);
    env.read_reg(REG_STATUS, status);
    $display("%s: RESTORE ended at cycle %0d with STATUS %08h", what, tb_cycle, status);
    if (!status[ST_RESTORE_ERR] || status[ST_READY])
      tb_error($sformatf("%s: RESTORE of a control block changed since its flush gave STATUS %08h, expected RESTORE_ERR set and READY clear",
                         what, status));
  endtask

  // INIT after the refusal, and every page of tenant 0 reads zeros
  task automatic init_reads_zeros(tb_env env, string what);
    env.init_block();
    env.enable_tenants('1);
    env.read_back(0, env.page_of(0, 0), LAYOUT_PAGES + NEW_PAGES);
    wait_quiet(env, what);
  endtask

  task automatic test_restore_after_changes(tb_env env);
    env.setup(RESTORE_PAGES);
    write_layout_pages(env, "restore_after_changes");
    env.flush_block();
    env.resume_jobs();

    // New pages and overflows after the flush allocate and free
    for (int i = 0; i < NEW_PAGES; i++) begin
      axi_txn t = env.new_txn(0, 1'b1, env.page_of(0, LAYOUT_PAGES + i), 64 * (i + 3), 0);
      t.wdata[0] = env.rng.wide();
      env.issue(t);
    end
    foreach (LATE_OVERFLOWED[i]) env.issue(overflow_write(env, env.page_of(0, LATE_OVERFLOWED[i])));
    wait_quiet(env, "restore_after_changes");
    env.reset_block(10);
    restore_refused(env, "restore_after_changes, allocations after the flush");
    init_reads_zeros(env, "restore_after_changes");

    // A page release after the flush frees chunks
    for (int i = 0; i < 8; i++) env.issue(layout_page(env, env.page_of(0, i), 0));
    wait_quiet(env, "restore_after_changes");
    env.flush_block();
    env.resume_jobs();
    begin
      bit ok;
      start_release(env, 0, env.page_of(0, 0), env.page_of(0, 2));
      wait_release(env, "restore_after_changes", ok);
      if (!ok) return;
    end
    wait_quiet(env, "restore_after_changes");
    env.reset_block(10);
    restore_refused(env, "restore_after_changes, release after the flush");
    init_reads_zeros(env, "restore_after_changes");
  endtask

  // Reads alone after the flush leave the control block restorable
  task automatic test_restore_unchanged(tb_env env);
    longint unsigned usage[NUM_TENANTS];
    longint unsigned chunk_bytes[NUM_TENANTS];
    longint unsigned value;
    bit [31:0] status;
    env.setup(RESTORE_PAGES);
    write_layout_pages(env, "restore_unchanged");
    for (int t = 0; t < NUM_TENANTS; t++) begin
      read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), usage[t]);
      read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), chunk_bytes[t]);
    end
    env.flush_block();
    env.resume_jobs();
    env.read_back(0, env.page_of(0, 0), LAYOUT_PAGES);
    wait_quiet(env, "restore_unchanged");
    env.reset_block(10);
    env.restore_block(RESTORE_PAGES, FIRST_PAGE);
    env.read_reg(REG_STATUS, status);
    $display("restore_unchanged: RESTORE ended at cycle %0d with STATUS %08h", tb_cycle, status);
    if (status[ST_RESTORE_ERR])
      tb_error($sformatf("restore_unchanged: RESTORE_ERR set (STATUS %08h)", status));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), value);
      if (value != usage[t])
        tb_error($sformatf("restore_unchanged: tenant %0d USAGE %0d after RESTORE, %0d at the flush",
                           t, value, usage[t]));
      read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), value);
      if (value != chunk_bytes[t])
        tb_error($sformatf("restore_unchanged: tenant %0d CHUNK_BYTES %0d after RESTORE, %0d at the flush",
                           t, value, chunk_bytes[t]));
    end
    env.read_back(0, env.page_of(0, 0), LAYOUT_PAGES);
    env.wait_idle();

    // New chunks after RESTORE land beside the restored pages
    for (int i = 0; i < NEW_PAGES; i++)
      env.issue(env.new_txn(0, 1'b1, env.page_of(0, LAYOUT_PAGES + i), 64 * (i + 3), 0));
    foreach (LATE_OVERFLOWED[i]) env.issue(overflow_write(env, env.page_of(0, LATE_OVERFLOWED[i])));
    wait_quiet(env, "restore_unchanged");
    env.read_back(0, env.page_of(0, 0), LAYOUT_PAGES + NEW_PAGES);
    env.wait_idle();
  endtask

  // APB accesses in reset and in the first cycle after it

  task automatic access_in_reset(tb_env env, bit write, bit [15:0] addr, string what);
    bit done;
    bit [31:0] rdata;
    bit error;
    env.apb.start_access(write, addr, IRQ_ENABLE_VALUE);
    env.apb.wait_ready(RESET_ACCESS_EDGES, done, rdata, error);
    env.apb.end_access();
    if (done)
      tb_error($sformatf("apb_in_reset: %s completed in reset with PSLVERR %0d and PRDATA %08h",
                         what, error, rdata));
  endtask

  task automatic access_after_reset(tb_env env, bit write, bit [15:0] addr, output bit done,
                                    output bit [31:0] rdata, output bit error);
    env.set_reset(1'b1);
    env.cycles(3);
    env.apb.start_access(write, addr, IRQ_ENABLE_VALUE);
    env.set_reset(1'b0);
    env.apb.wait_ready(AFTER_RESET_EDGES, done, rdata, error);
    env.apb.end_access();
  endtask

  task automatic test_apb_in_reset(tb_env env);
    bit [31:0] value;
    bit [31:0] rdata;
    bit error;
    bit done;

    env.set_reset(1'b1);
    env.cycles(3);
    access_in_reset(env, 1'b1, REG_IRQ_ENABLE, "write of IRQ_ENABLE");
    access_in_reset(env, 1'b0, REG_ID, "read of ID");
    env.set_reset(1'b0);
    env.read_reg(REG_IRQ_ENABLE, value);
    if (value != 0)
      tb_error($sformatf("apb_in_reset: IRQ_ENABLE reads %08h after reset, expected 0", value));

    // Either outcome is allowed in the first cycle, as long as PSLVERR and the effect agree
    access_after_reset(env, 1'b1, REG_IRQ_ENABLE, done, rdata, error);
    env.read_reg(REG_IRQ_ENABLE, value);
    $display("apb_in_reset: write in the first cycle after reset %s, PSLVERR %0d, IRQ_ENABLE %08h",
             done ? "completed" : "did not complete", error, value);
    if (!done)
      tb_error($sformatf("apb_in_reset: write in the first cycle after reset had no PREADY in %0d cycles",
                         AFTER_RESET_EDGES));
    else if (value != (error ? 32'h0 : IRQ_ENABLE_VALUE))
      tb_error($sformatf("apb_in_reset: write with PSLVERR %0d left IRQ_ENABLE at %08h", error,
                         value));
    env.write_reg(REG_IRQ_ENABLE, '0);

    access_after_reset(env, 1'b0, REG_ID, done, rdata, error);
    $display("apb_in_reset: read in the first cycle after reset %s, PSLVERR %0d, PRDATA %08h",
             done ? "completed" : "did not complete", error, rdata);
    if (!done)
      tb_error($sformatf("apb_in_reset: read in the first cycle after reset had no PREADY in %0d cycles",
                         AFTER_RESET_EDGES));
    else if (!error && rdata != ID_VALUE)
      tb_error($sformatf("apb_in_reset: read of ID gave %08h with no PSLVERR", rdata));

    env.setup(64);
    for (int p = 0; p < NUM_TENANTS; p++) env.issue(env.new_txn(p, 1'b1, env.page_of(p, 0), 0, 3));
    env.wait_idle();
    for (int p = 0; p < NUM_TENANTS; p++) env.read_back(p, env.page_of(p, 0), 1);
    env.wait_idle();
  endtask

  // SCAN_BUSY in a STATUS read right behind CTRL.EPOCH

  task automatic test_epoch_scan_busy(tb_env env);
    bit [31:0] status;
    bit [31:0] later;
    bit [31:0] unused;
    bit [31:0] count;
    bit error;
    bit done;
    longint write_edge;
    longint read_edge;
    bit ok;

    env.setup(64);
    env.cycles(int'(HOT_BIT_WORDS) + 100);
    env.read_reg(REG_EPOCH_COUNT, count);
    if (count != 0) tb_error($sformatf("epoch_scan_busy: EPOCH_COUNT %0d before the write", count));

    // Back to back: the read's setup phase is the cycle after the write's access phase
    env.apb.start_access(1'b1, REG_CTRL, 32'(1) << CTRL_EPOCH);
    env.apb.wait_ready(AFTER_RESET_EDGES, done, unused, error);
    write_edge = tb_cycle;
    env.apb.start_access(1'b0, REG_STATUS, '0);
    env.apb.wait_ready(AFTER_RESET_EDGES, done, status, error);
    read_edge = tb_cycle;
    env.apb.start_access(1'b0, REG_STATUS, '0);
    env.apb.wait_ready(AFTER_RESET_EDGES, done, later, error);
    env.apb.end_access();
    $display("epoch_scan_busy: EPOCH written at edge %0d, STATUS read at edge %0d gave %08h, the next %08h",
             write_edge, read_edge, status, later);
    if (read_edge != write_edge + 2)
      tb_error($sformatf("epoch_scan_busy: the read's access phase came %0d edges after the write's",
                         read_edge - write_edge));
    if (!status[ST_SCAN_BUSY])
      tb_error($sformatf("epoch_scan_busy: STATUS %08h right after CTRL.EPOCH, SCAN_BUSY clear", status));
    wait_scan(env, "epoch_scan_busy", ok);
    env.read_reg(REG_EPOCH_COUNT, count);
    if (count != 1)
      tb_error($sformatf("epoch_scan_busy: EPOCH_COUNT %0d after one epoch", count));
  endtask

  // A mapping-entry fill answered SLVERR

  task automatic fill_error(tb_env env, axi_txn t, longint unsigned expected_count, string what);
    longint unsigned entry = (longint'(env.map_base) << 12) + 32 * (longint'(t.addr) >> 12);
    longint unsigned injected = env.dram.errors_injected;
    bit [31:0] status;
    env.dram.add_error_range(entry, entry + 32, 1'b1, 1'b0);
    env.issue(t);
    env.wait_idle();
    env.dram.clear_errors();
    env.read_reg(REG_STATUS, status);
    $display("fill_error_count: %s answered %0d, %0d fill errors injected, STATUS %08h", what,
             t.resp_seen, env.dram.errors_injected - injected, status);
    if (env.dram.errors_injected - injected != 1)
      tb_error($sformatf("fill_error_count: %s drew %0d injected errors, expected exactly one", what,
                         env.dram.errors_injected - injected));
    if (t.resp_seen != RESP_SLVERR)
      tb_error($sformatf("fill_error_count: %s with a failed fill answered %0d", what, t.resp_seen));
    if (!status[ST_META_ERR])
      tb_error($sformatf("fill_error_count: STATUS.META_ERR clear after a failed fill (%08h)", status));
    expect_count(env, 2, CNT_ERR_MEMORY, expected_count, {"fill_error_count, ", what});
  endtask

  task automatic test_fill_error_count(tb_env env);
    axi_txn read;
    axi_txn write;
    env.setup(64);
    env.model.errors_expected = 1'b1;
    read = env.new_txn(2, 1'b0, env.page_of(2, 5), 64 * 7, 0);
    fill_error(env, read, 1, "read");
    write = env.new_txn(2, 1'b1, env.page_of(2, 9), 64 * 3, 0);
    write.wdata[0] = env.rng.wide();
    fill_error(env, write, 2, "write");
    for (int t = 0; t < NUM_TENANTS; t++)
      if (t != 2) expect_count(env, t, CNT_ERR_MEMORY, 0, "fill_error_count");
    env.read_back(2, env.page_of(2, 5), 1);
    env.read_back(2, env.page_of(2, 9), 1);
    env.wait_idle();
  endtask

  // COLD pages whose four blocks are raw, loaded by RESTORE

  localparam int RAW_PAGES = 2;
  localparam int RAW_LENGTH = 1024;

  // Page i of tenant 0 fills frame i with four raw 1 KB blocks of random lines
  task automatic preload_raw_cold(tb_env env, int pages);
    longint unsigned map = longint'(env.map_base) << 12;
    longint unsigned ctrl = longint'(env.ctrl_base) << 12;
    longint unsigned frames = longint'(env.data_limit) - longint'(env.data_base);
    byte unsigned bytes[$];
    bit [31:0] status;

    for (int t = 0; t < NUM_TENANTS; t++)
      for (longint unsigned hpn = env.model.part_base[t]; hpn < env.model.part_limit[t]; hpn += 2)
        env.dram.poke((map + 32 * hpn) >> 6, '0, '1);

    for (int page = 0; page < pages; page++) begin
      longint unsigned hpn = env.page_of(0, page);
      longint unsigned frame = (longint'(env.data_base) + page) << 12;
      bit [255:0] entry = 256'd2;
      for (int b = 0; b < 4; b++) begin
        longint unsigned chunk = frame + RAW_LENGTH * b;
        for (int i = 0; i < 16; i++) begin
          bit [DATA_W-1:0] line = env.rng.wide();
          env.dram.poke((chunk >> 6) + i, line, '1);
          env.model.line_data[env.model.line_key(0, (hpn << 12) + 64 * (16 * b + i))] = line;
        end
        entry[72+40*b+:29] = 29'(chunk >> 6);
        entry[101+40*b+:11] = 11'(RAW_LENGTH);
      end
      bytes.delete();
      for (int i = 0; i < 32; i++) bytes.push_back(entry[8*i+:8]);
      put_bytes(env, map + 32 * hpn, bytes);
    end

    // The frames carved and full, no list holds a chunk
    bytes.delete();
    repeat (16 * pages) bytes.push_back(0);
    for (int f = 0; f < pages; f++) bytes[16*f+15] = 8'h80;
    put_bytes(env, longint'(env.rec_base) << 12, bytes);

    bytes.delete();
    repeat (320) bytes.push_back(0);
    put_bytes(env, ctrl, bytes);
    put_value(env, ctrl, 32'h4143_4d49, 4);
    put_value(env, ctrl + 4, pages, 4);
    put_value(env, ctrl + 8, (frames - pages) * 4096, 8);
    put_value(env, ctrl + 16, pages * 4096, 8);
    put_value(env, ctrl + 264, pages * 4096, 8);

    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, "RESTORE");
    env.read_reg(REG_STATUS, status);
    if (!status[ST_READY])
      tb_error($sformatf("cold_all_raw: RESTORE left READY clear (%08h)", status));
    env.model.ready = 1'b1;
    env.enable_tenants('1);
  endtask

  task automatic test_cold_all_raw(tb_env env);
    axi_txn line;
    axi_txn page;
    env.program_tenants(RESTORE_PAGES, FIRST_PAGE);
    preload_raw_cold(env, RAW_PAGES);

    line = env.new_txn(0, 1'b0, env.page_of(0, 0), 64 * 37, 0);
    env.issue(line);
    wait_quiet(env, "cold_all_raw");
    page = env.new_txn(0, 1'b0, env.page_of(0, 1), 0, 63);
    env.issue(page);
    wait_quiet(env, "cold_all_raw");
    $display("cold_all_raw: one-line read answered after %0d cycles, page read after %0d",
             line.t_done - line.t_accept, page.t_done - page.t_accept);
    expect_count(env, 0, CNT_COLD_LINE_RD, 65, "cold_all_raw");
    expect_count(env, 0, CNT_PROMOTIONS, RAW_PAGES, "cold_all_raw");
    expect_count(env, 0, CNT_JOB_ERRORS, 0, "cold_all_raw");
    env.read_back(0, env.page_of(0, 0), RAW_PAGES);
    env.wait_idle();
  endtask

  // A job's commit written back while its closing write of the control block waits for its B

  localparam longint unsigned CLOSE_FIRST_PAGE = 64'h1000;
  localparam int CLOSE_PARTITION_PAGES = 256;
  localparam int CLOSE_WRITTEN_PAGES = 8;
  localparam int CLOSE_PAGE = 5;
  // Page 133 is page 5 plus the 128 sets of the translation cache, so with one way it evicts it
  localparam int CLOSE_EVICTOR = 133;
  localparam int CLOSE_WAIT_CYCLES = 20000;
  localparam int WRITEBACK_WAIT_CYCLES = 4000;

  typedef struct {
    longint unsigned usage[NUM_TENANTS];
    longint unsigned chunk_bytes[NUM_TENANTS];
    line_map_t lines;
  } flushed_image_t;

  function automatic int entry_type(tb_env env, longint unsigned hpn);
    bit [255:0] entry = entry_in_dram(env, hpn);
    return int'(entry[1:0]);
  endfunction

  // Tenant 0 allocates into way 0 alone
  task automatic close_partitions(tb_env env);
    env.program_tenants(CLOSE_PARTITION_PAGES, CLOSE_FIRST_PAGE);
    env.write_reg(env.tenant_reg(0, TREG_WAY_MASK), 32'd1);
  endtask

  // FLUSH with the ports idle, then the model's pages and the figures as the image holds them
  task automatic close_flush(tb_env env, string what, output flushed_image_t image);
    line_map_t lines;
    wait_quiet(env, what);
    env.flush_block();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), image.usage[t]);
      read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), image.chunk_bytes[t]);
    end
    keep_pages(env, 0, CLOSE_FIRST_PAGE, CLOSE_FIRST_PAGE + CLOSE_PARTITION_PAGES, lines);
    image.lines = lines;
    env.dram.hold_b(longint'(env.ctrl_base) << 12, (longint'(env.ctrl_base) << 12) + 5 * 64);
    env.dram.log_b = 1'b1;
  endtask

  // The job's first allocator operation must close the control block, whose B is then held
  task automatic wait_close(tb_env env, string what, int unsigned held_before, output bit ok);
    longint start = tb_cycle;
    tb_dram_burst close;
    ok = 1'b0;
    while (env.dram.withheld_writes == held_before && tb_cycle - start < CLOSE_WAIT_CYCLES)
      env.cycles(1);
    if (env.dram.withheld_writes == held_before) begin
      tb_error($sformatf("%s: no write to the control block within %0d cycles of the job's start",
                         what, CLOSE_WAIT_CYCLES));
      return;
    end
    close = env.dram.withheld_b[0];
    $display("%s: write to the control block at %09h (strobes %016h, first word %08h) held from cycle %0d",
             what, close.addr, close.strb[0], close.data[0][31:0], tb_cycle);
    if ((close.addr >> 6) != (longint'(env.ctrl_base) << 6) || close.strb[0][3:0] != 4'hf ||
        close.data[0][31:0] != 0)
      tb_error($sformatf("%s: the first write to the control block after the flush is not the magic word written to 0",
                         what));
    ok = 1'b1;
  endtask

  // A one-line read of page 133 evicts the entry of page 5, then the block and the DRAM model are
  // reset together, so the held close never lands
  task automatic evict_and_reset(tb_env env, string what);
    longint unsigned hpn = env.page_of(0, CLOSE_PAGE);
    longint unsigned entry = (longint'(env.map_base) << 12) + 32 * hpn;
    axi_txn read = line_read(env, 0, env.page_of(0, CLOSE_EVICTOR), 0);
    longint answered = -1;
    longint start;
    env.issue(read);
    env.wait_idle();
    start = read.t_accept;
    while (answered < 0 && tb_cycle - start < WRITEBACK_WAIT_CYCLES) begin
      answered = env.dram.answered_at(entry, 32);
      env.cycles(1);
    end
    if (answered >= 0)
      $display("%s: entry of page %0h written back and answered %0d cycles after the read's handshake, type %0d in DRAM",
               what, hpn, answered - read.t_accept, entry_type(env, hpn));
    else
      $display("%s: entry of page %0h not written back within %0d cycles of the read's handshake",
               what, hpn, WRITEBACK_WAIT_CYCLES);
    env.reset_block(10);
    env.dram.hold_b(0, 0);
    env.dram.log_b = 1'b0;
    env.dram.b_log.delete();
  endtask

  // RESTORE may be refused, or it brings back the image of the flush whole. Either way the image
  // the test ends with must account for every chunk.
  task automatic close_restore(tb_env env, string what, flushed_image_t image);
    longint unsigned value;
    bit [31:0] status;
    close_partitions(env);
    env.write_reg(REG_CTRL, 32'(1) << CTRL_RESTORE);
    env.wait_status(ST_RESTORE_BUSY, 1'b0, what);
    env.read_reg(REG_STATUS, status);
    $display("%s: RESTORE ended at cycle %0d with STATUS %08h", what, tb_cycle, status);
    if (status[ST_RESTORE_ERR] && !status[ST_READY]) begin
      env.init_block();
      env.enable_tenants('1);
    end else if (status[ST_READY] && !status[ST_RESTORE_ERR]) begin
      foreach (image.lines[key]) env.model.line_data[key] = image.lines[key];
      env.expect_layout(0, env.page_of(0, CLOSE_PAGE), "hot", -1, -1, -1);
      env.model.ready = 1'b1;
      env.enable_tenants('1);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        read_figure(env, env.tenant_reg(t, TREG_USAGE_LO), value);
        if (value != image.usage[t])
          tb_error($sformatf("%s: tenant %0d USAGE %0d after RESTORE, %0d at the flush", what, t,
                             value, image.usage[t]));
        read_figure(env, env.tenant_reg(t, TREG_CHUNK_BYTES_LO), value);
        if (value != image.chunk_bytes[t])
          tb_error($sformatf("%s: tenant %0d CHUNK_BYTES %0d after RESTORE, %0d at the flush", what,
                             t, value, image.chunk_bytes[t]));
      end
    end else begin
      tb_error($sformatf("%s: RESTORE ended with STATUS %08h, neither refused nor restored", what,
                         status));
      return;
    end
    env.read_back(0, env.page_of(0, 0), CLOSE_WRITTEN_PAGES);
    env.read_back(0, env.page_of(0, CLOSE_EVICTOR), 1);
    wait_quiet(env, what);
  endtask

  // A release commits its ZERO entry, and its first free closes the control block
  task automatic test_release_close_reset(tb_env env);
    string what = "release_close_reset";
    flushed_image_t image;
    bit [255:0] entry;
    int unsigned held_before;
    bit ok;
    close_partitions(env);
    env.init_block();
    env.enable_tenants('1);

    // Page 5 repeats one word per line, which takes a 1 KB chunk, and the others are raw
    for (int i = 0; i < CLOSE_WRITTEN_PAGES; i++) begin
      axi_txn t = raw_page(env, 0, env.page_of(0, i));
      if (i == CLOSE_PAGE) foreach (t.wdata[k]) t.wdata[k] = repeat_word(env.rng.next());
      env.issue(t);
    end
    close_flush(env, what, image);
    entry = entry_in_dram(env, env.page_of(0, CLOSE_PAGE));
    if (entry[1:0] != 2'd1 || entry[103:101] != 3'd4)
      tb_error($sformatf("%s: page %0d flushed with type %0d and chunk class %0d, expected a 1 KB HOT chunk",
                         what, CLOSE_PAGE, entry[1:0], entry[103:101]));

    held_before = env.dram.withheld_writes;
    env.resume_jobs();
    start_release(env, 0, env.page_of(0, CLOSE_PAGE), env.page_of(0, CLOSE_PAGE) + 1);
    wait_close(env, what, held_before, ok);
    if (!ok) return;
    evict_and_reset(env, what);
    close_restore(env, what, image);
  endtask

  // The demotion of a HOT page whose every line is zero allocates nothing, commits, and then
  // frees the hot chunk, which closes the control block
  task automatic test_zero_demote_close_reset(tb_env env);
    string what = "zero_demote_close_reset";
    longint unsigned hpn;
    longint unsigned demotions;
    flushed_image_t image;
    int unsigned held_before;
    axi_txn zeros;
    bit ok;
    close_partitions(env);
    env.init_block();
    env.enable_tenants('1);
    hpn = env.page_of(0, CLOSE_PAGE);
    for (int t = 0; t < NUM_TENANTS; t++) set_tokens(env, t, 0);

    env.issue(raw_page(env, 0, hpn));
    env.wait_idle();
    zeros = env.new_txn(0, 1'b1, hpn, 0, 63);
    foreach (zeros.wdata[k]) zeros.wdata[k] = '0;
    env.issue(zeros);
    wait_quiet(env, what);

    // The first epoch after INIT only clears the access bits
    epoch(env);
    wait_scan(env, what, ok);
    if (!ok) return;
    close_flush(env, what, image);

    held_before = env.dram.withheld_writes;
    env.resume_jobs();
    env.wait_status(ST_JOBS_PAUSED, 1'b0, what);
    set_tokens(env, 0, 1);
    epoch(env);
    wait_close(env, what, held_before, ok);
    if (!ok) return;
    env.read_counter(0, CNT_DEMOTIONS, demotions);
    $display("%s: DEMOTIONS reads %0d while the close is held", what, demotions);
    evict_and_reset(env, what);
    close_restore(env, what, image);
  endtask

  task automatic run_faults_test(tb_env env, output bit found);
    found = 1'b1;
    case (env.test_name)
      "init_part_limit_max": test_init_part_limit_max(env);
      "restore_after_changes": test_restore_after_changes(env);
      "restore_unchanged": test_restore_unchanged(env);
      "apb_in_reset": test_apb_in_reset(env);
      "epoch_scan_busy": test_epoch_scan_busy(env);
      "fill_error_count": test_fill_error_count(env);
      "cold_all_raw": test_cold_all_raw(env);
      "release_close_reset": test_release_close_reset(env);
      "zero_demote_close_reset": test_zero_demote_close_reset(env);
      default: found = 1'b0;
    endcase
  endtask

endpackage
