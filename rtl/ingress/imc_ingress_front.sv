// AR and AW capture of the four host ports. Each port decodes its requests on the way into a
// four-entry queue that keeps the port's own order, the AW first when both arrive together.
// READY comes from the queue's fill level alone, so no host input reaches a host output.
module imc_ingress_front
  import imc_pkg::*;
  import imc_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_TENANTS-1:0]                  i_s_awvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_awready,
    input  logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_awid,
    input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_awaddr,
    input  logic [NUM_TENANTS-1:0][            7:0] i_s_awlen,
    input  logic [NUM_TENANTS-1:0][            2:0] i_s_awsize,
    input  logic [NUM_TENANTS-1:0][            1:0] i_s_awburst,
    input  logic [NUM_TENANTS-1:0]                  i_s_arvalid,
    output logic [NUM_TENANTS-1:0]                  o_s_arready,
    input  logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_arid,
    input  logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_araddr,
    input  logic [NUM_TENANTS-1:0][            7:0] i_s_arlen,
    input  logic [NUM_TENANTS-1:0][            2:0] i_s_arsize,
    input  logic [NUM_TENANTS-1:0][            1:0] i_s_arburst,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    // Served requests in each queue, for the holds
    output logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0]            o_queued,
    output logic [NUM_TENANTS-1:0][PORT_QUEUE_DEPTH-1:0][HPN_W-1:0] o_queued_hpn,

    // Oldest request of each port
    output logic      [NUM_TENANTS-1:0] o_req_valid,
    output logic      [NUM_TENANTS-1:0] o_req_write,
    input  logic      [NUM_TENANTS-1:0] i_req_pop,
    output req_info_t [NUM_TENANTS-1:0] o_req
);

  localparam int QUEUE_DEPTH = PORT_QUEUE_DEPTH;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);

  for (genvar port = 0; port < NUM_TENANTS; port++) begin : g_port
    req_info_t aw_info;
    req_info_t ar_info;
    req_info_t [QUEUE_DEPTH-1:0] entry_r;
    req_info_t [QUEUE_DEPTH-1:0] entry_nxt;
    logic [QUEUE_DEPTH-1:0] write_r;
    logic [QUEUE_DEPTH-1:0] write_nxt;
    logic [COUNT_W-1:0] count_r;
    logic [COUNT_W-1:0] count_nxt;
    logic room;
    logic aw_push;
    logic ar_push;

    imc_ingress_decode u_aw_decode (
        .i_tenant_en (i_tenant_en[port]),
        .i_part_base (i_part_base[port]),
        .i_part_limit(i_part_limit[port]),
        .i_id        (i_s_awid[port]),
        .i_addr      (i_s_awaddr[port]),
        .i_len       (i_s_awlen[port]),
        .i_size      (i_s_awsize[port]),
        .i_burst     (i_s_awburst[port]),
        .o_info      (aw_info)
    );

    imc_ingress_decode u_ar_decode (
        .i_tenant_en (i_tenant_en[port]),
        .i_part_base (i_part_base[port]),
        .i_part_limit(i_part_limit[port]),
        .i_id        (i_s_arid[port]),
        .i_addr      (i_s_araddr[port]),
        .i_len       (i_s_arlen[port]),
        .i_size      (i_s_arsize[port]),
        .i_burst     (i_s_arburst[port]),
        .o_info      (ar_info)
    );

    // Room for one AW and one AR, and nothing is taken while the reset is asserted
    assign room              = (count_r <= COUNT_W'(QUEUE_DEPTH - 2)) && i_rst_n;
    assign o_s_awready[port] = room;
    assign o_s_arready[port] = room;
    assign aw_push           = i_s_awvalid[port] && room;
    assign ar_push           = i_s_arvalid[port] && room;

    always_comb begin
      entry_nxt = entry_r;
      write_nxt = write_r;
      count_nxt = count_r;
      if (i_req_pop[port]) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
          entry_nxt[i] = entry_r[i+1];
          write_nxt[i] = write_r[i+1];
        end
        count_nxt = count_nxt - 1'b1;
      end
      if (aw_push) begin
        entry_nxt[SLOT_W'(count_nxt)] = aw_info;
        write_nxt[SLOT_W'(count_nxt)] = 1'b1;
        count_nxt                     = count_nxt + 1'b1;
      end
      if (ar_push) begin
        entry_nxt[SLOT_W'(count_nxt)] = ar_info;
        write_nxt[SLOT_W'(count_nxt)] = 1'b0;
        count_nxt                     = count_nxt + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
        write_r <= '0;
      end else begin
        count_r <= count_nxt;
        write_r <= write_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      entry_r <= entry_nxt;
    end

    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
      assign o_queued[port][slot] = (count_r > COUNT_W'(slot)) && (entry_r[slot].err == ERR_NONE);
      assign o_queued_hpn[port][slot] = entry_r[slot].hpn;
    end

    assign o_req_valid[port] = (count_r != '0);
    assign o_req_write[port] = write_r[0];
    assign o_req[port]       = entry_r[0];
  end

  // Assertions
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_pop & ~o_req_valid) == '0);

endmodule
