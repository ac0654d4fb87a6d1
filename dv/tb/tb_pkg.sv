// Transactions, random source and the reference model of the testbench
package tb_pkg;
  import imc_pkg::*;

  // Register map
  localparam bit [15:0] REG_ID = 16'h000;
  localparam bit [15:0] REG_CTRL = 16'h004;
  localparam bit [15:0] REG_STATUS = 16'h008;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h00c;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h010;
  localparam bit [15:0] REG_TENANT_EN = 16'h014;
  localparam bit [15:0] REG_MAP_BASE = 16'h020;
  localparam bit [15:0] REG_REC_BASE = 16'h024;
  localparam bit [15:0] REG_CTRL_BASE = 16'h028;
  localparam bit [15:0] REG_DATA_BASE = 16'h02c;
  localparam bit [15:0] REG_DATA_LIMIT = 16'h030;
  localparam bit [15:0] REG_BG_SHARE = 16'h034;
  localparam bit [15:0] REG_FREE_WMARK_LO = 16'h03c;
  localparam bit [15:0] REG_FREE_WMARK_HI = 16'h040;
  localparam bit [15:0] REG_WMARK_STATUS = 16'h044;
  localparam bit [15:0] REG_TENANT_BASE = 16'h100;
  localparam bit [15:0] REG_TENANT_STRIDE = 16'h040;
  localparam bit [15:0] TREG_PART_BASE = 16'h00;
  localparam bit [15:0] TREG_PART_LIMIT = 16'h04;
  localparam bit [15:0] TREG_WEIGHT = 16'h08;
  localparam bit [15:0] TREG_WAY_MASK = 16'h0c;
  localparam bit [15:0] TREG_SHARED_TRK_CAP = 16'h10;
  localparam bit [15:0] TREG_QUOTA_LO = 16'h14;
  localparam bit [15:0] TREG_QUOTA_HI = 16'h18;
  localparam bit [15:0] TREG_USAGE_LO = 16'h1c;
  localparam bit [15:0] TREG_USAGE_HI = 16'h20;
  localparam bit [15:0] TREG_CHUNK_BYTES_LO = 16'h24;
  localparam bit [15:0] TREG_CHUNK_BYTES_HI = 16'h28;
  localparam bit [15:0] TREG_USAGE_WMARK_LO = 16'h2c;
  localparam bit [15:0] TREG_USAGE_WMARK_HI = 16'h30;
  localparam bit [15:0] TREG_DEMOTE_TOKENS = 16'h34;
  localparam bit [15:0] TREG_TOKENS_LEFT = 16'h38;
  localparam bit [15:0] REG_EPOCH_CYCLES = 16'h038;
  localparam bit [15:0] REG_EPOCH_COUNT = 16'h048;
  localparam bit [15:0] REG_EPOCH_SKIPPED = 16'h04c;
  localparam bit [15:0] REG_COUNTER_BASE = 16'h1000;
  localparam bit [15:0] REG_COUNTER_STRIDE = 16'h200;

  localparam int CTRL_INIT = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int CTRL_RESTORE = 2;
  localparam int CTRL_EPOCH = 3;
  localparam int CTRL_RESUME = 4;
  localparam int ST_INIT_BUSY = 0;
  localparam int ST_FLUSH_BUSY = 1;
  localparam int ST_RESTORE_BUSY = 2;
  localparam int ST_READY = 3;
  localparam int ST_JOBS_PAUSED = 4;
  localparam int ST_META_ERR = 5;
  localparam int ST_MIG_ERR = 6;
  localparam int ST_RESTORE_ERR = 7;
  localparam int ST_IDLE = 8;
  localparam int ST_SCAN_BUSY = 9;
  localparam int WMARK_LOW_SPACE = 0;
  localparam int WMARK_USAGE_OVER = 4;
  localparam int IRQ_META_ERR = 0;
  localparam int IRQ_MIG_ERR = 1;
  localparam int IRQ_LOW_SPACE = 2;
  localparam int IRQ_USAGE_WMARK = 3;
  localparam int IRQ_FLUSH_DONE = 4;
  localparam int IRQ_INIT_DONE = 5;
  localparam int IRQ_RESTORE_DONE = 6;

  // DRAM layout register defaults, in 4 KB units
  localparam bit [31:0] DEF_MAP_BASE = 32'h0;
  localparam bit [31:0] DEF_REC_BASE = 32'h20000;
  localparam bit [31:0] DEF_CTRL_BASE = 32'h28000;
  localparam bit [31:0] DEF_DATA_BASE = 32'h28001;
  localparam bit [31:0] DEF_DATA_LIMIT = 32'h800000;

  // Clock edge count, advanced by the testbench top with a nonblocking assignment so every
  // thread woken by an edge reads the same value
  longint tb_cycle = 0;

  // Errors counted by every checker in the testbench
  int unsigned error_count;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= error_print_limit) $error("%s", msg);
    else if (error_count == error_print_limit + 1) $error("further errors are counted only");
  endfunction

  // Cover points of the test plan, counted by name and printed at the end of a test
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  // xorshift64*, so a seed repeats a run
  class tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + int'(next() % (64'(high) - 64'(low) + 1));
    endfunction

    function bit percent(int unsigned p);
      return (next() % 100) < p;
    endfunction

    function bit [DATA_W-1:0] wide();
      bit [DATA_W-1:0] value;
      for (int i = 0; i < DATA_W / 64; i++) value[64*i+:64] = next();
      return value;
    endfunction
  endclass

  // One host burst, from issue to its last response
  class axi_txn;
    int port;
    bit write;
    bit [HOST_ID_W-1:0] id;
    bit [HOST_ADDR_W-1:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [DATA_W-1:0] wdata[$];
    bit [STRB_W-1:0] wstrb[$];
    int w_delay;
    bit w_withhold;
    bit refusal_expected;
    bit [DATA_W-1:0] exp_data[$];
    bit [STRB_W-1:0] exp_mask[$];
    bit [1:0] exp_resp;
    bit [DATA_W-1:0] alt_data[$];
    bit exp_missed;
    bit alt_missed;
    bit error_allowed;
    bit accepted;
    bit w_done;
    int beats_seen;
    int serial;
    longint t_issue;
    longint t_accept;
    longint t_first;
    longint t_done;
    longint t_w_done;
    bit [1:0] resp_seen;

    function int beats();
      return int'(len) + 1;
    endfunction

    function string describe();
      return $sformatf(
          "#%0d port %0d %s id %0h addr %010h len %0d size %0d burst %0d lock %0d",
          serial,
          port,
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst,
          lock
      );
    endfunction
  endclass

  // Burst address arithmetic
  function automatic bit [HOST_ADDR_W-1:0] beat_addr(axi_txn t, int k);
    longint unsigned bytes = 64'd1 << t.size;
    longint unsigned aligned = t.addr & ~(bytes - 1);
    longint unsigned total;
    longint unsigned lower;
    if (k == 0 || t.burst == BURST_FIXED) return t.addr;
    if (t.burst == BURST_INCR) return HOST_ADDR_W'(aligned + longint'(k) * bytes);
    total = bytes * (longint'(t.len) + 1);
    lower = t.addr & ~(total - 1);
    return HOST_ADDR_W'(lower + ((aligned - lower + longint'(k) * bytes) % total));
  endfunction

  function automatic bit [STRB_W-1:0] beat_lanes(axi_txn t, int k);
    longint unsigned bytes = 64'd1 << t.size;
    longint unsigned first = beat_addr(t, k);
    longint unsigned last = (first & ~(bytes - 1)) + bytes - 1;
    bit [STRB_W-1:0] lanes = '0;
    for (longint unsigned a = first; a <= last; a++) lanes[int'(a % STRB_W)] = 1'b1;
    return lanes;
  endfunction

  // First and last byte the burst touches
  function automatic void burst_span(axi_txn t, output longint unsigned first,
                                     output longint unsigned last);
    longint unsigned bytes = 64'd1 << t.size;
    longint unsigned total = bytes * (longint'(t.len) + 1);
    if (t.burst == BURST_WRAP) begin
      first = t.addr & ~(total - 1);
      last  = first + total - 1;
    end else if (t.burst == BURST_FIXED) begin
      first = t.addr;
      last  = (t.addr & ~(bytes - 1)) + bytes - 1;
    end else begin
      first = t.addr;
      last  = (t.addr & ~(bytes - 1)) + total - 1;
    end
  endfunction

  // Flat memory image per tenant and the outcome every request must have
  class tb_model;
    bit [DATA_W-1:0] line_data[longint];
    bit [STRB_W-1:0] line_unknown[longint];
    bit [HPN_W-1:0] part_base[NUM_TENANTS];
    bit [HPN_W-1:0] part_limit[NUM_TENANTS];
    bit [NUM_TENANTS-1:0] tenant_en;
    bit ready;
    bit errors_expected;
    int unsigned accepted_reads;
    int unsigned accepted_writes;
    int unsigned expected_errors;
    int unsigned port_errors[NUM_TENANTS];
    int unsigned refusals[NUM_TENANTS];
    string expectations[$];

    // Last access to each line, for the conflict cover points
    longint line_cycle[longint];
    bit line_write[longint];
    longint last_cycle[NUM_TENANTS][2];
    bit [HOST_ID_W-1:0] last_id[NUM_TENANTS][2];
    longint last_first_line[NUM_TENANTS][2];

    function longint line_key(int tenant, longint unsigned addr);
      return (longint'(tenant) << 32) | longint'(addr[35:6]);
    endfunction

    function void clear();
      line_data.delete();
      line_unknown.delete();
    endfunction

    function bit enabled(int tenant);
      return ready && tenant_en[tenant];
    endfunction

    function bit [1:0] outcome(axi_txn t);
      longint unsigned first;
      longint unsigned last;
      longint unsigned first_hpn;
      longint unsigned last_hpn;
      if (!enabled(t.port)) return RESP_SLVERR;
      if (t.burst == BURST_FIXED || t.burst == 2'd3) return RESP_SLVERR;
      burst_span(t, first, last);
      if ((first >> 36) != 0 || (last >> 36) != 0) return RESP_SLVERR;
      first_hpn = first >> 12;
      last_hpn  = last >> 12;
      if (first_hpn < part_base[t.port] || first_hpn >= part_limit[t.port]) return RESP_SLVERR;
      if (last_hpn < part_base[t.port] || last_hpn >= part_limit[t.port]) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    function void write_byte(int tenant, longint unsigned addr, bit [7:0] value, bit unknown);
      longint key = line_key(tenant, addr);
      int lane = int'(addr % 64);
      bit [DATA_W-1:0] line = line_data.exists(key) ? line_data[key] : '0;
      bit [STRB_W-1:0] mask = line_unknown.exists(key) ? line_unknown[key] : '0;
      line[8*lane+:8] = value;
      mask[lane] = unknown;
      line_data[key] = line;
      if (mask != 0 || line_unknown.exists(key)) line_unknown[key] = mask;
    endfunction

    function bit [7:0] read_byte(int tenant, longint unsigned addr, output bit unknown);
      longint key = line_key(tenant, addr);
      int lane = int'(addr % 64);
      unknown = line_unknown.exists(key) ? line_unknown[key][lane] : 1'b0;
      return line_data.exists(key) ? line_data[key][8*lane+:8] : 8'h00;
    endfunction

    function bit unknown_at(int tenant, longint unsigned addr);
      bit unknown;
      void'(read_byte(tenant, addr, unknown));
      return unknown;
    endfunction

    function void cover_request(axi_txn t);
      longint unsigned first;
      longint unsigned last;
      int dir = t.write ? 1 : 0;
      burst_span(t, first, last);
      cover_hit($sformatf("burst %0d size %0d", t.burst, t.size));
      if (t.burst == BURST_WRAP) cover_hit($sformatf("wrap beats %0d", t.beats()));
      if (t.burst == BURST_INCR && (t.addr & ((64'd1 << t.size) - 1)) != 0)
        cover_hit("unaligned INCR");
      if (t.lock) cover_hit("exclusive");
      if (!enabled(t.port)) cover_hit("SLVERR disabled tenant");
      else if (t.burst == BURST_FIXED) cover_hit("SLVERR FIXED");
      else if ((last >> 36) != 0) cover_hit("SLVERR 64 GiB");
      else if (t.exp_resp != RESP_OKAY) cover_hit("SLVERR partition");
      if (t.write) begin
        foreach (t.wstrb[k]) begin
          if ((t.wstrb[k] & beat_lanes(t, k)) != beat_lanes(t, k)) begin
            cover_hit("partial strobes");
            break;
          end
        end
      end
      if (last_cycle[t.port][dir] == tb_cycle - 1 && last_id[t.port][dir] == t.id)
        cover_hit($sformatf("same-ID %s on consecutive cycles", t.write ? "writes" : "reads"));
      if (!t.write && last_cycle[t.port][1] == tb_cycle &&
          last_first_line[t.port][1] == longint'(first >> 6))
        cover_hit("AW and AR of one line in one cycle");
      last_cycle[t.port][dir] = tb_cycle;
      last_id[t.port][dir] = t.id;
      last_first_line[t.port][dir] = longint'(first >> 6);
      if (t.exp_resp != RESP_OKAY) return;
      for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
        longint key = line_key(t.port, line << 6);
        if (line_cycle.exists(
                key
            ) && (t.write || line_write[key]) && tb_cycle - line_cycle[key] <= 11)
          cover_hit($sformatf("conflict on a line after %0d cycles", tb_cycle - line_cycle[key]));
        line_cycle[key] = tb_cycle;
        line_write[key] = t.write;
      end
    endfunction

    // Requests touching the line at trace_addr are printed, for debugging
    longint unsigned trace_addr = '1;

    function void trace(axi_txn t, string what);
      longint unsigned first;
      longint unsigned last;
      burst_span(t, first, last);
      if ((trace_addr >> 6) >= (first >> 6) && (trace_addr >> 6) <= (last >> 6))
        $display("trace %0d: %s %s resp %0d", tb_cycle, what, t.describe(), t.exp_resp);
    endfunction

    // Takes effect at acceptance, which is the order the controller must show
    function void accept(axi_txn t);
      t.exp_resp = outcome(t);
      if (trace_addr != '1) trace(t, "accepted");
      cover_request(t);
      t.error_allowed = errors_expected;
      if (t.exp_resp != RESP_OKAY) begin
        expected_errors++;
        port_errors[t.port]++;
      end

      // A rewrite the test knows will be refused for space or quota leaves its lines as they were
      if (t.refusal_expected && t.exp_resp == RESP_OKAY) begin
        t.exp_resp = RESP_SLVERR;
        refusals[t.port]++;
        cover_hit("SLVERR space or quota");
      end

      if (t.write) begin
        accepted_writes++;
        if (t.exp_resp == RESP_OKAY) begin
          for (int k = 0; k < t.beats(); k++) begin
            bit [STRB_W-1:0] lanes = beat_lanes(t, k) & t.wstrb[k];
            longint unsigned base = beat_addr(t, k) & ~64'd63;
            for (int b = 0; b < STRB_W; b++)
            if (lanes[b]) write_byte(t.port, base + b, t.wdata[k][8*b+:8], 1'b0);
          end
        end
      end else begin
        accepted_reads++;
        t.exp_data.delete();
        t.exp_mask.delete();
        for (int k = 0; k < t.beats(); k++) begin
          bit [DATA_W-1:0] data = '0;
          bit [STRB_W-1:0] mask = beat_lanes(t, k);
          longint unsigned base = beat_addr(t, k) & ~64'd63;
          if (t.exp_resp == RESP_OKAY) begin
            for (int b = 0; b < STRB_W; b++) begin
              bit unknown;
              if (mask[b]) begin
                data[8*b+:8] = read_byte(t.port, base + b, unknown);
                if (unknown) mask[b] = 1'b0;
              end
            end
          end
          t.exp_data.push_back(data);
          t.exp_mask.push_back(mask);
        end
      end
    endfunction

    // A write that failed leaves every line it touches undefined
    function void poison(axi_txn t);
      longint unsigned first;
      longint unsigned last;
      burst_span(t, first, last);
      for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
        longint key = line_key(t.port, line << 6);
        line_unknown[key] = '1;
        if (!line_data.exists(key)) line_data[key] = '0;
      end
    endfunction

    // Page release: every line of the page reads zero from now on
    function void release_page(int tenant, longint unsigned hpn);
      for (longint unsigned line = 0; line < 64; line++) begin
        longint key = line_key(tenant, (hpn << 12) + 64 * line);
        line_data.delete(key);
        line_unknown.delete(key);
      end
    endfunction

    // A write that the specification orders after a later event takes effect again here
    function void apply_write(axi_txn t);
      for (int k = 0; k < t.beats(); k++) begin
        bit [STRB_W-1:0] lanes = beat_lanes(t, k) & t.wstrb[k];
        longint unsigned base = beat_addr(t, k) & ~64'd63;
        for (int b = 0; b < STRB_W; b++)
        if (lanes[b]) write_byte(t.port, base + b, t.wdata[k][8*b+:8], 1'b0);
      end
    endfunction

    // Expected data of an accepted read, taken again from the image as it is now
    function void expect_read(axi_txn t);
      if (t.exp_resp != RESP_OKAY) return;
      for (int k = 0; k < t.beats(); k++) begin
        bit [DATA_W-1:0] data = '0;
        bit [STRB_W-1:0] mask = beat_lanes(t, k);
        longint unsigned base = beat_addr(t, k) & ~64'd63;
        for (int b = 0; b < STRB_W; b++) begin
          bit unknown;
          if (mask[b]) begin
            data[8*b+:8] = read_byte(t.port, base + b, unknown);
            if (unknown) mask[b] = 1'b0;
          end
        end
        t.exp_data[k] = data;
        t.exp_mask[k] = mask;
      end
    endfunction

    function void dump(string path, bit [31:0] map_base, bit [31:0] data_base,
                       bit [31:0] data_limit, bit [31:0] rec_base, bit [31:0] ctrl_base);
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(fd, "layout %0h %0h %0h %0h %0h", map_base, rec_base, ctrl_base, data_base,
                data_limit);
      for (int t = 0; t < NUM_TENANTS; t++)
      $fdisplay(fd, "partition %0d %0h %0h", t, part_base[t], part_limit[t]);
      foreach (expectations[i]) $fdisplay(fd, "%s", expectations[i]);
      foreach (line_data[key]) begin
        bit [STRB_W-1:0] mask = line_unknown.exists(key) ? line_unknown[key] : '0;
        $fdisplay(fd, "line %0d %06h %02h %0128h %016h", int'(key >> 32), key[29:6], key[5:0],
                  line_data[key], mask);
      end
      $fclose(fd);
    endfunction
  endclass

endpackage
