// Single-beat access sequencer of the allocator with its table of writes awaiting B.
// A command waits while the table holds a write to the same beat, so accesses to the same bytes
// never overlap, and a write is done here once its address and data are accepted. The FSM holds
// the command steady until done, so its data is not copied. The table also feeds the hand-out check.
// While the allocator is fenced a read is refused here instead of being sent, and the entry of a
// write answered with an error is held one cycle longer so that the fence is up before any read
// that waited for it could leave.
module imc_alloc_mem
  import imc_pkg::*;
#(
    parameter  int TABLE_DEPTH = 8,
    localparam int TABLE_IDX_W = $clog2(TABLE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command from the control FSM
    input  logic                   i_cmd_valid,
    output logic                   o_cmd_ready,
    input  logic                   i_cmd_write,
    input  logic [CHUNK_PTR_W-1:0] i_cmd_beat,
    input  logic [     DATA_W-1:0] i_cmd_data,
    input  logic [     STRB_W-1:0] i_cmd_strb,
    input  logic [   TENANT_W-1:0] i_cmd_tenant,
    output logic                   o_cmd_done,
    output logic                   o_cmd_err,
    output logic                   o_cmd_refused,
    output logic [     DATA_W-1:0] o_cmd_rdata,

    // Hand-out check
    input  logic [CHUNK_PTR_W-1:0] i_check_chunk,
    input  logic [CHUNK_PTR_W-1:0] i_check_mask,
    input  logic [CHUNK_PTR_W-1:0] i_check_record,
    output logic                   o_check_hit,

    output logic o_table_empty,
    output logic o_b_err,
    input  logic i_fenced,

    // Memory port
    output logic       o_mem_rd_valid,
    input  logic       i_mem_rd_ready,
    output mem_req_t   o_mem_rd,
    input  logic       i_mem_rdata_valid,
    input  mem_rdata_t i_mem_rdata,
    output logic       o_mem_wr_valid,
    input  logic       i_mem_wr_ready,
    output mem_req_t   o_mem_wr,
    output logic       o_mem_wdata_valid,
    input  logic       i_mem_wdata_ready,
    output mem_wdata_t o_mem_wdata,
    input  logic       i_mem_b_valid,
    input  mem_bresp_t i_mem_b
);

  typedef enum logic [2:0] {
    M_IDLE,
    M_HAZARD,
    M_READ,
    M_READ_DATA,
    M_WRITE
  } mem_state_e;

  mem_state_e                                    state_r;
  mem_state_e                                    state_nxt;

  // Latched command
  logic                                          write_r;
  logic       [CHUNK_PTR_W-1:0]                  beat_r;
  logic       [   TENANT_W-1:0]                  tenant_r;
  logic                                          addr_sent_r;
  logic                                          data_sent_r;
  logic                                          hazard_current_r;

  // Outstanding writes
  logic       [TABLE_DEPTH-1:0]                  entry_valid_r;
  logic       [TABLE_DEPTH-1:0][CHUNK_PTR_W-1:0] entry_beat_r;
  logic       [TABLE_IDX_W-1:0]                  free_idx_r;
  logic       [TABLE_IDX_W-1:0]                  write_idx_r;
  logic                                          conflict_r;
  logic                                          full_r;
  logic                                          check_hit_r;
  logic       [TABLE_DEPTH-1:0]                  entry_set;
  logic       [TABLE_DEPTH-1:0]                  entry_clear;
  logic                                          held_valid_r;
  logic       [TABLE_IDX_W-1:0]                  held_idx_r;
  logic                                          b_err;

  logic                                          addr_fire;
  logic                                          data_fire;
  logic                                          read_fire;

  assign o_cmd_ready = (state_r == M_IDLE);
  assign o_table_empty = (entry_valid_r == '0);
  assign o_check_hit = check_hit_r;

  assign read_fire = o_mem_rd_valid && i_mem_rd_ready;
  assign addr_fire = o_mem_wr_valid && i_mem_wr_ready;
  assign data_fire = o_mem_wdata_valid && i_mem_wdata_ready;

  // Requests
  always_comb begin
    o_mem_rd        = '0;
    o_mem_rd.addr   = chunk_addr(beat_r);
    o_mem_rd.len    = '0;
    o_mem_rd.tenant = tenant_r;
    o_mem_rd.mclass = CLASS_META;
    o_mem_rd.bg     = 1'b1;
    o_mem_wr        = o_mem_rd;
    o_mem_wr.ctx    = MEM_CTX_W'(write_idx_r);
  end

  assign o_mem_rd_valid    = (state_r == M_READ);
  assign o_mem_wr_valid    = (state_r == M_WRITE) && !addr_sent_r;
  assign o_mem_wdata_valid = (state_r == M_WRITE) && !data_sent_r;
  assign o_mem_wdata.last  = 1'b1;
  assign o_mem_wdata.strb  = i_cmd_strb;
  assign o_mem_wdata.data  = i_cmd_data;

  // Sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      M_IDLE: begin
        if (i_cmd_valid) begin
          state_nxt = M_HAZARD;
        end
      end
      M_HAZARD: begin
        if (!write_r && i_fenced) begin
          state_nxt = M_IDLE;
        end else if (hazard_current_r && !conflict_r && !(write_r && full_r)) begin
          state_nxt = write_r ? M_WRITE : M_READ;
        end
      end
      M_READ: begin
        if (read_fire) begin
          state_nxt = M_READ_DATA;
        end
      end
      M_READ_DATA: begin
        if (i_mem_rdata_valid) begin
          state_nxt = M_IDLE;
        end
      end
      M_WRITE: begin
        if ((addr_sent_r || addr_fire) && (data_sent_r || data_fire)) begin
          state_nxt = M_IDLE;
        end
      end
      default: state_nxt = M_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= M_IDLE;
      addr_sent_r      <= 1'b0;
      data_sent_r      <= 1'b0;
      hazard_current_r <= 1'b0;
      o_cmd_done       <= 1'b0;
      o_cmd_err        <= 1'b0;
      o_cmd_refused    <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      o_cmd_done       <= 1'b0;
      o_cmd_err        <= 1'b0;
      o_cmd_refused    <= 1'b0;

      // The compares lag the latched command by one cycle
      hazard_current_r <= (state_r == M_HAZARD);

      if (state_r == M_HAZARD) begin
        addr_sent_r <= 1'b0;
        data_sent_r <= 1'b0;
        if (!write_r && i_fenced) begin
          o_cmd_done    <= 1'b1;
          o_cmd_refused <= 1'b1;
        end
      end else if (state_r == M_WRITE) begin
        if (addr_fire) begin
          addr_sent_r <= 1'b1;
        end
        if (data_fire) begin
          data_sent_r <= 1'b1;
        end
        if (state_nxt == M_IDLE) begin
          o_cmd_done <= 1'b1;
        end
      end else if (state_r == M_READ_DATA && i_mem_rdata_valid) begin
        o_cmd_done <= 1'b1;
        o_cmd_err  <= (i_mem_rdata.resp != RESP_OKAY);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == M_IDLE && i_cmd_valid) begin
      write_r  <= i_cmd_write;
      beat_r   <= i_cmd_beat;
      tenant_r <= i_cmd_tenant;
    end
    if (state_r == M_READ_DATA && i_mem_rdata_valid) begin
      o_cmd_rdata <= i_mem_rdata.data;
    end
  end

  // Table of outstanding writes
  assign b_err = i_mem_b_valid && (i_mem_b.resp != RESP_OKAY);

  always_comb begin
    entry_set   = '0;
    entry_clear = '0;
    if (addr_fire) begin
      entry_set[write_idx_r] = 1'b1;
    end
    if (i_mem_b_valid && !b_err) begin
      entry_clear[TABLE_IDX_W'(i_mem_b.ctx)] = 1'b1;
    end
    if (held_valid_r) begin
      entry_clear[held_idx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
      held_valid_r  <= 1'b0;
      o_b_err       <= 1'b0;
    end else begin
      entry_valid_r <= (entry_valid_r & ~entry_clear) | entry_set;
      held_valid_r  <= b_err;
      o_b_err       <= b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    held_idx_r <= TABLE_IDX_W'(i_mem_b.ctx);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == M_HAZARD) begin
      write_idx_r <= free_idx_r;
    end
    if (addr_fire) begin
      entry_beat_r[write_idx_r] <= beat_r;
    end
  end

  // Hazard and hand-out compares
  always_ff @(posedge i_clk) begin
    logic conflict;
    logic hit;
    logic full;
    logic [TABLE_IDX_W-1:0] free_idx;
    conflict = 1'b0;
    hit      = 1'b0;
    full     = 1'b1;
    free_idx = '0;
    for (int entry = TABLE_DEPTH - 1; entry >= 0; entry--) begin
      if (entry_valid_r[entry]) begin
        if (entry_beat_r[entry] == beat_r) begin
          conflict = 1'b1;
        end
        if (((entry_beat_r[entry] ^ i_check_chunk) & i_check_mask) == '0 ||
            entry_beat_r[entry] == i_check_record) begin
          hit = 1'b1;
        end
      end else begin
        full     = 1'b0;
        free_idx = TABLE_IDX_W'(entry);
      end
    end
    conflict_r  <= conflict;
    check_hit_r <= hit;
    full_r      <= full;
    free_idx_r  <= free_idx;
  end

  // Assertions
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_b_valid |-> entry_valid_r[TABLE_IDX_W'(i_mem_b.ctx)] &&
      !(held_valid_r && held_idx_r == TABLE_IDX_W'(i_mem_b.ctx)));
  a_no_read_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == M_HAZARD && state_nxt == M_READ |-> !i_fenced);
  a_rdata_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rdata_valid |-> state_r == M_READ_DATA);
  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rdata_valid |-> i_mem_rdata.last && i_mem_rdata.beat == '0 && i_mem_rdata.ctx == '0);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wr_valid && !i_mem_wr_ready |=> o_mem_wr_valid && $stable(
      o_mem_wr
  ));
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wdata_valid && !i_mem_wdata_ready |=> o_mem_wdata_valid && $stable(
      o_mem_wdata
  ));
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_rd_valid || o_mem_wr_valid) |-> !conflict_r);

endmodule
