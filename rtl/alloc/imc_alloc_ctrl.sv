// Control FSM of the buddy allocator, one operation at a time. An allocation pops its own list,
// or splits the smallest larger chunk of its tenant, a shared 4 KB chunk or a new frame, and
// pushes the unused halves onto the tenant's lists. It does both of its reads (record and list
// head) before it changes anything, so a read error leaves every list as it was. A free reads the
// frame record first and merges the chunk with each free buddy it finds there, unlinking the
// buddy from the middle of its list. Each operation ends with one record write, and an allocation
// answers only once no write into the chunk or record is in flight. An error B fences the unit
// until init: allocations are refused, frees push unmerged without reading, and a flush leaves the
// control block without its magic word. While the control block may hold a valid image, the first
// allocation, free or init writes its magic word to 0 and waits for that B before it starts. A job's
// close request makes only that write, and is answered at once when there is nothing to close.
module imc_alloc_ctrl
  import imc_pkg::*;
#(
    parameter int NUM_LISTS = 25,
    parameter int COUNT_W = 32,
    localparam int LIST_W = $clog2(NUM_LISTS),
    localparam int FRAME_W = DRAM_ADDR_W - 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_alloc_valid,
    output logic       o_alloc_ready,
    input  alloc_req_t i_alloc,
    output logic       o_alloc_rsp_valid,
    output alloc_rsp_t o_alloc_rsp,

    input  logic      i_free_valid,
    output logic      o_free_ready,
    input  free_req_t i_free,

    // Access command to the sequencer
    output logic                   o_cmd_valid,
    input  logic                   i_cmd_ready,
    output logic                   o_cmd_write,
    output logic [CHUNK_PTR_W-1:0] o_cmd_beat,
    output logic [     DATA_W-1:0] o_cmd_data,
    output logic [     STRB_W-1:0] o_cmd_strb,
    output logic [   TENANT_W-1:0] o_cmd_tenant,
    input  logic                   i_cmd_done,
    input  logic                   i_cmd_err,
    input  logic                   i_cmd_refused,
    input  logic [     DATA_W-1:0] i_cmd_rdata,

    output logic [CHUNK_PTR_W-1:0] o_check_chunk,
    output logic [CHUNK_PTR_W-1:0] o_check_mask,
    output logic [CHUNK_PTR_W-1:0] o_check_record,
    input  logic                   i_check_hit,
    input  logic                   i_table_empty,
    input  logic                   i_b_err,

    // List state
    output logic                   o_list_clear,
    output logic [     LIST_W-1:0] o_list_sel,
    input  logic [CHUNK_PTR_W-1:0] i_list_head,
    input  logic [CHUNK_PTR_W-1:0] i_list_next,
    input  logic                   i_list_next_valid,
    input  logic [    COUNT_W-1:0] i_list_count,
    output logic                   o_list_push,
    output logic [CHUNK_PTR_W-1:0] o_list_push_ptr,
    output logic                   o_list_pop,
    output logic [CHUNK_PTR_W-1:0] o_list_pop_next,
    output logic                   o_list_unlink,
    output logic                   o_list_load,
    output logic [            2:0] o_list_beat,
    input  logic [     DATA_W-1:0] i_list_save_data,
    input  logic [  NUM_LISTS-1:0] i_list_nonempty,
    input  logic [    COUNT_W-1:0] i_shared_count,

    // Usage
    output logic                                o_usage_clear,
    output logic                                o_usage_update,
    output logic                                o_usage_free,
    output logic [   TENANT_W-1:0]              o_usage_tenant,
    output logic [           12:0]              o_usage_bytes,
    output logic                                o_usage_frame,
    output logic                                o_usage_job_valid,
    output logic [      JOB_W-1:0]              o_usage_job,
    output logic                                o_usage_load,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_usage_load_value,
    output logic                                o_charge_load,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_charge_load_value,
    input  logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_usage,
    input  logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_charge,

    // Configuration and commands
    input  logic [DRAM_ADDR_W-1:12] i_rec_base,
    input  logic [DRAM_ADDR_W-1:12] i_ctrl_base,
    input  logic [DRAM_ADDR_W-1:12] i_data_base,
    input  logic [  DRAM_ADDR_W:12] i_data_limit,
    input  logic                    i_init_start,
    output logic                    o_init_done,
    input  logic                    i_restore_start,
    output logic                    o_restore_done,
    output logic                    o_restore_err,
    input  logic                    i_flush_start,
    output logic                    o_flush_done,

    output logic                 o_idle,
    output logic                 o_meta_err,
    output logic                 o_fenced,
    output logic                 o_image_flag,
    output logic [DRAM_ADDR_W:0] o_free_bytes,
    output logic [DRAM_ADDR_W:0] o_free_frame_bytes
);

  localparam logic [31:0] MAGIC = 32'h4143_4D49;
  localparam int SHARED_LIST = NUM_LISTS - 1;
  localparam int TOP_CLASS = NUM_CLASSES - 1;
  localparam int NODES = 127;
  localparam int RECORD_W = 128;
  localparam int LAST_CTRL_BEAT = 4;
  localparam logic [7:0] SHARED_OWNER = 8'hFF;

  typedef enum logic [2:0] {
    OP_ALLOC,
    OP_FREE,
    OP_FLUSH,
    OP_RESTORE,
    OP_INIT,
    OP_CLOSE
  } op_e;

  typedef enum logic [5:0] {
    S_IDLE,
    S_PLAN,
    S_FREE,
    S_POP,
    S_POP_FETCH,
    S_POP_READ,
    S_POP_PREV,
    S_POP_UPDATE,
    S_SPLIT,
    S_PUSH_HEADER,
    S_PUSH_PREV,
    S_PUSH_UPDATE,
    S_RECORD_PREP,
    S_RECORD_READ,
    S_RECORD_WRITE,
    S_RECORD_DONE,
    S_CHECK_WAIT,
    S_CHECK,
    S_WRITE_WAIT,
    S_DRAIN,
    S_FLUSH_WRITE,
    S_FLUSH_NEXT,
    S_FLUSH_END,
    S_FLUSH_MAGIC,
    S_RESTORE_READ,
    S_RESTORE_WAIT,
    S_RESTORE_NEXT,
    S_MERGE,
    S_UNLINK_READ,
    S_UNLINK_PREV,
    S_UNLINK_NEXT,
    S_UNLINK_UPDATE,
    S_CLOSE,
    S_CLOSE_WAIT
  } state_e;

  state_e                         state_r;
  state_e                         resume_r;
  op_e                            op_r;
  logic                           running_r;

  // Commands
  logic                           init_pending_r;
  logic                           restore_pending_r;
  logic                           flush_pending_r;
  logic                           command_pending;
  logic                           accept;

  // Operation
  logic         [      JOB_W-1:0] job_r;
  logic         [   TENANT_W-1:0] tenant_r;
  chunk_class_e                   class_r;
  logic         [CHUNK_PTR_W-1:0] ptr_r;
  logic         [    CLASS_W-1:0] split_class_r;
  logic                           carve_r;
  logic                           pop_read_r;
  logic                           err_r;
  logic                           read_err_r;
  logic                           fenced_r;
  logic                           magic_sent_r;
  logic                           flush_failed_r;
  logic                           read_failed;
  logic         [CHUNK_PTR_W-1:0] next_ptr_r;
  logic         [      NODES-1:0] set_mask_r;
  logic         [      NODES-1:0] clear_mask_r;
  logic         [   RECORD_W-1:0] record_r;
  logic         [   RECORD_W-1:0] record_new;
  logic         [            1:0] prep_count_r;
  logic         [            2:0] beat_index_r;
  logic                           charge_frame_r;
  logic                           record_ok_r;
  logic                           merge_stop_r;
  logic         [CHUNK_PTR_W-1:0] buddy_ptr_r;
  logic         [CHUNK_PTR_W-1:0] unlink_prev_r;
  logic         [CHUNK_PTR_W-1:0] unlink_next_r;
  logic         [      FRAME_W:0] free_frames_r;
  logic                           quiet_r;

  // Control block image
  logic                           image_valid_r;
  logic         [DRAM_ADDR_W-1:12] ctrl_base_r;
  logic                           command_start;

  // Push operands
  logic         [CHUNK_PTR_W-1:0] push_ptr_r;
  logic         [    CLASS_W-1:0] push_class_r;
  logic         [            7:0] push_owner_r;
  logic         [CHUNK_PTR_W-1:0] old_head_r;
  logic         [    COUNT_W-1:0] old_count_r;

  // Allocator state
  logic         [    FRAME_W-1:0] frontier_r;
  logic         [    FRAME_W-1:0] frames_total_r;
  logic         [  DRAM_ADDR_W:0] free_bytes_r;
  logic         [    FRAME_W-1:0] frame_r;
  logic         [CHUNK_PTR_W-1:0] record_beat_r;
  logic         [            1:0] record_slot_r;
  logic         [     LIST_W-1:0] list_sel_r;

  // Plan, with the list flags padded to every selector code so no lookup passes the end
  logic         [  2**LIST_W-1:0] nonempty;
  logic         [     LIST_W-1:0] plan_list;
  logic         [    CLASS_W-1:0] plan_class;
  logic                           plan_pop;
  logic                           plan_carve;

  function automatic logic [LIST_W-1:0] list_of(input logic [TENANT_W-1:0] tenant,
                                                input logic [CLASS_W-1:0] cclass);
    if (cclass >= CLASS_W'(TOP_CLASS)) begin
      return LIST_W'(SHARED_LIST);
    end
    return LIST_W'(tenant) * LIST_W'(TOP_CLASS) + LIST_W'(cclass);
  endfunction

  // Record bit of a chunk
  function automatic logic [NODES-1:0] node_bit(input logic [5:0] offset,
                                                input logic [CLASS_W-1:0] cclass);
    logic [6:0] first;
    logic [6:0] node;
    first = (7'd1 << (3'(TOP_CLASS) - cclass)) - 7'd1;
    node  = first + 7'(offset >> cclass);
    return NODES'(1) << node;
  endfunction

  function automatic logic [6:0] node_index(input logic [5:0] offset,
                                            input logic [CLASS_W-1:0] cclass);
    return ((7'd1 << (3'(TOP_CLASS) - cclass)) - 7'd1) + 7'(offset >> cclass);
  endfunction

  function automatic logic [CHUNK_PTR_W-1:0] class_mask(input logic [CLASS_W-1:0] cclass);
    return ~((CHUNK_PTR_W'(1) << cclass) - CHUNK_PTR_W'(1));
  endfunction

  assign command_pending = init_pending_r || restore_pending_r || flush_pending_r;
  assign command_start = running_r && (state_r == S_IDLE) && command_pending;
  assign accept = running_r && (state_r == S_IDLE) && !command_pending;
  assign o_free_ready = accept;
  assign o_alloc_ready = accept && !i_free_valid;

  assign nonempty = (2 ** LIST_W)'(i_list_nonempty);
  assign o_list_sel = list_sel_r;
  assign o_free_bytes = free_bytes_r;
  assign o_free_frame_bytes = {free_frames_r, 12'd0};
  assign o_check_chunk = ptr_r;
  assign o_check_mask = class_mask(class_r);
  assign o_check_record = record_beat_r;
  assign o_list_beat = beat_index_r;
  // Idle also waits for the update pulses of the last operation, because a fenced free leaves no
  // write in the table to cover the cycle in which its chunk bytes and charge land
  assign o_idle = running_r && (state_r == S_IDLE) && !command_pending && i_table_empty &&
      !(o_usage_update || o_usage_clear || o_list_clear);
  assign o_fenced = fenced_r;
  assign o_image_flag = image_valid_r;
  assign read_failed = i_cmd_err || i_cmd_refused;

  // Source of an allocation
  always_comb begin
    plan_list  = list_of(tenant_r, class_r);
    plan_class = class_r;
    plan_pop   = 1'b0;
    plan_carve = 1'b0;
    if (class_r != CHUNK_4KB && nonempty[list_of(tenant_r, class_r)]) begin
      plan_pop = 1'b1;
    end else begin
      for (int cclass = TOP_CLASS - 1; cclass >= 0; cclass--) begin
        if (CLASS_W'(cclass) > class_r && nonempty[list_of(tenant_r, CLASS_W'(cclass))]) begin
          plan_list  = list_of(tenant_r, CLASS_W'(cclass));
          plan_class = CLASS_W'(cclass);
          plan_pop   = 1'b1;
        end
      end
      if (!plan_pop && nonempty[SHARED_LIST]) begin
        plan_list  = LIST_W'(SHARED_LIST);
        plan_class = CLASS_W'(TOP_CLASS);
        plan_pop   = 1'b1;
      end else if (!plan_pop && frontier_r < frames_total_r) begin
        plan_class = CLASS_W'(TOP_CLASS);
        plan_carve = 1'b1;
      end
    end
  end

  // Record as written back, with the bits the operation took and gave
  assign record_new = (record_r & ~{1'b0, clear_mask_r}) | {1'b0, set_mask_r};

  // Record address, two cycles behind ptr_r
  always_ff @(posedge i_clk) begin
    frames_total_r <= FRAME_W'(i_data_limit - {1'b0, i_data_base});
    frame_r        <= ptr_r[CHUNK_PTR_W-1:6] - i_data_base;
    record_beat_r  <= {i_rec_base, 6'd0} + CHUNK_PTR_W'(frame_r[FRAME_W-1:2]);
    record_slot_r  <= frame_r[1:0];
  end

  // Control block base of the last command, so a later close writes the block that was saved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || command_start) begin
      ctrl_base_r <= i_ctrl_base;
    end
  end

  // The shared list never holds more frames than the data area has
  if (COUNT_W > FRAME_W + 1) begin : g_count_high
    logic unused_count_high;
    assign unused_count_high = ^i_shared_count[COUNT_W-1:FRAME_W+1];
  end

  // Whole free frames, on the shared list or past the frontier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_frames_r <= '0;
    end else begin
      free_frames_r <= (FRAME_W + 1)'(i_shared_count) + (FRAME_W + 1)'(frames_total_r) -
                       (FRAME_W + 1)'(frontier_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= S_IDLE;
      resume_r          <= S_IDLE;
      op_r              <= OP_ALLOC;
      running_r         <= 1'b0;
      init_pending_r    <= 1'b0;
      restore_pending_r <= 1'b0;
      flush_pending_r   <= 1'b0;
      frontier_r        <= '0;
      free_bytes_r      <= '0;
      list_sel_r        <= '0;
      prep_count_r      <= '0;
      err_r             <= 1'b0;
      read_err_r        <= 1'b0;
      fenced_r          <= 1'b0;
      image_valid_r     <= 1'b1;
      quiet_r           <= 1'b0;
      magic_sent_r      <= 1'b0;
      flush_failed_r    <= 1'b0;
      o_cmd_valid       <= 1'b0;
      o_alloc_rsp_valid <= 1'b0;
      o_init_done       <= 1'b0;
      o_restore_done    <= 1'b0;
      o_restore_err     <= 1'b0;
      o_flush_done      <= 1'b0;
      o_meta_err        <= 1'b0;
      o_list_clear      <= 1'b0;
      o_list_push       <= 1'b0;
      o_list_pop        <= 1'b0;
      o_list_unlink     <= 1'b0;
      o_list_load       <= 1'b0;
      o_usage_clear     <= 1'b0;
      o_usage_update    <= 1'b0;
      o_usage_load      <= 1'b0;
      o_charge_load     <= 1'b0;
    end else begin
      running_r         <= 1'b1;
      o_alloc_rsp_valid <= 1'b0;
      o_init_done       <= 1'b0;
      o_restore_done    <= 1'b0;
      o_restore_err     <= 1'b0;
      o_flush_done      <= 1'b0;
      o_list_clear      <= 1'b0;
      o_list_push       <= 1'b0;
      o_list_pop        <= 1'b0;
      o_list_unlink     <= 1'b0;
      o_list_load       <= 1'b0;
      o_usage_clear     <= 1'b0;
      o_usage_update    <= 1'b0;
      o_usage_load      <= 1'b0;
      o_charge_load     <= 1'b0;
      o_meta_err        <= i_b_err || (i_cmd_done && i_cmd_err);

      // Fence on any error B, cleared only by init
      if (state_r == S_DRAIN && op_r == OP_INIT && i_table_empty) begin
        fenced_r <= 1'b0;
      end
      if (i_b_err) begin
        fenced_r <= 1'b1;
      end
      if (i_b_err && op_r == OP_FLUSH) begin
        flush_failed_r <= 1'b1;
      end

      if (i_init_start) begin
        init_pending_r <= 1'b1;
      end
      if (i_restore_start) begin
        restore_pending_r <= 1'b1;
      end
      if (i_flush_start) begin
        flush_pending_r <= 1'b1;
      end

      if (o_cmd_valid && i_cmd_ready) begin
        o_cmd_valid <= 1'b0;
      end

      case (state_r)
        S_IDLE: begin
          err_r          <= 1'b0;
          read_err_r     <= 1'b0;
          magic_sent_r   <= 1'b0;
          flush_failed_r <= 1'b0;
          quiet_r        <= 1'b0;
          if (!running_r) begin
            // Out of reset the allocator starts as after an init
            free_bytes_r <= {1'b0, frames_total_r, 12'd0};
          end else if (init_pending_r) begin
            init_pending_r <= 1'b0;
            op_r           <= OP_INIT;
            tenant_r       <= '0;
            state_r        <= S_DRAIN;
          end else if (restore_pending_r) begin
            restore_pending_r <= 1'b0;
            op_r              <= OP_RESTORE;
            tenant_r          <= '0;
            beat_index_r      <= '0;
            state_r           <= S_DRAIN;
          end else if (flush_pending_r) begin
            flush_pending_r <= 1'b0;
            op_r            <= OP_FLUSH;
            tenant_r        <= '0;
            beat_index_r    <= '0;
            state_r         <= S_DRAIN;
          end else if (i_free_valid) begin
            op_r       <= OP_FREE;
            tenant_r   <= i_free.tenant;
            class_r    <= i_free.cclass;
            ptr_r      <= i_free.ptr;
            push_ptr_r <= i_free.ptr;
            state_r    <= image_valid_r ? S_CLOSE : S_FREE;
          end else if (i_alloc_valid && i_alloc.close) begin
            op_r     <= OP_CLOSE;
            job_r    <= i_alloc.job;
            tenant_r <= i_alloc.tenant;
            if (image_valid_r && !fenced_r) begin
              state_r <= S_CLOSE;
            end else begin
              // Closed already, or a fence kept the image, which no write may close now
              o_alloc_rsp_valid <= 1'b1;
              o_alloc_rsp.job   <= i_alloc.job;
              o_alloc_rsp.ok    <= !image_valid_r;
              o_alloc_rsp.err   <= image_valid_r;
              o_alloc_rsp.ptr   <= '0;
            end
          end else if (i_alloc_valid) begin
            op_r     <= OP_ALLOC;
            job_r    <= i_alloc.job;
            tenant_r <= i_alloc.tenant;
            class_r  <= i_alloc.cclass;
            state_r  <= image_valid_r ? S_CLOSE : S_PLAN;
          end
        end

        // Allocation
        S_PLAN: begin
          carve_r        <= 1'b0;
          charge_frame_r <= plan_carve || (plan_pop && plan_list == LIST_W'(SHARED_LIST));
          split_class_r  <= plan_class;
          list_sel_r     <= plan_list;
          set_mask_r     <= '0;
          clear_mask_r   <= '0;
          if (fenced_r) begin
            err_r      <= 1'b1;
            read_err_r <= 1'b1;
            state_r    <= S_CHECK;
          end else if (class_r > CHUNK_4KB) begin
            err_r   <= 1'b1;
            state_r <= S_CHECK;
          end else if (plan_pop) begin
            state_r <= S_POP;
          end else if (plan_carve) begin
            carve_r    <= 1'b1;
            ptr_r      <= {i_data_base + frontier_r, 6'd0};
            frontier_r <= frontier_r + 1'b1;
            state_r    <= S_RECORD_PREP;
          end else begin
            // No space
            err_r   <= 1'b1;
            state_r <= S_CHECK;
          end
        end

        // The head is taken once its record and, unless known, its next node have been read
        S_POP: begin
          ptr_r      <= i_list_head;
          pop_read_r <= 1'b0;
          if (i_list_count == COUNT_W'(1)) begin
            next_ptr_r <= '0;
          end else if (i_list_next_valid) begin
            next_ptr_r <= i_list_next;
          end else begin
            pop_read_r <= 1'b1;
          end
          state_r <= S_RECORD_PREP;
        end

        S_POP_FETCH: begin
          if (pop_read_r) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b0;
            o_cmd_beat   <= ptr_r;
            o_cmd_tenant <= tenant_r;
            state_r      <= S_POP_READ;
          end else begin
            state_r <= S_POP_PREV;
          end
        end

        S_POP_READ: begin
          if (i_cmd_done) begin
            if (read_failed) begin
              // Nothing has changed yet, so the list stays as it was
              err_r      <= 1'b1;
              read_err_r <= 1'b1;
              state_r    <= S_CHECK;
            end else begin
              next_ptr_r <= i_cmd_rdata[CHUNK_PTR_W-1:0];
              state_r    <= S_POP_PREV;
            end
          end
        end

        S_POP_PREV: begin
          if (next_ptr_r != '0) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b1;
            o_cmd_beat   <= next_ptr_r;
            o_cmd_data   <= '0;
            o_cmd_strb   <= STRB_W'(8'hF0);
            o_cmd_tenant <= tenant_r;
            resume_r     <= S_POP_UPDATE;
            state_r      <= S_WRITE_WAIT;
          end else begin
            state_r <= S_POP_UPDATE;
          end
        end

        S_POP_UPDATE: begin
          o_list_pop      <= 1'b1;
          o_list_pop_next <= next_ptr_r;
          clear_mask_r    <= node_bit(ptr_r[5:0], split_class_r);
          state_r         <= (split_class_r > class_r) ? S_SPLIT : S_RECORD_WRITE;
        end

        // Split off the upper half
        S_SPLIT: begin
          push_ptr_r <= ptr_r | (CHUNK_PTR_W'(1) << (split_class_r - 1'b1));
          push_class_r <= split_class_r - 1'b1;
          push_owner_r <= 8'(tenant_r);
          list_sel_r <= list_of(tenant_r, split_class_r - 1'b1);
          set_mask_r <= set_mask_r | node_bit(
              ptr_r[5:0] | (6'd1 << (split_class_r - 1'b1)), split_class_r - 1'b1
          );
          split_class_r <= split_class_r - 1'b1;
          state_r <= S_PUSH_HEADER;
        end

        // Free
        S_FREE: begin
          carve_r       <= 1'b0;
          merge_stop_r  <= 1'b0;
          split_class_r <= class_r;
          set_mask_r    <= '0;
          clear_mask_r  <= '0;
          record_ok_r   <= 1'b0;
          quiet_r       <= fenced_r;
          state_r       <= fenced_r ? S_MERGE : S_RECORD_PREP;
        end

        // Merge with the buddy while the record shows it free
        S_MERGE: begin
          list_sel_r <= list_of(tenant_r, split_class_r);
          if (record_ok_r && !merge_stop_r && !fenced_r && split_class_r < CLASS_W'(TOP_CLASS) &&
              record_r[node_index(
                  push_ptr_r[5:0]^(6'd1<<split_class_r), split_class_r
              )]) begin
            buddy_ptr_r  <= push_ptr_r ^ (CHUNK_PTR_W'(1) << split_class_r);
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b0;
            o_cmd_beat   <= push_ptr_r ^ (CHUNK_PTR_W'(1) << split_class_r);
            o_cmd_tenant <= tenant_r;
            state_r      <= S_UNLINK_READ;
          end else begin
            push_class_r <= split_class_r;
            push_owner_r <= (split_class_r == CLASS_W'(TOP_CLASS)) ? SHARED_OWNER : 8'(tenant_r);
            set_mask_r   <= node_bit(push_ptr_r[5:0], split_class_r);
            state_r      <= S_PUSH_HEADER;
          end
        end

        S_UNLINK_READ: begin
          if (i_cmd_done) begin
            if (read_failed) begin
              // The buddy stays on its list, so the chunk is pushed at its present size
              merge_stop_r <= 1'b1;
              state_r      <= S_MERGE;
            end else begin
              unlink_next_r <= i_cmd_rdata[CHUNK_PTR_W-1:0];
              unlink_prev_r <= i_cmd_rdata[32+:CHUNK_PTR_W];
              state_r       <= S_UNLINK_PREV;
            end
          end
        end

        S_UNLINK_PREV: begin
          if (unlink_prev_r != '0) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b1;
            o_cmd_beat   <= unlink_prev_r;
            o_cmd_data   <= DATA_W'(32'(unlink_next_r));
            o_cmd_strb   <= STRB_W'(8'h0F);
            o_cmd_tenant <= tenant_r;
            resume_r     <= S_UNLINK_NEXT;
            state_r      <= S_WRITE_WAIT;
          end else begin
            state_r <= S_UNLINK_NEXT;
          end
        end

        S_UNLINK_NEXT: begin
          if (unlink_next_r != '0) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b1;
            o_cmd_beat   <= unlink_next_r;
            o_cmd_data   <= DATA_W'({32'(unlink_prev_r), 32'd0});
            o_cmd_strb   <= STRB_W'(8'hF0);
            o_cmd_tenant <= tenant_r;
            resume_r     <= S_UNLINK_UPDATE;
            state_r      <= S_WRITE_WAIT;
          end else begin
            state_r <= S_UNLINK_UPDATE;
          end
        end

        S_UNLINK_UPDATE: begin
          if (unlink_prev_r == '0) begin
            o_list_pop      <= 1'b1;
            o_list_pop_next <= unlink_next_r;
          end else begin
            o_list_unlink <= 1'b1;
          end
          record_r[node_index(buddy_ptr_r[5:0], split_class_r)] <= 1'b0;
          push_ptr_r <= push_ptr_r & ~(CHUNK_PTR_W'(1) << split_class_r);
          split_class_r <= split_class_r + 1'b1;
          state_r <= S_MERGE;
        end

        // Push onto the selected list
        S_PUSH_HEADER: begin
          old_head_r <= i_list_head;
          old_count_r <= i_list_count;
          o_cmd_valid <= !quiet_r;
          o_cmd_write <= 1'b1;
          o_cmd_beat <= push_ptr_r;
          o_cmd_data <= DATA_W'({
            8'd0,
            push_owner_r,
            5'd0,
            push_class_r,
            32'd0,
            (i_list_count != '0) ? 32'(i_list_head) : 32'd0
          });
          o_cmd_strb <= STRB_W'(16'hFFFF);
          o_cmd_tenant <= tenant_r;
          resume_r <= S_PUSH_PREV;
          state_r <= quiet_r ? S_PUSH_PREV : S_WRITE_WAIT;
        end

        S_PUSH_PREV: begin
          if (old_count_r != '0 && !quiet_r) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b1;
            o_cmd_beat   <= old_head_r;
            o_cmd_data   <= DATA_W'({32'(push_ptr_r), 32'd0});
            o_cmd_strb   <= STRB_W'(8'hF0);
            o_cmd_tenant <= tenant_r;
            resume_r     <= S_PUSH_UPDATE;
            state_r      <= S_WRITE_WAIT;
          end else begin
            state_r <= S_PUSH_UPDATE;
          end
        end

        S_PUSH_UPDATE: begin
          o_list_push     <= 1'b1;
          o_list_push_ptr <= push_ptr_r;
          if (op_r == OP_FREE) begin
            state_r <= record_ok_r ? S_RECORD_WRITE : S_RECORD_DONE;
          end else if (split_class_r > class_r) begin
            state_r <= S_SPLIT;
          end else begin
            state_r <= S_RECORD_WRITE;
          end
        end

        // Frame record update
        S_RECORD_PREP: begin
          prep_count_r <= prep_count_r + 1'b1;
          if (prep_count_r == 2'd2) begin
            prep_count_r <= '0;
            if (carve_r) begin
              record_r    <= {1'b1, {NODES{1'b0}}};
              record_ok_r <= 1'b1;
              state_r     <= (class_r == CHUNK_4KB) ? S_RECORD_WRITE : S_SPLIT;
            end else begin
              o_cmd_valid  <= 1'b1;
              o_cmd_write  <= 1'b0;
              o_cmd_beat   <= record_beat_r;
              o_cmd_tenant <= tenant_r;
              state_r      <= S_RECORD_READ;
            end
          end
        end

        S_RECORD_READ: begin
          if (i_cmd_done) begin
            record_ok_r <= !read_failed;
            if (read_failed && op_r == OP_FREE) begin
              // Without the record no buddy is known, so the chunk goes back unmerged
              state_r <= S_MERGE;
            end else if (read_failed) begin
              // Nothing has changed yet, so the allocation fails cleanly
              err_r      <= 1'b1;
              read_err_r <= 1'b1;
              state_r    <= S_CHECK;
            end else begin
              record_r <= i_cmd_rdata[RECORD_W*record_slot_r+:RECORD_W];
              state_r  <= (op_r == OP_FREE) ? S_MERGE : S_POP_FETCH;
            end
          end
        end

        S_RECORD_WRITE: begin
          o_cmd_valid  <= 1'b1;
          o_cmd_write  <= 1'b1;
          o_cmd_beat   <= record_beat_r;
          o_cmd_data   <= DATA_W'(record_new) << (RECORD_W * record_slot_r);
          o_cmd_strb   <= STRB_W'(16'hFFFF) << (16 * record_slot_r);
          o_cmd_tenant <= tenant_r;
          resume_r     <= S_RECORD_DONE;
          state_r      <= S_WRITE_WAIT;
        end

        S_RECORD_DONE: begin
          if (op_r == OP_FREE) begin
            o_usage_update    <= 1'b1;
            o_usage_free      <= 1'b1;
            o_usage_tenant    <= tenant_r;
            o_usage_bytes     <= class_bytes(class_r);
            o_usage_frame     <= (split_class_r == CLASS_W'(TOP_CLASS));
            o_usage_job_valid <= 1'b0;
            free_bytes_r      <= free_bytes_r + (DRAM_ADDR_W + 1)'(class_bytes(class_r));
            state_r           <= S_IDLE;
          end else begin
            state_r <= S_CHECK_WAIT;
          end
        end

        // Hand-out check, one cycle behind its operands
        S_CHECK_WAIT: begin
          state_r <= S_CHECK;
        end

        S_CHECK: begin
          if (err_r || !i_check_hit) begin
            o_alloc_rsp_valid <= 1'b1;
            o_alloc_rsp.job   <= job_r;
            o_alloc_rsp.ok    <= !err_r;
            o_alloc_rsp.err   <= read_err_r;
            o_alloc_rsp.ptr   <= err_r ? '0 : ptr_r;
            if (!err_r) begin
              o_usage_update <= 1'b1;
              o_usage_free   <= 1'b0;
              o_usage_tenant <= tenant_r;
              o_usage_bytes  <= class_bytes(class_r);
              o_usage_frame  <= charge_frame_r;
              o_usage_job_valid <= 1'b1;
              o_usage_job    <= job_r;
              free_bytes_r   <= free_bytes_r - (DRAM_ADDR_W + 1)'(class_bytes(class_r));
            end
            state_r <= S_IDLE;
          end
        end

        S_WRITE_WAIT: begin
          if (i_cmd_done) begin
            state_r <= resume_r;
          end
        end

        // Commands start once every write has its B, so a late error fences before them
        S_DRAIN: begin
          if (i_table_empty) begin
            case (op_r)
              OP_INIT: begin
                state_r <= S_CLOSE;
              end
              OP_RESTORE: begin
                // The lists on chip hold chunks freed since that flush, so a fence refuses it
                if (fenced_r) begin
                  o_restore_done <= 1'b1;
                  o_restore_err  <= 1'b1;
                  state_r        <= S_IDLE;
                end else begin
                  state_r <= S_RESTORE_READ;
                end
              end
              default: begin
                // A lost beat 0 leaves the old image whole, so the other beats are not written
                if (flush_failed_r) begin
                  o_flush_done <= 1'b1;
                  state_r      <= S_IDLE;
                end else begin
                  state_r <= S_FLUSH_WRITE;
                end
              end
            endcase
          end
        end

        // Flush, with the magic word written last and alone, once every other beat has its B

        S_FLUSH_WRITE: begin
          o_cmd_valid  <= 1'b1;
          o_cmd_write  <= 1'b1;
          o_cmd_beat   <= {ctrl_base_r, 6'd0} + CHUNK_PTR_W'(beat_index_r);
          o_cmd_strb   <= '1;
          o_cmd_tenant <= '0;
          if (beat_index_r == 3'd0) begin
            // Only an error on the B of beat 0 itself ends the flush early
            flush_failed_r <= 1'b0;
            o_cmd_data <= DATA_W'({
              64'(i_usage[3]),
              64'(i_usage[2]),
              64'(i_usage[1]),
              64'(i_usage[0]),
              64'(free_bytes_r),
              32'(frontier_r),
              32'd0
            });
          end else if (beat_index_r == 3'(LAST_CTRL_BEAT)) begin
            o_cmd_data <= i_list_save_data | DATA_W'({
              64'(i_charge[3]), 64'(i_charge[2]), 64'(i_charge[1]), 64'(i_charge[0]), 64'd0
            });
          end else begin
            o_cmd_data <= i_list_save_data;
          end
          resume_r <= S_FLUSH_NEXT;
          state_r  <= S_WRITE_WAIT;
        end

        // Beat 0 clears the magic word and its B is awaited before the other beats
        S_FLUSH_NEXT: begin
          beat_index_r <= beat_index_r + 1'b1;
          if (beat_index_r == 3'd0) begin
            state_r <= S_DRAIN;
          end else if (beat_index_r == 3'(LAST_CTRL_BEAT)) begin
            state_r <= S_FLUSH_END;
          end else begin
            state_r <= S_FLUSH_WRITE;
          end
        end

        S_FLUSH_END: begin
          if (i_table_empty) begin
            if (magic_sent_r || fenced_r) begin
              o_flush_done <= 1'b1;
              state_r      <= S_IDLE;
            end else begin
              state_r <= S_FLUSH_MAGIC;
            end
          end
        end

        // An error B does not say the word missed DRAM, so the image counts as valid from here
        S_FLUSH_MAGIC: begin
          magic_sent_r  <= 1'b1;
          image_valid_r <= 1'b1;
          o_cmd_valid   <= 1'b1;
          o_cmd_write   <= 1'b1;
          o_cmd_beat    <= {ctrl_base_r, 6'd0};
          o_cmd_data   <= DATA_W'(MAGIC);
          o_cmd_strb   <= STRB_W'(4'hF);
          o_cmd_tenant <= '0;
          resume_r     <= S_FLUSH_END;
          state_r      <= S_WRITE_WAIT;
        end

        // Restore
        S_RESTORE_READ: begin
          o_cmd_valid  <= 1'b1;
          o_cmd_write  <= 1'b0;
          o_cmd_beat   <= {ctrl_base_r, 6'd0} + CHUNK_PTR_W'(beat_index_r);
          o_cmd_tenant <= '0;
          state_r      <= S_RESTORE_WAIT;
        end

        S_RESTORE_WAIT: begin
          if (i_cmd_done) begin
            if (read_failed || (beat_index_r == 3'd0 && i_cmd_rdata[31:0] != MAGIC)) begin
              o_restore_done <= 1'b1;
              o_restore_err  <= 1'b1;
              state_r        <= S_IDLE;
            end else begin
              if (beat_index_r == 3'd0) begin
                frontier_r   <= i_cmd_rdata[32+:FRAME_W];
                free_bytes_r <= i_cmd_rdata[64+:DRAM_ADDR_W+1];
                for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
                  o_usage_load_value[tenant] <= i_cmd_rdata[128+64*tenant+:USAGE_W];
                end
              end else begin
                o_list_load <= 1'b1;
              end
              // Chunk bytes and charges are loaded together so the pair always agrees
              if (beat_index_r == 3'(LAST_CTRL_BEAT)) begin
                o_usage_load  <= 1'b1;
                o_charge_load <= 1'b1;
                for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
                  o_charge_load_value[tenant] <= i_cmd_rdata[64+64*tenant+:USAGE_W];
                end
              end
              state_r <= S_RESTORE_NEXT;
            end
          end
        end

        // The lists load this beat in this cycle, from the read data that is still held
        S_RESTORE_NEXT: begin
          beat_index_r <= beat_index_r + 1'b1;
          if (beat_index_r == 3'(LAST_CTRL_BEAT)) begin
            image_valid_r  <= 1'b1;
            o_restore_done <= 1'b1;
            state_r        <= S_IDLE;
          end else begin
            state_r <= S_RESTORE_READ;
          end
        end

        // Close the control block, with nothing else in flight. While fenced nothing outside the
        // block is written, so the close is left to the next init.
        S_CLOSE: begin
          if (image_valid_r && !fenced_r) begin
            o_cmd_valid  <= 1'b1;
            o_cmd_write  <= 1'b1;
            o_cmd_beat   <= {ctrl_base_r, 6'd0};
            o_cmd_data   <= '0;
            o_cmd_strb   <= STRB_W'(4'hF);
            o_cmd_tenant <= tenant_r;
            resume_r     <= S_CLOSE_WAIT;
            state_r      <= S_WRITE_WAIT;
          end else begin
            state_r <= S_CLOSE_WAIT;
          end
        end

        // The held entry of an error B leaves the table as the fence rises, so an empty table
        // shows the answer to the close
        S_CLOSE_WAIT: begin
          if (i_table_empty) begin
            if (!fenced_r) begin
              image_valid_r <= 1'b0;
            end
            case (op_r)
              OP_INIT: begin
                o_list_clear  <= 1'b1;
                o_usage_clear <= 1'b1;
                frontier_r    <= '0;
                free_bytes_r  <= {1'b0, frames_total_r, 12'd0};
                o_init_done   <= 1'b1;
                state_r       <= S_IDLE;
              end
              OP_CLOSE: begin
                o_alloc_rsp_valid <= 1'b1;
                o_alloc_rsp.job   <= job_r;
                o_alloc_rsp.ok    <= !fenced_r;
                o_alloc_rsp.err   <= fenced_r;
                o_alloc_rsp.ptr   <= '0;
                state_r           <= S_IDLE;
              end
              OP_FREE: state_r <= S_FREE;
              default: state_r <= S_PLAN;
            endcase
          end
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Assertions
  a_rsp_ptr_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rsp_valid && o_alloc_rsp.ok |-> (o_alloc_rsp.ptr & ~class_mask(
      class_r
  )) == '0);
  a_rsp_err_not_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rsp_valid && o_alloc_rsp.err |-> !o_alloc_rsp.ok);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd_beat
  ) && $stable(
      o_cmd_write
  ));
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_POP |-> i_list_count != '0);
  a_free_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && o_free_ready |-> i_free.cclass <= CHUNK_4KB);
  a_unlink_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_UNLINK_UPDATE && unlink_prev_r == '0 |-> i_list_head == buddy_ptr_r);
  a_unlink_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_UNLINK_UPDATE |-> i_list_count != '0);
  a_fenced_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_PLAN && fenced_r |=> state_r == S_CHECK && err_r && read_err_r);
  a_fence_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fenced_r && !(state_r == S_DRAIN && op_r == OP_INIT) |=> fenced_r);
  a_fenced_no_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fenced_r |-> state_r != S_RESTORE_READ);
  a_closed_before_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && o_cmd_write && image_valid_r |->
      (o_cmd_beat - {ctrl_base_r, 6'd0}) <= CHUNK_PTR_W'(LAST_CTRL_BEAT));
  a_closed_before_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rsp_valid && o_alloc_rsp.ok |-> !image_valid_r);
  a_closed_before_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    image_valid_r && !fenced_r |-> !(o_list_push || o_list_pop || o_list_unlink || o_usage_update));
  a_close_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_r == OP_CLOSE |-> !(o_list_push || o_list_pop || o_list_unlink || o_usage_update));
  a_close_err_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rsp_valid && op_r == OP_CLOSE && o_alloc_rsp.err |-> image_valid_r && fenced_r);
  a_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_CLOSE && image_valid_r && !fenced_r |-> i_table_empty);
  a_image_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(image_valid_r) |-> $past(
      state_r == S_FLUSH_MAGIC ||
      (state_r == S_RESTORE_NEXT && beat_index_r == 3'(LAST_CTRL_BEAT))
  ));
  a_quiet_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet_r |-> !(o_cmd_valid && o_cmd_write));
  a_free_in_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && o_free_ready |->
      i_free.ptr[CHUNK_PTR_W-1:6] >= i_data_base &&
      {1'b0, i_free.ptr[CHUNK_PTR_W-1:6]} < i_data_limit);

endmodule
