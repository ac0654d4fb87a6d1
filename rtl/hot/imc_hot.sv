// Hot-page unit. Every looked-up request holds a slot in the request table until it is
// answered. Reads pass through address generation, the memory port and the slot decoder
// into the read buffer. Writes pass through the write sequencer, which merges partial lines
// with their old contents, then through the encoder and the commit stage, which applies
// the write rules and waits for every B and entry update response.
module imc_hot
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  hot_req_t               i_req,
    output logic [NUM_TENANTS-1:0] o_req_room,  // registered, a tenant's request would be admitted

    // Completions and parks to imc_ingress (no ready)
    output logic      o_done_valid,
    output req_done_t o_done,

    // Field updates at imc_xlat
    output logic           o_upd_valid,
    input  logic           i_upd_ready,
    output entry_upd_t     o_upd,
    input  logic           i_upd_rsp_valid,
    input  entry_upd_rsp_t i_upd_rsp,

    // Write buffer read (ingress port 0)
    output logic                o_wbuf_rd_valid,
    input  logic                i_wbuf_rd_ready,
    output logic [TENANT_W-1:0] o_wbuf_rd_tenant,
    output logic [   BUF_W-1:0] o_wbuf_rd_idx,
    input  logic                i_wbuf_rsp_valid,
    input  logic [  DATA_W-1:0] i_wbuf_rsp_data,
    input  logic [  STRB_W-1:0] i_wbuf_rsp_mask,

    // Read buffer write (ingress port 0, always accepted)
    output logic                o_rbuf_wr_valid,
    output logic [TENANT_W-1:0] o_rbuf_wr_tenant,
    output logic [   BUF_W-1:0] o_rbuf_wr_idx,
    output logic [  DATA_W-1:0] o_rbuf_wr_data,

    // Memory port, a read and a write path per tenant and the SRC_HOT data stream
    output logic       [NUM_TENANTS-1:0] o_mem_rd_valid,
    input  logic       [NUM_TENANTS-1:0] i_mem_rd_ready,
    output mem_req_t   [NUM_TENANTS-1:0] o_mem_rd,
    input  logic                         i_mem_rdata_valid,
    input  mem_rdata_t                   i_mem_rdata,
    output logic       [NUM_TENANTS-1:0] o_mem_wr_valid,
    input  logic       [NUM_TENANTS-1:0] i_mem_wr_ready,
    output mem_req_t   [NUM_TENANTS-1:0] o_mem_wr,
    output logic                         o_mem_wdata_valid,
    input  logic                         i_mem_wdata_ready,
    output mem_wdata_t                   o_mem_wdata,
    input  logic                         i_mem_b_valid,
    input  mem_bresp_t                   i_mem_b,

    output logic                   o_idle,
    output logic [NUM_TENANTS-1:0] o_cnt_hot_line_rd,
    output logic [NUM_TENANTS-1:0] o_cnt_zero_line_rd,
    output logic [NUM_TENANTS-1:0] o_cnt_err_memory
);

  import imc_hot_pkg::*;

  // Request table
  req_info_t [NUM_SLOTS-1:0]             info;
  logic      [NUM_SLOTS-1:0]             slot_valid;
  logic      [NUM_SLOTS-1:0]             rd_pending;
  logic      [NUM_SLOTS-1:0]             wr_pending;
  logic      [NUM_SLOTS-1:0]             overflow;
  logic      [NUM_SLOTS-1:0][LINE_W-1:0] park_line;
  logic      [NUM_SLOTS-1:0]             one_left;
  logic      [NUM_SLOTS-1:0]             quiet;
  logic      [NUM_SLOTS-1:0]             wr_err;

  logic                                  new_rd_valid;
  logic      [   SLOT_W-1:0]             new_rd_slot;
  req_info_t                             new_rd_info;
  logic                                  new_rd_take;
  logic      [NUM_SLOTS-1:0]             rd_take;
  logic                                  wr_take_valid;
  logic      [   SLOT_W-1:0]             wr_take_slot;
  logic                                  line_valid;
  logic                                  line_host;
  logic                                  line_mem_err;
  logic                                  line_bad;
  logic      [   SLOT_W-1:0]             line_slot;
  logic                                  wr_issue_valid;
  logic      [   SLOT_W-1:0]             wr_issue_slot;
  logic                                  seq_done_valid;
  logic      [   SLOT_W-1:0]             seq_done_slot;
  logic                                  commit_valid;
  logic      [   SLOT_W-1:0]             commit_slot;
  logic                                  overflow_valid;
  logic      [   SLOT_W-1:0]             overflow_slot;
  logic      [   LINE_W-1:0]             overflow_line;
  logic                                  zero_wr_valid;
  logic      [   SLOT_W-1:0]             zero_wr_slot;
  logic      [NUM_SLOTS-1:0]             wr_aside;
  logic      [NUM_TENANTS-1:0]           wr_backed_up;
  logic                                  reqs_idle;

  imc_hot_reqs u_reqs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req           (i_req),
      .o_req_room      (o_req_room),
      .o_info          (info),
      .o_valid         (slot_valid),
      .o_rd_pending    (rd_pending),
      .o_wr_pending    (wr_pending),
      .o_new_rd_valid  (new_rd_valid),
      .o_new_rd_slot   (new_rd_slot),
      .o_new_rd_info   (new_rd_info),
      .i_new_rd_take   (new_rd_take),
      .i_rd_take       (rd_take),
      .i_wr_take_valid (wr_take_valid),
      .i_wr_take_slot  (wr_take_slot),
      .i_wr_aside      (wr_aside),
      .i_wr_backed_up  (wr_backed_up),
      .i_line_valid    (line_valid),
      .i_line_host     (line_host),
      .i_line_mem_err  (line_mem_err),
      .i_line_bad      (line_bad),
      .i_line_slot     (line_slot),
      .i_wr_issue_valid(wr_issue_valid),
      .i_wr_issue_slot (wr_issue_slot),
      .i_seq_done_valid(seq_done_valid),
      .i_seq_done_slot (seq_done_slot),
      .i_commit_valid  (commit_valid),
      .i_commit_slot   (commit_slot),
      .i_overflow_valid(overflow_valid),
      .i_overflow_slot (overflow_slot),
      .i_overflow_line (overflow_line),
      .i_zero_wr_valid (zero_wr_valid),
      .i_zero_wr_slot  (zero_wr_slot),
      .i_wr_err        (wr_err),
      .i_quiet         (quiet),
      .o_overflow      (overflow),
      .o_park_line     (park_line),
      .o_one_left      (one_left),
      .o_done_valid    (o_done_valid),
      .o_done          (o_done),
      .o_cnt_err_memory(o_cnt_err_memory),
      .o_idle          (reqs_idle)
  );

  // Read address generation
  logic                    rmw_valid;
  logic [ NUM_TENANTS-1:0] rmw_busy;
  logic   [    SLOT_W-1:0] rmw_slot;
  logic   [      LE_W-1:0] rmw_entry;
  logic   [    LINE_W-1:0] rmw_line;
  logic                    zero_valid;
  logic                    zero_ready;
  logic   [    SLOT_W-1:0] zero_slot;
  logic   [  TENANT_W-1:0] zero_tenant;
  logic   [     BUF_W-1:0] zero_buf_idx;
  burst_t [NUM_BURSTS-1:0] bursts;
  logic                    beat_release;
  logic   [  TENANT_W-1:0] beat_release_tenant;
  logic                    burst_release_valid;
  logic   [   BURST_W-1:0] burst_release_id;
  logic                    sched_idle;

  imc_hot_rd_sched u_rd_sched (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_info               (info),
      .i_rd_pending         (rd_pending),
      .o_take               (rd_take),
      .i_new_valid          (new_rd_valid),
      .i_new_slot           (new_rd_slot),
      .i_new_info           (new_rd_info),
      .o_new_take           (new_rd_take),
      .i_rmw_valid          (rmw_valid),
      .i_rmw_slot           (rmw_slot),
      .i_rmw_entry          (rmw_entry),
      .i_rmw_line           (rmw_line),
      .o_rmw_busy           (rmw_busy),
      .o_zero_valid         (zero_valid),
      .i_zero_ready         (zero_ready),
      .o_zero_slot          (zero_slot),
      .o_zero_tenant        (zero_tenant),
      .o_zero_buf_idx       (zero_buf_idx),
      .o_mem_rd_valid       (o_mem_rd_valid),
      .i_mem_rd_ready       (i_mem_rd_ready),
      .o_mem_rd             (o_mem_rd),
      .o_bursts             (bursts),
      .i_beat_release       (beat_release),
      .i_beat_release_tenant(beat_release_tenant),
      .i_burst_release_valid(burst_release_valid),
      .i_burst_release_id   (burst_release_id),
      .o_idle               (sched_idle)
  );

  // Read data, slot extract and decode
  logic                old_valid;
  logic [    LE_W-1:0] old_entry;
  logic [TENANT_W-1:0] old_tenant;
  logic                old_bad;
  logic [  DATA_W-1:0] old_line;
  logic                data_idle;

  imc_hot_rd_data u_rd_data (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_mem_rdata_valid    (i_mem_rdata_valid),
      .i_mem_rdata          (i_mem_rdata),
      .i_bursts             (bursts),
      .o_beat_release       (beat_release),
      .o_beat_release_tenant(beat_release_tenant),
      .o_burst_release_valid(burst_release_valid),
      .o_burst_release_id   (burst_release_id),
      .i_zero_valid         (zero_valid),
      .o_zero_ready         (zero_ready),
      .i_zero_slot          (zero_slot),
      .i_zero_tenant        (zero_tenant),
      .i_zero_buf_idx       (zero_buf_idx),
      .o_rbuf_wr_valid      (o_rbuf_wr_valid),
      .o_rbuf_wr_tenant     (o_rbuf_wr_tenant),
      .o_rbuf_wr_idx        (o_rbuf_wr_idx),
      .o_rbuf_wr_data       (o_rbuf_wr_data),
      .o_line_valid         (line_valid),
      .o_line_host          (line_host),
      .o_line_mem_err       (line_mem_err),
      .o_line_bad           (line_bad),
      .o_line_slot          (line_slot),
      .o_old_valid          (old_valid),
      .o_old_entry          (old_entry),
      .o_old_tenant         (old_tenant),
      .o_old_bad            (old_bad),
      .o_old_line           (old_line),
      .o_cnt_hot_line_rd    (o_cnt_hot_line_rd),
      .o_cnt_zero_line_rd   (o_cnt_zero_line_rd),
      .o_idle               (data_idle)
  );

  // Write sequencing, merge and encode
  logic     [NUM_TENANTS-1:0][WR_WAIT_W-1:0] wait_beats;
  logic     [NUM_TENANTS-1:0]                upd_held;
  logic                  commit_pop;
  logic                  enc_valid;
  enc_tag_t              enc_tag;
  logic                  enc_zero;
  logic                  enc_fits16;
  logic                  enc_fits32;
  logic     [     255:0] enc_image;
  logic     [DATA_W-1:0] enc_line;
  logic                  seq_idle;

  // Held tenants and the lines the commit stage gives back
  logic [NUM_TENANTS-1:0] held;
  logic [NUM_TENANTS-1:0] own_only;
  logic [NUM_TENANTS-1:0] lines_out;
  logic [NUM_TENANTS-1:0] drop_queued;
  logic                   drop_valid;
  logic [   TENANT_W-1:0] drop_tenant;
  logic [     SLOT_W-1:0] drop_slot;
  logic [     LINE_W-1:0] drop_line;

  imc_hot_wr_seq u_wr_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_info          (info),
      .i_wr_pending    (wr_pending),
      .i_overflow      (overflow),
      .o_take_valid    (wr_take_valid),
      .o_take_slot     (wr_take_slot),
      .o_issue_valid   (wr_issue_valid),
      .o_issue_slot    (wr_issue_slot),
      .o_seq_done_valid(seq_done_valid),
      .o_seq_done_slot (seq_done_slot),
      .o_aside         (wr_aside),
      .o_backed_up     (wr_backed_up),
      .i_wait_beats    (wait_beats),
      .i_upd_held      (upd_held),
      .o_wbuf_rd_valid (o_wbuf_rd_valid),
      .i_wbuf_rd_ready (i_wbuf_rd_ready),
      .o_wbuf_rd_tenant(o_wbuf_rd_tenant),
      .o_wbuf_rd_idx   (o_wbuf_rd_idx),
      .i_wbuf_rsp_valid(i_wbuf_rsp_valid),
      .i_wbuf_rsp_data (i_wbuf_rsp_data),
      .i_wbuf_rsp_mask (i_wbuf_rsp_mask),
      .o_rmw_valid     (rmw_valid),
      .i_rmw_busy      (rmw_busy),
      .o_rmw_slot      (rmw_slot),
      .o_rmw_entry     (rmw_entry),
      .o_rmw_line      (rmw_line),
      .i_old_valid     (old_valid),
      .i_old_entry     (old_entry),
      .i_old_tenant    (old_tenant),
      .i_old_bad       (old_bad),
      .i_old_line      (old_line),
      .i_commit_pop    (commit_pop),
      .i_commit_tenant (info[commit_slot].tenant),
      .o_enc_valid     (enc_valid),
      .o_enc_tag       (enc_tag),
      .o_enc_zero      (enc_zero),
      .o_enc_fits16    (enc_fits16),
      .o_enc_fits32    (enc_fits32),
      .o_enc_image     (enc_image),
      .o_enc_line      (enc_line),
      .i_held          (held),
      .i_drop_queued   (drop_queued),
      .i_own_only      (own_only),
      .i_drop_valid    (drop_valid),
      .i_drop_tenant   (drop_tenant),
      .i_drop_slot     (drop_slot),
      .i_drop_line     (drop_line),
      .o_lines_out     (lines_out),
      .o_idle          (seq_idle)
  );

  // Write rules, updates and DRAM writes
  logic commit_idle;

  imc_hot_commit u_commit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enc_valid      (enc_valid),
      .i_enc_tag        (enc_tag),
      .i_enc_zero       (enc_zero),
      .i_enc_fits16     (enc_fits16),
      .i_enc_fits32     (enc_fits32),
      .i_enc_image      (enc_image),
      .i_enc_line       (enc_line),
      .i_info           (info),
      .i_valid          (slot_valid),
      .i_overflow       (overflow),
      .i_park_line      (park_line),
      .i_one_left       (one_left),
      .o_commit_valid   (commit_valid),
      .o_commit_slot    (commit_slot),
      .o_overflow_valid (overflow_valid),
      .o_overflow_slot  (overflow_slot),
      .o_overflow_line  (overflow_line),
      .o_zero_wr_valid  (zero_wr_valid),
      .o_zero_wr_slot   (zero_wr_slot),
      .o_wr_err         (wr_err),
      .o_quiet          (quiet),
      .o_wait_beats     (wait_beats),
      .o_upd_held       (upd_held),
      .i_lines_out      (lines_out),
      .o_held           (held),
      .o_drop_queued    (drop_queued),
      .o_own_only       (own_only),
      .o_drop_valid     (drop_valid),
      .o_drop_tenant    (drop_tenant),
      .o_drop_slot      (drop_slot),
      .o_drop_line      (drop_line),
      .o_upd_valid      (o_upd_valid),
      .i_upd_ready      (i_upd_ready),
      .o_upd            (o_upd),
      .i_upd_rsp_valid  (i_upd_rsp_valid),
      .i_upd_rsp        (i_upd_rsp),
      .o_mem_wr_valid   (o_mem_wr_valid),
      .i_mem_wr_ready   (i_mem_wr_ready),
      .o_mem_wr         (o_mem_wr),
      .o_mem_wdata_valid(o_mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata      (o_mem_wdata),
      .i_mem_b_valid    (i_mem_b_valid),
      .i_mem_b          (i_mem_b),
      .o_idle           (commit_idle)
  );

  assign commit_pop = commit_valid;
  assign o_idle     = reqs_idle && sched_idle && data_idle && seq_idle && commit_idle;

  // Assertions
  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !$isunknown(o_done));
  a_rbuf_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rbuf_wr_valid |-> !$isunknown(
      {o_rbuf_wr_tenant, o_rbuf_wr_idx}
  ));

endmodule
