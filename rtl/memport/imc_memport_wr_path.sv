// W and B channels. Granted writes queue in AW order, and each one takes exactly
// len+1 beats from the data stream of its path's unit. W beats may go out ahead of their AW, as AXI4
// allows, because a slave can wait for WVALID before it raises AWREADY. B responses are
// looked up by BID and handed to the path that owns the slot, which the B frees.
module imc_memport_wr_path
  import imc_pkg::*;
  import imc_memport_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic                 i_alloc,
  input  logic [WR_SLOT_W-1:0] i_alloc_slot,
  input  logic [MEM_WR_SRC_W-1:0] i_alloc_src,
  // verilator lint_off UNUSEDSIGNAL
  // The address and class are not needed once the request is granted.
  input  mem_req_t             i_alloc_req,
  // verilator lint_on UNUSEDSIGNAL
  output logic                 o_room,
  input  logic [NUM_WR_SLOTS-1:0] i_busy,

  input  logic       [NUM_MEM_SRC-1:0] i_wdata_valid,
  output logic       [NUM_MEM_SRC-1:0] o_wdata_ready,
  input  mem_wdata_t [NUM_MEM_SRC-1:0] i_wdata,

  output logic                o_m_wvalid,
  input  logic                i_m_wready,
  output logic [DATA_W-1:0]   o_m_wdata,
  output logic [STRB_W-1:0]   o_m_wstrb,
  output logic                o_m_wlast,
  input  logic                i_m_bvalid,
  output logic                o_m_bready,
  input  logic [MEM_ID_W-1:0] i_m_bid,
  input  logic [1:0]          i_m_bresp,

  output logic [NUM_MEM_WR_SRC-1:0] o_b_valid,
  output mem_bresp_t                o_b,

  output logic                 o_release,
  output logic [WR_SLOT_W-1:0] o_release_slot,
  output logic [TENANT_W-1:0]  o_release_tenant,
  output logic                 o_beat,
  output logic                 o_beat_bg,
  output logic [TENANT_W-1:0]  o_beat_tenant,
  output logic                 o_busy
);

  localparam int ORDER_DEPTH = NUM_WR_SLOTS;

  typedef struct packed {
    logic [MEM_SRC_W-1:0]    stream;
    logic [MEM_WR_SRC_W-1:0] path;
    logic [MEM_LEN_W-1:0]    len;
    logic [TENANT_W-1:0]  tenant;
    logic                 bg;
  } order_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic                bg;
    logic                last;
    logic [STRB_W-1:0]   strb;
    logic [DATA_W-1:0]   data;
  } wbeat_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MEM_WR_SRC_W-1:0] path;
    logic [MEM_CTX_W-1:0]    ctx;
  } wr_slot_t;

  order_t order_in;
  order_t order_head;
  logic order_ready;
  logic order_valid;
  logic order_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(ORDER_DEPTH + 1)-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [MEM_LEN_W-1:0] beat_r;
  logic out_ready;
  logic out_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL
  logic take;
  logic head_last;
  wbeat_t beat_in;
  wbeat_t beat_out;
  wr_slot_t slot_r[NUM_WR_SLOTS];
  wr_slot_t slot;
  logic ready_r;
  logic bvalid_r;
  logic [WR_SLOT_W-1:0] bid_r;
  axi_resp_e bresp_r;

  // AW order queue
  assign order_in = '{
          stream: wr_stream(i_alloc_src),
          path: i_alloc_src,
          len: i_alloc_req.len,
          tenant: i_alloc_req.tenant,
          bg: i_alloc_req.bg
      };

  imc_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_alloc),
    .o_ready(order_ready),
    .i_data (order_in),
    .o_valid(order_valid),
    .i_ready(order_pop),
    .o_data (order_head),
    .o_count(order_count)
  );

  assign o_room = order_ready;

  // W beats of the head burst
  always_comb begin
    o_wdata_ready = '0;
    if (order_valid && out_ready) begin
      o_wdata_ready[order_head.stream] = 1'b1;
    end
  end

  assign take = (o_wdata_ready & i_wdata_valid) != '0;
  assign head_last = (beat_r == order_head.len);
  assign order_pop = take && head_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (take) begin
      beat_r <= head_last ? '0 : beat_r + 1'b1;
    end
  end

  assign beat_in = '{
          tenant: order_head.tenant,
          bg: order_head.bg,
          last: head_last,
          strb: i_wdata[order_head.stream].strb,
          data: i_wdata[order_head.stream].data
      };

  imc_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2)
  ) u_wbeat (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(take),
    .o_ready(out_ready),
    .i_data (beat_in),
    .o_valid(out_valid),
    .i_ready(i_m_wready),
    .o_data (beat_out),
    .o_count(out_count)
  );

  assign o_m_wvalid = out_valid;
  assign o_m_wdata  = beat_out.data;
  assign o_m_wstrb  = beat_out.strb;
  assign o_m_wlast  = beat_out.last;

  // Beat crossing W
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat <= 1'b0;
    end else begin
      o_beat <= out_valid && i_m_wready;
    end
  end

  always_ff @(posedge i_clk) begin
    o_beat_bg     <= beat_out.bg;
    o_beat_tenant <= beat_out.tenant;
  end

  // B channel
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      slot_r[i_alloc_slot] <= '{
          tenant: i_alloc_req.tenant,
          path: i_alloc_src,
          ctx: i_alloc_req.ctx
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      bvalid_r <= 1'b0;
    end else begin
      ready_r  <= 1'b1;
      bvalid_r <= i_m_bvalid && ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bid_r   <= WR_SLOT_W'(i_m_bid);
    bresp_r <= axi_resp_e'(i_m_bresp);
  end

  assign o_m_bready = ready_r;
  assign slot = slot_r[bid_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_b_valid <= '0;
    end else begin
      o_b_valid <= bvalid_r ? NUM_MEM_WR_SRC'(1) << slot.path : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_b.ctx  <= slot.ctx;
    o_b.resp <= bresp_r;
  end

  assign o_release = bvalid_r;
  assign o_release_slot = bid_r;
  assign o_release_tenant = slot.tenant;
  assign o_busy = order_valid || out_valid || bvalid_r || (o_b_valid != '0);

  // Assertions
  a_last_matches:
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_wdata[order_head.stream].last == head_last);
  a_head_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    order_valid |-> order_head.stream == wr_stream(order_head.path));
  a_bid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_bvalid && ready_r |-> i_m_bid < MEM_ID_W'(NUM_WR_SLOTS));
  a_b_for_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> i_busy[bid_r]);

endmodule
