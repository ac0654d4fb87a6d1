// Register block unit testbench
module tb_regs;
  import imc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic [NUM_TENANTS-1:0] tenant_en;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_base;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_limit;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] way_mask;
  logic [NUM_TENANTS-1:0][5:0] shared_trk_cap;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] quota;
  logic [DRAM_ADDR_W-1:12] map_base;
  logic [DRAM_ADDR_W-1:12] rec_base;
  logic [DRAM_ADDR_W-1:12] ctrl_base;
  logic [DRAM_ADDR_W-1:12] data_base;
  logic [DRAM_ADDR_W:12] data_limit;
  logic [BG_SHARE_W-1:0] bg_share;
  logic [31:0] epoch_cycles;
  logic [NUM_TENANTS-1:0][15:0] demote_tokens;
  logic epoch_cmd;
  logic bits_unknown;
  logic epoch_started = 1'b0;
  logic epoch_skipped = 1'b0;
  logic scan_busy = 1'b0;
  logic [NUM_TENANTS-1:0][15:0] tokens_left = '0;

  logic xlat_init_start;
  logic xlat_init_done;
  logic alloc_init_start;
  logic alloc_init_done;
  logic alloc_restore_start;
  logic alloc_restore_done;
  logic alloc_restore_err;
  logic xlat_flush_start;
  logic xlat_flush_done;
  logic alloc_flush_start;
  logic alloc_flush_done;
  logic job_pause;
  logic migrate_idle;
  logic alloc_idle;
  logic block_idle;
  logic meta_err;
  logic mig_err;
  logic alloc_fenced;
  logic [DRAM_ADDR_W:0] free_bytes;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] chunk_bytes;
  logic low_space;
  logic [NUM_TENANTS-1:0] usage_over;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage_wmark;
  logic [DRAM_ADDR_W:0] free_wmark;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] cnt_inc;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] cnt_inc_second;
  logic release_cmd;
  logic release_refuse;
  logic [TENANT_W-1:0] release_tenant;
  logic [HPN_W-1:0] release_first;
  logic [HPN_W-1:0] release_limit;
  logic release_busy = 1'b0;
  logic release_done = 1'b0;
  logic release_err = 1'b0;
  logic [HPN_W-1:0] release_next = '0;
  logic release_irq = 1'b0;

  imc_regs dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_psel               (psel),
      .i_penable            (penable),
      .i_pwrite             (pwrite),
      .i_paddr              (paddr),
      .i_pwdata             (pwdata),
      .o_prdata             (prdata),
      .o_pready             (pready),
      .o_pslverr            (pslverr),
      .o_irq                (irq),
      .o_tenant_en          (tenant_en),
      .o_part_base          (part_base),
      .o_part_limit         (part_limit),
      .o_weight             (weight),
      .o_way_mask           (way_mask),
      .o_shared_trk_cap     (shared_trk_cap),
      .o_quota              (quota),
      .o_usage_wmark        (usage_wmark),
      .o_free_wmark         (free_wmark),
      .o_map_base           (map_base),
      .o_rec_base           (rec_base),
      .o_ctrl_base          (ctrl_base),
      .o_data_base          (data_base),
      .o_data_limit         (data_limit),
      .o_bg_share           (bg_share),
      .o_epoch_cycles       (epoch_cycles),
      .o_demote_tokens      (demote_tokens),
      .o_xlat_init_start    (xlat_init_start),
      .i_xlat_init_done     (xlat_init_done),
      .o_alloc_init_start   (alloc_init_start),
      .i_alloc_init_done    (alloc_init_done),
      .o_alloc_restore_start(alloc_restore_start),
      .i_alloc_restore_done (alloc_restore_done),
      .i_alloc_restore_err  (alloc_restore_err),
      .o_xlat_flush_start   (xlat_flush_start),
      .i_xlat_flush_done    (xlat_flush_done),
      .o_alloc_flush_start  (alloc_flush_start),
      .i_alloc_flush_done   (alloc_flush_done),
      .o_job_pause          (job_pause),
      .i_migrate_idle       (migrate_idle),
      .i_alloc_idle         (alloc_idle),
      .i_block_idle         (block_idle),
      .o_epoch_cmd          (epoch_cmd),
      .o_bits_unknown       (bits_unknown),
      .i_epoch_started      (epoch_started),
      .i_epoch_skipped      (epoch_skipped),
      .i_scan_busy          (scan_busy),
      .i_tokens_left        (tokens_left),
      .o_release_cmd        (release_cmd),
      .o_release_refuse     (release_refuse),
      .o_release_tenant     (release_tenant),
      .o_release_first      (release_first),
      .o_release_limit      (release_limit),
      .i_release_busy       (release_busy),
      .i_release_done       (release_done),
      .i_release_err        (release_err),
      .i_release_next       (release_next),
      .i_release_irq        (release_irq),
      .i_meta_err           (meta_err),
      .i_mig_err            (mig_err),
      .i_alloc_fenced       (alloc_fenced),
      .i_free_bytes         (free_bytes),
      .i_usage              (usage),
      .i_chunk_bytes        (chunk_bytes),
      .i_low_space          (low_space),
      .i_usage_over         (usage_over),
      .i_cnt_inc            (cnt_inc),
      .i_cnt_inc_second     (cnt_inc_second)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // APB master
  // Signals change on the falling edge, so both simulators see the same order
  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                           output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (!pready) fail("PREADY low");
    err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (!pready) fail("PREADY low");
    data = prdata;
    err  = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic err;
    apb_write(addr, data, err);
    if (err) fail($sformatf("write to 0x%04h answered with an error", addr));
  endtask

  task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected,
                             string what);
    logic [APB_DATA_W-1:0] data;
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("%s: read of 0x%04h answered with an error", what, addr));
    if (data !== expected)
      fail($sformatf("%s: 0x%04h read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic expect_error(logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] data;
    logic err;
    apb_read(addr, data, err);
    if (!err) fail($sformatf("read of unmapped 0x%04h gave no error", addr));
    apb_write(addr, 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write of unmapped 0x%04h gave no error", addr));
  endtask

  function automatic logic [APB_ADDR_W-1:0] treg(int tenant, int offset);
    return APB_ADDR_W'(16'h100 + 16'h40 * tenant + offset);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] creg(int tenant, int counter);
    return APB_ADDR_W'(16'h1000 + 16'h200 * tenant + 8 * counter);
  endfunction

  // Stubs of the units that run commands
  int init_xlat_delay = 5;
  int init_alloc_delay = 9;
  int restore_delay = 7;
  bit restore_fails = 1'b0;
  int flush_delay = 6;
  int xlat_flush_starts = 0;
  int alloc_flush_starts = 0;
  int xlat_init_starts = 0;
  int alloc_init_starts = 0;
  int restore_starts = 0;
  bit idle_when_flush_started;

  initial begin
    xlat_init_done = 1'b0;
    alloc_init_done = 1'b0;
    alloc_restore_done = 1'b0;
    alloc_restore_err = 1'b0;
    xlat_flush_done = 1'b0;
    alloc_flush_done = 1'b0;
  end

  // The allocator's done report without its fence, a cycle late
  logic alloc_init_done_q;
  always @(posedge clk) alloc_init_done_q <= alloc_init_done && !alloc_fenced;

  int xlat_init_wait = 0;
  int alloc_init_wait = 0;
  int restore_wait = 0;
  int xlat_flush_wait = 0;
  int alloc_flush_wait = 0;

  // A done pulse follows each start after the programmed delay
  function automatic bit count_down(ref int remaining);
    if (remaining == 0) return 1'b0;
    remaining--;
    return remaining == 0;
  endfunction

  always @(posedge clk) begin
    xlat_init_done  <= count_down(xlat_init_wait);
    alloc_init_done <= count_down(alloc_init_wait);
    if (count_down(restore_wait)) begin
      alloc_restore_done <= 1'b1;
      alloc_restore_err  <= restore_fails;
    end else begin
      alloc_restore_done <= 1'b0;
      alloc_restore_err  <= 1'b0;
    end
    xlat_flush_done  <= count_down(xlat_flush_wait);
    alloc_flush_done <= count_down(alloc_flush_wait);
    if (!rst_n) begin
      xlat_init_wait = 0;
      alloc_init_wait = 0;
      restore_wait = 0;
      xlat_flush_wait = 0;
      alloc_flush_wait = 0;
    end
    if (rst_n && xlat_init_start) begin
      if (!alloc_init_done_q) fail("translation cache init not in the cycle after the allocator's done");
      xlat_init_starts++;
      xlat_init_wait = init_xlat_delay;
    end
    if (rst_n && (alloc_init_start || alloc_restore_start) &&
        !(job_pause && migrate_idle && alloc_idle)) begin
      fail("INIT or RESTORE started before the jobs were paused and both units idle");
    end
    if (rst_n && alloc_init_start) begin
      alloc_init_starts++;
      alloc_init_wait = init_alloc_delay;
    end
    if (rst_n && alloc_restore_start) begin
      restore_starts++;
      restore_wait = restore_delay;
    end
    if (rst_n && xlat_flush_start) begin
      xlat_flush_starts++;
      idle_when_flush_started = migrate_idle && alloc_idle;
      if (!job_pause) fail("translation flush started without the job pause");
      xlat_flush_wait = flush_delay;
    end
    if (rst_n && alloc_flush_start) begin
      alloc_flush_starts++;
      if (xlat_flush_starts == 0) fail("allocator flush before the translation flush");
      alloc_flush_wait = flush_delay;
    end
  end

  function automatic logic [31:0] status_word(bit init_busy, bit flush_busy, bit restore_busy,
                                              bit ready, bit paused, bit meta, bit mig,
                                              bit restore_error);
    return {
      18'd0,
      alloc_fenced,
      3'd0,
      scan_busy,
      block_idle,
      restore_error,
      mig,
      meta,
      paused,
      ready,
      restore_busy,
      flush_busy,
      init_busy
    };
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Tests
  task automatic test_reset_values();
    expect_read(16'h000, 32'h494D_4301, "ID");
    expect_read(16'h004, 32'h0, "CTRL");
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 0), "STATUS");
    expect_read(16'h00C, 32'h0, "IRQ_STATUS");
    expect_read(16'h010, 32'h0, "IRQ_ENABLE");
    expect_read(16'h014, 32'h0, "TENANT_EN");
    expect_read(16'h020, 32'h0, "MAP_BASE");
    expect_read(16'h024, 32'h0002_0000, "REC_BASE");
    expect_read(16'h028, 32'h0002_8000, "CTRL_BASE");
    expect_read(16'h02C, 32'h0002_8001, "DATA_BASE");
    expect_read(16'h030, 32'h0080_0000, "DATA_LIMIT");
    expect_read(16'h034, 32'd1024, "BG_SHARE");
    expect_read(16'h038, 32'h0, "EPOCH_CYCLES");
    expect_read(16'h03C, 32'h0, "FREE_WMARK_LO");
    expect_read(16'h040, 32'h0, "FREE_WMARK_HI");
    expect_read(16'h044, 32'h0, "WMARK_STATUS");
    expect_read(16'h048, 32'h0, "EPOCH_COUNT");
    expect_read(16'h04C, 32'h0, "EPOCH_SKIPPED");
    expect_read(16'h050, 32'h0, "RELEASE_TENANT");
    expect_read(16'h054, 32'h0, "RELEASE_FIRST");
    expect_read(16'h058, 32'h0, "RELEASE_LIMIT");
    expect_read(16'h05C, 32'h0, "RELEASE_NEXT");
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      expect_read(treg(tenant, 16'h00), 32'h0, "PART_BASE");
      expect_read(treg(tenant, 16'h04), 32'h0, "PART_LIMIT");
      expect_read(treg(tenant, 16'h08), 32'h1, "WEIGHT");
      expect_read(treg(tenant, 16'h0C), 32'h0, "WAY_MASK");
      expect_read(treg(tenant, 16'h10), 32'h8, "SHARED_TRK_CAP");
      expect_read(treg(tenant, 16'h14), 32'h0, "QUOTA_LO");
      expect_read(treg(tenant, 16'h18), 32'h0, "QUOTA_HI");
      expect_read(treg(tenant, 16'h24), 32'h0, "CHUNK_BYTES_LO");
      expect_read(treg(tenant, 16'h28), 32'h0, "CHUNK_BYTES_HI");
      expect_read(treg(tenant, 16'h2C), 32'h0, "USAGE_WMARK_LO");
      expect_read(treg(tenant, 16'h30), 32'h0, "USAGE_WMARK_HI");
      expect_read(treg(tenant, 16'h34), 32'd16, "DEMOTE_TOKENS");
      expect_read(treg(tenant, 16'h38), 32'h0, "TOKENS_LEFT");
      expect_read(treg(tenant, 16'h3C), 32'h0, "tenant reserved");
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        expect_read(creg(tenant, counter), 32'h0, "counter low");
        expect_read(creg(tenant, counter) + 4, 32'h0, "counter high");
      end
    end
    if (tenant_en != '0 || irq || job_pause || epoch_cmd || bits_unknown || epoch_cycles != '0)
      fail("outputs not at their reset values");
    if (bg_share != 13'd1024 || data_limit != 24'h80_0000 || rec_base != 23'h2_0000 ||
        ctrl_base != 23'h2_8000 || data_base != 23'h2_8001 || map_base != '0)
      fail("layout outputs not at their reset values");
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (weight[tenant] != 4'd1 || shared_trk_cap[tenant] != 6'd8 || way_mask[tenant] != '0 ||
          quota[tenant] != '0 || part_base[tenant] != '0 || part_limit[tenant] != '0 ||
          demote_tokens[tenant] != 16'd16)
        fail($sformatf("tenant %0d outputs not at their reset values", tenant));
    end
    $display("reset values: checked");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    // layout and share
    value = $urandom();
    wr(16'h020, value);
    expect_read(16'h020, value & 32'h7F_FFFF, "MAP_BASE");
    if (map_base != value[22:0]) fail("o_map_base");
    value = $urandom();
    wr(16'h024, value);
    expect_read(16'h024, value & 32'h7F_FFFF, "REC_BASE");
    if (rec_base != value[22:0]) fail("o_rec_base");
    value = $urandom();
    wr(16'h028, value);
    expect_read(16'h028, value & 32'h7F_FFFF, "CTRL_BASE");
    if (ctrl_base != value[22:0]) fail("o_ctrl_base");
    value = $urandom();
    wr(16'h02C, value);
    expect_read(16'h02C, value & 32'h7F_FFFF, "DATA_BASE");
    if (data_base != value[22:0]) fail("o_data_base");
    wr(16'h030, 32'h0012_3456);
    expect_read(16'h030, 32'h0012_3456, "DATA_LIMIT");
    if (data_limit != 24'h12_3456) fail("o_data_limit");
    wr(16'h030, 32'h00FF_FFFF);
    expect_read(16'h030, 32'h0080_0000, "DATA_LIMIT above the top");
    wr(16'h034, 32'd700);
    expect_read(16'h034, 32'd700, "BG_SHARE");
    if (bg_share != 13'd700) fail("o_bg_share");
    wr(16'h034, 32'd3);
    expect_read(16'h034, 32'd16, "BG_SHARE below 16");
    if (bg_share != 13'd16) fail("o_bg_share floor");
    wr(16'h034, 32'hFFFF_FFFF);
    expect_read(16'h034, 32'h1FFF, "BG_SHARE all ones");
    wr(16'h010, 32'hFFFF_FFFF);
    expect_read(16'h010, 32'h1FF, "IRQ_ENABLE");
    wr(16'h010, 32'h0);
    wr(16'h014, 32'hFFFF_FFFF);
    expect_read(16'h014, 32'hF, "TENANT_EN");
    if (tenant_en != '0) fail("tenant enables active before READY");
    wr(16'h014, 32'h0);

    // read-only and reserved registers ignore writes
    wr(16'h000, 32'h0);
    expect_read(16'h000, 32'h494D_4301, "ID after write");
    wr(16'h008, 32'hFFFF_FFFF);
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 0), "STATUS after write");
    wr(16'h048, 32'hFFFF_FFFF);
    expect_read(16'h048, 32'h0, "EPOCH_COUNT after write");
    wr(16'h044, 32'hFFFF_FFFF);
    expect_read(16'h044, 32'h0, "WMARK_STATUS after write");

    // per-tenant registers
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      logic [31:0] base;
      logic [31:0] limit;
      logic [31:0] quota_low;
      base = $urandom();
      limit = $urandom();
      quota_low = $urandom();
      wr(treg(tenant, 16'h00), base);
      wr(treg(tenant, 16'h04), limit);
      wr(treg(tenant, 16'h08), 32'(tenant + 9));
      wr(treg(tenant, 16'h0C), 32'hA5 ^ 32'(tenant));
      wr(treg(tenant, 16'h10), 32'(tenant * 20));
      wr(treg(tenant, 16'h14), quota_low);
      wr(treg(tenant, 16'h18), 32'hFFFF_FFF0 | 32'(tenant));
      wr(treg(tenant, 16'h1C), 32'hFFFF_FFFF);
      wr(treg(tenant, 16'h34), 32'hABC0_0000 | 32'(tenant * 1111));
      wr(treg(tenant, 16'h38), 32'hFFFF_FFFF);
      wr(treg(tenant, 16'h3C), 32'hFFFF_FFFF);
      wr(treg(tenant, 16'h24), 32'hFFFF_FFFF);
      expect_read(treg(tenant, 16'h00), base & 32'hFF_FFFF, "PART_BASE");
      expect_read(treg(tenant, 16'h04), limit & 32'hFF_FFFF, "PART_LIMIT");
      expect_read(treg(tenant, 16'h08), 32'(tenant + 9) & 32'hF, "WEIGHT");
      expect_read(treg(tenant, 16'h0C), 32'hA5 ^ 32'(tenant), "WAY_MASK");
      expect_read(treg(tenant, 16'h10), (tenant * 20 > 32) ? 32'd32 : 32'(tenant * 20),
                  "SHARED_TRK_CAP");
      expect_read(treg(tenant, 16'h14), quota_low, "QUOTA_LO");
      expect_read(treg(tenant, 16'h18), 32'(tenant), "QUOTA_HI");
      expect_read(treg(tenant, 16'h34), 32'(tenant * 1111), "DEMOTE_TOKENS");
      expect_read(treg(tenant, 16'h38), 32'h0, "TOKENS_LEFT after write");
      expect_read(treg(tenant, 16'h3C), 32'h0, "tenant reserved");
      if (demote_tokens[tenant] != 16'(tenant * 1111))
        fail($sformatf("tenant %0d demote tokens output", tenant));
      expect_read(treg(tenant, 16'h24), 32'h0, "CHUNK_BYTES_LO after write");
      if (part_base[tenant] != base[23:0] || part_limit[tenant] != limit[23:0] ||
          weight[tenant] != 4'(tenant + 9) || way_mask[tenant] != 8'(32'hA5 ^ 32'(tenant)) ||
          quota[tenant] != {4'(tenant), quota_low})
        fail($sformatf("tenant %0d outputs do not follow the registers", tenant));
      if (shared_trk_cap[tenant] != ((tenant * 20 > 32) ? 6'd32 : 6'(tenant * 20)))
        fail($sformatf("tenant %0d shared tracker cap output", tenant));
    end
    wr(treg(2, 16'h10), 32'd63);
    expect_read(treg(2, 16'h10), 32'd32, "SHARED_TRK_CAP above 32");

    // usage comes from the allocator
    usage[1] <= 36'h9_8765_4321;
    usage[3] <= 36'h0_0000_0042;
    @(posedge clk);
    expect_read(treg(1, 16'h1C), 32'h8765_4321, "USAGE_LO");
    expect_read(treg(1, 16'h20), 32'h9, "USAGE_HI");
    expect_read(treg(3, 16'h1C), 32'h42, "USAGE_LO");

    // unmapped addresses
    expect_error(16'h018);
    expect_error(16'h01C);
    expect_error(16'h060);
    expect_error(16'h0FC);
    expect_error(16'h200);
    expect_error(16'h0FFC);
    expect_error(16'h1000 + 16'h0B0);
    expect_error(16'h1000 + 16'h1FC);
    expect_error(16'h1800);
    expect_error(16'hFFFC);
    expect_error(16'h0002);
    expect_error(16'h0101);
    $display("read and write: checked");
  endtask

  task automatic read_counter(int tenant, int counter, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    logic err;
    apb_read(creg(tenant, counter), low, err);
    if (err) fail("counter low read error");
    apb_read(creg(tenant, counter) + 4, high, err);
    if (err) fail("counter high read error");
    value = {high, low};
  endtask

  task automatic test_counters();
    logic [63:0] value;
    logic [63:0] previous;
    int expected[NUM_TENANTS][NUM_COUNTERS];
    // a few random increments on every counter
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++)
      for (int counter = 0; counter < NUM_COUNTERS; counter++) expected[tenant][counter] = 0;
    for (int step = 0; step < 200; step++) begin
      logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] pattern;
      logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] second;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        pattern[tenant] = NUM_COUNTERS'({$urandom(), $urandom()});
        second[tenant]  = NUM_COUNTERS'({$urandom(), $urandom()});
        for (int counter = 0; counter < NUM_COUNTERS; counter++)
        expected[tenant][counter] += int'(pattern[tenant][counter]) + int'(second[tenant][counter]);
      end
      cnt_inc <= pattern;
      cnt_inc_second <= second;
      @(posedge clk);
    end
    cnt_inc <= '0;
    cnt_inc_second <= '0;
    @(posedge clk);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        read_counter(tenant, counter, value);
        if (value != 64'(expected[tenant][counter]))
          fail($sformatf(
               "counter %0d of tenant %0d is %0d, expected %0d",
               counter,
               tenant,
               value,
               expected[tenant][counter]
               ));
      end
    end

    // carry into the high word while software reads
    dut.u_counters.low_r[2][5] = 32'hFFFF_FF00;
    dut.u_counters.high_r[2][5] = 32'h0000_0007;
    previous = 64'h7_FFFF_FF00;
    cnt_inc[2][5] <= 1'b1;
    for (int read = 0; read < 300; read++) begin
      read_counter(2, 5, value);
      if (value < previous || value > previous + 64'd8)
        fail($sformatf("64-bit counter read 0x%016h after 0x%016h", value, previous));
      previous = value;
    end
    cnt_inc <= '0;
    @(posedge clk);
    read_counter(2, 5, value);
    if (value[63:32] != 32'h8 || value < 64'h8_0000_0000)
      fail($sformatf("counter did not carry into the high word: 0x%016h", value));
    $display("counters: checked, carry read 0x%016h", value);
  endtask

  // Two units report an event of one counter in the same cycle, on every counter of every
  // tenant, and on ERR_MEMORY across a carry into the high word
  task automatic test_counter_two_events();
    logic [63:0] earlier;
    logic [63:0] value;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        read_counter(tenant, counter, earlier);
        @(negedge clk);
        cnt_inc[tenant][counter] = 1'b1;
        cnt_inc_second[tenant][counter] = 1'b1;
        @(negedge clk);
        cnt_inc = '0;
        cnt_inc_second = '0;
        read_counter(tenant, counter, value);
        if (value != earlier + 64'd2)
          fail($sformatf(
               "two events of counter %0d of tenant %0d in one cycle: %0d after %0d",
               counter,
               tenant,
               value,
               earlier
               ));
      end
    end

    for (int low = 0; low < 3; low++) begin
      @(negedge clk);
      dut.u_counters.low_r[1][CNT_ERR_MEMORY] = 32'hFFFF_FFFD + 32'(low);
      dut.u_counters.high_r[1][CNT_ERR_MEMORY] = 32'h0000_0003;
      cnt_inc[1][CNT_ERR_MEMORY] = 1'b1;
      cnt_inc_second[1][CNT_ERR_MEMORY] = 1'b1;
      @(negedge clk);
      cnt_inc = '0;
      cnt_inc_second = '0;
      read_counter(1, CNT_ERR_MEMORY, value);
      if (value != 64'h3_FFFF_FFFF + 64'(low))
        fail($sformatf("ERR_MEMORY after two events from 0x3%08h reads 0x%016h",
                       32'hFFFF_FFFD + 32'(low), value));
    end
    $display("counters: two events in one cycle checked");
  endtask

  task automatic run_command(logic [31:0] ctrl_bits);
    wr(16'h004, ctrl_bits);
  endtask

  task automatic wait_status_clear(int bit_index, int limit);
    logic [31:0] status;
    logic err;
    for (int tries = 0; tries < limit; tries++) begin
      apb_read(16'h008, status, err);
      if (!status[bit_index]) return;
    end
    fail($sformatf("STATUS bit %0d stayed set", bit_index));
  endtask

  task automatic test_commands();
    logic [31:0] status;
    logic err;
    wr(16'h010, 32'h7F);
    wr(16'h014, 32'h5);

    // INIT, with the allocator done first and then the translation cache
    init_xlat_delay  = 12;
    init_alloc_delay = 3;
    run_command(32'h1);
    expect_read(16'h008, status_word(1, 0, 0, 0, 1, 0, 0, 0), "STATUS during INIT");
    run_command(32'h2);
    run_command(32'h4);
    wait_status_clear(0, 20);
    if (xlat_init_starts != 1 || alloc_init_starts != 1)
      fail("INIT did not start both units exactly once");
    if (restore_starts != 0 || xlat_flush_starts != 0) fail("command written during INIT ran");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after INIT");
    expect_read(16'h00C, 32'h20, "IRQ INIT_DONE");
    if (!irq) fail("interrupt not raised for INIT_DONE");
    if (tenant_en != 4'h5) fail("tenant enables not applied once READY");
    wr(16'h00C, 32'h20);
    wait_cycles(2);
    if (irq) fail("interrupt still raised after clearing INIT_DONE");

    // INIT with both done pulses in the same cycle
    init_xlat_delay  = 4;
    init_alloc_delay = 4;
    run_command(32'h1);
    wait_cycles(1);
    if (tenant_en != '0) fail("tenant enables stay on while INIT runs");
    wait_status_clear(0, 20);
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after second INIT");
    wr(16'h00C, 32'hFF);

    // FLUSH waits for the units to go idle
    migrate_idle <= 1'b0;
    alloc_idle   <= 1'b1;
    run_command(32'h2);
    expect_read(16'h008, status_word(0, 1, 0, 1, 1, 0, 0, 0), "STATUS during FLUSH");
    if (!job_pause) fail("jobs not paused by FLUSH");
    run_command(32'h10);
    run_command(32'h1);
    wait_cycles(40);
    if (xlat_flush_starts != 0) fail("flush started before the migration engine was idle");
    if (!job_pause) fail("RESUME during FLUSH released the jobs");
    if (xlat_init_starts != 2) fail("INIT written during FLUSH ran");
    migrate_idle <= 1'b1;
    wait_status_clear(1, 40);
    if (xlat_flush_starts != 1 || alloc_flush_starts != 1) fail("FLUSH steps not run once each");
    if (!idle_when_flush_started) fail("flush started while a unit was busy");
    expect_read(16'h008, status_word(0, 0, 0, 1, 1, 0, 0, 0), "STATUS after FLUSH");
    expect_read(16'h00C, 32'h10, "IRQ FLUSH_DONE");
    if (!job_pause) fail("jobs resumed without RESUME");
    run_command(32'h10);
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after RESUME");
    if (job_pause) fail("RESUME did not release the jobs");
    wr(16'h00C, 32'h10);

    // RESTORE that fails, then one that succeeds
    restore_fails = 1'b1;
    run_command(32'h4);
    expect_read(16'h008, status_word(0, 0, 1, 0, 1, 0, 0, 0), "STATUS during RESTORE");
    wait_status_clear(2, 20);
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 1), "STATUS after failed RESTORE");
    expect_read(16'h00C, 32'h40, "IRQ RESTORE_DONE");
    if (tenant_en != '0) fail("tenant enables on after a failed RESTORE");
    restore_fails = 1'b0;
    run_command(32'h4);
    wait_status_clear(2, 20);
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after RESTORE");
    if (tenant_en != 4'h5) fail("tenant enables off after RESTORE");
    wr(16'h00C, 32'h40);

    // EPOCH is reserved and starts nothing
    run_command(32'h8);
    apb_read(16'h008, status, err);
    if (status[2:0] != 3'b000) fail("EPOCH started a command");
    $display("commands: checked");
  endtask

  task automatic test_interrupts();
    wr(16'h010, 32'h0);
    @(posedge clk);
    meta_err <= 1'b1;
    @(posedge clk);
    meta_err <= 1'b0;
    wait_cycles(2);
    if (irq) fail("interrupt raised while disabled");
    expect_read(16'h00C, 32'h01, "IRQ META_ERR");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 1, 0, 0), "STATUS META_ERR");
    wr(16'h010, 32'h01);
    wait_cycles(2);
    if (!irq) fail("interrupt not raised once enabled");
    wr(16'h00C, 32'h01);
    wait_cycles(2);
    if (irq) fail("interrupt not cleared by W1C");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 1, 0, 0), "META_ERR stays sticky");
    mig_err <= 1'b1;
    @(posedge clk);
    mig_err <= 1'b0;
    wait_cycles(2);
    if (irq) fail("MIG_ERR raised the interrupt while only META_ERR is enabled");
    wr(16'h010, 32'h02);
    wait_cycles(2);
    if (!irq) fail("MIG_ERR interrupt missing");
    expect_read(16'h00C, 32'h02, "IRQ MIG_ERR");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 1, 1, 0), "STATUS MIG_ERR");

    // an event in the cycle of its W1C wins
    fork
      wr(16'h00C, 32'h02);
      begin
        @(posedge clk);
        mig_err <= 1'b1;
        @(posedge clk);
        mig_err <= 1'b0;
      end
    join
    expect_read(16'h00C, 32'h02, "MIG_ERR set in the clearing cycle");
    $display("interrupts: checked");
  endtask


  // Watermark registers, the live conditions, the edge-set interrupt bits and the latched
  // high words of USAGE and CHUNK_BYTES
  task automatic test_watermarks();
    wr(16'h03C, 32'hDEAD_BEEF);
    wr(16'h040, 32'hFFFF_FFF5);
    expect_read(16'h03C, 32'hDEAD_BEEF, "FREE_WMARK_LO");
    expect_read(16'h040, 32'h5, "FREE_WMARK_HI");
    if (free_wmark != 36'h5_DEAD_BEEF) fail("free watermark output does not follow FREE_WMARK");
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      wr(treg(tenant, 16'h2C), 32'h1000_0000 * 32'(tenant + 1) + 32'h123);
      wr(treg(tenant, 16'h30), 32'hFFFF_FFF0 | 32'(tenant + 8));
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      expect_read(treg(tenant, 16'h2C), 32'h1000_0000 * 32'(tenant + 1) + 32'h123,
                  "USAGE_WMARK_LO");
      expect_read(treg(tenant, 16'h30), 32'(tenant + 8), "USAGE_WMARK_HI");
      if (usage_wmark[tenant] != {4'(tenant + 8), 32'h1000_0000 * 32'(tenant + 1) + 32'h123})
        fail($sformatf("usage watermark output of tenant %0d", tenant));
    end

    // A low-word read latches the high word, so a carry between the two reads is not seen
    usage[2] <= 36'h1_FFFF_FFF0;
    chunk_bytes[2] <= 36'h3_FFFF_FFFC;
    @(posedge clk);
    expect_read(treg(2, 16'h1C), 32'hFFFF_FFF0, "USAGE_LO before the carry");
    usage[2] <= 36'h2_0000_0010;
    @(posedge clk);
    expect_read(treg(2, 16'h20), 32'h1, "USAGE_HI latched by the low-word read");
    expect_read(treg(2, 16'h24), 32'hFFFF_FFFC, "CHUNK_BYTES_LO before the carry");
    chunk_bytes[2] <= 36'h4_0000_0000;
    @(posedge clk);
    expect_read(treg(2, 16'h28), 32'h3, "CHUNK_BYTES_HI latched by the low-word read");
    expect_read(treg(2, 16'h1C), 32'h0000_0010, "USAGE_LO after the carry");
    expect_read(treg(2, 16'h20), 32'h2, "USAGE_HI after the carry");

    // Conditions, status and interrupt
    wr(16'h00C, 32'h7F);
    wr(16'h010, 32'h0C);
    wait_cycles(2);
    if (irq) fail("watermark interrupt raised with no condition");
    low_space <= 1'b1;
    wait_cycles(3);
    expect_read(16'h044, 32'h1, "WMARK_STATUS LOW_SPACE");
    expect_read(16'h00C, 32'h04, "IRQ LOW_SPACE");
    if (!irq) fail("LOW_SPACE interrupt missing");
    wr(16'h00C, 32'h04);
    wait_cycles(3);
    expect_read(16'h00C, 32'h0, "LOW_SPACE stays clear while the condition lasts");
    if (irq) fail("LOW_SPACE interrupt not cleared while the condition lasts");
    low_space <= 1'b0;
    wait_cycles(2);
    expect_read(16'h044, 32'h0, "WMARK_STATUS after the condition ends");
    low_space <= 1'b1;
    wait_cycles(2);
    expect_read(16'h00C, 32'h04, "LOW_SPACE set again by a new start");
    wr(16'h00C, 32'h04);
    usage_over <= 4'b0010;
    wait_cycles(3);
    expect_read(16'h044, 32'h21, "WMARK_STATUS with tenant 1 over");
    expect_read(16'h00C, 32'h08, "IRQ USAGE_WMARK");
    wr(16'h00C, 32'h08);
    usage_over <= 4'b1010;
    wait_cycles(3);
    expect_read(16'h00C, 32'h08, "USAGE_WMARK set when a second tenant passes its watermark");
    expect_read(16'h044, 32'hA1, "WMARK_STATUS with tenants 1 and 3 over");
    wr(16'h00C, 32'h08);
    wait_cycles(2);
    expect_read(16'h00C, 32'h0, "USAGE_WMARK clear while both stay over");
    wr(16'h010, 32'h00);
    low_space  <= 1'b0;
    usage_over <= '0;
    wait_cycles(2);
    wr(16'h00C, 32'h7F);
    wr(16'h03C, 32'h0);
    wr(16'h040, 32'h0);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      wr(treg(tenant, 16'h2C), 32'h0);
      wr(treg(tenant, 16'h30), 32'h0);
    end
    $display("watermarks: checked");
  endtask

  // Epoch timer register, the command pulse, the scanner's status and the epoch counters
  int epoch_cmds = 0;
  int bits_unknown_pulses = 0;
  bit epoch_cmd_prev = 1'b0;

  always @(posedge clk) begin
    epoch_cmd_prev <= epoch_cmd;
    if (rst_n && epoch_cmd) begin
      epoch_cmds++;
      if (epoch_cmd_prev) fail("epoch command longer than one cycle");
    end
    if (rst_n && bits_unknown) bits_unknown_pulses++;
    if (rst_n && bits_unknown != (alloc_init_start || alloc_restore_start))
      fail("bits-unknown pulse does not follow the INIT and RESTORE starts");
  end

  task automatic test_epochs();
    logic [31:0] value;
    int started;
    int skipped;
    int inits;

    // EPOCH_CYCLES and the token registers drive their outputs
    value = $urandom();
    wr(16'h038, value);
    expect_read(16'h038, value, "EPOCH_CYCLES");
    if (epoch_cycles != value) fail("o_epoch_cycles");
    wr(16'h038, 32'h0);
    @(negedge clk);
    if (epoch_cycles != '0) fail("o_epoch_cycles after 0");

    // CTRL.EPOCH pulses the command the cycle after the access phase, alone or with INIT
    epoch_cmds = 0;
    wr(16'h004, 32'h8);
    wait_cycles(2);
    if (epoch_cmds != 1) fail($sformatf("%0d epoch commands after one write", epoch_cmds));
    wr(16'h004, 32'h0);
    wr(16'h004, 32'h10);
    wait_cycles(2);
    if (epoch_cmds != 1) fail("epoch command without its bit");
    inits = bits_unknown_pulses;
    init_xlat_delay  = 40;
    init_alloc_delay = 40;
    wr(16'h004, 32'h9);
    wr(16'h004, 32'h8);
    wr(16'h004, 32'h4);
    wait_status_clear(0, 60);
    if (epoch_cmds != 3) fail($sformatf("%0d epoch commands, expected 3 with INIT running",
                                        epoch_cmds));
    if (bits_unknown_pulses != inits + 1) fail("INIT did not mark the access bits unknown");
    restore_fails = 1'b0;
    restore_delay = 7;
    wr(16'h004, 32'h4);
    wait_status_clear(2, 30);
    if (bits_unknown_pulses != inits + 2)
      fail($sformatf("RESTORE did not mark the access bits unknown (%0d, %0d, %0d)",
                     bits_unknown_pulses, inits, restore_starts));

    // Scanner status and tokens left
    scan_busy <= 1'b1;
    @(posedge clk);
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 1, 1, 0), "STATUS with SCAN_BUSY");
    scan_busy <= 1'b0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) tokens_left[tenant] <= 16'($urandom);
    @(posedge clk);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++)
      expect_read(treg(tenant, 16'h38), 32'(tokens_left[tenant]), "TOKENS_LEFT");

    // Epoch counters count every pulse, also back to back
    started = 0;
    skipped = 0;
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      epoch_started = ($urandom % 3) == 0;
      epoch_skipped = !epoch_started && ($urandom % 4) == 0;
      if (i > 280) epoch_started = 1'b1;
      started += int'(epoch_started);
      skipped += int'(epoch_skipped);
    end
    @(negedge clk);
    epoch_started = 1'b0;
    epoch_skipped = 1'b0;
    expect_read(16'h048, 32'(started), "EPOCH_COUNT");
    expect_read(16'h04C, 32'(skipped), "EPOCH_SKIPPED");
    wr(16'h048, 32'h0);
    expect_read(16'h048, 32'(started), "EPOCH_COUNT after write");
    $display("epochs: checked");
  endtask

  task automatic test_reset_mid_command();
    init_xlat_delay  = 30;
    init_alloc_delay = 30;
    run_command(32'h1);
    wait_cycles(3);
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    // access in the first cycle after reset
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 0), "STATUS right after reset");
    expect_read(16'h034, 32'd1024, "BG_SHARE right after reset");
    expect_read(16'h048, 32'h0, "EPOCH_COUNT right after reset");
    expect_read(treg(1, 16'h34), 32'd16, "DEMOTE_TOKENS right after reset");
    wait_cycles(40);
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 0),
                "late done pulses after reset are ignored");
    $display("reset in mid-command: checked");
  endtask

  // Page release: the range registers, the command pulse and its refusal, the status bits, the
  // interrupt, and INIT and RESTORE held off while a release runs. The walk itself is in
  // imc_migrate, so its outputs are driven here.
  int release_cmds = 0;
  int release_refusals = 0;

  always @(posedge clk) begin
    if (rst_n && release_cmd) begin
      release_cmds++;
      if (release_refuse) release_refusals++;
    end
  end

  task automatic test_release();
    logic [31:0] status;
    logic err;
    int starts;

    wr(16'h050, 32'hFFFF_FFFE);
    wr(16'h054, 32'hFFAB_CDEF);
    wr(16'h058, 32'h0123_4567);
    expect_read(16'h050, 32'h2, "RELEASE_TENANT");
    expect_read(16'h054, 32'hAB_CDEF, "RELEASE_FIRST");
    expect_read(16'h058, 32'h23_4567, "RELEASE_LIMIT");
    if (release_tenant != 2'd2 || release_first != 24'hAB_CDEF || release_limit != 24'h23_4567)
      fail("release outputs do not follow the registers");
    release_next <= 24'h12_3456;
    wr(16'h05C, 32'hFFFF_FFFF);
    expect_read(16'h05C, 32'h12_3456, "RELEASE_NEXT shows its input and ignores writes");
    if (release_cmds != 0) fail("release command without a CTRL write");

    // one pulse per CTRL write, refused with INIT or RESTORE in the same write
    run_command(32'h20);
    wait_cycles(1);
    if (release_cmds != 1 || release_refusals != 0) fail("RELEASE did not give one clean pulse");
    run_command(32'h21);
    wait_cycles(1);
    if (release_cmds != 2 || release_refusals != 1) fail("RELEASE with INIT not refused");
    wait_status_clear(0, 40);
    run_command(32'h24);
    wait_cycles(1);
    if (release_cmds != 3 || release_refusals != 2) fail("RELEASE with RESTORE not refused");
    wait_status_clear(2, 20);
    run_command(32'h1E);
    wait_cycles(1);
    if (release_cmds != 3) fail("release pulse without its bit");
    wait_status_clear(2, 20);
    run_command(32'h10);

    // status bits and the interrupt
    release_busy <= 1'b1;
    @(posedge clk);
    apb_read(16'h008, status, err);
    if (status[12:10] != 3'b001) fail("STATUS RELEASE_BUSY");
    starts = xlat_init_starts + restore_starts;
    run_command(32'h1);
    run_command(32'h4);
    wait_cycles(20);
    if (xlat_init_starts + restore_starts != starts) fail("INIT or RESTORE ran during a release");
    wr(16'h00C, 32'hFF);
    wr(16'h010, 32'h80);
    release_busy <= 1'b0;
    release_done <= 1'b1;
    release_err  <= 1'b1;
    release_irq  <= 1'b1;
    @(posedge clk);
    release_irq <= 1'b0;
    wait_cycles(2);
    apb_read(16'h008, status, err);
    if (status[12:10] != 3'b110) fail("STATUS RELEASE_DONE and RELEASE_ERR");
    expect_read(16'h00C, 32'h80, "IRQ RELEASE_DONE");
    if (!irq) fail("RELEASE_DONE interrupt missing");
    wr(16'h00C, 32'h80);
    wait_cycles(2);
    if (irq) fail("RELEASE_DONE interrupt not cleared by W1C");
    release_done <= 1'b0;
    release_err  <= 1'b0;
    $display("release: checked");
  endtask

  // ALLOC_FENCED and its interrupt, then INIT and RESTORE held until the jobs are paused and the
  // migration engine and the allocator are idle
  // INIT starts the translation cache only after the allocator, and not at all when the
  // allocator reports done with its fence up
  task automatic test_init_order();
    int xlat_before;
    int alloc_before;
    wr(16'h00C, 32'h1FF);
    init_xlat_delay  = 3;
    init_alloc_delay = 10;
    xlat_before  = xlat_init_starts;
    alloc_before = alloc_init_starts;
    run_command(32'h1);
    while (alloc_init_starts == alloc_before) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      if (xlat_init_starts != xlat_before) fail("translation cache init started before the allocator's done");
    end
    wait_status_clear(0, 20);
    if (xlat_init_starts != xlat_before + 1) fail("INIT did not start the translation cache once");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after an ordered INIT");

    // The allocator's close failed: READY stays clear and the mapping table is left alone
    xlat_before  = xlat_init_starts;
    alloc_before = alloc_init_starts;
    run_command(32'h1);
    while (alloc_init_starts == alloc_before) @(posedge clk);
    alloc_fenced <= 1'b1;
    wait_status_clear(0, 20);
    repeat (init_xlat_delay + 4) @(posedge clk);
    if (xlat_init_starts != xlat_before) fail("INIT started the translation cache after a failed close");
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 0, 0, 0), "STATUS after INIT with a failed close");
    expect_read(16'h00C, 32'h120, "IRQ INIT_DONE and ALLOC_FENCE after a failed close");
    if (tenant_en != '0) fail("tenant enabled after INIT with a failed close");

    // The next INIT with the fence cleared by the allocator succeeds
    alloc_before = alloc_init_starts;
    run_command(32'h1);
    while (alloc_init_starts == alloc_before) @(posedge clk);
    alloc_fenced <= 1'b0;
    wait_status_clear(0, 20);
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 0, 0, 0), "STATUS after INIT that follows a failed one");
    wr(16'h00C, 32'h1FF);
    $display("init order: checked");
  endtask

  task automatic test_fence_and_quiesce();
    logic [31:0] status;
    logic [31:0] value;
    logic err;
    int starts;
    int refusals;

    wr(16'h010, 32'h100);
    wr(16'h00C, 32'h1FF);

    // The interrupt bit is set once, in the cycle after the status bit rises
    @(posedge clk);
    alloc_fenced <= 1'b1;
    @(posedge clk);
    if (dut.irq_status_r[8]) fail("IRQ ALLOC_FENCE set with the status bit, not a cycle later");
    @(posedge clk);
    if (!dut.irq_status_r[8]) fail("IRQ ALLOC_FENCE not set in the cycle after ALLOC_FENCED");
    apb_read(16'h008, status, err);
    if (!status[13]) fail("STATUS ALLOC_FENCED clear while fenced");
    expect_read(16'h00C, 32'h100, "IRQ ALLOC_FENCE");
    wait_cycles(2);
    if (!irq) fail("ALLOC_FENCE interrupt missing");
    wr(16'h00C, 32'h100);
    wait_cycles(10);
    expect_read(16'h00C, 32'h0, "IRQ ALLOC_FENCE not set again while the fence holds");
    if (irq) fail("ALLOC_FENCE interrupt not cleared by W1C");
    alloc_fenced <= 1'b0;
    wait_cycles(2);
    apb_read(16'h008, status, err);
    if (status[13]) fail("STATUS ALLOC_FENCED set with the fence down");
    alloc_fenced <= 1'b1;
    wait_cycles(3);
    expect_read(16'h00C, 32'h100, "IRQ ALLOC_FENCE on a second fence");
    alloc_fenced <= 1'b0;
    wr(16'h00C, 32'h1FF);
    wr(16'h010, 32'h0);

    // INIT waits for the migration engine, then for the allocator
    init_xlat_delay  = 5;
    init_alloc_delay = 9;
    starts = xlat_init_starts;
    migrate_idle <= 1'b0;
    alloc_idle   <= 1'b0;
    run_command(32'h1);
    expect_read(16'h008, status_word(1, 0, 0, 0, 1, 1, 1, 0), "STATUS while INIT waits");
    if (!job_pause) fail("INIT did not pause the jobs");
    wait_cycles(30);
    migrate_idle <= 1'b1;
    wait_cycles(30);
    if (xlat_init_starts != starts) fail("INIT started with the allocator busy");
    refusals = release_refusals;
    run_command(32'h20);
    wait_cycles(1);
    if (release_refusals != refusals + 1) fail("RELEASE taken while INIT waits");
    alloc_idle <= 1'b1;
    wait_status_clear(0, 30);
    if (xlat_init_starts != starts + 1) fail("INIT did not start once the units were idle");
    expect_read(16'h008, status_word(0, 0, 0, 1, 0, 1, 1, 0), "STATUS after a held INIT");
    if (job_pause) fail("INIT left the jobs paused");

    // RESTORE the same way, and it fails
    starts = restore_starts;
    restore_fails = 1'b1;
    alloc_idle <= 1'b0;
    run_command(32'h4);
    expect_read(16'h008, status_word(0, 0, 1, 0, 1, 1, 1, 0), "STATUS while RESTORE waits");
    wait_cycles(30);
    if (restore_starts != starts) fail("RESTORE started with the allocator busy");
    refusals = release_refusals;
    run_command(32'h20);
    wait_cycles(1);
    if (release_refusals != refusals + 1) fail("RELEASE taken while RESTORE waits");
    alloc_idle <= 1'b1;
    wait_status_clear(2, 30);
    if (restore_starts != starts + 1) fail("RESTORE did not start once the units were idle");
    expect_read(16'h008, status_word(0, 0, 0, 0, 0, 1, 1, 1), "STATUS after a failed RESTORE");
    restore_fails = 1'b0;

    // A pause from FLUSH outlasts INIT
    run_command(32'h2);
    wait_status_clear(1, 30);
    run_command(32'h1);
    wait_status_clear(0, 30);
    expect_read(16'h008, status_word(0, 0, 0, 1, 1, 1, 1, 0), "STATUS after INIT behind FLUSH");
    run_command(32'h10);
    apb_read(16'h008, value, err);
    if (value[4]) fail("RESUME after INIT did not release the jobs");
    wr(16'h00C, 32'h1FF);
    release_cmds = 0;
    release_refusals = 0;
    $display("fence and command quiesce: checked");
  endtask

  // The port holds PREADY low in reset. An access whose setup phase fell in reset ends in the
  // first cycle after it with PSLVERR and no effect, and one set up in that cycle completes.
  task automatic test_apb_in_reset();
    logic [APB_DATA_W-1:0] value;
    logic err;

    // Write of IRQ_ENABLE held across reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h010;
    pwdata = 32'h3F;
    @(posedge clk);
    if (pready) fail("PREADY high in reset in a setup phase");
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (pready) fail("PREADY high in reset in an access phase");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!pready) fail("write held across reset not completed in the first cycle after it");
    if (!pslverr) fail("write held across reset completed without PSLVERR");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_read(16'h010, 32'h0, "IRQ_ENABLE after a write held across reset");

    // Read of ID whose setup phase is the last cycle of reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h000;
    @(posedge clk);
    if (pready) fail("PREADY high in reset in a read's setup phase");
    @(negedge clk);
    rst_n = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || !pslverr) fail("read set up in reset did not end with PSLVERR");
    psel <= 1'b0;
    penable <= 1'b0;

    // A write set up in the first cycle after reset takes effect
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h010;
    pwdata = 32'h15;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (!pready || pslverr) fail("write set up in the first cycle after reset refused");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_read(16'h010, 32'h15, "IRQ_ENABLE written in the first cycle after reset");
    apb_read(16'h000, value, err);
    if (err || value != 32'h494D_4301) fail("ID after reset");
    $display("APB in reset: checked");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    migrate_idle = 1'b1;
    alloc_idle = 1'b1;
    block_idle = 1'($urandom);
    meta_err = 1'b0;
    mig_err = 1'b0;
    alloc_fenced = 1'b0;
    free_bytes = '0;
    usage = '0;
    chunk_bytes = '0;
    low_space = 1'b0;
    usage_over = '0;
    cnt_inc = '0;
    cnt_inc_second = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_read_write();
    test_counters();
    test_counter_two_events();
    test_commands();
    test_init_order();
    test_interrupts();
    test_fence_and_quiesce();
    test_watermarks();
    test_epochs();
    test_reset_mid_command();
    test_release();
    test_apb_in_reset();

    if (errors != 0) $fatal(1, "FAIL: tb_regs, %0d errors", errors);
    $display("PASS: tb_regs");
    $finish;
  end

endmodule
