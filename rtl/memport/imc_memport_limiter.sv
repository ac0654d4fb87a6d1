// Background limiter. Beats of background bursts are counted when they cross R or W,
// in 256-cycle sub-windows. The used figure is the last sixteen sub-windows plus the
// current one plus the beats admitted but not yet transferred. Admissions are added to
// it one cycle late, so the room offered in a cycle also deducts the admissions of the
// cycle before, and one read and one write can be admitted in every cycle. A background
// path that cannot get in joins a rotation, and the path holding the claim is the only one
// admitted until it is granted.
module imc_memport_limiter
  import imc_pkg::*;
  import imc_memport_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [BG_SHARE_W-1:0] i_bg_share,

    input logic                    i_rd_admit,
    input logic [BEATS_W-1:0]      i_rd_admit_beats,
    input logic [MEM_RD_SRC_W-1:0] i_rd_admit_src,
    input logic                    i_wr_admit,
    input logic [BEATS_W-1:0]      i_wr_admit_beats,
    input logic [MEM_WR_SRC_W-1:0] i_wr_admit_src,
    input logic                    i_rd_beat,
    input logic                    i_wr_beat,

    // Paths with a background request, and those that cannot get in
    input logic [NUM_PATHS-1:0] i_path_bg,
    input logic [NUM_PATHS-1:0] i_path_wait,

    output logic [BG_USED_W-1:0] o_rd_room,
    output logic [BG_USED_W-1:0] o_wr_room,
    output logic [BG_USED_W-1:0] o_room_all,

    output logic                      o_claim_valid,
    output logic [NUM_MEM_RD_SRC-1:0] o_rd_claim,
    output logic [NUM_MEM_WR_SRC-1:0] o_wr_claim
);

  localparam int ROOM_W = BG_USED_W + 1;
  localparam int PATH_SPAN = 1 << PATH_W;

  logic [BG_SUB_CYCLE_W-1:0] cycle_r;
  logic [BG_SUB_INDEX_W-1:0] oldest_r;
  logic [BG_SUBWINDOWS-1:0][BG_COUNT_W-1:0] history_r;
  logic [BG_COUNT_W-1:0] current_r;
  logic [BG_COUNT_W-1:0] current_nxt;
  logic [BG_USED_W-1:0] used_r;
  logic [BG_USED_W-1:0] used_nxt;
  logic [BG_USED_W-1:0] outstanding_r;
  logic [BG_SHARE_W-1:0] share_r;
  logic rd_admit_r;
  logic wr_admit_r;
  logic [BEATS_W-1:0] rd_admit_beats_r;
  logic [BEATS_W-1:0] wr_admit_beats_r;
  logic [BG_USED_W-1:0] admitted;
  logic [1:0] beats_now;
  logic boundary;
  logic phase_r;
  logic signed [ROOM_W-1:0] room_full;
  logic signed [ROOM_W-1:0] room_kept;
  logic [BG_USED_W-1:0] room_all;
  logic [BG_USED_W-1:0] room_part;
  logic [MEM_RD_SRC_W-1:0] rd_admit_src_r;
  logic [MEM_WR_SRC_W-1:0] wr_admit_src_r;
  logic [NUM_PATHS-1:0] admitted_path;
  logic [NUM_PATHS-1:0] wait_r;
  logic [NUM_PATHS-1:0] eligible;
  logic claim_valid_r;
  logic [PATH_W-1:0] claim_path_r;
  logic [PATH_W-1:0] last_r;
  logic [PATH_W-1:0] next_path;
  logic claim_end;
  logic [PATH_SPAN-1:0] admitted_span;
  logic [PATH_SPAN-1:0] bg_span;
  logic [PATH_SPAN-1:0] eligible_span;

  // Admission register
  // The grant that admits a burst ends late in its cycle, so its beats reach the used
  // figure one cycle later and are deducted from the room meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_admit_r <= 1'b0;
      wr_admit_r <= 1'b0;
    end else begin
      rd_admit_r <= i_rd_admit;
      wr_admit_r <= i_wr_admit;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_admit_beats_r <= i_rd_admit_beats;
    wr_admit_beats_r <= i_wr_admit_beats;
    rd_admit_src_r <= i_rd_admit_src;
    wr_admit_src_r <= i_wr_admit_src;
  end

  assign admitted = (rd_admit_r ? BG_USED_W'(rd_admit_beats_r) : '0) +
      (wr_admit_r ? BG_USED_W'(wr_admit_beats_r) : '0);
  assign beats_now = 2'(i_rd_beat) + 2'(i_wr_beat);
  assign boundary = (cycle_r == '1);
  assign current_nxt = current_r + BG_COUNT_W'(beats_now);

  always_comb begin
    used_nxt = used_r + admitted;
    if (boundary) begin
      used_nxt = used_nxt - BG_USED_W'(history_r[oldest_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      oldest_r <= '0;
      history_r <= '0;
      current_r <= '0;
      used_r <= '0;
      outstanding_r <= '0;
      share_r <= '0;
      phase_r <= 1'b0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      phase_r <= !phase_r;
      share_r <= i_bg_share;
      used_r <= used_nxt;
      outstanding_r <= outstanding_r + admitted - BG_USED_W'(beats_now);
      if (boundary) begin
        history_r[oldest_r] <= current_nxt;
        oldest_r <= oldest_r + 1'b1;
        current_r <= '0;
      end else begin
        current_r <= current_nxt;
      end
    end
  end

  // Room left in the share
  // Both channels may admit in the same cycle. One of them sees the whole room and the
  // other the room less one longest burst, alternating every cycle, so the two bursts
  // together always fit and neither channel waits more than a cycle for the whole room.
  // The room comes from flops only, which keeps the share register and the adders off
  // the grant path.
  assign room_full = ROOM_W'(share_r) - ROOM_W'(used_r) - ROOM_W'(admitted);
  assign room_kept = room_full - ROOM_W'(BG_BURST_MAX);
  assign room_all = (room_full < 0) ? '0 : BG_USED_W'(room_full);
  assign room_part = (room_kept < 0) ? '0 : BG_USED_W'(room_kept);
  assign o_rd_room = phase_r ? room_part : room_all;
  assign o_wr_room = phase_r ? room_all : room_part;
  assign o_room_all = room_all;

  // Claims
  // A path waits from a cycle in which its background request does not fit the whole room,
  // finds no slot or is held back by another path's claim, until it is admitted. The claim
  // goes round the waiting paths, one at a time, and ends when the claimed path is admitted.
  always_comb begin
    admitted_path = '0;
    if (rd_admit_r) begin
      admitted_path[PATH_W'(rd_admit_src_r)] = 1'b1;
    end
    if (wr_admit_r) begin
      admitted_path[PATH_W'(NUM_MEM_RD_SRC)+PATH_W'(wr_admit_src_r)] = 1'b1;
    end
  end

  // Path vectors padded to a power of two, so that no index runs past their end
  assign eligible = wait_r & ~admitted_path;
  assign admitted_span = PATH_SPAN'(admitted_path);
  assign bg_span = PATH_SPAN'(i_path_bg);
  assign eligible_span = PATH_SPAN'(eligible);
  assign claim_end = admitted_span[claim_path_r] || !bg_span[claim_path_r];

  always_comb begin
    next_path = last_r;
    for (int step = NUM_PATHS; step >= 1; step--) begin
      logic [PATH_W:0] sum;
      logic [PATH_W-1:0] path;
      sum = {1'b0, last_r} + (PATH_W + 1)'(step);
      path = (sum >= (PATH_W + 1)'(NUM_PATHS)) ? PATH_W'(sum - (PATH_W + 1)'(NUM_PATHS)) :
          PATH_W'(sum);
      if (eligible_span[path]) begin
        next_path = path;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      claim_valid_r <= 1'b0;
      claim_path_r <= '0;
      last_r <= '0;
    end else begin
      wait_r <= i_path_wait | eligible;
      if (claim_valid_r) begin
        if (claim_end) begin
          claim_valid_r <= 1'b0;
        end
      end else if (eligible != '0) begin
        claim_valid_r <= 1'b1;
        claim_path_r <= next_path;
        last_r <= next_path;
      end
    end
  end

  assign o_claim_valid = claim_valid_r;

  always_comb begin
    o_rd_claim = '0;
    o_wr_claim = '0;
    for (int path = 0; path < NUM_PATHS; path++) begin
      if (claim_path_r == PATH_W'(path)) begin
        if (path < NUM_MEM_RD_SRC) begin
          o_rd_claim[path] = 1'b1;
        end else begin
          o_wr_claim[path-NUM_MEM_RD_SRC] = 1'b1;
        end
      end
    end
  end

  // Assertions
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    BG_USED_W'(beats_now) <= outstanding_r + admitted);
  a_rd_admit_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_admit |-> BG_USED_W'(i_rd_admit_beats) <= o_rd_room);
  a_wr_admit_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_admit |-> BG_USED_W'(i_wr_admit_beats) <= o_wr_room);
  a_claim_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_path_r < PATH_W'(NUM_PATHS));
  a_claim_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_valid_r && $past(
      claim_valid_r
  ) |-> (admitted_path & ~(NUM_PATHS'(1) << claim_path_r)) == '0);
  a_both_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_admit && i_wr_admit |->
      ROOM_W'(i_rd_admit_beats) + ROOM_W'(i_wr_admit_beats) <= room_full);

endmodule
