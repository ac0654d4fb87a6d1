// AXI4 DRAM model behind the memory port, with the port's traffic counters
package tb_dram_pkg;
  import imc_pkg::*;
  import tb_pkg::*;

  class tb_dram_burst;
    bit [MEM_ID_W-1:0] id;
    bit [DRAM_ADDR_W-1:0] addr;
    bit [7:0] len;
    bit [MEM_USER_W-1:0] user;
    longint t_accept;
    longint ready_at;
    int beat;
    bit error;
    bit held;
    bit withheld;
    int delayed_by;
    longint b_at = -1;
    longint r_done = -1;
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    longint w_cycles[$];

    function int tenant();
      return int'(user[1:0]);
    endfunction

    function bit background();
      return user[2];
    endfunction
  endclass

  class tb_dram;
    virtual tb_mem_if vif;
    tb_rng rng;
    bit [DATA_W-1:0] mem[longint];
    longint unsigned fill_seed;

    // Knobs
    int base_latency = 64;
    int extra_latency = 16;
    int write_latency = 8;
    int write_extra = 8;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    bit interleave;
    bit random_fill;
    int read_error_rate;
    int write_error_rate;
    int class_read_error_rate[3];
    int class_write_error_rate[3];
    longint unsigned error_low[$];
    longint unsigned error_high[$];
    bit error_on_read[$];
    bit error_on_write[$];
    int bg_share;
    int data_read_delays[$];
    int migr_read_extra;
    int tenant_read_extra[NUM_TENANTS];

    // Reads that touch an address range answer that many cycles later, and each one so slowed is
    // logged while the log is on
    longint unsigned slow_low[$];
    longint unsigned slow_high[$];
    int slow_cycles[$];
    bit log_delayed;
    tb_dram_burst delayed_log[$];

    // One armed error on the n-th background metadata access (AR or AW) inside an address range
    int armed_index = -1;
    int armed_seen;
    longint unsigned armed_low;
    longint unsigned armed_high;
    longint armed_hit = -1;
    bit armed_hit_write;
    longint unsigned armed_hit_addr;

    // B of background migration writes held back until released. The cycle of the last B
    // handshake of a held write is kept with the migration writes issued by then, because the
    // writes of a later job would otherwise hide it.
    localparam longint HELD = 64'h7fff_ffff_ffff_ffff;
    bit hold_migr_b;
    longint held_b_at = -1;
    longint unsigned held_b_writes;

    // B of writes that touch an address range never sent while the hold is on. Reset drops them,
    // as it drops every burst in flight, so a held write never lands.
    longint unsigned hold_b_low;
    longint unsigned hold_b_high;
    tb_dram_burst withheld_b[$];
    int unsigned withheld_writes;

    // R data of reads that touch an address range answered a fixed number of cycles after their
    // AR, one entry per range. A read's time is set at its AR, so clearing the ranges does not
    // speed up a read already delayed.
    longint unsigned delay_r_low[$];
    longint unsigned delay_r_high[$];
    int delay_r_cycles[$];
    int unsigned delay_r_hits[$];
    longint delay_r_first[$];

    // W beats of each tenant in the measured window
    longint unsigned w_beats_by_tenant[NUM_TENANTS];

    // Every answered write, with the cycle of its B, while the log is on
    bit log_b;
    tb_dram_burst b_log[$];

    // Written bytes outside the allowed ranges, while the watch is on
    bit watch_writes;
    longint unsigned allowed_low[$];
    longint unsigned allowed_high[$];
    longint unsigned stray_beats;
    longint unsigned stray_first;
    longint unsigned stray_last;

    // Every accepted AR, for monitors in the tests
    bit log_ar;
    tb_dram_burst ar_log[$];

    // One error on a background burst of a class and direction, after skipping as many
    int bg_error_class = -1;
    bit bg_error_write;
    int bg_error_skip;
    int unsigned bg_error_fired;

    // Errors on the allocator's writes (background metadata) inside address ranges, in parts per
    // 10,000 writes
    int alloc_write_error_rate;
    longint unsigned alloc_error_low[$];
    longint unsigned alloc_error_high[$];
    int unsigned alloc_write_errors;
    longint alloc_write_error_first = -1;

    // Foreground AR and AW handshake cycles of each tenant since its last background one, and the
    // longest such run while the watch is on
    bit watch_bg_turn;
    longint last_request_cycle[NUM_TENANTS];
    longint last_bg_request[NUM_TENANTS];
    int fg_since_bg[NUM_TENANTS];
    int fg_since_bg_peak[NUM_TENANTS];

    // Requests in flight
    tb_dram_burst reads[$];
    tb_dram_burst r_current;
    tb_dram_burst writes_waiting_data[$];
    tb_dram_burst writes_waiting_b[$];
    tb_dram_burst b_current;
    bit [DATA_W-1:0] early_data[$];
    bit [STRB_W-1:0] early_strb[$];
    bit early_last[$];
    longint early_cycle[$];

    // Port counters
    longint measure_from = -1;
    longint measure_to = -1;
    longint unsigned beats_by_tenant[NUM_TENANTS];
    longint unsigned beats_total;
    longint unsigned read_bursts;
    longint unsigned write_bursts;
    longint unsigned bg_beats;
    longint unsigned bg_bursts[2][4];
    longint unsigned bg_b_done[4];
    longint unsigned errors_injected;
    int max_reads_in_flight;
    int bg_window[BG_WINDOW];
    int bg_window_sum;
    int bg_window_peak;
    longint last_read_latency;
    longint last_read_accept;
    longint max_read_latency[NUM_TENANTS];
    longint max_write_latency[NUM_TENANTS];

    // Background traffic span, from the first request to the last beat, and the W beats alone
    longint bg_first_request = -1;
    longint bg_last_beat = -1;
    longint bg_first_w = -1;
    longint bg_last_w = -1;
    int bg_w_beats;
    int bg_r_beats;
    longint migr_first_w = -1;
    longint migr_last_w = -1;
    int migr_w_beats;

    function new(virtual tb_mem_if mem_vif, longint unsigned seed);
      vif = mem_vif;
      rng = new(seed * 8 + 7);
      fill_seed = seed;
    endfunction

    // Content of a beat nobody wrote
    function bit [DATA_W-1:0] unwritten(longint unsigned index);
      bit [DATA_W-1:0] value = '0;
      bit [63:0] x;
      if (!random_fill) return '0;
      for (int i = 0; i < DATA_W / 64; i++) begin
        x = (index * 8 + i) ^ (fill_seed << 40) ^ 64'h5851_f42d_4c95_7f2d;
        x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
        x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
        value[64*i+:64] = x ^ (x >> 31);
      end
      return value;
    endfunction

    function bit [DATA_W-1:0] peek(longint unsigned index);
      return mem.exists(index) ? mem[index] : unwritten(index);
    endfunction

    function void poke(longint unsigned index, bit [DATA_W-1:0] data, bit [STRB_W-1:0] strb);
      bit [DATA_W-1:0] value = peek(index);
      for (int b = 0; b < STRB_W; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      mem[index] = value;
    endfunction

    // Rates are in parts per 10,000 bursts
    function bit inject(longint unsigned addr, int beats, bit is_write, bit [MEM_USER_W-1:0] user);
      int rate = is_write ? write_error_rate : read_error_rate;
      int mclass = int'(user[4:3]);
      if (user[2] && bg_error_class == mclass && bg_error_write == is_write) begin
        if (bg_error_skip == 0) begin
          bg_error_class = -1;
          bg_error_fired++;
          return 1'b1;
        end
        bg_error_skip--;
      end
      if (is_write && alloc_write_error_rate > 0 && mclass == int'(CLASS_META) && user[2]) begin
        foreach (alloc_error_low[i]) begin
          if (addr >= alloc_error_low[i] && addr < alloc_error_high[i]) begin
            if (int'(rng.next() % 10000) < alloc_write_error_rate) begin
              alloc_write_errors++;
              if (alloc_write_error_first < 0) alloc_write_error_first = tb_cycle;
              return 1'b1;
            end
            break;
          end
        end
      end
      if (armed_index >= 0 && mclass == int'(CLASS_META) && user[2] && addr >= armed_low &&
          addr < armed_high) begin
        if (armed_seen == armed_index) begin
          armed_index = -1;
          armed_hit = tb_cycle;
          armed_hit_write = is_write;
          armed_hit_addr = addr;
          return 1'b1;
        end
        armed_seen++;
      end
      if (mclass < 3) begin
        int class_rate = is_write ? class_write_error_rate[mclass] : class_read_error_rate[mclass];
        if (class_rate > 0 && int'(rng.next() % 10000) < class_rate) return 1'b1;
      end
      foreach (error_low[i]) begin
        if ((is_write ? error_on_write[i] : error_on_read[i]) && addr < error_high[i] &&
            addr + 64 * beats > error_low[i])
          return 1'b1;
      end
      return rate > 0 && int'(rng.next() % 10000) < rate;
    endfunction

    function void slow_reads(longint unsigned low, longint unsigned high, int cycles);
      slow_low.push_back(low);
      slow_high.push_back(high);
      slow_cycles.push_back(cycles);
    endfunction

    function void clear_slow_reads();
      slow_low.delete();
      slow_high.delete();
      slow_cycles.delete();
    endfunction

    // The longest slowdown of the ranges a burst touches
    function int read_slowdown(longint unsigned addr, int beats);
      int cycles = 0;
      foreach (slow_low[i])
        if (addr < slow_high[i] && addr + 64 * beats > slow_low[i] && slow_cycles[i] > cycles)
          cycles = slow_cycles[i];
      return cycles;
    endfunction

    function void add_error_range(longint unsigned low, longint unsigned high, bit on_read,
                                  bit on_write);
      error_low.push_back(low);
      error_high.push_back(high);
      error_on_read.push_back(on_read);
      error_on_write.push_back(on_write);
    endfunction

    function void arm_error(int index, longint unsigned low, longint unsigned high);
      armed_index = index;
      armed_seen = 0;
      armed_low = low;
      armed_high = high;
      armed_hit = -1;
    endfunction

    // Reads of a tenant still waiting answer after the base latency from now, at the latest
    function void release_reads(int tenant);
      foreach (reads[i])
        if (reads[i].tenant() == tenant && reads[i].ready_at > tb_cycle + base_latency)
          reads[i].ready_at = tb_cycle + base_latency;
    endfunction

    function void delay_reads(longint unsigned low, longint unsigned high, int cycles);
      delay_r_low.push_back(low);
      delay_r_high.push_back(high);
      delay_r_cycles.push_back(cycles);
      delay_r_hits.push_back(0);
      delay_r_first.push_back(-1);
    endfunction

    function void clear_read_delays();
      delay_r_low.delete();
      delay_r_high.delete();
      delay_r_cycles.delete();
      delay_r_hits.delete();
      delay_r_first.delete();
    endfunction

    // A delayed read of several ranges takes the longest delay
    function void delay_read(tb_dram_burst burst);
      foreach (delay_r_low[i]) begin
        if (longint'(burst.addr) < delay_r_high[i] &&
            longint'(burst.addr) + 64 * (int'(burst.len) + 1) > delay_r_low[i]) begin
          if (burst.ready_at < burst.t_accept + delay_r_cycles[i])
            burst.ready_at = burst.t_accept + delay_r_cycles[i];
          if (delay_r_hits[i] == 0) delay_r_first[i] = burst.t_accept;
          delay_r_hits[i]++;
        end
      end
    endfunction

    function void allow_writes(longint unsigned low, longint unsigned high);
      allowed_low.push_back(low);
      allowed_high.push_back(high);
    endfunction

    // A beat is stray when a strobed byte lies outside every range, or when no byte of it lies
    // inside one, so that a write of empty strobes to a wrong address is caught too
    function void check_stray(longint unsigned address, bit [STRB_W-1:0] strb);
      bit touches = 1'b0;
      bit stray = 1'b0;
      for (int b = 0; b < STRB_W; b++) begin
        bit inside_range;
        inside_range = 1'b0;
        foreach (allowed_low[i])
          if (address + b >= allowed_low[i] && address + b < allowed_high[i]) inside_range = 1'b1;
        if (inside_range) touches = 1'b1;
        if (strb[b] && !inside_range) stray = 1'b1;
      end
      if (stray || !touches) begin
        if (stray_beats == 0) stray_first = address;
        stray_last = address;
        stray_beats++;
      end
    endfunction

    function void clear_bg_span();
      bg_first_request = -1;
      bg_last_beat = -1;
      bg_first_w = -1;
      bg_last_w = -1;
      bg_w_beats = 0;
      bg_r_beats = 0;
      migr_first_w = -1;
      migr_last_w = -1;
      migr_w_beats = 0;
    endfunction

    function void note_bg_request(bit [MEM_USER_W-1:0] user);
      int t = int'(user[1:0]);
      if (user[2] && bg_first_request < 0) bg_first_request = tb_cycle;
      if (user[2]) begin
        last_bg_request[t] = tb_cycle;
        fg_since_bg[t] = 0;
      end else if (last_request_cycle[t] != tb_cycle && last_bg_request[t] != tb_cycle) begin
        fg_since_bg[t]++;
        if (watch_bg_turn && fg_since_bg[t] > fg_since_bg_peak[t]) fg_since_bg_peak[t] = fg_since_bg[t];
      end
      last_request_cycle[t] = tb_cycle;
    endfunction

    function void clear_errors();
      error_low.delete();
      error_high.delete();
      error_on_read.delete();
      error_on_write.delete();
      armed_index = -1;
      read_error_rate = 0;
      write_error_rate = 0;
      class_read_error_rate = '{default: 0};
      class_write_error_rate = '{default: 0};
      bg_error_class = -1;
      alloc_write_error_rate = 0;
    endfunction

    function void abort();
      reads.delete();
      writes_waiting_data.delete();
      writes_waiting_b.delete();
      withheld_b.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      early_cycle.delete();
      r_current = null;
      b_current = null;
    endfunction

    function void idle_outputs();
      vif.arready = 1'b0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.rvalid = 1'b0;
      vif.bvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
    endfunction

    task automatic run();
      idle_outputs();
      fork
        count_cycles();
        take_ar();
        take_aw();
        take_w();
        give_r();
        give_b();
      join_none
    endtask

    function bit measured(longint when);
      return measure_from >= 0 && when >= measure_from && (measure_to < 0 || when < measure_to);
    endfunction

    // A beat is counted in the cycle it crosses the port
    function void count_beat(tb_dram_burst burst, longint when);
      if (measured(when)) begin
        beats_by_tenant[burst.tenant()]++;
        beats_total++;
      end
      if (burst.background()) begin
        bg_beats++;
        bg_last_beat = when;
        if (tb_cycle - when < BG_WINDOW) begin
          bg_window[int'(when%BG_WINDOW)]++;
          bg_window_sum++;
          if (bg_window_sum > bg_window_peak) bg_window_peak = bg_window_sum;
          if (bg_share > 0 && bg_window_sum > bg_share)
            tb_error($sformatf(
                     "memory port: %0d background beats in the 4096 cycles up to %0d, share %0d",
                     bg_window_sum,
                     tb_cycle,
                     bg_share
                     ));
        end
      end
    endfunction

    // The slot of the coming edge is emptied half a cycle ahead
    task automatic count_cycles();
      forever begin
        @(negedge vif.clk);
        bg_window_sum -= bg_window[int'(tb_cycle%BG_WINDOW)];
        bg_window[int'(tb_cycle%BG_WINDOW)] = 0;
      end
    endtask

    task automatic take_ar();
      forever begin
        @(negedge vif.clk);
        vif.arready = vif.rst_n && (ar_ready_percent >= 100 || rng.percent(ar_ready_percent));
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          abort();
          continue;
        end
        if (vif.arvalid && vif.arready) begin
          tb_dram_burst burst = new();
          burst.id = vif.arid;
          burst.addr = vif.araddr;
          burst.len = vif.arlen;
          burst.user = vif.aruser;
          burst.t_accept = tb_cycle;
          burst.ready_at = tb_cycle + base_latency + rng.range(0, extra_latency);
          if (vif.aruser[4:3] == CLASS_DATA && data_read_delays.size() > 0)
            burst.ready_at = tb_cycle + base_latency + data_read_delays.pop_front();
          if (vif.aruser[4:3] == CLASS_MIGR) burst.ready_at += migr_read_extra;
          burst.ready_at += tenant_read_extra[burst.tenant()];
          burst.delayed_by = read_slowdown(vif.araddr, int'(vif.arlen) + 1);
          burst.ready_at += burst.delayed_by;
          if (burst.delayed_by > 0 && log_delayed) delayed_log.push_back(burst);
          delay_read(burst);
          burst.error = inject(vif.araddr, int'(vif.arlen) + 1, 1'b0, vif.aruser);
          if (burst.error) errors_injected++;
          for (int k = 0; k <= int'(vif.arlen); k++)
          burst.data.push_back(peek((longint'(vif.araddr) >> 6) + k));
          reads.push_back(burst);
          if (log_ar) ar_log.push_back(burst);
          note_bg_request(vif.aruser);
          read_bursts++;
          if (burst.background()) bg_bursts[0][burst.user[4:3]]++;
          if (reads.size() > max_reads_in_flight) max_reads_in_flight = reads.size();
        end
      end
    endtask

    task automatic take_aw();
      forever begin
        @(negedge vif.clk);
        vif.awready = vif.rst_n && (aw_ready_percent >= 100 || rng.percent(aw_ready_percent));
        @(posedge vif.clk);
        if (vif.rst_n && vif.awvalid && vif.awready) begin
          tb_dram_burst burst = new();
          burst.id = vif.awid;
          burst.addr = vif.awaddr;
          burst.len = vif.awlen;
          burst.user = vif.awuser;
          burst.t_accept = tb_cycle;
          burst.error = inject(vif.awaddr, int'(vif.awlen) + 1, 1'b1, vif.awuser);
          if (burst.error) errors_injected++;
          writes_waiting_data.push_back(burst);
          note_bg_request(vif.awuser);
          write_bursts++;
          if (burst.background()) bg_bursts[1][burst.user[4:3]]++;
          while (early_data.size() > 0 && writes_waiting_data.size() > 0)
          void'(add_w_beat(
              early_data.pop_front(),
              early_strb.pop_front(),
              early_last.pop_front(),
              early_cycle.pop_front()
          ));
        end
      end
    endtask

    task automatic take_w();
      forever begin
        @(negedge vif.clk);
        vif.wready = vif.rst_n && (w_ready_percent >= 100 || rng.percent(w_ready_percent));
        @(posedge vif.clk);
        if (vif.rst_n && vif.wvalid && vif.wready) begin
          if (writes_waiting_data.size() == 0) begin
            early_data.push_back(vif.wdata);
            early_strb.push_back(vif.wstrb);
            early_last.push_back(vif.wlast);
            early_cycle.push_back(tb_cycle);
          end else begin
            void'(add_w_beat(vif.wdata, vif.wstrb, vif.wlast, tb_cycle));
          end
        end
      end
    endtask

    // Returns 0 when no write is waiting for the beat
    function bit add_w_beat(bit [DATA_W-1:0] data, bit [STRB_W-1:0] strb, bit last, longint when);
      tb_dram_burst burst;
      if (writes_waiting_data.size() == 0) return 1'b0;
      burst = writes_waiting_data[0];
      burst.data.push_back(data);
      burst.strb.push_back(strb);
      burst.w_cycles.push_back(when);
      if (watch_writes) check_stray(burst.addr + 64 * (burst.data.size() - 1), strb);
      count_beat(burst, when);
      if (measured(when)) w_beats_by_tenant[burst.tenant()]++;
      if (burst.background()) begin
        if (bg_first_w < 0) bg_first_w = when;
        bg_last_w = when;
        bg_w_beats++;
      end
      if (burst.user[4:3] == CLASS_MIGR) begin
        if (migr_first_w < 0) migr_first_w = when;
        migr_last_w = when;
        migr_w_beats++;
      end
      if (last != (burst.data.size() == int'(burst.len) + 1))
        tb_error($sformatf(
                 "memory port: WLAST %0d on beat %0d of a %0d-beat write to %09h",
                 last,
                 burst.data.size() - 1,
                 int'(burst.len) + 1,
                 burst.addr
                 ));
      if (last || burst.data.size() == int'(burst.len) + 1) begin
        void'(writes_waiting_data.pop_front());
        check_write_overlap(burst);
        burst.ready_at = tb_cycle + write_latency + rng.range(0, write_extra);
        if (hold_migr_b && burst.background() && burst.user[4:3] == CLASS_MIGR) begin
          burst.ready_at = HELD;
          burst.held = 1'b1;
        end
        if (longint'(burst.addr) < hold_b_high &&
            longint'(burst.addr) + 64 * burst.data.size() > hold_b_low) begin
          burst.withheld = 1'b1;
          withheld_b.push_back(burst);
          withheld_writes++;
        end
        writes_waiting_b.push_back(burst);
      end
      return 1'b1;
    endfunction

    // Two writes in flight to the same bytes break the controller's ordering rule
    function void check_write_overlap(tb_dram_burst burst);
      foreach (writes_waiting_b[i]) begin
        tb_dram_burst other = writes_waiting_b[i];
        for (int k = 0; k < burst.data.size(); k++) begin
          for (int j = 0; j < other.data.size(); j++) begin
            if ((burst.addr >> 6) + k == (other.addr >> 6) + j && (burst.strb[k] & other.strb[j]) != 0)
              tb_error($sformatf(
                       "memory port: writes %0h and %0h in flight to the same bytes at %09h",
                       other.id,
                       burst.id,
                       ((burst.addr >> 6) + k) << 6
                       ));
          end
        end
      end
    endfunction

    function int held_migr_b();
      int count = 0;
      foreach (writes_waiting_b[i]) if (writes_waiting_b[i].ready_at == HELD) count++;
      return count;
    endfunction

    // Held B responses answer from now on, all but the last few held
    function void release_migr_b(int keep = 0);
      int left = held_migr_b() - keep;
      foreach (writes_waiting_b[i]) begin
        if (left > 0 && writes_waiting_b[i].ready_at == HELD) begin
          writes_waiting_b[i].ready_at = tb_cycle;
          left--;
        end
      end
    endfunction

    function void hold_b(longint unsigned low, longint unsigned high);
      hold_b_low  = low;
      hold_b_high = high;
    endfunction

    // Cycle of the last logged B whose write strobed every byte of the range, or -1
    function longint answered_at(longint unsigned addr, int bytes);
      for (int i = b_log.size() - 1; i >= 0; i--) begin
        tb_dram_burst burst = b_log[i];
        int covered = 0;
        foreach (burst.data[k]) begin
          longint unsigned beat = ((longint'(burst.addr) >> 6) + k) << 6;
          for (int b = 0; b < STRB_W; b++)
          if (burst.strb[k][b] && beat + b >= addr && beat + b < addr + bytes) covered++;
        end
        if (covered == bytes) return burst.b_at;
      end
      return -1;
    endfunction

    // A burst may answer when its time has come and no older one has its ID
    function bit eligible(tb_dram_burst pending[$], int index);
      if (pending[index].ready_at > tb_cycle || pending[index].withheld) return 1'b0;
      for (int i = 0; i < index; i++) if (pending[i].id == pending[index].id) return 1'b0;
      return 1'b1;
    endfunction

    task automatic give_r();
      int candidates[$];
      bit holding;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          vif.rvalid = 1'b0;
          r_current = null;
          holding = 1'b0;
          continue;
        end
        if (!holding) begin
          if (r_current == null || interleave) begin
            candidates.delete();
            foreach (reads[i]) if (eligible(reads, i)) candidates.push_back(i);
            if (candidates.size() > 0)
              r_current = reads[candidates[rng.range(0, candidates.size()-1)]];
          end
          vif.rvalid = r_current != null;
          if (r_current != null) begin
            holding   = 1'b1;
            vif.rid   = r_current.id;
            vif.rdata = r_current.error ? rng.wide() : r_current.data[r_current.beat];
            vif.rresp = r_current.error ? RESP_SLVERR : RESP_OKAY;
            vif.rlast = r_current.beat == int'(r_current.len);
          end
        end
        @(posedge vif.clk);
        if (vif.rst_n && vif.rvalid && vif.rready) begin
          holding = 1'b0;
          if (r_current.beat == 0) begin
            last_read_latency = tb_cycle - r_current.t_accept;
            last_read_accept  = r_current.t_accept;
          end
          count_beat(r_current, tb_cycle);
          if (r_current.background()) bg_r_beats++;
          r_current.beat++;
          if (r_current.beat > int'(r_current.len)) begin
            r_current.r_done = tb_cycle;
            if (tb_cycle - r_current.t_accept > max_read_latency[r_current.tenant()])
              max_read_latency[r_current.tenant()] = tb_cycle - r_current.t_accept;
            foreach (reads[i]) begin
              if (reads[i] == r_current) begin
                reads.delete(i);
                break;
              end
            end
            r_current = null;
          end
          if (interleave) r_current = null;
        end
      end
    endtask

    task automatic give_b();
      int candidates[$];
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          vif.bvalid = 1'b0;
          b_current  = null;
          continue;
        end
        if (b_current == null) begin
          candidates.delete();
          foreach (writes_waiting_b[i]) if (eligible(writes_waiting_b, i)) candidates.push_back(i);
          if (candidates.size() > 0)
            b_current = writes_waiting_b[candidates[rng.range(0, candidates.size()-1)]];
        end
        vif.bvalid = b_current != null;
        if (b_current != null) begin
          vif.bid   = b_current.id;
          vif.bresp = b_current.error ? RESP_SLVERR : RESP_OKAY;
        end
        @(posedge vif.clk);
        if (vif.rst_n && vif.bvalid && vif.bready) begin
          if (b_current.background()) bg_b_done[b_current.user[4:3]]++;
          if (b_current.held) begin
            held_b_at = tb_cycle;
            held_b_writes = bg_bursts[1][CLASS_MIGR];
          end
          b_current.b_at = tb_cycle;
          if (log_b) b_log.push_back(b_current);
          if (tb_cycle - b_current.t_accept > max_write_latency[b_current.tenant()])
            max_write_latency[b_current.tenant()] = tb_cycle - b_current.t_accept;
          if (!b_current.error)
            for (int k = 0; k <= int'(b_current.len); k++)
            poke((longint'(b_current.addr) >> 6) + k, b_current.data[k], b_current.strb[k]);
          foreach (writes_waiting_b[i]) begin
            if (writes_waiting_b[i] == b_current) begin
              writes_waiting_b.delete(i);
              break;
            end
          end
          b_current = null;
        end
      end
    endtask

    function void dump(string path);
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return;
      end
      foreach (mem[index]) $fdisplay(fd, "%09h %0128h", index << 6, mem[index]);
      $fclose(fd);
    endfunction
  endclass

endpackage
