// Self-test of the testbench: the host master against an in-order memory and the DRAM model
module tb_selftest;
  import imc_pkg::*;
  import tb_pkg::*;
  import tb_env_pkg::*;

  tb_ctl_if ctl ();
  tb_host_if host[NUM_TENANTS] (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );
  tb_mem_if mem (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );
  tb_apb_if apb (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );

  // Port 1 drives the DRAM model directly, as tenant 1 tenant data
  assign mem.awvalid = host[1].awvalid;
  assign host[1].awready = mem.awready;
  assign mem.awid = host[1].awid[MEM_ID_W-1:0];
  assign mem.awaddr = host[1].awaddr[DRAM_ADDR_W-1:0];
  assign mem.awlen = host[1].awlen;
  assign mem.awsize = host[1].awsize;
  assign mem.awburst = host[1].awburst;
  assign mem.awuser = {CLASS_DATA, 1'b0, 2'd1};
  assign mem.wvalid = host[1].wvalid;
  assign host[1].wready = mem.wready;
  assign mem.wdata = host[1].wdata;
  assign mem.wstrb = host[1].wstrb;
  assign mem.wlast = host[1].wlast;
  assign host[1].bvalid = mem.bvalid;
  assign mem.bready = host[1].bready;
  assign host[1].bid = HOST_ID_W'(mem.bid);
  assign host[1].bresp = mem.bresp;
  assign mem.arvalid = host[1].arvalid;
  assign host[1].arready = mem.arready;
  assign mem.arid = host[1].arid[MEM_ID_W-1:0];
  assign mem.araddr = host[1].araddr[DRAM_ADDR_W-1:0];
  assign mem.arlen = host[1].arlen;
  assign mem.arsize = host[1].arsize;
  assign mem.arburst = host[1].arburst;
  assign mem.aruser = {CLASS_DATA, 1'b0, 2'd1};
  assign host[1].rvalid = mem.rvalid;
  assign mem.rready = host[1].rready;
  assign host[1].rid = HOST_ID_W'(mem.rid);
  assign host[1].rdata = mem.rdata;
  assign host[1].rresp = mem.rresp;
  assign host[1].rlast = mem.rlast;

  // Ports 2 and 3 stay idle
  for (genvar p = 2; p < NUM_TENANTS; p++) begin : g_idle
    assign host[p].awready = 1'b0;
    assign host[p].wready = 1'b0;
    assign host[p].arready = 1'b0;
    assign host[p].bvalid = 1'b0;
    assign host[p].rvalid = 1'b0;
    assign host[p].bid = '0;
    assign host[p].bresp = '0;
    assign host[p].rid = '0;
    assign host[p].rdata = '0;
    assign host[p].rresp = '0;
    assign host[p].rlast = 1'b0;
  end

  assign ctl.irq = 1'b0;

  // Register port that is always ready and idle
  assign apb.pready = 1'b1;
  assign apb.pslverr = 1'b0;
  assign apb.prdata = 32'(1) << ST_READY;

  // In-order memory on port 0, with its own burst arithmetic
  byte unsigned loop_mem[longint];
  int corrupt_beat = -1;
  int beats_served;

  task automatic loop_beat(bit write, longint unsigned addr, int size,
                           output bit [DATA_W-1:0] rdata, input bit [DATA_W-1:0] wdata,
                           input bit [STRB_W-1:0] wstrb);
    longint unsigned stop = (addr | ((64'd1 << size) - 1));
    rdata = '0;
    for (longint unsigned a = addr; a <= stop; a++) begin
      int lane = int'(a % 64);
      if (write && wstrb[lane]) loop_mem[a] = wdata[8*lane+:8];
      if (!write) rdata[8*lane+:8] = loop_mem.exists(a) ? loop_mem[a] : 8'h00;
    end
  endtask

  initial begin
    bit [HOST_ID_W-1:0] id;
    longint unsigned addr;
    longint unsigned lower;
    longint unsigned wrap_bytes;
    int len;
    int size;
    int burst;
    bit write;
    bit [DATA_W-1:0] rdata;
    host[0].awready = 1'b0;
    host[0].wready  = 1'b0;
    host[0].arready = 1'b0;
    host[0].bvalid  = 1'b0;
    host[0].rvalid  = 1'b0;
    forever begin
      @(negedge ctl.clk);
      host[0].awready = 1'b0;
      host[0].arready = 1'b0;
      if (!ctl.rst_n || !(host[0].awvalid || host[0].arvalid)) continue;
      write = host[0].awvalid;
      if (write) host[0].awready = 1'b1;
      else host[0].arready = 1'b1;
      @(posedge ctl.clk);
      id = write ? host[0].awid : host[0].arid;
      addr = write ? host[0].awaddr : host[0].araddr;
      len = write ? host[0].awlen : host[0].arlen;
      size = write ? host[0].awsize : host[0].arsize;
      burst = write ? host[0].awburst : host[0].arburst;
      @(negedge ctl.clk);
      host[0].awready = 1'b0;
      host[0].arready = 1'b0;
      wrap_bytes = (64'd1 << size) * (len + 1);
      lower = addr - (addr % wrap_bytes);
      for (int k = 0; k <= len; k++) begin
        if (write) begin
          host[0].wready = 1'b1;
          do @(posedge ctl.clk); while (!host[0].wvalid);
          if (burst != BURST_FIXED)
            loop_beat(1'b1, addr, size, rdata, host[0].wdata, host[0].wstrb);
          @(negedge ctl.clk);
          host[0].wready = 1'b0;
        end else begin
          loop_beat(1'b0, addr, size, rdata, '0, '0);
          if (beats_served++ == corrupt_beat) rdata[0] = !rdata[0];
          host[0].rvalid = 1'b1;
          host[0].rid = id;
          host[0].rdata = rdata;
          host[0].rresp = burst == BURST_FIXED ? RESP_SLVERR : RESP_OKAY;
          host[0].rlast = k == len;
          do @(posedge ctl.clk); while (!host[0].rready);
          @(negedge ctl.clk);
          host[0].rvalid = 1'b0;
        end
        if (burst == BURST_INCR) addr = (addr & ~((64'd1 << size) - 1)) + (64'd1 << size);
        if (burst == BURST_WRAP) begin
          addr = (addr & ~((64'd1 << size) - 1)) + (64'd1 << size);
          if (addr >= lower + wrap_bytes) addr = lower;
        end
      end
      if (write) begin
        host[0].bvalid = 1'b1;
        host[0].bid = id;
        host[0].bresp = burst == BURST_FIXED ? RESP_SLVERR : RESP_OKAY;
        do @(posedge ctl.clk); while (!host[0].bready);
        @(negedge ctl.clk);
        host[0].bvalid = 1'b0;
      end
    end
  end

  initial begin
    ctl.clk   = 1'b0;
    ctl.rst_n = 1'b0;
    forever #5 ctl.clk = ~ctl.clk;
  end

  always @(posedge ctl.clk) tb_cycle <= tb_cycle + 1;

  tb_env env;
  longint unsigned seed = 1;
  string test = "loop";
  string out_dir = "build/dv/selftest";

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("corrupt=%d", corrupt_beat));
    mem.check_ready_high = 1'b0;
    env = new(ctl, host[0], host[1], host[2], host[3], mem, apb, seed);
    env.test_name = test;
    env.out_dir = out_dir;
    env.start();
    env.cycles(10);
    env.set_reset(1'b0);
    env.setup(64);
    foreach (env.master[p]) begin
      env.master[p].rready_percent = 70;
      env.master[p].bready_percent = 70;
      env.master[p].w_gap_percent  = 20;
      env.master[p].addr_gap_max   = 2;
    end
    case (test)
      "loop": begin
        env.narrow_percent = 50;
        env.wrap_percent = 30;
        env.unaligned_percent = 30;
        env.partial_percent = 40;
        for (int i = 0; i < 1500; i++) begin
          automatic
          axi_txn
          t = env.random_txn(
              0, env.rng.percent(50), env.page_of(0, env.rng.range(0, 3)), 32
          );
          if (env.rng.percent(3)) t.burst = BURST_FIXED;
          env.issue(t);
        end
      end
      "dram": begin
        env.dram.extra_latency = 100;
        env.dram.ar_ready_percent = 60;
        env.dram.aw_ready_percent = 20;
        env.dram.w_ready_percent = 90;
        env.master[1].w_ahead = 1'b1;
        env.narrow_percent = 0;
        env.wrap_percent = 0;
        env.unaligned_percent = 0;
        env.partial_percent = 30;
        for (int round = 0; round < 4; round++) begin
          for (int i = 0; i < 100; i++)
          env.issue(env.random_txn(1, 1'b1, env.page_of(1, 16 * round + i % 16), 2));
          env.wait_idle();
          for (int i = 0; i < 100; i++)
          env.issue(env.random_txn(1, 1'b0, env.page_of(1, env.rng.range(0, 16 * round + 15)), 16));
          env.wait_idle();
        end
        $display(
            "selftest: DRAM model served %0d reads and %0d writes, %0d reads at most in flight",
            env.dram.read_bursts, env.dram.write_bursts, env.dram.max_reads_in_flight);
      end
      "bounds": begin
        automatic int wrong = tb_bounds_pkg::check_examples();
        if (wrong != 0)
          tb_error($sformatf("bounds: %0d figures differ from the specification's", wrong));
        else $display("selftest: the bounds give the specification's figures");
      end
      default: tb_error($sformatf("unknown self-test %s", test));
    endcase
    env.wait_idle();
    env.finish();
  end

endmodule
