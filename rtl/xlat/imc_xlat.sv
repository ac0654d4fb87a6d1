// Translation cache of mapping entries: 128 sets of 8 ways, tags in flops and entries in four
// SRAM banks selected by the low set bits. Every request passes one in-order pipeline: issue,
// tag lookup, all decisions and the bank read (S1), data and update (S2), bank write (S3).
// A miss parks its request on a miss register, and the request is replayed through the same
// pipeline once the fill is installed, so updates to one entry are applied in arrival order.
module imc_xlat
  import imc_pkg::*;
  import imc_xlat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Host lookups from imc_ingress
    input  logic                   i_host_valid,
    output logic                   o_host_ready,
    input  host_req_t              i_host,
    output logic [NUM_TENANTS-1:0] o_host_room,  // registered, below HOST_CAP lookups

    // Looked-up host requests to imc_hot
    output logic                   o_hot_valid,
    input  logic                   i_hot_ready,
    output hot_req_t               o_hot,
    input  logic [NUM_TENANTS-1:0] i_hot_room,  // registered, imc_hot would admit the tenant

    // Job and scanner lookups from imc_migrate; answers come back in any order
    input  logic        i_job_lookup_valid,
    output logic        o_job_lookup_ready,
    input  job_lookup_t i_job_lookup,
    output logic        o_job_entry_valid,   // no ready
    output job_entry_t  o_job_entry,

    // Field updates from imc_hot (tag = tracker)
    input  logic           i_hot_upd_valid,
    output logic           o_hot_upd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Field updates carry no entry, so its bits are left unread.
    input  entry_upd_t     i_hot_upd,
    // verilator lint_on UNUSEDSIGNAL
    output logic           o_hot_upd_rsp_valid,  // no ready
    output entry_upd_rsp_t o_hot_upd_rsp,

    // Whole-entry commits from imc_migrate (tag = job)
    input  logic           i_job_upd_valid,
    output logic           o_job_upd_ready,
    input  entry_upd_t     i_job_upd,
    output logic           o_job_upd_rsp_valid,  // no ready
    output entry_upd_rsp_t o_job_upd_rsp,

    // Memory port requester SRC_XLAT, with one read path per tenant and one for the jobs
    output logic       [NUM_MCLASSES-1:0] o_mem_rd_valid,
    input  logic       [NUM_MCLASSES-1:0] i_mem_rd_ready,
    output mem_req_t   [NUM_MCLASSES-1:0] o_mem_rd,
    input  logic                          i_mem_rdata_valid,  // no ready
    input  mem_rdata_t i_mem_rdata,
    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_mem_b_valid,      // no ready
    input  mem_bresp_t i_mem_b,

    // Configuration and commands from imc_regs
    input logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] i_way_mask,
    input logic [DRAM_ADDR_W-1:12] i_map_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,
    input logic i_init_start,  // pulse: invalidate the cache, zero the table for the partitions
    output logic o_init_done,  // pulse
    input logic i_flush_start,  // pulse: write back every dirty entry
    output logic o_flush_done,  // pulse, after every write-back has its B

    // Status and counters
    output logic                   o_idle,
    output logic                   o_meta_err,  // pulse: error response on a fill or write-back
    output logic [NUM_TENANTS-1:0] o_cnt_hit,
    output logic [NUM_TENANTS-1:0] o_cnt_miss
);


  // Configuration copies
  logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] way_mask_r;
  logic [DRAM_ADDR_W-1:12] map_base_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_base_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_limit_r;

  // Pipeline registers
  logic s1_valid_r;
  pipe_op_t s1_r;
  logic s2_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // The S1 hit is spent by the time an op reaches S2.
  stage_t s2_r;
  // verilator lint_on UNUSEDSIGNAL
  logic s3_valid_r;
  logic [BANK_W-1:0] s3_bank_r;
  logic [ROW_W-1:0] s3_row_r;
  entry_t s3_data_r;

  // Issue
  logic block_bank_valid;
  logic [BANK_W-1:0] block_bank;
  logic [NUM_MCLASSES-1:0][CAP_W-1:0] mshr_free;
  logic mshr_issue_valid;
  logic [MSHR_W-1:0] mshr_issue_idx;
  logic mshr_issue_fill;
  logic mshr_issue_any_way;
  logic [HPN_W-1:0] mshr_issue_hpn;
  waiter_t mshr_issue_req;
  logic issue_mshr;
  logic issue;
  pipe_op_t issue_op;
  logic pipe_empty;
  logic issue_quiet;
  entry_t commit_entry;

  // Lookup stage
  logic [SET_W-1:0] s1_set;
  logic [CACHE_TAG_W-1:0] s1_tag;
  logic [CACHE_WAYS-1:0] s1_mask;
  logic [CACHE_WAYS-1:0] s1_pinned;
  logic [CACHE_WAYS-1:0] s1_allowed;
  logic tag_hit;
  logic [WAY_W-1:0] tag_hit_way;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic victim_dirty;
  logic [HPN_W-1:0] victim_hpn;
  logic dirty_found;
  logic [WAY_W-1:0] dirty_way;
  logic [HPN_W-1:0] dirty_hpn;
  logic mshr_match;
  logic [MSHR_W-1:0] mshr_match_idx;
  logic mshr_look_err;
  logic wb_match;
  logic [WB_W-1:0] wb_match_idx;
  logic wb_full;
  logic [WB_W-1:0] wb_alloc_idx;
  logic [HPN_W-1:0] wb_look_hpn;
  logic s1_fresh;
  logic s1_alloc;
  logic victim_ok;
  stage_t s1_out;
  logic tag_touch;
  logic [WAY_W-1:0] tag_touch_way;
  logic tag_install;
  logic tag_install_dirty;
  logic tag_mark_dirty;
  logic tag_mark_clean;
  logic [WAY_W-1:0] tag_change_way;
  logic invalidate_all;
  logic mshr_new;
  logic mshr_append;
  logic fill_done;
  logic fill_ok;
  logic mshr_install;
  logic wb_alloc;
  logic [HPN_W-1:0] wb_alloc_hpn;
  logic flush_advance;
  logic hold_fail;
  logic hold_commit;
  logic count_hit;
  logic count_miss;

  // Data stages
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_rd_data;
  logic [WAY_W-1:0] s1_way;
  entry_t s2_entry;
  entry_t mshr_data;
  entry_t updated_entry;
  logic upd_overflow;
  logic [EXC_W-1:0] upd_exc_idx;
  logic s2_host;
  logic s2_hot_upd;
  logic s2_job_lookup;
  logic s2_job_upd;
  hot_req_t s2_hot_req;

  // Miss registers and write-back buffer
  logic mshr_busy;
  logic fill_err;
  logic write_err;
  logic wb_free;
  logic [WB_W-1:0] wb_free_idx;
  logic wb_empty;
  logic init_busy;

  // Output queue towards imc_hot
  logic hot_upd_rsp_valid_r;
  logic job_upd_rsp_valid_r;
  logic job_entry_valid_r;
  logic [NUM_MCLASSES-1:0] mem_rd_valid;
  logic mem_wr_valid;
  logic mem_wdata_valid;


  //--------------------------------------------------------------------------------------------
  // Configuration
  //--------------------------------------------------------------------------------------------

  // The configuration goes through a register, because the way mask feeds the victim choice and
  // the partition bounds feed the initialization adders, and neither fits behind a port's input
  // budget. A new value acts one cycle later. The copies load in every cycle, reset included.
  always_ff @(posedge i_clk) begin
    way_mask_r   <= i_way_mask;
    map_base_r   <= i_map_base;
    part_base_r  <= i_part_base;
    part_limit_r <= i_part_limit;
  end

  //--------------------------------------------------------------------------------------------
  // Issue
  //--------------------------------------------------------------------------------------------

  assign block_bank_valid = s2_valid_r && s2_r.write;
  assign block_bank       = s2_r.bank;
  assign pipe_empty       = !s1_valid_r && !s2_valid_r && !s3_valid_r;

  imc_xlat_issue u_issue (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_host_valid        (i_host_valid),
      .o_host_ready        (o_host_ready),
      .i_host              (i_host),
      .o_host_room         (o_host_room),
      .i_hot_upd_valid     (i_hot_upd_valid),
      .o_hot_upd_ready     (o_hot_upd_ready),
      .i_hot_upd           (i_hot_upd),
      .i_job_lookup_valid  (i_job_lookup_valid),
      .o_job_lookup_ready  (o_job_lookup_ready),
      .i_job_lookup        (i_job_lookup),
      .i_job_upd_valid     (i_job_upd_valid),
      .o_job_upd_ready     (o_job_upd_ready),
      .i_job_upd           (i_job_upd),
      .o_commit_entry      (commit_entry),
      .i_host_answer       (o_hot_valid && i_hot_ready),
      .i_host_answer_tenant(o_hot.req.tenant),
      .i_upd_answer        (s2_hot_upd),
      .i_upd_answer_tenant (s2_r.op.req.tenant),
      .i_job_answer        (s2_job_lookup),
      .i_commit_answer     (s2_job_upd),
      .i_mshr_free         (mshr_free),
      .i_mshr_issue_valid  (mshr_issue_valid),
      .i_mshr_issue_idx    (mshr_issue_idx),
      .i_mshr_issue_fill   (mshr_issue_fill),
      .i_mshr_issue_any_way(mshr_issue_any_way),
      .i_mshr_issue_hpn    (mshr_issue_hpn),
      .i_mshr_issue_req    (mshr_issue_req),
      .o_mshr_take         (issue_mshr),
      .i_block_bank_valid  (block_bank_valid),
      .i_block_bank        (block_bank),
      .i_s1_valid          (s1_valid_r),
      .i_s1_kind           (s1_r.req.kind),
      .i_s1_tenant         (s1_r.req.tenant),
      .i_s1_replay         (s1_r.replay),
      .i_commit_ok         (hold_commit),
      .i_commit_retry      (hold_fail),
      .i_flush_advance     (flush_advance),
      .i_pipe_empty        (pipe_empty),
      .i_mshr_busy         (mshr_busy),
      .i_wb_empty          (wb_empty),
      .i_init_busy         (init_busy),
      .i_init_start        (i_init_start),
      .o_init_done         (o_init_done),
      .i_flush_start       (i_flush_start),
      .o_flush_done        (o_flush_done),
      .o_invalidate_all    (invalidate_all),
      .o_issue             (issue),
      .o_issue_op          (issue_op),
      .o_quiet             (issue_quiet)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_r <= issue_op;
    end
  end

  //--------------------------------------------------------------------------------------------
  // S1: tags, miss registers, write-back buffer, every decision and the bank read
  //--------------------------------------------------------------------------------------------

  assign s1_set = s1_r.hpn[SET_W-1:0];
  assign s1_tag = s1_r.hpn[HPN_W-1:SET_W];
  assign s1_mask = (s1_r.any_way || way_mask_r[s1_r.req.tenant] == '0) ? '1 :
      way_mask_r[s1_r.req.tenant];
  assign s1_allowed = s1_mask & ~s1_pinned;

  imc_xlat_tags u_tags (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_set           (s1_set),
      .i_tag           (s1_tag),
      .i_allowed       (s1_allowed),
      .o_hit           (tag_hit),
      .o_hit_way       (tag_hit_way),
      .o_victim_found  (victim_found),
      .o_victim_way    (victim_way),
      .o_victim_dirty  (victim_dirty),
      .o_victim_hpn    (victim_hpn),
      .o_dirty_found   (dirty_found),
      .o_dirty_way     (dirty_way),
      .o_dirty_hpn     (dirty_hpn),
      .i_touch         (tag_touch),
      .i_touch_way     (tag_touch_way),
      .i_install       (tag_install),
      .i_install_dirty (tag_install_dirty),
      .i_mark_dirty    (tag_mark_dirty),
      .i_mark_clean    (tag_mark_clean),
      .i_change_way    (tag_change_way),
      .i_invalidate_all(invalidate_all)
  );

  assign wb_look_hpn = (s1_r.req.kind == OP_FLUSH) ? dirty_hpn :
      (s1_r.req.kind inside {OP_FILL, OP_JOB_UPD}) ? victim_hpn : s1_r.hpn;

  // A victim can go when it is clean, or when the buffer has room and holds no older copy
  assign victim_ok = victim_found && !(victim_dirty && (wb_full || wb_match));
  assign s1_fresh = !s1_r.replay;
  assign s1_alloc = !(s1_r.req.kind == OP_JOB_LOOKUP && s1_r.req.noalloc);

  // Row of the bank read
  // The way does not wait for the decisions below, so the address leaves the tag compare and
  // victim choice directly. An op that needs no data reads a row it ignores.
  always_comb begin
    if (s1_r.req.kind == OP_FLUSH) begin
      s1_way = dirty_way;
    end else if (s1_r.req.kind inside {OP_FILL, OP_JOB_UPD} && !tag_hit) begin
      s1_way = victim_way;
    end else begin
      s1_way = tag_hit_way;
    end
  end

  always_comb begin
    s1_out            = '0;
    s1_out.op         = s1_r;
    s1_out.bank       = s1_r.hpn[BANK_W-1:0];
    s1_out.row        = {s1_set[SET_W-1:BANK_W], s1_way};
    s1_out.hit        = tag_hit;
    s1_out.mshr_done  = s1_r.replay || s1_r.req.kind == OP_FILL;
    s1_out.wb_idx     = wb_alloc_idx;
    tag_touch         = 1'b0;
    tag_touch_way     = tag_hit_way;
    tag_install       = 1'b0;
    tag_install_dirty = 1'b0;
    tag_mark_dirty    = 1'b0;
    tag_mark_clean    = 1'b0;
    tag_change_way    = tag_hit_way;
    mshr_new          = 1'b0;
    mshr_append       = 1'b0;
    fill_done         = 1'b0;
    fill_ok           = 1'b0;
    mshr_install      = 1'b0;
    wb_alloc          = 1'b0;
    wb_alloc_hpn      = victim_hpn;
    flush_advance     = 1'b0;
    hold_fail         = 1'b0;
    hold_commit       = 1'b0;
    count_hit         = 1'b0;
    count_miss        = 1'b0;

    if (s1_valid_r) begin
      case (s1_r.req.kind)
        OP_HOST, OP_HOT_UPD, OP_JOB_LOOKUP: begin
          if (s1_fresh && s1_r.req.kind == OP_HOST) begin
            count_hit  = tag_hit && !mshr_match;
            count_miss = !(tag_hit && !mshr_match);
          end
          if (s1_fresh && mshr_match) begin
            // Wait behind the requests already queued on this HPN
            mshr_append = 1'b1;
          end else if (s1_fresh && !tag_hit) begin
            mshr_new = 1'b1;
          end else if (s1_r.replay && mshr_look_err) begin
            s1_out.err     = 1'b1;
            s1_out.respond = 1'b1;
          end else if (tag_hit) begin
            s1_out.respond = 1'b1;
            tag_touch      = !(s1_r.req.kind == OP_JOB_LOOKUP && s1_r.req.noalloc);
            if (s1_r.req.kind == OP_HOT_UPD) begin
              s1_out.write   = 1'b1;
              tag_mark_dirty = 1'b1;
            end
          end else begin
            // Replay of a no-allocate lookup, answered from the miss register
            s1_out.use_mshr_data = 1'b1;
            s1_out.respond       = 1'b1;
          end
        end

        OP_JOB_UPD: begin
          if (tag_hit) begin
            s1_out.write   = 1'b1;
            s1_out.respond = 1'b1;
            tag_touch      = 1'b1;
            tag_mark_dirty = 1'b1;
            hold_commit    = 1'b1;
          end else if (victim_ok) begin
            s1_out.write      = 1'b1;
            s1_out.respond    = 1'b1;
            s1_out.wb_push    = victim_dirty;
            tag_touch         = 1'b1;
            tag_touch_way     = victim_way;
            tag_install       = 1'b1;
            tag_install_dirty = 1'b1;
            tag_change_way    = victim_way;
            wb_alloc          = victim_dirty;
            mshr_install      = mshr_match;
            hold_commit       = 1'b1;
          end else begin
            hold_fail = 1'b1;
          end
        end

        OP_FILL: begin
          fill_done = 1'b1;
          if (tag_hit) begin
            // A whole-entry commit got there first, so the fill data is dropped
            fill_ok = 1'b1;
          end else if (victim_ok) begin
            fill_ok        = 1'b1;
            s1_out.write   = 1'b1;
            s1_out.wb_push = victim_dirty;
            tag_touch      = 1'b1;
            tag_touch_way  = victim_way;
            tag_install    = 1'b1;
            tag_change_way = victim_way;
            wb_alloc       = victim_dirty;
          end
        end

        OP_FLUSH: begin
          if (!dirty_found) begin
            flush_advance = 1'b1;
          end else if (!wb_full && !wb_match) begin
            s1_out.wb_push = 1'b1;
            tag_mark_clean = 1'b1;
            tag_change_way = dirty_way;
            wb_alloc       = 1'b1;
            wb_alloc_hpn   = dirty_hpn;
          end
        end

        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_hit  <= '0;
      o_cnt_miss <= '0;
    end else begin
      o_cnt_hit  <= count_hit ? NUM_TENANTS'(1) << s1_r.req.tenant : '0;
      o_cnt_miss <= count_miss ? NUM_TENANTS'(1) << s1_r.req.tenant : '0;
    end
  end

  imc_xlat_mshr u_mshr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_map_base        (map_base_r),
      .i_look_hpn        (s1_r.hpn),
      .o_match           (mshr_match),
      .o_match_idx       (mshr_match_idx),
      .i_look_idx        (s1_r.mshr),
      .o_look_err        (mshr_look_err),
      .i_pin_set         (s1_set),
      .o_pinned          (s1_pinned),
      .o_free_count      (mshr_free),
      .i_new             (mshr_new),
      .i_new_mclass      (req_mclass(s1_r.req.kind, s1_r.req.tenant)),
      .i_new_hpn         (s1_r.hpn),
      .i_new_wb_wait     (wb_match),
      .i_new_wb_idx      (wb_match_idx),
      .i_append          (mshr_append),
      .i_append_idx      (mshr_match_idx),
      .i_append_alloc    (s1_alloc),
      .i_append_req      (s1_r.req),
      .i_fill_done       (fill_done),
      .i_fill_ok         (fill_ok),
      .i_fill_idx        (s1_r.mshr),
      .i_fill_way        (tag_hit ? tag_hit_way : victim_way),
      .i_install         (mshr_install),
      .i_install_idx     (mshr_match_idx),
      .i_install_way     (victim_way),
      .i_block_bank_valid(block_bank_valid),
      .i_block_bank      (block_bank),
      .o_issue_valid     (mshr_issue_valid),
      .o_issue_idx       (mshr_issue_idx),
      .o_issue_fill      (mshr_issue_fill),
      .o_issue_any_way   (mshr_issue_any_way),
      .o_issue_hpn       (mshr_issue_hpn),
      .o_issue_req       (mshr_issue_req),
      .i_issue_take      (issue_mshr),
      .i_done            (s2_valid_r && s2_r.mshr_done),
      .i_done_idx        (s2_r.op.mshr),
      .i_data_idx        (s2_r.op.mshr),
      .o_data            (mshr_data),
      .i_wb_free         (wb_free),
      .i_wb_free_idx     (wb_free_idx),
      .o_mem_rd_valid    (mem_rd_valid),
      .i_mem_rd_ready    (i_mem_rd_ready),
      .o_mem_rd          (o_mem_rd),
      .i_mem_rdata_valid (i_mem_rdata_valid),
      .i_mem_rdata       (i_mem_rdata),
      .o_fill_err        (fill_err),
      .o_busy            (mshr_busy)
  );

  imc_xlat_wb u_wb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_map_base       (map_base_r),
      .i_part_base      (part_base_r),
      .i_part_limit     (part_limit_r),
      .i_look_hpn       (wb_look_hpn),
      .o_look_match     (wb_match),
      .o_look_idx       (wb_match_idx),
      .o_full           (wb_full),
      .i_alloc          (wb_alloc),
      .i_alloc_hpn      (wb_alloc_hpn),
      .o_alloc_idx      (wb_alloc_idx),
      .i_data           (s2_valid_r && s2_r.wb_push),
      .i_data_idx       (s2_r.wb_idx),
      .i_data_entry     (s2_entry),
      .i_init_start     (invalidate_all),
      .o_init_busy      (init_busy),
      .o_mem_wr_valid   (mem_wr_valid),
      .i_mem_wr_ready   (i_mem_wr_ready),
      .o_mem_wr         (o_mem_wr),
      .o_mem_wdata_valid(mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata      (o_mem_wdata),
      .i_mem_b_valid    (i_mem_b_valid),
      .i_mem_b          (i_mem_b),
      .o_wb_free        (wb_free),
      .o_wb_free_idx    (wb_free_idx),
      .o_write_err      (write_err),
      .o_empty          (wb_empty)
  );

  //--------------------------------------------------------------------------------------------
  // Entry banks, read in S1 and written in S3
  //--------------------------------------------------------------------------------------------

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = s1_valid_r && s1_out.bank == BANK_W'(bank);
    assign bank_write = s3_valid_r && s3_bank_r == BANK_W'(bank);

    imc_ram_1p #(
        .DEPTH(CACHE_SETS * CACHE_WAYS / NUM_BANKS),
        .WIDTH(ENTRY_W)
    ) u_entries (
        .i_clk    (i_clk),
        .i_en     (bank_read || bank_write),
        .i_wr_en  (bank_write),
        .i_addr   (bank_write ? s3_row_r : s1_out.row),
        .i_wr_data(s3_data_r),
        .o_rd_data(bank_rd_data[bank])
    );

    // The issue stage keeps every op out of a bank that S3 writes while the op is in S1
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_read && bank_write));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_r <= s1_out;
    end
  end

  //--------------------------------------------------------------------------------------------
  // S2: entry data, updates and answers
  //--------------------------------------------------------------------------------------------

  // The op one ahead writes its row only now, so take its data instead of the bank's
  always_comb begin
    if (s2_r.use_mshr_data) begin
      s2_entry = mshr_data;
    end else if (s3_valid_r && s3_bank_r == s2_r.bank && s3_row_r == s2_r.row) begin
      s2_entry = s3_data_r;
    end else begin
      s2_entry = bank_rd_data[s2_r.bank];
    end
  end

  imc_xlat_field u_field (
      .i_entry   (s2_entry),
      .i_op      (s2_r.op.req.upd_op),
      .i_line    (s2_r.op.req.first_line),
      .o_entry   (updated_entry),
      .o_overflow(upd_overflow),
      .o_exc_idx (upd_exc_idx)
  );

  assign s2_host       = s2_valid_r && s2_r.respond && s2_r.op.req.kind == OP_HOST;
  assign s2_hot_upd    = s2_valid_r && s2_r.respond && s2_r.op.req.kind == OP_HOT_UPD;
  assign s2_job_lookup = s2_valid_r && s2_r.respond && s2_r.op.req.kind == OP_JOB_LOOKUP;
  assign s2_job_upd    = s2_valid_r && s2_r.respond && s2_r.op.req.kind == OP_JOB_UPD;

  always_comb begin
    s2_hot_req                = '0;
    s2_hot_req.req.tag        = s2_r.op.req.tag;
    s2_hot_req.req.tenant     = s2_r.op.req.tenant;
    s2_hot_req.req.write      = s2_r.op.req.write;
    s2_hot_req.req.hpn        = s2_r.op.hpn;
    s2_hot_req.req.first_line = s2_r.op.req.first_line;
    s2_hot_req.req.last_line  = s2_r.op.req.last_line;
    s2_hot_req.req.buf_base   = s2_r.op.req.buf_base;
    s2_hot_req.err            = s2_r.err;
    s2_hot_req.entry          = s2_r.err ? '0 : s2_entry;
  end

  // Answer queues, one per tenant
  // A tenant has at most HOST_CAP lookups outstanding, so its queue never fills. The heads of
  // the tenants with room in the hot unit take turns, and a tenant without room is passed over,
  // so its turn goes to the others. The room flags are a cycle old, so an answer can still be
  // refused, and it is then withdrawn for the next tenant's.
  logic [NUM_TENANTS-1:0] out_in_ready;
  logic [NUM_TENANTS-1:0] out_valid;
  logic [NUM_TENANTS-1:0] out_req;
  hot_req_t [NUM_TENANTS-1:0] out_data;
  logic [NUM_TENANTS-1:0] out_grant;
  logic [TENANT_W-1:0] out_pick;
  logic out_any;

  // The queue counts are not needed, because HOST_CAP bounds each queue.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_out
    imc_fifo #(
        .WIDTH($bits(hot_req_t)),
        .DEPTH(HOST_CAP)
    ) u_out_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s2_host && s2_r.op.req.tenant == TENANT_W'(tenant)),
        .o_ready(out_in_ready[tenant]),
        .i_data (s2_hot_req),
        .o_valid(out_valid[tenant]),
        .i_ready(out_grant[tenant] && i_hot_ready && i_rst_n),
        .o_data (out_data[tenant]),
        .o_count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_req = out_valid & i_hot_room;

  imc_rr_arb #(
      .N(NUM_TENANTS)
  ) u_out_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (out_req),
      .i_take     (out_any),
      .o_valid    (out_any),
      .o_grant    (out_grant),
      .o_grant_idx(out_pick)
  );

  assign o_hot = out_data[out_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_upd_rsp_valid_r <= 1'b0;
      job_upd_rsp_valid_r <= 1'b0;
      job_entry_valid_r   <= 1'b0;
    end else begin
      hot_upd_rsp_valid_r <= s2_hot_upd;
      job_upd_rsp_valid_r <= s2_job_upd;
      job_entry_valid_r   <= s2_job_lookup;
    end
  end

  // Registered valids are held off in the first cycle of a reset too, so nothing leaves the
  // unit while it is in reset
  assign o_hot_valid         = out_any && i_rst_n;
  assign o_hot_upd_rsp_valid = hot_upd_rsp_valid_r && i_rst_n;
  assign o_job_upd_rsp_valid = job_upd_rsp_valid_r && i_rst_n;
  assign o_job_entry_valid   = job_entry_valid_r && i_rst_n;
  assign o_mem_rd_valid      = i_rst_n ? mem_rd_valid : '0;
  assign o_mem_wr_valid      = mem_wr_valid && i_rst_n;
  assign o_mem_wdata_valid   = mem_wdata_valid && i_rst_n;

  always_ff @(posedge i_clk) begin
    o_hot_upd_rsp.tag      <= s2_r.op.req.tag;
    o_hot_upd_rsp.err      <= s2_r.err;
    o_hot_upd_rsp.overflow <= !s2_r.err && upd_overflow;
    o_hot_upd_rsp.exc_idx  <= upd_exc_idx;
    o_job_upd_rsp          <= '0;
    o_job_upd_rsp.tag      <= s2_r.op.req.tag;
    o_job_entry.job        <= LOOKUP_ID_W'(s2_r.op.req.tag);
    o_job_entry.hit        <= !s2_r.err && !s2_r.use_mshr_data && !s2_r.op.replay;
    o_job_entry.err        <= s2_r.err;
    o_job_entry.entry      <= s2_r.err ? '0 : s2_entry;
  end

  // S3 write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && s2_r.write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_r.write) begin
      s3_bank_r <= s2_r.bank;
      s3_row_r  <= s2_r.row;
      case (s2_r.op.req.kind)
        OP_JOB_UPD: s3_data_r <= commit_entry;
        OP_FILL:    s3_data_r <= mshr_data;
        default:    s3_data_r <= updated_entry;
      endcase
    end
  end

  //--------------------------------------------------------------------------------------------
  // Status
  //--------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_meta_err <= 1'b0;
    end else begin
      o_meta_err <= fill_err || write_err;
    end
  end

  assign o_idle = issue_quiet && pipe_empty && !mshr_busy && wb_empty && !o_hot_valid;

  // Assertions
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_host |-> out_in_ready[s2_r.op.req.tenant]);
  a_one_tree_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({mshr_new, mshr_append}));
  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_r.replay && !mshr_look_err && !tag_hit |->
    s1_r.req.kind == OP_JOB_LOOKUP && s1_r.req.noalloc);
  a_no_hot_entry_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hot_upd_valid |-> i_hot_upd.op != UPD_WRITE_ENTRY);

endmodule
