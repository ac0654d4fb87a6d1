// Answers of parked reads from the job buffer. We walk the park list while the page loads and
// take each read in turn once the blocks holding its lines are ready. Its lines are copied from
// the buffer into the tenant's read buffer, and then the read completes with OKAY. A completed
// read frees its tracker tag, which a new park may reuse at once, so the read is unlinked from
// the list in the cycle it completes. If the load ends with a read still waiting on a bad block,
// the walk stops there, and the job completes that read and every later one at its end.
module imc_migrate_answer
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_start,
    input  logic [     TRK_W-1:0] i_head,
    input  logic [     TRK_W-1:0] i_tail,
    input  logic [NUM_BLOCKS-1:0] i_block_ready,
    input  logic                  i_load_done,
    output logic                  o_finished,
    output logic                  o_stopped,

    output logic       [TRK_W-1:0] o_info_tag,
    // The link and line fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  park_info_t             i_info,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              o_rd_en,
    output logic [LINE_W-1:0] o_rd_addr,
    input  logic [DATA_W-1:0] i_rd_data,

    output logic                o_rbuf_wr_valid,
    input  logic                i_rbuf_wr_ready,
    output logic [TENANT_W-1:0] o_rbuf_wr_tenant,
    output logic [   BUF_W-1:0] o_rbuf_wr_idx,
    output logic [  DATA_W-1:0] o_rbuf_wr_data,

    output logic             o_done_valid,
    input  logic             i_done_ready,
    output logic [TRK_W-1:0] o_done_tag,

    // Unlink of a completed read: its predecessor, or the head if it has none, takes its link,
    // and a read at the tail leaves its predecessor as the tail
    output logic             o_unlink,
    output logic             o_unlink_head,
    output logic [TRK_W-1:0] o_unlink_prev,
    output logic [TRK_W-1:0] o_unlink_next,
    output logic             o_unlink_tail
);

  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    A_IDLE,
    A_NEXT,
    A_COPY,
    A_DONE,
    A_STOPPED,
    A_FINISHED
  } answer_state_e;

  answer_state_e state_r;
  logic [TRK_W-1:0] tag_r;
  logic prev_valid_r;
  logic [TRK_W-1:0] prev_r;
  logic [LINE_W:0] issued_r;
  logic [LINE_W:0] copied_r;
  logic inflight_r;
  logic [BUF_W-1:0] inflight_idx_r;

  logic [LINE_W:0] lines;
  logic [NUM_BLOCKS-1:0] needed;
  logic covered;
  logic last_park;

  assign o_info_tag = tag_r;
  assign lines      = 7'(i_info.last_line - i_info.first_line) + 7'd1;
  assign last_park  = (tag_r == i_tail);

  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      needed[b] = (BLOCK_W'(b) >= i_info.first_line[5:4]) && (BLOCK_W'(b) <= i_info.last_line[5:4]);
    end
  end

  assign covered = ((needed & ~i_block_ready) == '0);

  // Row reads into a short queue in front of the read buffer
  logic out_ready;
  logic out_valid;
  logic [BUF_W+DATA_W-1:0] out_data;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_take;

  assign o_rd_en   = (state_r == A_COPY) && (issued_r < lines) &&
                     (OUT_COUNT_W'(out_count) + OUT_COUNT_W'(inflight_r) < OUT_COUNT_W'(OUT_DEPTH));
  assign o_rd_addr = i_info.first_line + issued_r[LINE_W-1:0];

  imc_fifo #(
      .WIDTH(BUF_W + DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(inflight_r),
      .o_ready(out_ready),
      .i_data ({inflight_idx_r, i_rd_data}),
      .o_valid(out_valid),
      .i_ready(i_rbuf_wr_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_rbuf_wr_valid  = out_valid;
  assign o_rbuf_wr_tenant = i_info.tenant;
  assign o_rbuf_wr_idx    = out_data[DATA_W+:BUF_W];
  assign o_rbuf_wr_data   = out_data[DATA_W-1:0];
  assign out_take         = out_valid && i_rbuf_wr_ready;

  assign o_done_valid     = (state_r == A_DONE);
  assign o_done_tag       = tag_r;

  assign o_unlink         = o_done_valid && i_done_ready;
  assign o_unlink_head    = !prev_valid_r;
  assign o_unlink_prev    = prev_r;
  assign o_unlink_next    = i_info.next;
  assign o_unlink_tail    = last_park;

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= A_IDLE;
      tag_r      <= '0;
      prev_valid_r <= 1'b0;
      prev_r     <= '0;
      issued_r   <= '0;
      copied_r   <= '0;
      inflight_r <= 1'b0;
    end else begin
      inflight_r <= o_rd_en;
      if (o_rd_en) begin
        issued_r <= issued_r + 7'd1;
      end
      if (out_take) begin
        copied_r <= copied_r + 7'd1;
      end
      case (state_r)
        A_IDLE, A_STOPPED, A_FINISHED: begin
          if (i_start) begin
            state_r      <= A_NEXT;
            tag_r        <= i_head;
            prev_valid_r <= 1'b0;
          end
        end
        A_NEXT: begin
          issued_r <= '0;
          copied_r <= '0;
          if (i_info.write) begin
            tag_r        <= i_info.next;
            prev_valid_r <= 1'b1;
            prev_r       <= tag_r;
            if (last_park) begin
              state_r <= A_FINISHED;
            end
          end else if (covered) begin
            state_r <= A_COPY;
          end else if (i_load_done) begin
            state_r <= A_STOPPED;
          end
        end
        A_COPY: begin
          if (copied_r + 7'(out_take) == lines) begin
            state_r <= A_DONE;
          end
        end
        A_DONE: begin
          if (i_done_ready) begin
            tag_r <= i_info.next;
            state_r <= last_park ? A_FINISHED : A_NEXT;
          end
        end
        default: begin
          state_r <= A_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    inflight_idx_r <= i_info.buf_base + BUF_W'(issued_r[LINE_W-1:0]);
  end

  assign o_finished = (state_r == A_FINISHED);
  assign o_stopped  = (state_r == A_STOPPED);

  // Assertions
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> out_ready);
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_tag
  ));
  a_copy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copied_r <= lines || state_r != A_COPY);

endmodule
