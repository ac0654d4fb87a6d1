// One migration buffer and the sequencer of the job that runs on it. Every job takes the page's
// hold and reads the entry again under it. A rewrite loads the page by the type it finds,
// answers its parked reads, merges its parked writes, picks the hot layout, and reserves,
// allocates, writes and commits it. A demotion loads a HOT page, compresses its four blocks and
// commits them as a COLD page if they are smaller and nothing waits on the page. Old chunks are
// freed only after the commit, and a failure gives back everything the job took. A job that frees
// old chunks without having allocated any first asks the allocator to close the control block.
module imc_migrate_job
  import imc_pkg::*;
  import imc_migrate_pkg::*;
#(
    parameter int JOB = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue
    input  logic                      i_start,
    input  logic                      i_start_demote,
    input  logic                      i_start_release,
    input  logic       [TENANT_W-1:0] i_start_tenant,
    input  logic       [   HPN_W-1:0] i_start_hpn,
    input  logic       [   TRK_W-1:0] i_start_head,
    input  logic       [ BLOCK_W-1:0] i_start_first_block,
    input  logic       [   TRK_W-1:0] i_tail,
    output logic                      o_busy,
    output logic                      o_demoting,
    output logic                      o_holding,
    output logic                      o_finish,
    output logic       [   TRK_W-1:0] o_info_tag,
    input  park_info_t                i_info,
    output logic                      o_relink,
    output logic       [   TRK_W-1:0] o_relink_tag,
    output logic       [   TRK_W-1:0] o_relink_next,
    output logic                      o_relink_tail,

    // Page lock
    output logic      o_hold_req_valid,
    input  logic      i_hold_req_ready,
    output hold_req_t o_hold_req,
    input  logic      i_hold_granted,
    input  logic      i_hold_waiting,
    output logic      o_hold_release,

    // Translation
    output logic           o_lookup_valid,
    input  logic           i_lookup_ready,
    output job_lookup_t    o_lookup,
    input  logic           i_entry_valid,
    // Only some fields of the answers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_entry_t     i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           o_upd_valid,
    input  logic           i_upd_ready,
    output entry_upd_t     o_upd,
    input  logic           i_upd_rsp_valid,
    // Only some fields of the answers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_upd_rsp_t i_upd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocator
    output logic       o_alloc_valid,
    input  logic       i_alloc_ready,
    output alloc_req_t o_alloc,
    input  logic       i_alloc_rsp_valid,
    // Only some fields of the answers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  alloc_rsp_t i_alloc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_image_flag,
    output logic       o_free_valid,
    input  logic       i_free_ready,
    output free_req_t  o_free,
    output logic       o_resv_valid,
    input  logic       i_resv_ready,
    output resv_req_t  o_resv,
    input  logic       i_resv_rsp_valid,
    input  logic       i_resv_rsp_ok,
    output logic       o_resv_end_valid,
    input  logic       i_resv_end_ready,

    // Write buffer
    output logic                o_wbuf_rd_valid,
    input  logic                i_wbuf_rd_ready,
    output logic [TENANT_W-1:0] o_wbuf_rd_tenant,
    output logic [   BUF_W-1:0] o_wbuf_rd_idx,
    input  logic                i_wbuf_rsp_valid,
    input  logic [  DATA_W-1:0] i_wbuf_rsp_data,
    input  logic [  STRB_W-1:0] i_wbuf_rsp_mask,

    // Read buffer
    output logic                o_rbuf_wr_valid,
    input  logic                i_rbuf_wr_ready,
    output logic [TENANT_W-1:0] o_rbuf_wr_tenant,
    output logic [   BUF_W-1:0] o_rbuf_wr_idx,
    output logic [  DATA_W-1:0] o_rbuf_wr_data,

    // Memory port
    output logic       o_mem_rd_valid,
    input  logic       i_mem_rd_ready,
    output mem_req_t   o_mem_rd,
    input  logic       i_rdata_valid,
    input  mem_rdata_t i_rdata,
    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_b_valid,
    input  mem_bresp_t i_b,

    // Cold codec lanes, while this buffer owns a direction
    output logic                                   o_dec_req,
    input  logic                                   i_dec_grant,
    output logic                                   o_dec_start,
    output logic [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] o_dec_len,
    output logic [NUM_BLOCKS-1:0]                  o_dec_in_valid,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_in_ready,
    output logic [NUM_BLOCKS-1:0]                  o_cmp_in_valid,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_in_ready,
    output logic [NUM_BLOCKS-1:0][     DATA_W-1:0] o_lane_in_data,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_out_valid,
    output logic [NUM_BLOCKS-1:0]                  o_dec_out_ready,
    input  logic [NUM_BLOCKS-1:0][     DATA_W-1:0] i_dec_out_data,
    input  logic [NUM_BLOCKS-1:0][            3:0] i_dec_out_index,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_done,
    input  logic [NUM_BLOCKS-1:0]                  i_dec_error,
    output logic                                   o_cmp_req,
    input  logic                                   i_cmp_grant,
    output logic                                   o_cmp_start,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_out_valid,
    output logic [NUM_BLOCKS-1:0]                  o_cmp_out_ready,
    input  logic [NUM_BLOCKS-1:0][     DATA_W-1:0] i_cmp_out_data,
    input  logic [NUM_BLOCKS-1:0][            3:0] i_cmp_out_index,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_done,
    input  logic [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] i_cmp_len,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_raw,
    input  logic [NUM_BLOCKS-1:0]                  i_cmp_zero,

    // Completions, with the counter events they carry
    output logic        o_done_valid,
    input  logic        i_done_ready,
    output req_done_t   o_done,
    output logic        o_done_err_memory,
    output logic        o_done_err_space,
    output job_events_t o_events,
    output logic        o_mig_err
);

  // The last B of a demotion's writes reaches write_done four cycles after its handshake at the
  // memory port, and a host handshake reaches waited_r two cycles after it. The commit decision
  // therefore reads waited_r as it stood two cycles earlier, so that exactly the requests whose
  // handshake is no later than that B stop the demotion.
  localparam int STOP_LAG = 2;

  typedef enum logic [4:0] {
    J_IDLE,
    J_HOLD_REQ,
    J_HOLD_WAIT,
    J_LOOKUP,
    J_ENTRY,
    J_LOAD,
    J_MERGE,
    J_CHOOSE,
    J_COMPRESS,
    J_RESV,
    J_RESV_WAIT,
    J_ALLOC,
    J_ALLOC_WAIT,
    J_WRITE,
    J_CLOSE,
    J_CLOSE_WAIT,
    J_COMMIT,
    J_COMMIT_WAIT,
    J_FREE_OLD,
    J_FREE_NEW,
    J_RESV_END,
    J_RELEASE,
    J_DONE,
    J_UNHOLD
  } job_state_e;

  job_state_e                                     state_r;
  job_state_e                                     state_nxt;
  logic                                           step_start_r;
  logic                                           demote_r;
  logic                                           release_r;
  logic        [TENANT_W-1:0]                     tenant_r;
  logic        [   HPN_W-1:0]                     hpn_r;
  logic        [   TRK_W-1:0]                     head_r;
  logic        [   BLOCK_W-1:0]                   first_block_r;
  logic        [   TRK_W-1:0]                     done_tag_r;
  entry_t                                         old_r;
  logic                                           old_cold_r;
  logic        [NUM_BLOCKS-1:0]                   old_mask_r;
  logic        [NUM_BLOCKS-1:0]                   need_new;
  logic        [NUM_BLOCKS-1:0]                   have_new_r;
  logic        [NUM_BLOCKS-1:0][CHUNK_PTR_W-1:0] new_ptr_r;
  logic        [   BLOCK_W-1:0]                   alloc_idx_r;
  logic                                           have_resv_r;
  logic                                           committed_r;
  logic                                           waited_r;
  logic        [  STOP_LAG-1:0]                   waited_late_r;
  logic                                           load_fin_r;
  logic                                           list_empty_r;
  logic                                           packed_r;
  fail_cause_e                                    fail_r;
  fail_cause_e                                    fail_nxt;

  // Sub-steps
  logic                                           load_cold;
  logic                                           hot_load_done;
  logic                                           hot_load_err;
  logic                                           cold_load_done;
  logic                                           cold_load_err;
  logic        [NUM_BLOCKS-1:0]                   cold_ready;
  logic                                           load_err;
  logic                                           answer_finished;
  logic                                           answer_stopped;
  logic                                           unlink;
  logic                                           unlink_head;
  logic        [   TRK_W-1:0]                     unlink_prev;
  logic        [   TRK_W-1:0]                     unlink_next;
  logic                                           unlink_tail;
  logic                                           merge_done;
  logic                                           choose_done;
  layout_t                                        layout;
  logic                                           compress_done;
  logic        [LINES_PER_PAGE-1:0]               cold_zero_map;
  logic        [NUM_BLOCKS-1:0][BLOCK_LEN_W-1:0] cold_len;
  logic                                           pack_done;
  logic                                           write_done;
  logic                                           write_err;

  assign load_cold = old_cold_r;
  assign load_err  = load_cold ? cold_load_err : hot_load_err;

  // Sizes
  logic [USAGE_W-1:0] new_bytes;
  logic [USAGE_W-1:0] cold_bytes;
  logic smaller;

  always_comb begin
    cold_bytes = '0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      cold_bytes += USAGE_W'(cold_chunk_bytes(cold_len[b]));
    end
  end

  assign smaller = cold_bytes < USAGE_W'(class_bytes(old_r.layout.hot.chunk_class));

  always_comb begin
    // A demotion always frees more than it takes, so it asks for no quota. Its allocations are
    // still charged by frame as they are made.
    if (demote_r) begin
      new_bytes = '0;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        need_new[b] = (cold_len[b] != '0);
      end
    end else begin
      new_bytes = layout.zero_page ? '0 : USAGE_W'(class_bytes(layout.cclass));
      need_new  = {3'b000, !layout.zero_page};
    end
  end

  // Chunks by index: the blocks of a COLD page, or index 0 for the chunk of a HOT page
  function automatic chunk_class_e block_class(input logic [BLOCK_LEN_W-1:0] len);
    return class_for_beats(7'(cold_beats(len)));
  endfunction

  logic [NUM_BLOCKS-1:0] alloc_left;
  logic [BLOCK_W-1:0] alloc_next;

  assign alloc_left = need_new & ~have_new_r;

  always_comb begin
    alloc_next = '0;
    for (int b = NUM_BLOCKS - 1; b >= 0; b--) begin
      if (alloc_left[b]) begin
        alloc_next = BLOCK_W'(b);
      end
    end
  end

  // New entries
  entry_t new_entry;

  always_comb begin
    new_entry = '0;
    if (demote_r) begin
      new_entry.ptype    = PAGE_COLD;
      new_entry.owner    = tenant_r;
      new_entry.zero_map = cold_zero_map;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        new_entry.layout.cold.block[b].len = cold_len[b];
        new_entry.layout.cold.block[b].ptr = (cold_len[b] != '0) ? new_ptr_r[b] : '0;
      end
    end else if (!layout.zero_page && !release_r) begin
      new_entry.ptype                  = PAGE_HOT;
      new_entry.owner                  = tenant_r;
      new_entry.zero_map               = layout.zero_map;
      new_entry.layout.hot.chunk_ptr   = new_ptr_r[0];
      new_entry.layout.hot.chunk_class = layout.cclass;
      new_entry.layout.hot.slot_size   = layout.slot_size;
      new_entry.layout.hot.exc_cap     = layout.exc_cap;
      new_entry.layout.hot.exc_count   = layout.exc_count;
      new_entry.layout.hot.exc_line    = layout.exc_line;
    end
  end

  // A stored entry that cannot be loaded fails the job like an error response
  logic entry_malformed;
  logic entry_chunks;

  always_comb begin
    entry_malformed = 1'b0;
    entry_chunks    = (i_entry.entry.ptype == PAGE_HOT);
    if (i_entry.entry.ptype == PAGE_COLD) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        entry_malformed |= !cold_len_valid(i_entry.entry.layout.cold.block[b].len);
        entry_chunks    |= (i_entry.entry.layout.cold.block[b].len != '0);
      end
    end
  end

  // A commit that frees old chunks without an allocation of the job's own must find the control
  // block closed, or an eviction could write the entry back into a restorable image. The flag
  // cannot rise while a job runs, because FLUSH and RESTORE wait for the jobs.
  logic close_release;
  logic close_unallocated;

  assign close_release     = entry_chunks && i_image_flag;
  assign close_unallocated = (old_mask_r != '0) && i_image_flag;

  // Sequence
  always_comb begin
    state_nxt = state_r;
    fail_nxt  = fail_r;
    case (state_r)
      J_IDLE: begin
        if (i_start) begin
          state_nxt = J_HOLD_REQ;
        end
      end
      J_HOLD_REQ: begin
        if (i_hold_req_ready) begin
          state_nxt = J_HOLD_WAIT;
        end
      end
      J_HOLD_WAIT: begin
        if (i_hold_granted) begin
          state_nxt = J_LOOKUP;
        end
      end
      J_LOOKUP: begin
        if (i_lookup_ready) begin
          state_nxt = J_ENTRY;
        end
      end
      J_ENTRY: begin
        if (i_entry_valid) begin
          if (i_entry.err || entry_malformed) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (demote_r && (i_entry.entry.ptype != PAGE_HOT ||
                                    i_entry.entry.owner != tenant_r)) begin
            fail_nxt  = FAIL_ABANDON;
            state_nxt = J_FREE_NEW;
          end else if (release_r) begin
            // A release commits the ZERO entry at once and leaves other tenants' pages alone
            if (i_entry.entry.ptype == PAGE_ZERO || i_entry.entry.owner != tenant_r) begin
              state_nxt = J_RESV_END;
            end else begin
              state_nxt = close_release ? J_CLOSE : J_COMMIT;
            end
          end else begin
            state_nxt = J_LOAD;
          end
        end
      end
      J_LOAD: begin
        if (!step_start_r && load_fin_r && (demote_r || answer_finished || answer_stopped)) begin
          if (load_err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (demote_r) begin
            if (waited_r) begin
              fail_nxt  = FAIL_ABANDON;
              state_nxt = J_FREE_NEW;
            end else begin
              state_nxt = J_COMPRESS;
            end
          end else begin
            state_nxt = J_MERGE;
          end
        end
      end
      J_MERGE: begin
        if (!step_start_r && merge_done) begin
          state_nxt = J_CHOOSE;
        end
      end
      J_CHOOSE: begin
        if (!step_start_r && choose_done) begin
          state_nxt = J_RESV;
        end
      end
      J_COMPRESS: begin
        if (!step_start_r && compress_done) begin
          if (!smaller || waited_r) begin
            fail_nxt  = FAIL_ABANDON;
            state_nxt = J_FREE_NEW;
          end else begin
            state_nxt = J_RESV;
          end
        end
      end
      J_RESV: begin
        if (i_resv_ready) begin
          state_nxt = J_RESV_WAIT;
        end
      end
      J_RESV_WAIT: begin
        if (i_resv_rsp_valid) begin
          if (!i_resv_rsp_ok) begin
            fail_nxt  = demote_r ? FAIL_ABANDON : FAIL_SPACE;
            state_nxt = J_FREE_NEW;
          end else if (need_new == '0) begin
            state_nxt = close_unallocated ? J_CLOSE : J_COMMIT;
          end else begin
            state_nxt = J_ALLOC;
          end
        end
      end
      J_ALLOC: begin
        if (i_alloc_ready) begin
          state_nxt = J_ALLOC_WAIT;
        end
      end
      J_ALLOC_WAIT: begin
        if (i_alloc_rsp_valid) begin
          if (i_alloc_rsp.err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (!i_alloc_rsp.ok) begin
            fail_nxt  = demote_r ? FAIL_ABANDON : FAIL_SPACE;
            state_nxt = J_FREE_NEW;
          end else if ((alloc_left & ~(NUM_BLOCKS'(1) << alloc_idx_r)) != '0) begin
            state_nxt = J_ALLOC;
          end else begin
            state_nxt = J_WRITE;
          end
        end
      end
      J_WRITE: begin
        if (!step_start_r && packed_r && write_done) begin
          if (write_err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (demote_r && waited_late_r[STOP_LAG-1]) begin
            fail_nxt  = FAIL_ABANDON;
            state_nxt = J_FREE_NEW;
          end else begin
            state_nxt = J_COMMIT;
          end
        end
      end
      J_CLOSE: begin
        if (i_alloc_ready) begin
          state_nxt = J_CLOSE_WAIT;
        end
      end
      J_CLOSE_WAIT: begin
        if (i_alloc_rsp_valid) begin
          if (i_alloc_rsp.ok) begin
            state_nxt = J_COMMIT;
          end else begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end
        end
      end
      J_COMMIT: begin
        if (i_upd_ready) begin
          state_nxt = J_COMMIT_WAIT;
        end
      end
      J_COMMIT_WAIT: begin
        if (i_upd_rsp_valid) begin
          if (i_upd_rsp.err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (old_mask_r != '0) begin
            state_nxt = J_FREE_OLD;
          end else begin
            state_nxt = J_RESV_END;
          end
        end
      end
      J_FREE_OLD: begin
        if (i_free_ready && $onehot(old_mask_r)) begin
          state_nxt = J_RESV_END;
        end
      end
      J_FREE_NEW: begin
        if (have_new_r == '0 || (i_free_ready && $onehot(have_new_r))) begin
          state_nxt = J_RESV_END;
        end
      end
      J_RESV_END: begin
        if (!have_resv_r || i_resv_end_ready) begin
          state_nxt = J_RELEASE;
        end
      end
      J_RELEASE: begin
        state_nxt = list_empty_r ? J_UNHOLD : J_DONE;
      end
      J_DONE: begin
        if (i_done_ready && done_tag_r == i_tail) begin
          state_nxt = J_UNHOLD;
        end
      end
      J_UNHOLD: begin
        if (!i_hold_granted) begin
          state_nxt = J_IDLE;
        end
      end
      default: begin
        state_nxt = J_IDLE;
      end
    endcase
  end

  // Lowest chunk of a mask
  function automatic logic [BLOCK_W-1:0] lowest(input logic [NUM_BLOCKS-1:0] mask);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (mask[b]) return BLOCK_W'(b);
    end
    return '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= J_IDLE;
      step_start_r <= 1'b0;
      fail_r       <= FAIL_NONE;
      have_new_r   <= '0;
      have_resv_r  <= 1'b0;
      committed_r  <= 1'b0;
      waited_r      <= 1'b0;
      waited_late_r <= '0;
      load_fin_r    <= 1'b0;
      list_empty_r <= 1'b0;
      packed_r     <= 1'b0;
      old_cold_r   <= 1'b0;
      old_mask_r   <= '0;
    end else begin
      state_r      <= state_nxt;
      step_start_r <= (state_nxt != state_r);
      fail_r       <= fail_nxt;
      if (i_hold_waiting && o_holding) begin
        waited_r <= 1'b1;
      end
      waited_late_r <= {waited_late_r[STOP_LAG-2:0], waited_r};
      if (state_r == J_IDLE) begin
        list_empty_r <= i_start_demote || i_start_release;
      end else if (unlink && unlink_head && unlink_tail) begin
        list_empty_r <= 1'b1;
      end
      case (state_r)
        J_IDLE: begin
          fail_r       <= FAIL_NONE;
          have_new_r   <= '0;
          have_resv_r  <= 1'b0;
          committed_r   <= 1'b0;
          waited_r      <= 1'b0;
          waited_late_r <= '0;
          old_cold_r    <= 1'b0;
          old_mask_r   <= '0;
        end
        J_ENTRY: begin
          if (i_entry_valid) begin
            old_cold_r <= (i_entry.entry.ptype == PAGE_COLD);
            old_mask_r <= '0;
            if (i_entry.entry.ptype == PAGE_HOT) begin
              old_mask_r <= 4'b0001;
            end else if (i_entry.entry.ptype == PAGE_COLD) begin
              for (int b = 0; b < NUM_BLOCKS; b++) begin
                old_mask_r[b] <= (i_entry.entry.layout.cold.block[b].len != '0);
              end
            end
          end
        end
        J_LOAD: begin
          if (step_start_r) begin
            load_fin_r <= 1'b0;
          end else if (load_cold ? cold_load_done : hot_load_done) begin
            load_fin_r <= 1'b1;
          end
        end
        J_RESV_WAIT: begin
          if (i_resv_rsp_valid && i_resv_rsp_ok) begin
            have_resv_r <= 1'b1;
          end
        end
        J_ALLOC_WAIT: begin
          if (i_alloc_rsp_valid && i_alloc_rsp.ok) begin
            have_new_r[alloc_idx_r] <= 1'b1;
          end
        end
        J_WRITE: begin
          if (step_start_r) begin
            packed_r <= demote_r;
          end else if (!packed_r && pack_done) begin
            packed_r <= 1'b1;
          end
        end
        J_COMMIT_WAIT: begin
          if (i_upd_rsp_valid && !i_upd_rsp.err) begin
            committed_r <= 1'b1;
            have_new_r  <= '0;
          end
        end
        J_FREE_OLD: begin
          if (i_free_ready) begin
            old_mask_r[lowest(old_mask_r)] <= 1'b0;
          end
        end
        J_FREE_NEW: begin
          if (i_free_ready) begin
            have_new_r[lowest(have_new_r)] <= 1'b0;
          end
        end
        J_RESV_END: begin
          if (i_resv_end_ready) begin
            have_resv_r <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // The tenant names the job's counter events, which the engine sums per tenant over both
  // buffers, so a buffer that never ran a job must still name a known tenant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tenant_r <= '0;
    end else if (state_r == J_IDLE && i_start) begin
      tenant_r <= i_start_tenant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unlink && unlink_head) begin
      head_r <= unlink_next;
    end
    if (state_r == J_IDLE && i_start) begin
      demote_r     <= i_start_demote;
      release_r    <= i_start_release;
      hpn_r        <= i_start_hpn;
      head_r       <= i_start_head;
      first_block_r <= i_start_first_block;
    end
    if (state_r == J_ENTRY && i_entry_valid) begin
      old_r <= i_entry.entry;
    end
    if (state_r == J_ALLOC && i_alloc_ready) begin
      alloc_idx_r <= alloc_next;
    end
    if (state_r == J_ALLOC_WAIT && i_alloc_rsp_valid) begin
      new_ptr_r[alloc_idx_r] <= i_alloc_rsp.ptr;
    end
    if (state_r == J_RELEASE) begin
      done_tag_r <= head_r;
    end else if (state_r == J_DONE && i_done_ready) begin
      done_tag_r <= i_info.next;
    end
  end

  // Requests
  assign o_busy            = (state_r != J_IDLE);
  assign o_demoting        = (state_r != J_IDLE) && demote_r;
  assign o_holding         = (state_r > J_HOLD_WAIT);
  assign o_finish          = (state_r == J_UNHOLD) && !i_hold_granted;

  assign o_hold_req_valid  = (state_r == J_HOLD_REQ);
  assign o_hold_req.job    = JOB_W'(JOB);
  assign o_hold_req.tenant = tenant_r;
  assign o_hold_req.hpn    = hpn_r;
  assign o_hold_release    = (state_r == J_RELEASE);

  assign o_lookup_valid    = (state_r == J_LOOKUP);
  assign o_lookup.job      = LOOKUP_ID_W'(JOB);
  assign o_lookup.noalloc  = 1'b0;
  assign o_lookup.tenant   = tenant_r;
  assign o_lookup.hpn      = hpn_r;

  assign o_upd_valid       = (state_r == J_COMMIT);
  assign o_upd.tag         = TRK_W'(JOB);
  assign o_upd.op          = UPD_WRITE_ENTRY;
  assign o_upd.tenant      = tenant_r;
  assign o_upd.hpn         = hpn_r;
  assign o_upd.line        = '0;
  assign o_upd.entry       = new_entry;

  assign o_resv_valid      = (state_r == J_RESV);
  assign o_resv.job        = JOB_W'(JOB);
  assign o_resv.tenant     = tenant_r;
  assign o_resv.alloc_bytes = new_bytes;
  assign o_resv_end_valid  = (state_r == J_RESV_END) && have_resv_r;

  assign o_alloc_valid     = (state_r == J_ALLOC) || (state_r == J_CLOSE);
  assign o_alloc.close     = (state_r == J_CLOSE);
  assign o_alloc.job       = JOB_W'(JOB);
  assign o_alloc.tenant    = tenant_r;
  assign o_alloc.cclass    = demote_r ? block_class(cold_len[alloc_next]) : layout.cclass;

  logic [BLOCK_W-1:0] free_old_idx;
  logic [BLOCK_W-1:0] free_new_idx;

  assign free_old_idx = lowest(old_mask_r);
  assign free_new_idx = lowest(have_new_r);

  always_comb begin
    o_free_valid = 1'b0;
    o_free       = '0;
    if (state_r == J_FREE_OLD) begin
      o_free_valid  = 1'b1;
      o_free.tenant = old_r.owner;
      if (old_r.ptype == PAGE_COLD) begin
        o_free.cclass = block_class(old_r.layout.cold.block[free_old_idx].len);
        o_free.ptr    = old_r.layout.cold.block[free_old_idx].ptr;
      end else begin
        o_free.cclass = old_r.layout.hot.chunk_class;
        o_free.ptr    = old_r.layout.hot.chunk_ptr;
      end
    end else if (state_r == J_FREE_NEW && have_new_r != '0) begin
      o_free_valid  = 1'b1;
      o_free.tenant = tenant_r;
      o_free.cclass = demote_r ? block_class(cold_len[free_new_idx]) : layout.cclass;
      o_free.ptr    = new_ptr_r[free_new_idx];
    end
  end

  // Completions
  logic [TRK_W-1:0] answer_info_tag;
  logic [TRK_W-1:0] merge_info_tag;
  logic answer_done_valid;
  logic [TRK_W-1:0] answer_done_tag;
  logic end_done_valid;
  assign end_done_valid = (state_r == J_DONE);

  // An answered read leaves the park list, so the merge and the last walk never read its
  // record, which a new park may already have taken over
  assign o_relink      = unlink && !unlink_head;
  assign o_relink_tag  = unlink_prev;
  assign o_relink_next = unlink_next;
  assign o_relink_tail = unlink && unlink_tail;

  always_comb begin
    case (state_r)
      J_LOAD:  o_info_tag = answer_info_tag;
      J_DONE:  o_info_tag = done_tag_r;
      default: o_info_tag = merge_info_tag;
    endcase
  end

  always_comb begin
    o_done = '0;
    if (state_r == J_LOAD) begin
      o_done_valid = answer_done_valid;
      o_done.tag   = answer_done_tag;
      o_done.resp  = RESP_OKAY;
    end else begin
      o_done_valid = end_done_valid;
      o_done.tag   = done_tag_r;
      o_done.resp  = (committed_r && i_info.write) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign o_done_err_memory = end_done_valid && !committed_r && (fail_r == FAIL_MEMORY);
  assign o_done_err_space  = end_done_valid && !committed_r && (fail_r == FAIL_SPACE);
  assign o_mig_err         = (fail_nxt == FAIL_MEMORY) && (fail_r != FAIL_MEMORY);

  always_comb begin
    o_events = '0;
    if (o_hold_release) begin
      o_events.promotion      = committed_r && old_cold_r && !demote_r && !release_r;
      o_events.relayout       = committed_r && !demote_r && !release_r && (old_r.ptype == PAGE_HOT);
      o_events.promo_skipped  = (fail_r == FAIL_SPACE) && old_cold_r;
      o_events.released       = committed_r && release_r;
      o_events.release_end    = release_r;
      o_events.demotion       = committed_r && demote_r;
      o_events.demo_abandoned = demote_r && (fail_r == FAIL_ABANDON);
      o_events.job_error      = (fail_r == FAIL_MEMORY);
    end
  end

  // Buffer ports
  logic              buf_rd_en;
  logic [ ROW_W-1:0] buf_rd_addr;
  logic [DATA_W-1:0] buf_rd_data;
  logic              buf_wr_en;
  logic [ ROW_W-1:0] buf_wr_addr;
  logic [DATA_W-1:0] buf_wr_data;

  logic              load_rd_en;
  logic [LINE_W-1:0] load_rd_addr;
  logic              load_wr_en;
  logic [LINE_W-1:0] load_wr_addr;
  logic [DATA_W-1:0] load_wr_data;
  logic              cold_rd_en;
  logic [ ROW_W-1:0] cold_rd_addr;
  logic              cold_wr_en;
  logic [ ROW_W-1:0] cold_wr_addr;
  logic [DATA_W-1:0] cold_wr_data;
  logic              answer_rd_en;
  logic [LINE_W-1:0] answer_rd_addr;
  logic              merge_rd_en;
  logic [LINE_W-1:0] merge_rd_addr;
  logic              merge_wr_en;
  logic [LINE_W-1:0] merge_wr_addr;
  logic [DATA_W-1:0] merge_wr_data;
  logic              choose_rd_en;
  logic [LINE_W-1:0] choose_rd_addr;
  logic              compress_rd_en;
  logic [LINE_W-1:0] compress_rd_addr;
  logic              compress_wr_en;
  logic [ ROW_W-1:0] compress_wr_addr;
  logic [DATA_W-1:0] compress_wr_data;
  logic              pack_rd_en;
  logic [LINE_W-1:0] pack_rd_addr;
  logic              pack_wr_en;
  logic [ ROW_W-1:0] pack_wr_addr;
  logic [DATA_W-1:0] pack_wr_data;
  logic              write_rd_en;
  logic [ ROW_W-1:0] write_rd_addr;

  always_comb begin
    buf_rd_en   = 1'b0;
    buf_rd_addr = '0;
    buf_wr_en   = 1'b0;
    buf_wr_addr = '0;
    buf_wr_data = '0;
    case (state_r)
      J_LOAD: begin
        if (answer_rd_en) begin
          buf_rd_en   = 1'b1;
          buf_rd_addr = ROW_W'(answer_rd_addr);
        end else if (load_cold) begin
          buf_rd_en   = cold_rd_en;
          buf_rd_addr = cold_rd_addr;
        end else begin
          buf_rd_en   = load_rd_en;
          buf_rd_addr = ROW_W'(load_rd_addr);
        end
        if (load_cold) begin
          buf_wr_en   = cold_wr_en;
          buf_wr_addr = cold_wr_addr;
          buf_wr_data = cold_wr_data;
        end else begin
          buf_wr_en   = load_wr_en;
          buf_wr_addr = ROW_W'(load_wr_addr);
          buf_wr_data = load_wr_data;
        end
      end
      J_MERGE: begin
        buf_rd_en   = merge_rd_en;
        buf_rd_addr = ROW_W'(merge_rd_addr);
        buf_wr_en   = merge_wr_en;
        buf_wr_addr = ROW_W'(merge_wr_addr);
        buf_wr_data = merge_wr_data;
      end
      J_CHOOSE: begin
        buf_rd_en   = choose_rd_en;
        buf_rd_addr = ROW_W'(choose_rd_addr);
      end
      J_COMPRESS: begin
        buf_rd_en   = compress_rd_en;
        buf_rd_addr = ROW_W'(compress_rd_addr);
        buf_wr_en   = compress_wr_en;
        buf_wr_addr = compress_wr_addr;
        buf_wr_data = compress_wr_data;
      end
      J_WRITE: begin
        if (packed_r) begin
          buf_rd_en   = write_rd_en;
          buf_rd_addr = write_rd_addr;
        end else begin
          buf_rd_en   = pack_rd_en;
          buf_rd_addr = ROW_W'(pack_rd_addr);
          buf_wr_en   = pack_wr_en;
          buf_wr_addr = pack_wr_addr;
          buf_wr_data = pack_wr_data;
        end
      end
      default: begin
      end
    endcase
  end

  imc_ram_1r1w #(
      .DEPTH(BUF_ROWS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (buf_wr_en),
      .i_wr_addr(buf_wr_addr),
      .i_wr_data(buf_wr_data),
      .i_wr_mask({DATA_W{1'b1}}),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data)
  );

  // Memory port, by step
  logic       load_rd_valid;
  mem_req_t   load_rd;
  logic       cold_rd_valid;
  mem_req_t   cold_rd;

  assign o_mem_rd_valid = load_cold ? cold_rd_valid : load_rd_valid;
  assign o_mem_rd       = load_cold ? cold_rd : load_rd;

  // Page load
  imc_migrate_load #(
      .JOB(JOB)
  ) u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (step_start_r && state_r == J_LOAD && !load_cold),
      .i_entry       (old_r),
      .i_tenant      (tenant_r),
      .o_done        (hot_load_done),
      .o_err         (hot_load_err),
      .o_mem_rd_valid(load_rd_valid),
      .i_mem_rd_ready(i_mem_rd_ready && !load_cold),
      .o_mem_rd      (load_rd),
      .i_rdata_valid (i_rdata_valid && !load_cold),
      .i_rdata       (i_rdata),
      .o_rd_en       (load_rd_en),
      .o_rd_addr     (load_rd_addr),
      .i_rd_data     (buf_rd_data),
      .o_wr_en       (load_wr_en),
      .o_wr_addr     (load_wr_addr),
      .o_wr_data     (load_wr_data)
  );

  // Feed registers of the codec lanes, used by the cold load or the compression
  logic                  feed_issue;
  logic [   BLOCK_W-1:0] feed_lane;
  logic [   BLOCK_W-1:0] cold_feed_lane;
  logic [   BLOCK_W-1:0] compress_feed_lane;
  logic [NUM_BLOCKS-1:0] feed_can_issue;
  logic [NUM_BLOCKS-1:0] feed_valid;
  logic [NUM_BLOCKS-1:0] feed_ready;

  assign feed_issue = (state_r == J_LOAD && load_cold && cold_rd_en && !answer_rd_en) ||
                      (state_r == J_COMPRESS && compress_rd_en);
  assign feed_lane  = (state_r == J_COMPRESS) ? compress_feed_lane : cold_feed_lane;
  assign feed_ready = demote_r ? i_cmp_in_ready : i_dec_in_ready;

  imc_migrate_feed u_feed (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_issue     (feed_issue),
      .i_issue_lane(feed_lane),
      .i_rd_data   (buf_rd_data),
      .o_can_issue (feed_can_issue),
      .o_valid     (feed_valid),
      .o_data      (o_lane_in_data),
      .i_ready     (feed_ready)
  );

  assign o_dec_in_valid = demote_r ? '0 : feed_valid;
  assign o_cmp_in_valid = demote_r ? feed_valid : '0;

  imc_migrate_cold_load #(
      .JOB(JOB)
  ) u_cold_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (step_start_r && state_r == J_LOAD && load_cold),
      .i_entry         (old_r),
      .i_first_block   (first_block_r),
      .i_tenant        (tenant_r),
      .o_done          (cold_load_done),
      .o_err           (cold_load_err),
      .o_block_ready   (cold_ready),
      .o_mem_rd_valid  (cold_rd_valid),
      .i_mem_rd_ready  (i_mem_rd_ready && load_cold),
      .o_mem_rd        (cold_rd),
      .i_rdata_valid   (i_rdata_valid && load_cold),
      .i_rdata         (i_rdata),
      .o_rd_en         (cold_rd_en),
      .o_rd_addr       (cold_rd_addr),
      .i_rd_block      (answer_rd_en),
      .o_feed_lane     (cold_feed_lane),
      .i_feed_can_issue(feed_can_issue),
      .o_wr_en         (cold_wr_en),
      .o_wr_addr       (cold_wr_addr),
      .o_wr_data       (cold_wr_data),
      .o_dec_req       (o_dec_req),
      .i_dec_grant     (i_dec_grant),
      .o_dec_start     (o_dec_start),
      .o_dec_len       (o_dec_len),
      .i_dec_out_valid (i_dec_out_valid),
      .o_dec_out_ready (o_dec_out_ready),
      .i_dec_out_data  (i_dec_out_data),
      .i_dec_out_index (i_dec_out_index),
      .i_dec_done      (i_dec_done),
      .i_dec_error     (i_dec_error)
  );

  // Parked reads, answered as their blocks become ready
  logic [NUM_BLOCKS-1:0] block_ready;

  assign block_ready = load_cold ? cold_ready : {NUM_BLOCKS{load_fin_r && !hot_load_err}};

  imc_migrate_answer u_answer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (step_start_r && state_r == J_LOAD && !demote_r),
      .i_head          (head_r),
      .i_tail          (i_tail),
      .i_block_ready   (block_ready),
      .i_load_done     (load_fin_r),
      .o_finished      (answer_finished),
      .o_stopped       (answer_stopped),
      .o_info_tag      (answer_info_tag),
      .i_info          (i_info),
      .o_rd_en         (answer_rd_en),
      .o_rd_addr       (answer_rd_addr),
      .i_rd_data       (buf_rd_data),
      .o_rbuf_wr_valid (o_rbuf_wr_valid),
      .i_rbuf_wr_ready (i_rbuf_wr_ready),
      .o_rbuf_wr_tenant(o_rbuf_wr_tenant),
      .o_rbuf_wr_idx   (o_rbuf_wr_idx),
      .o_rbuf_wr_data  (o_rbuf_wr_data),
      .o_done_valid    (answer_done_valid),
      .i_done_ready    (i_done_ready && state_r == J_LOAD),
      .o_done_tag      (answer_done_tag),
      .o_unlink        (unlink),
      .o_unlink_head   (unlink_head),
      .o_unlink_prev   (unlink_prev),
      .o_unlink_next   (unlink_next),
      .o_unlink_tail   (unlink_tail)
  );

  imc_migrate_merge u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (step_start_r && state_r == J_MERGE && !list_empty_r),
      .i_head          (head_r),
      .i_tail          (i_tail),
      .o_done          (merge_done),
      .o_info_tag      (merge_info_tag),
      .i_info          (i_info),
      .o_wbuf_rd_valid (o_wbuf_rd_valid),
      .i_wbuf_rd_ready (i_wbuf_rd_ready),
      .o_wbuf_rd_tenant(o_wbuf_rd_tenant),
      .o_wbuf_rd_idx   (o_wbuf_rd_idx),
      .i_wbuf_rsp_valid(i_wbuf_rsp_valid),
      .i_wbuf_rsp_data (i_wbuf_rsp_data),
      .i_wbuf_rsp_mask (i_wbuf_rsp_mask),
      .o_rd_en         (merge_rd_en),
      .o_rd_addr       (merge_rd_addr),
      .i_rd_data       (buf_rd_data),
      .o_wr_en         (merge_wr_en),
      .o_wr_addr       (merge_wr_addr),
      .o_wr_data       (merge_wr_data)
  );

  // Shared encoder, used by the chooser and then by the packing. Its input is registered
  // because the macro's late read data and the encoder's first-stage subtracts do not fit one
  // cycle at the slow corner.
  logic                 choose_enc_valid;
  logic [ENC_TAG_W-1:0] choose_enc_tag;
  logic                 pack_enc_valid;
  logic [ENC_TAG_W-1:0] pack_enc_tag;
  logic                 enc_valid;
  logic [ENC_TAG_W-1:0] enc_tag;
  logic                 enc_zero;
  logic                 enc_fits16;
  logic                 enc_fits32;
  logic [        255:0] enc_slot;
  logic [   DATA_W-1:0] enc_line;
  logic                 enc_in_valid_r;
  logic [ENC_TAG_W-1:0] enc_in_tag_r;
  logic [   DATA_W-1:0] enc_in_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_in_valid_r <= 1'b0;
    end else begin
      enc_in_valid_r <= choose_enc_valid || pack_enc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    enc_in_tag_r  <= choose_enc_valid ? choose_enc_tag : pack_enc_tag;
    enc_in_line_r <= buf_rd_data;
  end

  imc_hot_enc #(
      .TAG_W(ENC_TAG_W)
  ) u_enc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (enc_in_valid_r),
      .i_tag      (enc_in_tag_r),
      .i_line     (enc_in_line_r),
      .o_valid    (enc_valid),
      .o_tag      (enc_tag),
      .o_zero     (enc_zero),
      .o_fits16   (enc_fits16),
      .o_fits32   (enc_fits32),
      .o_slot16_32(enc_slot),
      .o_line     (enc_line)
  );

  imc_migrate_choose u_choose (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (step_start_r && state_r == J_CHOOSE),
      .o_done      (choose_done),
      .o_layout    (layout),
      .o_rd_en     (choose_rd_en),
      .o_rd_addr   (choose_rd_addr),
      .o_enc_valid (choose_enc_valid),
      .o_enc_tag   (choose_enc_tag),
      .i_enc_valid (enc_valid && state_r == J_CHOOSE),
      .i_enc_tag   (enc_tag),
      .i_enc_zero  (enc_zero),
      .i_enc_fits16(enc_fits16),
      .i_enc_fits32(enc_fits32)
  );

  imc_migrate_compress u_compress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (step_start_r && state_r == J_COMPRESS),
      .o_done          (compress_done),
      .o_zero_map      (cold_zero_map),
      .o_len           (cold_len),
      .o_rd_en         (compress_rd_en),
      .o_rd_addr       (compress_rd_addr),
      .i_rd_data       (buf_rd_data),
      .o_feed_lane     (compress_feed_lane),
      .i_feed_can_issue(feed_can_issue),
      .o_wr_en         (compress_wr_en),
      .o_wr_addr       (compress_wr_addr),
      .o_wr_data       (compress_wr_data),
      .o_cmp_req       (o_cmp_req),
      .i_cmp_grant     (i_cmp_grant),
      .o_cmp_start     (o_cmp_start),
      .i_cmp_out_valid (i_cmp_out_valid),
      .o_cmp_out_ready (o_cmp_out_ready),
      .i_cmp_out_data  (i_cmp_out_data),
      .i_cmp_out_index (i_cmp_out_index),
      .i_cmp_done      (i_cmp_done),
      .i_cmp_len       (i_cmp_len),
      .i_cmp_raw       (i_cmp_raw),
      .i_cmp_zero      (i_cmp_zero)
  );

  imc_migrate_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (step_start_r && state_r == J_WRITE && !demote_r),
      .i_layout   (layout),
      .o_done     (pack_done),
      .o_rd_en    (pack_rd_en),
      .o_rd_addr  (pack_rd_addr),
      .o_enc_valid(pack_enc_valid),
      .o_enc_tag  (pack_enc_tag),
      .i_enc_valid(enc_valid && state_r == J_WRITE),
      .i_enc_tag  (enc_tag),
      .i_enc_slot (enc_slot),
      .i_enc_line (enc_line),
      .o_wr_en    (pack_wr_en),
      .o_wr_addr  (pack_wr_addr),
      .o_wr_data  (pack_wr_data)
  );

  // Write-out segments: the hot chunk, or the block chunks of a demotion in block order
  segment_t [NUM_BLOCKS-1:0] segments;
  logic [LINES_PER_PAGE-1:0] unstored;

  always_comb begin
    int count;
    segments = '0;
    count = 0;
    if (demote_r) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (cold_len[b] != '0) begin
          segments[count].ptr   = new_ptr_r[b];
          segments[count].beats = 7'(cold_beats(cold_len[b]));
          segments[count].row   = ROW_W'(STAGE_BASE) + {BLOCK_W'(b), 4'd0};
          count++;
        end
      end
    end else begin
      segments[0].ptr   = new_ptr_r[0];
      segments[0].beats = slot_beats(layout.slot_size) + 7'(layout.exc_count);
      segments[0].row   = ROW_W'(STAGE_BASE);
    end
  end

  always_comb begin
    unstored = layout.zero_map;
    for (int k = 0; k < MAX_EXC; k++) begin
      if (EXC_COUNT_W'(k) < layout.exc_count) begin
        unstored[layout.exc_line[k]] = 1'b1;
      end
    end
  end

  imc_migrate_write #(
      .JOB(JOB)
  ) u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (state_r == J_WRITE && !step_start_r && !packed_r && pack_done ||
                         step_start_r && state_r == J_WRITE && demote_r),
      .i_segments       (segments),
      .i_hot            (!demote_r),
      .i_slot_size      (layout.slot_size),
      .i_unstored       (unstored),
      .i_tenant         (tenant_r),
      .o_done           (write_done),
      .o_err            (write_err),
      .o_rd_en          (write_rd_en),
      .o_rd_addr        (write_rd_addr),
      .i_rd_data        (buf_rd_data),
      .o_mem_wr_valid   (o_mem_wr_valid),
      .i_mem_wr_ready   (i_mem_wr_ready),
      .o_mem_wr         (o_mem_wr),
      .o_mem_wdata_valid(o_mem_wdata_valid),
      .i_mem_wdata_ready(i_mem_wdata_ready),
      .o_mem_wdata      (o_mem_wdata),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b)
  );

  // Assertions
  a_entry_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_valid |-> state_r == J_ENTRY);
  a_alloc_rsp_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rsp_valid |-> state_r == J_ALLOC_WAIT || state_r == J_CLOSE_WAIT);
  a_close_unallocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && o_alloc.close |-> have_new_r == '0 && !committed_r);
  a_resv_rsp_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resv_rsp_valid |-> state_r == J_RESV_WAIT);
  a_upd_rsp_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_rsp_valid |-> state_r == J_COMMIT_WAIT);
  a_commit_after_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> write_done);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_release |=> !o_hold_release);
  a_no_chunk_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == J_RELEASE |-> have_new_r == '0 && !have_resv_r);
  a_demote_no_parks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    demote_r |-> !o_done_valid && !o_rbuf_wr_valid && !o_wbuf_rd_valid);
  a_no_parks_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_empty_r && !demote_r |-> !o_wbuf_rd_valid && !(state_r == J_DONE));
  a_answer_stops_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == J_LOAD && answer_stopped |-> load_fin_r && load_err);
  a_rdata_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rdata_valid |-> state_r == J_LOAD);

endmodule
