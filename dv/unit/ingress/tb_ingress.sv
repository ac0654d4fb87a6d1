// Unit testbench of the host ingress
module tb_ingress;
  import imc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int PAGES_PER_TENANT = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint test_start = 0;
  int errors = 0;
  string test_name = "none";

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle - test_start > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s ran past %0d cycles", test_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors < 40) begin
      $error("[%0d] %s: %s", cycle, test_name, msg);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // DUT
  logic [NUM_TENANTS-1:0] s_awvalid = '0;
  logic [NUM_TENANTS-1:0] s_awready;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] s_awid = '0;
  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] s_awaddr = '0;
  logic [NUM_TENANTS-1:0][7:0] s_awlen = '0;
  logic [NUM_TENANTS-1:0][2:0] s_awsize = '0;
  logic [NUM_TENANTS-1:0][1:0] s_awburst = '0;
  logic [NUM_TENANTS-1:0] s_awlock = '0;
  logic [NUM_TENANTS-1:0] s_wvalid = '0;
  logic [NUM_TENANTS-1:0] s_wready;
  logic [NUM_TENANTS-1:0][DATA_W-1:0] s_wdata = '0;
  logic [NUM_TENANTS-1:0][STRB_W-1:0] s_wstrb = '0;
  logic [NUM_TENANTS-1:0] s_wlast = '0;
  logic [NUM_TENANTS-1:0] s_bvalid;
  logic [NUM_TENANTS-1:0] s_bready = '0;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] s_bid;
  logic [NUM_TENANTS-1:0][1:0] s_bresp;
  logic [NUM_TENANTS-1:0] s_arvalid = '0;
  logic [NUM_TENANTS-1:0] s_arready;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] s_arid = '0;
  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] s_araddr = '0;
  logic [NUM_TENANTS-1:0][7:0] s_arlen = '0;
  logic [NUM_TENANTS-1:0][2:0] s_arsize = '0;
  logic [NUM_TENANTS-1:0][1:0] s_arburst = '0;
  logic [NUM_TENANTS-1:0] s_arlock = '0;
  logic [NUM_TENANTS-1:0] s_rvalid;
  logic [NUM_TENANTS-1:0] s_rready = '0;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] s_rid;
  logic [NUM_TENANTS-1:0][DATA_W-1:0] s_rdata;
  logic [NUM_TENANTS-1:0][1:0] s_rresp;
  logic [NUM_TENANTS-1:0] s_rlast;

  logic [NUM_TENANTS-1:0] tenant_en = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_base = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_limit = '0;
  logic [NUM_TENANTS-1:0][5:0] shared_cap = '0;

  logic disp_valid;
  logic disp_ready = 1'b0;
  logic disp_take;
  host_req_t disp;
  logic [NUM_TENANTS-1:0] host_room = '1;
  logic hot_done_valid = 1'b0;
  req_done_t hot_done = '0;
  logic job_done_valid = 1'b0;
  logic job_done_ready;
  req_done_t job_done = '0;
  logic park_valid;
  logic park_ready = 1'b0;
  park_req_t park;
  logic hold_req_valid = 1'b0;
  logic hold_req_ready;
  hold_req_t hold_req = '0;
  logic [NUM_JOBS-1:0] hold_granted;
  logic [NUM_JOBS-1:0] hold_waiting;
  logic [NUM_JOBS-1:0] hold_release = '0;
  logic [1:0] wbuf_rd_valid;
  logic [1:0] wbuf_rd_ready;
  logic [1:0][TENANT_W-1:0] wbuf_rd_tenant;
  logic [1:0][BUF_W-1:0] wbuf_rd_idx;
  logic [1:0] wbuf_rsp_valid;
  logic [1:0][DATA_W-1:0] wbuf_rsp_data;
  logic [1:0][STRB_W-1:0] wbuf_rsp_mask;
  logic [1:0] rbuf_wr_valid;
  logic [1:0] rbuf_wr_ready;
  logic [1:0][TENANT_W-1:0] rbuf_wr_tenant;
  logic [1:0][BUF_W-1:0] rbuf_wr_idx;
  logic [1:0][DATA_W-1:0] rbuf_wr_data;

  // Buffer ports, 0 driven by the hot-path model and 1 by the migration model
  logic hot_wbuf_valid = 1'b0;
  logic [TENANT_W-1:0] hot_wbuf_tenant = '0;
  logic [BUF_W-1:0] hot_wbuf_idx = '0;
  logic hot_rbuf_valid = 1'b0;
  logic [TENANT_W-1:0] hot_rbuf_tenant = '0;
  logic [BUF_W-1:0] hot_rbuf_idx = '0;
  logic [DATA_W-1:0] hot_rbuf_data = '0;
  logic mig_wbuf_valid = 1'b0;
  logic [TENANT_W-1:0] mig_wbuf_tenant = '0;
  logic [BUF_W-1:0] mig_wbuf_idx = '0;
  logic mig_rbuf_valid = 1'b0;
  logic [TENANT_W-1:0] mig_rbuf_tenant = '0;
  logic [BUF_W-1:0] mig_rbuf_idx = '0;
  logic [DATA_W-1:0] mig_rbuf_data = '0;
  logic [NUM_JOBS-1:0][HPN_W-1:0] hold_hpn = '0;

  assign wbuf_rd_valid  = {mig_wbuf_valid, hot_wbuf_valid};
  assign wbuf_rd_tenant = {mig_wbuf_tenant, hot_wbuf_tenant};
  assign wbuf_rd_idx    = {mig_wbuf_idx, hot_wbuf_idx};
  assign rbuf_wr_valid  = {mig_rbuf_valid, hot_rbuf_valid};
  assign rbuf_wr_tenant = {mig_rbuf_tenant, hot_rbuf_tenant};
  assign rbuf_wr_idx    = {mig_rbuf_idx, hot_rbuf_idx};
  assign rbuf_wr_data   = {mig_rbuf_data, hot_rbuf_data};
  logic mark_valid;
  logic [HPN_W-1:0] mark_hpn;
  logic idle;
  logic [NUM_TENANTS-1:0] cnt_host_rd;
  logic [NUM_TENANTS-1:0] cnt_host_wr;
  logic [NUM_TENANTS-1:0] cnt_err_partition;
  logic [NUM_TENANTS-1:0] cnt_err_disabled;
  logic [NUM_TENANTS-1:0] cnt_err_burst;

  imc_ingress dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_s_awvalid        (s_awvalid),
      .o_s_awready        (s_awready),
      .i_s_awid           (s_awid),
      .i_s_awaddr         (s_awaddr),
      .i_s_awlen          (s_awlen),
      .i_s_awsize         (s_awsize),
      .i_s_awburst        (s_awburst),
      .i_s_awlock         (s_awlock),
      .i_s_wvalid         (s_wvalid),
      .o_s_wready         (s_wready),
      .i_s_wdata          (s_wdata),
      .i_s_wstrb          (s_wstrb),
      .i_s_wlast          (s_wlast),
      .o_s_bvalid         (s_bvalid),
      .i_s_bready         (s_bready),
      .o_s_bid            (s_bid),
      .o_s_bresp          (s_bresp),
      .i_s_arvalid        (s_arvalid),
      .o_s_arready        (s_arready),
      .i_s_arid           (s_arid),
      .i_s_araddr         (s_araddr),
      .i_s_arlen          (s_arlen),
      .i_s_arsize         (s_arsize),
      .i_s_arburst        (s_arburst),
      .i_s_arlock         (s_arlock),
      .o_s_rvalid         (s_rvalid),
      .i_s_rready         (s_rready),
      .o_s_rid            (s_rid),
      .o_s_rdata          (s_rdata),
      .o_s_rresp          (s_rresp),
      .o_s_rlast          (s_rlast),
      .i_tenant_en        (tenant_en),
      .i_part_base        (part_base),
      .i_part_limit       (part_limit),
      .i_shared_trk_cap   (shared_cap),
      .o_disp_valid       (disp_valid),
      .i_disp_ready       (disp_take),
      .o_disp             (disp),
      .i_host_room        (host_room),
      .i_hot_done_valid   (hot_done_valid),
      .i_hot_done         (hot_done),
      .i_job_done_valid   (job_done_valid),
      .o_job_done_ready   (job_done_ready),
      .i_job_done         (job_done),
      .o_park_valid       (park_valid),
      .i_park_ready       (park_ready),
      .o_park             (park),
      .i_hold_req_valid   (hold_req_valid),
      .o_hold_req_ready   (hold_req_ready),
      .i_hold_req         (hold_req),
      .o_hold_granted     (hold_granted),
      .o_hold_waiting     (hold_waiting),
      .i_hold_release     (hold_release),
      .i_wbuf_rd_valid    (wbuf_rd_valid),
      .o_wbuf_rd_ready    (wbuf_rd_ready),
      .i_wbuf_rd_tenant   (wbuf_rd_tenant),
      .i_wbuf_rd_idx      (wbuf_rd_idx),
      .o_wbuf_rsp_valid   (wbuf_rsp_valid),
      .o_wbuf_rsp_data    (wbuf_rsp_data),
      .o_wbuf_rsp_mask    (wbuf_rsp_mask),
      .i_rbuf_wr_valid    (rbuf_wr_valid),
      .o_rbuf_wr_ready    (rbuf_wr_ready),
      .i_rbuf_wr_tenant   (rbuf_wr_tenant),
      .i_rbuf_wr_idx      (rbuf_wr_idx),
      .i_rbuf_wr_data     (rbuf_wr_data),
      .o_mark_valid       (mark_valid),
      .o_mark_hpn         (mark_hpn),
      .o_idle             (idle),
      .o_cnt_host_rd      (cnt_host_rd),
      .o_cnt_host_wr      (cnt_host_wr),
      .o_cnt_err_partition(cnt_err_partition),
      .o_cnt_err_disabled (cnt_err_disabled),
      .o_cnt_err_burst    (cnt_err_burst)
  );

  // ------------------------------------------------------------------------------------------
  // Host commands and the reference image
  typedef struct {
    int port;
    bit write;
    int id;
    longint addr;
    int len;
    int size;
    int burst;
    bit expect_err;
    longint not_before;
    int seq;
    longint accepted_at;
    int tag;
  } cmd_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit last;
    longint not_before;
  } beat_t;

  typedef struct packed {
    int seq;
    logic [7:0] value;
  } byte_write_t;

  cmd_t aw_q[NUM_TENANTS][$];
  cmd_t ar_q[NUM_TENANTS][$];
  beat_t w_q[NUM_TENANTS][$];
  cmd_t w_owner[NUM_TENANTS][$];
  int w_beat[NUM_TENANTS];
  cmd_t order_q[NUM_TENANTS][2][256][$];
  cmd_t r_cur[NUM_TENANTS];
  bit r_busy[NUM_TENANTS];
  int r_beat[NUM_TENANTS];
  byte_write_t history[longint][$];
  int seq_next = 0;
  int outstanding = 0;
  int port_outstanding[NUM_TENANTS];
  int rready_pct = 80;
  int bready_pct = 80;
  int err_expected[NUM_TENANTS][3];
  int err_counted[NUM_TENANTS][3];
  int accepted_count[NUM_TENANTS];
  int tracked_count[NUM_TENANTS];
  longint last_w_beat_at[longint];
  longint first_r_at[int];
  longint b_at[int];
  int accepted_rd = 0;
  int accepted_wr = 0;
  int counted_rd = 0;
  int counted_wr = 0;
  int marks = 0;
  int served = 0;
  int stat_parks = 0;
  int stat_jobs = 0;
  int stat_replays = 0;
  int stat_holds = 0;
  int stat_beats = 0;
  time release_time = 0;
  time first_accept_time = 0;

  function automatic logic [7:0] init_byte(input int tenant, input longint addr);
    return 8'(addr * 13 + (addr >> 7) * 5 + tenant * 71 + 3);
  endfunction

  function automatic logic [DATA_W-1:0] init_line(input int tenant, input longint line_addr);
    logic [DATA_W-1:0] line;
    for (int b = 0; b < LINE_BYTES; b++) begin
      line[8*b+:8] = init_byte(tenant, line_addr + b);
    end
    return line;
  endfunction

  // Beat address by the AXI rules
  function automatic longint beat_addr(input cmd_t c, input int n);
    longint bytes = longint'(1) << c.size;
    longint aligned = (c.addr / bytes) * bytes;
    longint container = bytes * (c.len + 1);
    longint wrap_low = (c.addr / container) * container;
    longint a;
    if (n == 0) begin
      return c.addr;
    end
    a = aligned + n * bytes;
    if (c.burst == BURST_WRAP && a >= wrap_low + container) begin
      a = a - container;
    end
    return a;
  endfunction

  function automatic logic [STRB_W-1:0] lanes_of(input cmd_t c, input longint a);
    longint bytes = longint'(1) << c.size;
    longint aligned = (a / bytes) * bytes;
    logic [STRB_W-1:0] lanes = '0;
    for (longint b = a; b < aligned + bytes; b++) begin
      lanes[b%64] = 1'b1;
    end
    return lanes;
  endfunction

  function automatic longint key_of(input int tenant, input longint addr);
    return (longint'(tenant) << 40) | addr;
  endfunction

  function automatic logic [7:0] expected_byte(input int tenant, input longint addr, input int seq);
    longint key = key_of(tenant, addr);
    int best = -1;
    logic [7:0] value = init_byte(tenant, addr);
    if (history.exists(key)) begin
      foreach (history[key][i]) begin
        if (history[key][i].seq < seq && history[key][i].seq > best) begin
          best  = history[key][i].seq;
          value = history[key][i].value;
        end
      end
    end
    return value;
  endfunction

  function automatic bit expect_error(input cmd_t c);
    longint hpn = (c.addr >> 12) & 64'hff_ffff;
    if (!tenant_en[c.port]) begin
      err_expected[c.port][1]++;
      return 1;
    end
    if (c.burst == BURST_FIXED || c.burst == 3 || c.size > 6 ||
        (c.burst == BURST_INCR &&
         ((c.addr & ~((longint'(1) << c.size) - 1)) + (longint'(c.len + 1) << c.size) - 1) >> 12
         != c.addr >> 12) ||
        (c.burst == BURST_WRAP && (!(c.len inside {1, 3, 7, 15}) ||
                                   c.addr % (longint'(1) << c.size) != 0))) begin
      err_expected[c.port][2]++;
      return 1;
    end
    if ((c.addr >> 36) != 0 || hpn < part_base[c.port] || hpn >= part_limit[c.port]) begin
      err_expected[c.port][0]++;
      return 1;
    end
    return 0;
  endfunction

  function automatic void on_accept(inout cmd_t c);
    if (first_accept_time == 0) begin
      first_accept_time = $time;
    end
    c.seq = seq_next++;
    c.accepted_at = cycle;
    c.expect_err = expect_error(c);
    served += int'(!c.expect_err);
    accepted_count[c.port]++;
    if (c.write) begin
      accepted_wr++;
      w_owner[c.port].push_back(c);
    end else begin
      accepted_rd++;
    end
    order_q[c.port][c.write][c.id].push_back(c);
  endfunction

  // Queue a request and its W data
  task automatic send(input int port, input bit write, input int id, input longint addr,
                      input int len, input int size, input int burst, input longint not_before,
                      input longint w_delay, input int data_seed);
    cmd_t c;
    c.port = port;
    c.write = write;
    c.id = id;
    c.addr = addr;
    c.len = len;
    c.size = size;
    c.burst = burst;
    c.not_before = not_before;
    c.expect_err = 0;
    c.seq = -1;
    c.accepted_at = 0;
    c.tag = data_seed;
    outstanding++;
    port_outstanding[port]++;
    if (write) begin
      aw_q[port].push_back(c);
      for (int n = 0; n <= len; n++) begin
        beat_t b;
        for (int w = 0; w < DATA_W / 32; w++) begin
          b.data[32*w+:32] = $urandom() ^ data_seed;
        end
        b.strb = {$urandom(), $urandom()};
        if ($urandom_range(0, 3) != 0) begin
          b.strb = '1;
        end
        b.last = (n == len);
        b.not_before = not_before + w_delay;
        w_q[port].push_back(b);
      end
    end else begin
      ar_q[port].push_back(c);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Host drivers and monitors
  always @(posedge clk) begin
    for (int p = 0; p < NUM_TENANTS; p++) begin
      // AW, then AR, so same-cycle order is the port's own
      if (s_awvalid[p] && s_awready[p]) begin
        automatic cmd_t c = aw_q[p].pop_front();
        on_accept(c);
      end
      if (s_arvalid[p] && s_arready[p]) begin
        automatic cmd_t c = ar_q[p].pop_front();
        on_accept(c);
      end
      if (aw_q[p].size() > 0 && aw_q[p][0].not_before <= cycle) begin
        s_awvalid[p] <= 1'b1;
        s_awid[p]    <= HOST_ID_W'(aw_q[p][0].id);
        s_awaddr[p]  <= HOST_ADDR_W'(aw_q[p][0].addr);
        s_awlen[p]   <= 8'(aw_q[p][0].len);
        s_awsize[p]  <= 3'(aw_q[p][0].size);
        s_awburst[p] <= 2'(aw_q[p][0].burst);
        s_awlock[p]  <= 1'($urandom_range(0, 7) == 0);
      end else begin
        s_awvalid[p] <= 1'b0;
      end
      if (ar_q[p].size() > 0 && ar_q[p][0].not_before <= cycle) begin
        s_arvalid[p] <= 1'b1;
        s_arid[p]    <= HOST_ID_W'(ar_q[p][0].id);
        s_araddr[p]  <= HOST_ADDR_W'(ar_q[p][0].addr);
        s_arlen[p]   <= 8'(ar_q[p][0].len);
        s_arsize[p]  <= 3'(ar_q[p][0].size);
        s_arburst[p] <= 2'(ar_q[p][0].burst);
        s_arlock[p]  <= 1'($urandom_range(0, 7) == 0);
      end else begin
        s_arvalid[p] <= 1'b0;
      end
    end
  end

  // W beats and the reference history
  always @(posedge clk) begin
    for (int p = 0; p < NUM_TENANTS; p++) begin
      if (s_wvalid[p] && s_wready[p]) begin
        automatic beat_t b = w_q[p].pop_front();
        cmd_t c;
        longint a;
        logic [STRB_W-1:0] lanes;
        if (w_owner[p].size() == 0) begin
          fail($sformatf("port %0d: W beat taken with no accepted AW", p));
        end else begin
          c = w_owner[p][0];
          a = beat_addr(c, w_beat[p]);
          lanes = lanes_of(c, a);
          if (!c.expect_err) begin
            for (int l = 0; l < STRB_W; l++) begin
              if (lanes[l] && b.strb[l]) begin
                byte_write_t entry;
                entry.seq   = c.seq;
                entry.value = b.data[8*l+:8];
                history[key_of(p, (a&~longint'(63))+l)].push_back(entry);
              end
            end
          end
          last_w_beat_at[longint'(c.seq)] = cycle;
          if (w_beat[p] == c.len) begin
            w_beat[p] = 0;
            void'(w_owner[p].pop_front());
          end else begin
            w_beat[p]++;
          end
        end
      end
      if (w_q[p].size() > 0 && w_q[p][0].not_before <= cycle) begin
        s_wvalid[p] <= 1'b1;
        s_wdata[p]  <= w_q[p][0].data;
        s_wstrb[p]  <= w_q[p][0].strb;
        s_wlast[p]  <= w_q[p][0].last;
      end else begin
        s_wvalid[p] <= 1'b0;
      end
    end
  end

  // R and B checks
  always @(posedge clk) begin
    for (int p = 0; p < NUM_TENANTS; p++) begin
      if (s_bvalid[p] && s_bready[p]) begin
        automatic int id = int'(s_bid[p]);
        if (order_q[p][1][id].size() == 0) begin
          fail($sformatf("port %0d: B with ID %0d and no write outstanding", p, id));
        end else begin
          automatic cmd_t c = order_q[p][1][id].pop_front();
          automatic logic [1:0] want = c.expect_err ? RESP_SLVERR : RESP_OKAY;
          if (s_bresp[p] != want) begin
            fail($sformatf(
                 "port %0d: BRESP %0d for seq %0d, expected %0d", p, s_bresp[p], c.seq, want));
          end
          b_at[c.seq] = cycle;
          outstanding--;
          port_outstanding[p]--;
        end
      end
      if (s_rvalid[p] && s_rready[p]) begin
        automatic int id = int'(s_rid[p]);
        if (!r_busy[p]) begin
          if (order_q[p][0][id].size() == 0) begin
            fail($sformatf("port %0d: R with ID %0d and no read outstanding", p, id));
          end else begin
            r_cur[p] = order_q[p][0][id].pop_front();
            r_busy[p] = 1;
            r_beat[p] = 0;
            first_r_at[r_cur[p].seq] = cycle;
          end
        end
        if (r_busy[p]) begin
          automatic cmd_t c = r_cur[p];
          automatic logic [1:0] want = c.expect_err ? RESP_SLVERR : RESP_OKAY;
          if (id != c.id) begin
            fail($sformatf("port %0d: RID %0d inside the burst of ID %0d", p, id, c.id));
          end
          if (s_rresp[p] != want) begin
            fail($sformatf("port %0d: RRESP %0d for seq %0d", p, s_rresp[p], c.seq));
          end
          if (s_rlast[p] != (r_beat[p] == c.len)) begin
            fail($sformatf(
                 "port %0d: RLAST %0d on beat %0d of %0d", p, s_rlast[p], r_beat[p], c.len + 1));
          end
          if (!c.expect_err) begin
            automatic longint a = beat_addr(c, r_beat[p]);
            automatic logic [STRB_W-1:0] lanes = lanes_of(c, a);
            stat_beats++;
            for (int l = 0; l < STRB_W; l++) begin
              if (lanes[l]) begin
                automatic logic [7:0] want_byte = expected_byte(p, (a & ~longint'(63)) + l, c.seq);
                if (s_rdata[p][8*l+:8] != want_byte) begin
                  fail($sformatf(
                       "port %0d: read seq %0d addr %h byte %0d is %h, expected %h",
                       p,
                       c.seq,
                       a,
                       l,
                       s_rdata[p][8*l+:8],
                       want_byte
                       ));
                  break;
                end
              end
            end
          end
          if (r_beat[p] == c.len) begin
            r_busy[p] = 0;
            outstanding--;
            port_outstanding[p]--;
          end else begin
            r_beat[p]++;
          end
        end
      end
      s_rready[p] <= ($urandom_range(0, 99) < rready_pct);
      s_bready[p] <= ($urandom_range(0, 99) < bready_pct);
    end
  end

  // Counters and marks
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        err_counted[t][0] += int'(cnt_err_partition[t]);
        err_counted[t][1] += int'(cnt_err_disabled[t]);
        err_counted[t][2] += int'(cnt_err_burst[t]);
        counted_rd += int'(cnt_host_rd[t]);
        if (t == 0) begin
          marks += int'(mark_valid);
        end
        tracked_count[t] += int'(cnt_host_rd[t]) + int'(cnt_host_wr[t]);
        counted_wr += int'(cnt_host_wr[t]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory behind the hot path, one 64 B line per key
  logic [DATA_W-1:0] dram[longint];
  bit cold[longint];
  int slow_line = -1;
  int slow_delay = 0;
  int hot_delay_max = 12;
  int disp_ready_pct = 80;
  int host_room_pct = 100;
  logic [NUM_TENANTS-1:0] room_block = '0;
  int stat_room_refused = 0;
  int replay_pct = 0;
  int hot_replay_pct = 0;
  int stat_hot_replays = 0;

  function automatic logic [DATA_W-1:0] dram_line(input int tenant, input longint hpn,
                                                  input int line);
    longint a = (hpn << 12) + line * 64;
    longint key = key_of(tenant, a);
    if (!dram.exists(key)) begin
      dram[key] = init_line(tenant, a);
    end
    return dram[key];
  endfunction

  function automatic void dram_merge(input int tenant, input longint hpn, input int line,
                                     input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] mask);
    logic [DATA_W-1:0] old = dram_line(tenant, hpn, line);
    for (int b = 0; b < STRB_W; b++) begin
      if (mask[b]) begin
        old[8*b+:8] = data[8*b+:8];
      end
    end
    dram[key_of(tenant, (hpn<<12)+line*64)] = old;
  endfunction

  typedef struct {
    host_req_t req;
    longint due;
  } hot_job_t;

  hot_job_t hot_pend[$];
  int max_active = 0;
  int hot_delay_min = 0;
  host_req_t active_q[$];
  host_req_t hot_cur;
  int hot_state = 0;
  int hot_line = 0;
  bit hot_park_now = 0;

  function automatic bit overlaps(input host_req_t a, input host_req_t b);
    return (a.tenant == b.tenant) && (a.hpn == b.hpn) && (a.first_line <= b.last_line) &&
        (b.first_line <= a.last_line) && (a.write || b.write);
  endfunction

  function automatic void drop_active(input logic [TRK_W-1:0] tag);
    foreach (active_q[i]) begin
      if (active_q[i].tag == tag) begin
        active_q.delete(i);
        return;
      end
    end
  endfunction

  // The translation cache's room flags, as it registers them: clear in reset and in the first
  // cycle after it, then room of the current cycle. Its ready refuses a tenant without room.
  assign disp_take = disp_ready && host_room[disp.tenant];

  always @(posedge clk) begin
    hot_done_valid <= 1'b0;
    hot_rbuf_valid <= 1'b0;
    if (!rst_n) begin
      hot_pend.delete();
      active_q.delete();
      hot_state = 0;
      hot_wbuf_valid <= 1'b0;
      host_room <= '0;
    end else begin
      // Dispatch
      if (disp_valid && disp_ready && !disp_take) begin
        stat_room_refused++;
      end
      if (disp_valid && disp_take) begin
        hot_job_t j;
        foreach (active_q[i]) begin
          if (overlaps(active_q[i], disp)) begin
            fail($sformatf(
                 "conflicting requests ACTIVE together: tags %0d and %0d", active_q[i].tag, disp.tag
                 ));
          end
        end
        for (int h = 0; h < NUM_JOBS; h++) begin
          if (hold_granted[h] && hold_hpn[h] == disp.hpn) begin
            fail($sformatf("tag %0d dispatched under a granted hold", disp.tag));
          end
        end
        active_q.push_back(disp);
        if (active_q.size() > max_active) begin
          max_active = active_q.size();
        end
        j.req = disp;
        j.due = cycle + $urandom_range(hot_delay_min, hot_delay_max);
        if (int'(disp.first_line) == slow_line) begin
          j.due = cycle + slow_delay;
        end
        hot_pend.push_back(j);
      end
      disp_ready <= ($urandom_range(0, 99) < disp_ready_pct);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        host_room[t] <= !room_block[t] &&
            (host_room_pct >= 100 || $urandom_range(0, 99) < host_room_pct);
      end

      // One request at a time, any due one
      case (hot_state)
        0: begin
          automatic int pick = -1;
          foreach (hot_pend[i]) begin
            if (pick < 0 && hot_pend[i].due <= cycle) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            hot_cur = hot_pend[pick].req;
            hot_pend.delete(pick);
            hot_line = 0;
            hot_park_now = cold.exists(longint'(hot_cur.hpn));
            if (hot_park_now) begin
              hot_state = 3;
            end else if (hot_cur.write) begin
              hot_state = 2;
            end else begin
              hot_state = 1;
            end
          end
        end
        1: begin
          hot_rbuf_valid  <= 1'b1;
          hot_rbuf_tenant <= hot_cur.tenant;
          hot_rbuf_idx    <= hot_cur.buf_base + BUF_W'(hot_line);
          hot_rbuf_data   <= dram_line(hot_cur.tenant, hot_cur.hpn, hot_cur.first_line + hot_line);
          if (hot_cur.first_line + hot_line == hot_cur.last_line) begin
            hot_state = 3;
          end
          hot_line++;
        end
        2: begin
          hot_wbuf_valid  <= 1'b1;
          hot_wbuf_tenant <= hot_cur.tenant;
          hot_wbuf_idx    <= hot_cur.buf_base + BUF_W'(hot_line);
          hot_state = 4;
        end
        4: begin
          if (wbuf_rd_valid[0] && wbuf_rd_ready[0]) begin
            hot_wbuf_valid <= 1'b0;
            hot_state = 5;
          end
        end
        5: begin
          if (wbuf_rsp_valid[0]) begin
            dram_merge(hot_cur.tenant, hot_cur.hpn, hot_cur.first_line + hot_line, wbuf_rsp_data[0],
                       wbuf_rsp_mask[0]);
            if (hot_cur.first_line + hot_line == hot_cur.last_line) begin
              hot_state = 3;
            end else begin
              hot_line++;
              hot_state = 2;
            end
          end
        end
        3: begin
          hot_done_valid <= 1'b1;
          hot_done.tag <= hot_cur.tag;
          hot_done.resp <= RESP_OKAY;
          hot_done.replay <= !hot_park_now && ($urandom_range(0, 99) < hot_replay_pct);
          hot_done.park <= hot_park_now ? PARK_COLD : PARK_NONE;
          hot_done.park_line <= hot_cur.first_line;
          drop_active(hot_cur.tag);
          hot_state = 0;
        end
        default: hot_state = 0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Migration engine: promotions on job 0, demotions on job 1
  park_req_t parked_q[$];
  park_req_t job_work[$];
  int mig_state = 0;
  int mig_line = 0;
  park_req_t mig_cur;
  logic [HPN_W-1:0] mig_page;
  longint grant_wait_start[NUM_JOBS];
  int demote_pct = 0;
  int demote_state = 0;
  longint demote_until = 0;
  logic [TENANT_W-1:0] demote_tenant;
  bit manual_holds = 0;

  logic [NUM_JOBS-1:0] granted_q = '0;

  always @(posedge clk) begin
    granted_q <= hold_granted;
    if (park_valid && park_ready) stat_parks++;
    if (hot_done_valid && hot_done.replay) stat_hot_replays++;
    if (job_done_valid) begin
      stat_jobs++;
      if (job_done.replay) stat_replays++;
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (hold_granted[j] && !granted_q[j]) stat_holds++;
      if (hold_granted[j]) begin
        foreach (active_q[i]) begin
          if (active_q[i].hpn == hold_hpn[j]) begin
            fail($sformatf(
                 "tag %0d ACTIVE while job %0d holds page %h", active_q[i].tag, j, hold_hpn[j]));
          end
        end
      end
    end
  end

  bit mig_issue;

  always @(posedge clk) begin
    mig_issue = 0;
    job_done_valid <= 1'b0;
    mig_rbuf_valid <= mig_rbuf_valid && !rbuf_wr_ready[1];
    if (!rst_n) begin
      parked_q.delete();
      job_work.delete();
      mig_state = 0;
      demote_state = 0;
      hold_req_valid <= 1'b0;
      hold_release   <= '0;
      mig_wbuf_valid <= 1'b0;
      mig_rbuf_valid <= 1'b0;
    end else if (!manual_holds) begin
      hold_release <= '0;
      if (park_valid && park_ready) begin
        parked_q.push_back(park);
      end
      park_ready <= ($urandom_range(0, 3) != 0);
      if (hold_req_valid && hold_req_ready) begin
        hold_req_valid <= 1'b0;
      end

      case (mig_state)
        0: begin
          if (parked_q.size() > 0 && !hold_req_valid) begin
            mig_issue = 1;
            mig_page  = parked_q[0].hpn;
            hold_req_valid <= 1'b1;
            hold_req.job <= 1'b0;
            hold_req.tenant <= parked_q[0].tenant;
            hold_req.hpn <= mig_page;
            hold_hpn[0] <= mig_page;
            mig_state = 1;
          end
        end
        1: begin
          if (hold_granted[0]) begin
            job_work.delete();
            for (int i = parked_q.size() - 1; i >= 0; i--) begin
              if (parked_q[i].hpn == mig_page) begin
                job_work.push_front(parked_q[i]);
                parked_q.delete(i);
              end
            end
            mig_state = 2;
          end
        end
        2: begin
          if (job_work.size() == 0) begin
            cold.delete(longint'(mig_page));
            hold_release[0] <= 1'b1;
            mig_state = 7;
          end else begin
            mig_cur   = job_work.pop_front();
            mig_line  = 0;
            mig_state = mig_cur.write ? 4 : 3;
          end
        end
        3: begin
          if (!rbuf_wr_valid[1] || rbuf_wr_ready[1]) begin
            if (mig_cur.first_line + mig_line > mig_cur.last_line) begin
              mig_state = 6;
            end else begin
              mig_rbuf_valid <= 1'b1;
              mig_rbuf_tenant <= mig_cur.tenant;
              mig_rbuf_idx <= mig_cur.buf_base + BUF_W'(mig_line);
              mig_rbuf_data <= dram_line(
                  mig_cur.tenant, mig_cur.hpn, mig_cur.first_line + mig_line
              );
              mig_line++;
            end
          end
        end
        4: begin
          if (mig_cur.first_line + mig_line > mig_cur.last_line) begin
            mig_state = 6;
          end else begin
            mig_wbuf_valid  <= 1'b1;
            mig_wbuf_tenant <= mig_cur.tenant;
            mig_wbuf_idx    <= mig_cur.buf_base + BUF_W'(mig_line);
            mig_state = 5;
          end
        end
        5: begin
          if (wbuf_rd_valid[1] && wbuf_rd_ready[1]) begin
            mig_wbuf_valid <= 1'b0;
            mig_state = 8;
          end
        end
        8: begin
          if (wbuf_rsp_valid[1]) begin
            dram_merge(mig_cur.tenant, mig_cur.hpn, mig_cur.first_line + mig_line, wbuf_rsp_data[1],
                       wbuf_rsp_mask[1]);
            mig_line++;
            mig_state = 4;
          end
        end
        6: begin
          if (!rbuf_wr_valid[1] || rbuf_wr_ready[1]) begin
            job_done_valid <= 1'b1;
            job_done.tag <= mig_cur.tag;
            job_done.resp <= RESP_OKAY;
            job_done.replay <= !mig_cur.write && ($urandom_range(0, 99) < replay_pct);
            job_done.park <= PARK_NONE;
            job_done.park_line <= '0;
            mig_state = 2;
          end
        end
        7: begin
          mig_state = 0;
        end
        default: mig_state = 0;
      endcase

      // Scanner-like holds on job 1, abandoned while requests wait on the page
      case (demote_state)
        0: begin
          if (demote_pct > 0 && $urandom_range(
                  0, 999
              ) < demote_pct && !hold_req_valid && !mig_issue) begin
            demote_tenant = TENANT_W'($urandom_range(0, NUM_TENANTS - 1));
            hold_req_valid <= 1'b1;
            hold_req.job <= 1'b1;
            hold_req.tenant <= demote_tenant;
            hold_req.hpn <= part_base[demote_tenant] + HPN_W'($urandom_range(0, 1));
            demote_state = 1;
          end
        end
        1: begin
          if (!hold_req_valid) begin
            hold_hpn[1] <= hold_req.hpn;
            demote_state = 2;
          end
        end
        2: begin
          if (hold_granted[1]) begin
            demote_until = cycle + $urandom_range(2, 30);
            demote_state = 3;
          end
        end
        3: begin
          if (cycle >= demote_until) begin
            if (!hold_waiting[1]) begin
              cold[longint'(hold_hpn[1])] = 1;
            end
            hold_release[1] <= 1'b1;
            demote_state = 4;
          end
        end
        4: demote_state = 0;
        default: demote_state = 0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Test steps
  task automatic configure(input int cap);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      part_base[t]  <= HPN_W'(16 * t + 4);
      part_limit[t] <= HPN_W'(16 * t + 4 + PAGES_PER_TENANT);
      shared_cap[t] <= 6'(cap);
    end
  endtask

  task automatic clear_model();
    history.delete();
    dram.delete();
    cold.delete();
    last_w_beat_at.delete();
    first_r_at.delete();
    b_at.delete();
    for (int p = 0; p < NUM_TENANTS; p++) begin
      aw_q[p].delete();
      ar_q[p].delete();
      w_q[p].delete();
      w_owner[p].delete();
      w_beat[p] = 0;
      r_busy[p] = 0;
      accepted_count[p] = 0;
      tracked_count[p] = 0;
      port_outstanding[p] = 0;
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < 256; i++) begin
          order_q[p][d][i].delete();
        end
      end
      for (int e = 0; e < 3; e++) begin
        err_expected[p][e] = 0;
        err_counted[p][e]  = 0;
      end
    end
    outstanding = 0;
    stat_parks = 0;
    stat_jobs = 0;
    stat_replays = 0;
    stat_hot_replays = 0;
    stat_holds = 0;
    stat_beats = 0;
    accepted_rd = 0;
    accepted_wr = 0;
    counted_rd = 0;
    counted_wr = 0;
    marks = 0;
    served = 0;
  endtask

  // Cycle stamps of one idle read
  longint stamp_ar = 0;
  longint stamp_disp = 0;
  longint stamp_rbuf = 0;
  longint stamp_r = 0;

  always @(posedge clk) begin
    if (s_arvalid[0] && s_arready[0]) stamp_ar = cycle;
    if (disp_valid && stamp_disp < stamp_ar) stamp_disp = cycle;
    if (rbuf_wr_valid[0]) stamp_rbuf = cycle;
    if (s_rvalid[0] && stamp_r < stamp_ar) stamp_r = cycle;
  end

  task automatic test_latency();
    reset_dut("latency");
    disp_ready_pct = 100;
    rready_pct = 100;
    hot_delay_max = 0;
    repeat (4) @(posedge clk);
    send(0, 0, 1, page_addr(0, 0, 9), 0, 6, BURST_INCR, cycle, 0, 0);
    drain(200);
    $write("latency: AR handshake to dispatch valid %0d cycles, ", stamp_disp - stamp_ar);
    $display("last read buffer write to RVALID %0d cycles", stamp_r - stamp_rbuf);
    if (stamp_disp - stamp_ar > 3 || stamp_r - stamp_rbuf > 2) begin
      fail("idle read latency above 3 + 2 cycles");
    end
    disp_ready_pct = 80;
  endtask

  // Reset with requests waiting at every port: no READY may rise during reset
  task automatic reset_dut(input string name, input bit preload = 0);
    test_name  = name;
    test_start = cycle;
    rst_n <= 1'b0;
    // Transfers at the edge that starts the reset still count, so the model is cleared after it
    @(posedge clk);
    @(negedge clk);
    clear_model();
    slow_line = -1;
    replay_pct = 0;
    hot_replay_pct = 0;
    demote_pct = 0;
    manual_holds = 0;
    rready_pct = 80;
    bready_pct = 80;
    hot_delay_max = 12;
    hot_delay_min = 0;
    disp_ready_pct = 80;
    host_room_pct = 100;
    room_block = '0;
    stat_room_refused = 0;
    max_active = 0;
    configure(8);
    tenant_en <= '1;
    if (preload) begin
      // Requests wait at two ports through the reset
      send(0, 0, 1, page_addr(0, 0, 5), 0, 6, BURST_INCR, 0, 0, 1);
      send(1, 1, 2, page_addr(1, 0, 5), 0, 6, BURST_INCR, 0, 0, 2);
    end
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      if (s_awready != '0 || s_arready != '0 || s_wready != '0 || s_rvalid != '0 ||
          s_bvalid != '0 || disp_valid || park_valid || hold_req_ready || hold_granted != '0 ||
          job_done_ready || wbuf_rd_ready != '0 || rbuf_wr_ready != '0 || mark_valid) begin
        fail("READY or VALID raised during reset");
      end
    end
    rst_n <= 1'b1;
    release_time = $time;
    first_accept_time = 0;
  endtask

  task automatic drain(input int limit);
    longint start = cycle;
    while (outstanding > 0 && cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    $write("%s: %0d reads, %0d writes, %0d parks, ", test_name, accepted_rd, accepted_wr,
           stat_parks);
    $write("%0d job completions (%0d replays, %0d hot replays), ", stat_jobs, stat_replays,
           stat_hot_replays);
    $display("%0d holds, %0d beats checked, %0d cycles", stat_holds, stat_beats,
             cycle - test_start);
    if (outstanding != 0) begin
      fail($sformatf("%0d requests unanswered after %0d cycles", outstanding, limit));
    end
    if (!idle) begin
      fail("trackers still in use after the test");
    end
    // Every written byte holds the data of the last write accepted
    foreach (history[key]) begin
      int best = -1;
      logic [7:0] value = '0;
      longint line_key = key & ~longint'(63);
      foreach (history[key][i]) begin
        if (history[key][i].seq > best) begin
          best  = history[key][i].seq;
          value = history[key][i].value;
        end
      end
      if (!dram.exists(line_key) || dram[line_key][8*(key%64)+:8] != value) begin
        fail($sformatf("memory byte %h does not hold the last write", key));
        break;
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int e = 0; e < 3; e++) begin
        if (err_counted[t][e] != err_expected[t][e]) begin
          fail($sformatf(
               "tenant %0d error counter %0d: %0d counted, %0d expected",
               t,
               e,
               err_counted[t][e],
               err_expected[t][e]
               ));
        end
      end
    end
    if (marks != served) begin
      fail($sformatf("%0d access marks for %0d served requests", marks, served));
    end
    if (counted_rd != accepted_rd || counted_wr != accepted_wr) begin
      fail($sformatf(
           "request counters %0d/%0d, expected %0d/%0d",
           counted_rd,
           counted_wr,
           accepted_rd,
           accepted_wr
           ));
    end
  endtask

  function automatic longint page_addr(input int tenant, input int page, input int line);
    return (longint'(16 * tenant + 4 + page) << 12) + line * 64;
  endfunction

  // Random burst inside one page of the tenant
  task automatic random_request(input int port, input longint not_before, input int lines_span);
    int kind = $urandom_range(0, 99);
    int page = $urandom_range(0, 1);
    int line = $urandom_range(0, lines_span - 1);
    bit write = $urandom_range(0, 1);
    int id = $urandom_range(0, 3);
    int size;
    int len;
    int burst;
    longint addr;
    if (kind < 45) begin
      size  = 6;
      len   = ($urandom_range(0, 9) == 0) ? $urandom_range(3, 15) : $urandom_range(0, 2);
      burst = BURST_INCR;
      addr  = page_addr(port, page, line);
      if (line + len > 63) len = 63 - line;
    end else if (kind < 70) begin
      size  = $urandom_range(0, 5);
      len   = $urandom_range(0, 7);
      burst = BURST_INCR;
      addr  = page_addr(port, page, line) + $urandom_range(0, 63);
      // keep narrow INCR bursts inside their page
      if (((addr & ~((longint'(1) << size) - 1)) + ((len + 1) << size) - 1) >> 12 !=
          addr >> 12) begin
        len = 0;
      end
    end else if (kind < 90) begin
      int lens[4] = '{1, 3, 7, 15};
      size  = $urandom_range(2, 6);
      len   = lens[$urandom_range(0, 3)];
      burst = BURST_WRAP;
      addr  = page_addr(port, page, line) + ($urandom_range(0, 63) & ~((1 << size) - 1));
    end else if (kind < 94) begin
      size  = 6;
      len   = 0;
      burst = BURST_FIXED;
      addr  = page_addr(port, page, line);
    end else if (kind < 97) begin
      size  = 6;
      len   = 0;
      burst = BURST_INCR;
      addr  = page_addr(port, PAGES_PER_TENANT + 1, line);
    end else begin
      size  = 6;
      len   = 0;
      burst = BURST_INCR;
      addr  = page_addr(port, 0, line) | (longint'(1) << 37);
    end
    send(port, write, id, addr, len, size, burst, not_before, ($urandom_range(0, 9
         ) == 0) ? $urandom_range(10, 60) : $urandom_range(0, 3), $urandom());
  endtask

  // Read data of a single line as the reference sees it now
  function automatic logic [DATA_W-1:0] ref_line(input int tenant, input longint addr);
    logic [DATA_W-1:0] line;
    for (int b = 0; b < LINE_BYTES; b++) begin
      line[8*b+:8] = expected_byte(tenant, addr + b, seq_next);
    end
    return line;
  endfunction

  // ------------------------------------------------------------------------------------------
  task automatic test_first_cycle();
    reset_dut("first_cycle", 1);
    drain(2000);
    if (first_accept_time != release_time + 10) begin
      fail($sformatf(
           "first request taken at %0t, reset ended at %0t", first_accept_time, release_time));
    end
  endtask

  task automatic test_random(input int per_port, input int span, input int cold_pct,
                             input int ready_pct = 80, input int room_pct = 100);
    reset_dut($sformatf("random_span%0d_ready%0d%s", span, ready_pct,
                        (room_pct < 100) ? $sformatf("_room%0d", room_pct) : ""));
    rready_pct = ready_pct;
    bready_pct = ready_pct;
    disp_ready_pct = ready_pct;
    host_room_pct = room_pct;
    demote_pct = cold_pct;
    replay_pct = 30;
    hot_replay_pct = 5;
    if (cold_pct > 0) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cold[longint'(page_addr(t, 1, 0)>>12)] = 1;
      end
    end
    for (int p = 0; p < NUM_TENANTS; p++) begin
      longint t = cycle;
      for (int i = 0; i < per_port; i++) begin
        t += $urandom_range(0, 4);
        random_request(p, t, span);
      end
    end
    drain(100000);
    if (room_pct < 100) begin
      $display("%s: %0d offers refused for want of room", test_name, stat_room_refused);
      if (stat_room_refused == 0) begin
        fail("no offer was refused for want of room, so the case shows nothing");
      end
    end
  endtask

  // Tenant 0 has no room in the translation cache for up to 1,000 cycles while all four ports
  // read. An offer of tenant 0 that is refused goes back to the table and must not be offered
  // again while the room stays clear, and the other tenants' reads must all finish meanwhile.
  int room_offers[int];
  int room_repeats = 0;
  bit room_watch = 0;

  always @(posedge clk) begin
    if (rst_n && room_watch && disp_valid && room_block[disp.tenant]) begin
      if (room_offers.exists(int'(disp.tag))) begin
        room_repeats++;
        room_offers[int'(disp.tag)]++;
      end else begin
        room_offers[int'(disp.tag)] = 1;
      end
    end
  end

  task automatic test_host_room();
    longint start;
    int others;
    reset_dut("host_room");
    disp_ready_pct = 100;
    room_block[0] = 1'b1;
    repeat (4) @(posedge clk);
    room_offers.delete();
    room_repeats = 0;
    room_watch = 1;
    for (int p = 0; p < NUM_TENANTS; p++) begin
      for (int i = 0; i < 24; i++) begin
        send(p, 0, i % 4, page_addr(p, 0, i), 0, 6, BURST_INCR, cycle, 0, i);
      end
    end
    start  = cycle;
    others = 72;
    while (others > 0 && cycle - start < 1000) begin
      @(posedge clk);
      others = port_outstanding[1] + port_outstanding[2] + port_outstanding[3];
    end
    room_watch = 0;
    $display("host_room: tenants 1 to 3 done in %0d cycles, tenant 0 offered %0d times",
             cycle - start, room_offers.size() + room_repeats);
    if (others != 0) begin
      fail($sformatf("host_room: %0d reads of tenants 1 to 3 unanswered after 1000 cycles", others));
    end
    if (port_outstanding[0] != 24) begin
      fail($sformatf("host_room: %0d reads of tenant 0 finished without room",
                     24 - port_outstanding[0]));
    end
    if (room_repeats != 0) begin
      fail($sformatf("host_room: %0d offers of tenant 0 repeated without room", room_repeats));
    end
    room_block[0] = 1'b0;
    drain(20000);
  endtask

  // Model case 1: a read right behind a write to the same line, W held back
  task automatic test_read_after_write();
    for (int swap = 0; swap < 2; swap++) begin
      for (int offset = 0; offset < 4; offset++) begin
        int port = swap;
        longint t0;
        longint aw_seq;
        reset_dut($sformatf("read_after_write_p%0d_o%0d", port, offset));
        repeat (3) @(posedge clk);
        t0 = cycle + 2;
        send(port, 1, 3, page_addr(port, 0, 0), 0, 6, BURST_INCR, t0, 20, 11);
        send(port, 0, 3, page_addr(port, 0, 0), 0, 6, BURST_INCR, t0 + offset, 0, 12);
        drain(2000);
        foreach (b_at[s]) begin
          aw_seq = s;
        end
        foreach (first_r_at[s]) begin
          if (!last_w_beat_at.exists(aw_seq) || first_r_at[s] <= last_w_beat_at[aw_seq]) begin
            fail("read answered before the write's data arrived");
          end
        end
      end
    end
  endtask

  // Model case 2: three same-ID reads, the second one slow
  task automatic test_same_id_reads();
    for (int swap = 0; swap < 2; swap++) begin
      longint t0;
      reset_dut($sformatf("same_id_reads_p%0d", swap));
      slow_line = 1;
      slow_delay = 200;
      hot_delay_max = 0;
      t0 = cycle + 2;
      send(swap, 0, 5, page_addr(swap, 0, 0), 0, 6, BURST_INCR, t0, 0, 0);
      send(swap, 0, 5, page_addr(swap, 0, 1), 0, 6, BURST_INCR, t0 + 2, 0, 0);
      send(swap, 0, 5, page_addr(swap, 0, 0), 0, 6, BURST_INCR, t0 + 3, 0, 0);
      drain(2000);
    end
  endtask

  // Back-to-back same-line pairs of every kind, at every cycle offset and port pairing
  task automatic test_back_to_back();
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = 0; offset < 4; offset++) begin
        longint t0;
        reset_dut($sformatf("back_to_back_k%0d_o%0d", kind, offset));
        t0 = cycle + 2;
        for (int rep = 0; rep < 4; rep++) begin
          send(0, kind[0], 7, page_addr(0, 0, 2), 0, 6, BURST_INCR, t0, rep, 100 + rep);
          send(0, kind[1], 7, page_addr(0, 0, 2), 0, 6, BURST_INCR, t0 + offset, 0, 200 + rep);
          send(0, kind[1], 7 + rep, page_addr(0, 0, 2), 0, 6, BURST_INCR, t0 + offset + 1, 0,
               300 + rep);
          t0 += 6;
        end
        drain(4000);
      end
    end
  endtask

  // Writes to disjoint lines of one page, and reads of one line, run side by side
  task automatic test_side_by_side();
    reset_dut("side_by_side");
    hot_delay_min = 40;
    hot_delay_max = 40;
    for (int i = 0; i < 4; i++) begin
      send(0, 1, i, page_addr(0, 0, 8 + i), 0, 6, BURST_INCR, cycle + i, 0, 60 + i);
      send(1, 0, i, page_addr(1, 0, 8), 0, 6, BURST_INCR, cycle + i, 0, 0);
    end
    drain(2000);
    if (max_active < 8) begin
      fail($sformatf("only %0d of 8 independent requests were ACTIVE together", max_active));
    end
  endtask

  task automatic hold_request(input int job, input longint hpn);
    hold_req_valid  <= 1'b1;
    hold_req.job    <= JOB_W'(job);
    hold_req.tenant <= '0;
    hold_req.hpn    <= HPN_W'(hpn);
    hold_hpn[job]   <= HPN_W'(hpn);
    do @(posedge clk); while (!hold_req_ready);
    hold_req_valid <= 1'b0;
  endtask

  // Two holds pending on one page behind an ACTIVE write: the older one is granted first
  task automatic test_hold_order();
    longint hpn = page_addr(0, 0, 0) >> 12;
    longint start;
    for (int first = 0; first < NUM_JOBS; first++) begin
      logic [NUM_JOBS-1:0] older = NUM_JOBS'(1) << first;
      logic [NUM_JOBS-1:0] younger = ~older;
      reset_dut($sformatf("hold_order_first%0d", first));
      manual_holds  = 1;
      hot_delay_min = 60;
      hot_delay_max = 60;
      send(0, 1, 1, page_addr(0, 0, 7), 0, 6, BURST_INCR, cycle, 0, 81);
      while (!disp_valid) @(posedge clk);
      repeat (3) @(posedge clk);
      hold_request(first, hpn);
      hold_request(1 - first, hpn);
      start = cycle;
      while (hold_granted == '0 && cycle - start < 200) @(posedge clk);
      if (hold_granted != older) begin
        fail($sformatf(
             "holds granted %b, expected the older one (job %0d) alone", hold_granted, first));
      end
      if (active_q.size() != 0) begin
        fail("hold granted before the ACTIVE write finished");
      end
      repeat (10) @(posedge clk);
      if (hold_granted != older) begin
        fail("second hold on the page granted while the first one is held");
      end
      hold_release <= older;
      @(posedge clk);
      hold_release <= '0;
      start = cycle;
      while (hold_granted != younger && cycle - start < 50) @(posedge clk);
      if (hold_granted != younger) begin
        fail("the younger hold was not granted after the older one was released");
      end
      hold_release <= younger;
      @(posedge clk);
      hold_release <= '0;
      drain(1000);
    end
  endtask

  // Model case 3: a hold right behind another hold on the same page
  task automatic test_back_to_back_jobs();
    longint grant_at;
    reset_dut("back_to_back_jobs");
    manual_holds = 1;
    send(0, 1, 1, page_addr(0, 0, 3), 0, 6, BURST_INCR, cycle, 0, 21);
    drain(1000);
    // first job holds the page, a read arrives under it
    @(posedge clk);
    hold_req_valid <= 1'b1;
    hold_req.job <= 1'b1;
    hold_req.tenant <= '0;
    hold_req.hpn <= HPN_W'(page_addr(0, 0, 0) >> 12);
    hold_hpn[1] <= HPN_W'(page_addr(0, 0, 0) >> 12);
    do @(posedge clk); while (!hold_req_ready);
    hold_req_valid <= 1'b0;
    do @(posedge clk); while (!hold_granted[1]);
    send(0, 0, 2, page_addr(0, 0, 3), 0, 6, BURST_INCR, cycle, 0, 0);
    repeat (30) @(posedge clk);
    if (!hold_waiting[1]) begin
      fail("hold_waiting low with a read waiting on the held page");
    end
    // release and request the next hold in the same cycle from the other job
    hold_release[1] <= 1'b1;
    hold_req_valid <= 1'b1;
    hold_req.job <= 1'b0;
    hold_hpn[0] <= HPN_W'(page_addr(0, 0, 0) >> 12);
    do begin
      @(posedge clk);
      hold_release[1] <= 1'b0;
    end while (!hold_req_ready);
    hold_req_valid <= 1'b0;
    grant_at = cycle;
    do @(posedge clk); while (!hold_granted[0] && cycle - grant_at < 100);
    if (!hold_granted[0]) begin
      fail("second hold not granted after the first was released");
    end
    repeat (10) @(posedge clk);
    hold_release[0] <= 1'b1;
    @(posedge clk);
    hold_release[0] <= 1'b0;
    drain(2000);
  endtask

  // A read on a held page that waits in its port queue, behind a read that holds every line of
  // the read buffer, counts as waiting from the cycle after its handshake
  task automatic test_queued_waiting();
    longint hpn = page_addr(0, 1, 0) >> 12;
    longint start;
    reset_dut("queued_waiting");
    manual_holds  = 1;
    hot_delay_min = 300;
    hot_delay_max = 300;
    repeat (2) @(posedge clk);
    hold_request(1, hpn);
    start = cycle;
    while (!hold_granted[1] && cycle - start < 50) @(posedge clk);
    if (!hold_granted[1]) fail("hold on an idle page not granted");
    send(0, 0, 1, page_addr(0, 0, 0), 63, 6, BURST_INCR, cycle, 0, 0);
    send(0, 0, 2, page_addr(0, 1, 4), 0, 6, BURST_INCR, cycle + 20, 0, 0);
    start = cycle;
    while (!(s_arvalid[0] && s_arready[0] && (s_araddr[0] >> 12) == hpn) && cycle - start < 200)
      @(posedge clk);
    @(posedge clk);
    #1;
    for (int i = 0; i < 100; i++) begin
      if (!hold_waiting[1]) begin
        fail($sformatf("hold_waiting low %0d cycles after the handshake of a read on the page",
                       i + 1));
        break;
      end
      @(posedge clk);
      #1;
    end
    hold_release[1] <= 1'b1;
    @(posedge clk);
    hold_release[1] <= 1'b0;
    drain(3000);
  endtask

  // Model case 4: a cold page with reads and writes to one line back to back
  task automatic test_repeated_parking();
    longint t0;
    longint hpn = page_addr(0, 1, 0) >> 12;
    reset_dut("repeated_parking");
    cold[hpn] = 1;
    hot_delay_max = 30;
    t0 = cycle + 2;
    send(0, 0, 1, page_addr(0, 1, 0), 0, 6, BURST_INCR, t0, 0, 0);
    send(0, 1, 1, page_addr(0, 1, 0), 0, 6, BURST_INCR, t0 + 1, 0, 41);
    send(0, 0, 1, page_addr(0, 1, 0), 0, 6, BURST_INCR, t0 + 2, 0, 0);
    send(0, 1, 1, page_addr(0, 1, 0), 0, 6, BURST_INCR, t0 + 3, 0, 42);
    drain(5000);
    if (dram_line(0, hpn, 0) != ref_line(0, page_addr(0, 1, 0))) begin
      fail("line 0 does not hold the last write after the parked requests completed");
    end
  endtask

  // Design review finding 1: a write without data must not hold off a hold on its page
  task automatic test_withheld_wdata();
    longint start;
    reset_dut("withheld_wdata");
    manual_holds = 1;
    send(0, 1, 4, page_addr(0, 0, 20), 0, 6, BURST_INCR, cycle, 400, 51);
    for (int i = 0; i < 20; i++) begin
      send(1, 0, i % 4, page_addr(1, 0, i), 0, 6, BURST_INCR, cycle + i, 0, 0);
    end
    repeat (10) @(posedge clk);
    hold_req_valid <= 1'b1;
    hold_req.job <= 1'b0;
    hold_req.tenant <= '0;
    hold_req.hpn <= HPN_W'(page_addr(0, 0, 0) >> 12);
    hold_hpn[0] <= HPN_W'(page_addr(0, 0, 0) >> 12);
    do @(posedge clk); while (!hold_req_ready);
    hold_req_valid <= 1'b0;
    start = cycle;
    do @(posedge clk); while (!hold_granted[0] && cycle - start < 50);
    if (!hold_granted[0]) begin
      fail("hold not granted while a write withholds its data");
    end
    if (!hold_waiting[0]) begin
      fail("hold_waiting low with a write waiting on the page");
    end
    repeat (20) @(posedge clk);
    hold_release[0] <= 1'b1;
    @(posedge clk);
    hold_release[0] <= 1'b0;
    drain(3000);
  endtask

  // SLVERR causes, each on its own port while port 0 runs normal traffic
  task automatic test_errors();
    reset_dut("errors");
    tenant_en <= 4'b1101;
    @(posedge clk);
    for (int i = 0; i < 24; i++) begin
      bit write = i % 2;
      send(0, write, i % 3, page_addr(0, 0, i), 0, 6, BURST_INCR, cycle + i, 0, i);
      send(1, write, i % 3, page_addr(1, 0, i), 0, 6, BURST_INCR, cycle + i, 0, i);
      send(2, write, i % 3, page_addr(2, PAGES_PER_TENANT + (i % 3), i), 0, 6, BURST_INCR,
           cycle + i, 0, i);
      send(3, write, i % 3, page_addr(3, 0, i), $urandom_range(0, 3), 6,
           (i % 3 == 0) ? BURST_FIXED : BURST_INCR, cycle + i, 0, i);
      send(2, write, i % 3, page_addr(2, 0, i) | (longint'(1) << 36), 0, 6, BURST_INCR, cycle + i,
           0, i);
    end
    drain(5000);
  endtask

  // Bursts the block does not serve: too wide, crossing a page, or an illegal wrap
  task automatic test_illegal_bursts();
    reset_dut("illegal_bursts");
    for (int i = 0; i < 2; i++) begin
      send(0, i, 1, page_addr(0, 0, 3), 0, 7, BURST_INCR, cycle, 0, 70);
      send(0, i, 1, page_addr(0, 0, 62), 3, 6, BURST_INCR, cycle, 0, 71);
      send(0, i, 1, page_addr(0, 0, 4), 2, 6, BURST_WRAP, cycle, 0, 72);
      send(0, i, 1, page_addr(0, 0, 4) + 4, 3, 4, BURST_WRAP, cycle, 0, 73);
      send(0, i, 1, page_addr(0, 0, 4), 0, 6, 3, cycle, 0, 74);
      send(0, i, 1, page_addr(0, 0, 5), 1, 6, BURST_WRAP, cycle, 0, 75);
    end
    drain(2000);
  endtask

  // Reserved trackers and the shared cap, with writes that hold their data back. The request
  // counters pulse when a request takes its tracker, which the port queue's handshakes do not
  // show.
  task automatic test_tracker_caps();
    int want[NUM_TENANTS] = '{16 + 4, 16 + 8, 16 + 20, 16};
    int sent[NUM_TENANTS] = '{40, 30, 60, 20};
    reset_dut("tracker_caps");
    shared_cap[0] <= 6'd4;
    shared_cap[1] <= 6'd8;
    shared_cap[2] <= 6'd32;
    shared_cap[3] <= 6'd8;
    @(posedge clk);
    for (int p = 0; p < 3; p++) begin
      for (int i = 0; i < sent[p]; i++) begin
        send(p, 1, i % 8, page_addr(p, i / 32, i % 32), 0, 6, BURST_INCR, cycle + p * 60, 500, i);
      end
    end
    repeat (300) @(posedge clk);
    for (int i = 0; i < sent[3]; i++) begin
      send(3, 1, i % 8, page_addr(3, i / 32, i % 32), 0, 6, BURST_INCR, cycle, 300, i);
    end
    repeat (100) @(posedge clk);
    for (int p = 0; p < NUM_TENANTS; p++) begin
      if (tracked_count[p] != want[p]) begin
        fail($sformatf("tenant %0d holds %0d trackers, expected %0d", p, tracked_count[p], want[p]
             ));
      end
    end
    drain(20000);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    reset_dut("reset_traffic");
    for (int p = 0; p < NUM_TENANTS; p++) begin
      for (int i = 0; i < 30; i++) begin
        random_request(p, cycle + i, 8);
      end
    end
    repeat (60) @(posedge clk);
    test_first_cycle();
  endtask

  always @(posedge clk) begin
    if ($test$plusargs("debug") && rst_n) begin
      if (hold_req_valid)
        $display(
            "[%0d] hold_req job %0d hpn %h ready %0d",
            cycle,
            hold_req.job,
            hold_req.hpn,
            hold_req_ready
        );
      if (hold_release != 0) $display("[%0d] release %b", cycle, hold_release);
      if (disp_valid && disp_take)
        $display(
            "[%0d] disp tag %0d t%0d w%0d hpn %h lines %0d-%0d",
            cycle,
            disp.tag,
            disp.tenant,
            disp.write,
            disp.hpn,
            disp.first_line,
            disp.last_line
        );
      if (hot_done_valid)
        $display("[%0d] hot_done tag %0d park %0d", cycle, hot_done.tag, hot_done.park);
      if (job_done_valid)
        $display("[%0d] job_done tag %0d replay %0d", cycle, job_done.tag, job_done.replay);
      if (park_valid && park_ready) $display("[%0d] park tag %0d", cycle, park.tag);
      for (int p = 0; p < NUM_TENANTS; p++) begin
        if (s_awvalid[p] && s_awready[p])
          $display("[%0d] AW p%0d id %0d addr %h", cycle, p, s_awid[p], s_awaddr[p]);
        if (s_arvalid[p] && s_arready[p])
          $display("[%0d] AR p%0d id %0d addr %h", cycle, p, s_arid[p], s_araddr[p]);
        if (s_wvalid[p] && s_wready[p]) $display("[%0d] W p%0d", cycle, p);
        if (s_bvalid[p] && s_bready[p]) $display("[%0d] B p%0d id %0d", cycle, p, s_bid[p]);
        if (s_rvalid[p] && s_rready[p])
          $display("[%0d] R p%0d id %0d last %0d", cycle, p, s_rid[p], s_rlast[p]);
      end
    end
  end

  initial begin
    int seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // +only=NAME runs one test
    if ($value$plusargs("only=%s", only)) begin
      case (only)
        "first_cycle": test_first_cycle();
        "latency": test_latency();
        "read_after_write": test_read_after_write();
        "same_id_reads": test_same_id_reads();
        "back_to_back": test_back_to_back();
        "side_by_side": test_side_by_side();
        "back_to_back_jobs": test_back_to_back_jobs();
        "hold_order": test_hold_order();
        "queued_waiting": test_queued_waiting();
        "repeated_parking": test_repeated_parking();
        "withheld_wdata": test_withheld_wdata();
        "errors": test_errors();
        "illegal_bursts": test_illegal_bursts();
        "tracker_caps": test_tracker_caps();
        "host_room": test_host_room();
        "random": test_random(200, 16, 20);
        "reset_traffic": test_reset_traffic();
        default: fail($sformatf("no test named %s", only));
      endcase
      $display("tb_ingress %s with %0d errors", (errors == 0) ? "PASSED" : "FAILED", errors);
      $finish;
    end
    test_first_cycle();
    test_latency();
    test_read_after_write();
    test_same_id_reads();
    test_back_to_back();
    test_side_by_side();
    test_back_to_back_jobs();
    test_hold_order();
    test_queued_waiting();
    test_repeated_parking();
    test_withheld_wdata();
    test_errors();
    test_illegal_bursts();
    test_tracker_caps();
    test_host_room();
    test_random(200, 4, 0);
    test_random(200, 16, 20);
    test_random(150, 64, 10);
    test_random(200, 8, 10, 25);
    test_random(200, 16, 10, 80, 60);
    test_reset_traffic();
    if (errors == 0) begin
      $display("tb_ingress PASSED (%0d cycles)", cycle);
    end else begin
      $display("tb_ingress FAILED with %0d errors", errors);
      $error("tb_ingress failed");
    end
    $finish;
  end

endmodule
