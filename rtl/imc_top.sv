// Top level of the compression controller. Host requests enter through imc_ingress, are
// translated in imc_xlat and served by imc_hot; layout changes run as jobs in imc_migrate with
// chunks from imc_alloc. Every DRAM access goes through imc_memport, and imc_regs holds the
// configuration, commands and counters.
module imc_top
  import imc_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  // AXI4 slave ports, one per tenant
  input  logic [NUM_TENANTS-1:0]                  i_s_awvalid,
  output logic [NUM_TENANTS-1:0]                  o_s_awready,
  input  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0]   i_s_awid,
  input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_awaddr,
  input  logic [NUM_TENANTS-1:0][7:0]             i_s_awlen,
  input  logic [NUM_TENANTS-1:0][2:0]             i_s_awsize,
  input  logic [NUM_TENANTS-1:0][1:0]             i_s_awburst,
  input  logic [NUM_TENANTS-1:0]                  i_s_awlock,
  input  logic [NUM_TENANTS-1:0]                  i_s_wvalid,
  output logic [NUM_TENANTS-1:0]                  o_s_wready,
  input  logic [NUM_TENANTS-1:0][DATA_W-1:0]      i_s_wdata,
  input  logic [NUM_TENANTS-1:0][STRB_W-1:0]      i_s_wstrb,
  input  logic [NUM_TENANTS-1:0]                  i_s_wlast,
  output logic [NUM_TENANTS-1:0]                  o_s_bvalid,
  input  logic [NUM_TENANTS-1:0]                  i_s_bready,
  output logic [NUM_TENANTS-1:0][HOST_ID_W-1:0]   o_s_bid,
  output logic [NUM_TENANTS-1:0][1:0]             o_s_bresp,
  input  logic [NUM_TENANTS-1:0]                  i_s_arvalid,
  output logic [NUM_TENANTS-1:0]                  o_s_arready,
  input  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0]   i_s_arid,
  input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_araddr,
  input  logic [NUM_TENANTS-1:0][7:0]             i_s_arlen,
  input  logic [NUM_TENANTS-1:0][2:0]             i_s_arsize,
  input  logic [NUM_TENANTS-1:0][1:0]             i_s_arburst,
  input  logic [NUM_TENANTS-1:0]                  i_s_arlock,
  output logic [NUM_TENANTS-1:0]                  o_s_rvalid,
  input  logic [NUM_TENANTS-1:0]                  i_s_rready,
  output logic [NUM_TENANTS-1:0][HOST_ID_W-1:0]   o_s_rid,
  output logic [NUM_TENANTS-1:0][DATA_W-1:0]      o_s_rdata,
  output logic [NUM_TENANTS-1:0][1:0]             o_s_rresp,
  output logic [NUM_TENANTS-1:0]                  o_s_rlast,

  // AXI4 master
  output logic                   o_m_awvalid,
  input  logic                   i_m_awready,
  output logic [MEM_ID_W-1:0]    o_m_awid,
  output logic [DRAM_ADDR_W-1:0] o_m_awaddr,
  output logic [7:0]             o_m_awlen,
  output logic [2:0]             o_m_awsize,
  output logic [1:0]             o_m_awburst,
  output logic [MEM_USER_W-1:0]  o_m_awuser,
  output logic                   o_m_wvalid,
  input  logic                   i_m_wready,
  output logic [DATA_W-1:0]      o_m_wdata,
  output logic [STRB_W-1:0]      o_m_wstrb,
  output logic                   o_m_wlast,
  input  logic                   i_m_bvalid,
  output logic                   o_m_bready,
  input  logic [MEM_ID_W-1:0]    i_m_bid,
  input  logic [1:0]             i_m_bresp,
  output logic                   o_m_arvalid,
  input  logic                   i_m_arready,
  output logic [MEM_ID_W-1:0]    o_m_arid,
  output logic [DRAM_ADDR_W-1:0] o_m_araddr,
  output logic [7:0]             o_m_arlen,
  output logic [2:0]             o_m_arsize,
  output logic [1:0]             o_m_arburst,
  output logic [MEM_USER_W-1:0]  o_m_aruser,
  input  logic                   i_m_rvalid,
  output logic                   o_m_rready,
  input  logic [MEM_ID_W-1:0]    i_m_rid,
  input  logic [DATA_W-1:0]      i_m_rdata,
  input  logic [1:0]             i_m_rresp,
  input  logic                   i_m_rlast,

  // APB
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  output logic                  o_irq
);

  // Configuration
  logic [NUM_TENANTS-1:0]                 tenant_en;
  logic [NUM_TENANTS-1:0][HPN_W-1:0]      part_base;
  logic [NUM_TENANTS-1:0][HPN_W-1:0]      part_limit;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0]   weight;
  logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] way_mask;
  logic [NUM_TENANTS-1:0][5:0]            shared_trk_cap;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0]    quota;
  logic [DRAM_ADDR_W-1:12]                map_base;
  logic [DRAM_ADDR_W-1:12]                rec_base;
  logic [DRAM_ADDR_W-1:12]                ctrl_base;
  logic [DRAM_ADDR_W-1:12]                data_base;
  logic [DRAM_ADDR_W:12]                  data_limit;
  logic [BG_SHARE_W-1:0]                  bg_share;

  // Commands
  logic xlat_init_start;
  logic xlat_init_done;
  logic alloc_init_start;
  logic alloc_init_done;
  logic alloc_restore_start;
  logic alloc_restore_done;
  logic alloc_restore_err;
  logic xlat_flush_start;
  logic xlat_flush_done;
  logic alloc_flush_start;
  logic alloc_flush_done;
  logic job_pause;

  // Epochs and the scanner
  logic [31:0] epoch_cycles;
  logic epoch_cmd;
  logic bits_unknown;
  logic epoch_started;
  logic epoch_skipped;
  logic scan_busy;
  logic [NUM_TENANTS-1:0][15:0] demote_tokens;
  logic [NUM_TENANTS-1:0][15:0] tokens_left;

  // Page release
  logic                release_cmd;
  logic                release_refuse;
  logic [TENANT_W-1:0] release_tenant;
  logic [HPN_W-1:0]    release_first;
  logic [HPN_W-1:0]    release_limit;
  logic                release_busy;
  logic                release_done;
  logic                release_err;
  logic [HPN_W-1:0]    release_next;
  logic                release_irq;
  logic [NUM_TENANTS-1:0] cnt_released;

  // Status
  logic                                  ingress_idle;
  logic                                  xlat_idle;
  logic                                  hot_idle;
  logic                                  memport_idle;
  logic                                  migrate_idle;
  logic                                  alloc_idle;
  logic                                  xlat_meta_err;
  logic                                  alloc_meta_err;
  logic                                  alloc_fenced;
  logic                                  alloc_image_flag;
  logic                                  mig_err;
  logic [DRAM_ADDR_W:0]                  free_bytes;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0]   usage;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0]   chunk_bytes;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0]   usage_wmark;
  logic [DRAM_ADDR_W:0]                  free_wmark;
  logic                                  low_space;
  logic [NUM_TENANTS-1:0]                usage_over;

  // Dispatch and lookups
  logic           disp_valid;
  logic           disp_ready;
  host_req_t      disp;
  logic           hot_req_valid;
  logic           hot_req_ready;
  hot_req_t       hot_req;
  logic           hot_done_valid;
  req_done_t      hot_done;
  logic           hot_upd_valid;
  logic           hot_upd_ready;
  entry_upd_t     hot_upd;
  logic           hot_upd_rsp_valid;
  entry_upd_rsp_t hot_upd_rsp;
  logic [NUM_TENANTS-1:0] host_room;
  logic [NUM_TENANTS-1:0] hot_room;

  // Jobs
  logic                job_done_valid;
  logic                job_done_ready;
  req_done_t           job_done;
  logic                park_valid;
  logic                park_ready;
  park_req_t           park;
  logic                hold_req_valid;
  logic                hold_req_ready;
  hold_req_t           hold_req;
  logic [NUM_JOBS-1:0] hold_granted;
  logic [NUM_JOBS-1:0] hold_waiting;
  logic [NUM_JOBS-1:0] hold_release;
  logic                mark_valid;
  logic [HPN_W-1:0]    mark_hpn;
  logic                job_lookup_valid;
  logic                job_lookup_ready;
  job_lookup_t         job_lookup;
  logic                job_entry_valid;
  job_entry_t          job_entry;
  logic                job_upd_valid;
  logic                job_upd_ready;
  entry_upd_t          job_upd;
  logic                job_upd_rsp_valid;
  entry_upd_rsp_t      job_upd_rsp;

  // Data buffers, port 0 for imc_hot and port 1 for imc_migrate
  logic [1:0]               wbuf_rd_valid;
  logic [1:0]               wbuf_rd_ready;
  logic [1:0][TENANT_W-1:0] wbuf_rd_tenant;
  logic [1:0][BUF_W-1:0]    wbuf_rd_idx;
  logic [1:0]               wbuf_rsp_valid;
  logic [1:0][DATA_W-1:0]   wbuf_rsp_data;
  logic [1:0][STRB_W-1:0]   wbuf_rsp_mask;
  logic [1:0]               rbuf_wr_valid;
  logic [1:0]               rbuf_wr_ready;
  logic [1:0][TENANT_W-1:0] rbuf_wr_tenant;
  logic [1:0][BUF_W-1:0]    rbuf_wr_idx;
  logic [1:0][DATA_W-1:0]   rbuf_wr_data;

  // Allocator
  logic             alloc_valid;
  logic             alloc_ready;
  alloc_req_t       alloc_req;
  logic             alloc_rsp_valid;
  alloc_rsp_t       alloc_rsp;
  logic             free_valid;
  logic             free_ready;
  free_req_t        free_req;
  logic             resv_valid;
  logic             resv_ready;
  resv_req_t        resv_req;
  logic             resv_rsp_valid;
  logic             resv_rsp_ok;
  logic [JOB_W-1:0] resv_rsp_job;
  logic             resv_end_valid;
  logic [JOB_W-1:0] resv_end_job;

  // Memory port request paths, and the write data streams indexed by mem_src_e
  logic       [NUM_MEM_RD_SRC-1:0] mem_rd_valid;
  logic       [NUM_MEM_RD_SRC-1:0] mem_rd_ready;
  mem_req_t   [NUM_MEM_RD_SRC-1:0] mem_rd;
  logic       [NUM_MEM_RD_SRC-1:0] mem_rdata_valid;
  mem_rdata_t                      mem_rdata;
  logic                            xlat_rdata_valid;
  logic                            hot_rdata_valid;
  logic       [NUM_MEM_WR_SRC-1:0] mem_wr_valid;
  logic       [NUM_MEM_WR_SRC-1:0] mem_wr_ready;
  mem_req_t   [NUM_MEM_WR_SRC-1:0] mem_wr;
  logic       [   NUM_MEM_SRC-1:0] mem_wdata_valid;
  logic       [   NUM_MEM_SRC-1:0] mem_wdata_ready;
  mem_wdata_t [   NUM_MEM_SRC-1:0] mem_wdata;
  logic       [NUM_MEM_WR_SRC-1:0] mem_b_valid;
  mem_bresp_t                      mem_b;
  logic                            hot_b_valid;

  // Counter events
  logic [NUM_TENANTS-1:0] cnt_host_rd;
  logic [NUM_TENANTS-1:0] cnt_host_wr;
  logic [NUM_TENANTS-1:0] cnt_err_partition;
  logic [NUM_TENANTS-1:0] cnt_err_disabled;
  logic [NUM_TENANTS-1:0] cnt_err_burst;
  logic [NUM_TENANTS-1:0] cnt_hit;
  logic [NUM_TENANTS-1:0] cnt_miss;
  logic [NUM_TENANTS-1:0] cnt_hot_line_rd;
  logic [NUM_TENANTS-1:0] cnt_zero_line_rd;
  logic [NUM_TENANTS-1:0] cnt_hot_err_memory;
  logic [NUM_TENANTS-1:0] cnt_rd_beats;
  logic [NUM_TENANTS-1:0] cnt_wr_beats;
  // Demotions queued from outside the engine, used by its own testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        demote_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TENANTS-1:0][1:0] cnt_promotions;
  logic [NUM_TENANTS-1:0][1:0] cnt_promo_skipped;
  logic [NUM_TENANTS-1:0][1:0] cnt_demotions;
  logic [NUM_TENANTS-1:0][1:0] cnt_demo_abandoned;
  logic [NUM_TENANTS-1:0][1:0] cnt_relayouts;
  logic [NUM_TENANTS-1:0][1:0] cnt_job_errors;
  logic [NUM_TENANTS-1:0] cnt_cold_line_rd;
  logic [NUM_TENANTS-1:0] cnt_job_err_memory;
  logic [NUM_TENANTS-1:0] cnt_job_err_space;
  logic [NUM_TENANTS-1:0] cnt_quota_refusal;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] cnt_inc;
  logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] cnt_inc_second;

  // Host ingress
  imc_ingress u_ingress (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_s_awvalid        (i_s_awvalid),
    .o_s_awready        (o_s_awready),
    .i_s_awid           (i_s_awid),
    .i_s_awaddr         (i_s_awaddr),
    .i_s_awlen          (i_s_awlen),
    .i_s_awsize         (i_s_awsize),
    .i_s_awburst        (i_s_awburst),
    .i_s_awlock         (i_s_awlock),
    .i_s_wvalid         (i_s_wvalid),
    .o_s_wready         (o_s_wready),
    .i_s_wdata          (i_s_wdata),
    .i_s_wstrb          (i_s_wstrb),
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
    .i_s_arlock         (i_s_arlock),
    .o_s_rvalid         (o_s_rvalid),
    .i_s_rready         (i_s_rready),
    .o_s_rid            (o_s_rid),
    .o_s_rdata          (o_s_rdata),
    .o_s_rresp          (o_s_rresp),
    .o_s_rlast          (o_s_rlast),
    .i_tenant_en        (tenant_en),
    .i_part_base        (part_base),
    .i_part_limit       (part_limit),
    .i_shared_trk_cap   (shared_trk_cap),
    .o_disp_valid       (disp_valid),
    .i_disp_ready       (disp_ready),
    .o_disp             (disp),
    .i_host_room        (host_room),
    .i_hot_done_valid   (hot_done_valid),
    .i_hot_done         (hot_done),
    .i_job_done_valid   (job_done_valid),
    .o_job_done_ready   (job_done_ready),
    .i_job_done         (job_done),
    .o_park_valid       (park_valid),
    .i_park_ready       (park_ready),
    .o_park             (park),
    .i_hold_req_valid   (hold_req_valid),
    .o_hold_req_ready   (hold_req_ready),
    .i_hold_req         (hold_req),
    .o_hold_granted     (hold_granted),
    .o_hold_waiting     (hold_waiting),
    .i_hold_release     (hold_release),
    .i_wbuf_rd_valid    (wbuf_rd_valid),
    .o_wbuf_rd_ready    (wbuf_rd_ready),
    .i_wbuf_rd_tenant   (wbuf_rd_tenant),
    .i_wbuf_rd_idx      (wbuf_rd_idx),
    .o_wbuf_rsp_valid   (wbuf_rsp_valid),
    .o_wbuf_rsp_data    (wbuf_rsp_data),
    .o_wbuf_rsp_mask    (wbuf_rsp_mask),
    .i_rbuf_wr_valid    (rbuf_wr_valid),
    .o_rbuf_wr_ready    (rbuf_wr_ready),
    .i_rbuf_wr_tenant   (rbuf_wr_tenant),
    .i_rbuf_wr_idx      (rbuf_wr_idx),
    .i_rbuf_wr_data     (rbuf_wr_data),
    .o_mark_valid       (mark_valid),
    .o_mark_hpn         (mark_hpn),
    .o_idle             (ingress_idle),
    .o_cnt_host_rd      (cnt_host_rd),
    .o_cnt_host_wr      (cnt_host_wr),
    .o_cnt_err_partition(cnt_err_partition),
    .o_cnt_err_disabled (cnt_err_disabled),
    .o_cnt_err_burst    (cnt_err_burst)
  );

  // Translation
  assign xlat_rdata_valid = mem_rdata_valid[MEM_RD_SRC_W'(SRC_XLAT)] ||
      mem_rdata_valid[SRC_FILL+:NUM_TENANTS] != '0;
  assign hot_rdata_valid = mem_rdata_valid[SRC_HOT_RD+:NUM_TENANTS] != '0;
  assign hot_b_valid = mem_b_valid[SRC_HOT_WR+:NUM_TENANTS] != '0;

  imc_xlat u_xlat (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_host_valid       (disp_valid),
    .o_host_ready       (disp_ready),
    .i_host             (disp),
    .o_host_room        (host_room),
    .o_hot_valid        (hot_req_valid),
    .i_hot_ready        (hot_req_ready),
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
    .o_mem_rd_valid     ({mem_rd_valid[MEM_RD_SRC_W'(SRC_XLAT)], mem_rd_valid[SRC_FILL+:NUM_TENANTS]}),
    .i_mem_rd_ready     ({mem_rd_ready[MEM_RD_SRC_W'(SRC_XLAT)], mem_rd_ready[SRC_FILL+:NUM_TENANTS]}),
    .o_mem_rd           ({mem_rd[MEM_RD_SRC_W'(SRC_XLAT)], mem_rd[SRC_FILL+:NUM_TENANTS]}),
    .i_mem_rdata_valid  (xlat_rdata_valid),
    .i_mem_rdata        (mem_rdata),
    .o_mem_wr_valid     (mem_wr_valid[MEM_WR_SRC_W'(SRC_XLAT)]),
    .i_mem_wr_ready     (mem_wr_ready[MEM_WR_SRC_W'(SRC_XLAT)]),
    .o_mem_wr           (mem_wr[MEM_WR_SRC_W'(SRC_XLAT)]),
    .o_mem_wdata_valid  (mem_wdata_valid[SRC_XLAT]),
    .i_mem_wdata_ready  (mem_wdata_ready[SRC_XLAT]),
    .o_mem_wdata        (mem_wdata[SRC_XLAT]),
    .i_mem_b_valid      (mem_b_valid[MEM_WR_SRC_W'(SRC_XLAT)]),
    .i_mem_b            (mem_b),
    .i_way_mask         (way_mask),
    .i_map_base         (map_base),
    .i_part_base        (part_base),
    .i_part_limit       (part_limit),
    .i_init_start       (xlat_init_start),
    .o_init_done        (xlat_init_done),
    .i_flush_start      (xlat_flush_start),
    .o_flush_done       (xlat_flush_done),
    .o_idle             (xlat_idle),
    .o_meta_err         (xlat_meta_err),
    .o_cnt_hit          (cnt_hit),
    .o_cnt_miss         (cnt_miss)
  );

  // Hot pages
  imc_hot u_hot (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_req_valid       (hot_req_valid),
    .o_req_ready       (hot_req_ready),
    .i_req             (hot_req),
    .o_req_room        (hot_room),
    .o_done_valid      (hot_done_valid),
    .o_done            (hot_done),
    .o_upd_valid       (hot_upd_valid),
    .i_upd_ready       (hot_upd_ready),
    .o_upd             (hot_upd),
    .i_upd_rsp_valid   (hot_upd_rsp_valid),
    .i_upd_rsp         (hot_upd_rsp),
    .o_wbuf_rd_valid   (wbuf_rd_valid[0]),
    .i_wbuf_rd_ready   (wbuf_rd_ready[0]),
    .o_wbuf_rd_tenant  (wbuf_rd_tenant[0]),
    .o_wbuf_rd_idx     (wbuf_rd_idx[0]),
    .i_wbuf_rsp_valid  (wbuf_rsp_valid[0]),
    .i_wbuf_rsp_data   (wbuf_rsp_data[0]),
    .i_wbuf_rsp_mask   (wbuf_rsp_mask[0]),
    .o_rbuf_wr_valid   (rbuf_wr_valid[0]),
    .o_rbuf_wr_tenant  (rbuf_wr_tenant[0]),
    .o_rbuf_wr_idx     (rbuf_wr_idx[0]),
    .o_rbuf_wr_data    (rbuf_wr_data[0]),
    .o_mem_rd_valid    (mem_rd_valid[SRC_HOT_RD+:NUM_TENANTS]),
    .i_mem_rd_ready    (mem_rd_ready[SRC_HOT_RD+:NUM_TENANTS]),
    .o_mem_rd          (mem_rd[SRC_HOT_RD+:NUM_TENANTS]),
    .i_mem_rdata_valid (hot_rdata_valid),
    .i_mem_rdata       (mem_rdata),
    .o_mem_wr_valid    (mem_wr_valid[SRC_HOT_WR+:NUM_TENANTS]),
    .i_mem_wr_ready    (mem_wr_ready[SRC_HOT_WR+:NUM_TENANTS]),
    .o_mem_wr          (mem_wr[SRC_HOT_WR+:NUM_TENANTS]),
    .o_mem_wdata_valid (mem_wdata_valid[SRC_HOT]),
    .i_mem_wdata_ready (mem_wdata_ready[SRC_HOT]),
    .o_mem_wdata       (mem_wdata[SRC_HOT]),
    .i_mem_b_valid     (hot_b_valid),
    .i_mem_b           (mem_b),
    .o_idle            (hot_idle),
    .o_cnt_hot_line_rd (cnt_hot_line_rd),
    .o_cnt_zero_line_rd(cnt_zero_line_rd),
    .o_cnt_err_memory  (cnt_hot_err_memory)
  );

  // Migration engine
  imc_migrate u_migrate (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_park_valid     (park_valid),
    .o_park_ready     (park_ready),
    .i_park           (park),
    .i_demote_valid   (1'b0),
    .o_demote_ready   (demote_ready),
    .i_demote         ('0),
    .o_done_valid     (job_done_valid),
    .i_done_ready     (job_done_ready),
    .o_done           (job_done),
    .o_hold_req_valid (hold_req_valid),
    .i_hold_req_ready (hold_req_ready),
    .o_hold_req       (hold_req),
    .i_hold_granted   (hold_granted),
    .i_hold_waiting   (hold_waiting),
    .o_hold_release   (hold_release),
    .o_wbuf_rd_valid  (wbuf_rd_valid[1]),
    .i_wbuf_rd_ready  (wbuf_rd_ready[1]),
    .o_wbuf_rd_tenant (wbuf_rd_tenant[1]),
    .o_wbuf_rd_idx    (wbuf_rd_idx[1]),
    .i_wbuf_rsp_valid (wbuf_rsp_valid[1]),
    .i_wbuf_rsp_data  (wbuf_rsp_data[1]),
    .i_wbuf_rsp_mask  (wbuf_rsp_mask[1]),
    .o_rbuf_wr_valid  (rbuf_wr_valid[1]),
    .i_rbuf_wr_ready  (rbuf_wr_ready[1]),
    .o_rbuf_wr_tenant (rbuf_wr_tenant[1]),
    .o_rbuf_wr_idx    (rbuf_wr_idx[1]),
    .o_rbuf_wr_data   (rbuf_wr_data[1]),
    .i_mark_valid     (mark_valid),
    .i_mark_hpn       (mark_hpn),
    .i_epoch_cycles   (epoch_cycles),
    .i_epoch_cmd      (epoch_cmd),
    .i_bits_unknown   (bits_unknown),
    .i_bits_restore   (alloc_restore_start),
    .i_tenant_en      (tenant_en),
    .i_part_base      (part_base),
    .i_part_limit     (part_limit),
    .i_demote_tokens  (demote_tokens),
    .o_tokens_left    (tokens_left),
    .o_epoch_started  (epoch_started),
    .o_epoch_skipped  (epoch_skipped),
    .o_scan_busy      (scan_busy),
    .i_release_cmd    (release_cmd),
    .i_release_refuse (release_refuse),
    .i_release_tenant (release_tenant),
    .i_release_first  (release_first),
    .i_release_limit  (release_limit),
    .o_release_busy   (release_busy),
    .o_release_done   (release_done),
    .o_release_err    (release_err),
    .o_release_next   (release_next),
    .o_release_irq    (release_irq),
    .o_cnt_released   (cnt_released),
    .o_lookup_valid   (job_lookup_valid),
    .i_lookup_ready   (job_lookup_ready),
    .o_lookup         (job_lookup),
    .i_entry_valid    (job_entry_valid),
    .i_entry          (job_entry),
    .o_upd_valid      (job_upd_valid),
    .i_upd_ready      (job_upd_ready),
    .o_upd            (job_upd),
    .i_upd_rsp_valid  (job_upd_rsp_valid),
    .i_upd_rsp        (job_upd_rsp),
    .o_alloc_valid    (alloc_valid),
    .i_alloc_ready    (alloc_ready),
    .o_alloc          (alloc_req),
    .i_alloc_rsp_valid(alloc_rsp_valid),
    .i_alloc_rsp      (alloc_rsp),
    .i_image_flag     (alloc_image_flag),
    .o_free_valid     (free_valid),
    .i_free_ready     (free_ready),
    .o_free           (free_req),
    .o_resv_valid     (resv_valid),
    .i_resv_ready     (resv_ready),
    .o_resv           (resv_req),
    .i_resv_rsp_valid (resv_rsp_valid),
    .i_resv_rsp_ok    (resv_rsp_ok),
    .i_resv_rsp_job   (resv_rsp_job),
    .o_resv_end_valid (resv_end_valid),
    .o_resv_end_job   (resv_end_job),
    .o_mem_rd_valid   (mem_rd_valid[MEM_RD_SRC_W'(SRC_MIGR)]),
    .i_mem_rd_ready   (mem_rd_ready[MEM_RD_SRC_W'(SRC_MIGR)]),
    .o_mem_rd         (mem_rd[MEM_RD_SRC_W'(SRC_MIGR)]),
    .i_mem_rdata_valid(mem_rdata_valid[MEM_RD_SRC_W'(SRC_MIGR)]),
    .i_mem_rdata      (mem_rdata),
    .o_mem_wr_valid   (mem_wr_valid[MEM_WR_SRC_W'(SRC_MIGR)]),
    .i_mem_wr_ready   (mem_wr_ready[MEM_WR_SRC_W'(SRC_MIGR)]),
    .o_mem_wr         (mem_wr[MEM_WR_SRC_W'(SRC_MIGR)]),
    .o_mem_wdata_valid(mem_wdata_valid[SRC_MIGR]),
    .i_mem_wdata_ready(mem_wdata_ready[SRC_MIGR]),
    .o_mem_wdata      (mem_wdata[SRC_MIGR]),
    .i_mem_b_valid    (mem_b_valid[MEM_WR_SRC_W'(SRC_MIGR)]),
    .i_mem_b          (mem_b),
    .i_pause          (job_pause),
    .o_idle           (migrate_idle),
    .o_mig_err        (mig_err),
    .o_cnt_promotions    (cnt_promotions),
    .o_cnt_promo_skipped (cnt_promo_skipped),
    .o_cnt_demotions     (cnt_demotions),
    .o_cnt_demo_abandoned(cnt_demo_abandoned),
    .o_cnt_relayouts     (cnt_relayouts),
    .o_cnt_job_errors    (cnt_job_errors),
    .o_cnt_cold_line_rd  (cnt_cold_line_rd),
    .o_cnt_err_memory    (cnt_job_err_memory),
    .o_cnt_err_space     (cnt_job_err_space)
  );

  // Allocator
  imc_alloc u_alloc (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_alloc_valid      (alloc_valid),
    .o_alloc_ready      (alloc_ready),
    .i_alloc            (alloc_req),
    .o_alloc_rsp_valid  (alloc_rsp_valid),
    .o_alloc_rsp        (alloc_rsp),
    .i_free_valid       (free_valid),
    .o_free_ready       (free_ready),
    .i_free             (free_req),
    .i_resv_valid       (resv_valid),
    .o_resv_ready       (resv_ready),
    .i_resv             (resv_req),
    .o_resv_rsp_valid   (resv_rsp_valid),
    .o_resv_rsp_ok      (resv_rsp_ok),
    .o_resv_rsp_job     (resv_rsp_job),
    .i_resv_end_valid   (resv_end_valid),
    .i_resv_end_job     (resv_end_job),
    .o_mem_rd_valid     (mem_rd_valid[MEM_RD_SRC_W'(SRC_ALLOC)]),
    .i_mem_rd_ready     (mem_rd_ready[MEM_RD_SRC_W'(SRC_ALLOC)]),
    .o_mem_rd           (mem_rd[MEM_RD_SRC_W'(SRC_ALLOC)]),
    .i_mem_rdata_valid  (mem_rdata_valid[MEM_RD_SRC_W'(SRC_ALLOC)]),
    .i_mem_rdata        (mem_rdata),
    .o_mem_wr_valid     (mem_wr_valid[MEM_WR_SRC_W'(SRC_ALLOC)]),
    .i_mem_wr_ready     (mem_wr_ready[MEM_WR_SRC_W'(SRC_ALLOC)]),
    .o_mem_wr           (mem_wr[MEM_WR_SRC_W'(SRC_ALLOC)]),
    .o_mem_wdata_valid  (mem_wdata_valid[SRC_ALLOC]),
    .i_mem_wdata_ready  (mem_wdata_ready[SRC_ALLOC]),
    .o_mem_wdata        (mem_wdata[SRC_ALLOC]),
    .i_mem_b_valid      (mem_b_valid[MEM_WR_SRC_W'(SRC_ALLOC)]),
    .i_mem_b            (mem_b),
    .i_rec_base         (rec_base),
    .i_ctrl_base        (ctrl_base),
    .i_data_base        (data_base),
    .i_data_limit       (data_limit),
    .i_quota            (quota),
    .i_free_wmark       (free_wmark),
    .i_usage_wmark      (usage_wmark),
    .i_init_start       (alloc_init_start),
    .o_init_done        (alloc_init_done),
    .i_restore_start    (alloc_restore_start),
    .o_restore_done     (alloc_restore_done),
    .o_restore_err      (alloc_restore_err),
    .i_flush_start      (alloc_flush_start),
    .o_flush_done       (alloc_flush_done),
    .o_idle             (alloc_idle),
    .o_meta_err         (alloc_meta_err),
    .o_fenced           (alloc_fenced),
    .o_image_flag       (alloc_image_flag),
    .o_free_bytes       (free_bytes),
    .o_usage            (usage),
    .o_chunk_bytes      (chunk_bytes),
    .o_cnt_quota_refusal(cnt_quota_refusal),
    .o_low_space        (low_space),
    .o_usage_over       (usage_over)
  );

  // Memory port
  imc_memport u_memport (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_valid    (mem_rd_valid),
    .o_rd_ready    (mem_rd_ready),
    .i_rd          (mem_rd),
    .o_rdata_valid (mem_rdata_valid),
    .o_rdata       (mem_rdata),
    .i_wr_valid    (mem_wr_valid),
    .o_wr_ready    (mem_wr_ready),
    .i_wr          (mem_wr),
    .i_wdata_valid (mem_wdata_valid),
    .o_wdata_ready (mem_wdata_ready),
    .i_wdata       (mem_wdata),
    .o_b_valid     (mem_b_valid),
    .o_b           (mem_b),
    .o_m_awvalid   (o_m_awvalid),
    .i_m_awready   (i_m_awready),
    .o_m_awid      (o_m_awid),
    .o_m_awaddr    (o_m_awaddr),
    .o_m_awlen     (o_m_awlen),
    .o_m_awsize    (o_m_awsize),
    .o_m_awburst   (o_m_awburst),
    .o_m_awuser    (o_m_awuser),
    .o_m_wvalid    (o_m_wvalid),
    .i_m_wready    (i_m_wready),
    .o_m_wdata     (o_m_wdata),
    .o_m_wstrb     (o_m_wstrb),
    .o_m_wlast     (o_m_wlast),
    .i_m_bvalid    (i_m_bvalid),
    .o_m_bready    (o_m_bready),
    .i_m_bid       (i_m_bid),
    .i_m_bresp     (i_m_bresp),
    .o_m_arvalid   (o_m_arvalid),
    .i_m_arready   (i_m_arready),
    .o_m_arid      (o_m_arid),
    .o_m_araddr    (o_m_araddr),
    .o_m_arlen     (o_m_arlen),
    .o_m_arsize    (o_m_arsize),
    .o_m_arburst   (o_m_arburst),
    .o_m_aruser    (o_m_aruser),
    .i_m_rvalid    (i_m_rvalid),
    .o_m_rready    (o_m_rready),
    .i_m_rid       (i_m_rid),
    .i_m_rdata     (i_m_rdata),
    .i_m_rresp     (i_m_rresp),
    .i_m_rlast     (i_m_rlast),
    .i_weight      (weight),
    .i_bg_share    (bg_share),
    .o_idle        (memport_idle),
    .o_cnt_rd_beats(cnt_rd_beats),
    .o_cnt_wr_beats(cnt_wr_beats)
  );

  // Counter events by tenant
  always_comb begin
    cnt_inc = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cnt_inc[tenant][CNT_HOST_RD]        = cnt_host_rd[tenant];
      cnt_inc[tenant][CNT_HOST_WR]        = cnt_host_wr[tenant];
      cnt_inc[tenant][CNT_MEM_RD_BEATS]   = cnt_rd_beats[tenant];
      cnt_inc[tenant][CNT_MEM_WR_BEATS]   = cnt_wr_beats[tenant];
      cnt_inc[tenant][CNT_XLAT_HIT]       = cnt_hit[tenant];
      cnt_inc[tenant][CNT_XLAT_MISS]      = cnt_miss[tenant];
      cnt_inc[tenant][CNT_HOT_LINE_RD]    = cnt_hot_line_rd[tenant];
      cnt_inc[tenant][CNT_ZERO_LINE_RD]   = cnt_zero_line_rd[tenant];
      cnt_inc[tenant][CNT_COLD_LINE_RD]   = cnt_cold_line_rd[tenant];
      cnt_inc[tenant][CNT_PROMOTIONS]     = |cnt_promotions[tenant];
      cnt_inc[tenant][CNT_PROMO_SKIPPED]  = |cnt_promo_skipped[tenant];
      cnt_inc[tenant][CNT_DEMOTIONS]      = |cnt_demotions[tenant];
      cnt_inc[tenant][CNT_DEMO_ABANDONED] = |cnt_demo_abandoned[tenant];
      cnt_inc[tenant][CNT_RELAYOUTS]      = |cnt_relayouts[tenant];
      cnt_inc[tenant][CNT_JOB_ERRORS]     = |cnt_job_errors[tenant];
      cnt_inc[tenant][CNT_ERR_PARTITION]  = cnt_err_partition[tenant];
      cnt_inc[tenant][CNT_ERR_DISABLED]   = cnt_err_disabled[tenant];
      cnt_inc[tenant][CNT_ERR_BURST]      = cnt_err_burst[tenant];
      cnt_inc[tenant][CNT_ERR_MEMORY]     = cnt_hot_err_memory[tenant];
      cnt_inc[tenant][CNT_ERR_SPACE]      = cnt_job_err_space[tenant];
      cnt_inc[tenant][CNT_QUOTA_REFUSALS] = cnt_quota_refusal[tenant];
      cnt_inc[tenant][CNT_RELEASED_PAGES] = cnt_released[tenant];
    end
  end

  // Second sources of counters that two units report into
  always_comb begin
    cnt_inc_second = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cnt_inc_second[tenant][CNT_ERR_MEMORY]     = cnt_job_err_memory[tenant];
      cnt_inc_second[tenant][CNT_PROMOTIONS]     = cnt_promotions[tenant][1];
      cnt_inc_second[tenant][CNT_PROMO_SKIPPED]  = cnt_promo_skipped[tenant][1];
      cnt_inc_second[tenant][CNT_DEMOTIONS]      = cnt_demotions[tenant][1];
      cnt_inc_second[tenant][CNT_DEMO_ABANDONED] = cnt_demo_abandoned[tenant][1];
      cnt_inc_second[tenant][CNT_RELAYOUTS]      = cnt_relayouts[tenant][1];
      cnt_inc_second[tenant][CNT_JOB_ERRORS]     = cnt_job_errors[tenant][1];
    end
  end

  // Registers
  imc_regs u_regs (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_psel               (i_psel),
    .i_penable            (i_penable),
    .i_pwrite             (i_pwrite),
    .i_paddr              (i_paddr),
    .i_pwdata             (i_pwdata),
    .o_prdata             (o_prdata),
    .o_pready             (o_pready),
    .o_pslverr            (o_pslverr),
    .o_irq                (o_irq),
    .o_tenant_en          (tenant_en),
    .o_part_base          (part_base),
    .o_part_limit         (part_limit),
    .o_weight             (weight),
    .o_way_mask           (way_mask),
    .o_shared_trk_cap     (shared_trk_cap),
    .o_quota              (quota),
    .o_usage_wmark        (usage_wmark),
    .o_free_wmark         (free_wmark),
    .o_map_base           (map_base),
    .o_rec_base           (rec_base),
    .o_ctrl_base          (ctrl_base),
    .o_data_base          (data_base),
    .o_data_limit         (data_limit),
    .o_bg_share           (bg_share),
    .o_epoch_cycles       (epoch_cycles),
    .o_demote_tokens      (demote_tokens),
    .o_xlat_init_start    (xlat_init_start),
    .i_xlat_init_done     (xlat_init_done),
    .o_alloc_init_start   (alloc_init_start),
    .i_alloc_init_done    (alloc_init_done),
    .o_alloc_restore_start(alloc_restore_start),
    .i_alloc_restore_done (alloc_restore_done),
    .i_alloc_restore_err  (alloc_restore_err),
    .o_xlat_flush_start   (xlat_flush_start),
    .i_xlat_flush_done    (xlat_flush_done),
    .o_alloc_flush_start  (alloc_flush_start),
    .i_alloc_flush_done   (alloc_flush_done),
    .o_job_pause          (job_pause),
    .i_migrate_idle       (migrate_idle),
    .i_alloc_idle         (alloc_idle),
    .i_block_idle         (ingress_idle && xlat_idle && hot_idle && memport_idle && migrate_idle && alloc_idle),
    .o_epoch_cmd          (epoch_cmd),
    .o_bits_unknown       (bits_unknown),
    .i_epoch_started      (epoch_started),
    .i_epoch_skipped      (epoch_skipped),
    .i_scan_busy          (scan_busy),
    .i_tokens_left        (tokens_left),
    .o_release_cmd        (release_cmd),
    .o_release_refuse     (release_refuse),
    .o_release_tenant     (release_tenant),
    .o_release_first      (release_first),
    .o_release_limit      (release_limit),
    .i_release_busy       (release_busy),
    .i_release_done       (release_done),
    .i_release_err        (release_err),
    .i_release_next       (release_next),
    .i_release_irq        (release_irq),
    .i_meta_err           (xlat_meta_err | alloc_meta_err),
    .i_alloc_fenced       (alloc_fenced),
    .i_mig_err            (mig_err),
    .i_free_bytes         (free_bytes),
    .i_usage              (usage),
    .i_chunk_bytes        (chunk_bytes),
    .i_low_space          (low_space),
    .i_usage_over         (usage_over),
    .i_cnt_inc            (cnt_inc),
    .i_cnt_inc_second     (cnt_inc_second)
  );


  // Assertions
  a_hot_rbuf_accepted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rbuf_wr_valid[0] |-> rbuf_wr_ready[0]);

endmodule
