// W channel of one host port. Bursts are taken in AW order; every beat is written into the
// tenant's write buffer line with the byte mask of its lanes and strobes. The first beat into a
// line replaces the line's mask, later beats add to it, so a line reserved again starts clean.
// The head burst sits in a register in front of the queue, and its beat sequence and first
// address are copied when it becomes the head, so the lane mask of a beat starts from flops.
module imc_ingress_wdata
  import imc_pkg::*;
  import imc_ingress_pkg::*;
#(
    parameter int BURSTS = WFIFO_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_push,
    output logic               o_push_ready,
    input  logic   [TRK_W-1:0] i_tag,
    input  burst_t             i_burst,

    // Tracker of the burst at the head
    output logic      [TRK_W-1:0] o_head_tag,
    input  trk_info_t             i_head_info,

    // Beat sequence of the burst next in line
    output logic   [TRK_W-1:0] o_next_tag,
    input  burst_t             i_next_burst,

    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,
    input  logic              i_s_wlast,

    // Write buffer port of this tenant
    output logic              o_wr_valid,
    output logic [ BUF_W-1:0] o_wr_idx,
    output logic [DATA_W-1:0] o_wr_data,
    output logic [STRB_W-1:0] o_wr_mask,
    output logic              o_wr_first,

    // Burst complete, in the cycle its last beat is written
    output logic             o_wdone,
    output logic [TRK_W-1:0] o_wdone_tag
);

  logic [$clog2(BURSTS+1)-1:0] burst_count;
  logic queue_valid;
  logic queue_push;
  logic queue_pop;
  logic [TRK_W-1:0] queue_tag;
  logic head_load;
  logic head_valid;
  logic [TRK_W-1:0] head_tag;
  burst_t head_burst;
  trk_info_t head;
  logic unused_head;
  logic beat_take;
  logic last_beat;
  logic [7:0] beat_r;
  logic [PAGE_OFFSET_W-1:0] addr_r;
  logic [LINE_W-1:0] prev_line_r;
  logic [PAGE_OFFSET_W-1:0] addr;
  logic [LINE_W-1:0] line;
  logic first_touch;

  // Write stage
  logic wr_valid_r;
  logic wr_err_r;
  logic wr_last_r;
  logic [TRK_W-1:0] wr_tag_r;
  logic [BUF_W-1:0] wr_idx_r;
  logic [DATA_W-1:0] wr_data_r;
  logic [STRB_W-1:0] wr_mask_r;
  logic wr_first_r;

  // Burst queue behind the head
  // A burst pushed while the head is empty or leaving, and nothing waits in the queue, goes
  // straight to the head, so its first W beat can be taken in the next cycle.
  assign head_load  = !head_valid || (beat_take && last_beat);
  assign queue_pop  = head_load && queue_valid;
  assign queue_push = i_push && !(head_load && !queue_valid);

  imc_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(BURSTS)
  ) u_burst_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(o_push_ready),
      .i_data (i_tag),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_tag),
      .o_count(burst_count)
  );

  assign o_next_tag = queue_tag;

  // Head burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid <= 1'b0;
      head_tag   <= '0;
      head_burst <= '0;
    end else if (head_load) begin
      head_valid <= queue_valid || i_push;
      head_tag   <= queue_valid ? queue_tag : i_tag;
      head_burst <= queue_valid ? i_next_burst : i_burst;
    end
  end

  assign o_head_tag = head_tag;
  assign head = i_head_info;

  // The tracker fields that name the request are not needed for its data, and the beat sequence
  // comes from the head register
  assign unused_head = ^{head.tenant, head.write, head.id, head.hpn, head.last_line,
                         head.buf_start, head.burst};
  assign o_s_wready = head_valid && i_rst_n;
  assign beat_take = i_s_wvalid && o_s_wready;
  assign last_beat = (beat_r == head_burst.len);
  assign addr = addr_r;
  assign line = addr[PAGE_OFFSET_W-1:LINE_W];

  // A wrapping burst comes back to its first line at the end, so only a change to a line other
  // than the first one starts a new line
  assign first_touch = (beat_r == '0) ||
      ((line != prev_line_r) && (line != head_burst.addr[PAGE_OFFSET_W-1:LINE_W]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r      <= '0;
      prev_line_r <= '0;
    end else if (beat_take) begin
      beat_r      <= last_beat ? '0 : beat_r + 1'b1;
      prev_line_r <= line;
    end
  end

  // Address of the beat in hand, the burst's own address when it becomes the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
    end else if (head_load) begin
      addr_r <= queue_valid ? i_next_burst.addr : i_burst.addr;
    end else if (beat_take) begin
      addr_r <= next_beat_addr(head_burst.size, head_burst.len, head_burst.wrap, addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_err_r   <= 1'b0;
      wr_last_r  <= 1'b0;
      wr_tag_r   <= '0;
      wr_idx_r   <= '0;
      wr_first_r <= 1'b0;
    end else begin
      wr_valid_r <= beat_take;
      wr_err_r   <= head.err;
      wr_last_r  <= last_beat;
      wr_tag_r   <= head_tag;
      wr_idx_r   <= head.buf_base + line - head.first_line;
      wr_first_r <= first_touch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      wr_data_r <= i_s_wdata;
      wr_mask_r <= i_s_wstrb & beat_lanes(head_burst.size, addr[LINE_W-1:0]);
    end
  end

  assign o_wr_valid  = wr_valid_r && !wr_err_r;
  assign o_wr_idx    = wr_idx_r;
  assign o_wr_data   = wr_data_r;
  assign o_wr_mask   = wr_mask_r;
  assign o_wr_first  = wr_first_r;
  assign o_wdone     = wr_valid_r && wr_last_r;
  assign o_wdone_tag = wr_tag_r;

  // Assertions
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> (i_s_wlast == last_beat));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_push_ready);
  a_queue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid == (burst_count != '0));
  a_queue_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid |-> head_valid);
  a_first_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && (beat_r == '0) |-> (addr_r == head_burst.addr));
  a_head_burst_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> (head_burst == head.burst));

endmodule
