// Request table of the hot unit. Every looked-up request takes a slot, which holds its
// entry fields and the counters that decide when it is finished, and the finished slots
// answer imc_ingress one per cycle. Requests with a lookup error or a COLD page finish at once.
module imc_hot_reqs
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Looked-up requests
    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  hot_req_t               i_req,
    output logic [NUM_TENANTS-1:0] o_req_room,

    // Context and pending work
    output req_info_t [NUM_SLOTS-1:0] o_info,
    output logic      [NUM_SLOTS-1:0] o_valid,
    output logic      [NUM_SLOTS-1:0] o_rd_pending,
    output logic      [NUM_SLOTS-1:0] o_wr_pending,
    output logic                      o_new_rd_valid,
    output logic      [   SLOT_W-1:0] o_new_rd_slot,
    output req_info_t                 o_new_rd_info,
    input  logic                      i_new_rd_take,
    input  logic      [NUM_SLOTS-1:0] i_rd_take,
    input  logic                      i_wr_take_valid,
    input  logic      [   SLOT_W-1:0] i_wr_take_slot,
    input  logic      [NUM_SLOTS-1:0] i_wr_aside,
    input  logic    [NUM_TENANTS-1:0] i_wr_backed_up,

    // Read lines delivered, and read errors of any line
    input logic              i_line_valid,
    input logic              i_line_host,
    input logic              i_line_mem_err,
    input logic              i_line_bad,
    input logic [SLOT_W-1:0] i_line_slot,

    // Write sequencing
    input logic              i_wr_issue_valid,
    input logic [SLOT_W-1:0] i_wr_issue_slot,
    input logic              i_seq_done_valid,
    input logic [SLOT_W-1:0] i_seq_done_slot,
    input logic              i_commit_valid,
    input logic [SLOT_W-1:0] i_commit_slot,

    // Write outcomes
    input  logic                             i_overflow_valid,
    input  logic [   SLOT_W-1:0]             i_overflow_slot,
    input  logic [   LINE_W-1:0]             i_overflow_line,
    input  logic                             i_zero_wr_valid,
    input  logic [   SLOT_W-1:0]             i_zero_wr_slot,
    input  logic [NUM_SLOTS-1:0]             i_wr_err,
    input  logic [NUM_SLOTS-1:0]             i_quiet,
    output logic [NUM_SLOTS-1:0]             o_overflow,
    output logic [NUM_SLOTS-1:0][LINE_W-1:0] o_park_line,
    output logic [NUM_SLOTS-1:0]             o_one_left,

    // Completions
    output logic                        o_done_valid,
    output req_done_t                   o_done,
    output logic      [NUM_TENANTS-1:0] o_cnt_err_memory,
    output logic                        o_idle
);

  // Slot state
  req_info_t [NUM_SLOTS-1:0]                   info_r;
  logic      [NUM_SLOTS-1:0]                   valid_r;
  logic      [NUM_SLOTS-1:0]                   immediate_r;
  logic      [NUM_SLOTS-1:0]                   rd_pending_r;
  logic      [NUM_SLOTS-1:0]                   wr_pending_r;
  logic      [NUM_SLOTS-1:0]                   seq_done_r;
  logic      [NUM_SLOTS-1:0]                   err_r;
  logic      [NUM_SLOTS-1:0]                   mem_err_r;
  logic      [NUM_SLOTS-1:0]                   overflow_r;
  logic      [NUM_SLOTS-1:0]                   zero_wr_r;
  logic      [NUM_SLOTS-1:0]                   cold_r;
  logic      [NUM_SLOTS-1:0][      LINE_W-1:0] park_line_r;
  logic      [NUM_SLOTS-1:0][LINE_COUNT_W-1:0] lines_left_r;

  // Free slot
  // Slots 4t to 4t + 3 are tenant t's own, and the upper 48 are shared. A tenant takes its own
  // slots first, and a shared one only while no read of it waits for its address generator and
  // no write of it waits for the write sequencer while it is backed up. Such requests wait for
  // the tenant's turn at the memory port, and more slots would not bring that turn sooner, so
  // the shared ones go to tenants whose requests are in flight. Every write waits for the
  // sequencer for a while, which serves one request at a time, so a write of a tenant that is
  // not backed up does not count. The flag is registered, so a request accepted in the cycle
  // before is not seen yet. The ready depends on the offered tenant. imc_xlat offers only the
  // tenants whose room flag (below) is set, and another tenant's answer when one is refused.
  logic [NUM_TENANTS-1:0]              own_found;
  logic [NUM_TENANTS-1:0][SLOT_W-1:0]  own_slot;
  logic                                shared_found;
  logic [     SLOT_W-1:0]              shared_slot;
  logic [NUM_TENANTS-1:0]              waiting;
  logic [NUM_TENANTS-1:0]              waiting_r;
  logic [TENANT_W-1:0]                 req_tenant;
  logic                                admit;
  logic [     SLOT_W-1:0]              free_slot;
  logic                                accept;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      own_found[t] = 1'b0;
      own_slot[t]  = '0;
      for (int k = OWN_SLOTS - 1; k >= 0; k--) begin
        if (!valid_r[t*OWN_SLOTS+k]) begin
          own_found[t] = 1'b1;
          own_slot[t]  = SLOT_W'(t * OWN_SLOTS + k);
        end
      end
    end
    shared_found = 1'b0;
    shared_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= NUM_SLOTS - SHARED_SLOTS; s--) begin
      if (!valid_r[s]) begin
        shared_found = 1'b1;
        shared_slot  = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    waiting = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic write_waits;
      write_waits = (wr_pending_r[s] || i_wr_aside[s]) && i_wr_backed_up[info_r[s].tenant];
      if (valid_r[s] && (rd_pending_r[s] || write_waits)) begin
        waiting[info_r[s].tenant] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= waiting;
    end
  end

  assign req_tenant = i_req.req.tenant;
  assign admit      = own_found[req_tenant] || (shared_found && !waiting_r[req_tenant]);
  assign free_slot  = own_found[req_tenant] ? own_slot[req_tenant] : shared_slot;

  // Reset gates the ready directly, so no request is taken while the table is held in reset.
  assign o_req_ready = admit && i_rst_n;
  assign accept      = i_req_valid && admit;

  // Room per tenant, for the hand-over in imc_xlat
  // The flag is the admission test of the cycle before, so it leaves a flop. A slot that is
  // taken or freed in that cycle is seen a cycle late, and the ready above stays exact.
  logic [NUM_TENANTS-1:0] room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        room_r[t] <= own_found[t] || (shared_found && !waiting_r[t]);
      end
    end
  end

  assign o_req_room = room_r;

  // Events of this cycle. A read finishes in the cycle its last line is written to the
  // read buffer, so the error flags of that line are folded in here.
  logic [NUM_SLOTS-1:0] line_now;
  logic [NUM_SLOTS-1:0] err_now;
  logic [NUM_SLOTS-1:0] mem_err_now;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      line_now[s]    = i_line_valid && (i_line_slot == SLOT_W'(s));
      err_now[s]     = err_r[s] || i_wr_err[s] || (line_now[s] && (i_line_mem_err || i_line_bad));
      mem_err_now[s] = mem_err_r[s] || i_wr_err[s] || (line_now[s] && i_line_mem_err);
    end
  end

  // Finished slots
  logic [NUM_SLOTS-1:0] finished;
  logic                 done_found;
  logic [   SLOT_W-1:0] done_slot;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (immediate_r[s]) begin
        finished[s] = valid_r[s];
      end else if (info_r[s].write) begin
        finished[s] = valid_r[s] && !wr_pending_r[s] && seq_done_r[s] &&
                      (lines_left_r[s] == '0) && i_quiet[s];
      end else begin
        finished[s] = valid_r[s] && !rd_pending_r[s] &&
                      ((lines_left_r[s] == '0) ||
                       ((lines_left_r[s] == LINE_COUNT_W'(1)) && line_now[s] && i_line_host));
      end
    end
  end

  always_comb begin
    done_found = 1'b0;
    done_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (finished[s]) begin
        done_found = 1'b1;
        done_slot  = SLOT_W'(s);
      end
    end
  end

  // Context capture
  req_info_t new_info;
  logic      new_immediate;
  logic      new_hot_or_zero;

  always_comb begin
    new_info            = '0;
    new_info.tag        = i_req.req.tag;
    new_info.tenant     = i_req.req.tenant;
    new_info.write      = i_req.req.write;
    new_info.hpn        = i_req.req.hpn;
    new_info.first_line = i_req.req.first_line;
    new_info.last_line  = i_req.req.last_line;
    new_info.buf_base   = i_req.req.buf_base;
    new_info.ptype      = i_req.entry.ptype;
    new_info.zero_map   = i_req.entry.zero_map;
    new_info.exc_line   = i_req.entry.layout.hot.exc_line;
    new_info.exc_count  = i_req.entry.layout.hot.exc_count;
    new_info.slot_size  = i_req.entry.layout.hot.slot_size;
    new_info.chunk_ptr  = i_req.entry.layout.hot.chunk_ptr;
    new_hot_or_zero     = (i_req.entry.ptype == PAGE_HOT) || (i_req.entry.ptype == PAGE_ZERO);
    new_immediate       = i_req.err || !new_hot_or_zero;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      info_r[free_slot] <= new_info;
    end
  end

  // Slot control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      immediate_r  <= '0;
      rd_pending_r <= '0;
      wr_pending_r <= '0;
      seq_done_r   <= '0;
      err_r        <= '0;
      mem_err_r    <= '0;
      overflow_r   <= '0;
      zero_wr_r    <= '0;
      cold_r       <= '0;
      park_line_r  <= '0;
      lines_left_r <= '0;
    end else begin
      // Work taken by the read and write engines
      rd_pending_r <= rd_pending_r & ~i_rd_take;
      if (i_wr_take_valid) begin
        wr_pending_r[i_wr_take_slot] <= 1'b0;
      end
      if (i_seq_done_valid) begin
        seq_done_r[i_seq_done_slot] <= 1'b1;
      end

      // Line accounting. Reads count down as lines reach the read buffer, writes count
      // lines issued against lines committed.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic up;
        logic down;
        up = i_wr_issue_valid && (i_wr_issue_slot == SLOT_W'(s));
        down = (i_commit_valid && (i_commit_slot == SLOT_W'(s))) ||
               (i_line_valid && i_line_host && (i_line_slot == SLOT_W'(s)));
        if (up && !down) begin
          lines_left_r[s] <= lines_left_r[s] + 1'b1;
        end else if (down && !up) begin
          lines_left_r[s] <= lines_left_r[s] - 1'b1;
        end
      end

      // Error and park flags
      err_r     <= err_r | i_wr_err;
      mem_err_r <= mem_err_r | i_wr_err;
      if (i_line_valid && (i_line_mem_err || i_line_bad)) begin
        err_r[i_line_slot] <= 1'b1;
        if (i_line_mem_err) begin
          mem_err_r[i_line_slot] <= 1'b1;
        end
      end
      if (i_zero_wr_valid) begin
        zero_wr_r[i_zero_wr_slot] <= 1'b1;
      end
      if (i_overflow_valid) begin
        if (!overflow_r[i_overflow_slot] || i_overflow_line < park_line_r[i_overflow_slot]) begin
          park_line_r[i_overflow_slot] <= i_overflow_line;
        end
        overflow_r[i_overflow_slot] <= 1'b1;
      end

      // Completion frees the slot
      if (done_found) begin
        valid_r[done_slot] <= 1'b0;
      end

      // New request
      if (accept) begin
        valid_r[free_slot] <= 1'b1;
        immediate_r[free_slot] <= new_immediate;
        rd_pending_r[free_slot] <= !new_immediate && !i_req.req.write && !i_new_rd_take;
        wr_pending_r[free_slot] <= !new_immediate && i_req.req.write;
        seq_done_r[free_slot] <= 1'b0;
        err_r[free_slot] <= i_req.err;
        mem_err_r[free_slot] <= i_req.err;
        overflow_r[free_slot] <= 1'b0;
        zero_wr_r[free_slot] <= 1'b0;
        cold_r[free_slot] <= !i_req.err && !new_hot_or_zero;
        park_line_r[free_slot] <= '0;
        lines_left_r[free_slot] <= i_req.req.write ? '0 :
            LINE_COUNT_W'(i_req.req.last_line - i_req.req.first_line) + 1'b1;
      end
    end
  end

  // Completion
  req_done_t done;

  always_comb begin
    done           = '0;
    done.tag       = info_r[done_slot].tag;
    done.resp      = err_now[done_slot] ? RESP_SLVERR : RESP_OKAY;
    done.park_line = info_r[done_slot].first_line;
    if (!err_now[done_slot]) begin
      if (cold_r[done_slot]) begin
        done.park = PARK_COLD;
      end else if (overflow_r[done_slot]) begin
        done.park      = PARK_OVERFLOW;
        done.park_line = park_line_r[done_slot];
      end else if (zero_wr_r[done_slot]) begin
        done.park = PARK_ZERO_WR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid     <= 1'b0;
      o_cnt_err_memory <= '0;
    end else begin
      o_done_valid     <= done_found;
      o_cnt_err_memory <= '0;
      if (done_found && err_now[done_slot] && mem_err_now[done_slot]) begin
        o_cnt_err_memory[info_r[done_slot].tenant] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_done <= done;
  end

  // A new read can go straight to an idle address generator
  assign o_new_rd_valid = accept && !new_immediate && !i_req.req.write;
  assign o_new_rd_slot  = free_slot;
  assign o_new_rd_info  = new_info;

  assign o_info         = info_r;
  assign o_valid        = valid_r;
  assign o_rd_pending   = rd_pending_r;
  assign o_wr_pending   = wr_pending_r;
  assign o_overflow     = overflow_r;
  assign o_park_line    = park_line_r;

  // A write whose lines are all issued and all but one committed, so the one left is the last
  // to reach its burst, in whatever order its lines came
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_one_left[s] = seq_done_r[s] && (lines_left_r[s] == LINE_COUNT_W'(1));
    end
  end
  assign o_idle         = (valid_r == '0) && !o_done_valid;

  // Assertions
  a_new_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_rd_take |-> o_new_rd_valid);
  a_take_rd_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_take & ~rd_pending_r) == '0);
  a_take_wr_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_take_valid |-> wr_pending_r[i_wr_take_slot]);
  a_line_to_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid |-> valid_r[i_line_slot]);
  a_commit_to_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> valid_r[i_commit_slot] && lines_left_r[i_commit_slot] != '0);
  a_fill_err_is_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r & immediate_r & err_r & ~mem_err_r) == '0);
  a_shared_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !own_found[req_tenant] |-> free_slot >= SLOT_W'(NUM_SLOTS - SHARED_SLOTS));
  for (genvar s = 0; s < NUM_SLOTS - SHARED_SLOTS; s++) begin : g_own
    a_own_slot_tenant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] |-> info_r[s].tenant == TENANT_W'(s / OWN_SLOTS));
  end
  a_read_lines_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_valid && i_line_host |-> lines_left_r[i_line_slot] != '0);

endmodule
