// Host ingress of the compression controller. Requests from the four AXI ports are queued per
// port and accepted one per cycle into 96 trackers, kept in order per ID and against each other
// by the page lock table, and dispatched once ACTIVE. Write and read data pass through
// per-tenant buffers, and migration jobs take holds on pages through the same table.
module imc_ingress
  import imc_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS,
    parameter int RESERVED = RSVD_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 slave ports, one per tenant
    input  logic [NUM_TENANTS-1:0]                  i_s_awvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_awready,
    input  logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_awid,
    input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_awaddr,
    input  logic [NUM_TENANTS-1:0][            7:0] i_s_awlen,
    input  logic [NUM_TENANTS-1:0][            2:0] i_s_awsize,
    input  logic [NUM_TENANTS-1:0][            1:0] i_s_awburst,
    input  logic [NUM_TENANTS-1:0]                  i_s_awlock,
    input  logic [NUM_TENANTS-1:0]                  i_s_wvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_wready,
    input  logic [NUM_TENANTS-1:0][     DATA_W-1:0] i_s_wdata,
    input  logic [NUM_TENANTS-1:0][     STRB_W-1:0] i_s_wstrb,
    input  logic [NUM_TENANTS-1:0]                  i_s_wlast,
    output logic [NUM_TENANTS-1:0]                  o_s_bvalid,
    input  logic [NUM_TENANTS-1:0]                  i_s_bready,
    output logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_bid,
    output logic [NUM_TENANTS-1:0][            1:0] o_s_bresp,
    input  logic [NUM_TENANTS-1:0]                  i_s_arvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_arready,
    input  logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_arid,
    input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_araddr,
    input  logic [NUM_TENANTS-1:0][            7:0] i_s_arlen,
    input  logic [NUM_TENANTS-1:0][            2:0] i_s_arsize,
    input  logic [NUM_TENANTS-1:0][            1:0] i_s_arburst,
    input  logic [NUM_TENANTS-1:0]                  i_s_arlock,
    output logic [NUM_TENANTS-1:0]                  o_s_rvalid,
    input  logic [NUM_TENANTS-1:0]                  i_s_rready,
    output logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_rid,
    output logic [NUM_TENANTS-1:0][     DATA_W-1:0] o_s_rdata,
    output logic [NUM_TENANTS-1:0][            1:0] o_s_rresp,
    output logic [NUM_TENANTS-1:0]                  o_s_rlast,

    // Configuration from imc_regs
    input logic [NUM_TENANTS-1:0]            i_tenant_en,      // already gated by init/restore done
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,     // exclusive
    input logic [NUM_TENANTS-1:0][      5:0] i_shared_trk_cap, // 0..32

    // Dispatch of ACTIVE requests to imc_xlat, one per cycle
    output logic                        o_disp_valid,
    input  logic                        i_disp_ready,
    output host_req_t                   o_disp,
    input  logic      [NUM_TENANTS-1:0] i_host_room,   // registered in imc_xlat

    // Completions from imc_hot (no ready)
    input logic      i_hot_done_valid,
    input req_done_t i_hot_done,

    // Completions from imc_migrate for parked requests
    input  logic      i_job_done_valid,
    output logic      o_job_done_ready,
    input  req_done_t i_job_done,

    // Parked requests to imc_migrate
    output logic      o_park_valid,
    input  logic      i_park_ready,
    output park_req_t o_park,

    // Page holds, one per migration buffer
    input logic i_hold_req_valid,
    output logic o_hold_req_ready,
    input hold_req_t i_hold_req,
    output logic [NUM_JOBS-1:0] o_hold_granted,  // level, from grant until release
    output logic [NUM_JOBS-1:0] o_hold_waiting,  // a request on the held page is queued, waiting or parked
    input logic [NUM_JOBS-1:0] i_hold_release,  // pulse

    // Write buffer read, imc_hot (port 0) and imc_migrate (port 1); data returns in order
    input  logic [1:0]               i_wbuf_rd_valid,
    output logic [1:0]               o_wbuf_rd_ready,
    input  logic [1:0][TENANT_W-1:0] i_wbuf_rd_tenant,
    input  logic [1:0][   BUF_W-1:0] i_wbuf_rd_idx,
    output logic [1:0]               o_wbuf_rsp_valid,
    output logic [1:0][  DATA_W-1:0] o_wbuf_rsp_data,
    output logic [1:0][  STRB_W-1:0] o_wbuf_rsp_mask,

    // Read buffer write, imc_hot (port 0, always ready) and imc_migrate (port 1)
    input  logic [1:0]               i_rbuf_wr_valid,
    output logic [1:0]               o_rbuf_wr_ready,
    input  logic [1:0][TENANT_W-1:0] i_rbuf_wr_tenant,
    input  logic [1:0][   BUF_W-1:0] i_rbuf_wr_idx,
    input  logic [1:0][  DATA_W-1:0] i_rbuf_wr_data,

    // Access marks, one per accepted in-partition request (for the access bits)
    output logic             o_mark_valid,
    output logic [HPN_W-1:0] o_mark_hpn,

    // Status and counters
    output logic                   o_idle,
    output logic [NUM_TENANTS-1:0] o_cnt_host_rd,
    output logic [NUM_TENANTS-1:0] o_cnt_host_wr,
    output logic [NUM_TENANTS-1:0] o_cnt_err_partition,
    output logic [NUM_TENANTS-1:0] o_cnt_err_disabled,
    output logic [NUM_TENANTS-1:0] o_cnt_err_burst
);

  import imc_ingress_pkg::*;

  // Exclusive accesses are served as normal ones and answered OKAY, so AxLOCK is not used
  logic unused_inputs;
  assign unused_inputs = ^{i_s_awlock, i_s_arlock};

  // Acceptance
  logic [NUM_TENANTS-1:0] req_valid;
  logic [NUM_TENANTS-1:0] req_write;
  logic [NUM_TENANTS-1:0] req_pop;
  req_info_t [NUM_TENANTS-1:0] req;
  logic alloc_valid;
  logic [TRK_W-1:0] alloc_idx;
  trk_info_t alloc_info;
  logic [NUM_TENANTS-1:0] wq_ready;
  logic [NUM_TENANTS-1:0] wq_push;
  logic [TRK_W-1:0] wq_tag;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] w_head_tag;
  trk_info_t [NUM_TENANTS-1:0] w_head_info;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] w_next_tag;
  burst_t [NUM_TENANTS-1:0] w_next_burst;

  // Tracker table
  logic [TRACKERS-1:0] trk_busy;
  trk_info_t [TRACKERS-1:0] trk_info;
  trk_info_t [TRK_SLOTS-1:0] trk_info_pad;
  axi_resp_e [TRACKERS-1:0] trk_resp;
  logic [NUM_TENANTS-1:0][TRACKERS-1:0] rd_ready;
  logic [NUM_TENANTS-1:0][TRACKERS-1:0] wr_ready;
  logic [NUM_TENANTS-1:0] fast_rd;
  logic [NUM_TENANTS-1:0] fast_wr;
  logic [TRK_W-1:0] fast_tag;
  axi_resp_e fast_resp;
  trk_info_t fast_info;
  logic fast_succ_valid;
  logic [TRK_W-1:0] fast_succ;
  logic [TRACKERS-1:0] rd_done;
  logic [TRACKERS-1:0] wr_done;
  logic [TRACKERS-1:0] succ_valid;
  logic [TRACKERS-1:0][TRK_W-1:0] succ;
  logic [TRACKERS-1:0] lock_live;
  logic [TRACKERS-1:0] active;
  logic [TRACKERS-1:0] waiting;
  logic [TRACKERS-1:0] finish;
  logic [TRACKERS-1:0] row_clear;
  logic [TRACKERS-1:0] page_held;
  logic s2_clear;
  logic s2_held;
  logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0] queued;
  logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0][HPN_W-1:0] queued_hpn;

  // Per-port data paths
  logic [NUM_TENANTS-1:0] wdone;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] wdone_tag;
  logic [NUM_TENANTS-1:0] w_valid;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] w_idx;
  logic [NUM_TENANTS-1:0][DATA_W-1:0] w_data;
  logic [NUM_TENANTS-1:0][STRB_W-1:0] w_mask;
  logic [NUM_TENANTS-1:0] w_first;
  logic [NUM_TENANTS-1:0] r_en;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] r_idx;
  logic [NUM_TENANTS-1:0][DATA_W-1:0] r_data;
  logic [NUM_TENANTS-1:0] free_rd;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] free_rd_tag;
  logic [NUM_TENANTS-1:0] free_wr;
  logic [NUM_TENANTS-1:0][TRK_W-1:0] free_wr_tag;
  logic [NUM_TENANTS-1:0] rbuf_release;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] rbuf_release_base;
  logic [NUM_TENANTS-1:0][LINES_W-1:0] rbuf_release_lines;
  logic [NUM_TENANTS-1:0] wbuf_release;
  logic [NUM_TENANTS-1:0][BUF_W-1:0] wbuf_release_base;
  logic [NUM_TENANTS-1:0][LINES_W-1:0] wbuf_release_lines;

  assign o_idle = (trk_busy == '0) && (req_valid == '0);

  imc_ingress_front u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_s_awvalid (i_s_awvalid),
      .o_s_awready (o_s_awready),
      .i_s_awid    (i_s_awid),
      .i_s_awaddr  (i_s_awaddr),
      .i_s_awlen   (i_s_awlen),
      .i_s_awsize  (i_s_awsize),
      .i_s_awburst (i_s_awburst),
      .i_s_arvalid (i_s_arvalid),
      .o_s_arready (o_s_arready),
      .i_s_arid    (i_s_arid),
      .i_s_araddr  (i_s_araddr),
      .i_s_arlen   (i_s_arlen),
      .i_s_arsize  (i_s_arsize),
      .i_s_arburst (i_s_arburst),
      .i_tenant_en (i_tenant_en),
      .i_part_base (i_part_base),
      .i_part_limit(i_part_limit),
      .o_queued    (queued),
      .o_queued_hpn(queued_hpn),
      .o_req_valid (req_valid),
      .o_req_write (req_write),
      .i_req_pop   (req_pop),
      .o_req       (req)
  );

  imc_ingress_accept #(
      .TRACKERS(TRACKERS),
      .RESERVED(RESERVED)
  ) u_accept (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_valid         (req_valid),
      .i_req_write         (req_write),
      .o_req_pop           (req_pop),
      .i_req               (req),
      .i_shared_trk_cap    (i_shared_trk_cap),
      .i_trk_busy          (trk_busy),
      .i_trk_free_rd       (free_rd),
      .i_trk_free_wr       (free_wr),
      .i_rbuf_release      (rbuf_release),
      .i_rbuf_release_base (rbuf_release_base),
      .i_rbuf_release_lines(rbuf_release_lines),
      .i_wbuf_release      (wbuf_release),
      .i_wbuf_release_base (wbuf_release_base),
      .i_wbuf_release_lines(wbuf_release_lines),
      .o_alloc_valid       (alloc_valid),
      .o_alloc_idx         (alloc_idx),
      .o_alloc_info        (alloc_info),
      .i_wq_ready          (wq_ready),
      .o_wq_push           (wq_push),
      .o_wq_tag            (wq_tag),
      .o_mark_valid        (o_mark_valid),
      .o_mark_hpn          (o_mark_hpn),
      .o_cnt_host_rd       (o_cnt_host_rd),
      .o_cnt_host_wr       (o_cnt_host_wr),
      .o_cnt_err_partition (o_cnt_err_partition),
      .o_cnt_err_disabled  (o_cnt_err_disabled),
      .o_cnt_err_burst     (o_cnt_err_burst)
  );

  imc_ingress_trackers #(
      .TRACKERS(TRACKERS)
  ) u_trackers (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_idx      (alloc_idx),
      .i_alloc_info     (alloc_info),
      .i_wdone          (wdone),
      .i_wdone_tag      (wdone_tag),
      .i_row_clear      (row_clear),
      .i_page_held      (page_held),
      .i_s2_clear       (s2_clear),
      .i_s2_held        (s2_held),
      .o_lock_live      (lock_live),
      .o_active         (active),
      .o_waiting        (waiting),
      .o_finish         (finish),
      .o_disp_valid     (o_disp_valid),
      .i_disp_ready     (i_disp_ready),
      .o_disp           (o_disp),
      .i_host_room      (i_host_room),
      .i_hot_done_valid (i_hot_done_valid),
      .i_hot_done       (i_hot_done),
      .i_job_done_valid (i_job_done_valid),
      .o_job_done_ready (o_job_done_ready),
      .i_job_done       (i_job_done),
      .o_park_valid     (o_park_valid),
      .i_park_ready     (i_park_ready),
      .o_park           (o_park),
      .o_info           (trk_info),
      .o_resp           (trk_resp),
      .o_rd_ready       (rd_ready),
      .o_wr_ready       (wr_ready),
      .o_fast_rd        (fast_rd),
      .o_fast_wr        (fast_wr),
      .o_fast_tag       (fast_tag),
      .o_fast_resp      (fast_resp),
      .o_fast_info      (fast_info),
      .o_fast_succ_valid(fast_succ_valid),
      .o_fast_succ      (fast_succ),
      .o_rd_done        (rd_done),
      .o_wr_done        (wr_done),
      .o_succ_valid     (succ_valid),
      .o_succ           (succ),
      .i_free_rd        (free_rd),
      .i_free_rd_tag    (free_rd_tag),
      .i_free_wr        (free_wr),
      .i_free_wr_tag    (free_wr_tag),
      .o_busy           (trk_busy)
  );

  imc_ingress_lock #(
      .TRACKERS(TRACKERS)
  ) u_lock (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_idx     (alloc_idx),
      .i_alloc_info    (alloc_info),
      .i_info          (trk_info),
      .i_lock_live     (lock_live),
      .i_active        (active),
      .i_waiting       (waiting),
      .i_finish        (finish),
      .i_queued        (queued),
      .i_queued_hpn    (queued_hpn),
      .o_row_clear     (row_clear),
      .o_page_held     (page_held),
      .o_s2_clear      (s2_clear),
      .o_s2_held       (s2_held),
      .i_hold_req_valid(i_hold_req_valid),
      .o_hold_req_ready(o_hold_req_ready),
      .i_hold_req      (i_hold_req),
      .o_hold_granted  (o_hold_granted),
      .o_hold_waiting  (o_hold_waiting),
      .i_hold_release  (i_hold_release)
  );

  assign trk_info_pad[TRACKERS-1:0]         = trk_info;
  assign trk_info_pad[TRK_SLOTS-1:TRACKERS] = '0;

  for (genvar port = 0; port < NUM_TENANTS; port++) begin : g_port
    assign w_head_info[port]  = trk_info_pad[w_head_tag[port]];
    assign w_next_burst[port] = trk_info_pad[w_next_tag[port]].burst;

    imc_ingress_wdata #(
        .BURSTS(TRACKERS - (NUM_TENANTS - 1) * RESERVED)
    ) u_wdata (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (wq_push[port]),
        .o_push_ready(wq_ready[port]),
        .i_tag       (wq_tag),
        .i_burst     (alloc_info.burst),
        .o_head_tag  (w_head_tag[port]),
        .i_head_info (w_head_info[port]),
        .o_next_tag  (w_next_tag[port]),
        .i_next_burst(w_next_burst[port]),
        .i_s_wvalid  (i_s_wvalid[port]),
        .o_s_wready  (o_s_wready[port]),
        .i_s_wdata   (i_s_wdata[port]),
        .i_s_wstrb   (i_s_wstrb[port]),
        .i_s_wlast   (i_s_wlast[port]),
        .o_wr_valid  (w_valid[port]),
        .o_wr_idx    (w_idx[port]),
        .o_wr_data   (w_data[port]),
        .o_wr_mask   (w_mask[port]),
        .o_wr_first  (w_first[port]),
        .o_wdone     (wdone[port]),
        .o_wdone_tag (wdone_tag[port])
    );

    imc_ingress_rsp #(
        .TRACKERS(TRACKERS)
    ) u_rsp (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_info              (trk_info),
        .i_resp              (trk_resp),
        .i_rd_ready          (rd_ready[port]),
        .i_wr_ready          (wr_ready[port]),
        .i_fast_rd           (fast_rd[port]),
        .i_fast_wr           (fast_wr[port]),
        .i_fast_tag          (fast_tag),
        .i_fast_resp         (fast_resp),
        .i_fast_info         (fast_info),
        .i_fast_succ_valid   (fast_succ_valid),
        .i_fast_succ         (fast_succ),
        .i_rd_done           (rd_done),
        .i_wr_done           (wr_done),
        .i_succ_valid        (succ_valid),
        .i_succ              (succ),
        .o_rbuf_rd_en        (r_en[port]),
        .o_rbuf_rd_idx       (r_idx[port]),
        .i_rbuf_rd_data      (r_data[port]),
        .o_s_rvalid          (o_s_rvalid[port]),
        .i_s_rready          (i_s_rready[port]),
        .o_s_rid             (o_s_rid[port]),
        .o_s_rdata           (o_s_rdata[port]),
        .o_s_rresp           (o_s_rresp[port]),
        .o_s_rlast           (o_s_rlast[port]),
        .o_s_bvalid          (o_s_bvalid[port]),
        .i_s_bready          (i_s_bready[port]),
        .o_s_bid             (o_s_bid[port]),
        .o_s_bresp           (o_s_bresp[port]),
        .o_free_rd           (free_rd[port]),
        .o_free_rd_tag       (free_rd_tag[port]),
        .o_free_wr           (free_wr[port]),
        .o_free_wr_tag       (free_wr_tag[port]),
        .o_rbuf_release      (rbuf_release[port]),
        .o_rbuf_release_base (rbuf_release_base[port]),
        .o_rbuf_release_lines(rbuf_release_lines[port]),
        .o_wbuf_release      (wbuf_release[port]),
        .o_wbuf_release_base (wbuf_release_base[port]),
        .o_wbuf_release_lines(wbuf_release_lines[port])
    );
  end

  imc_ingress_bufs u_bufs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_w_valid       (w_valid),
      .i_w_idx         (w_idx),
      .i_w_data        (w_data),
      .i_w_mask        (w_mask),
      .i_w_first       (w_first),
      .i_r_en          (r_en),
      .i_r_idx         (r_idx),
      .o_r_data        (r_data),
      .i_wbuf_rd_valid (i_wbuf_rd_valid),
      .o_wbuf_rd_ready (o_wbuf_rd_ready),
      .i_wbuf_rd_tenant(i_wbuf_rd_tenant),
      .i_wbuf_rd_idx   (i_wbuf_rd_idx),
      .o_wbuf_rsp_valid(o_wbuf_rsp_valid),
      .o_wbuf_rsp_data (o_wbuf_rsp_data),
      .o_wbuf_rsp_mask (o_wbuf_rsp_mask),
      .i_rbuf_wr_valid (i_rbuf_wr_valid),
      .o_rbuf_wr_ready (o_rbuf_wr_ready),
      .i_rbuf_wr_tenant(i_rbuf_wr_tenant),
      .i_rbuf_wr_idx   (i_rbuf_wr_idx),
      .i_rbuf_wr_data  (i_rbuf_wr_data)
  );

  // Assertions
  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> (o_s_awready == '0) && (o_s_arready == '0) && (o_s_wready == '0));

endmodule
