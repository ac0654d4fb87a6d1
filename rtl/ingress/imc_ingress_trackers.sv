// Tracker table of the host ingress. A request is compared with every tracker in the cycle it
// is accepted and written. In the next cycle it is linked behind the youngest tracker with the
// same port, direction and ID, and goes ACTIVE at once if nothing holds it back. The table then
// follows it through dispatch, parking and completion until its response has left.
module imc_ingress_trackers
  import imc_pkg::*;
  import imc_ingress_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Acceptance
    input logic                  i_alloc_valid,
    input logic      [TRK_W-1:0] i_alloc_idx,
    input trk_info_t             i_alloc_info,

    // Last W beat of a burst written
    input logic [NUM_TENANTS-1:0]            i_wdone,
    input logic [NUM_TENANTS-1:0][TRK_W-1:0] i_wdone_tag,

    // Lock table
    input  logic [TRACKERS-1:0] i_row_clear,
    input  logic [TRACKERS-1:0] i_page_held,
    input  logic                i_s2_clear,
    input  logic                i_s2_held,
    output logic [TRACKERS-1:0] o_lock_live,
    output logic [TRACKERS-1:0] o_active,
    output logic [TRACKERS-1:0] o_waiting,
    output logic [TRACKERS-1:0] o_finish,

    // Dispatch
    output logic                        o_disp_valid,
    input  logic                        i_disp_ready,
    output host_req_t                   o_disp,
    input  logic      [NUM_TENANTS-1:0] i_host_room,

    // Completions
    input  logic      i_hot_done_valid,
    input  req_done_t i_hot_done,
    input  logic      i_job_done_valid,
    output logic      o_job_done_ready,
    input  req_done_t i_job_done,

    // Parked requests
    output logic      o_park_valid,
    input  logic      i_park_ready,
    output park_req_t o_park,

    // Response paths
    output trk_info_t [   TRACKERS-1:0]               o_info,
    output axi_resp_e [   TRACKERS-1:0]               o_resp,
    output logic      [NUM_TENANTS-1:0][TRACKERS-1:0] o_rd_ready,
    output logic      [NUM_TENANTS-1:0][TRACKERS-1:0] o_wr_ready,
    output logic      [NUM_TENANTS-1:0]               o_fast_rd,
    output logic      [NUM_TENANTS-1:0]               o_fast_wr,
    output logic      [      TRK_W-1:0]               o_fast_tag,
    output axi_resp_e                                 o_fast_resp,
    output trk_info_t                                 o_fast_info,
    output logic                                      o_fast_succ_valid,
    output logic      [      TRK_W-1:0]               o_fast_succ,
    output logic      [   TRACKERS-1:0]               o_rd_done,
    output logic      [   TRACKERS-1:0]               o_wr_done,
    output logic      [   TRACKERS-1:0]               o_succ_valid,
    output logic      [   TRACKERS-1:0][   TRK_W-1:0] o_succ,
    input  logic      [NUM_TENANTS-1:0]               i_free_rd,
    input  logic      [NUM_TENANTS-1:0][   TRK_W-1:0] i_free_rd_tag,
    input  logic      [NUM_TENANTS-1:0]               i_free_wr,
    input  logic      [NUM_TENANTS-1:0][   TRK_W-1:0] i_free_wr_tag,

    output logic [TRACKERS-1:0] o_busy
);

  localparam int PARK_DEPTH = TRACKERS;

  // Table
  trk_info_t [TRACKERS-1:0] info_r;
  trk_state_e [TRACKERS-1:0] state_r;
  axi_resp_e [TRACKERS-1:0] resp_r;
  logic [TRACKERS-1:0] valid_r;
  logic [TRACKERS-1:0] wdone_r;
  logic [TRACKERS-1:0] searched_r;
  logic [TRACKERS-1:0] wait_prev_r;
  logic [TRACKERS-1:0] tail_r;
  logic [TRACKERS-1:0] succ_valid_r;
  logic [TRACKERS-1:0][TRK_W-1:0] succ_r;
  logic [TRACKERS-1:0] disp_pend_r;
  logic [TRACKERS-1:0][LINE_W-1:0] park_line_r;
  park_reason_e [TRACKERS-1:0] park_reason_r;

  // Search stage
  logic s2_valid_r;
  logic [TRK_W-1:0] s2_idx_r;
  logic [TRACKERS-1:0] s2_match_r;
  logic s2_bypass_r;
  logic [TRK_W-1:0] s2_bypass_idx_r;

  logic [TRACKERS-1:0] s1_match;
  logic s1_bypass;
  logic [TENANT_W-1:0] s1_tenant;
  logic s1_write;
  logic [HOST_ID_W-1:0] s1_id;
  trk_info_t s2_info;
  logic [TENANT_W-1:0] s2_tenant;
  logic s2_write;
  logic [HOST_ID_W-1:0] s2_id;
  logic s2_err;
  logic unused_job_done;
  logic [TRK_W-1:0] s2_pred;
  logic s2_pred_found;
  logic s2_pred_live;
  logic s2_go;

  // Events of this cycle
  logic [TRACKERS-1:0] free_now;

  // Tables widened to every tag value for the reads below
  trk_info_t [TRK_SLOTS-1:0] info_pad;
  logic [TRK_SLOTS-1:0] valid_pad;
  logic [TRK_SLOTS-1:0] free_pad;
  logic [TRK_SLOTS-1:0] wdone_pad;
  logic [TRK_SLOTS-1:0] head_pad;
  logic [TRK_SLOTS-1:0] succ_valid_pad;
  logic [TRK_SLOTS-1:0][TRK_W-1:0] succ_pad;
  park_reason_e [TRK_SLOTS-1:0] park_reason_pad;
  logic [TRK_SLOTS-1:0][LINE_W-1:0] park_line_pad;
  logic [TRACKERS-1:0] wake_now;
  logic [TRACKERS-1:0] eligible;
  logic hot_complete;
  logic hot_park;
  logic job_complete;

  // Dispatch selection
  logic [NUM_TENANTS-1:0] tenant_pend;
  logic [NUM_TENANTS-1:0] disp_keep_req;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] tenant_pick;
  logic disp_arb_valid;
  logic [TENANT_W-1:0] disp_arb_idx;
  logic [TENANT_W-1:0] disp_last_r;
  logic [NUM_TENANTS-1:0] disp_skip_req;
  logic [TENANT_W:0] disp_keep;
  logic [TENANT_W:0] disp_skip;
  logic [TRK_W-1:0] disp_keep_tag;
  logic [TRK_W-1:0] disp_skip_tag;
  logic [TRK_W-1:0] table_tag;
  trk_info_t disp_keep_info;
  trk_info_t disp_skip_info;
  logic disp_refused;
  logic disp_from_table;
  logic disp_fast;
  logic [TRK_W-1:0] disp_tag;
  trk_info_t table_info;
  trk_info_t disp_info;
  logic unused_disp_info;
  logic disp_valid_r;
  host_req_t disp_r;

  // Park queue
  logic [$clog2(PARK_DEPTH+1)-1:0] park_q_count;
  logic park_q_valid;
  logic park_q_pop;
  logic [TRK_W-1:0] park_q_tag;
  logic park_q_ready;
  logic park_valid_r;
  park_req_t park_r;

  assign o_busy                                = valid_r;
  assign o_info                                = info_r;
  assign s1_tenant                             = i_alloc_info.tenant;
  assign s1_write                              = i_alloc_info.write;
  assign s1_id                                 = i_alloc_info.id;
  assign info_pad[TRACKERS-1:0]                = info_r;
  assign info_pad[TRK_SLOTS-1:TRACKERS]        = '0;
  assign valid_pad[TRACKERS-1:0]               = valid_r;
  assign valid_pad[TRK_SLOTS-1:TRACKERS]       = '0;
  assign free_pad[TRACKERS-1:0]                = free_now;
  assign free_pad[TRK_SLOTS-1:TRACKERS]        = '0;
  assign wdone_pad[TRACKERS-1:0]               = wdone_r;
  assign wdone_pad[TRK_SLOTS-1:TRACKERS]       = '0;
  assign head_pad[TRACKERS-1:0]                = valid_r & searched_r & ~wait_prev_r;
  assign head_pad[TRK_SLOTS-1:TRACKERS]        = '0;
  assign succ_valid_pad[TRACKERS-1:0]          = succ_valid_r;
  assign succ_valid_pad[TRK_SLOTS-1:TRACKERS]  = '0;
  assign succ_pad[TRACKERS-1:0]                = succ_r;
  assign succ_pad[TRK_SLOTS-1:TRACKERS]        = '0;
  assign park_reason_pad[TRACKERS-1:0]         = park_reason_r;
  assign park_reason_pad[TRK_SLOTS-1:TRACKERS] = {(TRK_SLOTS - TRACKERS) {PARK_NONE}};
  assign park_line_pad[TRACKERS-1:0]           = park_line_r;
  assign park_line_pad[TRK_SLOTS-1:TRACKERS]   = '0;

  assign s2_info                               = info_pad[s2_idx_r];
  assign s2_tenant                             = s2_info.tenant;
  assign s2_write                              = s2_info.write;
  assign s2_id                                 = s2_info.id;
  assign s2_err                                = s2_info.err;

  // A parked request is never parked again by its job
  assign unused_job_done                       = ^{i_job_done.park, i_job_done.park_line};

  // Tracker classes for the lock table
  always_comb begin
    for (int k = 0; k < TRACKERS; k++) begin
      o_lock_live[k] = valid_r[k] && !info_r[k].err && (state_r[k] != TRK_DONE);
      o_active[k] = valid_r[k] && (state_r[k] == TRK_ACTIVE);
      o_waiting[k]   = valid_r[k] && !info_r[k].err &&
          ((state_r[k] == TRK_WAIT) || (state_r[k] == TRK_PARKED));
    end
  end

  // Same-ID compare at acceptance. The request accepted one cycle earlier is not a tail yet, so
  // it is matched from the search stage instead.
  always_comb begin
    for (int k = 0; k < TRACKERS; k++) begin
      s1_match[k] = valid_r[k] && tail_r[k] &&
          (info_r[k].tenant == s1_tenant) && (info_r[k].write == s1_write) &&
          (info_r[k].id == s1_id);
    end
    s1_bypass = s2_valid_r && (s2_tenant == s1_tenant) && (s2_write == s1_write) &&
        (s2_id == s1_id);
  end

  // Search stage: link and first eligibility check
  always_comb begin
    s2_pred_found = 1'b0;
    s2_pred       = '0;
    for (int k = 0; k < TRACKERS; k++) begin
      if (s2_match_r[k]) begin
        s2_pred_found = 1'b1;
        s2_pred       = s2_pred | TRK_W'(k);
      end
    end
    if (s2_bypass_r) begin
      s2_pred_found = 1'b1;
      s2_pred       = s2_bypass_idx_r;
    end
  end

  assign s2_pred_live = s2_valid_r && s2_pred_found && valid_pad[s2_pred] && !free_pad[s2_pred];
  assign s2_go = s2_valid_r && !s2_err && i_s2_clear && !i_s2_held &&
      (!s2_write || wdone_pad[s2_idx_r]);

  // Completions and frees
  assign hot_complete = i_hot_done_valid && !i_hot_done.replay && (i_hot_done.park == PARK_NONE);
  assign hot_park = i_hot_done_valid && !i_hot_done.replay && (i_hot_done.park != PARK_NONE);
  assign job_complete = i_job_done_valid && !i_job_done.replay;
  assign o_job_done_ready = i_rst_n;

  always_comb begin
    o_finish = '0;
    if (hot_complete) begin
      o_finish[i_hot_done.tag] = 1'b1;
    end
    if (job_complete) begin
      o_finish[i_job_done.tag] = 1'b1;
    end
  end

  // The ports register their frees, so a tracker is freed and its successor woken a cycle after
  // its last beat or its B has left. That cuts the pick off from the wake and the rings.
  always_comb begin
    free_now = '0;
    wake_now = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (i_free_rd[t]) begin
        free_now[i_free_rd_tag[t]] = 1'b1;
      end
      if (i_free_wr[t]) begin
        free_now[i_free_wr_tag[t]] = 1'b1;
      end
    end
    for (int k = 0; k < TRACKERS; k++) begin
      if (free_now[k] && succ_valid_r[k]) begin
        wake_now[succ_r[k]] = 1'b1;
      end
    end
  end

  // Waiting requests whose conflicts have cleared
  always_comb begin
    for (int k = 0; k < TRACKERS; k++) begin
      eligible[k] = valid_r[k] && (state_r[k] == TRK_WAIT) && searched_r[k] && i_row_clear[k] &&
          !i_page_held[k] && (!info_r[k].write || wdone_r[k]);
    end
  end

  // Response candidates per port, from registered state only. The done lists and the links
  // let a port start the successor of a burst that just ended, before its wait is cleared.
  always_comb begin
    o_resp = resp_r;
    o_succ_valid = succ_valid_r;
    o_succ = succ_r;
    for (int k = 0; k < TRACKERS; k++) begin
      o_rd_done[k] = valid_r[k] && (state_r[k] == TRK_DONE) && searched_r[k] && !info_r[k].write;
      o_wr_done[k] = valid_r[k] && (state_r[k] == TRK_DONE) && searched_r[k] && info_r[k].write &&
          wdone_r[k];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int k = 0; k < TRACKERS; k++) begin
        logic ready;
        ready = valid_r[k] && (state_r[k] == TRK_DONE) && searched_r[k] && !wait_prev_r[k] &&
            (info_r[k].tenant == TENANT_W'(t));
        o_rd_ready[t][k] = ready && !info_r[k].write;
        o_wr_ready[t][k] = ready && info_r[k].write && wdone_r[k];
      end
    end
  end

  // Early response. A request that the hot path completes now and that heads its ID chain is
  // offered to its port in the same cycle, with its fields read once here for all ports. The
  // port takes it only when it has no registered candidate, so the 96-way pick never waits for
  // the completion. This relies on the hot path writing its last line a cycle before it
  // completes. A job may write its last line in the cycle of its completion, so job
  // completions are answered from DONE a cycle later.
  always_comb begin
    o_fast_tag = i_hot_done.tag;
    o_fast_resp = i_hot_done.resp;
    o_fast_info = info_pad[i_hot_done.tag];
    o_fast_succ_valid = succ_valid_pad[i_hot_done.tag];
    o_fast_succ = succ_pad[i_hot_done.tag];
    o_fast_rd = '0;
    o_fast_wr = '0;
    if (hot_complete && head_pad[i_hot_done.tag]) begin
      o_fast_rd[o_fast_info.tenant] = !o_fast_info.write;
      o_fast_wr[o_fast_info.tenant] = o_fast_info.write && wdone_pad[i_hot_done.tag];
    end
  end

  // Dispatch, round robin over tenants and over each tenant's trackers
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_disp_pick
    logic [TRACKERS-1:0] pending;

    always_comb begin
      for (int k = 0; k < TRACKERS; k++) begin
        pending[k] = disp_pend_r[k] && (info_r[k].tenant == TENANT_W'(t));
      end
    end

    imc_ingress_pick #(
        .N(TRACKERS)
    ) u_pick (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (pending),
        .i_take (disp_from_table && !disp_fast && (disp_arb_idx == TENANT_W'(t))),
        .o_valid(tenant_pend[t]),
        .o_idx  (tenant_pick[t])
    );
  end

  // The translation cache may refuse one tenant while it takes others, so an offer that is not
  // taken goes back to the table and another tenant gets the next cycle. Only tenants with room
  // for another lookup in the cache take turns. The room flags come from the cache's registers
  // and are a cycle old, so an offer can still be refused.
  // The ready comes late from the miss issue pick of the cache. We read the next offer both
  // ways from registers (the refused tenant kept or skipped) and let the ready pick one of the
  // two last, so it does not pass through the tenant arbiter and the 96-way read.
  assign disp_refused = disp_valid_r && !i_disp_ready;

  function automatic logic [TENANT_W:0] tenant_after(input logic [NUM_TENANTS-1:0] req,
                                                     input logic [TENANT_W-1:0] last);
    logic [TENANT_W-1:0] candidate;
    logic found;
    logic [TENANT_W-1:0] idx;
    found = 1'b0;
    idx   = '0;
    for (int step = 1; step <= NUM_TENANTS; step++) begin
      candidate = last + TENANT_W'(step);
      if (!found && req[candidate]) begin
        found = 1'b1;
        idx   = candidate;
      end
    end
    return {found, idx};
  endfunction

  // The tenant count wraps in TENANT_W bits
  if (NUM_TENANTS != 2 ** TENANT_W) begin : g_tenant_wrap
    $error("NUM_TENANTS must be 2 ** TENANT_W");
  end

  assign disp_keep_req = tenant_pend & i_host_room;

  always_comb begin
    disp_skip_req                = disp_keep_req;
    disp_skip_req[disp_r.tenant] = 1'b0;
  end

  assign disp_keep      = tenant_after(disp_keep_req, disp_last_r);
  assign disp_skip      = tenant_after(disp_skip_req, disp_last_r);
  assign disp_keep_tag  = tenant_pick[disp_keep[TENANT_W-1:0]];
  assign disp_skip_tag  = tenant_pick[disp_skip[TENANT_W-1:0]];
  assign disp_keep_info = info_pad[disp_keep_tag];
  assign disp_skip_info = info_pad[disp_skip_tag];

  // Late pick
  assign disp_arb_valid = disp_refused ? disp_skip[TENANT_W] : disp_keep[TENANT_W];
  assign disp_arb_idx   = disp_refused ? disp_skip[TENANT_W-1:0] : disp_keep[TENANT_W-1:0];
  assign table_tag      = disp_refused ? disp_skip_tag : disp_keep_tag;
  assign table_info     = disp_refused ? disp_skip_info : disp_keep_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_last_r <= TENANT_W'(NUM_TENANTS - 1);
    end else if (disp_arb_valid) begin
      disp_last_r <= disp_arb_idx;
    end
  end

  // A request that goes ACTIVE in stage 2 skips the table when nothing else is pending
  assign disp_from_table  = disp_arb_valid;
  assign disp_fast        = s2_go && (disp_pend_r == '0);
  assign disp_tag         = disp_fast ? s2_idx_r : table_tag;

  // The search stage decides late whether to skip the table, so both requests are read first
  // and the choice is made last
  assign disp_info        = disp_fast ? s2_info : table_info;

  // Dispatch carries no ID, burst or buffer start
  assign unused_disp_info = ^{disp_info.id, disp_info.err, disp_info.buf_start, disp_info.burst};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_valid_r <= 1'b0;
      disp_r       <= '0;
    end else begin
      disp_valid_r <= disp_fast || disp_from_table;
      if (disp_fast || disp_from_table) begin
        disp_r.tag        <= disp_tag;
        disp_r.tenant     <= disp_info.tenant;
        disp_r.write      <= disp_info.write;
        disp_r.hpn        <= disp_info.hpn;
        disp_r.first_line <= disp_info.first_line;
        disp_r.last_line  <= disp_info.last_line;
        disp_r.buf_base   <= disp_info.buf_base;
      end
    end
  end

  assign o_disp_valid = disp_valid_r;
  assign o_disp       = disp_r;

  // Park queue and output register
  imc_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(PARK_DEPTH)
  ) u_park_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hot_park),
      .o_ready(park_q_ready),
      .i_data (i_hot_done.tag),
      .o_valid(park_q_valid),
      .i_ready(park_q_pop),
      .o_data (park_q_tag),
      .o_count(park_q_count)
  );

  assign park_q_pop = park_q_valid && (!park_valid_r || i_park_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
      park_r       <= '0;
    end else if (!park_valid_r || i_park_ready) begin
      park_valid_r <= park_q_valid;
      if (park_q_valid) begin
        park_r.tag <= park_q_tag;
        park_r.tenant <= info_pad[park_q_tag].tenant;
        park_r.write <= info_pad[park_q_tag].write;
        park_r.reason <= park_reason_pad[park_q_tag];
        park_r.hpn <= info_pad[park_q_tag].hpn;
        park_r.first_line <= park_line_pad[park_q_tag];
        park_r.last_line <= info_pad[park_q_tag].last_line;
        park_r.buf_base   <= info_pad[park_q_tag].buf_base + park_line_pad[park_q_tag] -
            info_pad[park_q_tag].first_line;
      end
    end
  end

  assign o_park_valid = park_valid_r;
  assign o_park       = park_r;

  // Search stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r      <= 1'b0;
      s2_idx_r        <= '0;
      s2_match_r      <= '0;
      s2_bypass_r     <= 1'b0;
      s2_bypass_idx_r <= '0;
    end else begin
      s2_valid_r      <= i_alloc_valid;
      s2_idx_r        <= i_alloc_idx;
      s2_match_r      <= i_alloc_valid ? s1_match : '0;
      s2_bypass_r     <= i_alloc_valid && s1_bypass;
      s2_bypass_idx_r <= s2_idx_r;
    end
  end

  // Table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      state_r       <= '0;
      resp_r        <= '0;
      wdone_r       <= '0;
      searched_r    <= '0;
      wait_prev_r   <= '0;
      tail_r        <= '0;
      succ_valid_r  <= '0;
      succ_r        <= '0;
      disp_pend_r   <= '0;
      park_line_r   <= '0;
      park_reason_r <= '0;
      info_r        <= '0;
    end else begin
      // New request
      if (i_alloc_valid) begin
        valid_r[i_alloc_idx]      <= 1'b1;
        info_r[i_alloc_idx]       <= i_alloc_info;
        state_r[i_alloc_idx]      <= i_alloc_info.err ? TRK_DONE : TRK_WAIT;
        resp_r[i_alloc_idx]       <= i_alloc_info.err ? RESP_SLVERR : RESP_OKAY;
        wdone_r[i_alloc_idx]      <= 1'b0;
        searched_r[i_alloc_idx]   <= 1'b0;
        wait_prev_r[i_alloc_idx]  <= 1'b0;
        tail_r[i_alloc_idx]       <= 1'b0;
        succ_valid_r[i_alloc_idx] <= 1'b0;
        disp_pend_r[i_alloc_idx]  <= 1'b0;
      end

      // Write data complete
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (i_wdone[t]) begin
          wdone_r[i_wdone_tag[t]] <= 1'b1;
        end
      end

      // Stage 2
      if (s2_valid_r) begin
        searched_r[s2_idx_r]  <= 1'b1;
        tail_r[s2_idx_r]      <= 1'b1;
        wait_prev_r[s2_idx_r] <= s2_pred_live;
        if (s2_pred_live) begin
          succ_valid_r[s2_pred] <= 1'b1;
          succ_r[s2_pred]       <= s2_idx_r;
          tail_r[s2_pred]       <= 1'b0;
        end
        if (s2_go) begin
          state_r[s2_idx_r]     <= TRK_ACTIVE;
          disp_pend_r[s2_idx_r] <= !disp_fast;
        end
      end

      // Waiting requests go ACTIVE
      for (int k = 0; k < TRACKERS; k++) begin
        if (eligible[k]) begin
          state_r[k]     <= TRK_ACTIVE;
          disp_pend_r[k] <= 1'b1;
        end
        if (wake_now[k]) begin
          wait_prev_r[k] <= 1'b0;
        end
      end
      if (disp_from_table && !disp_fast) begin
        disp_pend_r[table_tag] <= 1'b0;
      end
      if (disp_refused) begin
        disp_pend_r[disp_r.tag] <= 1'b1;
      end

      // Completions from the hot path
      if (i_hot_done_valid) begin
        if (i_hot_done.replay) begin
          state_r[i_hot_done.tag] <= TRK_WAIT;
        end else if (i_hot_done.park != PARK_NONE) begin
          state_r[i_hot_done.tag]       <= TRK_PARKED;
          park_line_r[i_hot_done.tag]   <= i_hot_done.park_line;
          park_reason_r[i_hot_done.tag] <= i_hot_done.park;
        end else begin
          state_r[i_hot_done.tag] <= TRK_DONE;
          resp_r[i_hot_done.tag]  <= i_hot_done.resp;
        end
      end

      // Completions of parked requests
      if (i_job_done_valid) begin
        if (i_job_done.replay) begin
          state_r[i_job_done.tag] <= TRK_WAIT;
        end else begin
          state_r[i_job_done.tag] <= TRK_DONE;
          resp_r[i_job_done.tag]  <= i_job_done.resp;
        end
      end

      // Responses sent
      for (int k = 0; k < TRACKERS; k++) begin
        if (free_now[k]) begin
          valid_r[k]      <= 1'b0;
          state_r[k]      <= TRK_FREE;
          tail_r[k]       <= 1'b0;
          succ_valid_r[k] <= 1'b0;
        end
      end
    end
  end

  // Assertions
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[i_alloc_idx]);
  a_hot_done_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hot_done_valid |-> valid_r[i_hot_done.tag] && (state_r[i_hot_done.tag] == TRK_ACTIVE) &&
        !disp_pend_r[i_hot_done.tag]);
  a_job_done_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_done_valid |-> valid_r[i_job_done.tag] && (state_r[i_job_done.tag] == TRK_PARKED));
  a_free_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_now & ~(valid_r & searched_r)) == '0);
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hot_park |-> park_q_ready);
  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_q_count <= $countones(valid_r));
  a_disp_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disp_arb_valid |-> tenant_pend[disp_arb_idx] && i_host_room[disp_arb_idx] &&
        !(disp_refused && disp_arb_idx == disp_r.tenant));
  a_single_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && !s2_bypass_r |-> $onehot0(
      s2_match_r
  ));
  a_disp_refused_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disp_valid && !i_disp_ready |=> disp_pend_r[$past(
      disp_r.tag
  )]);
  a_park_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_park_valid && !i_park_ready |=> o_park_valid && $stable(
      o_park
  ));

endmodule
