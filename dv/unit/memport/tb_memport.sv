// Memory port unit testbench
module tb_memport;
  import imc_pkg::*;

  // Paths are indexed as at the port. Read and write path 3 + t both belong to tenant t (a
  // fill and a hot write), and write paths stop at NUM_WR.
  localparam int NUM_SRC = NUM_MEM_RD_SRC;
  localparam int NUM_WR = NUM_MEM_WR_SRC;
  localparam int NUM_SHARED = imc_memport_pkg::NUM_SHARED_PATHS;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int BUFFERED_ADDR_READY_PCT = 4;
  localparam logic [DRAM_ADDR_W-1:0] ERR_BIT = DRAM_ADDR_W'(1) << (DRAM_ADDR_W - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic       [NUM_SRC-1:0] rd_valid;
  logic       [NUM_SRC-1:0] rd_ready;
  mem_req_t   [NUM_SRC-1:0] rd_req;
  logic       [NUM_SRC-1:0] rdata_valid;
  mem_rdata_t               rdata;
  logic       [NUM_SRC-1:0] wr_valid;
  logic       [NUM_SRC-1:0] wr_ready;
  mem_req_t   [NUM_SRC-1:0] wr_req;
  logic       [NUM_MEM_SRC-1:0] wdata_valid;
  logic       [NUM_MEM_SRC-1:0] wdata_ready;
  mem_wdata_t [NUM_MEM_SRC-1:0] wdata;
  logic       [NUM_SRC-1:0] b_valid;
  mem_bresp_t               bresp;

  logic                   awvalid;
  logic                   awready;
  logic [MEM_ID_W-1:0]    awid;
  logic [DRAM_ADDR_W-1:0] awaddr;
  logic [7:0]             awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic [MEM_USER_W-1:0]  awuser;
  logic                   wvalid;
  logic                   wready;
  logic [DATA_W-1:0]      wdata_bus;
  logic [STRB_W-1:0]      wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [MEM_ID_W-1:0]    bid;
  logic [1:0]             bresp_bus;
  logic                   arvalid;
  logic                   arready;
  logic [MEM_ID_W-1:0]    arid;
  logic [DRAM_ADDR_W-1:0] araddr;
  logic [7:0]             arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic [MEM_USER_W-1:0]  aruser;
  logic                   rvalid;
  logic                   rready;
  logic [MEM_ID_W-1:0]    rid;
  logic [DATA_W-1:0]      rdata_bus;
  logic [1:0]             rresp;
  logic                   rlast;

  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight;
  logic [BG_SHARE_W-1:0] bg_share;
  logic idle;
  logic [NUM_TENANTS-1:0] cnt_rd_beats;
  logic [NUM_TENANTS-1:0] cnt_wr_beats;

  imc_memport dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_rd_valid    (rd_valid),
    .o_rd_ready    (rd_ready),
    .i_rd          (rd_req),
    .o_rdata_valid (rdata_valid),
    .o_rdata       (rdata),
    .i_wr_valid    (wr_valid[NUM_WR-1:0]),
    .o_wr_ready    (wr_ready[NUM_WR-1:0]),
    .i_wr          (wr_req[NUM_WR-1:0]),
    .i_wdata_valid (wdata_valid),
    .o_wdata_ready (wdata_ready),
    .i_wdata       (wdata),
    .o_b_valid     (b_valid[NUM_WR-1:0]),
    .o_b           (bresp),
    .o_m_awvalid   (awvalid),
    .i_m_awready   (awready),
    .o_m_awid      (awid),
    .o_m_awaddr    (awaddr),
    .o_m_awlen     (awlen),
    .o_m_awsize    (awsize),
    .o_m_awburst   (awburst),
    .o_m_awuser    (awuser),
    .o_m_wvalid    (wvalid),
    .i_m_wready    (wready),
    .o_m_wdata     (wdata_bus),
    .o_m_wstrb     (wstrb),
    .o_m_wlast     (wlast),
    .i_m_bvalid    (bvalid),
    .o_m_bready    (bready),
    .i_m_bid       (bid),
    .i_m_bresp     (bresp_bus),
    .o_m_arvalid   (arvalid),
    .i_m_arready   (arready),
    .o_m_arid      (arid),
    .o_m_araddr    (araddr),
    .o_m_arlen     (arlen),
    .o_m_arsize    (arsize),
    .o_m_arburst   (arburst),
    .o_m_aruser    (aruser),
    .i_m_rvalid    (rvalid),
    .o_m_rready    (rready),
    .i_m_rid       (rid),
    .i_m_rdata     (rdata_bus),
    .i_m_rresp     (rresp),
    .i_m_rlast     (rlast),
    .i_weight      (weight),
    .i_bg_share    (bg_share),
    .o_idle        (idle),
    .o_cnt_rd_beats(cnt_rd_beats),
    .o_cnt_wr_beats(cnt_wr_beats)
  );

  // Test settings, changed between phases
  int cfg_rd_pct[NUM_SRC];       // chance per cycle of a new read
  int cfg_wr_pct[NUM_SRC];       // chance per cycle of a new write
  int cfg_tenant[NUM_SRC];       // fixed tenant, or -1 for random
  int cfg_wr_tenant[NUM_SRC];    // tenant of writes when not -2, as cfg_tenant
  mem_class_e cfg_class[NUM_SRC];
  mem_class_e cfg_wr_class[NUM_SRC];
  int cfg_wr_len_max[NUM_SRC];   // length range of writes when above 0, else as reads
  int cfg_wr_len_min[NUM_SRC];
  int cfg_bg_pct[NUM_SRC];
  int cfg_len_max[NUM_SRC];
  int cfg_len_min[NUM_SRC];
  int cfg_rd_flight_max[NUM_SRC]; // most reads granted and not yet complete, 0 for no limit
  int cfg_wr_flight_max[NUM_SRC]; // most writes granted and not yet answered, 0 for no limit
  int cfg_long_pct;              // chance of a longest (16-beat) foreground burst
  int cfg_err_pct;
  int cfg_ready_pct;             // AR, AW and W ready chance at the slave
  int cfg_addr_ready_pct;        // AR and AW ready chance when not negative
  int cfg_rvalid_pct;            // chance the slave offers a beat when it can
  int cfg_b_pct;                 // chance the slave offers a B when it can
  int cfg_lat_min;
  int cfg_lat_max;
  int cfg_wr_lat_min;            // write latency range when above 0, else as reads
  int cfg_wr_lat_max;
  int cfg_bg_lat_max;            // extra delay for background bursts
  int cfg_meta_lat;              // fixed delay for foreground metadata, 0 for none
  bit cfg_aw_after_w;            // the slave takes an AW only after its W data
  bit traffic_on;

  int errors = 0;
  longint cycle = 0;

  function automatic int chance(int pct);
    return int'($urandom_range(99, 0) < pct);
  endfunction

  function automatic logic [DATA_W-1:0] pattern(logic [DRAM_ADDR_W-1:0] addr, int beat, bit write);
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = 32'(addr) ^ (32'(beat) * 32'h9E37_79B9) ^ (32'(word) << 20) ^
          (write ? 32'h5A5A_0000 : 32'h0);
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Requesters
  typedef struct {
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    int next_beat;
    bit err;
  } rd_track_t;

  typedef struct {
    logic [DRAM_ADDR_W-1:0] addr;
    bit err;
  } wr_track_t;

  // W beats are matched to writes in grant order, which is also AW order, so a beat
  // that crosses ahead of its AW is still attributed at once.
  typedef struct {
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    mem_user_t user;
    int path;
  } granted_wr_t;

  granted_wr_t granted_wr[$];

  rd_track_t rd_out[NUM_SRC][int];
  wr_track_t wr_out[NUM_SRC][int];
  mem_wdata_t wq[NUM_MEM_SRC][$];
  logic [MEM_CTX_W-1:0] next_ctx[NUM_SRC];
  int rd_done[NUM_SRC];
  int wr_done[NUM_SRC];
  int err_seen;

  function automatic int stream_of(int path);
    return (path < SRC_HOT_WR) ? path : int'(SRC_HOT);
  endfunction

  // Per-tenant paths never carry background
  function automatic mem_req_t make_req(int src, logic [MEM_CTX_W-1:0] ctx, bit write = 1'b0);
    mem_req_t req;
    int len_max;
    int len_min;
    int tenant;
    req.bg = src < SRC_FILL && chance(cfg_bg_pct[src]) != 0;
    req.mclass = write ? cfg_wr_class[src] : cfg_class[src];
    tenant = (write && cfg_wr_tenant[src] != -2) ? cfg_wr_tenant[src] : cfg_tenant[src];
    req.tenant = (tenant < 0) ? TENANT_W'($urandom_range(NUM_TENANTS - 1, 0)) : TENANT_W'(tenant);
    len_max = (write && cfg_wr_len_max[src] > 0) ? cfg_wr_len_max[src] : cfg_len_max[src];
    len_min = (write && cfg_wr_len_max[src] > 0) ? cfg_wr_len_min[src] : cfg_len_min[src];
    if (req.bg && len_max > BG_BURST_MAX) len_max = BG_BURST_MAX;
    if (!req.bg && chance(cfg_long_pct) != 0) len_max = MEM_BURST_MAX;
    req.len = MEM_LEN_W'($urandom_range(len_max - 1, (len_min > len_max) ? len_max - 1 :
                                        len_min - 1));
    req.addr = {$urandom(), 6'd0};
    req.addr[DRAM_ADDR_W-1] = chance(cfg_err_pct) != 0;
    req.ctx = ctx;
    return req;
  endfunction

  task automatic reset_requesters();
    for (int src = 0; src < NUM_SRC; src++) begin
      rd_out[src].delete();
      wr_out[src].delete();
    end
    for (int stream = 0; stream < NUM_MEM_SRC; stream++) wq[stream].delete();
    rd_valid <= '0;
    wr_valid <= '0;
    wdata_valid <= '0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        // read handshake and next read
        if (rd_valid[src] && rd_ready[src]) begin
          rd_track_t track;
          track.addr = rd_req[src].addr;
          track.len = int'(rd_req[src].len);
          track.next_beat = 0;
          track.err = rd_req[src].addr[DRAM_ADDR_W-1];
          rd_out[src][int'(rd_req[src].ctx)] = track;
        end
        if ((!rd_valid[src] || rd_ready[src]) && traffic_on && chance(cfg_rd_pct[src]) != 0 &&
            (cfg_rd_flight_max[src] == 0 || rd_out[src].num() < cfg_rd_flight_max[src])) begin
          rd_req[src] <= make_req(src, next_ctx[src]);
          rd_valid[src] <= 1'b1;
          next_ctx[src] = next_ctx[src] + 1'b1;
        end else if (rd_ready[src]) begin
          rd_valid[src] <= 1'b0;
        end

        // write handshake, its beats, and next write
        if (wr_valid[src] && wr_ready[src]) begin
          wr_track_t track;
          granted_wr_t grant;
          grant.addr = wr_req[src].addr;
          grant.len = int'(wr_req[src].len);
          grant.user = '{mclass: wr_req[src].mclass, bg: wr_req[src].bg,
                         tenant: wr_req[src].tenant};
          grant.path = src;
          granted_wr.push_back(grant);
          track.addr = wr_req[src].addr;
          track.err = wr_req[src].addr[DRAM_ADDR_W-1];
          wr_out[src][int'(wr_req[src].ctx)] = track;
          for (int beat = 0; beat <= int'(wr_req[src].len); beat++) begin
            mem_wdata_t word;
            word.data = pattern(wr_req[src].addr, beat, 1'b1);
            word.strb = '1;
            word.last = (beat == int'(wr_req[src].len));
            wq[stream_of(src)].push_back(word);
          end
        end
        if ((!wr_valid[src] || wr_ready[src]) && traffic_on && src < NUM_WR &&
            chance(cfg_wr_pct[src]) != 0 &&
            (cfg_wr_flight_max[src] == 0 || wr_out[src].num() < cfg_wr_flight_max[src])) begin
          wr_req[src] <= make_req(src, next_ctx[src], 1'b1);
          wr_valid[src] <= 1'b1;
          next_ctx[src] = next_ctx[src] + 1'b1;
        end else if (wr_ready[src]) begin
          wr_valid[src] <= 1'b0;
        end

        if (src < NUM_MEM_SRC) begin
          if (wdata_valid[src] && wdata_ready[src]) begin
            void'(wq[src].pop_front());
          end
          if (wq[src].size() != 0) begin
            wdata[src] <= wq[src][0];
            wdata_valid[src] <= 1'b1;
          end else begin
            wdata_valid[src] <= 1'b0;
          end
        end

        // returned read beats
        if (rdata_valid[src]) begin
          int ctx;
          ctx = int'(rdata.ctx);
          if (!rd_out[src].exists(ctx)) begin
            fail($sformatf("source %0d got a beat for unknown ctx %0d", src, ctx));
          end else begin
            rd_track_t track;
            track = rd_out[src][ctx];
            if (int'(rdata.beat) != track.next_beat)
              fail(
                  $sformatf(
                  "source %0d ctx %0d beat %0d, expected %0d", src, ctx, rdata.beat, track.next_beat
                  ));
            if (rdata.data != pattern(track.addr, track.next_beat, 1'b0))
              fail($sformatf("source %0d ctx %0d beat %0d data mismatch", src, ctx, rdata.beat));
            if (rdata.resp != (track.err ? RESP_SLVERR : RESP_OKAY))
              fail($sformatf("source %0d ctx %0d resp %0d", src, ctx, rdata.resp));
            if (track.err) err_seen++;
            if (rdata.last != (track.next_beat == track.len))
              fail($sformatf("source %0d ctx %0d last flag wrong", src, ctx));
            track.next_beat++;
            if (rdata.last) begin
              rd_out[src].delete(ctx);
              rd_done[src]++;
            end else begin
              rd_out[src][ctx] = track;
            end
          end
        end

        // write responses
        if (b_valid[src]) begin
          int ctx;
          ctx = int'(bresp.ctx);
          if (!wr_out[src].exists(ctx)) begin
            fail($sformatf("source %0d got a B for unknown ctx %0d", src, ctx));
          end else begin
            if (bresp.resp != (wr_out[src][ctx].err ? RESP_SLVERR : RESP_OKAY))
              fail($sformatf("source %0d write ctx %0d resp %0d", src, ctx, bresp.resp));
            if (wr_out[src][ctx].err) err_seen++;
            wr_out[src].delete(ctx);
            wr_done[src]++;
          end
        end
      end
      if ($countones(rdata_valid) > 1) fail("two requesters got the same R beat");
      if ($countones(b_valid) > 1) fail("two requesters got the same B");
    end
  end

  // AXI slave with reordering, interleaving and backpressure
  typedef struct {
    bit busy;
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    int beat;
    longint due;
    mem_user_t user;
  } slave_rd_t;

  typedef struct {
    bit busy;
    bit data_done;
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    longint due;
    mem_user_t user;
  } slave_wr_t;

  slave_rd_t srd[NUM_RD_SLOTS];
  slave_wr_t swr[NUM_WR_SLOTS];
  int aw_order[$];
  granted_wr_t written[$];
  int w_beat;
  int w_ahead_of_aw;
  int hot_w_bursts;
  int w_stream_switches;
  int hot_tenant_switches;
  int last_w_stream;
  int last_hot_tenant;

  // Port monitors
  longint port_rd_beats[NUM_TENANTS];
  longint port_wr_beats[NUM_TENANTS];
  longint cnt_rd_seen[NUM_TENANTS];
  longint cnt_wr_seen[NUM_TENANTS];
  longint bg_beats_total;
  longint aw_offered;
  longint aw_taken;
  int bg_ring[BG_WINDOW];
  int bg_window_sum;
  int bg_window_max;
  int data_rd_outstanding;
  int data_rd_max;
  int meta_while_full;
  int meta_max_wait;
  longint meta_valid_since[NUM_SRC];
  bit measure_on;

  task automatic reset_slave();
    for (int id = 0; id < NUM_RD_SLOTS; id++) srd[id].busy = 1'b0;
    for (int id = 0; id < NUM_WR_SLOTS; id++) swr[id].busy = 1'b0;
    aw_order.delete();
    granted_wr.delete();
    written.delete();
    w_beat = 0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    arready <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    for (int slot = 0; slot < BG_WINDOW; slot++) bg_ring[slot] = 0;
    bg_window_sum = 0;
    data_rd_outstanding = 0;
  endtask

  function automatic int addr_ready_pct();
    return (cfg_addr_ready_pct < 0) ? cfg_ready_pct : cfg_addr_ready_pct;
  endfunction

  function automatic longint delay(mem_user_t user, bit write = 1'b0);
    longint value;
    if (write && cfg_wr_lat_max > 0) value = longint'($urandom_range(cfg_wr_lat_max, cfg_wr_lat_min));
    else value = longint'($urandom_range(cfg_lat_max, cfg_lat_min));
    if (user.mclass == CLASS_META && !user.bg && cfg_meta_lat > 0) value = longint'(cfg_meta_lat);
    if (user.bg && cfg_bg_lat_max > 0) value += longint'($urandom_range(cfg_bg_lat_max, 0));
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int bg_now;
      bg_now = 0;

      // AR
      if (arvalid && arready) begin
        int id;
        mem_user_t user;
        id = int'(arid);
        user = mem_user_t'(aruser);
        if (srd[id].busy) fail($sformatf("AR reuses busy read ID %0d", id));
        if (arsize != 3'd6 || arburst != 2'(BURST_INCR)) fail("AR size or burst wrong");
        srd[id].busy = 1'b1;
        srd[id].addr = araddr;
        srd[id].len = int'(arlen);
        srd[id].beat = 0;
        srd[id].user = user;
        srd[id].due = cycle + delay(user);
        if (user.mclass == CLASS_DATA) data_rd_outstanding++;
        if (data_rd_outstanding > data_rd_max) data_rd_max = data_rd_outstanding;
        if (user.mclass == CLASS_META && !user.bg && data_rd_outstanding >= 44) meta_while_full++;
      end
      arready <= chance(addr_ready_pct()) != 0;

      // R
      if (rvalid) begin
        int id;
        id = int'(rid);
        if (!rready) fail("RREADY low with a beat offered");
        if (measure_on) port_rd_beats[srd[id].user.tenant]++;
        if (srd[id].user.bg) bg_now++;
        srd[id].beat++;
        if (rlast) begin
          srd[id].busy = 1'b0;
          if (srd[id].user.mclass == CLASS_DATA) data_rd_outstanding--;
        end
      end
      begin
        int ready_ids[$];
        ready_ids.delete();
        for (int id = 0; id < NUM_RD_SLOTS; id++) begin
          if (srd[id].busy && srd[id].due <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0 && chance(cfg_rvalid_pct) != 0) begin
          int id;
          id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
          rvalid <= 1'b1;
          rid <= MEM_ID_W'(id);
          rdata_bus <= pattern(srd[id].addr, srd[id].beat, 1'b0);
          rresp <= srd[id].addr[DRAM_ADDR_W-1] ? 2'(RESP_SLVERR) : 2'(RESP_OKAY);
          rlast <= (srd[id].beat == srd[id].len);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // AW
      if (awvalid && awready) begin
        int id;
        id = int'(awid);
        if (id >= NUM_WR_SLOTS || swr[id].busy) fail($sformatf("AW uses bad write ID %0d", id));
        if (awsize != 3'd6 || awburst != 2'(BURST_INCR)) fail("AW size or burst wrong");
        swr[id].busy = 1'b1;
        swr[id].data_done = 1'b0;
        swr[id].addr = awaddr;
        swr[id].len = int'(awlen);
        swr[id].user = mem_user_t'(awuser);
        aw_order.push_back(id);
      end
      awready <= chance(addr_ready_pct()) != 0 && (!cfg_aw_after_w || written.size() != 0);
      if (measure_on) begin
        aw_offered += longint'(awready);
        aw_taken += longint'(awvalid && awready);
      end

      // W
      if (wvalid && wready) begin
        if (granted_wr.size() == 0) begin
          fail("W beat with no granted write");
        end else begin
          granted_wr_t head;
          head = granted_wr[0];
          if (wdata_bus != pattern(head.addr, w_beat, 1'b1) || wstrb != '1)
            fail($sformatf("W data mismatch at 0x%09h beat %0d", head.addr, w_beat));
          if (wlast != (w_beat == head.len)) fail("WLAST wrong");
          if (measure_on) port_wr_beats[head.user.tenant]++;
          if (head.user.bg) bg_now++;
          if (aw_order.size() == 0) w_ahead_of_aw++;
          if (w_beat == head.len) begin
            if (stream_of(head.path) == int'(SRC_HOT)) begin
              hot_w_bursts++;
              if (last_hot_tenant >= 0 && last_hot_tenant != int'(head.user.tenant))
                hot_tenant_switches++;
              last_hot_tenant = int'(head.user.tenant);
            end
            if (last_w_stream >= 0 && last_w_stream != stream_of(head.path)) w_stream_switches++;
            last_w_stream = stream_of(head.path);
            w_beat = 0;
            written.push_back(head);
            void'(granted_wr.pop_front());
          end else begin
            w_beat++;
          end
        end
      end
      wready <= chance(cfg_ready_pct) != 0;

      // Pair each AW with its burst of W data
      while (aw_order.size() != 0 && written.size() != 0) begin
        int id;
        id = aw_order.pop_front();
        if (swr[id].addr != written[0].addr || swr[id].len != written[0].len ||
            swr[id].user != written[0].user)
          fail($sformatf("AW ID %0d does not match the W burst in its place", id));
        swr[id].data_done = 1'b1;
        swr[id].due = cycle + delay(swr[id].user, 1'b1);
        void'(written.pop_front());
      end

      // B
      if (bvalid) begin
        if (!bready) fail("BREADY low with a response offered");
        swr[int'(bid)].busy = 1'b0;
      end
      begin
        int ready_ids[$];
        ready_ids.delete();
        for (int id = 0; id < NUM_WR_SLOTS; id++) begin
          if (swr[id].busy && swr[id].data_done && swr[id].due <= cycle &&
              !(bvalid && int'(bid) == id))
            ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0 && chance(cfg_b_pct) != 0) begin
          int id;
          id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
          bvalid <= 1'b1;
          bid <= MEM_ID_W'(id);
          bresp_bus <= swr[id].addr[DRAM_ADDR_W-1] ? 2'(RESP_SLVERR) : 2'(RESP_OKAY);
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Background beats in every sliding window of 4,096 cycles
      bg_beats_total += bg_now;
      bg_window_sum += bg_now - bg_ring[cycle%BG_WINDOW];
      bg_ring[cycle%BG_WINDOW] = bg_now;
      if (bg_window_sum > bg_window_max) bg_window_max = bg_window_sum;
      if (bg_window_sum > int'(bg_share))
        fail($sformatf(
             "%0d background beats in a 4,096-cycle window, share %0d", bg_window_sum, bg_share));

      // Beat counters
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (measure_on && cnt_rd_beats[tenant]) cnt_rd_seen[tenant]++;
        if (measure_on && cnt_wr_beats[tenant]) cnt_wr_seen[tenant]++;
      end

      // Metadata wait
      for (int src = 0; src < NUM_SRC; src++) begin
        if (rd_valid[src] && rd_req[src].mclass == CLASS_META && !rd_req[src].bg) begin
          if (meta_valid_since[src] < 0) meta_valid_since[src] = cycle;
          if (rd_ready[src]) begin
            if (int'(cycle - meta_valid_since[src]) > meta_max_wait)
              meta_max_wait = int'(cycle - meta_valid_since[src]);
            meta_valid_since[src] = -1;
          end
        end else begin
          meta_valid_since[src] = -1;
        end
      end
    end
  end

  // No deficit above one quantum of the weight it was computed from
  // Sampled at the falling edge, away from the phases' weight writes at the rising edge.
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_before;
  int clamp_checked = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (longint'(dut.u_drr.deficit_r[tenant]) > quantum_of(weight_before[tenant]))
          fail($sformatf("tenant %0d deficit %0d above its quantum %0d", tenant,
                         int'(dut.u_drr.deficit_r[tenant]), quantum_of(weight_before[tenant])));
      end
      clamp_checked++;
    end
    weight_before = weight;
  end

  // Coverage of the arbiter's rarer moves
  int starved_advances = 0;
  int borrow_grants = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_drr.starved && dut.u_drr.advance) starved_advances++;
    if (rst_n && dut.rd_grant_valid && !dut.allow[dut.rd_grant_req.tenant]) borrow_grants++;
  end

  // Within a tenant, a background request is granted over a foreground candidate only in the
  // tenant's background turn
  int bg_beside_fg = 0;
  int bg_turn_grants = 0;
  always @(posedge clk) begin
    if (rst_n && dut.rd_grant_valid && dut.rd_grant_req.bg && dut.bg_first[dut.rd_grant_req.tenant])
      bg_turn_grants++;
    if (rst_n && dut.wr_grant_valid && dut.wr_grant_req.bg &&
        dut.bg_first[dut.wr_grant_req.tenant])
      bg_turn_grants++;
    if (rst_n && dut.rd_grant_valid && dut.rd_grant_req.bg &&
        !dut.bg_first[dut.rd_grant_req.tenant]) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (rd_valid[src] && !rd_req[src].bg && rd_req[src].tenant == dut.rd_grant_req.tenant)
          bg_beside_fg++;
        if (dut.u_rd_issue.candidate[src] && !rd_req[src].bg &&
            rd_req[src].tenant == dut.rd_grant_req.tenant) begin
          fail($sformatf("background read of tenant %0d granted over source %0d's foreground read",
                         dut.rd_grant_req.tenant, src));
        end
      end
    end
    if (rst_n && dut.wr_grant_valid && dut.wr_grant_req.bg &&
        !dut.bg_first[dut.wr_grant_req.tenant]) begin
      for (int src = 0; src < NUM_WR; src++) begin
        if (dut.u_wr_issue.candidate[src] && !wr_req[src].bg &&
            wr_req[src].tenant == dut.wr_grant_req.tenant) begin
          fail($sformatf("background write of tenant %0d granted over source %0d's foreground write",
                         dut.wr_grant_req.tenant, src));
        end
      end
    end
  end

  // Grant and background bounds of the interface specification (Tenant isolation). R is taken
  // as the slave's longest latency plus a margin for its random B and ready delays.
  localparam int BG_EVERY = int'(tb_bounds_pkg::BG_TURN);
  localparam int DRAIN = int'(tb_bounds_pkg::BG_DRAIN);

  function automatic longint quantum_of(logic [WEIGHT_W-1:0] value);
    return tb_bounds_pkg::quantum(int'(value));
  endfunction

  function automatic tb_bounds_pkg::weights_t weights_now();
    tb_bounds_pkg::weights_t weights;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) weights[tenant] = int'(weight[tenant]);
    return weights;
  endfunction

  function automatic longint grant_bound(int tenant);
    return tb_bounds_pkg::grant_bound(weights_now(), tenant);
  endfunction

  function automatic longint bg_bound(int tenant);
    longint latency = longint'(cfg_lat_max + cfg_bg_lat_max + 200);
    return tb_bounds_pkg::background_bound(weights_now(), tenant, latency, latency);
  endfunction

  // Each background request's wait from valid to grant, and the foreground grant cycles of its
  // tenant while it stays ready
  longint bg_since[2][NUM_SRC];
  longint bg_wait_max[NUM_TENANTS];
  longint bg_wait_sum[NUM_TENANTS];
  longint bg_grants[NUM_TENANTS];
  int fg_run[2][NUM_SRC];
  int fg_run_max;

  task automatic clear_bg_waits();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      bg_wait_max[tenant] = 0;
      bg_wait_sum[tenant] = 0;
      bg_grants[tenant] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        bg_since[0][src] = -1;
        bg_since[1][src] = -1;
      end
      for (int src = 0; src < NUM_SRC; src++) begin
        fg_run[0][src] = 0;
        fg_run[1][src] = 0;
      end
    end else begin
      logic [1:0][NUM_SRC-1:0] bg_ready;
      logic [NUM_TENANTS-1:0] fg_granted;
      logic [NUM_TENANTS-1:0] bg_granted;
      bg_ready = '0;
      fg_granted = '0;
      bg_granted = '0;
      for (int src = 0; src < NUM_SRC; src++) begin
        for (int write = 0; write < 2; write++) begin
          logic valid;
          logic ready;
          logic granted;
          mem_req_t req;
          if (write == 1 && src >= NUM_WR) continue;
          valid = write ? wr_valid[src] : rd_valid[src];
          req = write ? wr_req[src] : rd_req[src];
          granted = valid && (write ? wr_ready[src] : rd_ready[src]);
          ready = write ? dut.u_wr_issue.ready_ok[src] : dut.u_rd_issue.ready_ok[src];
          if (valid && req.bg) begin
            if (ready) bg_ready[write][src] = 1'b1;
            if (bg_since[write][src] < 0) bg_since[write][src] = cycle;
          end
          if (granted) begin
            if (req.bg) begin
              longint waited;
              longint bound;
              bg_granted[req.tenant] = 1'b1;
              waited = cycle - bg_since[write][src];
              bound = bg_bound(int'(req.tenant));
              bg_grants[req.tenant]++;
              bg_wait_sum[req.tenant] += waited;
              if (waited > bg_wait_max[req.tenant]) bg_wait_max[req.tenant] = waited;
              if (waited > bound)
                fail($sformatf("background %s of tenant %0d on source %0d waited %0d cycles, bound %0d",
                               write ? "write" : "read", req.tenant, src, waited, bound));
            end else begin
              fg_granted[req.tenant] = 1'b1;
            end
            bg_since[write][src] = -1;
          end
        end
      end
      for (int src = 0; src < NUM_SRC; src++) begin
        for (int write = 0; write < 2; write++) begin
          int tenant;
          if (write == 1 && src >= NUM_WR) continue;
          tenant = int'(write ? wr_req[src].tenant : rd_req[src].tenant);
          if (!bg_ready[write][src] || bg_granted[tenant]) begin
            fg_run[write][src] = 0;
          end else if (fg_granted[tenant] && !bg_granted[tenant]) begin
            fg_run[write][src]++;
            if (fg_run[write][src] > fg_run_max) fg_run_max = fg_run[write][src];
            if (fg_run[write][src] > BG_EVERY)
              fail($sformatf("tenant %0d had %0d foreground grant cycles while its background %s on source %0d stayed ready",
                             tenant, fg_run[write][src], write ? "write" : "read", src));
          end
        end
      end
    end
  end

  task automatic report_bg_waits(string phase);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      $display("%s: tenant %0d background grants %0d, wait mean %0.1f, max %0d, bound %0d", phase,
               tenant, bg_grants[tenant],
               (bg_grants[tenant] == 0) ? 0.0 : real'(bg_wait_sum[tenant]) / real'(bg_grants[tenant]),
               bg_wait_max[tenant], bg_bound(tenant));
    end
  endtask

  // A tenant that has borrowed down to the debt limit borrows no more until its next refill
  int debt_limit_cycles = 0;
  int debt_exact_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (int'(dut.u_drr.deficit_r[tenant]) <= -imc_memport_pkg::DEBT_MAX) begin
          debt_limit_cycles++;
          if (int'(dut.u_drr.deficit_r[tenant]) == -imc_memport_pkg::DEBT_MAX) debt_exact_cycles++;
          if (dut.u_drr.o_borrow[tenant])
            fail($sformatf("tenant %0d may still borrow at deficit %0d, at or past the debt limit", tenant,
                           int'(dut.u_drr.deficit_r[tenant])));
        end
      end
    end
  end

  // Grant bound of the interface specification (Tenant isolation). The bound checker of the
  // top-level tests is bound into the port (a_grant_bound and the background bounds), and its
  // wait counters give the longest waits printed here.
  longint ready_wait_max[NUM_TENANTS];
  longint ready_wait_longest = 0;
  longint ready_wait_longest_bound = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        longint waited;
        waited = longint'(dut.u_props.waited[tenant]);
        if (waited > ready_wait_max[tenant]) ready_wait_max[tenant] = waited;
        if (waited > ready_wait_longest) begin
          ready_wait_longest = waited;
          ready_wait_longest_bound = grant_bound(tenant);
        end
      end
    end
  end

  task automatic report_grant_waits(string phase);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      $display("%s: tenant %0d longest wait while ready %0d cycles, bound N = %0d", phase, tenant,
               ready_wait_max[tenant], grant_bound(tenant));
    end
  endtask

  // Cycles in which the turn stays with a tenant that has nothing pending, only bursts in flight
  int turn_held_in_flight;
  always @(posedge clk) begin
    if (rst_n && !dut.u_drr.i_pending[dut.u_drr.turn_r] &&
        dut.u_drr.flight_r[dut.u_drr.turn_r] != 0 && !dut.u_drr.advance)
      turn_held_in_flight++;
  end

  // Every R beat reaches its requester in the next cycle, and a read granted while the AR
  // queue is empty is offered on AR in the next cycle
  logic r_beat_last_cycle = 1'b0;
  logic rd_grant_to_empty = 1'b0;
  int r_to_requester_checked = 0;
  int grant_to_ar_checked = 0;
  always @(posedge clk) begin
    if (rst_n && r_beat_last_cycle) begin
      r_to_requester_checked++;
      if (rdata_valid == '0) fail("an R beat did not reach its requester in the next cycle");
    end
    if (rst_n && !r_beat_last_cycle && rdata_valid != '0)
      fail("read data handed on with no R beat in the cycle before");
    if (rst_n && rd_grant_to_empty) begin
      grant_to_ar_checked++;
      if (!arvalid) fail("a read granted to an empty AR queue was not offered in the next cycle");
    end
    r_beat_last_cycle <= rst_n && rvalid && rready;
    rd_grant_to_empty <= rst_n && (rd_valid & rd_ready) != '0 && !arvalid;
  end

  // o_idle is low while a slot is busy, from the grant to the last R beat or the B
  int slots_busy = 0;
  int idle_checked = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      slots_busy <= 0;
    end else begin
      int change;
      change = $countones(rd_valid & rd_ready) + $countones(wr_valid & wr_ready) -
          int'(rvalid && rready && rlast) - int'(bvalid && bready);
      if (slots_busy != 0) begin
        idle_checked++;
        if (idle) fail($sformatf("o_idle high with %0d slots busy", slots_busy));
      end
      slots_busy <= slots_busy + change;
    end
  end

  // Nothing is accepted during reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && $past(
            !rst_n
        ) && (rd_ready != '0 || wr_ready != '0 || wdata_ready != '0 || rready || bready ||
              arvalid || awvalid || wvalid))
      fail("a handshake signal is asserted during reset");
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "FAIL: watchdog");
    end
  end

  // Phase helpers
  task automatic quiet_all();
    for (int src = 0; src < NUM_SRC; src++) begin
      cfg_rd_pct[src] = 0;
      cfg_wr_pct[src] = 0;
      cfg_tenant[src] = -1;
      cfg_wr_tenant[src] = -2;
      cfg_bg_pct[src] = 0;
      cfg_len_max[src] = 4;
      cfg_len_min[src] = 1;
      cfg_rd_flight_max[src] = 0;
      cfg_wr_flight_max[src] = 0;
    end
    for (int src = 0; src < NUM_SRC; src++) begin
      cfg_wr_len_max[src] = 0;
      cfg_wr_len_min[src] = 1;
    end
    cfg_class[SRC_XLAT] = CLASS_META;
    cfg_class[SRC_ALLOC] = CLASS_META;
    cfg_class[SRC_MIGR] = CLASS_MIGR;
    cfg_wr_class[SRC_XLAT] = CLASS_META;
    cfg_wr_class[SRC_ALLOC] = CLASS_META;
    cfg_wr_class[SRC_MIGR] = CLASS_MIGR;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cfg_class[SRC_FILL+tenant] = CLASS_META;
      cfg_tenant[SRC_FILL+tenant] = tenant;
      cfg_wr_class[SRC_HOT_WR+tenant] = CLASS_DATA;
      cfg_class[SRC_HOT_RD+tenant] = CLASS_DATA;
      cfg_tenant[SRC_HOT_RD+tenant] = tenant;
    end
    cfg_long_pct = 0;
    cfg_err_pct = 0;
    cfg_ready_pct = 100;
    cfg_addr_ready_pct = -1;
    cfg_rvalid_pct = 100;
    cfg_b_pct = 50;
    cfg_lat_min = 20;
    cfg_lat_max = 80;
    cfg_wr_lat_min = 0;
    cfg_wr_lat_max = 0;
    cfg_bg_lat_max = 0;
    cfg_meta_lat = 0;
    cfg_aw_after_w = 1'b0;
  endtask

  // Hot reads and writes of one tenant on its own paths
  task automatic hot_traffic(int tenant, int rd_pct, int wr_pct, int len_min, int len_max);
    cfg_rd_pct[SRC_HOT_RD+tenant] = rd_pct;
    cfg_len_min[SRC_HOT_RD+tenant] = len_min;
    cfg_len_max[SRC_HOT_RD+tenant] = len_max;
    cfg_wr_pct[SRC_HOT_WR+tenant] = wr_pct;
    cfg_wr_len_min[SRC_HOT_WR+tenant] = len_min;
    cfg_wr_len_max[SRC_HOT_WR+tenant] = len_max;
  endtask

  // The tables are cleared at the falling edge, so no clocked block of this cycle still
  // records a handshake or a beat into them afterwards.
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    traffic_on = 1'b0;
    @(negedge clk);
    reset_requesters();
    reset_slave();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) ready_wait_max[tenant] = 0;
    turn_held_in_flight = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic clear_measure();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      port_rd_beats[tenant] = 0;
      port_wr_beats[tenant] = 0;
      cnt_rd_seen[tenant] = 0;
      cnt_wr_seen[tenant] = 0;
    end
    aw_offered = 0;
    aw_taken = 0;
  endtask

  function automatic int outstanding();
    int total;
    total = 0;
    for (int src = 0; src < NUM_SRC; src++) begin
      total += rd_out[src].num() + wr_out[src].num() + int'(rd_valid[src]) + int'(wr_valid[src]);
    end
    return total;
  endfunction

  task automatic drain(string phase);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while ((outstanding() != 0 || !idle) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding() != 0)
      fail($sformatf("%s: %0d requests never completed", phase, outstanding()));
    repeat (4) @(posedge clk);
    if (!idle) fail($sformatf("%s: o_idle low after drain", phase));
  endtask

  task automatic check_counters(string phase);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (cnt_rd_seen[tenant] != port_rd_beats[tenant] ||
          cnt_wr_seen[tenant] != port_wr_beats[tenant])
        fail($sformatf(
             "%s: tenant %0d beat counters %0d/%0d, port saw %0d/%0d",
             phase,
             tenant,
             cnt_rd_seen[tenant],
             cnt_wr_seen[tenant],
             port_rd_beats[tenant],
             port_wr_beats[tenant]
             ));
    end
  endtask

  // Beats of each tenant, reads and writes together, over a window after a warm-up
  task automatic run_window(string phase, int warmup, int cycles);
    traffic_on = 1'b1;
    repeat (warmup) @(posedge clk);
    clear_measure();
    measure_on = 1'b1;
    repeat (cycles) @(posedge clk);
    measure_on = 1'b0;
    drain(phase);
  endtask

  function automatic longint window_beats();
    longint total;
    total = 0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      total += port_rd_beats[tenant] + port_wr_beats[tenant];
    end
    return total;
  endfunction

  // Each tenant's share of the window's beats, checked when a tolerance is given against its
  // weight's share or, for tenants limited by equal requests in flight, against an equal share
  task automatic report_shares(string phase, real tolerance, bit equal = 1'b0);
    longint total;
    int weight_sum;
    total = window_beats();
    weight_sum = 0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      weight_sum += (weight[tenant] == 0) ? 1 : int'(weight[tenant]);
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      real share;
      real expected;
      share = 100.0 * real'(port_rd_beats[tenant] + port_wr_beats[tenant]) / real'(total);
      expected = 100.0 * real'((weight[tenant] == 0) ? 1 : int'(weight[tenant])) /
          real'(weight_sum);
      if (equal) expected = 100.0 / real'(NUM_TENANTS);
      $display("%s: tenant %0d weight %0d beats %0d (read %0d, write %0d) share %0.2f%% expected %0.2f%%",
               phase, tenant, weight[tenant], port_rd_beats[tenant] + port_wr_beats[tenant],
               port_rd_beats[tenant], port_wr_beats[tenant], share, expected);
      if (tolerance > 0.0 && (share < expected - tolerance || share > expected + tolerance))
        fail($sformatf("%s: tenant %0d share %0.2f%% outside %0.2f%% +- %0.0f", phase, tenant,
                       share, expected, tolerance));
    end
    $display("%s: %0d beats, the turn held %0d cycles by a tenant with only bursts in flight",
             phase, total, turn_held_in_flight);
  endtask

  // Phases
  task automatic phase_random(int cycles);
    quiet_all();
    for (int src = 0; src < NUM_SRC; src++) begin
      cfg_rd_pct[src] = 30;
      cfg_wr_pct[src] = 20;
      cfg_bg_pct[src] = (src >= SRC_FILL) ? 0 : 30;
      cfg_len_max[src] = (src >= SRC_FILL && src < SRC_HOT_RD) ? 1 : 8;
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 30, 20, 1, 8);
    cfg_long_pct = 5;
    cfg_err_pct = 5;
    cfg_ready_pct = 70;
    cfg_rvalid_pct = 80;
    cfg_lat_min = 5;
    cfg_lat_max = 200;
    cfg_bg_lat_max = 300;
    weight = {4'd3, 4'd0, 4'd7, 4'd1};
    bg_share = 13'd256;
    clear_measure();
    measure_on = 1'b1;
    traffic_on = 1'b1;
    repeat (cycles / 2) @(posedge clk);
    cfg_aw_after_w = 1'b1;
    repeat (cycles / 2) @(posedge clk);
    drain("random");
    cfg_aw_after_w = 1'b0;
    measure_on = 1'b0;
    check_counters("random");
    if (err_seen == 0) fail("random: no error response seen");
    if (w_ahead_of_aw == 0) fail("random: no W beat crossed ahead of its AW");
    $display("random: reads %0d %0d %0d %0d, writes %0d %0d %0d %0d, errors passed %0d",
             rd_done[0], rd_done[1], rd_done[2], rd_done[3], wr_done[0], wr_done[1], wr_done[2],
             wr_done[3], err_seen);
    $display("random: W beats ahead of their AW %0d", w_ahead_of_aw);
    $display("random: %0d background reads granted beside a foreground read of their tenant",
             bg_beside_fg);
    if (bg_beside_fg == 0) fail("random: no background read met a foreground one of its tenant");
  endtask

  task automatic phase_reserve(int cycles);
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 100, 0, 1, 2);
    cfg_rd_pct[SRC_ALLOC] = 2;
    cfg_len_max[SRC_ALLOC] = 1;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cfg_rd_pct[SRC_FILL+tenant] = 1;
      cfg_len_max[SRC_FILL+tenant] = 1;
    end
    cfg_lat_min = 600;
    cfg_lat_max = 800;
    cfg_meta_lat = 30;
    weight = {4'd1, 4'd1, 4'd1, 4'd1};
    bg_share = 13'd256;
    meta_while_full = 0;
    data_rd_max = 0;
    meta_max_wait = 0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain("reserve");
    $display("reserve: data reads in flight at most %0d", data_rd_max);
    $display("reserve: metadata reads issued with every data slot busy %0d, longest wait %0d",
             meta_while_full, meta_max_wait);
    if (meta_while_full < 10) fail("reserve: metadata did not pass the full data slots");
    if (meta_max_wait > 64) fail("reserve: metadata waited more than 64 cycles");
  endtask

  task automatic phase_drr(int cycles, logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weights, int wr_pct);
    quiet_all();
    for (int src = 0; src < NUM_SHARED; src++) begin
      cfg_rd_pct[src] = 100;
      cfg_wr_pct[src] = wr_pct;
      cfg_tenant[src] = src;
      cfg_class[src] = CLASS_DATA;
      cfg_wr_class[src] = CLASS_DATA;
      cfg_len_max[src] = 8;
    end
    hot_traffic(NUM_TENANTS - 1, 100, wr_pct, 1, 8);
    cfg_lat_min = 30;
    cfg_lat_max = 60;
    weight = weights;
    bg_share = 13'd256;
    run_window("drr", 2000, cycles);
    report_shares("drr", 3.0);
  endtask

  task automatic phase_background(int cycles, int share);
    int bg_floor;
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 60, 30, 1, 8);
    cfg_rd_pct[SRC_MIGR] = 50;
    cfg_wr_pct[SRC_MIGR] = 50;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_len_max[SRC_MIGR] = 16;
    cfg_rd_pct[SRC_XLAT] = 10;
    cfg_bg_pct[SRC_XLAT] = 50;
    cfg_len_max[SRC_XLAT] = 1;
    cfg_rd_pct[SRC_ALLOC] = 10;
    cfg_wr_pct[SRC_ALLOC] = 10;
    cfg_bg_pct[SRC_ALLOC] = 100;
    cfg_len_max[SRC_ALLOC] = 1;
    cfg_ready_pct = 80;
    cfg_lat_min = 20;
    cfg_lat_max = 100;
    cfg_bg_lat_max = 1500;
    weight = {4'd2, 4'd2, 4'd2, 4'd2};
    bg_share = BG_SHARE_W'(share);
    bg_beats_total = 0;
    bg_window_max = 0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain("background");
    // at least half the share must have been used over the phase
    bg_floor = (cycles / BG_WINDOW) * share / 2;
    $display("background: share %0d, busiest window %0d, %0d beats in %0d cycles", share,
             bg_window_max, bg_beats_total, cycles);
    if (int'(bg_beats_total) < bg_floor)
      fail($sformatf("background: only %0d beats, expected at least %0d", bg_beats_total, bg_floor
           ));
  endtask

  // Tenant 0 sends only background reads against a share of 16, so it is blocked by the
  // limiter at almost every turn. The others must keep the port busy in their own ratio.
  task automatic phase_blocked(int cycles);
    longint total;
    longint others;
    quiet_all();
    cfg_rd_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 0;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_len_max[SRC_MIGR] = 16;
    for (int src = SRC_XLAT; src <= SRC_ALLOC; src++) begin
      cfg_rd_pct[src] = 100;
      cfg_tenant[src] = src + 1;
      cfg_class[src] = CLASS_DATA;
      cfg_len_max[src] = 8;
    end
    hot_traffic(3, 100, 0, 1, 8);
    cfg_lat_min = 30;
    cfg_lat_max = 60;
    weight = {4'd3, 4'd2, 4'd1, 4'd4};
    bg_share = 13'd16;
    traffic_on = 1'b1;
    repeat (2000) @(posedge clk);
    clear_measure();
    measure_on = 1'b1;
    repeat (cycles) @(posedge clk);
    measure_on = 1'b0;
    drain("blocked");
    total = 0;
    others = port_rd_beats[1] + port_rd_beats[2] + port_rd_beats[3];
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) total += port_rd_beats[tenant];
    $display("blocked: beats %0d %0d %0d %0d in %0d cycles", port_rd_beats[0], port_rd_beats[1],
             port_rd_beats[2], port_rd_beats[3], cycles);
    if (total < longint'(cycles) * 9 / 10) fail("blocked: the port fell below 0.9 beats per cycle");
    if (port_rd_beats[0] == 0) fail("blocked: the background tenant got nothing");
    for (int tenant = 1; tenant < NUM_TENANTS; tenant++) begin
      real share;
      real expected;
      share = 100.0 * real'(port_rd_beats[tenant]) / real'(others);
      expected = 100.0 * real'(tenant) / 6.0;
      if (share < expected - 3.0 || share > expected + 3.0)
        fail($sformatf(
             "blocked: tenant %0d share %0.2f%% outside %0.2f%% +- 3", tenant, share, expected));
    end
  endtask

  // Background reads and writes of one beat on a fast DRAM with a large share. The limiter
  // must not be what holds them back, so both channels admit a burst in most cycles.
  int bg_rd_admits;
  int bg_wr_admits;
  bit count_admits;
  always @(posedge clk) begin
    if (rst_n && count_admits) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (rd_valid[src] && rd_ready[src] && rd_req[src].bg) bg_rd_admits++;
        if (src < NUM_WR && wr_valid[src] && wr_ready[src] && wr_req[src].bg) bg_wr_admits++;
      end
    end
  end

  task automatic phase_bg_rate(int cycles);
    real rate;
    quiet_all();
    cfg_rd_pct[SRC_MIGR] = 100;
    cfg_wr_pct[SRC_MIGR] = 100;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 0;
    cfg_len_max[SRC_MIGR] = 1;
    cfg_lat_min = 2;
    cfg_lat_max = 4;
    cfg_b_pct = 100;
    weight = {4'd1, 4'd1, 4'd1, 4'd1};
    bg_share = 13'd8000;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    bg_rd_admits = 0;
    bg_wr_admits = 0;
    count_admits = 1'b1;
    repeat (cycles) @(posedge clk);
    count_admits = 1'b0;
    drain("bg rate");
    rate = real'(bg_rd_admits + bg_wr_admits) / real'(cycles);
    $display("bg rate: %0d background reads and %0d writes admitted in %0d cycles (%0.2f per cycle)",
             bg_rd_admits, bg_wr_admits, cycles, rate);
    if (rate < 1.5) fail($sformatf("bg rate: %0.2f background admissions per cycle, below 1.5", rate));
  endtask

  // One requester streams 16-beat background writes. Its W beats must cross the port back to
  // back, so neither the limiter nor the write path adds cycles between bursts.
  task automatic phase_bg_stream(int cycles);
    longint start_beats;
    longint beats;
    real rate;
    quiet_all();
    cfg_wr_pct[SRC_MIGR] = 100;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 0;
    cfg_len_min[SRC_MIGR] = 16;
    cfg_len_max[SRC_MIGR] = 16;
    cfg_lat_min = 2;
    cfg_lat_max = 4;
    cfg_b_pct = 100;
    weight = {4'd1, 4'd1, 4'd1, 4'd1};
    bg_share = 13'd8000;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    start_beats = bg_beats_total;
    repeat (cycles) @(posedge clk);
    beats = bg_beats_total - start_beats;
    rate = real'(beats) / real'(cycles);
    drain("bg stream");
    $display("bg stream: %0d background W beats of 16-beat bursts in %0d cycles (%0.3f per cycle)",
             beats, cycles, rate);
    if (rate < 0.99) fail($sformatf("bg stream: %0.3f W beats per cycle, below 0.99", rate));
  endtask

  // Tenant 0 saturates its foreground reads and writes while its own 16-beat migration bursts
  // wait, with the other tenants saturating theirs. Without the background turn the bursts
  // would wait as long as the foreground lasts.
  task automatic phase_turn(int cycles, logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weights);
    quiet_all();
    hot_traffic(0, 100, 100, 1, 8);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cfg_rd_pct[SRC_FILL+tenant] = 100;
      cfg_len_max[SRC_FILL+tenant] = 8;
    end
    cfg_rd_pct[SRC_MIGR] = 5;
    cfg_wr_pct[SRC_MIGR] = 5;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 0;
    cfg_len_min[SRC_MIGR] = 16;
    cfg_len_max[SRC_MIGR] = 16;
    cfg_lat_min = 20;
    cfg_lat_max = 40;
    weight = weights;
    bg_share = 13'd1024;
    clear_bg_waits();
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain("turn");
    report_bg_waits("turn");
    if (bg_grants[0] == 0) fail("turn: tenant 0's background was never granted");
    if (bg_wait_max[0] > (BG_EVERY + 1) * grant_bound(0) + 1)
      fail($sformatf("turn: a burst waited %0d cycles while ready, bound (K + 1) N + 1 = %0d",
                     bg_wait_max[0], (BG_EVERY + 1) * grant_bound(0) + 1));
  endtask

  int migr_grants;
  always @(posedge clk) begin
    if (rst_n && rd_valid[SRC_MIGR] && rd_ready[SRC_MIGR] && rd_req[SRC_MIGR].bg) migr_grants++;
  end

  // Tenant 0's one-beat lookups stream on the translation cache's read path against the
  // smallest share, while its 16-beat migration read needs the whole room. The claim of the
  // migration path must keep the lookups out until the room has drained.
  task automatic phase_stream(int cycles);
    quiet_all();
    cfg_rd_pct[SRC_XLAT] = 100;
    cfg_bg_pct[SRC_XLAT] = 100;
    cfg_tenant[SRC_XLAT] = 0;
    cfg_len_max[SRC_XLAT] = 1;
    cfg_rd_pct[SRC_MIGR] = 100;
    cfg_bg_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 0;
    cfg_len_min[SRC_MIGR] = 16;
    cfg_len_max[SRC_MIGR] = 16;
    hot_traffic(0, 100, 0, 1, 4);
    for (int tenant = 1; tenant < NUM_TENANTS; tenant++) begin
      cfg_rd_pct[SRC_FILL+tenant] = 100;
      cfg_len_max[SRC_FILL+tenant] = 4;
    end
    cfg_lat_min = 20;
    cfg_lat_max = 40;
    weight = {4'd1, 4'd1, 4'd1, 4'd1};
    bg_share = 13'd16;
    clear_bg_waits();
    migr_grants = 0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain("stream");
    report_bg_waits("stream");
    $display("stream: %0d migration bursts granted beside the lookup stream", migr_grants);
    if (migr_grants < cycles / (2 * DRAIN))
      fail($sformatf("stream: only %0d migration bursts in %0d cycles", migr_grants, cycles));
  endtask

  // Every tenant has background waiting against the smallest share, on its own path, under
  // saturating foreground traffic
  task automatic phase_all_bg(int cycles, logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weights);
    quiet_all();
    cfg_rd_pct[SRC_XLAT] = 100;
    cfg_tenant[SRC_XLAT] = 3;
    cfg_rd_pct[SRC_ALLOC] = 100;
    cfg_wr_pct[SRC_ALLOC] = 100;
    cfg_tenant[SRC_ALLOC] = 1;
    cfg_rd_pct[SRC_MIGR] = 100;
    cfg_wr_pct[SRC_MIGR] = 100;
    cfg_tenant[SRC_MIGR] = 2;
    cfg_wr_tenant[SRC_MIGR] = 0;
    for (int src = SRC_XLAT; src <= SRC_MIGR; src++) begin
      cfg_bg_pct[src] = 100;
      cfg_len_max[src] = 16;
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 100, 50, 1, 8);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cfg_rd_pct[SRC_FILL+tenant] = 100;
      cfg_len_max[SRC_FILL+tenant] = 4;
    end
    cfg_lat_min = 20;
    cfg_lat_max = 80;
    weight = weights;
    bg_share = 13'd16;
    clear_bg_waits();
    bg_window_max = 0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain("all bg");
    report_bg_waits("all bg");
    $display("all bg: busiest window %0d of share 16", bg_window_max);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (bg_grants[tenant] == 0) fail($sformatf("all bg: tenant %0d got no background", tenant));
    end
  endtask

  // Only the hot paths saturate, with 16-beat reads and writes at weights 1, 2, 3 and 4, while
  // the other units' writes interleave on the W channel. Each tenant must get its weight's
  // share of all beats within one point, and every hot W burst must carry the data of the
  // hot write granted in its place.
  task automatic phase_hot_paths(int cycles);
    longint total;
    int hot_bursts_start;
    int switches_start;
    int tenant_switches_start;
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 100, 100, 16, 16);
    for (int src = 0; src < NUM_SHARED; src++) begin
      cfg_wr_pct[src] = 3;
      cfg_wr_len_max[src] = 4;
    end
    cfg_lat_min = 30;
    cfg_lat_max = 60;
    cfg_b_pct = 100;
    weight = {4'd4, 4'd3, 4'd2, 4'd1};
    bg_share = 13'd256;
    traffic_on = 1'b1;
    repeat (2000) @(posedge clk);
    clear_measure();
    hot_bursts_start = hot_w_bursts;
    switches_start = w_stream_switches;
    tenant_switches_start = hot_tenant_switches;
    measure_on = 1'b1;
    repeat (cycles) @(posedge clk);
    measure_on = 1'b0;
    drain("hot paths");
    report_shares("hot paths", 1.0);
    total = window_beats();
    $display("hot paths: %0d beats in %0d cycles, %0d hot W bursts, %0d changes of stream, %0d of hot tenant",
             total, cycles, hot_w_bursts - hot_bursts_start, w_stream_switches - switches_start,
             hot_tenant_switches - tenant_switches_start);
    if (hot_w_bursts == hot_bursts_start || w_stream_switches == switches_start ||
        hot_tenant_switches == tenant_switches_start)
      fail("hot paths: hot W bursts of several tenants did not interleave with other units' writes");
  endtask

  // Every tenant keeps at most four 16-beat reads in flight, as the hot unit's read buffer
  // allows, and the R channel is the bottleneck, so the reads wait in flight and not at the
  // port. The shares then follow what each tenant keeps in flight, not its weight.
  task automatic phase_flight(int cycles);
    longint total;
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      hot_traffic(tenant, 100, 0, 16, 16);
      cfg_rd_flight_max[SRC_HOT_RD+tenant] = 4;
    end
    cfg_lat_min = 30;
    cfg_lat_max = 60;
    weight = {4'd4, 4'd3, 4'd2, 4'd1};
    bg_share = 13'd256;
    run_window("flight", 2000, cycles);
    report_shares("flight", 3.0, 1'b1);
    total = window_beats();
    $display("flight: %0d R beats in %0d cycles", total, cycles);
    if (real'(total) < 0.95 * real'(cycles))
      fail($sformatf("flight: only %0d R beats in %0d cycles, so R was not the bottleneck", total,
                     cycles));
  endtask

  // 16-beat requests on the hot paths, where each tenant's requester holds at most four reads
  // and four writes, as the ingress buffers do. A write's room comes back only with its B, and
  // AWREADY and ARREADY are rare enough that the AW and AR queues are the bottleneck unless
  // the latency keeps the requests in flight. The shares are checked as report_shares does.
  task automatic buffered_phase(string phase, int cycles, int rd_pct, int lat_min, int lat_max,
                                logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weights, real tolerance,
                                bit equal);
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      hot_traffic(tenant, rd_pct, 100, 16, 16);
      cfg_rd_flight_max[SRC_HOT_RD+tenant] = 4;
      cfg_wr_flight_max[SRC_HOT_WR+tenant] = 4;
    end
    cfg_addr_ready_pct = BUFFERED_ADDR_READY_PCT;
    cfg_b_pct = 100;
    cfg_lat_min = lat_min;
    cfg_lat_max = lat_max;
    cfg_wr_lat_min = lat_min;
    cfg_wr_lat_max = lat_max;
    weight = weights;
    bg_share = 13'd256;
    run_window(phase, 2000, cycles);
    report_shares(phase, tolerance, equal);
    report_grant_waits(phase);
  endtask

  // Writes only with AW the bottleneck, so the writes wait at the port and the weights set the
  // shares, provided that a tenant waiting for its B keeps its turn
  task automatic phase_wflight(int cycles);
    buffered_phase("wflight", cycles, 0, 24, 40, {4'd4, 4'd3, 4'd2, 4'd1}, 3.0, 1'b0);
    $display("wflight: AW taken in %0d of %0d cycles with AWREADY", aw_taken, aw_offered);
    if (real'(aw_taken) < 0.95 * real'(aw_offered))
      fail($sformatf("wflight: AW taken in only %0d of %0d cycles with AWREADY, so AW was not the bottleneck",
                     aw_taken, aw_offered));
    if (turn_held_in_flight == 0)
      fail("wflight: the turn was never held by a tenant with only writes in flight");
  endtask

  // Tenant 0 leaves its turn with credit left at weight 15, and its weight is then written
  // down to 1. The credit must drop to the new quantum at once.
  task automatic phase_clamp(int cycles);
    int waited;
    int kept;
    quiet_all();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) hot_traffic(tenant, 100, 100, 1, 8);
    weight = {4'd1, 4'd1, 4'd1, 4'd15};
    bg_share = 13'd256;
    traffic_on = 1'b1;
    repeat (500) @(posedge clk);

    // stop tenant 0 in its turn
    waited = 0;
    while (!(dut.u_drr.turn_r == 0 && int'(dut.u_drr.deficit_r[0]) > 2 * 64) &&
           waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 20_000) fail("clamp: tenant 0 never held the turn with credit above 128");
    hot_traffic(0, 0, 0, 1, 8);
    waited = 0;
    while ((rd_valid[SRC_HOT_RD] || wr_valid[SRC_HOT_WR] || rd_out[SRC_HOT_RD].num() != 0 ||
            wr_out[SRC_HOT_WR].num() != 0 || dut.u_drr.turn_r == 0) && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 20_000) fail("clamp: tenant 0 did not go quiet and lose the turn");
    kept = int'(dut.u_drr.deficit_r[0]);
    $display("clamp: tenant 0 left its turn with %0d beats of credit", kept);
    if (kept <= 64) fail("clamp: tenant 0 kept no credit above 64, so the clamp was not exercised");

    // write the weight down
    weight[0] = 4'd1;
    repeat (2) @(posedge clk);
    if (int'(dut.u_drr.deficit_r[0]) > 64)
      fail($sformatf("clamp: deficit %0d two cycles after the weight write, above 64",
                     int'(dut.u_drr.deficit_r[0])));
    else
      $display("clamp: deficit %0d after the weight write", int'(dut.u_drr.deficit_r[0]));

    // tenant 0 back with one-beat reads
    hot_traffic(0, 100, 0, 1, 1);
    repeat (cycles) @(posedge clk);
    drain("clamp");
  endtask

  task automatic phase_reset_mid(int cycles);
    quiet_all();
    weight = {4'd1, 4'd2, 4'd3, 4'd4};
    bg_share = 13'd256;
    for (int src = 0; src < NUM_SRC; src++) begin
      cfg_rd_pct[src] = 40;
      cfg_wr_pct[src] = 30;
      cfg_bg_pct[src] = (src >= SRC_FILL) ? 0 : 20;
      cfg_len_max[src] = (src >= SRC_FILL) ? 1 : 4;
    end
    cfg_ready_pct = 70;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    if (outstanding() == 0) fail("reset: no traffic in flight at reset");
    do_reset(3);

    // request in the first cycle after reset
    rd_req[SRC_XLAT] <= make_req(SRC_XLAT, next_ctx[SRC_XLAT]);
    rd_valid[SRC_XLAT] <= 1'b1;
    next_ctx[SRC_XLAT] = next_ctx[SRC_XLAT] + 1'b1;
    wr_req[SRC_HOT_WR] <= make_req(SRC_HOT_WR, next_ctx[SRC_HOT_WR], 1'b1);
    wr_valid[SRC_HOT_WR] <= 1'b1;
    next_ctx[SRC_HOT_WR] = next_ctx[SRC_HOT_WR] + 1'b1;
    @(posedge clk);
    drain("reset");
    $display("reset: traffic reset mid-flight, first requests after reset completed");
  endtask

  initial begin
    int seed;
    string only;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("phase=%s", only)) only = "all";
    for (int src = 0; src < NUM_SRC; src++) begin
      next_ctx[src] = '0;
      rd_done[src] = 0;
      wr_done[src] = 0;
      meta_valid_since[src] = -1;
      rd_req[src] = '0;
      wr_req[src] = '0;
    end
    wdata = '0;
    hot_w_bursts = 0;
    w_stream_switches = 0;
    hot_tenant_switches = 0;
    last_w_stream = -1;
    last_hot_tenant = -1;
    rid = '0;
    rdata_bus = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp_bus = '0;
    err_seen = 0;
    w_ahead_of_aw = 0;
    measure_on = 1'b0;
    traffic_on = 1'b0;
    bg_window_max = 0;
    bg_beats_total = 0;
    quiet_all();
    weight = '0;
    bg_share = 13'd256;
    do_reset(8);

    if (only == "all" || only == "random") begin
      phase_random(20_000);
      do_reset(4);
    end
    if (only == "all" || only == "reserve") begin
      phase_reserve(8_000);
      do_reset(4);
    end
    if (only == "all" || only == "drr") begin
      phase_drr(20_000, {4'd4, 4'd3, 4'd2, 4'd1}, 0);
      do_reset(4);
      phase_drr(20_000, {4'd1, 4'd5, 4'd0, 4'd2}, 40);
      do_reset(4);
      phase_drr(20_000, {4'd3, 4'd3, 4'd3, 4'd3}, 40);
      do_reset(4);
    end
    if (only == "all" || only == "background") begin
      phase_background(40_000, 128);
      do_reset(4);
      phase_background(20_000, 16);
      do_reset(4);
    end
    if (only == "all" || only == "blocked") begin
      phase_blocked(20_000);
      do_reset(4);
    end
    if (only == "all" || only == "bg_rate") begin
      phase_bg_rate(2_000);
      do_reset(4);
    end
    if (only == "all" || only == "bg_stream") begin
      phase_bg_stream(2_000);
      do_reset(4);
    end
    if (only == "all" || only == "turn") begin
      phase_turn(20_000, {4'd1, 4'd1, 4'd1, 4'd1});
      do_reset(4);
      phase_turn(20_000, {4'd15, 4'd15, 4'd15, 4'd1});
      do_reset(4);
    end
    if (only == "all" || only == "stream") begin
      phase_stream(40_000);
      do_reset(4);
    end
    if (only == "all" || only == "all_bg") begin
      phase_all_bg(40_000, {4'd1, 4'd1, 4'd1, 4'd1});
      do_reset(4);
      phase_all_bg(40_000, {4'd2, 4'd7, 4'd0, 4'd3});
      do_reset(4);
    end
    if (only == "all" || only == "hot_paths") begin
      phase_hot_paths(20_000);
      do_reset(4);
    end
    if (only == "all" || only == "flight") begin
      phase_flight(20_000);
      do_reset(4);
    end
    if (only == "all" || only == "wflight") begin
      phase_wflight(20_000);
      do_reset(4);
    end
    // Writes only with a slow B, so every tenant is limited by its four writes in flight and
    // gets an equal share
    if (only == "all" || only == "wlong") begin
      buffered_phase("wlong", 40_000, 0, 480, 520, {4'd4, 4'd3, 4'd2, 4'd1}, 3.0, 1'b1);
      do_reset(4);
    end
    // Reads and writes at 15/1/1/1, where tenant 0 may be limited by what it keeps in flight,
    // so the shares are only printed
    if (only == "all" || only == "mixed15") begin
      buffered_phase("mixed15", 20_000, 100, 24, 40, {4'd1, 4'd1, 4'd1, 4'd15}, 0.0, 1'b0);
      do_reset(4);
    end
    if (only == "all" || only == "clamp") begin
      phase_clamp(2_000);
      do_reset(4);
    end
    if (only == "all" || only == "reset") begin
      phase_reset_mid(3_000);
    end

    $display("arbiter: %0d turn changes past a blocked tenant, %0d borrowed read grants",
             starved_advances, borrow_grants);
    $display("background turn: %0d grants in the turn, at most %0d foreground grant cycles while ready",
             bg_turn_grants, fg_run_max);
    if ((only == "all" || only == "turn") && bg_turn_grants == 0)
      fail("no background request was granted in its tenant's turn");
    $display("debt limit: %0d tenant cycles at or past it, %0d exactly at it", debt_limit_cycles,
             debt_exact_cycles);
    // The blocked phase is the one that drives a tenant into the debt limit
    if ((only == "all" || only == "blocked") && debt_exact_cycles == 0)
      fail("no tenant reached the debt limit exactly, so its check did not run");
    $display("clamp: deficits checked against their quantum in %0d cycles", clamp_checked);
    $display("grant bound: longest wait of a ready tenant %0d cycles (bound %0d)",
             ready_wait_longest, ready_wait_longest_bound);
    $display("idle: checked low in %0d cycles with a slot busy", idle_checked);
    $display("latency: %0d R beats and %0d grants to an empty AR queue checked at one cycle",
             r_to_requester_checked, grant_to_ar_checked);
    if (only == "all" && (r_to_requester_checked == 0 || grant_to_ar_checked == 0))
      fail("the latency checks saw no R beat or no grant to an empty AR queue");
    if (errors != 0) $fatal(1, "FAIL: tb_memport, %0d errors", errors);
    $display("PASS: tb_memport");
    $finish;
  end

endmodule
