// Responses and page holds of imc_ingress as concurrent assertions, bound into every instance
module imc_ingress_props
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_TENANTS-1:0]                  i_s_awvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_awready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_awid,
    input logic [NUM_TENANTS-1:0]                  i_s_wvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_wready,
    input logic [NUM_TENANTS-1:0]                  i_s_wlast,
    input logic [NUM_TENANTS-1:0]                  o_s_bvalid,
    input logic [NUM_TENANTS-1:0]                  i_s_bready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_bid,
    input logic [NUM_TENANTS-1:0]                  i_s_arvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_arready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_arid,
    input logic [NUM_TENANTS-1:0][            7:0] i_s_arlen,
    input logic [NUM_TENANTS-1:0]                  o_s_rvalid,
    input logic [NUM_TENANTS-1:0]                  i_s_rready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_rid,
    input logic [NUM_TENANTS-1:0]                  o_s_rlast,

    input logic      o_disp_valid,
    input logic      i_disp_ready,
    input host_req_t o_disp,
    input logic      i_hot_done_valid,
    input req_done_t i_hot_done,

    input logic                i_hold_req_valid,
    input logic                o_hold_req_ready,
    input hold_req_t           i_hold_req,
    input logic [NUM_JOBS-1:0] o_hold_granted,
    input logic [NUM_JOBS-1:0] i_hold_release,

    input logic o_idle
);

  localparam int TAGS = 2 ** TRK_W;
  localparam int IDS = 2 ** HOST_ID_W;
  localparam int QUEUE = 64;
  localparam int QUEUE_W = $clog2(QUEUE);

  // Bursts owed per port and ID, oldest first, as AxLEN of reads
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W:0] rd_count;
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W-1:0] rd_head;
  logic [7:0] rd_len[NUM_TENANTS][IDS][QUEUE];
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W:0] wr_count;
  logic [NUM_TENANTS-1:0][7:0] beat;
  logic [NUM_TENANTS-1:0] in_burst;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] burst_id;
  logic [NUM_TENANTS-1:0][QUEUE_W:0] w_owed;
  logic [NUM_TENANTS-1:0][QUEUE_W+1:0] rd_total;
  logic [NUM_TENANTS-1:0][QUEUE_W+1:0] wr_total;
  logic [NUM_TENANTS-1:0][7:0] head_len;

  // Requests at the hot path, and the holds
  logic [TAGS-1:0] at_hot;
  logic [TAGS-1:0][HPN_W-1:0] hot_hpn;
  logic [NUM_JOBS-1:0] hold_on;
  logic [NUM_JOBS-1:0][HPN_W-1:0] hold_hpn;
  logic [NUM_JOBS-1:0] held_at_hot;
  logic [NUM_JOBS-1:0] held_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count <= '0;
      rd_head  <= '0;
      wr_count <= '0;
      beat     <= '0;
      in_burst <= '0;
      burst_id <= '0;
      w_owed   <= '0;
      rd_total <= '0;
      wr_total <= '0;
    end else begin
      for (int port = 0; port < NUM_TENANTS; port++) begin
        logic [HOST_ID_W-1:0] rid;
        logic [HOST_ID_W-1:0] bid;
        logic [HOST_ID_W-1:0] arid;
        logic [HOST_ID_W-1:0] awid;
        logic ar_fire;
        logic r_done;
        logic aw_fire;
        logic b_fire;
        rid = o_s_rid[port];
        bid = o_s_bid[port];
        arid = i_s_arid[port];
        awid = i_s_awid[port];
        ar_fire = i_s_arvalid[port] && o_s_arready[port];
        r_done = o_s_rvalid[port] && i_s_rready[port] && o_s_rlast[port];
        aw_fire = i_s_awvalid[port] && o_s_awready[port];
        b_fire = o_s_bvalid[port] && i_s_bready[port];

        if (o_s_rvalid[port] && i_s_rready[port]) begin
          beat[port]     <= o_s_rlast[port] ? 8'd0 : beat[port] + 8'd1;
          in_burst[port] <= !o_s_rlast[port];
          burst_id[port] <= rid;
        end
        if (ar_fire) begin
          rd_len[port][arid][QUEUE_W'(rd_head[port][arid] + QUEUE_W'(rd_count[port][arid]))] <=
              i_s_arlen[port];
        end
        if (r_done) begin
          rd_head[port][rid] <= rd_head[port][rid] + 1'b1;
        end
        if (ar_fire && !(r_done && rid == arid)) begin
          rd_count[port][arid] <= rd_count[port][arid] + 1'b1;
        end
        if (r_done && !(ar_fire && rid == arid)) begin
          rd_count[port][rid] <= rd_count[port][rid] - 1'b1;
        end
        if (aw_fire && !(b_fire && bid == awid)) begin
          wr_count[port][awid] <= wr_count[port][awid] + 1'b1;
        end
        if (b_fire && !(aw_fire && bid == awid)) begin
          wr_count[port][bid] <= wr_count[port][bid] - 1'b1;
        end
        rd_total[port] <= rd_total[port] + (QUEUE_W + 2)'(ar_fire) - (QUEUE_W + 2)'(r_done);
        wr_total[port] <= wr_total[port] + (QUEUE_W + 2)'(aw_fire) - (QUEUE_W + 2)'(b_fire);
        w_owed[port] <= w_owed[port] +
            (QUEUE_W + 1)'(i_s_wvalid[port] && o_s_wready[port] && i_s_wlast[port]) -
            (QUEUE_W + 1)'(b_fire);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_TENANTS; port++) begin
      head_len[port] = rd_len[port][o_s_rid[port]][rd_head[port][o_s_rid[port]]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_hot  <= '0;
      hold_on <= '0;
    end else begin
      if (o_disp_valid && i_disp_ready) begin
        at_hot[o_disp.tag]  <= 1'b1;
        hot_hpn[o_disp.tag] <= o_disp.hpn;
      end
      if (i_hot_done_valid) begin
        at_hot[i_hot_done.tag] <= 1'b0;
      end
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (i_hold_release[job]) begin
          hold_on[job] <= 1'b0;
        end
      end
      if (i_hold_req_valid && o_hold_req_ready) begin
        hold_on[i_hold_req.job]  <= 1'b1;
        hold_hpn[i_hold_req.job] <= i_hold_req.hpn;
      end
    end
  end

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      held_at_hot[job] = 1'b0;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (at_hot[tag] && hot_hpn[tag] == hold_hpn[job]) begin
          held_at_hot[job] = 1'b1;
        end
      end
      held_done[job] = i_hot_done_valid && at_hot[i_hot_done.tag] &&
          hot_hpn[i_hot_done.tag] == hold_hpn[job];
    end
  end

  // No response is lost or duplicated
  for (genvar port = 0; port < NUM_TENANTS; port++) begin : g_port
    a_r_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] |-> rd_count[port][o_s_rid[port]] != '0);
    a_r_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] |-> o_s_rlast[port] == (beat[port] == head_len[port]));
    a_r_whole_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] && in_burst[port] |-> o_s_rid[port] == burst_id[port]);
    a_r_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] && !i_s_rready[port] |=> o_s_rvalid[port] && $stable(
        o_s_rid[port]
    ) && $stable(
        o_s_rlast[port]
    ));
    a_b_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid[port] |-> wr_count[port][o_s_bid[port]] != '0 && w_owed[port] != '0);
    a_b_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid[port] && !i_s_bready[port] |=> o_s_bvalid[port] && $stable(
        o_s_bid[port]
    ));
    a_idle_owes_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> rd_total[port] == (QUEUE_W + 2)'(o_s_rvalid[port] && o_s_rlast[port]) &&
          wr_total[port] == (QUEUE_W + 2)'(o_s_bvalid[port]));
  end

  a_dispatch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disp_valid && i_disp_ready |-> !at_hot[o_disp.tag]);

  // No access reads a page in mid-migration
  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job
    a_hold_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_granted[job] |-> hold_on[job]);
    a_hold_no_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_granted[job] && o_disp_valid |-> o_disp.hpn != hold_hpn[job]);
    a_hold_none_at_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_granted[job] |-> !held_at_hot[job] && !held_done[job]);
  end

endmodule

bind imc_ingress imc_ingress_props u_props (.*);
