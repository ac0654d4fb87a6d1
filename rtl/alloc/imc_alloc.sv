// Buddy allocator of the compression controller, with its free lists kept in DRAM
module imc_alloc
  import imc_pkg::*;
#(
    // Smaller list counts, next-node caches and write tables are for the proofs only
    parameter int LIST_COUNT_W = 32,
    parameter int NEXT_DEPTH = 3,
    parameter int WRITE_TABLE_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_alloc_valid,
    output logic       o_alloc_ready,
    input  alloc_req_t i_alloc,
    output logic       o_alloc_rsp_valid,  // no ready
    output alloc_rsp_t o_alloc_rsp,

    input  logic      i_free_valid,
    output logic      o_free_ready,
    input  free_req_t i_free,

    // Quota reservation: alloc_bytes = the bytes the job will allocate, granted atomically
    input  logic                  i_resv_valid,
    output logic                  o_resv_ready,
    input  resv_req_t             i_resv,
    output logic                  o_resv_rsp_valid,  // no ready
    output logic                  o_resv_rsp_ok,
    output logic      [JOB_W-1:0] o_resv_rsp_job,
    input  logic                  i_resv_end_valid,  // no ready; the job's reservation ends
    input  logic      [JOB_W-1:0] i_resv_end_job,

    // Memory port requester SRC_ALLOC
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

    // Configuration and commands
    input  logic [DRAM_ADDR_W-1:12]              i_rec_base,
    input  logic [DRAM_ADDR_W-1:12]              i_ctrl_base,
    input  logic [DRAM_ADDR_W-1:12]              i_data_base,
    input  logic [  DRAM_ADDR_W:12]              i_data_limit,
    input  logic [ NUM_TENANTS-1:0][USAGE_W-1:0] i_quota,          // bytes; 0 means no limit
    input  logic [   DRAM_ADDR_W:0]              i_free_wmark,
    input  logic [ NUM_TENANTS-1:0][USAGE_W-1:0] i_usage_wmark,    // bytes; 0 means off
    input  logic                                 i_init_start,
    output logic                                 o_init_done,
    input  logic                                 i_restore_start,
    output logic                                 o_restore_done,
    output logic                                 o_restore_err,
    input  logic                                 i_flush_start,
    output logic                                 o_flush_done,

    output logic                                o_idle,
    output logic                                o_meta_err,
    output logic                                o_fenced,
    output logic                                o_image_flag,         // the control block may be valid
    output logic [  DRAM_ADDR_W:0]              o_free_bytes,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_usage,              // whole frames charged
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_chunk_bytes,
    output logic [NUM_TENANTS-1:0]              o_cnt_quota_refusal,
    output logic                                o_low_space,
    output logic [NUM_TENANTS-1:0]              o_usage_over
);

  localparam int NUM_LISTS = NUM_TENANTS * (NUM_CLASSES - 1) + 1;
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int COUNT_W = LIST_COUNT_W;

  // Sequencer command
  logic                                cmd_valid;
  logic                                cmd_ready;
  logic                                cmd_write;
  logic [CHUNK_PTR_W-1:0]              cmd_beat;
  logic [     DATA_W-1:0]              cmd_data;
  logic [     STRB_W-1:0]              cmd_strb;
  logic [   TENANT_W-1:0]              cmd_tenant;
  logic                                cmd_done;
  logic                                cmd_err;
  logic                                cmd_refused;
  logic [     DATA_W-1:0]              cmd_rdata;
  logic [CHUNK_PTR_W-1:0]              check_chunk;
  logic [CHUNK_PTR_W-1:0]              check_mask;
  logic [CHUNK_PTR_W-1:0]              check_record;
  logic                                check_hit;
  logic                                table_empty;
  logic                                b_err;

  // List state
  logic                                list_clear;
  logic [     LIST_W-1:0]              list_sel;
  logic [CHUNK_PTR_W-1:0]              list_head;
  logic [CHUNK_PTR_W-1:0]              list_next;
  logic                                list_next_valid;
  logic [    COUNT_W-1:0]              list_count;
  logic                                list_push;
  logic [CHUNK_PTR_W-1:0]              list_push_ptr;
  logic                                list_pop;
  logic [CHUNK_PTR_W-1:0]              list_pop_next;
  logic                                list_load;
  logic [            2:0]              list_beat;
  logic [     DATA_W-1:0]              list_save_data;
  logic [  NUM_LISTS-1:0]              list_nonempty;
  logic                                list_unlink;
  logic [    COUNT_W-1:0]              shared_count;
  logic                                lists_changed;

  // Usage
  logic                                usage_clear;
  logic                                usage_update;
  logic                                usage_free;
  logic [   TENANT_W-1:0]              usage_tenant;
  logic [           12:0]              usage_bytes;
  logic                                usage_frame;
  logic                                usage_job_valid;
  logic [      JOB_W-1:0]              usage_job;
  logic                                usage_load;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage_load_value;
  logic                                charge_load;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] charge_load_value;
  logic [  DRAM_ADDR_W:0]              free_frame_bytes;
  logic                                ctrl_idle;
  logic                                quota_idle;

  assign o_idle = ctrl_idle && quota_idle;
  assign lists_changed = list_clear || list_push || list_pop || list_unlink || list_load;

  imc_alloc_ctrl #(
      .NUM_LISTS(NUM_LISTS),
      .COUNT_W  (COUNT_W)
  ) u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (i_alloc_valid),
      .o_alloc_ready      (o_alloc_ready),
      .i_alloc            (i_alloc),
      .o_alloc_rsp_valid  (o_alloc_rsp_valid),
      .o_alloc_rsp        (o_alloc_rsp),
      .i_free_valid       (i_free_valid),
      .o_free_ready       (o_free_ready),
      .i_free             (i_free),
      .o_cmd_valid        (cmd_valid),
      .i_cmd_ready        (cmd_ready),
      .o_cmd_write        (cmd_write),
      .o_cmd_beat         (cmd_beat),
      .o_cmd_data         (cmd_data),
      .o_cmd_strb         (cmd_strb),
      .o_cmd_tenant       (cmd_tenant),
      .i_cmd_done         (cmd_done),
      .i_cmd_err          (cmd_err),
      .i_cmd_refused      (cmd_refused),
      .i_cmd_rdata        (cmd_rdata),
      .o_check_chunk      (check_chunk),
      .o_check_mask       (check_mask),
      .o_check_record     (check_record),
      .i_check_hit        (check_hit),
      .i_table_empty      (table_empty),
      .i_b_err            (b_err),
      .o_list_clear       (list_clear),
      .o_list_sel         (list_sel),
      .i_list_head        (list_head),
      .i_list_next        (list_next),
      .i_list_next_valid  (list_next_valid),
      .i_list_count       (list_count),
      .o_list_push        (list_push),
      .o_list_push_ptr    (list_push_ptr),
      .o_list_pop         (list_pop),
      .o_list_pop_next    (list_pop_next),
      .o_list_unlink      (list_unlink),
      .o_list_load        (list_load),
      .o_list_beat        (list_beat),
      .i_list_save_data   (list_save_data),
      .i_list_nonempty    (list_nonempty),
      .i_shared_count     (shared_count),
      .o_usage_clear      (usage_clear),
      .o_usage_update     (usage_update),
      .o_usage_free       (usage_free),
      .o_usage_tenant     (usage_tenant),
      .o_usage_bytes      (usage_bytes),
      .o_usage_frame      (usage_frame),
      .o_usage_job_valid  (usage_job_valid),
      .o_usage_job        (usage_job),
      .o_usage_load       (usage_load),
      .o_usage_load_value (usage_load_value),
      .o_charge_load      (charge_load),
      .o_charge_load_value(charge_load_value),
      .i_usage            (o_chunk_bytes),
      .i_charge           (o_usage),
      .i_rec_base         (i_rec_base),
      .i_ctrl_base        (i_ctrl_base),
      .i_data_base        (i_data_base),
      .i_data_limit       (i_data_limit),
      .i_init_start       (i_init_start),
      .o_init_done        (o_init_done),
      .i_restore_start    (i_restore_start),
      .o_restore_done     (o_restore_done),
      .o_restore_err      (o_restore_err),
      .i_flush_start      (i_flush_start),
      .o_flush_done       (o_flush_done),
      .o_idle             (ctrl_idle),
      .o_meta_err         (o_meta_err),
      .o_fenced           (o_fenced),
      .o_image_flag       (o_image_flag),
      .o_free_bytes       (o_free_bytes),
      .o_free_frame_bytes (free_frame_bytes)
  );

  imc_alloc_mem #(
      .TABLE_DEPTH(WRITE_TABLE_DEPTH)
  ) u_mem (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_write      (cmd_write),
      .i_cmd_beat       (cmd_beat),
      .i_cmd_data       (cmd_data),
      .i_cmd_strb       (cmd_strb),
      .i_cmd_tenant     (cmd_tenant),
      .o_cmd_done       (cmd_done),
      .o_cmd_err        (cmd_err),
      .o_cmd_refused    (cmd_refused),
      .o_cmd_rdata      (cmd_rdata),
      .i_check_chunk    (check_chunk),
      .i_check_mask     (check_mask),
      .i_check_record   (check_record),
      .o_check_hit      (check_hit),
      .o_table_empty    (table_empty),
      .o_b_err          (b_err),
      .i_fenced         (o_fenced),
      .o_mem_rd_valid   (o_mem_rd_valid),
      .i_mem_rd_ready   (i_mem_rd_ready),
      .o_mem_rd         (o_mem_rd),
      .i_mem_rdata_valid(i_mem_rdata_valid),
      .i_mem_rdata      (i_mem_rdata),
      .o_mem_wr_valid   (o_mem_wr_valid),
      .i_mem_wr_ready   (i_mem_wr_ready),
      .o_mem_wr         (o_mem_wr),
      .o_mem_wdata_valid(o_mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata      (o_mem_wdata),
      .i_mem_b_valid    (i_mem_b_valid),
      .i_mem_b          (i_mem_b)
  );

  imc_alloc_lists #(
      .NUM_LISTS (NUM_LISTS),
      .COUNT_W   (COUNT_W),
      .NEXT_DEPTH(NEXT_DEPTH)
  ) u_lists (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (list_clear),
      .i_sel         (list_sel),
      .o_head        (list_head),
      .o_next        (list_next),
      .o_next_valid  (list_next_valid),
      .o_count       (list_count),
      .i_push        (list_push),
      .i_push_ptr    (list_push_ptr),
      .i_pop         (list_pop),
      .i_pop_next    (list_pop_next),
      .i_unlink      (list_unlink),
      .i_load        (list_load),
      .i_load_beat   (list_beat),
      .i_load_data   (cmd_rdata),
      .i_save_beat   (list_beat),
      .o_save_data   (list_save_data),
      .o_nonempty    (list_nonempty),
      .o_shared_count(shared_count)
  );

  imc_alloc_quota #(
      .NUM_LISTS(NUM_LISTS)
  ) u_quota (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (usage_clear),
      .i_update           (usage_update),
      .i_update_free      (usage_free),
      .i_update_tenant    (usage_tenant),
      .i_update_bytes     (usage_bytes),
      .i_update_frame     (usage_frame),
      .i_update_job_valid (usage_job_valid),
      .i_update_job       (usage_job),
      .i_load             (usage_load),
      .i_load_usage       (usage_load_value),
      .i_load_charge      (charge_load),
      .i_load_charge_value(charge_load_value),
      .i_list_nonempty    (list_nonempty),
      .i_lists_changed    (lists_changed),
      .i_resv_valid       (i_resv_valid),
      .o_resv_ready       (o_resv_ready),
      .i_resv             (i_resv),
      .o_resv_rsp_valid   (o_resv_rsp_valid),
      .o_resv_rsp_ok      (o_resv_rsp_ok),
      .o_resv_rsp_job     (o_resv_rsp_job),
      .i_resv_end_valid   (i_resv_end_valid),
      .i_resv_end_job     (i_resv_end_job),
      .i_quota            (i_quota),
      .o_usage            (o_usage),
      .o_chunk_bytes      (o_chunk_bytes),
      .o_cnt_quota_refusal(o_cnt_quota_refusal),
      .o_idle             (quota_idle)
  );

  // Watermarks, compared on registered figures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_low_space  <= 1'b0;
      o_usage_over <= '0;
    end else begin
      o_low_space <= (free_frame_bytes < i_free_wmark);
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        o_usage_over[tenant] <= (i_usage_wmark[tenant] != '0) &&
                                (o_usage[tenant] > i_usage_wmark[tenant]);
      end
    end
  end

  // Assertions
  a_rsp_job_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_rsp_valid |-> !$isunknown(
      o_alloc_rsp
  ));

endmodule
