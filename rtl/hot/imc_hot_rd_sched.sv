// Read scheduling over the per-tenant address generators. Each tenant's waiting reads are
// loaded into its own generator, and a read that arrives while that generator is idle and
// nothing of its tenant waits is loaded in its acceptance cycle. One read step per cycle is
// issued from the generators in turn, and only when the beat buffer has room for all its
// beats, so R data never needs backpressure. Every tenant has a fixed reservation of beats
// and one burst record, and the rest are shared.
module imc_hot_rd_sched
  import imc_pkg::*;
  import imc_hot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests waiting for the read engine
    input  req_info_t [NUM_SLOTS-1:0] i_info,
    input  logic      [NUM_SLOTS-1:0] i_rd_pending,
    output logic      [NUM_SLOTS-1:0] o_take,
    input  logic                      i_new_valid,
    input  logic      [   SLOT_W-1:0] i_new_slot,
    input  req_info_t                 i_new_info,
    output logic                      o_new_take,

    // Old-line reads for partial writes, accepted whenever offered
    input  logic                   i_rmw_valid,
    input  logic [     SLOT_W-1:0] i_rmw_slot,
    input  logic [       LE_W-1:0] i_rmw_entry,
    input  logic [     LINE_W-1:0] i_rmw_line,
    output logic [NUM_TENANTS-1:0] o_rmw_busy,

    // Zero lines
    output logic                o_zero_valid,
    input  logic                i_zero_ready,
    output logic [  SLOT_W-1:0] o_zero_slot,
    output logic [TENANT_W-1:0] o_zero_tenant,
    output logic [   BUF_W-1:0] o_zero_buf_idx,

    // Memory read paths, one per tenant
    output logic     [NUM_TENANTS-1:0] o_mem_rd_valid,
    input  logic     [NUM_TENANTS-1:0] i_mem_rd_ready,
    output mem_req_t [NUM_TENANTS-1:0] o_mem_rd,

    // Outstanding bursts and beat buffer credits
    output burst_t [NUM_BURSTS-1:0] o_bursts,
    input  logic                    i_beat_release,
    input  logic   [  TENANT_W-1:0] i_beat_release_tenant,
    input  logic                    i_burst_release_valid,
    input  logic   [   BURST_W-1:0] i_burst_release_id,

    output logic o_idle
);

  localparam int USED_W = CREDIT_W + 1;

  // Request loads per tenant
  logic      [NUM_TENANTS-1:0]                  gen_busy;
  logic      [NUM_TENANTS-1:0]                  load;
  logic      [NUM_TENANTS-1:0][NUM_SLOTS-1:0]   pick_req;
  logic      [NUM_TENANTS-1:0]                  pick_valid;
  logic      [NUM_TENANTS-1:0][NUM_SLOTS-1:0]   pick_grant;
  logic      [NUM_TENANTS-1:0][   SLOT_W-1:0]   pick_slot;
  logic      [NUM_TENANTS-1:0]                  load_new;
  logic      [NUM_TENANTS-1:0][   SLOT_W-1:0]   load_slot;
  req_info_t [NUM_TENANTS-1:0]                  load_info;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        pick_req[t][s] = i_rd_pending[s] && (i_info[s].tenant == TENANT_W'(t));
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_pick
    imc_rr_arb #(
        .N(NUM_SLOTS)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (pick_req[t]),
        .i_take     (load[t]),
        .o_valid    (pick_valid[t]),
        .o_grant    (pick_grant[t]),
        .o_grant_idx(pick_slot[t])
    );
  end

  always_comb begin
    o_take = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      load[t] = pick_valid[t] && !gen_busy[t];
      load_new[t] = i_new_valid && (i_new_info.tenant == TENANT_W'(t)) && !pick_valid[t] &&
          !gen_busy[t];
      load_slot[t] = load_new[t] ? i_new_slot : pick_slot[t];
      load_info[t] = load_new[t] ? i_new_info : i_info[pick_slot[t]];
      if (load[t]) begin
        o_take = o_take | pick_grant[t];
      end
    end
  end

  assign o_new_take = |load_new;

  // Old-line read of a partial write
  // Only some fields of the request context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t                    rmw_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        EXC_W:0] rmw_exc;
  logic       [CHUNK_PTR_W-1:0] rmw_addr;
  burst_t                       rmw_burst;

  always_comb begin
    rmw_info = i_info[i_rmw_slot];
    rmw_exc = exc_lookup(rmw_info.exc_line, rmw_info.exc_count, i_rmw_line);
    rmw_burst = '0;
    rmw_burst.rmw = 1'b1;
    rmw_burst.slot = i_rmw_slot;
    rmw_burst.entry = i_rmw_entry;
    rmw_burst.first_line = i_rmw_line;
    rmw_burst.last_line = i_rmw_line;
    rmw_burst.tenant = rmw_info.tenant;
    if (rmw_exc[EXC_W]) begin
      rmw_addr = rmw_info.chunk_ptr + CHUNK_PTR_W'(exc_base_beat(rmw_info.slot_size)) +
          CHUNK_PTR_W'(rmw_exc[EXC_W-1:0]);
      rmw_burst.size = SLOT_64;
    end else begin
      rmw_addr = rmw_info.chunk_ptr + CHUNK_PTR_W'(slot_beat(rmw_info.slot_size, i_rmw_line));
      rmw_burst.size = rmw_info.slot_size;
    end
  end

  // Generators
  logic   [NUM_TENANTS-1:0]                read_want;
  logic   [NUM_TENANTS-1:0][MEM_LEN_W-1:0] read_beats;
  burst_t [NUM_TENANTS-1:0]                read_burst;
  logic   [NUM_TENANTS-1:0]                read_go;
  logic   [NUM_TENANTS-1:0]                zero_want;
  logic   [NUM_TENANTS-1:0][   SLOT_W-1:0] zero_slot;
  logic   [NUM_TENANTS-1:0][    BUF_W-1:0] zero_buf_idx;
  logic   [NUM_TENANTS-1:0]                zero_go;
  logic   [NUM_TENANTS-1:0]                gen_idle;
  logic   [  BURST_W-1:0]                  burst_id;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_gen
    imc_hot_rd_gen #(
        .TENANT(t)
    ) u_gen (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_load        (load[t] || load_new[t]),
        .i_load_slot   (load_slot[t]),
        .i_load_info   (load_info[t]),
        .o_busy        (gen_busy[t]),
        .i_old_load    (i_rmw_valid && rmw_info.tenant == TENANT_W'(t)),
        .i_old_burst   (rmw_burst),
        .i_old_addr    (rmw_addr),
        .o_old_busy    (o_rmw_busy[t]),
        .o_read_want   (read_want[t]),
        .o_read_beats  (read_beats[t]),
        .o_read_burst  (read_burst[t]),
        .i_read_go     (read_go[t]),
        .i_read_id     (burst_id),
        .o_zero_want   (zero_want[t]),
        .o_zero_slot   (zero_slot[t]),
        .o_zero_buf_idx(zero_buf_idx[t]),
        .i_zero_go     (zero_go[t]),
        .o_mem_rd_valid(o_mem_rd_valid[t]),
        .i_mem_rd_ready(i_mem_rd_ready[t]),
        .o_mem_rd      (o_mem_rd[t]),
        .o_idle        (gen_idle[t])
    );
  end

  // Room per tenant
  // A tenant's beats and records come from its own reservation first and then from the shared
  // pool. The room below depends on flops only, so it settles while the steps are worked out.
  logic [NUM_TENANTS-1:0][USED_W-1:0] beats_used_r;
  logic [NUM_TENANTS-1:0][BURST_W:0]  bursts_used_r;
  logic [     USED_W-1:0]             shared_beats_used;
  logic [      BURST_W:0]             shared_bursts_used;
  logic [NUM_TENANTS-1:0][USED_W-1:0] beat_room;
  logic [NUM_TENANTS-1:0]             burst_room;

  always_comb begin
    shared_beats_used  = '0;
    shared_bursts_used = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (beats_used_r[t] > USED_W'(RD_RESERVE_BEATS)) begin
        shared_beats_used = shared_beats_used + beats_used_r[t] - USED_W'(RD_RESERVE_BEATS);
      end
      if (bursts_used_r[t] > (BURST_W + 1)'(1)) begin
        shared_bursts_used = shared_bursts_used + bursts_used_r[t] - 1'b1;
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      beat_room[t] = USED_W'(RD_SHARED_BEATS) - shared_beats_used;
      if (beats_used_r[t] < USED_W'(RD_RESERVE_BEATS)) begin
        beat_room[t] = beat_room[t] + USED_W'(RD_RESERVE_BEATS) - beats_used_r[t];
      end
      burst_room[t] = (bursts_used_r[t] == '0) ||
          (shared_bursts_used != (BURST_W + 1)'(RD_SHARED_BURSTS));
    end
  end

  // Issue, one read step per cycle, generators in turn
  logic [NUM_TENANTS-1:0] issue_req;
  logic                   issue_valid;
  logic [NUM_TENANTS-1:0] issue_grant;
  logic [   TENANT_W-1:0] issue_tenant;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      issue_req[t] = read_want[t] && burst_room[t] && (USED_W'(read_beats[t]) <= beat_room[t]);
    end
  end

  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (issue_req),
      .i_take     (issue_valid),
      .o_valid    (issue_valid),
      .o_grant    (issue_grant),
      .o_grant_idx(issue_tenant)
  );

  assign read_go = issue_grant;

  // Burst records
  logic [NUM_BURSTS-1:0] burst_free_r;
  logic                  burst_found;
  burst_t [NUM_BURSTS-1:0] bursts_r;

  always_comb begin
    burst_found = 1'b0;
    burst_id    = '0;
    for (int b = NUM_BURSTS - 1; b >= 0; b--) begin
      if (burst_free_r[b]) begin
        burst_found = 1'b1;
        burst_id    = BURST_W'(b);
      end
    end
  end

  // The first free record is written in every cycle and is taken only when a read issues.
  // A free record is read by nobody, and this keeps the late issue decision off the enables
  // of the whole table.
  always_ff @(posedge i_clk) begin
    if (burst_found) begin
      bursts_r[burst_id] <= read_burst[issue_tenant];
    end
  end

  logic [TENANT_W-1:0] release_tenant;

  assign release_tenant = bursts_r[i_burst_release_id].tenant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_free_r  <= '1;
      beats_used_r  <= '0;
      bursts_used_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BURSTS; b++) begin
        if (issue_valid && burst_id == BURST_W'(b)) begin
          burst_free_r[b] <= 1'b0;
        end else if (i_burst_release_valid && i_burst_release_id == BURST_W'(b)) begin
          burst_free_r[b] <= 1'b1;
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        beats_used_r[t] <= beats_used_r[t] +
            (issue_grant[t] ? USED_W'(read_beats[t]) : USED_W'(0)) -
            USED_W'(i_beat_release && i_beat_release_tenant == TENANT_W'(t));
        bursts_used_r[t] <= bursts_used_r[t] + (BURST_W + 1)'(issue_grant[t]) -
            (BURST_W + 1)'(i_burst_release_valid && release_tenant == TENANT_W'(t));
      end
    end
  end

  // Zero-line register, one zero step per cycle, generators in turn
  logic                   zero_free;
  logic                   zero_valid;
  logic [   TENANT_W-1:0] zero_tenant;

  assign zero_free = !o_zero_valid || i_zero_ready;

  // Only the index of the choice is kept.
  /* verilator lint_off PINCONNECTEMPTY */
  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_zero_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (zero_want),
      .i_take     (zero_free),
      .o_valid    (zero_valid),
      .o_grant    (),
      .o_grant_idx(zero_tenant)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    zero_go = '0;
    if (zero_valid && zero_free) begin
      zero_go[zero_tenant] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_zero_valid <= 1'b0;
    end else if (zero_free) begin
      o_zero_valid <= zero_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_valid && zero_free) begin
      o_zero_slot    <= zero_slot[zero_tenant];
      o_zero_tenant  <= zero_tenant;
      o_zero_buf_idx <= zero_buf_idx[zero_tenant];
    end
  end

  assign o_bursts = bursts_r;
  assign o_idle   = (gen_idle == '1) && !o_zero_valid && (burst_free_r == '1) &&
                    (beats_used_r == '0);

  // Assertions
  logic [USED_W+1:0] beats_total;

  always_comb begin
    beats_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      beats_total = beats_total + (USED_W + 2)'(beats_used_r[t]);
    end
  end

  a_zero_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_zero_valid && !i_zero_ready |=> o_zero_valid && $stable(
      o_zero_buf_idx
  ));
  a_beats_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beats_total <= (USED_W + 2)'(BEAT_BUF_DEPTH));
  a_shared_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shared_beats_used <= USED_W'(RD_SHARED_BEATS));
  a_shared_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shared_bursts_used <= (BURST_W + 1)'(RD_SHARED_BURSTS));
  a_record_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid |-> burst_found);
  a_burst_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_release_valid |-> !burst_free_r[i_burst_release_id]);
  a_beat_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_release |-> beats_used_r[i_beat_release_tenant] != '0);
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_take & ~i_rd_pending) == '0);
  a_new_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load_new));
  a_rmw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmw_valid |-> !o_rmw_busy[rmw_info.tenant]);

endmodule
