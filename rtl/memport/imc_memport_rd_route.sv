// R channel. The RID of a beat selects its slot as the beat crosses the port, which gives
// the requester, context, tenant and beat number, and the beat is handed to that requester
// from a register in the next cycle. The last beat frees the slot.
module imc_memport_rd_route
  import imc_pkg::*;
  import imc_memport_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_alloc,
    input logic     [   RD_SLOT_W-1:0] i_alloc_slot,
    input logic     [MEM_RD_SRC_W-1:0] i_alloc_src,
    // verilator lint_off UNUSEDSIGNAL
    // The address and class are not needed once the request is granted.
    input mem_req_t                    i_alloc_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NUM_RD_SLOTS-1:0] i_busy,

    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [MEM_ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,

    output logic       [NUM_MEM_RD_SRC-1:0] o_rdata_valid,
    output mem_rdata_t                   o_rdata,

    output logic                 o_release,
    output logic [RD_SLOT_W-1:0] o_release_slot,
    output logic                 o_beat,
    output logic                 o_beat_bg,
    output logic [ TENANT_W-1:0] o_beat_tenant,
    output logic                 o_busy
);

  typedef struct packed {
    logic [MEM_RD_SRC_W-1:0] src;
    logic [MEM_CTX_W-1:0] ctx;
    logic [TENANT_W-1:0]  tenant;
    logic                 bg;
    logic [MEM_LEN_W-1:0] len;
  } rd_slot_t;

  rd_slot_t slot_r[NUM_RD_SLOTS];
  logic [NUM_RD_SLOTS-1:0][MEM_LEN_W-1:0] beat_r;
  logic ready_r;
  logic beat_valid;
  rd_slot_t slot;
  logic [MEM_LEN_W-1:0] beat;

  // Slot table
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      slot_r[i_alloc_slot] <= '{
          src: i_alloc_src,
          ctx: i_alloc_req.ctx,
          tenant: i_alloc_req.tenant,
          bg: i_alloc_req.bg,
          len: i_alloc_req.len
      };
    end
  end

  // RREADY stays low until the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_m_rready = ready_r;
  assign beat_valid = i_m_rvalid && ready_r;

  // Slot lookup and beat number
  // The RID is used straight from the port. The lookup is a 64-way mux and an 8-bit
  // increment, well inside the two thirds of a cycle that a port input leaves.
  assign slot = slot_r[i_m_rid];
  assign beat = beat_r[i_m_rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (beat_valid) begin
      beat_r[i_m_rid] <= i_m_rlast ? '0 : beat + 1'b1;
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rdata_valid <= '0;
      o_beat <= 1'b0;
    end else begin
      o_rdata_valid <= beat_valid ? NUM_MEM_RD_SRC'(1) << slot.src : '0;
      o_beat <= beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rdata.ctx   <= slot.ctx;
    o_rdata.beat  <= beat;
    o_rdata.last  <= i_m_rlast;
    o_rdata.resp  <= axi_resp_e'(i_m_rresp);
    o_rdata.data  <= i_m_rdata;
    o_beat_bg     <= slot.bg;
    o_beat_tenant <= slot.tenant;
  end

  assign o_release = beat_valid && i_m_rlast;
  assign o_release_slot = i_m_rid;
  assign o_busy = o_rdata_valid != '0;

  // Assertions
  a_beat_for_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> i_busy[i_m_rid]);
  a_last_at_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid |-> i_m_rlast == (beat == slot.len));
  a_no_alloc_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid && i_alloc |-> i_alloc_slot != i_m_rid);

endmodule
