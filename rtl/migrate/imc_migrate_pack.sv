// Second encoding pass of a rewrite. Every row of the page is encoded again and the slots of the
// chosen size are packed into 64 B beats, followed by the exception lines raw. The beats are
// written to the staging rows in chunk order, so the write-out can later send every burst at
// full rate. The buffer's write port is ours during this pass, so the pass never stalls.
module imc_migrate_pack
  import imc_pkg::*;
  import imc_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_start,
    // Only the slot size and the exceptions are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  layout_t i_layout,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    o_done,

    output logic              o_rd_en,
    output logic [LINE_W-1:0] o_rd_addr,

    output logic                 o_enc_valid,
    output logic [ENC_TAG_W-1:0] o_enc_tag,
    input  logic                 i_enc_valid,
    input  logic [ENC_TAG_W-1:0] i_enc_tag,
    input  logic [        255:0] i_enc_slot,
    input  logic [   DATA_W-1:0] i_enc_line,

    output logic              o_wr_en,
    output logic [ ROW_W-1:0] o_wr_addr,
    output logic [DATA_W-1:0] o_wr_data
);

  localparam int ITEM_W = LINE_W + 2;
  localparam int TAG_EXC = 7;
  localparam int TAG_COMPLETE = 6;

  logic running_r;
  logic [ITEM_W-1:0] item_r;
  logic [ITEM_W-1:0] item_end;
  logic [LINE_W:0] total_beats;
  logic [LINE_W:0] beat_r;
  logic item_exc;
  logic item_complete;
  logic issue;

  assign total_beats = slot_beats(i_layout.slot_size) + 7'(i_layout.exc_count);
  assign item_end    = ITEM_W'(64) + ITEM_W'(i_layout.exc_count);
  assign item_exc    = item_r[LINE_W];

  always_comb begin
    case (i_layout.slot_size)
      SLOT_16: item_complete = item_exc || (item_r[1:0] == 2'd3);
      SLOT_32: item_complete = item_exc || item_r[0];
      default: item_complete = 1'b1;
    endcase
  end

  assign issue     = running_r && (item_r < item_end);
  assign o_rd_en   = issue;
  assign o_rd_addr = item_exc ? i_layout.exc_line[item_r[EXC_W-1:0]] : item_r[LINE_W-1:0];

  logic enc_valid_r;
  logic [ENC_TAG_W-1:0] enc_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_valid_r <= 1'b0;
    end else begin
      enc_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    enc_tag_r <= '0;
    enc_tag_r[TAG_EXC] <= item_exc;
    enc_tag_r[TAG_COMPLETE] <= item_complete;
    enc_tag_r[LINE_W-1:0] <= item_r[LINE_W-1:0];
  end

  assign o_enc_valid = enc_valid_r;
  assign o_enc_tag   = enc_tag_r;

  // Beat packing
  logic [DATA_W-1:0] acc_r;
  logic [DATA_W-1:0] acc_next;
  logic push;

  always_comb begin
    acc_next = acc_r;
    if (i_enc_tag[TAG_EXC]) begin
      acc_next = i_enc_line;
    end else begin
      case (i_layout.slot_size)
        SLOT_16: acc_next[i_enc_tag[1:0]*128+:128] = i_enc_slot[127:0];
        SLOT_32: acc_next[i_enc_tag[0]*256+:256] = i_enc_slot;
        default: acc_next = i_enc_line;
      endcase
    end
  end

  assign push = i_enc_valid && i_enc_tag[TAG_COMPLETE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (i_enc_valid) begin
      acc_r <= push ? '0 : acc_next;
    end
  end

  assign o_wr_en   = push;
  assign o_wr_addr = ROW_W'(STAGE_BASE) + ROW_W'(beat_r);
  assign o_wr_data = acc_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      item_r    <= '0;
      beat_r    <= '0;
    end else begin
      if (push) begin
        beat_r <= beat_r + 7'd1;
      end
      if (i_start) begin
        running_r <= 1'b1;
        item_r    <= (i_layout.slot_size == SLOT_0) ? ITEM_W'(64) : '0;
        beat_r    <= '0;
      end else if (running_r) begin
        if (issue) begin
          item_r <= item_r + 1'b1;
        end
        if (beat_r + 7'(push) == total_beats) begin
          running_r <= 1'b0;
        end
      end
    end
  end

  assign o_done = !running_r && !i_start;

  // Assertions
  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> beat_r < total_beats);

endmodule
