// Write-out of a job's new chunks from the staging rows. Each segment is one chunk, written from
// consecutive staging rows in bursts of at most 16 beats. The AW of every burst is asked for
// back to back from the start, so the memory port keeps charging the job's tenant, and the W
// beats follow from a short queue that the staging rows refill at one beat per cycle. Slots
// of a hot page that hold no line are written with their strobes off.
module imc_migrate_write
  import imc_pkg::*;
  import imc_migrate_pkg::*;
#(
    parameter int JOB = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                              i_start,
    input  segment_t [NUM_BLOCKS-1:0]         i_segments,
    input  logic                              i_hot,
    input  slot_size_e                        i_slot_size,
    input  logic     [LINES_PER_PAGE-1:0]     i_unstored,
    input  logic     [      TENANT_W-1:0]     i_tenant,
    output logic                              o_done,
    output logic                              o_err,

    output logic             o_rd_en,
    output logic [ROW_W-1:0] o_rd_addr,
    input  logic [DATA_W-1:0] i_rd_data,

    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_b_valid,
    // Only the response code is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_bresp_t i_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int SEG_W = BLOCK_W + 1;

  typedef struct packed {
    logic last;
    logic [STRB_W-1:0] strb;
  } beat_info_t;

  logic running_r;
  logic err_r;

  // Bursts
  logic [SEG_W-1:0] aw_seg_r;
  logic [LINE_W:0] aw_off_r;
  logic [LINE_W:0] aw_left;
  logic [LINE_W:0] aw_beats;
  logic aw_more;
  logic aw_take;
  logic [LINE_W:0] b_wait_r;

  assign aw_more  = !aw_seg_r[BLOCK_W] && (i_segments[aw_seg_r[BLOCK_W-1:0]].beats != '0);
  assign aw_left  = i_segments[aw_seg_r[BLOCK_W-1:0]].beats - aw_off_r;
  assign aw_beats = (aw_left > 7'(BG_BURST_MAX)) ? 7'(BG_BURST_MAX) : aw_left;

  always_comb begin
    o_mem_wr        = '0;
    o_mem_wr.addr   = chunk_addr(i_segments[aw_seg_r[BLOCK_W-1:0]].ptr + CHUNK_PTR_W'(aw_off_r));
    o_mem_wr.len    = MEM_LEN_W'(aw_beats - 7'd1);
    o_mem_wr.tenant = i_tenant;
    o_mem_wr.mclass = CLASS_MIGR;
    o_mem_wr.bg     = 1'b1;
    o_mem_wr.ctx    = read_ctx(JOB_W'(JOB), '0);
  end

  assign o_mem_wr_valid = running_r && aw_more;
  assign aw_take = o_mem_wr_valid && i_mem_wr_ready;

  // Beats, read from the staging rows in the same order
  logic [SEG_W-1:0] rd_seg_r;
  logic [LINE_W:0] rd_off_r;
  logic rd_more;
  logic [BEAT_COUNT_W:0] credit_r;
  logic inflight_r;
  beat_info_t info;
  beat_info_t inflight_info_r;
  logic [LINE_W:0] rd_beats;

  assign rd_beats  = i_segments[rd_seg_r[BLOCK_W-1:0]].beats;
  assign rd_more   = !rd_seg_r[BLOCK_W] && (rd_beats != '0);
  assign o_rd_en   = running_r && rd_more && (credit_r < (BEAT_COUNT_W + 1)'(BEAT_DEPTH));
  assign o_rd_addr = i_segments[rd_seg_r[BLOCK_W-1:0]].row + ROW_W'(rd_off_r);

  // Strobes of a slot beat: a slot is written only if its line is stored there
  always_comb begin
    info.last = (rd_off_r[3:0] == 4'd15) || (rd_off_r + 7'd1 == rd_beats);
    info.strb = '1;
    if (i_hot && rd_off_r < slot_beats(i_slot_size)) begin
      case (i_slot_size)
        SLOT_16: begin
          for (int s = 0; s < 4; s++) begin
            info.strb[16*s+:16] = {16{!i_unstored[{rd_off_r[3:0], 2'(s)}]}};
          end
        end
        SLOT_32: begin
          for (int s = 0; s < 2; s++) begin
            info.strb[32*s+:32] = {32{!i_unstored[{rd_off_r[4:0], 1'(s)}]}};
          end
        end
        default: info.strb = {STRB_W{!i_unstored[rd_off_r[LINE_W-1:0]]}};
      endcase
    end
  end

  logic queue_ready;
  logic queue_valid;
  beat_info_t queue_info;
  logic [DATA_W-1:0] queue_data;
  // The queue's room is tracked by the read credit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop;

  imc_fifo #(
      .WIDTH($bits(beat_info_t) + DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(inflight_r),
      .o_ready(queue_ready),
      .i_data ({inflight_info_r, i_rd_data}),
      .o_valid(queue_valid),
      .i_ready(pop),
      .o_data ({queue_info, queue_data}),
      .o_count(queue_count)
  );

  assign o_mem_wdata_valid = queue_valid;
  assign o_mem_wdata.data  = queue_data;
  assign o_mem_wdata.strb  = queue_info.strb;
  assign o_mem_wdata.last  = queue_info.last;
  assign pop = o_mem_wdata_valid && i_mem_wdata_ready;

  always_ff @(posedge i_clk) begin
    inflight_info_r <= info;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r  <= 1'b0;
      err_r      <= 1'b0;
      aw_seg_r   <= '0;
      aw_off_r   <= '0;
      rd_seg_r   <= '0;
      rd_off_r   <= '0;
      credit_r   <= '0;
      inflight_r <= 1'b0;
      b_wait_r   <= '0;
    end else begin
      inflight_r <= o_rd_en;
      credit_r <= credit_r + (BEAT_COUNT_W + 1)'(o_rd_en) - (BEAT_COUNT_W + 1)'(pop);
      b_wait_r <= b_wait_r + 7'(aw_take) - 7'(i_b_valid);
      if (i_b_valid && i_b.resp[1]) begin
        err_r <= 1'b1;
      end
      if (i_start) begin
        running_r <= 1'b1;
        err_r     <= 1'b0;
        aw_seg_r  <= '0;
        aw_off_r  <= '0;
        rd_seg_r  <= '0;
        rd_off_r  <= '0;
      end else if (running_r) begin
        if (aw_take) begin
          if (aw_off_r + aw_beats == i_segments[aw_seg_r[BLOCK_W-1:0]].beats) begin
            aw_seg_r <= aw_seg_r + 1'b1;
            aw_off_r <= '0;
          end else begin
            aw_off_r <= aw_off_r + aw_beats;
          end
        end
        if (o_rd_en) begin
          if (rd_off_r + 7'd1 == rd_beats) begin
            rd_seg_r <= rd_seg_r + 1'b1;
            rd_off_r <= '0;
          end else begin
            rd_off_r <= rd_off_r + 7'd1;
          end
        end
        if (!aw_more && !rd_more && credit_r == '0 && b_wait_r == '0) begin
          running_r <= 1'b0;
        end
      end
    end
  end

  assign o_done = !running_r && !i_start;
  assign o_err  = err_r;

  // Assertions
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> queue_ready);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wr_valid && !i_mem_wr_ready |=> o_mem_wr_valid && $stable(
      o_mem_wr
  ));
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wr_valid |-> o_mem_wr.len < MEM_LEN_W'(BG_BURST_MAX));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_wait_r != '0 || aw_take);
  a_segments_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && i_segments[0].beats == '0 |-> i_segments[1].beats == '0);

endmodule
