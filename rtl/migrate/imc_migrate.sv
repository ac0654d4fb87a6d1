// Migration engine. Parked requests and demotions collect in a small queue, one entry per page,
// and each entry runs as a job on one of the two buffers. The jobs share the engine's ports
// through round-robin arbiters, and answers come back to their job by job index, by memory
// context or, for the write buffer, in request order. The cold codec is shared too: each
// direction belongs to one buffer at a time, from its start until its lanes are done.
module imc_migrate
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_park_valid,
    output logic      o_park_ready,
    input  park_req_t i_park,

    // Demotions from outside the scanner, which the unit testbench uses
    input  logic        i_demote_valid,
    output logic        o_demote_ready,
    input  demote_req_t i_demote,

    output logic      o_done_valid,
    input  logic      i_done_ready,
    output req_done_t o_done,

    output logic                     o_hold_req_valid,
    input  logic                     i_hold_req_ready,
    output hold_req_t                o_hold_req,
    input  logic      [NUM_JOBS-1:0] i_hold_granted,
    input  logic      [NUM_JOBS-1:0] i_hold_waiting,
    output logic      [NUM_JOBS-1:0] o_hold_release,

    output logic                o_wbuf_rd_valid,
    input  logic                i_wbuf_rd_ready,
    output logic [TENANT_W-1:0] o_wbuf_rd_tenant,
    output logic [   BUF_W-1:0] o_wbuf_rd_idx,
    input  logic                i_wbuf_rsp_valid,
    input  logic [  DATA_W-1:0] i_wbuf_rsp_data,
    input  logic [  STRB_W-1:0] i_wbuf_rsp_mask,

    output logic                o_rbuf_wr_valid,
    input  logic                i_rbuf_wr_ready,
    output logic [TENANT_W-1:0] o_rbuf_wr_tenant,
    output logic [   BUF_W-1:0] o_rbuf_wr_idx,
    output logic [  DATA_W-1:0] o_rbuf_wr_data,

    input logic             i_mark_valid,
    input logic [HPN_W-1:0] i_mark_hpn,

    // Epochs and the scanner
    input  logic [         31:0]            i_epoch_cycles,
    input  logic                            i_epoch_cmd,
    input  logic                            i_bits_unknown,
    input  logic                            i_bits_restore,
    input  logic [NUM_TENANTS-1:0]          i_tenant_en,
    input  logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input  logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,
    input  logic [NUM_TENANTS-1:0][   15:0] i_demote_tokens,
    output logic [NUM_TENANTS-1:0][   15:0] o_tokens_left,
    output logic                            o_epoch_started,
    output logic                            o_epoch_skipped,
    output logic                            o_scan_busy,

    // Page release
    input  logic                   i_release_cmd,
    input  logic                   i_release_refuse,
    input  logic [   TENANT_W-1:0] i_release_tenant,
    input  logic [      HPN_W-1:0] i_release_first,
    input  logic [      HPN_W-1:0] i_release_limit,
    output logic                   o_release_busy,
    output logic                   o_release_done,
    output logic                   o_release_err,
    output logic [      HPN_W-1:0] o_release_next,
    output logic                   o_release_irq,
    output logic [NUM_TENANTS-1:0] o_cnt_released,

    output logic           o_lookup_valid,
    input  logic           i_lookup_ready,
    output job_lookup_t    o_lookup,
    input  logic           i_entry_valid,
    input  job_entry_t     i_entry,
    output logic           o_upd_valid,
    input  logic           i_upd_ready,
    output entry_upd_t     o_upd,
    input  logic           i_upd_rsp_valid,
    input  entry_upd_rsp_t i_upd_rsp,

    output logic                   o_alloc_valid,
    input  logic                   i_alloc_ready,
    output alloc_req_t             o_alloc,
    input  logic                   i_alloc_rsp_valid,
    input  alloc_rsp_t             i_alloc_rsp,
    input  logic                   i_image_flag,
    output logic                   o_free_valid,
    input  logic                   i_free_ready,
    output free_req_t              o_free,
    output logic                   o_resv_valid,
    input  logic                   i_resv_ready,
    output resv_req_t              o_resv,
    input  logic                   i_resv_rsp_valid,
    input  logic                   i_resv_rsp_ok,
    input  logic       [JOB_W-1:0] i_resv_rsp_job,
    output logic                   o_resv_end_valid,
    output logic       [JOB_W-1:0] o_resv_end_job,

    // Memory port requester SRC_MIGR
    output logic       o_mem_rd_valid,
    input  logic       i_mem_rd_ready,
    output mem_req_t   o_mem_rd,
    input  logic       i_mem_rdata_valid,
    input  mem_rdata_t i_mem_rdata,
    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_mem_b_valid,
    input  mem_bresp_t i_mem_b,

    // Control from imc_regs
    input  logic                        i_pause,  // level: start no new job
    output logic                        o_idle,   // no job running or queued
    output logic                        o_mig_err,  // pulse: a job aborted on an error
    // Counter events. Job events come from both buffers and carry a count of 0 to 2.
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_promotions,
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_promo_skipped,
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_demotions,
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_demo_abandoned,
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_relayouts,
    output logic [NUM_TENANTS-1:0][1:0] o_cnt_job_errors,
    output logic [NUM_TENANTS-1:0]      o_cnt_cold_line_rd,
    output logic [NUM_TENANTS-1:0]      o_cnt_err_memory,
    output logic [NUM_TENANTS-1:0]      o_cnt_err_space
);

  localparam int WBUF_ORDER_DEPTH = 8;
  localparam int W_ORDER_DEPTH = 8;

  // Epoch scanner, the third user of the lookup port and the first source of demotions
  logic scan_lookup_valid;
  logic scan_lookup_ready;
  job_lookup_t scan_lookup;
  logic scan_entry_valid;
  logic scan_demote_valid;
  logic scan_demote_ready;
  demote_req_t scan_demote;
  logic scan_idle;
  logic scan_sweep_busy;
  logic queue_demote_valid;
  logic queue_demote_ready;
  logic queue_demote_admit;
  logic demote_offer;

  logic [2:0] hot_set_valid;
  logic [2:0][HPN_W-1:0] hot_set_hpn;
  logic hot_set_ready;

  assign scan_entry_valid = i_entry_valid && i_entry.job[LOOKUP_ID_W-1];

  imc_migrate_scan u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mark_valid   (i_mark_valid),
      .i_mark_hpn     (i_mark_hpn),
      .i_hot_set_valid(hot_set_valid),
      .i_hot_set_hpn  (hot_set_hpn),
      .o_hot_set_ready(hot_set_ready),
      .i_epoch_cycles (i_epoch_cycles),
      .i_epoch_cmd    (i_epoch_cmd),
      .i_bits_unknown (i_bits_unknown),
      .i_bits_restore (i_bits_restore),
      .i_pause        (i_pause),
      .i_tenant_en    (i_tenant_en),
      .i_part_base    (i_part_base),
      .i_part_limit   (i_part_limit),
      .i_demote_tokens(i_demote_tokens),
      .o_tokens_left  (o_tokens_left),
      .o_epoch_started(o_epoch_started),
      .o_epoch_skipped(o_epoch_skipped),
      .o_scan_busy    (o_scan_busy),
      .o_sweep_busy   (scan_sweep_busy),
      .o_idle         (scan_idle),
      .o_lookup_valid (scan_lookup_valid),
      .i_lookup_ready (scan_lookup_ready),
      .o_lookup       (scan_lookup),
      .i_entry_valid  (scan_entry_valid),
      .i_entry        (i_entry),
      .o_demote_valid (scan_demote_valid),
      .i_demote_ready (scan_demote_ready),
      .o_demote       (scan_demote)
  );

  // Release walk, the last source of the demotion input
  logic release_valid;
  logic release_ready;
  demote_req_t release_req;
  logic release_job_end;
  logic release_job_failed;
  logic release_pick;
  logic release_turn_r;

  imc_migrate_release u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_release_cmd),
      .i_cmd_refuse(i_release_refuse),
      .i_tenant    (i_release_tenant),
      .i_first     (i_release_first),
      .i_limit     (i_release_limit),
      .i_tenant_en (i_tenant_en),
      .i_part_base (i_part_base),
      .i_part_limit(i_part_limit),
      .o_req_valid (release_valid),
      .i_req_ready (release_ready),
      .o_req       (release_req),
      .i_job_end   (release_job_end),
      .i_job_failed(release_job_failed),
      .o_busy      (o_release_busy),
      .o_done      (o_release_done),
      .o_err       (o_release_err),
      .o_next      (o_release_next),
      .o_done_pulse(o_release_irq)
  );

  // A release that was offered keeps the input until taken, so the queue sees it stable. A
  // demotion is offered only while the queue's cap admits it, so a release never waits behind
  // one that cannot get in. The cap does not close while a demotion is offered.
  assign demote_offer  = (scan_demote_valid || i_demote_valid) && queue_demote_admit;
  assign release_pick  = release_valid && (release_turn_r || !demote_offer);
  assign release_ready = release_pick && queue_demote_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_turn_r <= 1'b0;
    end else begin
      release_turn_r <= release_pick && !queue_demote_ready;
    end
  end

  // The scanner's demotions go first
  assign queue_demote_valid = demote_offer || release_valid;
  assign scan_demote_ready  = queue_demote_ready && !release_pick;
  assign o_demote_ready     = queue_demote_ready && !scan_demote_valid && !release_pick;

  // Job engine signals
  logic [NUM_JOBS-1:0] job_busy;
  logic [NUM_JOBS-1:0] job_demoting;
  logic [NUM_JOBS-1:0] job_holding;
  logic [NUM_JOBS-1:0] job_finish;
  logic [NUM_JOBS-1:0] job_start;
  logic start_demote;
  logic start_release;
  logic [TENANT_W-1:0] start_tenant;
  logic [HPN_W-1:0] start_hpn;
  logic [TRK_W-1:0] start_head;
  logic [BLOCK_W-1:0] start_first_block;
  logic [NUM_JOBS-1:0][TRK_W-1:0] job_tail;
  logic [NUM_JOBS-1:0][TRK_W-1:0] info_tag;
  park_info_t [NUM_JOBS-1:0] info;
  logic [NUM_JOBS-1:0] relink;
  logic [NUM_JOBS-1:0][TRK_W-1:0] relink_tag;
  logic [NUM_JOBS-1:0][TRK_W-1:0] relink_next;
  logic [NUM_JOBS-1:0] relink_tail;
  logic queue_empty;

  logic [NUM_JOBS-1:0] hold_valid;
  logic [NUM_JOBS-1:0] hold_ready;
  hold_req_t [NUM_JOBS-1:0] hold_req;
  logic [NUM_JOBS-1:0] lookup_valid;
  logic [NUM_JOBS-1:0] lookup_ready;
  job_lookup_t [NUM_JOBS-1:0] lookup;
  logic [NUM_JOBS-1:0] upd_valid;
  logic [NUM_JOBS-1:0] upd_ready;
  entry_upd_t [NUM_JOBS-1:0] upd;
  logic [NUM_JOBS-1:0] alloc_valid;
  logic [NUM_JOBS-1:0] alloc_ready;
  alloc_req_t [NUM_JOBS-1:0] alloc;
  logic [NUM_JOBS-1:0] free_valid;
  logic [NUM_JOBS-1:0] free_ready;
  free_req_t [NUM_JOBS-1:0] free;
  logic [NUM_JOBS-1:0] resv_valid;
  logic [NUM_JOBS-1:0] resv_ready;
  resv_req_t [NUM_JOBS-1:0] resv;
  logic [NUM_JOBS-1:0] resv_end_valid;
  logic [NUM_JOBS-1:0] resv_end_ready;
  logic [NUM_JOBS-1:0] wbuf_valid;
  logic [NUM_JOBS-1:0] wbuf_ready;
  logic [NUM_JOBS-1:0][TENANT_W-1:0] wbuf_tenant;
  logic [NUM_JOBS-1:0][BUF_W-1:0] wbuf_idx;
  logic [NUM_JOBS-1:0] rd_valid;
  logic [NUM_JOBS-1:0] rd_ready;
  mem_req_t [NUM_JOBS-1:0] rd_req;
  logic [NUM_JOBS-1:0] wr_valid;
  logic [NUM_JOBS-1:0] wr_ready;
  mem_req_t [NUM_JOBS-1:0] wr_req;
  logic [NUM_JOBS-1:0] wdata_valid;
  logic [NUM_JOBS-1:0] wdata_ready;
  mem_wdata_t [NUM_JOBS-1:0] wdata;
  logic [NUM_JOBS-1:0] done_valid;
  logic [NUM_JOBS-1:0] done_ready;
  req_done_t [NUM_JOBS-1:0] done;
  logic [NUM_JOBS-1:0] done_err_memory;
  logic [NUM_JOBS-1:0] done_err_space;
  job_events_t [NUM_JOBS-1:0] events;
  logic [NUM_JOBS-1:0] mig_err;
  logic [NUM_JOBS-1:0] rbuf_valid;
  logic [NUM_JOBS-1:0] rbuf_ready;
  logic [NUM_JOBS-1:0][TENANT_W-1:0] rbuf_tenant;
  logic [NUM_JOBS-1:0][BUF_W-1:0] rbuf_idx;
  logic [NUM_JOBS-1:0][DATA_W-1:0] rbuf_data;

  // Cold codec, by job
  logic [NUM_JOBS-1:0] dec_req;
  logic [NUM_JOBS-1:0] dec_grant;
  logic [NUM_JOBS-1:0] dec_start;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] dec_len;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_in_valid;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_in_ready;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] cmp_in_valid;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] cmp_in_ready;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0][DATA_W-1:0] lane_in_data;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_out_valid;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_out_ready;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_done;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] dec_error;
  logic [NUM_JOBS-1:0] cmp_req;
  logic [NUM_JOBS-1:0] cmp_grant;
  logic [NUM_JOBS-1:0] cmp_start;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] cmp_out_valid;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] cmp_out_ready;
  logic [NUM_JOBS-1:0][NUM_BLOCKS-1:0] cmp_done;
  logic [NUM_BLOCKS-1:0] codec_cmp_in_ready;
  logic [NUM_BLOCKS-1:0] codec_cmp_out_valid;
  logic [NUM_BLOCKS-1:0][DATA_W-1:0] codec_cmp_out_data;
  logic [NUM_BLOCKS-1:0][3:0] codec_cmp_out_index;
  logic [NUM_BLOCKS-1:0] codec_cmp_done;
  logic [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] codec_cmp_len;
  logic [NUM_BLOCKS-1:0] codec_cmp_raw;
  logic [NUM_BLOCKS-1:0] codec_cmp_zero;
  logic [NUM_BLOCKS-1:0] codec_dec_in_ready;
  logic [NUM_BLOCKS-1:0] codec_dec_out_valid;
  logic [NUM_BLOCKS-1:0][DATA_W-1:0] codec_dec_out_data;
  logic [NUM_BLOCKS-1:0][3:0] codec_dec_out_index;
  logic [NUM_BLOCKS-1:0] codec_dec_done;
  logic [NUM_BLOCKS-1:0] codec_dec_error;


  // Answers by job
  logic [NUM_JOBS-1:0] entry_valid;
  logic [NUM_JOBS-1:0] upd_rsp_valid;
  logic [NUM_JOBS-1:0] alloc_rsp_valid;
  logic [NUM_JOBS-1:0] resv_rsp_valid;
  logic [NUM_JOBS-1:0] rdata_valid;
  logic [NUM_JOBS-1:0] b_valid;
  logic [NUM_JOBS-1:0] wbuf_rsp_valid;
  logic wbuf_order_ready;
  logic wbuf_order_valid;
  logic [JOB_W-1:0] wbuf_order_job;
  logic [$clog2(WBUF_ORDER_DEPTH + 1)-1:0] wbuf_order_count;

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_route
    assign entry_valid[j] = i_entry_valid && (i_entry.job == LOOKUP_ID_W'(j));
    assign upd_rsp_valid[j] = i_upd_rsp_valid && (i_upd_rsp.tag == TRK_W'(j));
    assign alloc_rsp_valid[j] = i_alloc_rsp_valid && (i_alloc_rsp.job == JOB_W'(j));
    assign resv_rsp_valid[j] = i_resv_rsp_valid && (i_resv_rsp_job == JOB_W'(j));
    assign rdata_valid[j] = i_mem_rdata_valid && (i_mem_rdata.ctx[MEM_CTX_W-1-:JOB_W] == JOB_W'(j));
    assign b_valid[j] = i_mem_b_valid && (i_mem_b.ctx[MEM_CTX_W-1-:JOB_W] == JOB_W'(j));
    assign wbuf_rsp_valid[j] = i_wbuf_rsp_valid && (wbuf_order_job == JOB_W'(j));
  end

  // No job starts while INIT or RESTORE writes the hot bits. The sweep would drop the hot-bit set
  // at the job's end, and the page could then stay HOT in a region the scans skip.
  logic queue_pause;

  assign queue_pause = i_pause || scan_sweep_busy;

  imc_migrate_queue u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_park_valid       (i_park_valid),
      .o_park_ready       (o_park_ready),
      .i_park             (i_park),
      .i_demote_valid     (queue_demote_valid),
      .o_demote_ready     (queue_demote_ready),
      .i_demote           (release_pick ? release_req : scan_demote_valid ? scan_demote : i_demote),
      .i_demote_release   (release_pick),
      .o_demote_admit     (queue_demote_admit),
      .i_job_busy         (job_busy),
      .i_job_demoting     (job_demoting),
      .i_job_holding      (job_holding),
      .i_job_finish       (job_finish),
      .o_start            (job_start),
      .o_start_demote     (start_demote),
      .o_start_release    (start_release),
      .o_start_tenant     (start_tenant),
      .o_start_hpn        (start_hpn),
      .o_start_head       (start_head),
      .o_start_first_block(start_first_block),
      .o_tail             (job_tail),
      .i_info_tag         (info_tag),
      .o_info             (info),
      .i_relink           (relink),
      .i_relink_tag       (relink_tag),
      .i_relink_next      (relink_next),
      .i_relink_tail      (relink_tail),
      .i_pause            (queue_pause),
      .o_empty            (queue_empty),
      .o_drop_valid       (hot_set_valid[NUM_JOBS]),
      .i_drop_ready       (hot_set_ready),
      .o_drop_hpn         (hot_set_hpn[NUM_JOBS])
  );

  // Hot-bit sets of the buffers. A job leaves its page possibly HOT unless it committed a COLD
  // or ZERO entry, or found the page COLD or ZERO and left it so.
  logic [NUM_JOBS-1:0] job_hot_r;
  logic [NUM_JOBS-1:0] commit_hot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_hot_r    <= '0;
      commit_hot_r <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (job_start[j]) begin
          job_hot_r[j] <= 1'b1;
        end else if (entry_valid[j]) begin
          job_hot_r[j] <= i_entry.err || (i_entry.entry.ptype == PAGE_HOT);
        end else if (upd_rsp_valid[j] && !i_upd_rsp.err) begin
          job_hot_r[j] <= commit_hot_r[j];
        end
        if (upd_valid[j] && upd_ready[j]) begin
          commit_hot_r[j] <= (upd[j].entry.ptype == PAGE_HOT);
        end
      end
    end
  end

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_hot_set
    assign hot_set_valid[j] = o_hold_release[j] && job_hot_r[j];
    assign hot_set_hpn[j]   = lookup[j].hpn;
  end

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_job
    imc_migrate_job #(
        .JOB(j)
    ) u_job (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_start          (job_start[j]),
        .i_start_demote   (start_demote),
        .i_start_release  (start_release),
        .i_start_tenant   (start_tenant),
        .i_start_hpn      (start_hpn),
        .i_start_head     (start_head),
        .i_start_first_block(start_first_block),
        .i_tail           (job_tail[j]),
        .o_busy           (job_busy[j]),
        .o_demoting       (job_demoting[j]),
        .o_holding        (job_holding[j]),
        .o_finish         (job_finish[j]),
        .o_info_tag       (info_tag[j]),
        .i_info           (info[j]),
        .o_relink         (relink[j]),
        .o_relink_tag     (relink_tag[j]),
        .o_relink_next    (relink_next[j]),
        .o_relink_tail    (relink_tail[j]),
        .o_hold_req_valid (hold_valid[j]),
        .i_hold_req_ready (hold_ready[j]),
        .o_hold_req       (hold_req[j]),
        .i_hold_granted   (i_hold_granted[j]),
        .i_hold_waiting   (i_hold_waiting[j]),
        .o_hold_release   (o_hold_release[j]),
        .o_lookup_valid   (lookup_valid[j]),
        .i_lookup_ready   (lookup_ready[j]),
        .o_lookup         (lookup[j]),
        .i_entry_valid    (entry_valid[j]),
        .i_entry          (i_entry),
        .o_upd_valid      (upd_valid[j]),
        .i_upd_ready      (upd_ready[j]),
        .o_upd            (upd[j]),
        .i_upd_rsp_valid  (upd_rsp_valid[j]),
        .i_upd_rsp        (i_upd_rsp),
        .o_alloc_valid    (alloc_valid[j]),
        .i_alloc_ready    (alloc_ready[j]),
        .o_alloc          (alloc[j]),
        .i_alloc_rsp_valid(alloc_rsp_valid[j]),
        .i_alloc_rsp      (i_alloc_rsp),
        .i_image_flag     (i_image_flag),
        .o_free_valid     (free_valid[j]),
        .i_free_ready     (free_ready[j]),
        .o_free           (free[j]),
        .o_resv_valid     (resv_valid[j]),
        .i_resv_ready     (resv_ready[j]),
        .o_resv           (resv[j]),
        .i_resv_rsp_valid (resv_rsp_valid[j]),
        .i_resv_rsp_ok    (i_resv_rsp_ok),
        .o_resv_end_valid (resv_end_valid[j]),
        .i_resv_end_ready (resv_end_ready[j]),
        .o_wbuf_rd_valid  (wbuf_valid[j]),
        .i_wbuf_rd_ready  (wbuf_ready[j]),
        .o_wbuf_rd_tenant (wbuf_tenant[j]),
        .o_wbuf_rd_idx    (wbuf_idx[j]),
        .i_wbuf_rsp_valid (wbuf_rsp_valid[j]),
        .i_wbuf_rsp_data  (i_wbuf_rsp_data),
        .i_wbuf_rsp_mask  (i_wbuf_rsp_mask),
        .o_rbuf_wr_valid  (rbuf_valid[j]),
        .i_rbuf_wr_ready  (rbuf_ready[j]),
        .o_rbuf_wr_tenant (rbuf_tenant[j]),
        .o_rbuf_wr_idx    (rbuf_idx[j]),
        .o_rbuf_wr_data   (rbuf_data[j]),
        .o_mem_rd_valid   (rd_valid[j]),
        .i_mem_rd_ready   (rd_ready[j]),
        .o_mem_rd         (rd_req[j]),
        .i_rdata_valid    (rdata_valid[j]),
        .i_rdata          (i_mem_rdata),
        .o_mem_wr_valid   (wr_valid[j]),
        .i_mem_wr_ready   (wr_ready[j]),
        .o_mem_wr         (wr_req[j]),
        .o_mem_wdata_valid(wdata_valid[j]),
        .i_mem_wdata_ready(wdata_ready[j]),
        .o_mem_wdata      (wdata[j]),
        .i_b_valid        (b_valid[j]),
        .i_b              (i_mem_b),
        .o_dec_req        (dec_req[j]),
        .i_dec_grant      (dec_grant[j]),
        .o_dec_start      (dec_start[j]),
        .o_dec_len        (dec_len[j]),
        .o_dec_in_valid   (dec_in_valid[j]),
        .i_dec_in_ready   (dec_in_ready[j]),
        .o_cmp_in_valid   (cmp_in_valid[j]),
        .i_cmp_in_ready   (cmp_in_ready[j]),
        .o_lane_in_data   (lane_in_data[j]),
        .i_dec_out_valid  (dec_out_valid[j]),
        .o_dec_out_ready  (dec_out_ready[j]),
        .i_dec_out_data   (codec_dec_out_data),
        .i_dec_out_index  (codec_dec_out_index),
        .i_dec_done       (dec_done[j]),
        .i_dec_error      (dec_error[j]),
        .o_cmp_req        (cmp_req[j]),
        .i_cmp_grant      (cmp_grant[j]),
        .o_cmp_start      (cmp_start[j]),
        .i_cmp_out_valid  (cmp_out_valid[j]),
        .o_cmp_out_ready  (cmp_out_ready[j]),
        .i_cmp_out_data   (codec_cmp_out_data),
        .i_cmp_out_index  (codec_cmp_out_index),
        .i_cmp_done       (cmp_done[j]),
        .i_cmp_len        (codec_cmp_len),
        .i_cmp_raw        (codec_cmp_raw),
        .i_cmp_zero       (codec_cmp_zero),
        .o_done_valid     (done_valid[j]),
        .i_done_ready     (done_ready[j]),
        .o_done           (done[j]),
        .o_done_err_memory(done_err_memory[j]),
        .o_done_err_space (done_err_space[j]),
        .o_events         (events[j]),
        .o_mig_err        (mig_err[j])
    );
  end

  // Shared request channels
  logic [JOB_W-1:0] hold_idx;
  logic [JOB_W-1:0] lookup_idx;
  logic [JOB_W-1:0] upd_idx;
  logic [JOB_W-1:0] alloc_idx;
  logic [JOB_W-1:0] free_idx;
  logic [JOB_W-1:0] resv_idx;
  logic [JOB_W-1:0] resv_end_idx;
  logic [JOB_W-1:0] wbuf_idx_sel;
  logic [JOB_W-1:0] rd_idx;
  logic [JOB_W-1:0] wr_idx;
  logic [JOB_W-1:0] done_idx;
  logic wbuf_arb_valid;
  logic wr_arb_valid;

  imc_migrate_arb u_hold_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (hold_valid),
      .i_ready    (i_hold_req_ready),
      .o_valid    (o_hold_req_valid),
      .o_grant_idx(hold_idx),
      .o_ready    (hold_ready)
  );
  assign o_hold_req = hold_req[hold_idx];

  // Lookups of both jobs and the scanner, answered by id. The buffers go first, and the
  // scanner's lookup is offered only in a cycle without one of theirs.
  logic buffer_lookup_valid;

  imc_migrate_arb u_lookup_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (lookup_valid),
      .i_ready    (i_lookup_ready),
      .o_valid    (buffer_lookup_valid),
      .o_grant_idx(lookup_idx),
      .o_ready    (lookup_ready)
  );

  assign o_lookup_valid    = buffer_lookup_valid || scan_lookup_valid;
  assign o_lookup          = buffer_lookup_valid ? lookup[lookup_idx] : scan_lookup;
  assign scan_lookup_ready = i_lookup_ready && !buffer_lookup_valid;

  imc_migrate_arb u_upd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (upd_valid),
      .i_ready    (i_upd_ready),
      .o_valid    (o_upd_valid),
      .o_grant_idx(upd_idx),
      .o_ready    (upd_ready)
  );
  assign o_upd = upd[upd_idx];

  imc_migrate_arb u_alloc_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (alloc_valid),
      .i_ready    (i_alloc_ready),
      .o_valid    (o_alloc_valid),
      .o_grant_idx(alloc_idx),
      .o_ready    (alloc_ready)
  );
  assign o_alloc = alloc[alloc_idx];

  imc_migrate_arb u_free_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (free_valid),
      .i_ready    (i_free_ready),
      .o_valid    (o_free_valid),
      .o_grant_idx(free_idx),
      .o_ready    (free_ready)
  );
  assign o_free = free[free_idx];

  imc_migrate_arb u_resv_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (resv_valid),
      .i_ready    (i_resv_ready),
      .o_valid    (o_resv_valid),
      .o_grant_idx(resv_idx),
      .o_ready    (resv_ready)
  );
  assign o_resv = resv[resv_idx];

  // The reservation end has no ready, so one job ends its reservation per cycle
  imc_migrate_arb u_resv_end_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (resv_end_valid),
      .i_ready    (1'b1),
      .o_valid    (o_resv_end_valid),
      .o_grant_idx(resv_end_idx),
      .o_ready    (resv_end_ready)
  );
  assign o_resv_end_job = resv_end_idx;

  // Write buffer reads, answered in order
  imc_migrate_arb u_wbuf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (wbuf_valid),
      .i_ready    (i_wbuf_rd_ready && wbuf_order_ready),
      .o_valid    (wbuf_arb_valid),
      .o_grant_idx(wbuf_idx_sel),
      .o_ready    (wbuf_ready)
  );
  assign o_wbuf_rd_valid  = wbuf_arb_valid && wbuf_order_ready;
  assign o_wbuf_rd_tenant = wbuf_tenant[wbuf_idx_sel];
  assign o_wbuf_rd_idx    = wbuf_idx[wbuf_idx_sel];

  imc_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(WBUF_ORDER_DEPTH)
  ) u_wbuf_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_wbuf_rd_valid && i_wbuf_rd_ready),
      .o_ready(wbuf_order_ready),
      .i_data (wbuf_idx_sel),
      .o_valid(wbuf_order_valid),
      .i_ready(i_wbuf_rsp_valid),
      .o_data (wbuf_order_job),
      .o_count(wbuf_order_count)
  );

  // Memory reads
  imc_migrate_arb u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rd_valid),
      .i_ready    (i_mem_rd_ready),
      .o_valid    (o_mem_rd_valid),
      .o_grant_idx(rd_idx),
      .o_ready    (rd_ready)
  );
  assign o_mem_rd = rd_req[rd_idx];

  // Memory writes. A job asks for the AWs of all its bursts back to back, and the port takes
  // W beats in AW order, so the granted bursts are remembered in order and the W beats come
  // from the job at the head.
  logic w_order_ready;
  logic w_order_valid;
  logic [JOB_W-1:0] w_owner;
  logic [$clog2(W_ORDER_DEPTH + 1)-1:0] w_order_count;
  logic wdata_take;

  imc_migrate_arb u_wr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (wr_valid),
      .i_ready    (i_mem_wr_ready && w_order_ready),
      .o_valid    (wr_arb_valid),
      .o_grant_idx(wr_idx),
      .o_ready    (wr_ready)
  );
  assign o_mem_wr_valid = wr_arb_valid && w_order_ready;
  assign o_mem_wr       = wr_req[wr_idx];

  imc_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_mem_wr_valid && i_mem_wr_ready),
      .o_ready(w_order_ready),
      .i_data (wr_idx),
      .o_valid(w_order_valid),
      .i_ready(wdata_take && o_mem_wdata.last),
      .o_data (w_owner),
      .o_count(w_order_count)
  );

  assign o_mem_wdata_valid = w_order_valid && wdata_valid[w_owner];
  assign o_mem_wdata       = wdata[w_owner];
  assign wdata_take        = o_mem_wdata_valid && i_mem_wdata_ready;

  always_comb begin
    wdata_ready = '0;
    wdata_ready[w_owner] = w_order_valid && i_mem_wdata_ready;
  end

  // Read buffer writes of answered reads
  logic [JOB_W-1:0] rbuf_idx_sel;

  imc_migrate_arb u_rbuf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rbuf_valid),
      .i_ready    (i_rbuf_wr_ready),
      .o_valid    (o_rbuf_wr_valid),
      .o_grant_idx(rbuf_idx_sel),
      .o_ready    (rbuf_ready)
  );
  assign o_rbuf_wr_tenant = rbuf_tenant[rbuf_idx_sel];
  assign o_rbuf_wr_idx    = rbuf_idx[rbuf_idx_sel];
  assign o_rbuf_wr_data   = rbuf_data[rbuf_idx_sel];

  // Cold codec. Each direction is lent to one buffer from its request until the request
  // falls, after the last lane is done, so a start always finds every lane idle.
  logic dec_busy_r;
  logic [JOB_W-1:0] dec_owner_r;
  logic cmp_busy_r;
  logic [JOB_W-1:0] cmp_owner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_busy_r  <= 1'b0;
      dec_owner_r <= '0;
      cmp_busy_r  <= 1'b0;
      cmp_owner_r <= '0;
    end else begin
      if (!dec_busy_r) begin
        if (dec_req != '0) begin
          dec_busy_r  <= 1'b1;
          dec_owner_r <= dec_req[dec_owner_r + 1'b1] ? dec_owner_r + 1'b1 : dec_owner_r;
        end
      end else if (!dec_req[dec_owner_r]) begin
        dec_busy_r <= 1'b0;
      end
      if (!cmp_busy_r) begin
        if (cmp_req != '0) begin
          cmp_busy_r  <= 1'b1;
          cmp_owner_r <= cmp_req[cmp_owner_r + 1'b1] ? cmp_owner_r + 1'b1 : cmp_owner_r;
        end
      end else if (!cmp_req[cmp_owner_r]) begin
        cmp_busy_r <= 1'b0;
      end
    end
  end


  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_codec_route
    assign dec_grant[j]     = dec_busy_r && (dec_owner_r == JOB_W'(j));
    assign cmp_grant[j]     = cmp_busy_r && (cmp_owner_r == JOB_W'(j));
    assign dec_in_ready[j]  = dec_grant[j] ? codec_dec_in_ready : '0;
    assign dec_out_valid[j] = dec_grant[j] ? codec_dec_out_valid : '0;
    assign dec_done[j]      = dec_grant[j] ? codec_dec_done : '0;
    assign dec_error[j]     = dec_grant[j] ? codec_dec_error : '0;
    assign cmp_in_ready[j]  = cmp_grant[j] ? codec_cmp_in_ready : '0;
    assign cmp_out_valid[j] = cmp_grant[j] ? codec_cmp_out_valid : '0;
    assign cmp_done[j]      = cmp_grant[j] ? codec_cmp_done : '0;
  end

  imc_cold u_cold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmp_start    (cmp_busy_r && cmp_start[cmp_owner_r]),
      .i_cmp_in_valid (cmp_busy_r ? cmp_in_valid[cmp_owner_r] : '0),
      .o_cmp_in_ready (codec_cmp_in_ready),
      .i_cmp_in_data  (lane_in_data[cmp_owner_r]),
      .o_cmp_out_valid(codec_cmp_out_valid),
      .i_cmp_out_ready(cmp_busy_r ? cmp_out_ready[cmp_owner_r] : '0),
      .o_cmp_out_data (codec_cmp_out_data),
      .o_cmp_out_index(codec_cmp_out_index),
      .o_cmp_done     (codec_cmp_done),
      .o_cmp_len      (codec_cmp_len),
      .o_cmp_raw      (codec_cmp_raw),
      .o_cmp_zero     (codec_cmp_zero),
      .i_dec_start    (dec_busy_r && dec_start[dec_owner_r]),
      .i_dec_len      (dec_len[dec_owner_r]),
      .i_dec_in_valid (dec_busy_r ? dec_in_valid[dec_owner_r] : '0),
      .o_dec_in_ready (codec_dec_in_ready),
      .i_dec_in_data  (lane_in_data[dec_owner_r]),
      .o_dec_out_valid(codec_dec_out_valid),
      .i_dec_out_ready(dec_busy_r ? dec_out_ready[dec_owner_r] : '0),
      .o_dec_out_data (codec_dec_out_data),
      .o_dec_out_index(codec_dec_out_index),
      .o_dec_done     (codec_dec_done),
      .o_dec_error    (codec_dec_error)
  );

  // Completions and counters
  imc_migrate_arb u_done_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (done_valid),
      .i_ready    (i_done_ready),
      .o_valid    (o_done_valid),
      .o_grant_idx(done_idx),
      .o_ready    (done_ready)
  );
  assign o_done = done[done_idx];

  logic [TENANT_W-1:0] done_tenant;
  assign done_tenant = info[done_idx].tenant;

  // Job events, counted per tenant from both buffers
  function automatic logic [NUM_TENANTS-1:0][1:0] count_events(
      input logic [NUM_JOBS-1:0] event_bits, input logic [NUM_JOBS-1:0][TENANT_W-1:0] tenants);
    logic [NUM_TENANTS-1:0][1:0] counts;
    counts = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (event_bits[j] && tenants[j] == TENANT_W'(t)) begin
          counts[t] = counts[t] + 2'd1;
        end
      end
    end
    return counts;
  endfunction

  logic [NUM_JOBS-1:0][TENANT_W-1:0] job_tenant;
  logic [NUM_JOBS-1:0] ev_promotion;
  logic [NUM_JOBS-1:0] ev_promo_skipped;
  logic [NUM_JOBS-1:0] ev_demotion;
  logic [NUM_JOBS-1:0] ev_demo_abandoned;
  logic [NUM_JOBS-1:0] ev_relayout;
  logic [NUM_JOBS-1:0] ev_job_error;

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_events
    assign job_tenant[j]        = hold_req[j].tenant;
    assign ev_promotion[j]      = events[j].promotion;
    assign ev_promo_skipped[j]  = events[j].promo_skipped;
    assign ev_demotion[j]       = events[j].demotion;
    assign ev_demo_abandoned[j] = events[j].demo_abandoned;
    assign ev_relayout[j]       = events[j].relayout;
    assign ev_job_error[j]      = events[j].job_error;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_promotions     <= '0;
      o_cnt_promo_skipped  <= '0;
      o_cnt_demotions      <= '0;
      o_cnt_demo_abandoned <= '0;
      o_cnt_relayouts      <= '0;
      o_cnt_job_errors     <= '0;
      o_cnt_cold_line_rd   <= '0;
      o_cnt_err_memory     <= '0;
      o_cnt_err_space      <= '0;
      o_mig_err            <= 1'b0;
    end else begin
      o_cnt_promotions     <= count_events(ev_promotion, job_tenant);
      o_cnt_promo_skipped  <= count_events(ev_promo_skipped, job_tenant);
      o_cnt_demotions      <= count_events(ev_demotion, job_tenant);
      o_cnt_demo_abandoned <= count_events(ev_demo_abandoned, job_tenant);
      o_cnt_relayouts      <= count_events(ev_relayout, job_tenant);
      o_cnt_job_errors     <= count_events(ev_job_error, job_tenant);
      o_cnt_cold_line_rd   <= '0;
      o_cnt_err_memory     <= '0;
      o_cnt_err_space      <= '0;
      o_mig_err            <= |mig_err;
      if (o_rbuf_wr_valid && i_rbuf_wr_ready) begin
        o_cnt_cold_line_rd[o_rbuf_wr_tenant] <= 1'b1;
      end
      if (o_done_valid && i_done_ready) begin
        o_cnt_err_memory[done_tenant] <= done_err_memory[done_idx];
        o_cnt_err_space[done_tenant]  <= done_err_space[done_idx];
      end
    end
  end

  // Release jobs, one at a time
  logic [NUM_JOBS-1:0] ev_released;
  logic [NUM_JOBS-1:0] ev_release_end;

  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_release_events
    assign ev_released[j]    = events[j].released;
    assign ev_release_end[j] = events[j].release_end;
  end

  assign release_job_end    = |ev_release_end;
  assign release_job_failed = |(ev_release_end & ev_job_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_released <= '0;
    end else begin
      o_cnt_released <= '0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (ev_released[j]) begin
          o_cnt_released[job_tenant[j]] <= 1'b1;
        end
      end
    end
  end

  // While paused, queued jobs cannot start, so a flush only waits for the running ones and the
  // scanner. A release between two pages is not idle unless paused.
  assign o_idle = (queue_empty || i_pause) && (job_busy == '0) && scan_idle &&
                  (!o_release_busy || i_pause);

  // Assertions
  a_wbuf_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbuf_rsp_valid |-> wbuf_order_valid);
  a_wbuf_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wbuf_order_count <= ($clog2(
      WBUF_ORDER_DEPTH + 1
  ))'(WBUF_ORDER_DEPTH));
  a_w_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_order_count <= ($clog2(
      W_ORDER_DEPTH + 1
  ))'(W_ORDER_DEPTH));
  a_rbuf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rbuf_wr_valid && !i_rbuf_wr_ready |=> o_rbuf_wr_valid && $stable(
      {o_rbuf_wr_tenant, o_rbuf_wr_idx}
  ));
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));
  a_mem_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_mem_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wr_valid && !i_mem_wr_ready |=> o_mem_wr_valid && $stable(
      o_mem_wr
  ));
  a_release_before_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_req_valid |-> (o_hold_release & (NUM_JOBS'(1) << o_hold_req.job)) == '0);
  a_one_release_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ev_release_end));
  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_pick && !queue_demote_ready |=> release_pick && $stable(
      release_req
  ));
  a_park_read_cold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> i_park.write || i_park.reason == PARK_COLD);

endmodule
