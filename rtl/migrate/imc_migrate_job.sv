// One migration buffer and the sequencer of the rewrite-to-hot job that runs on it. The job
// takes the page's hold, reads its entry again under the hold, loads the page, merges the
// parked writes and picks the new layout. The new chunk is reserved, allocated and written, the
// entry is committed after the last B, and only then is the old chunk freed. A failure gives
// back everything taken and answers the parked writes with SLVERR.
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
    input  logic       [TENANT_W-1:0] i_start_tenant,
    input  logic       [   HPN_W-1:0] i_start_hpn,
    input  logic       [   TRK_W-1:0] i_start_head,
    input  logic       [   TRK_W-1:0] i_tail,
    output logic                      o_busy,
    output logic                      o_holding,
    output logic                      o_finish,
    output logic       [   TRK_W-1:0] o_info_tag,
    input  park_info_t                i_info,

    // Page lock
    output logic      o_hold_req_valid,
    input  logic      i_hold_req_ready,
    output hold_req_t o_hold_req,
    input  logic      i_hold_granted,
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

    // Completions, with the counter events they carry
    output logic      o_done_valid,
    input  logic      i_done_ready,
    output req_done_t o_done,
    output logic      o_done_err_memory,
    output logic      o_done_err_space,
    output logic      o_done_relayout,
    output logic      o_mig_err
);

  typedef enum logic [4:0] {
    J_IDLE,
    J_HOLD_REQ,
    J_HOLD_WAIT,
    J_LOOKUP,
    J_ENTRY,
    J_LOAD,
    J_MERGE,
    J_CHOOSE,
    J_RESV,
    J_RESV_WAIT,
    J_ALLOC,
    J_ALLOC_WAIT,
    J_WRITE,
    J_COMMIT,
    J_COMMIT_WAIT,
    J_FREE_OLD,
    J_FREE_NEW,
    J_RESV_END,
    J_RELEASE,
    J_DONE,
    J_UNHOLD
  } job_state_e;

  job_state_e                    state_r;
  job_state_e                    state_nxt;
  logic                          step_start_r;
  logic        [   TENANT_W-1:0] tenant_r;
  logic        [      HPN_W-1:0] hpn_r;
  logic        [      TRK_W-1:0] head_r;
  logic        [      TRK_W-1:0] done_tag_r;
  entry_t                        old_r;
  logic        [CHUNK_PTR_W-1:0] new_ptr_r;
  logic                          have_chunk_r;
  logic                          have_resv_r;
  logic                          committed_r;
  logic                          first_done_r;
  fail_cause_e                   fail_r;
  fail_cause_e                   fail_nxt;

  // Sub-steps
  logic                          load_done;
  logic                          load_err;
  logic                          merge_done;
  logic                          choose_done;
  layout_t                       layout;
  logic                          write_done;
  logic                          write_err;
  logic        [      TRK_W-1:0] merge_info_tag;

  // Buffer ports
  logic                          buf_rd_en;
  logic        [     LINE_W-1:0] buf_rd_addr;
  logic        [     DATA_W-1:0] buf_rd_data;
  logic                          buf_wr_en;
  logic        [     LINE_W-1:0] buf_wr_addr;
  logic        [     DATA_W-1:0] buf_wr_data;
  logic                          load_rd_en;
  logic        [     LINE_W-1:0] load_rd_addr;
  logic                          load_wr_en;
  logic        [     LINE_W-1:0] load_wr_addr;
  logic        [     DATA_W-1:0] load_wr_data;
  logic                          merge_rd_en;
  logic        [     LINE_W-1:0] merge_rd_addr;
  logic                          merge_wr_en;
  logic        [     LINE_W-1:0] merge_wr_addr;
  logic        [     DATA_W-1:0] merge_wr_data;
  logic                          choose_rd_en;
  logic        [     LINE_W-1:0] choose_rd_addr;
  logic                          write_rd_en;
  logic        [     LINE_W-1:0] write_rd_addr;

  // Encoder ports
  logic                          choose_enc_valid;
  logic        [  ENC_TAG_W-1:0] choose_enc_tag;
  logic                          write_enc_valid;
  logic        [  ENC_TAG_W-1:0] write_enc_tag;
  logic                          enc_valid;
  logic        [  ENC_TAG_W-1:0] enc_tag;
  logic                          enc_zero;
  logic                          enc_fits16;
  logic                          enc_fits32;
  logic        [          255:0] enc_slot;
  logic        [     DATA_W-1:0] enc_line;

  // Bytes of the new chunk
  logic        [    USAGE_W-1:0] new_bytes;

  assign new_bytes = layout.zero_page ? '0 : USAGE_W'(class_bytes(layout.cclass));

  // New entry
  entry_t new_entry;

  always_comb begin
    new_entry = '0;
    if (!layout.zero_page) begin
      new_entry.ptype                  = PAGE_HOT;
      new_entry.owner                  = tenant_r;
      new_entry.zero_map               = layout.zero_map;
      new_entry.layout.hot.chunk_ptr   = new_ptr_r;
      new_entry.layout.hot.chunk_class = layout.cclass;
      new_entry.layout.hot.slot_size   = layout.slot_size;
      new_entry.layout.hot.exc_cap     = layout.exc_cap;
      new_entry.layout.hot.exc_count   = layout.exc_count;
      new_entry.layout.hot.exc_line    = layout.exc_line;
    end
  end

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
          if (i_entry.err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else if (i_entry.entry.ptype == PAGE_COLD) begin
            fail_nxt  = FAIL_COLD;
            state_nxt = J_FREE_NEW;
          end else begin
            state_nxt = J_LOAD;
          end
        end
      end
      J_LOAD: begin
        if (!step_start_r && load_done) begin
          if (load_err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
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
      J_RESV: begin
        if (i_resv_ready) begin
          state_nxt = J_RESV_WAIT;
        end
      end
      J_RESV_WAIT: begin
        if (i_resv_rsp_valid) begin
          if (!i_resv_rsp_ok) begin
            fail_nxt  = FAIL_SPACE;
            state_nxt = J_FREE_NEW;
          end else if (layout.zero_page) begin
            state_nxt = J_COMMIT;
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
          if (!i_alloc_rsp.ok) begin
            fail_nxt  = FAIL_SPACE;
            state_nxt = J_FREE_NEW;
          end else begin
            state_nxt = J_WRITE;
          end
        end
      end
      J_WRITE: begin
        if (!step_start_r && write_done) begin
          if (write_err) begin
            fail_nxt  = FAIL_MEMORY;
            state_nxt = J_FREE_NEW;
          end else begin
            state_nxt = J_COMMIT;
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
          end else if (old_r.ptype == PAGE_HOT) begin
            state_nxt = J_FREE_OLD;
          end else begin
            state_nxt = J_RESV_END;
          end
        end
      end
      J_FREE_OLD: begin
        if (i_free_ready) begin
          state_nxt = J_RESV_END;
        end
      end
      J_FREE_NEW: begin
        if (!have_chunk_r || i_free_ready) begin
          state_nxt = J_RESV_END;
        end
      end
      J_RESV_END: begin
        if (!have_resv_r || i_resv_end_ready) begin
          state_nxt = J_RELEASE;
        end
      end
      J_RELEASE: begin
        state_nxt = J_DONE;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= J_IDLE;
      step_start_r <= 1'b0;
      fail_r       <= FAIL_NONE;
      have_chunk_r <= 1'b0;
      have_resv_r  <= 1'b0;
      committed_r  <= 1'b0;
      first_done_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      step_start_r <= (state_nxt != state_r);
      fail_r       <= fail_nxt;
      case (state_r)
        J_IDLE: begin
          fail_r       <= FAIL_NONE;
          have_chunk_r <= 1'b0;
          have_resv_r  <= 1'b0;
          committed_r  <= 1'b0;
        end
        J_RESV_WAIT: begin
          if (i_resv_rsp_valid && i_resv_rsp_ok) begin
            have_resv_r <= 1'b1;
          end
        end
        J_ALLOC_WAIT: begin
          if (i_alloc_rsp_valid && i_alloc_rsp.ok) begin
            have_chunk_r <= 1'b1;
          end
        end
        J_COMMIT_WAIT: begin
          if (i_upd_rsp_valid && !i_upd_rsp.err) begin
            committed_r  <= 1'b1;
            have_chunk_r <= 1'b0;
          end
        end
        J_FREE_NEW: begin
          if (i_free_ready) begin
            have_chunk_r <= 1'b0;
          end
        end
        J_RESV_END: begin
          if (i_resv_end_ready) begin
            have_resv_r <= 1'b0;
          end
        end
        J_RELEASE: begin
          first_done_r <= 1'b1;
        end
        J_DONE: begin
          if (i_done_ready) begin
            first_done_r <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == J_IDLE && i_start) begin
      tenant_r <= i_start_tenant;
      hpn_r    <= i_start_hpn;
      head_r   <= i_start_head;
    end
    if (state_r == J_ENTRY && i_entry_valid) begin
      old_r <= i_entry.entry;
    end
    if (state_r == J_ALLOC_WAIT && i_alloc_rsp_valid) begin
      new_ptr_r <= i_alloc_rsp.ptr;
    end
    if (state_r == J_RELEASE) begin
      done_tag_r <= head_r;
    end else if (state_r == J_DONE && i_done_ready) begin
      done_tag_r <= i_info.next;
    end
  end

  // Requests
  assign o_busy            = (state_r != J_IDLE);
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

  assign o_alloc_valid     = (state_r == J_ALLOC);
  assign o_alloc.job       = JOB_W'(JOB);
  assign o_alloc.tenant    = tenant_r;
  assign o_alloc.cclass    = layout.cclass;

  always_comb begin
    o_free_valid = 1'b0;
    o_free       = '0;
    if (state_r == J_FREE_OLD) begin
      o_free_valid  = 1'b1;
      o_free.tenant = old_r.owner;
      o_free.cclass = old_r.layout.hot.chunk_class;
      o_free.ptr    = old_r.layout.hot.chunk_ptr;
    end else if (state_r == J_FREE_NEW && have_chunk_r) begin
      o_free_valid  = 1'b1;
      o_free.tenant = tenant_r;
      o_free.cclass = layout.cclass;
      o_free.ptr    = new_ptr_r;
    end
  end

  // Completions
  assign o_info_tag        = (state_r == J_DONE) ? done_tag_r : merge_info_tag;
  assign o_done_valid      = (state_r == J_DONE);
  assign o_done.tag        = done_tag_r;
  assign o_done.resp       = (committed_r && i_info.write) ? RESP_OKAY : RESP_SLVERR;
  assign o_done.replay     = 1'b0;
  assign o_done.park       = PARK_NONE;
  assign o_done.park_line  = '0;
  assign o_done_err_memory = !committed_r && (fail_r == FAIL_MEMORY);
  assign o_done_err_space  = !committed_r && (fail_r == FAIL_SPACE);
  assign o_done_relayout   = committed_r && first_done_r;
  assign o_mig_err         = (fail_nxt == FAIL_MEMORY) && (fail_r != FAIL_MEMORY);

  // Buffer
  always_comb begin
    buf_rd_en   = 1'b0;
    buf_rd_addr = '0;
    buf_wr_en   = 1'b0;
    buf_wr_addr = '0;
    buf_wr_data = '0;
    case (state_r)
      J_LOAD: begin
        buf_rd_en   = load_rd_en;
        buf_rd_addr = load_rd_addr;
        buf_wr_en   = load_wr_en;
        buf_wr_addr = load_wr_addr;
        buf_wr_data = load_wr_data;
      end
      J_MERGE: begin
        buf_rd_en   = merge_rd_en;
        buf_rd_addr = merge_rd_addr;
        buf_wr_en   = merge_wr_en;
        buf_wr_addr = merge_wr_addr;
        buf_wr_data = merge_wr_data;
      end
      J_CHOOSE: begin
        buf_rd_en   = choose_rd_en;
        buf_rd_addr = choose_rd_addr;
      end
      J_WRITE: begin
        buf_rd_en   = write_rd_en;
        buf_rd_addr = write_rd_addr;
      end
      default: begin
      end
    endcase
  end

  imc_ram_1r1w #(
      .DEPTH(LINES_PER_PAGE),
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

  imc_migrate_load #(
      .JOB(JOB)
  ) u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (step_start_r && state_r == J_LOAD),
      .i_entry       (old_r),
      .i_tenant      (tenant_r),
      .o_done        (load_done),
      .o_err         (load_err),
      .o_mem_rd_valid(o_mem_rd_valid),
      .i_mem_rd_ready(i_mem_rd_ready),
      .o_mem_rd      (o_mem_rd),
      .i_rdata_valid (i_rdata_valid),
      .i_rdata       (i_rdata),
      .o_rd_en       (load_rd_en),
      .o_rd_addr     (load_rd_addr),
      .i_rd_data     (buf_rd_data),
      .o_wr_en       (load_wr_en),
      .o_wr_addr     (load_wr_addr),
      .o_wr_data     (load_wr_data)
  );

  imc_migrate_merge u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (step_start_r && state_r == J_MERGE),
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

  // Shared encoder, used by the chooser and then by the write-out. Its input is registered
  // because the macro's late read data and the encoder's first-stage subtracts do not fit one
  // cycle at the slow corner.
  logic                 enc_in_valid_r;
  logic [ENC_TAG_W-1:0] enc_in_tag_r;
  logic [   DATA_W-1:0] enc_in_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_in_valid_r <= 1'b0;
    end else begin
      enc_in_valid_r <= choose_enc_valid || write_enc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    enc_in_tag_r  <= choose_enc_valid ? choose_enc_tag : write_enc_tag;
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

  imc_migrate_write #(
      .JOB(JOB)
  ) u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (step_start_r && state_r == J_WRITE),
      .i_layout         (layout),
      .i_ptr            (new_ptr_r),
      .i_tenant         (tenant_r),
      .o_done           (write_done),
      .o_err            (write_err),
      .o_rd_en          (write_rd_en),
      .o_rd_addr        (write_rd_addr),
      .o_enc_valid      (write_enc_valid),
      .o_enc_tag        (write_enc_tag),
      .i_enc_valid      (enc_valid && state_r == J_WRITE),
      .i_enc_tag        (enc_tag),
      .i_enc_zero       (enc_zero),
      .i_enc_fits16     (enc_fits16),
      .i_enc_fits32     (enc_fits32),
      .i_enc_slot       (enc_slot),
      .i_enc_line       (enc_line),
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
  a_no_cold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == J_ENTRY && i_entry_valid && !i_entry.err |-> i_entry.entry.ptype != PAGE_COLD);
  a_entry_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_valid |-> state_r == J_ENTRY);
  a_alloc_rsp_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rsp_valid |-> state_r == J_ALLOC_WAIT);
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
    state_r == J_RELEASE |-> !have_chunk_r && !have_resv_r);
  a_read_park_unexpected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && committed_r |-> i_info.write);

endmodule
