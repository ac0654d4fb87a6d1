// Responses and page holds of imc_ingress as concurrent assertions, bound into every instance
module imc_ingress_props
  import imc_pkg::*;
#(
    parameter int TRACKERS = NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_TENANTS-1:0]                  i_s_awvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_awready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_awid,
    input logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_awaddr,
    input logic [NUM_TENANTS-1:0][            7:0] i_s_awlen,
    input logic [NUM_TENANTS-1:0][            2:0] i_s_awsize,
    input logic [NUM_TENANTS-1:0][            1:0] i_s_awburst,
    input logic [NUM_TENANTS-1:0]                  i_s_wvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_wready,
    input logic [NUM_TENANTS-1:0]                  i_s_wlast,
    input logic [NUM_TENANTS-1:0]                  o_s_bvalid,
    input logic [NUM_TENANTS-1:0]                  i_s_bready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_bid,
    input logic [NUM_TENANTS-1:0][            1:0] o_s_bresp,
    input logic [NUM_TENANTS-1:0]                  i_s_arvalid,
    input logic [NUM_TENANTS-1:0]                  o_s_arready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] i_s_arid,
    input logic [NUM_TENANTS-1:0][HOST_ADDR_W-1:0] i_s_araddr,
    input logic [NUM_TENANTS-1:0][            7:0] i_s_arlen,
    input logic [NUM_TENANTS-1:0][            2:0] i_s_arsize,
    input logic [NUM_TENANTS-1:0][            1:0] i_s_arburst,
    input logic [NUM_TENANTS-1:0]                  o_s_rvalid,
    input logic [NUM_TENANTS-1:0]                  i_s_rready,
    input logic [NUM_TENANTS-1:0][  HOST_ID_W-1:0] o_s_rid,
    input logic [NUM_TENANTS-1:0][            1:0] o_s_rresp,
    input logic [NUM_TENANTS-1:0]                  o_s_rlast,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    input logic      o_disp_valid,
    input logic      i_disp_ready,
    input host_req_t o_disp,
    input logic      i_hot_done_valid,
    input req_done_t i_hot_done,
    input logic      i_job_done_valid,
    input logic      o_job_done_ready,
    input req_done_t i_job_done,
    input logic      o_park_valid,
    input logic      i_park_ready,
    input park_req_t o_park,

    input logic                     i_hold_req_valid,
    input logic                     o_hold_req_ready,
    input hold_req_t                i_hold_req,
    input logic      [NUM_JOBS-1:0] o_hold_granted,
    input logic      [NUM_JOBS-1:0] i_hold_release,

    input logic o_idle,

    // Tracker table, from inside the unit
    input logic                                      alloc_valid,
    input logic                       [   TRK_W-1:0] alloc_idx,
    input imc_ingress_pkg::trk_info_t                alloc_info,
    input imc_ingress_pkg::trk_info_t [TRACKERS-1:0] trk_info,
    input logic                       [TRACKERS-1:0] active,

    // Bursts and B started by each port's response path
    input logic [NUM_TENANTS-1:0]                rsp_r_start,
    input logic [NUM_TENANTS-1:0][    TRK_W-1:0] rsp_r_tag,
    input logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] rsp_r_id,
    input logic [NUM_TENANTS-1:0]                rsp_b_start,
    input logic [NUM_TENANTS-1:0][    TRK_W-1:0] rsp_b_tag,
    input logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] rsp_b_id
);

  localparam int TAGS = 2 ** TRK_W;
  localparam int IDS = 2 ** HOST_ID_W;
  localparam int QUEUE = 64;
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int FRONT = 8;
  localparam int FRONT_W = $clog2(FRONT);

  // Served or refused, as the interface specification decides it at the handshake
  function automatic logic refused(logic enabled, logic [HPN_W-1:0] base, logic [HPN_W-1:0] limit,
                                   logic [HOST_ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                   logic [1:0] burst);
    int offset;
    int bytes;
    logic [HPN_W-1:0] hpn;
    offset = int'(addr[PAGE_OFFSET_W-1:0]);
    bytes = 1 << size;
    hpn = addr[PAGE_OFFSET_W+:HPN_W];
    if (!enabled || size > 3'd6) begin
      return 1'b1;
    end
    if (burst == BURST_INCR) begin
      if ((offset / bytes) * bytes + (int'(len) + 1) * bytes > (1 << PAGE_OFFSET_W)) begin
        return 1'b1;
      end
    end else if (burst == BURST_WRAP) begin
      if (!(len inside {8'd1, 8'd3, 8'd7, 8'd15}) || offset % bytes != 0) begin
        return 1'b1;
      end
    end else begin
      return 1'b1;
    end
    return addr[HOST_ADDR_W-1:PAGE_OFFSET_W+HPN_W] != '0 || hpn < base || hpn >= limit;
  endfunction

  // Bursts owed per port and ID, oldest first, with AxLEN and whether they were refused
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W:0] rd_count;
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W-1:0] rd_head;
  logic [7:0] rd_len[NUM_TENANTS][IDS][QUEUE];
  logic rd_refused[NUM_TENANTS][IDS][QUEUE];
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W:0] wr_count;
  logic [NUM_TENANTS-1:0][IDS-1:0][QUEUE_W-1:0] wr_head;
  logic wr_refused[NUM_TENANTS][IDS][QUEUE];
  logic [NUM_TENANTS-1:0][7:0] beat;
  logic [NUM_TENANTS-1:0] in_burst;
  logic [NUM_TENANTS-1:0][HOST_ID_W-1:0] burst_id;
  logic [NUM_TENANTS-1:0][1:0] burst_resp;
  logic [NUM_TENANTS-1:0][QUEUE_W:0] w_owed;
  logic [NUM_TENANTS-1:0][QUEUE_W+1:0] rd_total;
  logic [NUM_TENANTS-1:0][QUEUE_W+1:0] wr_total;
  logic [NUM_TENANTS-1:0][7:0] head_len;
  logic [NUM_TENANTS-1:0] head_rd_refused;
  logic [NUM_TENANTS-1:0] head_wr_refused;

  // Handshakes not yet in a tracker, in port order
  logic [NUM_TENANTS-1:0][FRONT_W:0] front_count;
  logic [NUM_TENANTS-1:0][FRONT-1:0] front_write;
  logic [NUM_TENANTS-1:0][FRONT-1:0][HOST_ID_W-1:0] front_id;
  logic [NUM_TENANTS-1:0][FRONT-1:0][7:0] front_len;
  logic [NUM_TENANTS-1:0][FRONT-1:0] front_refused;

  // Each tracker's place in the order of its port, ID and direction
  logic [TAGS-1:0] trk_owed;
  logic [TAGS-1:0][31:0] trk_seq;
  logic [TAGS-1:0][31:0] trk_aw_number;
  logic [31:0] issued_seq[NUM_TENANTS][IDS][2];
  logic [31:0] served_seq[NUM_TENANTS][IDS][2];
  logic [NUM_TENANTS-1:0][31:0] aw_accepted;
  logic [NUM_TENANTS-1:0][31:0] w_lasts;

  // Violations, found at one edge and asserted at the next
  logic [NUM_TENANTS-1:0] bad_accept;
  logic [NUM_TENANTS-1:0] bad_r_order;
  logic [NUM_TENANTS-1:0] bad_b_order;
  logic [NUM_TENANTS-1:0] bad_b_data;
  logic [NUM_JOBS-1:0] bad_hold_hot;
  logic bad_park;
  logic [NUM_JOBS-1:0] bad_hold_active;

  // Requests parked by the hot path, and those handed to a job
  logic [TAGS-1:0] parked;
  logic [TAGS-1:0] handed;

  // Requests at the hot path, and the holds
  logic [TAGS-1:0] at_hot;
  logic [TAGS-1:0][HPN_W-1:0] hot_hpn;
  logic [NUM_JOBS-1:0] hold_on;
  logic [NUM_JOBS-1:0][HPN_W-1:0] hold_hpn;

  // Port side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count   <= '0;
      rd_head    <= '0;
      wr_count   <= '0;
      wr_head    <= '0;
      beat       <= '0;
      in_burst   <= '0;
      burst_id   <= '0;
      burst_resp <= '0;
      w_owed     <= '0;
      rd_total   <= '0;
      wr_total   <= '0;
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
          beat[port]       <= o_s_rlast[port] ? 8'd0 : beat[port] + 8'd1;
          in_burst[port]   <= !o_s_rlast[port];
          burst_id[port]   <= rid;
          burst_resp[port] <= o_s_rresp[port];
        end
        if (ar_fire) begin
          rd_len[port][arid][QUEUE_W'(rd_head[port][arid] + QUEUE_W'(rd_count[port][arid]))] <=
              i_s_arlen[port];
          rd_refused[port][arid][QUEUE_W'(rd_head[port][arid] + QUEUE_W'(rd_count[port][arid]))] <=
              refused(
              i_tenant_en[port],
              i_part_base[port],
              i_part_limit[port],
              i_s_araddr[port],
              i_s_arlen[port],
              i_s_arsize[port],
              i_s_arburst[port]
          );
        end
        if (aw_fire) begin
          wr_refused[port][awid][QUEUE_W'(wr_head[port][awid] + QUEUE_W'(wr_count[port][awid]))] <=
              refused(
              i_tenant_en[port],
              i_part_base[port],
              i_part_limit[port],
              i_s_awaddr[port],
              i_s_awlen[port],
              i_s_awsize[port],
              i_s_awburst[port]
          );
        end
        if (r_done) begin
          rd_head[port][rid] <= rd_head[port][rid] + 1'b1;
        end
        if (b_fire) begin
          wr_head[port][bid] <= wr_head[port][bid] + 1'b1;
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
      head_rd_refused[port] = rd_refused[port][o_s_rid[port]][rd_head[port][o_s_rid[port]]];
      head_wr_refused[port] = wr_refused[port][o_s_bid[port]][wr_head[port][o_s_bid[port]]];
    end
  end

  // Handshakes on their way to the trackers. The AW goes first when both come in one cycle.
  always_ff @(posedge i_clk) begin
    bad_accept <= '0;
    if (!i_rst_n) begin
      front_count <= '0;
    end else begin
      for (int port = 0; port < NUM_TENANTS; port++) begin
        logic [FRONT-1:0] write;
        logic [FRONT-1:0][HOST_ID_W-1:0] id;
        logic [FRONT-1:0][7:0] len;
        logic [FRONT-1:0] refusal;
        int count;
        write = front_write[port];
        id = front_id[port];
        len = front_len[port];
        refusal = front_refused[port];
        count = int'(front_count[port]);
        if (alloc_valid && int'(alloc_info.tenant) == port) begin
          bad_accept[port] <= count == 0 || alloc_info.write != write[0] || alloc_info.id != id[0] ||
              alloc_info.burst.len != len[0] || alloc_info.err != refusal[0];
        end
        if (alloc_valid && int'(alloc_info.tenant) == port && count != 0) begin
          for (int slot = 0; slot < FRONT - 1; slot++) begin
            write[slot] = write[slot+1];
            id[slot] = id[slot+1];
            len[slot] = len[slot+1];
            refusal[slot] = refusal[slot+1];
          end
          count--;
        end
        if (i_s_awvalid[port] && o_s_awready[port] && count < FRONT) begin
          write[count] = 1'b1;
          id[count] = i_s_awid[port];
          len[count] = i_s_awlen[port];
          refusal[count] = refused(
            i_tenant_en[port],
            i_part_base[port],
            i_part_limit[port],
            i_s_awaddr[port],
            i_s_awlen[port],
            i_s_awsize[port],
            i_s_awburst[port]
          );
          count++;
        end
        if (i_s_arvalid[port] && o_s_arready[port] && count < FRONT) begin
          write[count] = 1'b0;
          id[count] = i_s_arid[port];
          len[count] = i_s_arlen[port];
          refusal[count] = refused(
            i_tenant_en[port],
            i_part_base[port],
            i_part_limit[port],
            i_s_araddr[port],
            i_s_arlen[port],
            i_s_arsize[port],
            i_s_arburst[port]
          );
          count++;
        end
        front_write[port] <= write;
        front_id[port] <= id;
        front_len[port] <= len;
        front_refused[port] <= refusal;
        front_count[port] <= (FRONT_W + 1)'(count);
      end
    end
  end

  // Tracker order per port, ID and direction
  always_ff @(posedge i_clk) begin
    bad_r_order <= '0;
    bad_b_order <= '0;
    bad_b_data  <= '0;
    if (!i_rst_n) begin
      trk_owed    <= '0;
      aw_accepted <= '0;
      w_lasts     <= '0;
      for (int port = 0; port < NUM_TENANTS; port++) begin
        for (int id = 0; id < IDS; id++) begin
          issued_seq[port][id] <= '{default: '0};
          served_seq[port][id] <= '{default: '0};
        end
      end
    end else begin
      for (int port = 0; port < NUM_TENANTS; port++) begin
        if (i_s_wvalid[port] && o_s_wready[port] && i_s_wlast[port]) begin
          w_lasts[port] <= w_lasts[port] + 1'b1;
        end
        if (rsp_r_start[port]) begin
          imc_ingress_pkg::trk_info_t info;
          info = trk_info[TRK_W'(rsp_r_tag[port])];
          bad_r_order[port] <= !trk_owed[rsp_r_tag[port]] || info.write ||
              int'(info.tenant) != port || info.id != rsp_r_id[port] ||
              trk_seq[rsp_r_tag[port]] != served_seq[port][rsp_r_id[port]][0];
          trk_owed[rsp_r_tag[port]] <= 1'b0;
          served_seq[port][rsp_r_id[port]][0] <= served_seq[port][rsp_r_id[port]][0] + 1'b1;
        end
        if (rsp_b_start[port]) begin
          imc_ingress_pkg::trk_info_t info;
          info = trk_info[TRK_W'(rsp_b_tag[port])];
          bad_b_order[port] <= !trk_owed[rsp_b_tag[port]] || !info.write ||
              int'(info.tenant) != port || info.id != rsp_b_id[port] ||
              trk_seq[rsp_b_tag[port]] != served_seq[port][rsp_b_id[port]][1];
          bad_b_data[port] <= trk_aw_number[rsp_b_tag[port]] >= w_lasts[port] +
              32'(i_s_wvalid[port] && o_s_wready[port] && i_s_wlast[port]);
          trk_owed[rsp_b_tag[port]] <= 1'b0;
          served_seq[port][rsp_b_id[port]][1] <= served_seq[port][rsp_b_id[port]][1] + 1'b1;
        end
      end
      if (alloc_valid) begin
        trk_owed[alloc_idx] <= 1'b1;
        trk_seq[alloc_idx] <= issued_seq[alloc_info.tenant][alloc_info.id][alloc_info.write];
        issued_seq[alloc_info.tenant][alloc_info.id][alloc_info.write] <=
            issued_seq[alloc_info.tenant][alloc_info.id][alloc_info.write] + 1'b1;
        if (alloc_info.write) begin
          trk_aw_number[alloc_idx] <= aw_accepted[alloc_info.tenant];
          aw_accepted[alloc_info.tenant] <= aw_accepted[alloc_info.tenant] + 1'b1;
        end
      end
    end
  end

  // Hot path and holds. The page scans run only while a hold is granted.
  always_ff @(posedge i_clk) begin
    bad_hold_hot    <= '0;
    bad_hold_active <= '0;
    if (!i_rst_n) begin
      at_hot  <= '0;
      hold_on <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (o_hold_granted[job]) begin
          if (i_hot_done_valid && at_hot[i_hot_done.tag] &&
              hot_hpn[i_hot_done.tag] == hold_hpn[job]) begin
            bad_hold_hot[job] <= 1'b1;
          end
          for (int tag = 0; tag < TAGS; tag++) begin
            if (at_hot[tag] && hot_hpn[tag] == hold_hpn[job]) begin
              bad_hold_hot[job] <= 1'b1;
            end
          end
          for (int tag = 0; tag < TRACKERS; tag++) begin
            if (active[tag] && !trk_info[tag].err && trk_info[tag].hpn == hold_hpn[job]) begin
              bad_hold_active[job] <= 1'b1;
            end
          end
        end
      end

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

  // Parks
  always_ff @(posedge i_clk) begin
    bad_park <= 1'b0;
    if (!i_rst_n) begin
      parked <= '0;
      handed <= '0;
    end else begin
      if (o_park_valid && i_park_ready) begin
        bad_park <= !parked[o_park.tag] || handed[o_park.tag];
        handed[o_park.tag] <= 1'b1;
      end
      if (i_hot_done_valid && !i_hot_done.replay && i_hot_done.park != PARK_NONE) begin
        parked[i_hot_done.tag] <= 1'b1;
      end
      if (i_job_done_valid && o_job_done_ready) begin
        parked[i_job_done.tag] <= 1'b0;
        handed[i_job_done.tag] <= 1'b0;
      end
      if (alloc_valid) begin
        parked[alloc_idx] <= 1'b0;
        handed[alloc_idx] <= 1'b0;
      end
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
      o_s_rvalid[port] && in_burst[port] |->
          o_s_rid[port] == burst_id[port] && o_s_rresp[port] == burst_resp[port]);
    a_r_refused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] && head_rd_refused[port] |-> o_s_rresp[port] == RESP_SLVERR);
    a_r_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid[port] && !i_s_rready[port] |=> o_s_rvalid[port] && $stable(
        o_s_rid[port]
    ) && $stable(
        o_s_rlast[port]
    ) && $stable(
        o_s_rresp[port]
    ));
    a_b_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid[port] |-> wr_count[port][o_s_bid[port]] != '0 && w_owed[port] != '0);
    a_b_refused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid[port] && head_wr_refused[port] |-> o_s_bresp[port] == RESP_SLVERR);
    a_b_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid[port] && !i_s_bready[port] |=> o_s_bvalid[port] && $stable(
        o_s_bid[port]
    ) && $stable(
        o_s_bresp[port]
    ));
    a_idle_owes_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> rd_total[port] == (QUEUE_W + 2)'(o_s_rvalid[port] && o_s_rlast[port]) &&
          wr_total[port] == (QUEUE_W + 2)'(o_s_bvalid[port]));

    // Tracker order, linked to the port order at acceptance
    a_accept_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_accept[port]);
    a_r_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_r_order[port]);
    a_b_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_b_order[port]);
    a_b_after_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_b_data[port]);
  end

  a_park_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_park);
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_hold_hot[job]);
    a_hold_none_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_hold_active[job]);
  end

  a_hold_one_per_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_hold_granted |-> hold_hpn[0] != hold_hpn[1]);

