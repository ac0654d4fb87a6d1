// Small imc_ingress for the proofs, with its struct ports taken apart into plain fields
module imc_formal_ingress_shell
  import imc_pkg::*;
#(
    parameter int TRACKERS = 3,
    parameter int RESERVED = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host ports
    input  logic [NUM_TENANTS-1:0]                  i_s_awvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_awready,
    input  logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_awid,
    input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_awaddr,
    input  logic [NUM_TENANTS-1:0][            7:0] i_s_awlen,
    input  logic [NUM_TENANTS-1:0][            2:0] i_s_awsize,
    input  logic [NUM_TENANTS-1:0][            1:0] i_s_awburst,
    input  logic [NUM_TENANTS-1:0]                  i_s_wvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_wready,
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
    output logic [NUM_TENANTS-1:0]                  o_s_rvalid,
    input  logic [NUM_TENANTS-1:0]                  i_s_rready,
    output logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_rid,
    output logic [NUM_TENANTS-1:0][            1:0] o_s_rresp,
    output logic [NUM_TENANTS-1:0]                  o_s_rlast,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,
    input logic [NUM_TENANTS-1:0][      5:0] i_shared_trk_cap,

    // Dispatch
    output logic                o_disp_valid,
    input  logic                i_disp_ready,
    input  logic [NUM_TENANTS-1:0] i_host_room,
    output logic [   TRK_W-1:0] o_disp_tag,
    output logic [TENANT_W-1:0] o_disp_tenant,
    output logic                o_disp_write,
    output logic [   HPN_W-1:0] o_disp_hpn,
    output logic [  LINE_W-1:0] o_disp_first_line,
    output logic [  LINE_W-1:0] o_disp_last_line,

    // Completions
    input logic              i_hot_done_valid,
    input logic [ TRK_W-1:0] i_hot_done_tag,
    input logic [       1:0] i_hot_done_resp,
    input logic              i_hot_done_replay,
    input logic [       1:0] i_hot_done_park,
    input logic [LINE_W-1:0] i_hot_done_park_line,

    input  logic             i_job_done_valid,
    output logic             o_job_done_ready,
    input  logic [TRK_W-1:0] i_job_done_tag,
    input  logic [      1:0] i_job_done_resp,
    input  logic             i_job_done_replay,

    // Parks
    output logic             o_park_valid,
    input  logic             i_park_ready,
    output logic [TRK_W-1:0] o_park_tag,
    output logic [HPN_W-1:0] o_park_hpn,

    // Holds
    input  logic                i_hold_req_valid,
    output logic                o_hold_req_ready,
    input  logic [   JOB_W-1:0] i_hold_req_job,
    input  logic [   HPN_W-1:0] i_hold_req_hpn,
    output logic [NUM_JOBS-1:0] o_hold_granted,
    output logic [NUM_JOBS-1:0] o_hold_waiting,
    input  logic [NUM_JOBS-1:0] i_hold_release,

    output logic o_idle,

    // Tracker table, for the page-lock check that no request on a held page is ACTIVE
    output logic [TRACKERS-1:0]            o_trk_valid,
    output logic [TRACKERS-1:0][      2:0] o_trk_state,
    output logic [TRACKERS-1:0][HPN_W-1:0] o_trk_hpn,

    // Internal state that the page-lock invariants are written against
    output logic [   TRACKERS-1:0]                 o_trk_disp_pend,
    output logic [   TRACKERS-1:0][TENANT_W-1:0]   o_trk_tenant,
    output logic [   TRACKERS-1:0]                 o_trk_write,
    output logic [   TRACKERS-1:0]                 o_succ_valid,
    output logic [   TRACKERS-1:0][   TRK_W-1:0]   o_succ,
    output logic [   NUM_JOBS-1:0]                 o_hold_valid,
    output logic [   NUM_JOBS-1:0][   HPN_W-1:0]   o_hold_hpn,
    output logic                                   o_search_valid,
    output logic [      TRK_W-1:0]                 o_search_tag,
    output logic                                   o_search_agree,
    output logic [NUM_TENANTS-1:0]                 o_burst_active,
    output logic [NUM_TENANTS-1:0][   TRK_W-1:0]   o_burst_tag,
    output logic [NUM_TENANTS-1:0]                 o_free_rd,
    output logic [NUM_TENANTS-1:0][   TRK_W-1:0]   o_free_rd_tag,
    output logic [NUM_TENANTS-1:0]                 o_free_wr,
    output logic [NUM_TENANTS-1:0][   TRK_W-1:0]   o_free_wr_tag,
    output logic [NUM_TENANTS-1:0]                 o_chain_valid,
    output logic [NUM_TENANTS-1:0][   TRK_W-1:0]   o_chain_tag,
    output logic [NUM_TENANTS-1:0]                 o_wchain_valid,
    output logic [NUM_TENANTS-1:0][   TRK_W-1:0]   o_wchain_tag,
    output logic [NUM_TENANTS-1:0][           2:0] o_queue_count,
    output logic [            3:0][   HPN_W-1:0]   o_queue_hpn,

    // Internal state that the response invariants are written against
    output logic                                   o_alloc_valid,
    output logic [      TRK_W-1:0]                 o_alloc_idx,
    output logic [   TRACKERS-1:0][           7:0] o_trk_id,
    output logic [   TRACKERS-1:0][           7:0] o_trk_len,
    output logic [   TRACKERS-1:0]                 o_trk_err,
    output logic [   TRACKERS-1:0][           1:0] o_trk_resp,
    output logic [   TRACKERS-1:0]                 o_trk_searched,
    output logic [   TRACKERS-1:0]                 o_trk_wait_prev,
    output logic [   TRACKERS-1:0]                 o_trk_tail,
    output logic [   TRACKERS-1:0]                 o_trk_wdone,
    output logic                                   o_search_bypass,
    output logic [      TRK_W-1:0]                 o_search_bypass_tag,
    output logic [   TRACKERS-1:0]                 o_search_match,
    output logic [            3:0]                 o_queue_write,
    output logic [            3:0][           7:0] o_queue_id,
    output logic [            3:0][           1:0] o_queue_err,
    output logic [            3:0][           7:0] o_queue_len,
    output logic                                   o_burst_rvalid,
    output logic [            7:0]                 o_burst_id,
    output logic [            7:0]                 o_burst_len,
    output logic [            7:0]                 o_burst_beat,
    output logic                                   o_burst_err,
    output logic [            1:0]                 o_burst_resp,
    output logic                                   o_wq_head_valid,
    output logic [      TRK_W-1:0]                 o_wq_head_tag,
    output logic [            7:0]                 o_wq_head_len,
    output logic [            7:0]                 o_wq_beat,
    output logic [            2:0]                 o_wq_count,
    output logic [            1:0]                 o_wq_rd_ptr,
    output logic [            1:0]                 o_wq_wr_ptr,
    output logic [   TRACKERS-1:0][   TRK_W-1:0]   o_wq_entry,
    output logic                                   o_wq_stage_valid,
    output logic                                   o_wq_stage_last,
    output logic [      TRK_W-1:0]                 o_wq_stage_tag,
    output logic [            2:0]                 o_pq_count,
    output logic [            1:0]                 o_pq_rd_ptr,
    output logic [            1:0]                 o_pq_wr_ptr,
    output logic [   TRACKERS-1:0][   TRK_W-1:0]   o_pq_entry
);

  host_req_t disp;
  req_done_t hot_done;
  req_done_t job_done;
  park_req_t park;
  hold_req_t hold_req;

  assign o_disp_tag = disp.tag;
  assign o_disp_tenant = disp.tenant;
  assign o_disp_write = disp.write;
  assign o_disp_hpn = disp.hpn;
  assign o_disp_first_line = disp.first_line;
  assign o_disp_last_line = disp.last_line;

  assign hot_done = '{
          tag: i_hot_done_tag,
          resp: axi_resp_e'(i_hot_done_resp),
          replay: i_hot_done_replay,
          park: park_reason_e'(i_hot_done_park),
          park_line: i_hot_done_park_line
      };
  assign job_done = '{
          tag: i_job_done_tag,
          resp: axi_resp_e'(i_job_done_resp),
          replay: i_job_done_replay,
          park: PARK_NONE,
          park_line: '0
      };
  assign hold_req = '{job: i_hold_req_job, tenant: '0, hpn: i_hold_req_hpn};

  assign o_park_tag = park.tag;
  assign o_park_hpn = park.hpn;

  assign o_trk_valid = u_ingress.u_trackers.valid_r;

  assign o_trk_disp_pend = u_ingress.u_trackers.disp_pend_r;
  assign o_succ_valid = u_ingress.u_trackers.succ_valid_r;
  assign o_succ = u_ingress.u_trackers.succ_r;
  assign o_hold_valid = u_ingress.u_lock.hold_valid_r;
  assign o_hold_hpn = u_ingress.u_lock.hold_hpn_r;
  assign o_search_valid = u_ingress.u_trackers.s2_valid_r;
  assign o_search_tag = u_ingress.u_trackers.s2_idx_r;
  assign o_search_agree = (u_ingress.u_lock.s2_valid_r == u_ingress.u_trackers.s2_valid_r) &&
      (u_ingress.u_lock.s2_idx_r == u_ingress.u_trackers.s2_idx_r);

  for (genvar k = 0; k < TRACKERS; k++) begin : g_tracker
    assign o_trk_state[k] = u_ingress.u_trackers.state_r[k];
    assign o_trk_hpn[k] = u_ingress.u_trackers.info_r[k].hpn;
    assign o_trk_tenant[k] = u_ingress.u_trackers.info_r[k].tenant;
    assign o_trk_write[k] = u_ingress.u_trackers.info_r[k].write;
  end

  for (genvar port = 0; port < NUM_TENANTS; port++) begin : g_port
    assign o_burst_active[port] = u_ingress.g_port[port].u_rsp.active_r;
    assign o_burst_tag[port] = u_ingress.g_port[port].u_rsp.tag_r;
    assign o_free_rd[port] = u_ingress.g_port[port].u_rsp.free_rd_r;
    assign o_free_rd_tag[port] = u_ingress.g_port[port].u_rsp.free_rd_tag_r;
    assign o_free_wr[port] = u_ingress.g_port[port].u_rsp.free_wr_r;
    assign o_free_wr_tag[port] = u_ingress.g_port[port].u_rsp.free_wr_tag_r;
    assign o_chain_valid[port] = u_ingress.g_port[port].u_rsp.chain_valid_r;
    assign o_chain_tag[port] = u_ingress.g_port[port].u_rsp.chain_tag_r;
    assign o_wchain_valid[port] = u_ingress.g_port[port].u_rsp.wchain_valid_r;
    assign o_wchain_tag[port] = u_ingress.g_port[port].u_rsp.wchain_tag_r;
    assign o_queue_count[port] = u_ingress.u_front.g_port[port].count_r;
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    assign o_queue_hpn[slot] = u_ingress.u_front.g_port[0].entry_r[slot].hpn;
    assign o_queue_write[slot] = u_ingress.u_front.g_port[0].write_r[slot];
    assign o_queue_id[slot] = u_ingress.u_front.g_port[0].entry_r[slot].id;
    assign o_queue_err[slot] = u_ingress.u_front.g_port[0].entry_r[slot].err;
    assign o_queue_len[slot] = u_ingress.u_front.g_port[0].entry_r[slot].burst.len;
  end

  assign o_alloc_valid = u_ingress.u_trackers.i_alloc_valid;
  assign o_alloc_idx = u_ingress.u_trackers.i_alloc_idx;
  assign o_trk_searched = u_ingress.u_trackers.searched_r;
  assign o_trk_wait_prev = u_ingress.u_trackers.wait_prev_r;
  assign o_trk_tail = u_ingress.u_trackers.tail_r;
  assign o_trk_wdone = u_ingress.u_trackers.wdone_r;
  assign o_search_bypass = u_ingress.u_trackers.s2_bypass_r;
  assign o_search_bypass_tag = u_ingress.u_trackers.s2_bypass_idx_r;
  assign o_search_match = u_ingress.u_trackers.s2_match_r;

  for (genvar k = 0; k < TRACKERS; k++) begin : g_tracker_info
    assign o_trk_id[k] = u_ingress.u_trackers.info_r[k].id;
    assign o_trk_len[k] = u_ingress.u_trackers.info_r[k].burst.len;
    assign o_trk_err[k] = u_ingress.u_trackers.info_r[k].err;
    assign o_trk_resp[k] = u_ingress.u_trackers.resp_r[k];
  end

  // Read burst of port 0
  assign o_burst_rvalid = u_ingress.g_port[0].u_rsp.rvalid_r;
  assign o_burst_id = u_ingress.g_port[0].u_rsp.id_r;
  assign o_burst_len = u_ingress.g_port[0].u_rsp.len_r;
  assign o_burst_beat = u_ingress.g_port[0].u_rsp.beat_r;
  assign o_burst_err = u_ingress.g_port[0].u_rsp.err_r;
  assign o_burst_resp = u_ingress.g_port[0].u_rsp.resp_r;

  // W bursts of port 0 and the park queue, each queue read out oldest first
  assign o_wq_head_valid = u_ingress.g_port[0].u_wdata.head_valid;
  assign o_wq_head_tag = u_ingress.g_port[0].u_wdata.head_tag;
  assign o_wq_head_len = u_ingress.g_port[0].u_wdata.head_burst.len;
  assign o_wq_beat = u_ingress.g_port[0].u_wdata.beat_r;
  assign o_wq_count = 3'(u_ingress.g_port[0].u_wdata.u_burst_queue.count_r);
  assign o_wq_rd_ptr = 2'(u_ingress.g_port[0].u_wdata.u_burst_queue.rd_ptr_r);
  assign o_wq_wr_ptr = 2'(u_ingress.g_port[0].u_wdata.u_burst_queue.wr_ptr_r);
  assign o_wq_stage_valid = u_ingress.g_port[0].u_wdata.wr_valid_r;
  assign o_wq_stage_last = u_ingress.g_port[0].u_wdata.wr_last_r;
  assign o_wq_stage_tag = u_ingress.g_port[0].u_wdata.wr_tag_r;
  assign o_pq_count = 3'(u_ingress.u_trackers.u_park_queue.count_r);
  assign o_pq_rd_ptr = 2'(u_ingress.u_trackers.u_park_queue.rd_ptr_r);
  assign o_pq_wr_ptr = 2'(u_ingress.u_trackers.u_park_queue.wr_ptr_r);

  for (genvar i = 0; i < TRACKERS; i++) begin : g_queue_order
    logic [2:0] wq_at;
    logic [2:0] pq_at;
    assign wq_at = 3'(o_wq_rd_ptr) + 3'(i);
    assign pq_at = 3'(o_pq_rd_ptr) + 3'(i);
    assign o_wq_entry[i] = u_ingress.g_port[0].u_wdata.u_burst_queue.mem_r[
        (wq_at >= 3'(TRACKERS)) ? wq_at - 3'(TRACKERS) : wq_at];
    assign o_pq_entry[i] = u_ingress.u_trackers.u_park_queue.mem_r[
        (pq_at >= 3'(TRACKERS)) ? pq_at - 3'(TRACKERS) : pq_at];
  end

  // Data is not part of these proofs, so the buffer ports are idle
  imc_ingress #(
      .TRACKERS(TRACKERS),
      .RESERVED(RESERVED)
  ) u_ingress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_awvalid        (i_s_awvalid),
      .o_s_awready        (o_s_awready),
      .i_s_awid           (i_s_awid),
      .i_s_awaddr         (i_s_awaddr),
      .i_s_awlen          (i_s_awlen),
      .i_s_awsize         (i_s_awsize),
      .i_s_awburst        (i_s_awburst),
      .i_s_awlock         ('0),
      .i_s_wvalid         (i_s_wvalid),
      .o_s_wready         (o_s_wready),
      .i_s_wdata          ('0),
      .i_s_wstrb          ('1),
      .i_s_wlast          (i_s_wlast),
      .o_s_bvalid         (o_s_bvalid),
      .i_s_bready         (i_s_bready),
      .o_s_bid            (o_s_bid),
      .o_s_bresp          (o_s_bresp),
      .i_s_arvalid        (i_s_arvalid),
      .o_s_arready        (o_s_arready),
      .i_s_arid           (i_s_arid),
      .i_s_araddr         (i_s_araddr),
      .i_s_arlen          (i_s_arlen),
      .i_s_arsize         (i_s_arsize),
      .i_s_arburst        (i_s_arburst),
      .i_s_arlock         ('0),
      .o_s_rvalid         (o_s_rvalid),
      .i_s_rready         (i_s_rready),
      .o_s_rid            (o_s_rid),
      .o_s_rdata          (),
      .o_s_rresp          (o_s_rresp),
      .o_s_rlast          (o_s_rlast),
      .i_tenant_en        (i_tenant_en),
      .i_part_base        (i_part_base),
      .i_part_limit       (i_part_limit),
      .i_shared_trk_cap   (i_shared_trk_cap),
      .o_disp_valid       (o_disp_valid),
      .i_disp_ready       (i_disp_ready),
      .o_disp             (disp),
      .i_host_room        (i_host_room),
      .i_hot_done_valid   (i_hot_done_valid),
      .i_hot_done         (hot_done),
      .i_job_done_valid   (i_job_done_valid),
      .o_job_done_ready   (o_job_done_ready),
      .i_job_done         (job_done),
      .o_park_valid       (o_park_valid),
      .i_park_ready       (i_park_ready),
      .o_park             (park),
      .i_hold_req_valid   (i_hold_req_valid),
      .o_hold_req_ready   (o_hold_req_ready),
      .i_hold_req         (hold_req),
      .o_hold_granted     (o_hold_granted),
      .o_hold_waiting     (o_hold_waiting),
      .i_hold_release     (i_hold_release),
      .i_wbuf_rd_valid    ('0),
      .o_wbuf_rd_ready    (),
      .i_wbuf_rd_tenant   ('0),
      .i_wbuf_rd_idx      ('0),
      .o_wbuf_rsp_valid   (),
      .o_wbuf_rsp_data    (),
      .o_wbuf_rsp_mask    (),
      .i_rbuf_wr_valid    ('0),
      .o_rbuf_wr_ready    (),
      .i_rbuf_wr_tenant   ('0),
      .i_rbuf_wr_idx      ('0),
      .i_rbuf_wr_data     ('0),
      .o_mark_valid       (),
      .o_mark_hpn         (),
      .o_idle             (o_idle),
      .o_cnt_host_rd      (),
      .o_cnt_host_wr      (),
      .o_cnt_err_partition(),
      .o_cnt_err_disabled (),
      .o_cnt_err_burst    ()
  );

endmodule
