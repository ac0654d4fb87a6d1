// Page load into a job buffer. A ZERO page is filled with zeros. For a HOT page we read the
// slot area into the top rows of the buffer and decode it upwards in place, so every row is
// read before a decoded line overwrites it. Exception lines are read last, one beat each,
// straight into their own rows. Error responses and decode faults are reported at the end.
module imc_migrate_load
  import imc_pkg::*;
  import imc_migrate_pkg::*;
#(
    parameter int JOB = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    // Only the HOT fields and the zero map are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TENANT_W-1:0] i_tenant,
    output logic o_done,
    output logic o_err,

    output logic       o_mem_rd_valid,
    input  logic       i_mem_rd_ready,
    output mem_req_t   o_mem_rd,
    input  logic       i_rdata_valid,
    // The last flag is not needed, beats are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t i_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              o_rd_en,
    output logic [LINE_W-1:0] o_rd_addr,
    input  logic [DATA_W-1:0] i_rd_data,
    output logic              o_wr_en,
    output logic [LINE_W-1:0] o_wr_addr,
    output logic [DATA_W-1:0] o_wr_data
);

  typedef enum logic [2:0] {
    L_IDLE,
    L_ZERO,
    L_SLOTS,
    L_DECODE,
    L_EXC,
    L_FINISH
  } load_state_e;

  load_state_e state_r;
  logic [LINE_W:0] count_r;
  logic [7:0] beats_out_r;
  logic err_r;
  logic [LINES_PER_PAGE-1:0] exc_map_r;
  // Only some fields of the layout are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hot_layout_t hot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W:0] slot_area;
  logic [LINE_W-1:0] slot_base;

  assign hot       = i_entry.layout.hot;
  assign slot_area = slot_beats(hot.slot_size);
  assign slot_base = LINE_W'(7'd64 - slot_area);

  // Read requests
  logic [LINE_W:0] burst_beats;
  logic [LINE_W-1:0] exc_line;
  logic exc_needed;
  logic rd_take;

  assign burst_beats = ((slot_area - count_r) > 7'(BG_BURST_MAX)) ? 7'(BG_BURST_MAX) :
                       (slot_area - count_r);
  assign exc_line = hot.exc_line[count_r[EXC_W-1:0]];
  assign exc_needed = !i_entry.zero_map[exc_line];

  always_comb begin
    o_mem_rd_valid  = 1'b0;
    o_mem_rd        = '0;
    o_mem_rd.tenant = i_tenant;
    o_mem_rd.mclass = CLASS_MIGR;
    o_mem_rd.bg     = 1'b1;
    if (state_r == L_SLOTS && count_r < slot_area) begin
      o_mem_rd_valid = 1'b1;
      o_mem_rd.addr  = chunk_addr(hot.chunk_ptr + CHUNK_PTR_W'(count_r));
      o_mem_rd.len   = MEM_LEN_W'(burst_beats - 7'd1);
      o_mem_rd.ctx   = read_ctx(JOB_W'(JOB), ROW_W'(slot_base + LINE_W'(count_r)));
    end else if (state_r == L_EXC && count_r < 7'(hot.exc_count) && exc_needed) begin
      o_mem_rd_valid = 1'b1;
      o_mem_rd.addr  = chunk_addr(hot.chunk_ptr + CHUNK_PTR_W'(slot_area) + CHUNK_PTR_W'(count_r));
      o_mem_rd.len   = '0;
      o_mem_rd.ctx   = read_ctx(JOB_W'(JOB), ROW_W'(exc_line));
    end
  end

  assign rd_take = o_mem_rd_valid && i_mem_rd_ready;

  // Decode pipeline
  logic dec_in_valid_r;
  logic [LINE_W-1:0] dec_in_line_r;
  logic [DATA_W-1:0] dec_slot;
  logic dec_valid;
  // The tag carries the line in its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENC_TAG_W-1:0] dec_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dec_bad;
  logic [DATA_W-1:0] dec_line;
  logic [LINE_W-1:0] dec_row;
  logic [2:0] dec_inflight_r;
  logic dec_issue;

  assign dec_issue = (state_r == L_DECODE) && (count_r < 7'd64);

  always_comb begin
    case (hot.slot_size)
      SLOT_16: dec_slot = DATA_W'(i_rd_data[dec_in_line_r[1:0]*128+:128]);
      SLOT_32: dec_slot = DATA_W'(i_rd_data[dec_in_line_r[0]*256+:256]);
      default: dec_slot = i_rd_data;
    endcase
  end

  always_comb begin
    case (hot.slot_size)
      SLOT_16: dec_row = slot_base + {2'b00, count_r[5:2]};
      SLOT_32: dec_row = slot_base + {1'b0, count_r[5:1]};
      default: dec_row = count_r[LINE_W-1:0];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_in_valid_r <= 1'b0;
    end else begin
      dec_in_valid_r <= dec_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_in_line_r <= count_r[LINE_W-1:0];
  end

  imc_hot_dec #(
      .TAG_W(ENC_TAG_W)
  ) u_dec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (dec_in_valid_r),
      .i_tag      (ENC_TAG_W'(dec_in_line_r)),
      .i_slot_size(hot.slot_size),
      .i_slot     (dec_slot),
      .o_valid    (dec_valid),
      .o_tag      (dec_tag),
      .o_bad      (dec_bad),
      .o_line     (dec_line)
  );

  logic [LINE_W-1:0] out_line;
  logic out_zero;
  logic out_bad;

  assign out_line = dec_tag[LINE_W-1:0];
  assign out_zero = i_entry.zero_map[out_line];
  assign out_bad  = dec_valid && dec_bad && !out_zero && !exc_map_r[out_line];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_inflight_r <= '0;
    end else begin
      dec_inflight_r <= dec_inflight_r + 3'(dec_issue) - 3'(dec_valid);
    end
  end

  // Buffer ports
  assign o_rd_en   = dec_issue;
  assign o_rd_addr = dec_row;

  always_comb begin
    o_wr_en   = 1'b0;
    o_wr_addr = '0;
    o_wr_data = '0;
    if (i_rdata_valid) begin
      o_wr_en   = 1'b1;
      o_wr_addr = i_rdata.ctx[LINE_W-1:0] + i_rdata.beat[LINE_W-1:0];
      o_wr_data = i_rdata.data;
    end else if (dec_valid) begin
      o_wr_en   = 1'b1;
      o_wr_addr = out_line;
      o_wr_data = out_zero ? '0 : dec_line;
    end else if (state_r == L_ZERO) begin
      o_wr_en   = 1'b1;
      o_wr_addr = count_r[LINE_W-1:0];
    end
  end

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= L_IDLE;
      count_r     <= '0;
      beats_out_r <= '0;
      err_r       <= 1'b0;
      exc_map_r   <= '0;
    end else begin
      beats_out_r <= beats_out_r + (rd_take ? 8'(o_mem_rd.len) + 8'd1 : 8'd0) - 8'(i_rdata_valid);
      if (i_rdata_valid && i_rdata.resp[1]) begin
        err_r <= 1'b1;
      end
      if (out_bad) begin
        err_r <= 1'b1;
      end
      case (state_r)
        L_IDLE: begin
          if (i_start) begin
            err_r <= 1'b0;
            count_r <= '0;
            exc_map_r <= '0;
            for (int k = 0; k < MAX_EXC; k++) begin
              if (EXC_COUNT_W'(k) < hot.exc_count) begin
                exc_map_r[hot.exc_line[k]] <= 1'b1;
              end
            end
            if (i_entry.ptype == PAGE_HOT) begin
              state_r <= L_SLOTS;
            end else begin
              state_r <= L_ZERO;
            end
          end
        end
        L_ZERO: begin
          count_r <= count_r + 7'd1;
          if (count_r == 7'd63) begin
            state_r <= L_FINISH;
          end
        end
        L_SLOTS: begin
          if (rd_take) begin
            count_r <= count_r + burst_beats;
          end
          if (count_r >= slot_area && beats_out_r == '0) begin
            count_r <= '0;
            state_r <= L_DECODE;
          end
        end
        L_DECODE: begin
          if (dec_issue) begin
            count_r <= count_r + 7'd1;
          end else if (dec_inflight_r == '0 && !dec_in_valid_r) begin
            count_r <= '0;
            state_r <= L_EXC;
          end
        end
        L_EXC: begin
          if (rd_take || (count_r < 7'(hot.exc_count) && !exc_needed)) begin
            count_r <= count_r + 7'd1;
          end
          if (count_r >= 7'(hot.exc_count) && beats_out_r == '0) begin
            state_r <= L_FINISH;
          end
        end
        default: begin
          state_r <= L_IDLE;
        end
      endcase
    end
  end

  assign o_done = (state_r == L_FINISH);
  assign o_err  = err_r;

  // Assertions
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_rd_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid |-> o_mem_rd.len < MEM_LEN_W'(BG_BURST_MAX));
  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdata_valid |-> beats_out_r != '0);
  a_rdata_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rdata_valid |-> i_rdata.ctx[MEM_CTX_W-1-:JOB_W] == JOB_W'(JOB));
  a_no_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rdata_valid && dec_valid));

endmodule