endmodule

bind imc_ingress imc_ingress_props #(
    .TRACKERS(TRACKERS)
) u_props (
    .*,
    .rsp_r_start({
      g_port[3].u_rsp.start, g_port[2].u_rsp.start, g_port[1].u_rsp.start, g_port[0].u_rsp.start
    }),
    .rsp_r_tag({
      g_port[3].u_rsp.start_tag,
      g_port[2].u_rsp.start_tag,
      g_port[1].u_rsp.start_tag,
      g_port[0].u_rsp.start_tag
    }),
    .rsp_r_id({
      g_port[3].u_rsp.start_info.id,
      g_port[2].u_rsp.start_info.id,
      g_port[1].u_rsp.start_info.id,
      g_port[0].u_rsp.start_info.id
    }),
    .rsp_b_start({
      g_port[3].u_rsp.b_any, g_port[2].u_rsp.b_any, g_port[1].u_rsp.b_any, g_port[0].u_rsp.b_any
    }),
    .rsp_b_tag({
      g_port[3].u_rsp.wr_tag, g_port[2].u_rsp.wr_tag, g_port[1].u_rsp.wr_tag, g_port[0].u_rsp.wr_tag
    }),
    .rsp_b_id({
      g_port[3].u_rsp.wr_info.id,
      g_port[2].u_rsp.wr_info.id,
      g_port[1].u_rsp.wr_info.id,
      g_port[0].u_rsp.wr_info.id
    })
);
