// Translation cache unit testbench
module tb_xlat;
  import imc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NUM_MCLASSES = imc_xlat_pkg::NUM_MCLASSES;
  localparam int JOB_MCLASS = imc_xlat_pkg::JOB_MCLASS;
  localparam int PHASE_LIMIT = 100_000;
  localparam int NUM_TAGS = 1 << TRK_W;
  localparam logic [DRAM_ADDR_W-1:12] MAP_BASE = 23'h10;
  localparam int POOL_SHARED_SETS = 8;
  localparam int POOL_PER_SHARED_SET = 3;
  localparam int POOL_PRIVATE_SETS = 4;
  localparam int POOL_PER_PRIVATE_SET = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic                                             host_valid;
  logic                                             host_ready;
  host_req_t                                        host_req;
  logic                                             hot_valid;
  logic                                             hot_ready;
  logic                                             hot_take;
  hot_req_t                                         hot_req;
  logic           [   NUM_TENANTS-1:0]              hot_room;
  logic           [   NUM_TENANTS-1:0]              host_room;
  logic                                             job_lookup_valid;
  logic                                             job_lookup_ready;
  job_lookup_t                                      job_lookup;
  logic                                             job_entry_valid;
  job_entry_t                                       job_entry;
  logic                                             hot_upd_valid;
  logic                                             hot_upd_ready;
  entry_upd_t                                       hot_upd;
  logic                                             hot_upd_rsp_valid;
  entry_upd_rsp_t                                   hot_upd_rsp;
  logic                                             job_upd_valid;
  logic                                             job_upd_ready;
  entry_upd_t                                       job_upd;
  logic                                             job_upd_rsp_valid;
  entry_upd_rsp_t                                   job_upd_rsp;
  logic           [  NUM_MCLASSES-1:0]              mem_rd_valid;
  logic           [  NUM_MCLASSES-1:0]              mem_rd_ready;
  mem_req_t       [  NUM_MCLASSES-1:0]              mem_rd;
  logic                                             mem_rdata_valid;
  mem_rdata_t                                       mem_rdata;
  logic                                             mem_wr_valid;
  logic                                             mem_wr_ready;
  mem_req_t                                         mem_wr;
  logic                                             mem_wdata_valid;
  logic                                             mem_wdata_ready;
  mem_wdata_t                                       mem_wdata;
  logic                                             mem_b_valid;
  mem_bresp_t                                       mem_b;
  logic           [NUM_TENANTS-1:0][CACHE_WAYS-1:0] way_mask;
  logic           [NUM_TENANTS-1:0][     HPN_W-1:0] part_base;
  logic           [NUM_TENANTS-1:0][     HPN_W-1:0] part_limit;
  logic                                             init_start;
  logic                                             init_done;
  logic                                             flush_start;
  logic                                             flush_done;
  logic                                             idle;
  logic                                             meta_err;
  logic           [NUM_TENANTS-1:0]                 cnt_hit;
  logic           [NUM_TENANTS-1:0]                 cnt_miss;

  imc_xlat dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_host_valid       (host_valid),
      .o_host_ready       (host_ready),
      .i_host             (host_req),
      .o_host_room        (host_room),
      .o_hot_valid        (hot_valid),
      .i_hot_ready        (hot_take),
      .o_hot              (hot_req),
      .i_hot_room         (hot_room),
      .i_job_lookup_valid (job_lookup_valid),
      .o_job_lookup_ready (job_lookup_ready),
      .i_job_lookup       (job_lookup),
      .o_job_entry_valid  (job_entry_valid),
      .o_job_entry        (job_entry),
      .i_hot_upd_valid    (hot_upd_valid),
      .o_hot_upd_ready    (hot_upd_ready),
      .i_hot_upd          (hot_upd),
      .o_hot_upd_rsp_valid(hot_upd_rsp_valid),
      .o_hot_upd_rsp      (hot_upd_rsp),
      .i_job_upd_valid    (job_upd_valid),
      .o_job_upd_ready    (job_upd_ready),
      .i_job_upd          (job_upd),
      .o_job_upd_rsp_valid(job_upd_rsp_valid),
      .o_job_upd_rsp      (job_upd_rsp),
      .o_mem_rd_valid     (mem_rd_valid),
      .i_mem_rd_ready     (mem_rd_ready),
      .o_mem_rd           (mem_rd),
      .i_mem_rdata_valid  (mem_rdata_valid),
      .i_mem_rdata        (mem_rdata),
      .o_mem_wr_valid     (mem_wr_valid),
      .i_mem_wr_ready     (mem_wr_ready),
      .o_mem_wr           (mem_wr),
      .o_mem_wdata_valid  (mem_wdata_valid),
      .i_mem_wdata_ready  (mem_wdata_ready),
      .o_mem_wdata        (mem_wdata),
      .i_mem_b_valid      (mem_b_valid),
      .i_mem_b            (mem_b),
      .i_way_mask         (way_mask),
      .i_map_base         (MAP_BASE),
      .i_part_base        (part_base),
      .i_part_limit       (part_limit),
      .i_init_start       (init_start),
      .o_init_done        (init_done),
      .i_flush_start      (flush_start),
      .o_flush_done       (flush_done),
      .o_idle             (idle),
      .o_meta_err         (meta_err),
      .o_cnt_hit          (cnt_hit),
      .o_cnt_miss         (cnt_miss)
  );

  //--------------------------------------------------------------------------------------------
  // Random numbers (xorshift, the same sequence in every simulator for one seed)
  //--------------------------------------------------------------------------------------------

  int unsigned rng_state = 32'h1234_5678;
  int unsigned cycle = 0;
  int errors = 0;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd_below(100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Optional trace of one HPN (+trace_hpn=HEX)
  int trace_hpn = -1;
  initial begin
    if (!$value$plusargs("trace_hpn=%h", trace_hpn)) begin
      trace_hpn = -1;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Reference table: HPN to entry, and the DRAM image it starts from
  //--------------------------------------------------------------------------------------------

  entry_t model[int];
  bit touched[int];

  function automatic entry_t initial_entry(int hpn);
    entry_t entry;
    int unsigned hash;
    int cap;
    int count;
    hash = (hpn * 32'h9E37_79B1) ^ 32'h5bd1_e995;
    hash = hash ^ (hash >> 15);
    entry = '0;
    entry.ptype = PAGE_HOT;
    entry.owner = TENANT_W'(hash >> 3);
    entry.zero_map = {hash * 32'h85eb_ca6b, hash ^ 32'hc2b2_ae35};
    entry.layout.hot.chunk_ptr = CHUNK_PTR_W'(hash * 7);
    entry.layout.hot.chunk_class = chunk_class_e'(hash % 7);
    entry.layout.hot.slot_size = slot_size_e'((hash >> 5) % 4);
    cap = int'((hash >> 8) % 9);
    count = (cap == 0) ? 0 : int'((hash >> 12) % (cap + 1));
    entry.layout.hot.exc_cap = EXC_COUNT_W'(cap);
    entry.layout.hot.exc_count = EXC_COUNT_W'(count);
    for (int k = 0; k < count; k++) begin
      entry.layout.hot.exc_line[k] = LINE_W'((hash >> (k * 3)) + k * 11);
    end
    return entry;
  endfunction

  function automatic entry_t model_get(int hpn);
    if (!model.exists(hpn)) begin
      model[hpn] = initial_entry(hpn);
    end
    return model[hpn];
  endfunction

  // Field update as the interface specification states it
  function automatic void model_update(int hpn, upd_op_e op, int line, output bit overflow,
                                       output int exc_idx);
    entry_t entry;
    int count;
    int found;
    entry    = model_get(hpn);
    overflow = 0;
    exc_idx  = 0;
    count    = int'(entry.layout.hot.exc_count);
    found    = -1;
    if (op == UPD_SET_ZERO) begin
      entry.zero_map[line] = 1'b1;
    end else if (op == UPD_CLR_ZERO) begin
      entry.zero_map[line] = 1'b0;
    end else begin
      for (int k = 0; k < MAX_EXC; k++) begin
        if (found < 0 && k < count && int'(entry.layout.hot.exc_line[k]) == line) begin
          found = k;
        end
      end
      if (found >= 0) begin
        entry.zero_map[line] = 1'b0;
        exc_idx = found;
      end else if (count < int'(entry.layout.hot.exc_cap) && count < MAX_EXC) begin
        entry.zero_map[line] = 1'b0;
        entry.layout.hot.exc_line[count] = LINE_W'(line);
        entry.layout.hot.exc_count = EXC_COUNT_W'(count + 1);
        exc_idx = count;
      end else begin
        overflow = 1;
      end
    end
    model[hpn]   = entry;
    touched[hpn] = 1;
  endfunction

  //--------------------------------------------------------------------------------------------
  // DRAM model: reads sample memory when accepted, writes land when their B is sent, and both
  // come back after random delays in any order
  //--------------------------------------------------------------------------------------------

  typedef struct {
    logic [MEM_CTX_W-1:0] ctx;
    logic [DATA_W-1:0] data;
    int due;
  } dram_read_t;

  typedef struct {
    longint beat;
    logic [MEM_LEN_W-1:0] len;
    logic [MEM_CTX_W-1:0] ctx;
    int burst;
  } dram_aw_t;

  typedef struct {
    longint beat;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [MEM_CTX_W-1:0] ctx;
    int burst;
    bit last_of_burst;
    int due;
  } dram_write_t;

  logic [DATA_W-1:0] dram[longint];
  dram_read_t read_pending[$];
  dram_aw_t aw_pending[$];
  dram_write_t write_pending[$];
  int aw_beats_seen = 0;
  int bursts_seen = 0;
  int read_delay_min = 4;
  int read_delay_span = 40;
  int write_delay_min = 4;
  int write_delay_span = 40;
  int ready_percent = 80;
  int read_error_percent = 0;
  int write_error_percent = 0;
  int read_errors_sent = 0;
  int write_errors_sent = 0;
  int meta_err_seen = 0;
  int reads_seen = 0;
  bit hold_job_reads = 0;
  int job_read_tenants[$];

  function automatic longint table_beat(int hpn);
    return (longint'(MAP_BASE) << 6) + longint'(hpn >> 1);
  endfunction

  function automatic logic [DATA_W-1:0] dram_read(longint beat);
    longint first_hpn;
    if (!dram.exists(beat)) begin
      first_hpn  = (beat - (longint'(MAP_BASE) << 6)) * 2;
      dram[beat] = {initial_entry(int'(first_hpn + 1)), initial_entry(int'(first_hpn))};
    end
    return dram[beat];
  endfunction

  function automatic entry_t dram_entry(int hpn);
    logic [DATA_W-1:0] data;
    data = dram_read(table_beat(hpn));
    return hpn[0] ? data[DATA_W-1:ENTRY_W] : data[ENTRY_W-1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending.delete();
      aw_pending.delete();
      write_pending.delete();
      aw_beats_seen = 0;
      mem_rd_ready    <= '0;
      mem_wr_ready    <= 1'b0;
      mem_wdata_ready <= 1'b0;
      mem_rdata_valid <= 1'b0;
      mem_b_valid     <= 1'b0;
    end else begin
      // Read requests, one path per tenant and one for the jobs
      for (int path = 0; path < NUM_MCLASSES; path++) begin
        if (mem_rd_valid[path] && mem_rd_ready[path]) begin
          dram_read_t read;
          if (mem_rd[path].len != 0 || mem_rd[path].mclass != CLASS_META ||
              mem_rd[path].addr[5:0] != 0) begin
            fail($sformatf("bad fill request addr %h len %0d", mem_rd[path].addr, mem_rd[path].len));
          end
          if (mem_rd[path].bg != (path == JOB_MCLASS) ||
              (path != JOB_MCLASS && int'(mem_rd[path].tenant) != path)) begin
            fail($sformatf("fill of tenant %0d bg %0d on read path %0d", mem_rd[path].tenant,
                           mem_rd[path].bg, path));
          end
          if (path == JOB_MCLASS) job_read_tenants.push_back(int'(mem_rd[path].tenant));
          read.ctx  = mem_rd[path].ctx;
          read.data = dram_read(longint'(mem_rd[path].addr >> 6));
          read.due  = int'(cycle) + read_delay_min + int'(rnd_below(read_delay_span + 1));
          read_pending.push_back(read);
          reads_seen++;
        end
      end

      // Write requests and data
      if (mem_wr_valid && mem_wr_ready) begin
        dram_aw_t aw;
        aw.beat  = longint'(mem_wr.addr >> 6);
        aw.len   = mem_wr.len;
        aw.ctx   = mem_wr.ctx;
        aw.burst = bursts_seen++;
        if (mem_wr.mclass != CLASS_META || mem_wr.bg || mem_wr.len >= 16 ||
            (aw.beat >> 4) != ((aw.beat + longint'(aw.len)) >> 4)) begin
          fail($sformatf("bad write request addr %h len %0d", mem_wr.addr, mem_wr.len));
        end
        aw_pending.push_back(aw);
      end
      if (mem_wdata_valid && mem_wdata_ready) begin
        dram_write_t write;
        if (aw_pending.size() == 0) begin
          fail("write data before its request");
        end else begin
          write.beat = aw_pending[0].beat + longint'(aw_beats_seen);
          write.data = mem_wdata.data;
          write.strb = mem_wdata.strb;
          write.ctx = aw_pending[0].ctx;
          write.burst = aw_pending[0].burst;
          write.last_of_burst = mem_wdata.last;
          write.due = int'(cycle) + write_delay_min + int'(rnd_below(write_delay_span + 1));
          if (mem_wdata.last != (aw_beats_seen == int'(aw_pending[0].len))) begin
            fail("write last flag does not match the burst length");
          end
          foreach (write_pending[k]) begin
            if (write_pending[k].beat == write.beat && (write_pending[k].strb & write.strb) != 0)
            begin
              fail($sformatf("two writes in flight to the same bytes of beat %h", write.beat));
            end
          end
          write_pending.push_back(write);
          if (mem_wdata.last) begin
            void'(aw_pending.pop_front());
            aw_beats_seen = 0;
          end else begin
            aw_beats_seen++;
          end
        end
      end

      // Read data, one beat a cycle, any due read
      mem_rdata_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (read_pending[k]) begin
          if (pick < 0 && read_pending[k].due <= int'(cycle) && chance(70)) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          mem_rdata_valid <= 1'b1;
          mem_rdata.ctx   <= read_pending[pick].ctx;
          mem_rdata.beat  <= '0;
          mem_rdata.last  <= 1'b1;
          mem_rdata.data  <= read_pending[pick].data;
          if (chance(read_error_percent)) begin
            mem_rdata.resp <= RESP_SLVERR;
            read_errors_sent++;
          end else begin
            mem_rdata.resp <= RESP_OKAY;
          end
          read_pending.delete(pick);
        end
      end

      // Writes land and answer when their B is sent
      mem_b_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (write_pending[k]) begin
          if (pick < 0 && write_pending[k].last_of_burst && write_pending[k].due <= int'(cycle)) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          logic [MEM_CTX_W-1:0] ctx;
          int burst;
          ctx   = write_pending[pick].ctx;
          burst = write_pending[pick].burst;
          // Land every beat of this burst
          for (int k = write_pending.size() - 1; k >= 0; k--) begin
            if (write_pending[k].burst == burst) begin
              logic [DATA_W-1:0] old;
              old = dram_read(write_pending[k].beat);
              for (int b = 0; b < STRB_W; b++) begin
                if (write_pending[k].strb[b]) begin
                  old[b*8+:8] = write_pending[k].data[b*8+:8];
                end
              end
              dram[write_pending[k].beat] = old;
              write_pending.delete(k);
            end
          end
          mem_b_valid <= 1'b1;
          mem_b.ctx   <= ctx;
          if (chance(write_error_percent)) begin
            mem_b.resp <= RESP_SLVERR;
            write_errors_sent++;
          end else begin
            mem_b.resp <= RESP_OKAY;
          end
        end
      end

      for (int path = 0; path < NUM_MCLASSES; path++) begin
        mem_rd_ready[path] <= chance(ready_percent) && !(path == JOB_MCLASS && hold_job_reads);
      end
      mem_wr_ready    <= chance(ready_percent);
      mem_wdata_ready <= chance(ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && meta_err) begin
      meta_err_seen++;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Host lookups and their answers
  //--------------------------------------------------------------------------------------------

  typedef struct {
    bit pending;
    int tenant;
    int hpn;
    entry_t expect_entry;
    bit any_entry;
    int sent;
  } host_rec_t;

  typedef struct {
    int hpn;
    bit force_expect;
    entry_t expect_entry;
  } host_item_t;

  host_rec_t host_out[NUM_TAGS];
  host_item_t host_queue[NUM_TENANTS][$];
  int host_sent[NUM_TENANTS];
  int host_done[NUM_TENANTS];
  int host_max_latency[NUM_TENANTS];
  int hits_seen[NUM_TENANTS];
  int misses_seen[NUM_TENANTS];
  int host_errors_seen = 0;
  int hot_ready_percent = 80;
  bit allow_errors = 0;
  int next_tag = 0;
  int busy[int];
  bit locked[int];

  function automatic int free_host_tag();
    for (int k = 0; k < NUM_TAGS; k++) begin
      int tag;
      tag = (next_tag + k) % NUM_TAGS;
      if (!host_out[tag].pending) begin
        return tag;
      end
    end
    return -1;
  endfunction

  function automatic void busy_add(int hpn, int delta);
    if (!busy.exists(hpn)) begin
      busy[hpn] = 0;
    end
    busy[hpn] = busy[hpn] + delta;
  endfunction

  function automatic void host_push(int tenant, int hpn);
    host_item_t item;
    item.hpn = hpn;
    item.force_expect = 0;
    item.expect_entry = '0;
    host_queue[tenant].push_back(item);
    busy_add(hpn, 1);
  endfunction

  // Requests are presented in reset too, so the first cycle after reset can take one
  initial begin
    host_valid       = 1'b0;
    hot_ready        = 1'b0;
    hot_upd_valid    = 1'b0;
    job_lookup_valid = 1'b0;
    job_upd_valid    = 1'b0;
  end

  always @(posedge clk) begin
    begin
      if (host_valid && host_ready) begin
        int tenant;
        int tag;
        host_item_t item;
        tenant                     = int'(host_req.tenant);
        tag                        = int'(host_req.tag);
        item                       = host_queue[tenant].pop_front();
        host_out[tag].pending      = 1;
        host_out[tag].tenant       = tenant;
        host_out[tag].hpn          = item.hpn;
        host_out[tag].expect_entry = item.force_expect ? item.expect_entry : model_get(item.hpn);
        host_out[tag].sent         = int'(cycle);
        if (item.hpn == trace_hpn) $display("%0d: host lookup tag %0d sent", cycle, tag);
        touched[item.hpn] = 1;
        host_sent[tenant]++;
        next_tag = tag + 1;
      end

      // Present the head of a tenant's queue; a refused request may be replaced next cycle
      host_valid <= 1'b0;
      begin
        int start;
        int tag;
        start = int'(rnd_below(NUM_TENANTS));
        tag   = free_host_tag();
        for (int k = 0; k < NUM_TENANTS; k++) begin
          int tenant;
          tenant = (start + k) % NUM_TENANTS;
          if (tag >= 0 && host_queue[tenant].size() != 0 && !(host_valid && host_ready &&
              int'(host_req.tenant) == tenant && host_queue[tenant].size() == 0)) begin
            host_valid          <= 1'b1;
            host_req            <= '0;
            host_req.tag        <= TRK_W'(tag);
            host_req.tenant     <= TENANT_W'(tenant);
            host_req.write      <= 1'(rnd());
            host_req.hpn        <= HPN_W'(host_queue[tenant][0].hpn);
            host_req.first_line <= LINE_W'(rnd());
            host_req.last_line  <= LINE_W'(rnd());
            host_req.buf_base   <= BUF_W'(rnd());
            break;
          end
        end
      end

      // Answers
      if (hot_valid && hot_take) begin
        int tag;
        tag = int'(hot_req.req.tag);
        if (!host_out[tag].pending) begin
          fail($sformatf("host answer for tag %0d with nothing pending", tag));
        end else begin
          if (int'(hot_req.req.hpn) != host_out[tag].hpn ||
              int'(hot_req.req.tenant) != host_out[tag].tenant) begin
            fail($sformatf("host answer for tag %0d carries the wrong request", tag));
          end
          if (hot_req.err) begin
            host_errors_seen++;
            if (!allow_errors) begin
              fail($sformatf("host lookup of HPN %h answered with an error", host_out[tag].hpn));
            end
          end else if (hot_req.entry != host_out[tag].expect_entry) begin
            fail($sformatf(
                 "host lookup of HPN %h: entry %h, expected %h",
                 host_out[tag].hpn,
                 hot_req.entry,
                 host_out[tag].expect_entry
                 ));
          end
          if (int'(cycle) - host_out[tag].sent > host_max_latency[host_out[tag].tenant]) begin
            host_max_latency[host_out[tag].tenant] = int'(cycle) - host_out[tag].sent;
          end
          if (host_out[tag].hpn == trace_hpn)
            $display("%0d: host answer tag %0d err %0d %h", cycle, tag, hot_req.err, hot_req.entry);
          host_done[host_out[tag].tenant]++;
          busy_add(host_out[tag].hpn, -1);
          host_out[tag].pending = 0;
        end
      end
      hot_ready <= chance(hot_ready_percent);
    end
  end

  // Room in the hot unit, modelled as imc_hot reports it: the flag a tenant gets is its room of
  // the cycle before, and the ready refuses a tenant with no room now. The room draws come from
  // their own generator, so the other draws keep their order in every simulator.
  int unsigned room_rng_state = 32'h2545_F491;
  int hot_room_percent = 100;
  logic [NUM_TENANTS-1:0] room_now = '1;
  logic [NUM_TENANTS-1:0] room_block = '0;
  int refused_for_room = 0;

  assign hot_take = hot_ready && room_now[hot_req.req.tenant];

  always @(posedge clk) begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      bit draw;
      draw = 1'b1;
      if (hot_room_percent < 100) begin
        room_rng_state = room_rng_state ^ (room_rng_state << 13);
        room_rng_state = room_rng_state ^ (room_rng_state >> 17);
        room_rng_state = room_rng_state ^ (room_rng_state << 5);
        draw = (room_rng_state % 100) < hot_room_percent;
      end
      room_now[tenant] <= draw && !room_block[tenant];
    end
    hot_room <= rst_n ? room_now : '0;
    if (rst_n && hot_valid) begin
      if (!hot_room[hot_req.req.tenant]) begin
        fail($sformatf("answer of tenant %0d offered without room", hot_req.req.tenant));
      end
      if (hot_ready && !room_now[hot_req.req.tenant]) begin
        refused_for_room++;
      end
    end
  end

  // Host lookups outstanding per tenant, counted from the handshakes, against the room flags.
  // The flags leave reset clear, so the first cycle out of reset is not checked.
  int host_outstanding[NUM_TENANTS];
  bit host_room_armed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_outstanding = '{default: 0};
      host_room_armed  = 0;
    end else begin
      if (host_room_armed) begin
        for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
          if (host_room[tenant] != (host_outstanding[tenant] < imc_xlat_pkg::HOST_CAP)) begin
            fail($sformatf("host room of tenant %0d is %0d with %0d lookups outstanding", tenant,
                           host_room[tenant], host_outstanding[tenant]));
          end
        end
      end
      if (host_valid && host_ready) begin
        host_outstanding[host_req.tenant]++;
      end
      if (hot_valid && hot_take) begin
        host_outstanding[hot_req.req.tenant]--;
      end
      host_room_armed = 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        hits_seen[tenant] += int'(cnt_hit[tenant]);
        misses_seen[tenant] += int'(cnt_miss[tenant]);
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Field updates
  //--------------------------------------------------------------------------------------------

  typedef struct {
    bit pending;
    int hpn;
    bit overflow;
    int exc_idx;
  } upd_rec_t;

  typedef struct {
    int hpn;
    upd_op_e op;
    int line;
  } upd_item_t;

  upd_rec_t upd_out[NUM_TAGS];
  upd_item_t upd_queue[NUM_TENANTS][$];
  int upd_next_tag = 0;
  int upd_sent = 0;
  int upd_done = 0;
  int upd_overflows = 0;

  function automatic void upd_push(int tenant, int hpn, upd_op_e op, int line);
    upd_item_t item;
    item.hpn  = hpn;
    item.op   = op;
    item.line = line;
    upd_queue[tenant].push_back(item);
    busy_add(hpn, 1);
  endfunction

  always @(posedge clk) begin
    begin
      if (hot_upd_valid && hot_upd_ready) begin
        int tenant;
        int tag;
        upd_item_t item;
        bit overflow;
        int exc_idx;
        tenant = int'(hot_upd.tenant);
        tag    = int'(hot_upd.tag);
        item   = upd_queue[tenant].pop_front();
        model_update(item.hpn, item.op, item.line, overflow, exc_idx);
        if (item.hpn == trace_hpn)
          $display("%0d: update %s line %0d sent", cycle, item.op.name(), item.line);
        upd_out[tag].pending  = 1;
        upd_out[tag].hpn      = item.hpn;
        upd_out[tag].overflow = overflow;
        upd_out[tag].exc_idx  = exc_idx;
        upd_next_tag          = tag + 1;
        upd_sent++;
      end

      hot_upd_valid <= 1'b0;
      begin
        int start;
        int tag;
        start = int'(rnd_below(NUM_TENANTS));
        tag   = -1;
        for (int k = 0; k < NUM_TAGS; k++) begin
          if (tag < 0 && !upd_out[(upd_next_tag+k)%NUM_TAGS].pending) begin
            tag = (upd_next_tag + k) % NUM_TAGS;
          end
        end
        for (int k = 0; k < NUM_TENANTS; k++) begin
          int tenant;
          tenant = (start + k) % NUM_TENANTS;
          if (tag >= 0 && upd_queue[tenant].size() != 0 && !(hot_upd_valid && hot_upd_ready &&
              int'(hot_upd.tenant) == tenant && upd_queue[tenant].size() == 0)) begin
            hot_upd_valid  <= 1'b1;
            hot_upd        <= '0;
            hot_upd.tag    <= TRK_W'(tag);
            hot_upd.tenant <= TENANT_W'(tenant);
            hot_upd.op     <= upd_queue[tenant][0].op;
            hot_upd.hpn    <= HPN_W'(upd_queue[tenant][0].hpn);
            hot_upd.line   <= LINE_W'(upd_queue[tenant][0].line);
            hot_upd.entry  <= {8{rnd()}};
            break;
          end
        end
      end

      if (hot_upd_rsp_valid) begin
        int tag;
        tag = int'(hot_upd_rsp.tag);
        if (!upd_out[tag].pending) begin
          fail($sformatf("update answer for tag %0d with nothing pending", tag));
        end else begin
          if (hot_upd_rsp.err) begin
            fail($sformatf("update of HPN %h answered with an error", upd_out[tag].hpn));
          end else if (hot_upd_rsp.overflow != upd_out[tag].overflow ||
                       (!hot_upd_rsp.overflow && int'(hot_upd_rsp.exc_idx) != upd_out[tag].exc_idx)) begin
            fail($sformatf(
                 "update of HPN %h: overflow %0d index %0d, expected %0d and %0d",
                 upd_out[tag].hpn,
                 hot_upd_rsp.overflow,
                 hot_upd_rsp.exc_idx,
                 upd_out[tag].overflow,
                 upd_out[tag].exc_idx
                 ));
          end
          upd_overflows += int'(hot_upd_rsp.overflow);
          upd_out[tag].pending = 0;
          busy_add(upd_out[tag].hpn, -1);
          upd_done++;
        end
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Job lookups and commits (one lookup in flight per id, one commit at a time). The buffers use
  // ids 0 and 1 and go first, the scanner's lookups use ids 4 to 7 and are offered only in
  // cycles without a buffer lookup, as in the migration engine.
  //--------------------------------------------------------------------------------------------

  localparam int LOOKUP_IDS = 2 ** LOOKUP_ID_W;

  typedef struct {
    int hpn;
    int tenant;
    bit noalloc;
  } job_item_t;

  job_item_t job_queue[$];
  job_item_t scan_queue[$];
  bit job_pending[LOOKUP_IDS];
  int job_hpn[LOOKUP_IDS];
  entry_t job_expect[LOOKUP_IDS];
  bit offered_scan = 0;
  int buffer_wait = 0;
  int max_buffer_wait = 0;
  int scan_answers = 0;
  int buffer_answers = 0;
  int scan_before_buffer = 0;
  int job_sent = 0;
  int job_done = 0;
  int job_errors_seen = 0;

  int commit_queue_hpn[$];
  entry_t commit_queue_entry[$];
  bit commit_pending = 0;
  int commit_hpn;
  int commit_sent = 0;
  int commit_done = 0;

  always @(posedge clk) begin
    begin
      if (job_lookup_valid && !offered_scan && !job_lookup_ready) begin
        buffer_wait++;
        if (buffer_wait > max_buffer_wait) max_buffer_wait = buffer_wait;
      end else begin
        buffer_wait = 0;
      end
      if (job_lookup_valid && job_lookup_ready) begin
        job_item_t item;
        int job;
        job               = int'(job_lookup.job);
        item              = offered_scan ? scan_queue.pop_front() : job_queue.pop_front();
        job_pending[job]  = 1;
        job_hpn[job]      = item.hpn;
        job_expect[job]   = model_get(item.hpn);
        touched[item.hpn] = 1;
        job_sent++;
      end
      job_lookup_valid <= 1'b0;
      begin
        bit offered;
        offered = 0;
        if (job_queue.size() != 0) begin
          for (int job = 0; job < NUM_JOBS; job++) begin
            if (!offered && !job_pending[job]) begin
              offered = 1;
              offered_scan <= 1'b0;
              job_lookup_valid   <= 1'b1;
              job_lookup.job     <= LOOKUP_ID_W'(job);
              job_lookup.noalloc <= job_queue[0].noalloc;
              job_lookup.tenant  <= TENANT_W'(job_queue[0].tenant);
              job_lookup.hpn     <= HPN_W'(job_queue[0].hpn);
            end
          end
        end
        if (!offered && scan_queue.size() != 0) begin
          for (int job = LOOKUP_ID_SCAN_BASE; job < LOOKUP_IDS; job++) begin
            if (!offered && !job_pending[job]) begin
              offered = 1;
              offered_scan <= 1'b1;
              job_lookup_valid   <= 1'b1;
              job_lookup.job     <= LOOKUP_ID_W'(job);
              job_lookup.noalloc <= 1'b1;
              job_lookup.tenant  <= TENANT_W'(scan_queue[0].tenant);
              job_lookup.hpn     <= HPN_W'(scan_queue[0].hpn);
            end
          end
        end
      end
      if (job_entry_valid) begin
        int job;
        job = int'(job_entry.job);
        if (!job_pending[job]) begin
          fail($sformatf("job answer for job %0d with nothing pending", job));
        end else begin
          if (job_entry.err) begin
            job_errors_seen++;
            if (!allow_errors) begin
              fail($sformatf("job lookup of HPN %h answered with an error", job_hpn[job]));
            end
          end else if (job_entry.entry != job_expect[job]) begin
            fail($sformatf(
                 "job lookup of HPN %h: entry %h, expected %h",
                 job_hpn[job],
                 job_entry.entry,
                 job_expect[job]
                 ));
          end
          job_pending[job] = 0;
          busy_add(job_hpn[job], -1);
          job_done++;
          if (job >= LOOKUP_ID_SCAN_BASE) begin
            scan_answers++;
          end else begin
            buffer_answers++;
            scan_before_buffer = scan_answers;
          end
        end
      end

      // Commits
      if (job_upd_valid && job_upd_ready) begin
        commit_pending = 1;
        commit_hpn     = commit_queue_hpn.pop_front();
        if (commit_hpn == trace_hpn) $display("%0d: commit sent %h", cycle, commit_queue_entry[0]);
        model[commit_hpn]   = commit_queue_entry.pop_front();
        touched[commit_hpn] = 1;
        commit_sent++;
      end
      job_upd_valid <= 1'b0;
      if (!commit_pending && !(job_upd_valid && job_upd_ready) && commit_queue_hpn.size() != 0) begin
        job_upd_valid  <= 1'b1;
        job_upd        <= '0;
        job_upd.tag    <= TRK_W'(commit_sent % NUM_JOBS);
        job_upd.op     <= UPD_WRITE_ENTRY;
        job_upd.tenant <= TENANT_W'(rnd());
        job_upd.hpn    <= HPN_W'(commit_queue_hpn[0]);
        job_upd.entry  <= commit_queue_entry[0];
      end
      if (job_upd_rsp_valid) begin
        if (!commit_pending) begin
          fail("commit answer with nothing pending");
        end else if (job_upd_rsp.err || int'(job_upd_rsp.tag) != (commit_sent - 1) % NUM_JOBS) begin
          fail($sformatf(
               "commit of HPN %h answered with tag %0d err %0d",
               commit_hpn,
               job_upd_rsp.tag,
               job_upd_rsp.err
               ));
        end
        commit_pending = 0;
        locked[commit_hpn] = 0;
        busy_add(commit_hpn, -1);
        commit_done++;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Stimulus helpers
  //--------------------------------------------------------------------------------------------

  int pool[NUM_TENANTS][$];

  function automatic int pool_pick(int tenant);
    int hpn;
    for (int attempt = 0; attempt < 16; attempt++) begin
      hpn = pool[tenant][rnd_below(pool[tenant].size())];
      if (!(locked.exists(hpn) && locked[hpn])) begin
        return hpn;
      end
    end
    return -1;
  endfunction

  function automatic entry_t random_entry(int tenant);
    entry_t entry;
    int cap;
    entry = '0;
    entry.ptype = PAGE_HOT;
    entry.owner = TENANT_W'(tenant);
    entry.zero_map = {rnd(), rnd()};
    entry.layout.hot.chunk_ptr = CHUNK_PTR_W'(rnd());
    cap = int'(rnd_below(9));
    entry.layout.hot.exc_cap = EXC_COUNT_W'(cap);
    entry.layout.hot.exc_count = EXC_COUNT_W'(rnd_below(cap + 1));
    for (int k = 0; k < int'(entry.layout.hot.exc_count); k++) begin
      entry.layout.hot.exc_line[k] = LINE_W'(rnd());
    end
    return entry;
  endfunction

  function automatic void commit_push(int hpn, entry_t entry);
    commit_queue_hpn.push_back(hpn);
    commit_queue_entry.push_back(entry);
    locked[hpn] = 1;
    busy_add(hpn, 1);
  endfunction

  function automatic bit all_done();
    bit done;
    done = (job_queue.size() == 0) && (scan_queue.size() == 0) && commit_queue_hpn.size() == 0 &&
        !commit_pending;
    for (int job = 0; job < LOOKUP_IDS; job++) done &= !job_pending[job];
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      done &= host_queue[tenant].size() == 0 && upd_queue[tenant].size() == 0;
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      done &= !host_out[tag].pending && !upd_out[tag].pending;
    end
    return done;
  endfunction

  task automatic wait_quiet(string phase);
    int start;
    start = int'(cycle);
    while (!(all_done() && idle)) begin
      @(posedge clk);
      if (int'(cycle) - start > PHASE_LIMIT) begin
        fail($sformatf("%s: no progress within %0d cycles", phase, PHASE_LIMIT));
        return;
      end
    end
  endtask

  task automatic random_traffic(int ops, int upd_percent, int job_percent, int commit_percent);
    int issued;
    issued = 0;
    while (issued < ops) begin
      @(posedge clk);
      if (chance(60)) begin
        int tenant;
        int hpn;
        tenant = int'(rnd_below(NUM_TENANTS));
        hpn    = pool_pick(tenant);
        if (hpn >= 0) begin
          int kind;
          kind = int'(rnd_below(100));
          if (kind < upd_percent) begin
            if (upd_queue[tenant].size() < 4) begin
              upd_push(tenant, hpn, upd_op_e'(rnd_below(3)), int'(rnd_below(LINES_PER_PAGE)));
              issued++;
            end
          end else if (kind < upd_percent + job_percent) begin
            if (job_queue.size() + scan_queue.size() < 6) begin
              job_item_t item;
              item.hpn = hpn;
              item.tenant = tenant;
              item.noalloc = chance(50);
              if (chance(50)) scan_queue.push_back(item);
              else job_queue.push_back(item);
              busy_add(hpn, 1);
              issued++;
            end
          end else if (kind < upd_percent + job_percent + commit_percent) begin
            if (commit_queue_hpn.size() == 0 && (!busy.exists(hpn) || busy[hpn] == 0)) begin
              commit_push(hpn, random_entry(tenant));
              issued++;
            end
          end else if (host_queue[tenant].size() < 6) begin
            host_push(tenant, hpn);
            issued++;
          end
        end
      end
    end
  endtask

  task automatic run_flush(string phase);
    int start;
    flush_start <= 1'b1;
    @(posedge clk);
    flush_start <= 1'b0;
    start = int'(cycle);
    while (!flush_done) begin
      @(posedge clk);
      if (int'(cycle) - start > PHASE_LIMIT) begin
        fail($sformatf("%s: flush did not finish", phase));
        return;
      end
    end
  endtask

  // Every entry the testbench touched must be in DRAM as the model has it
  task automatic check_dram_image(string phase);
    int mismatches;
    mismatches = 0;
    foreach (touched[hpn]) begin
      if (dram_entry(hpn) != model_get(hpn)) begin
        if (mismatches < 5) begin
          fail($sformatf(
               "%s: DRAM entry of HPN %h is %h, expected %h",
               phase,
               hpn,
               dram_entry(
                   hpn
               ),
               model_get(
                   hpn
               )
               ));
        end
        mismatches++;
      end
    end
    $display("%s: %0d entries compared with DRAM, %0d differ", phase, touched.num(), mismatches);
  endtask

  task automatic check_counters(string phase);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (hits_seen[tenant] + misses_seen[tenant] != host_sent[tenant]) begin
        fail($sformatf(
             "%s: tenant %0d counted %0d hits and %0d misses for %0d lookups",
             phase,
             tenant,
             hits_seen[tenant],
             misses_seen[tenant],
             host_sent[tenant]
             ));
      end
    end
  endtask

  function automatic void clear_stats();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      host_sent[tenant]        = 0;
      host_done[tenant]        = 0;
      hits_seen[tenant]        = 0;
      misses_seen[tenant]      = 0;
      host_max_latency[tenant] = 0;
    end
  endfunction

  // A host lookup with its own expected entry, waited for
  task automatic host_lookup_expect(int tenant, int hpn, entry_t expect_entry);
    host_item_t item;
    item.hpn = hpn;
    item.force_expect = 1;
    item.expect_entry = expect_entry;
    host_queue[tenant].push_back(item);
    busy_add(hpn, 1);
  endtask

  //--------------------------------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------------------------------

  // A tenant limited to one way misses on every lookup when it alternates two HPNs of one set,
  // and never evicts another tenant's entries in the other ways of that set
  task automatic test_way_masks();
    int set_hpns0[2];
    int set_hpns1[4];
    int misses_before;
    int rounds;
    way_mask[0] = 8'h01;
    way_mask[1] = 8'hF0;
    for (int k = 0; k < 2; k++)
      set_hpns0[k] = int'(part_base[0]) + 128 * (k + 20) + 5 - int'(part_base[0] % 128);
    for (int k = 0; k < 4; k++)
      set_hpns1[k] = int'(part_base[1]) + 128 * (k + 20) + 5 - int'(part_base[1] % 128);
    clear_stats();
    // Warm tenant 1 until a whole round hits
    rounds = 0;
    do begin
      misses_before = misses_seen[1];
      for (int k = 0; k < 4; k++) begin
        host_push(1, set_hpns1[k]);
        wait_quiet("way masks");
      end
      rounds++;
    end while (misses_seen[1] != misses_before && rounds < 10);
    if (rounds == 10) begin
      fail("way masks: tenant 1 never kept its four entries");
    end
    misses_before = misses_seen[1];
    for (int round = 0; round < 6; round++) begin
      host_push(0, set_hpns0[round%2]);
      wait_quiet("way masks");
    end
    if (misses_seen[0] != 6) begin
      fail($sformatf("way masks: tenant 0 had %0d misses of 6 lookups", misses_seen[0]));
    end
    for (int k = 0; k < 4; k++) begin
      host_push(1, set_hpns1[k]);
      wait_quiet("way masks");
    end
    if (misses_seen[1] != misses_before) begin
      fail($sformatf(
           "way masks: tenant 0 evicted tenant 1 (%0d new misses)", misses_seen[1] - misses_before
           ));
    end
    check_counters("way masks");
    $display("way masks: tenant 0 %0d misses, tenant 1 %0d hits %0d misses after %0d rounds",
             misses_seen[0], hits_seen[1], misses_seen[1], rounds);
  endtask

  // Idle hit latency and hit rates with every answer taken at once
  task automatic test_hit_rate();
    int start;
    int lookups;
    int hpns[NUM_TENANTS][4];
    hot_ready_percent = 100;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int k = 0; k < 4; k++) begin
        hpns[tenant][k] = int'(part_base[tenant]) + 128 * 30 + 40 + 4 * tenant + k -
            int'(part_base[tenant] % 128);
        host_push(tenant, hpns[tenant][k]);
      end
    end
    wait_quiet("hit rate warm-up");
    clear_stats();
    host_push(0, hpns[0][0]);
    wait_quiet("hit latency");
    $display("hit rate: idle hit answered %0d cycles after its handshake", host_max_latency[0]);
    if (host_max_latency[0] > 3) begin
      fail($sformatf("hit latency %0d cycles, more than 3", host_max_latency[0]));
    end
    for (int tenants = 1; tenants <= NUM_TENANTS; tenants += NUM_TENANTS - 1) begin
      lookups = 0;
      for (int k = 0; k < 64; k++) begin
        for (int tenant = 0; tenant < tenants; tenant++) begin
          host_push(tenant, hpns[tenant][k % 4]);
          lookups++;
        end
      end
      @(posedge clk);
      start = int'(cycle);
      wait_quiet("hit rate");
      $display("hit rate: %0d tenant(s), %0d hits in %0d cycles", tenants, lookups,
               int'(cycle) - start);
    end
    hot_ready_percent = 80;
  endtask

  // A dirty entry is evicted while its write-back is slow, then looked up again at once
  task automatic test_fill_after_write_back();
    int hpn_a;
    int hpn_b;
    read_delay_min = 2;
    read_delay_span = 4;
    write_delay_min = 150;
    write_delay_span = 100;
    way_mask[2] = 8'h80;
    for (int round = 0; round < 6; round++) begin
      hpn_a = int'(part_base[2]) + 128 * (40 + round) + 9 - int'(part_base[2] % 128);
      hpn_b = hpn_a + 128 * 10;
      host_push(2, hpn_a);
      wait_quiet("fill after write-back");
      upd_push(2, hpn_a, UPD_CLAIM_EXC, 7 + round);
      upd_push(2, hpn_a, UPD_SET_ZERO, 1 + round);
      wait_quiet("fill after write-back");
      host_push(2, hpn_b);
      host_push(2, hpn_a);
      upd_push(2, hpn_a, UPD_CLR_ZERO, 1 + round);
      host_push(2, hpn_a);
      wait_quiet("fill after write-back");
    end
    // Two misses of a one-way tenant in one set fill back to back, so the first entry must
    // stay in place until its requests have replayed
    read_delay_min   = 2;
    read_delay_span  = 3;
    write_delay_min  = 4;
    write_delay_span = 40;
    for (int round = 0; round < 24; round++) begin
      hpn_a = int'(part_base[2]) + 128 * (60 + round) + 11 + round - int'(part_base[2] % 128);
      host_push(2, hpn_a);
      host_push(2, hpn_a + 128 * 30);
      upd_push(2, hpn_a, UPD_CLR_ZERO, round);
      host_push(2, hpn_a);
      wait_quiet("back-to-back fills");
    end
    way_mask[2] = 8'h00;
    read_delay_min = 4;
    read_delay_span = 40;
    write_delay_min = 4;
    write_delay_span = 40;
    $display("fill after write-back: 6 rounds and 24 back-to-back fills done");
  endtask

  // Whole-entry commits against a fill in flight and against a fill held behind a write-back
  task automatic test_update_beats_fill();
    int hpn;
    int other;
    entry_t entry;
    read_delay_min  = 120;
    read_delay_span = 20;
    for (int round = 0; round < 4; round++) begin
      hpn   = int'(part_base[3]) + 128 * (60 + round) + 17 - int'(part_base[3] % 128);
      entry = random_entry(3);
      host_lookup_expect(3, hpn, entry);
      repeat (30) @(posedge clk);
      commit_push(hpn, entry);
      wait_quiet("update beats fill");
      host_push(3, hpn);
      wait_quiet("update beats fill");
    end
    read_delay_min = 2;
    read_delay_span = 4;
    write_delay_min = 200;
    write_delay_span = 20;
    way_mask[3] = 8'h40;
    for (int round = 0; round < 4; round++) begin
      hpn   = int'(part_base[3]) + 128 * (70 + round) + 19 - int'(part_base[3] % 128);
      other = hpn + 128 * 8;
      host_push(3, hpn);
      wait_quiet("update beats held fill");
      upd_push(3, hpn, UPD_SET_ZERO, 3);
      wait_quiet("update beats held fill");
      entry = random_entry(3);
      host_push(3, other);
      repeat (20) @(posedge clk);
      host_lookup_expect(3, hpn, entry);
      repeat (20) @(posedge clk);
      commit_push(hpn, entry);
      // Job lookups may take any way, so they soon evict the committed entry again while the
      // old write-back is still in flight
      while (commit_queue_hpn.size() != 0 || commit_pending) @(posedge clk);
      for (int k = 1; k <= 10; k++) begin
        job_item_t item;
        item.hpn = hpn + 128 * (30 + 12 * round + k);
        item.tenant = 3;
        item.noalloc = 0;
        job_queue.push_back(item);
        busy_add(item.hpn, 1);
      end
      wait_quiet("update beats held fill");
      host_push(3, hpn);
      wait_quiet("update beats held fill");
    end
    way_mask[3] = 8'h00;
    read_delay_min = 4;
    read_delay_span = 40;
    write_delay_min = 4;
    write_delay_span = 40;
    $display("update beats fill: 8 rounds done");
  endtask

  // Tenant 0 floods misses on a slow DRAM while tenant 1 keeps hitting and missing
  task automatic test_tenant_isolation();
    int warm  [8];
    int start;
    way_mask = '0;
    clear_stats();
    for (int k = 0; k < 8; k++) begin
      warm[k] = int'(part_base[1]) + 128 * 90 + 30 + k - int'(part_base[1] % 128);
      host_push(1, warm[k]);
    end
    wait_quiet("isolation warm-up");
    clear_stats();
    read_delay_min  = 300;
    read_delay_span = 50;
    for (int k = 0; k < 40; k++) begin
      host_push(0, int'(part_base[0]) + 1000 + k);
    end
    repeat (50) @(posedge clk);
    start = int'(cycle);
    for (int k = 0; k < 24; k++) begin
      host_push(1, warm[k%8]);
    end
    while (host_done[1] < 24 && int'(cycle) - start < 2000) begin
      @(posedge clk);
    end
    if (host_done[1] < 24 || host_max_latency[1] > 200) begin
      fail($sformatf(
           "isolation: tenant 1 finished %0d of 24 hits, worst latency %0d cycles",
           host_done[1],
           host_max_latency[1]
           ));
    end
    if (host_done[0] >= 40) begin
      fail("isolation: tenant 0 finished before the check, so the case proves nothing");
    end
    $display("isolation: tenant 1 hits done in %0d cycles worst, tenant 0 done %0d of 40",
             host_max_latency[1], host_done[0]);
    host_max_latency[1] = 0;
    for (int k = 0; k < 3; k++) begin
      host_push(1, int'(part_base[1]) + 3000 + k);
    end
    start = int'(cycle);
    while (host_done[1] < 27 && int'(cycle) - start < 3000) begin
      @(posedge clk);
    end
    if (host_done[1] < 27 || host_max_latency[1] > 600) begin
      fail($sformatf(
           "isolation: tenant 1 misses stalled (%0d done, worst %0d cycles)",
           host_done[1],
           host_max_latency[1]
           ));
    end
    wait_quiet("isolation");
    read_delay_min  = 4;
    read_delay_span = 40;
    check_counters("isolation");
    $display("isolation: tenant 1 misses done in %0d cycles worst", host_max_latency[1]);
  endtask

  // Tenant 0 has no room in the hot unit for up to 2,000 cycles while every tenant looks up hits.
  // Its answers must wait in its queue without being offered, and the other tenants' must flow.
  task automatic test_hot_room();
    int hpns[NUM_TENANTS][4];
    int start;
    int others;
    way_mask = '0;
    hot_ready_percent = 100;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int k = 0; k < 4; k++) begin
        hpns[tenant][k] = int'(part_base[tenant]) + 128 * 40 + 50 + 4 * tenant + k -
            int'(part_base[tenant] % 128);
        host_push(tenant, hpns[tenant][k]);
      end
    end
    wait_quiet("hot room warm-up");
    clear_stats();
    room_block[0] <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      host_push(0, hpns[0][k%4]);
    end
    for (int k = 0; k < 48; k++) begin
      for (int tenant = 1; tenant < NUM_TENANTS; tenant++) begin
        host_push(tenant, hpns[tenant][k%4]);
      end
    end
    start  = int'(cycle);
    others = 0;
    while (others < 144 && int'(cycle) - start < 2000) begin
      @(posedge clk);
      others = host_done[1] + host_done[2] + host_done[3];
    end
    if (others < 144) begin
      fail($sformatf("hot room: tenants 1 to 3 finished %0d of 144 hits", others));
    end
    if (host_done[0] != 0) begin
      fail($sformatf("hot room: tenant 0 got %0d answers without room", host_done[0]));
    end
    if (host_sent[0] != imc_xlat_pkg::HOST_CAP) begin
      fail($sformatf("hot room: tenant 0 had %0d lookups taken, expected %0d", host_sent[0],
                     imc_xlat_pkg::HOST_CAP));
    end
    $display("hot room: tenants 1 to 3 finished 144 hits in %0d cycles, tenant 0 held %0d",
             int'(cycle) - start, host_sent[0]);
    room_block[0] <= 1'b0;
    wait_quiet("hot room");
    hot_ready_percent = 80;
  endtask

  // The jobs' fills are held at the memory port, as the background limiter does at a small
  // share, while tenant 1 misses. Tenant 1's fills must still reach the port at once.
  task automatic test_job_fill_held();
    int start;
    int jobs_before;
    way_mask = '0;
    jobs_before = job_done;
    clear_stats();
    hold_job_reads = 1;
    for (int k = 0; k < 2; k++) begin
      job_item_t item;
      item.hpn = int'(part_base[0]) + 5000 + k;
      item.tenant = 0;
      item.noalloc = 0;
      job_queue.push_back(item);
      busy_add(item.hpn, 1);
    end
    repeat (60) @(posedge clk);
    start = int'(cycle);
    for (int k = 0; k < 6; k++) begin
      host_push(1, int'(part_base[1]) + 5000 + k);
    end
    while (host_done[1] < 6 && int'(cycle) - start < 1000) begin
      @(posedge clk);
    end
    if (host_done[1] < 6 || host_max_latency[1] > 200) begin
      fail($sformatf("job fill held: tenant 1 finished %0d of 6 misses, worst latency %0d cycles",
                     host_done[1], host_max_latency[1]));
    end
    if (job_done != jobs_before) fail("job fill held: a job lookup finished while its fill was held");
    $display("job fill held: tenant 1 misses done in %0d cycles worst, jobs done %0d of 2",
             host_max_latency[1], job_done - jobs_before);
    hold_job_reads = 0;
    wait_quiet("job fill held");
    check_counters("job fill held");
  endtask

  // Four scanner misses held at the memory port take four job registers, and buffer lookups
  // offered behind them are still taken at once. Once the fills flow, the buffers' fills are read
  // before the scanner fills that the read register has not taken yet.
  task automatic test_scan_busy();
    int start;
    int scan_before;
    way_mask = '0;
    clear_stats();
    hold_job_reads = 1;
    max_buffer_wait = 0;
    for (int k = 0; k < 8; k++) begin
      job_item_t item;
      item.hpn = int'(part_base[2]) + 7000 + k;
      item.tenant = 2;
      item.noalloc = 1;
      scan_queue.push_back(item);
      busy_add(item.hpn, 1);
    end
    repeat (80) @(posedge clk);
    if (job_pending[4] + job_pending[5] + job_pending[6] + job_pending[7] != 4) begin
      fail("scan busy: the scanner does not have four lookups out");
    end
    for (int k = 0; k < 2; k++) begin
      job_item_t item;
      item.hpn = int'(part_base[3]) + 7100 + k;
      item.tenant = 3;
      item.noalloc = 0;
      job_queue.push_back(item);
      busy_add(item.hpn, 1);
    end
    start = int'(cycle);
    while ((job_queue.size() != 0 || job_lookup_valid && !offered_scan) &&
           int'(cycle) - start < 200) begin
      @(posedge clk);
    end
    if (job_queue.size() != 0) fail("scan busy: a buffer lookup was not taken");
    if (max_buffer_wait > 4) begin
      fail($sformatf("scan busy: a buffer lookup waited %0d cycles", max_buffer_wait));
    end
    repeat (20) @(posedge clk);
    job_read_tenants.delete();
    hold_job_reads = 0;
    while (job_pending[0] || job_pending[1]) @(posedge clk);
    scan_before = 0;
    while (job_read_tenants.size() != 0 && job_read_tenants[0] == 2) begin
      void'(job_read_tenants.pop_front());
      scan_before++;
    end
    if (scan_before > 1 || job_read_tenants.size() < 2 || job_read_tenants[0] != 3 ||
        job_read_tenants[1] != 3) begin
      fail($sformatf("scan busy: %0d scanner fills read before the buffers' fills", scan_before));
    end
    $display("scan busy: buffer lookups waited %0d cycles at most, %0d scanner fill read first",
             max_buffer_wait, scan_before);
    wait_quiet("scan busy");
    check_counters("scan busy");
  endtask

  // Fill errors answer every waiting request with an error and install nothing
  task automatic test_errors();
    int errors_before;
    allow_errors = 1;
    read_error_percent = 30;
    meta_err_seen = 0;
    read_errors_sent = 0;
    for (int k = 0; k < 60; k++) begin
      int tenant;
      tenant = int'(rnd_below(NUM_TENANTS));
      host_push(tenant, int'(part_base[tenant]) + 5000 + int'(rnd_below(24)));
      if (k % 4 == 0) begin
        job_item_t item;
        item.hpn = int'(part_base[tenant]) + 5000 + int'(rnd_below(24));
        item.tenant = tenant;
        item.noalloc = chance(50);
        job_queue.push_back(item);
        busy_add(item.hpn, 1);
      end
      repeat (3) @(posedge clk);
    end
    wait_quiet("fill errors");
    read_error_percent = 0;
    repeat (4) @(posedge clk);
    if (meta_err_seen != read_errors_sent || host_errors_seen == 0) begin
      fail($sformatf(
           "fill errors: %0d error pulses for %0d error beats, %0d host errors",
           meta_err_seen,
           read_errors_sent,
           host_errors_seen
           ));
    end
    $display("fill errors: %0d error beats, %0d host and %0d job answers with err",
             read_errors_sent, host_errors_seen, job_errors_seen);
    allow_errors = 0;
    // The same HPNs read back correctly afterwards
    for (int k = 0; k < 24; k++) begin
      host_push(0, int'(part_base[0]) + 5000 + k);
    end
    wait_quiet("after fill errors");

    // A write-back error pulses the error output, and the flush still completes
    for (int k = 0; k < 8; k++) begin
      upd_push(1, int'(part_base[1]) + 6000 + k, UPD_SET_ZERO, k);
    end
    wait_quiet("write-back errors");
    meta_err_seen = 0;
    write_error_percent = 100;
    errors_before = write_errors_sent;
    run_flush("write-back errors");
    write_error_percent = 0;
    repeat (4) @(posedge clk);
    if (meta_err_seen != write_errors_sent - errors_before || meta_err_seen < 8) begin
      fail($sformatf(
           "write-back errors: %0d pulses for %0d error responses",
           meta_err_seen,
           write_errors_sent - errors_before
           ));
    end
    $display("write-back errors: %0d error responses, flush done", meta_err_seen);
  endtask

  task automatic test_init();
    int start;
    int checked;
    // Odd bounds, so the edge beats are written with half strobes
    part_base[1]  = part_base[1] + 1;
    part_limit[2] = part_limit[2] + 1;
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    start = int'(cycle);
    while (!init_done) begin
      @(posedge clk);
      if (int'(cycle) - start > PHASE_LIMIT) begin
        fail($sformatf("init did not finish (mode %0d busy %0d)", dut.u_issue.mode_r, dut.init_busy));
        return;
      end
    end
    checked = 0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int hpn = int'(part_base[tenant]) - 2; hpn < int'(part_limit[tenant]) + 2; hpn++) begin
        entry_t expect_entry;
        if (hpn >= int'(part_base[tenant]) && hpn < int'(part_limit[tenant])) begin
          expect_entry = '0;
          model[hpn]   = '0;
        end else begin
          expect_entry = model_get(hpn);
        end
        if (dram_entry(hpn) != expect_entry) begin
          fail($sformatf("init: DRAM entry of HPN %h is %h", hpn, dram_entry(hpn)));
        end
        checked++;
      end
    end
    // Dirty data from before the init is dropped, and lookups see zeros
    for (int k = 0; k < 16; k++) begin
      host_push(1, pool[1][k]);
    end
    wait_quiet("after init");
    $display("init: %0d entries checked in DRAM", checked);
  endtask

  // A partition that ends at the largest PART_LIMIT, whose end beat needs the counter's top bit
  task automatic test_init_top_limit();
    localparam int INIT_CYCLES = 2000;
    int start;
    int checked;
    part_base[0]  = HPN_W'(24'h001000);
    part_limit[0] = HPN_W'(24'h001010);
    part_base[1]  = HPN_W'(24'hFFFF00);
    part_limit[1] = HPN_W'(24'hFFFFFF);
    part_base[2]  = HPN_W'(24'h200000);
    part_limit[2] = HPN_W'(24'h200010);
    part_base[3]  = HPN_W'(24'h300000);
    part_limit[3] = HPN_W'(24'h300010);
    @(posedge clk);
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    start = int'(cycle);
    while (!init_done) begin
      @(posedge clk);
      if (int'(cycle) - start > INIT_CYCLES) begin
        fail($sformatf("init to PART_LIMIT FFFFFF did not finish within %0d cycles", INIT_CYCLES));
        break;
      end
    end

    // Every entry of the partitions is zero, and those around them and at the table's start keep
    // their values
    checked = 0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      for (int hpn = int'(part_base[tenant]) - 2; hpn < int'(part_limit[tenant]) + 2; hpn++) begin
        entry_t expect_entry;
        if (hpn > int'(24'hFFFFFF)) continue;
        if (hpn >= int'(part_base[tenant]) && hpn < int'(part_limit[tenant])) begin
          expect_entry = '0;
          model[hpn]   = '0;
        end else begin
          expect_entry = model_get(hpn);
        end
        if (dram_entry(hpn) != expect_entry) begin
          fail($sformatf("init to FFFFFF: DRAM entry of HPN %h is %h", hpn, dram_entry(hpn)));
        end
        checked++;
      end
    end
    for (int hpn = 0; hpn < 64; hpn++) begin
      if (dram_entry(hpn) != model_get(hpn)) begin
        fail($sformatf("init to FFFFFF: entry of HPN %h outside every partition was written", hpn));
      end
      checked++;
    end
    wait_quiet("after init to FFFFFF");
    $display("init to FFFFFF: %0d entries checked in DRAM, %0d cycles", checked,
             int'(cycle) - start);
  endtask

  //--------------------------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------------------------

  // No handshake while in reset
  always @(posedge clk) begin
    if (!rst_n && (host_ready || hot_upd_ready || job_lookup_ready || job_upd_ready ||
                   mem_rd_valid != '0 || mem_wr_valid || hot_valid)) begin
      fail("handshake signal asserted in reset");
    end
  end

  initial begin
    int seed;
    int watchdog_start;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    init_start  = 1'b0;
    flush_start = 1'b0;
    way_mask    = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      part_base[tenant]  = HPN_W'(24'h10000 * (tenant + 1) + tenant * 3);
      part_limit[tenant] = part_base[tenant] + HPN_W'(24'h2000);
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      int aligned;
      aligned = int'(part_base[tenant]) + 128 - int'(part_base[tenant] % 128);
      for (int set = 0; set < POOL_SHARED_SETS; set++) begin
        for (int k = 0; k < POOL_PER_SHARED_SET; k++) begin
          pool[tenant].push_back(aligned + set + 128 * k);
        end
      end
      for (int set = 0; set < POOL_PRIVATE_SETS; set++) begin
        for (int k = 0; k < POOL_PER_PRIVATE_SET; k++) begin
          pool[tenant].push_back(aligned + 16 + tenant * 8 + set + 128 * k);
        end
      end
    end
    way_mask[0] = 8'h0F;
    way_mask[1] = 8'hF0;
    way_mask[3] = 8'h3C;

    repeat (5) @(posedge clk);
    // An access in the first cycle after reset
    host_push(0, pool[0][0]);
    rst_n <= 1'b1;
    wait_quiet("first access");

    clear_stats();
    random_traffic(4000, 30, 10, 3);
    wait_quiet("random");
    check_counters("random");
    $display("random: %0d host lookups, %0d updates (%0d overflows), %0d job lookups, %0d commits",
             host_sent[0] + host_sent[1] + host_sent[2] + host_sent[3], upd_sent, upd_overflows,
             job_sent, commit_sent);
    run_flush("flush");
    check_dram_image("flush");

    way_mask = '0;
    test_hit_rate();
    test_way_masks();
    test_fill_after_write_back();
    test_update_beats_fill();
    test_tenant_isolation();
    test_hot_room();
    test_job_fill_held();
    test_scan_busy();
    run_flush("flush after directed cases");
    check_dram_image("flush after directed cases");

    // Random traffic with slow writes and tight readiness
    write_delay_min = 60;
    write_delay_span = 200;
    ready_percent = 40;
    hot_ready_percent = 40;
    hot_room_percent = 70;
    way_mask[2] = 8'h81;
    random_traffic(3000, 40, 10, 3);
    wait_quiet("random slow writes");
    $display("random slow writes: %0d answers refused for a room flag a cycle old",
             refused_for_room);
    if (refused_for_room == 0) begin
      fail("random slow writes: no answer was refused for a room flag a cycle old");
    end
    hot_room_percent = 100;
    run_flush("flush slow writes");
    check_dram_image("flush slow writes");
    write_delay_min = 4;
    write_delay_span = 40;
    ready_percent = 80;
    hot_ready_percent = 80;

    test_errors();

    // Reset in mid-traffic drops the cache, so the model restarts from DRAM
    random_traffic(300, 30, 10, 0);
    rst_n <= 1'b0;
    @(posedge clk);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      host_queue[tenant].delete();
      upd_queue[tenant].delete();
    end
    job_queue.delete();
    scan_queue.delete();
    commit_queue_hpn.delete();
    commit_queue_entry.delete();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      host_out[tag].pending = 0;
      upd_out[tag].pending  = 0;
    end
    for (int job = 0; job < LOOKUP_IDS; job++) begin
      job_pending[job] = 0;
    end
    commit_pending = 0;
    busy.delete();
    locked.delete();
    repeat (3) @(posedge clk);
    model.delete();
    foreach (touched[hpn]) begin
      model[hpn] = dram_entry(hpn);
    end
    host_push(2, pool[2][3]);
    rst_n <= 1'b1;
    wait_quiet("after reset");
    random_traffic(800, 30, 10, 3);
    wait_quiet("random after reset");
    run_flush("flush after reset");
    check_dram_image("flush after reset");

    test_init();
    test_init_top_limit();

    $display("%s: tb_xlat seed %0d, %0d cycles, %0d fills read, %0d errors",
             errors == 0 ? "PASS" : "FAIL", seed, cycle, reads_seen, errors);
    if (errors != 0) begin
      $fatal(1, "tb_xlat failed");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_xlat: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
