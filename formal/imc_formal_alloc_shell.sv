// imc_alloc at its proof sizes, with its struct ports taken apart and no commands or reservations
module imc_formal_alloc_shell
  import imc_pkg::*;
#(
    localparam int NUM_LISTS = NUM_TENANTS * (NUM_CLASSES - 1) + 1,
    localparam int COUNT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_alloc_valid,
    output logic                   o_alloc_ready,
    input  logic                   i_alloc_close,
    input  logic [      JOB_W-1:0] i_alloc_job,
    input  logic [   TENANT_W-1:0] i_alloc_tenant,
    input  logic [    CLASS_W-1:0] i_alloc_class,
    output logic                   o_alloc_rsp_valid,
    output logic [      JOB_W-1:0] o_alloc_rsp_job,
    output logic                   o_alloc_rsp_ok,
    output logic [CHUNK_PTR_W-1:0] o_alloc_rsp_ptr,

    input  logic                   i_free_valid,
    output logic                   o_free_ready,
    input  logic [   TENANT_W-1:0] i_free_tenant,
    input  logic [    CLASS_W-1:0] i_free_class,
    input  logic [CHUNK_PTR_W-1:0] i_free_ptr,

    // Memory port requester
    output logic                   o_mem_rd_valid,
    input  logic                   i_mem_rd_ready,
    output logic [DRAM_ADDR_W-1:0] o_mem_rd_addr,
    output logic [  MEM_LEN_W-1:0] o_mem_rd_len,
    input  logic                   i_mem_rdata_valid,
    input  logic [     DATA_W-1:0] i_mem_rdata,
    output logic                   o_mem_wr_valid,
    input  logic                   i_mem_wr_ready,
    output logic [DRAM_ADDR_W-1:0] o_mem_wr_addr,
    output logic [  MEM_LEN_W-1:0] o_mem_wr_len,
    output logic [  MEM_CTX_W-1:0] o_mem_wr_ctx,
    output logic                   o_mem_wdata_valid,
    input  logic                   i_mem_wdata_ready,
    output logic [     DATA_W-1:0] o_mem_wdata,
    output logic [     STRB_W-1:0] o_mem_wstrb,
    output logic                   o_mem_wlast,
    input  logic                   i_mem_b_valid,
    input  logic [  MEM_CTX_W-1:0] i_mem_b_ctx,

    input logic [DRAM_ADDR_W-1:12] i_rec_base,
    input logic [DRAM_ADDR_W-1:12] i_data_base,
    input logic [  DRAM_ADDR_W:12] i_data_limit,

    output logic                 o_idle,
    output logic                 o_meta_err,
    output logic                 o_image_flag,
    output logic [DRAM_ADDR_W:0] o_free_bytes,

    // Allocator state, read inside the unit
    output logic [NUM_LISTS-1:0][CHUNK_PTR_W-1:0] o_list_head,
    output logic [NUM_LISTS-1:0][    COUNT_W-1:0] o_list_count,
    output logic [NUM_LISTS-1:0]                  o_list_nonempty,
    output logic [ DRAM_ADDR_W-13:0]              o_frontier,
    output logic [ DRAM_ADDR_W-13:0]              o_frames_total,
    output logic                                  o_quiet
);

  alloc_rsp_t alloc_rsp;
  mem_req_t   mem_rd;
  mem_req_t   mem_wr;
  mem_wdata_t mem_wdata;
  mem_rdata_t mem_rdata;
  mem_bresp_t mem_b;

  assign o_alloc_rsp_job = alloc_rsp.job;
  assign o_alloc_rsp_ok  = alloc_rsp.ok;
  assign o_alloc_rsp_ptr = alloc_rsp.ptr;
  assign o_mem_rd_addr   = mem_rd.addr;
  assign o_mem_rd_len    = mem_rd.len;
  assign o_mem_wr_addr   = mem_wr.addr;
  assign o_mem_wr_len    = mem_wr.len;
  assign o_mem_wr_ctx    = mem_wr.ctx;
  assign o_mem_wdata     = mem_wdata.data;
  assign o_mem_wstrb     = mem_wdata.strb;
  assign o_mem_wlast     = mem_wdata.last;

  // Every access completes with OKAY
  assign mem_rdata       = '{ctx: '0, beat: '0, last: 1'b1, resp: RESP_OKAY, data: i_mem_rdata};
  assign mem_b           = '{ctx: i_mem_b_ctx, resp: RESP_OKAY};

  assign o_list_head     = u_alloc.u_lists.head_r;
  assign o_list_count    = u_alloc.u_lists.count_r;
  assign o_list_nonempty = u_alloc.u_lists.o_nonempty;
  assign o_frontier      = u_alloc.u_ctrl.frontier_r;
  assign o_frames_total  = u_alloc.u_ctrl.frames_total_r;

  // No command, list update or access under way, as between two operations
  assign o_quiet = !u_alloc.cmd_valid && u_alloc.cmd_ready &&
      u_alloc.u_ctrl.prep_count_r == '0 && !u_alloc.list_push && !u_alloc.list_pop &&
      !u_alloc.list_unlink && !u_alloc.list_clear && !u_alloc.list_load;

  imc_alloc #(
      .LIST_COUNT_W     (COUNT_W),
      .NEXT_DEPTH       (1),
      .WRITE_TABLE_DEPTH(2)
  ) u_alloc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(i_alloc_valid),
      .o_alloc_ready(o_alloc_ready),
      .i_alloc(
      '{
          close: i_alloc_close,
          job: i_alloc_job,
          tenant: i_alloc_tenant,
          cclass: chunk_class_e'(i_alloc_class)
      }
      ),
      .o_alloc_rsp_valid(o_alloc_rsp_valid),
      .o_alloc_rsp(alloc_rsp),
      .i_free_valid(i_free_valid),
      .o_free_ready(o_free_ready),
      .i_free('{tenant: i_free_tenant, cclass: chunk_class_e'(i_free_class), ptr: i_free_ptr}),
      .i_resv_valid(1'b0),
      .o_resv_ready(),
      .i_resv('0),
      .o_resv_rsp_valid(),
      .o_resv_rsp_ok(),
      .o_resv_rsp_job(),
      .i_resv_end_valid(1'b0),
      .i_resv_end_job('0),
      .o_mem_rd_valid(o_mem_rd_valid),
      .i_mem_rd_ready(i_mem_rd_ready),
      .o_mem_rd(mem_rd),
      .i_mem_rdata_valid(i_mem_rdata_valid),
      .i_mem_rdata(mem_rdata),
      .o_mem_wr_valid(o_mem_wr_valid),
      .i_mem_wr_ready(i_mem_wr_ready),
      .o_mem_wr(mem_wr),
      .o_mem_wdata_valid(o_mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata(mem_wdata),
      .i_mem_b_valid(i_mem_b_valid),
      .i_mem_b(mem_b),
      .i_rec_base(i_rec_base),
      .i_ctrl_base('0),
      .i_data_base(i_data_base),
      .i_data_limit(i_data_limit),
      .i_quota('0),
      .i_free_wmark('0),
      .i_usage_wmark('0),
      .i_init_start(1'b0),
      .o_init_done(),
      .i_restore_start(1'b0),
      .o_restore_done(),
      .o_restore_err(),
      .i_flush_start(1'b0),
      .o_flush_done(),
      .o_idle(o_idle),
      .o_meta_err(o_meta_err),
      .o_fenced(),
      .o_image_flag(o_image_flag),
      .o_free_bytes(o_free_bytes),
      .o_usage(),
      .o_chunk_bytes(),
      .o_cnt_quota_refusal(),
      .o_low_space(),
      .o_usage_over()
  );

endmodule
