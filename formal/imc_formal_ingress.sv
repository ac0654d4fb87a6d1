// Proof harness of imc_ingress: responses (RESPONSES) and page holds (LOCKS)
module imc_formal_ingress (
    input wire clk,

    // Host side of ports 0 and 1
    input wire [1:0]      awvalid,
    input wire [1:0][7:0] awid,
    input wire [1:0][39:0] awaddr,
    input wire [1:0][2:0] awsize,
    input wire [1:0][1:0] awburst,
    input wire [1:0]      wvalid,
    input wire [1:0]      bready,
    input wire [1:0]      arvalid,
    input wire [1:0][7:0] arid,
    input wire [1:0][39:0] araddr,
    input wire [1:0][7:0] arlen,
    input wire [1:0][2:0] arsize,
    input wire [1:0][1:0] arburst,
    input wire [1:0]      rready,

    // Downstream units
    input wire       disp_ready,
    input wire       hot_done_valid,
    input wire [6:0] hot_done_tag,
    input wire [1:0] hot_done_resp,
    input wire       hot_done_replay,
    input wire [1:0] hot_done_park,
    input wire [5:0] hot_done_park_line,
    input wire       job_done_valid,
    input wire [6:0] job_done_tag,
    input wire [1:0] job_done_resp,
    input wire       job_done_replay,
    input wire       park_ready,
    input wire       hold_req_valid,
    input wire       hold_req_job,
    input wire [23:0] hold_req_hpn,
    input wire [1:0] hold_release
);

  localparam TRACKERS = 6;
  localparam RESERVED = 1;
  localparam SHARED = TRACKERS - 4 * RESERVED;
  localparam PORTS = 2;
  localparam IDS = 2;
  localparam DEPTH = 8;
  localparam RESP_SLVERR = 2'd2;

  // Reset in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // Configuration, fixed for a run
  (* anyconst *) reg [3:0] tenant_en;
  (* anyconst *) reg [3:0][23:0] part_base;
  (* anyconst *) reg [3:0][23:0] part_limit;
  (* anyconst *) reg [3:0][5:0] shared_cap;

  wire [3:0]       s_awready;
  wire [3:0]       s_wready;
  wire [3:0]       s_bvalid;
  wire [3:0][7:0]  s_bid;
  wire [3:0][1:0]  s_bresp;
  wire [3:0]       s_arready;
  wire [3:0]       s_rvalid;
  wire [3:0][7:0]  s_rid;
  wire [3:0][1:0]  s_rresp;
  wire [3:0]       s_rlast;
  wire             disp_valid;
  wire [6:0]       disp_tag;
  wire [1:0]       disp_tenant;
  wire             disp_write;
  wire [23:0]      disp_hpn;
  wire [5:0]       disp_first_line;
  wire [5:0]       disp_last_line;
  wire             job_done_ready;
  wire             park_valid;
  wire [6:0]       park_tag;
  wire [23:0]      park_hpn;
  wire             hold_req_ready;
  wire [1:0]       hold_granted;
  wire [1:0]       hold_waiting;
  wire             idle;
  wire [5:0]       trk_valid;
  wire [5:0][2:0]  trk_state;
  wire [5:0][23:0] trk_hpn;
  wire [5:0]       trk_disp_pend;
  wire [1:0]       hold_valid;
  wire [1:0][23:0] hold_valid_hpn;
  wire             search_valid;
  wire [6:0]       search_tag;
  wire             search_agree;
  wire [3:0]       burst_active;
  wire [3:0][6:0]  burst_tag;
  wire [3:0]       free_rd;
  wire [3:0][6:0]  free_rd_tag;
  wire [3:0]       free_wr;
  wire [3:0][6:0]  free_wr_tag;
  wire [3:0]       chain_clear;
  wire [5:0]       succ_clear;

  // Sizes are set where the shell is read. Writes are single beats, so WLAST is always high.
  imc_formal_ingress_shell dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_awvalid         ({2'b00, awvalid}),
      .o_s_awready         (s_awready),
      .i_s_awid            ({16'd0, awid}),
      .i_s_awaddr          ({80'd0, awaddr}),
      .i_s_awlen           (32'd0),
      .i_s_awsize          ({6'd0, awsize}),
      .i_s_awburst         ({4'd0, awburst}),
      .i_s_wvalid          ({2'b00, wvalid}),
      .o_s_wready          (s_wready),
      .i_s_wlast           (4'hf),
      .o_s_bvalid          (s_bvalid),
      .i_s_bready          ({2'b00, bready}),
      .o_s_bid             (s_bid),
      .o_s_bresp           (s_bresp),
      .i_s_arvalid         ({2'b00, arvalid}),
      .o_s_arready         (s_arready),
      .i_s_arid            ({16'd0, arid}),
      .i_s_araddr          ({80'd0, araddr}),
      .i_s_arlen           ({16'd0, arlen}),
      .i_s_arsize          ({6'd0, arsize}),
      .i_s_arburst         ({4'd0, arburst}),
      .o_s_rvalid          (s_rvalid),
      .i_s_rready          ({2'b00, rready}),
      .o_s_rid             (s_rid),
      .o_s_rresp           (s_rresp),
      .o_s_rlast           (s_rlast),
      .i_tenant_en         (tenant_en),
      .i_part_base         (part_base),
      .i_part_limit        (part_limit),
      .i_shared_trk_cap    (shared_cap),
      .o_disp_valid        (disp_valid),
      .i_disp_ready        (disp_ready),
      .o_disp_tag          (disp_tag),
      .o_disp_tenant       (disp_tenant),
      .o_disp_write        (disp_write),
      .o_disp_hpn          (disp_hpn),
      .o_disp_first_line   (disp_first_line),
      .o_disp_last_line    (disp_last_line),
      .i_hot_done_valid    (hot_done_valid),
      .i_hot_done_tag      (hot_done_tag),
      .i_hot_done_resp     (hot_done_resp),
      .i_hot_done_replay   (hot_done_replay),
      .i_hot_done_park     (hot_done_park),
      .i_hot_done_park_line(hot_done_park_line),
      .i_job_done_valid    (job_done_valid),
      .o_job_done_ready    (job_done_ready),
      .i_job_done_tag      (job_done_tag),
      .i_job_done_resp     (job_done_resp),
      .i_job_done_replay   (job_done_replay),
      .o_park_valid        (park_valid),
      .i_park_ready        (park_ready),
      .o_park_tag          (park_tag),
      .o_park_hpn          (park_hpn),
      .i_hold_req_valid    (hold_req_valid),
      .o_hold_req_ready    (hold_req_ready),
      .i_hold_req_job      (hold_req_job),
      .i_hold_req_hpn      (hold_req_hpn),
      .o_hold_granted      (hold_granted),
      .o_hold_waiting      (hold_waiting),
      .i_hold_release      (hold_release),
      .o_idle              (idle),
      .o_trk_valid         (trk_valid),
      .o_trk_state         (trk_state),
      .o_trk_hpn           (trk_hpn),
      .o_trk_disp_pend     (trk_disp_pend),
      .o_hold_valid        (hold_valid),
      .o_hold_hpn          (hold_valid_hpn),
      .o_search_valid      (search_valid),
      .o_search_tag        (search_tag),
      .o_search_agree      (search_agree),
      .o_burst_active      (burst_active),
      .o_burst_tag         (burst_tag),
      .o_free_rd           (free_rd),
      .o_free_rd_tag       (free_rd_tag),
      .o_free_wr           (free_wr),
      .o_free_wr_tag       (free_wr_tag),
      .o_chain_clear       (chain_clear),
      .o_succ_clear        (succ_clear)
  );

  // Small address space: four pages, two IDs, reads of up to four beats of 16 to 64 bytes
  integer p;
  always @* begin
    for (p = 0; p < 4; p = p + 1) begin
      assume(part_base[p][23:3] == 0);
      assume(part_limit[p][23:3] == 0);
      assume(shared_cap[p] <= SHARED);
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      assume(arid[p][7:1] == 0);
      assume(awid[p][7:1] == 0);
      assume(araddr[p][35:14] == 0);
      assume(awaddr[p][35:14] == 0);
      assume(arlen[p] <= 3);
      assume(araddr[p][3:0] == 0 && arsize[p] >= 3'd4);
      assume(awaddr[p][3:0] == 0 && awsize[p] >= 3'd4);
    end
`ifdef ONE_PORT
    assume(arvalid[1] == 0 && awvalid[1] == 0 && wvalid[1] == 0);
`endif
`ifdef LOCKS
    // One tenant is enough for the page locks, with whole-line beats
    assume(arvalid[1] == 0 && awvalid[1] == 0 && wvalid[1] == 0);
    assume(araddr[0][5:0] == 0 && arsize[0] == 3'd6);
    assume(awaddr[0][5:0] == 0 && awsize[0] == 3'd6);
`endif
    assume(hold_req_hpn[23:2] == 0);
    if (init) begin
      assume(awvalid == 0 && wvalid == 0 && arvalid == 0);
      assume(!hold_req_valid && hold_release == 0);
      assume(!hot_done_valid && !job_done_valid);
    end
  end

  // Host handshakes: a raised VALID stays with its payload until READY
  always @(posedge clk) begin
    if (!init) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if ($past(arvalid[p] && !s_arready[p])) begin
          assume(arvalid[p] && arid[p] == $past(arid[p]) && araddr[p] == $past(araddr[p]) &&
                 arlen[p] == $past(arlen[p]) && arsize[p] == $past(arsize[p]) &&
                 arburst[p] == $past(arburst[p]));
        end
        if ($past(awvalid[p] && !s_awready[p])) begin
          assume(awvalid[p] && awid[p] == $past(awid[p]) && awaddr[p] == $past(awaddr[p]) &&
                 awsize[p] == $past(awsize[p]) && awburst[p] == $past(awburst[p]));
        end
        if ($past(wvalid[p] && !s_wready[p])) assume(wvalid[p]);
      end
      if ($past(hold_req_valid && !hold_req_ready)) begin
        assume(hold_req_valid && hold_req_job == $past(hold_req_job) &&
               hold_req_hpn == $past(hold_req_hpn));
      end
    end
  end

  // Requests at the hot path and at the migration engine
  reg [TRACKERS-1:0] at_hot;
  reg [TRACKERS-1:0] parked;
  reg [TRACKERS-1:0] at_job;
  reg [TRACKERS-1:0][23:0] hot_hpn;
  reg [TRACKERS-1:0][5:0] hot_first;
  reg [TRACKERS-1:0][5:0] hot_last;
  reg [1:0] hold_on;
  reg [1:0][23:0] hold_hpn;

  wire disp_fire = disp_valid && disp_ready;
  wire park_fire = park_valid && park_ready;
  wire hold_fire = hold_req_valid && hold_req_ready;

  // The hot path answers only what it was given, and a job only what was parked
  always @* begin
    if (hot_done_valid) begin
      assume(hot_done_tag < TRACKERS && at_hot[hot_done_tag]);
      assume(hot_done_resp == 2'd0 || hot_done_resp == RESP_SLVERR);
      if (hot_done_park != 0) begin
        assume(!hot_done_replay);
        assume(hot_done_park_line >= hot_first[hot_done_tag]);
        assume(hot_done_park_line <= hot_last[hot_done_tag]);
      end
    end
    if (job_done_valid) begin
`ifdef LOCKS
      // The page-lock induction allows a job to complete any parked request, handed over or not
      assume(job_done_tag < TRACKERS && parked[job_done_tag]);
`else
      assume(job_done_tag < TRACKERS && at_job[job_done_tag]);
`endif
      assume(job_done_resp == 2'd0 || job_done_resp == RESP_SLVERR);
    end
    for (p = 0; p < 2; p = p + 1) begin
      if (hold_release[p]) assume(hold_on[p] && hold_granted[p]);
    end
  end

  integer k;
  always @(posedge clk) begin
    if (init) begin
      at_hot  <= 0;
      parked  <= 0;
      at_job  <= 0;
      hold_on <= 0;
    end else begin
      if (disp_fire) begin
        at_hot[disp_tag]    <= 1'b1;
        hot_hpn[disp_tag]   <= disp_hpn;
        hot_first[disp_tag] <= disp_first_line;
        hot_last[disp_tag]  <= disp_last_line;
      end
      if (hot_done_valid) begin
        at_hot[hot_done_tag] <= 1'b0;
        if (hot_done_park != 0 && !hot_done_replay) parked[hot_done_tag] <= 1'b1;
      end
      if (park_fire) at_job[park_tag] <= 1'b1;
      if (job_done_valid) begin
        at_job[job_done_tag] <= 1'b0;
        parked[job_done_tag] <= 1'b0;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (hold_release[k]) hold_on[k] <= 1'b0;
      end
      if (hold_fire) begin
        hold_on[hold_req_job]  <= 1'b1;
        hold_hpn[hold_req_job] <= hold_req_hpn;
      end
    end
  end

`ifdef RESPONSES
  // Expected responses per port and ID, oldest first: beats - 1 and whether SLVERR is certain
  reg [PORTS-1:0][IDS-1:0][3:0] rd_count;
  reg [PORTS-1:0][IDS-1:0][DEPTH-1:0][1:0] rd_len;
  reg [PORTS-1:0][IDS-1:0][DEPTH-1:0] rd_err;
  reg [PORTS-1:0][IDS-1:0][3:0] wr_count;
  reg [PORTS-1:0][IDS-1:0][DEPTH-1:0] wr_err;
  reg [PORTS-1:0][1:0] beat;
  reg [PORTS-1:0] in_burst;
  reg [PORTS-1:0] burst_id;
  reg [PORTS-1:0][3:0] w_ahead;

  function automatic certain_err(input integer port, input [39:0] addr, input [1:0] burst);
    certain_err = !tenant_en[port] || burst == 2'd0 || addr[39:36] != 0 ||
        addr[35:12] < part_base[port] || addr[35:12] >= part_limit[port];
  endfunction

  wire [PORTS-1:0] ar_fire;
  wire [PORTS-1:0] aw_fire;
  wire [PORTS-1:0] r_fire;
  wire [PORTS-1:0] b_fire;
  wire [PORTS-1:0] w_fire;
  assign ar_fire = arvalid & s_arready[1:0];
  assign aw_fire = awvalid & s_awready[1:0];
  assign r_fire  = s_rvalid[1:0] & rready;
  assign b_fire  = s_bvalid[1:0] & bready;
  assign w_fire  = wvalid & s_wready[1:0];

  integer i;
  integer d;
  reg rid0;
  reg bid0;
  always @(posedge clk) begin
    if (init) begin
      rd_count <= 0;
      wr_count <= 0;
      beat     <= 0;
      in_burst <= 0;
      w_ahead  <= 0;
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        rid0 = s_rid[p][0];
        bid0 = s_bid[p][0];

        // Retire the oldest burst of an ID on its last beat or its B
        if (r_fire[p]) begin
          beat[p]     <= s_rlast[p] ? 2'd0 : beat[p] + 2'd1;
          in_burst[p] <= !s_rlast[p];
          burst_id[p] <= rid0;
          if (s_rlast[p]) begin
            for (d = 0; d < DEPTH - 1; d = d + 1) begin
              rd_len[p][rid0][d] <= rd_len[p][rid0][d+1];
              rd_err[p][rid0][d] <= rd_err[p][rid0][d+1];
            end
          end
        end
        if (b_fire[p]) begin
          for (d = 0; d < DEPTH - 1; d = d + 1) wr_err[p][bid0][d] <= wr_err[p][bid0][d+1];
        end

        // Record new bursts behind those of the same ID
        for (i = 0; i < IDS; i = i + 1) begin
          if (ar_fire[p] && arid[p][0] == i) begin
            if (r_fire[p] && s_rlast[p] && rid0 == i) begin
              rd_len[p][i][rd_count[p][i]-1] <= arlen[p][1:0];
              rd_err[p][i][rd_count[p][i]-1] <= certain_err(p, araddr[p], arburst[p]);
            end else begin
              rd_len[p][i][rd_count[p][i]] <= arlen[p][1:0];
              rd_err[p][i][rd_count[p][i]] <= certain_err(p, araddr[p], arburst[p]);
            end
          end
          rd_count[p][i] <= rd_count[p][i] + (ar_fire[p] && arid[p][0] == i) -
              (r_fire[p] && s_rlast[p] && rid0 == i);
          if (aw_fire[p] && awid[p][0] == i) begin
            if (b_fire[p] && bid0 == i) begin
              wr_err[p][i][wr_count[p][i]-1] <= certain_err(p, awaddr[p], awburst[p]);
            end else begin
              wr_err[p][i][wr_count[p][i]] <= certain_err(p, awaddr[p], awburst[p]);
            end
          end
          wr_count[p][i] <= wr_count[p][i] + (aw_fire[p] && awid[p][0] == i) -
              (b_fire[p] && bid0 == i);
        end

        // W bursts whose B is still owed
        w_ahead[p] <= w_ahead[p] + w_fire[p] - b_fire[p];
      end
    end
  end

  // Every beat and every B answers an accepted burst of its ID, in order, with its own length
  always @* begin
    if (!init) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (s_rvalid[p]) begin
          assert(s_rid[p][7:1] == 0);
          assert(rd_count[p][s_rid[p][0]] != 0);
          assert(s_rlast[p] == (beat[p] == rd_len[p][s_rid[p][0]][0]));
          if (rd_err[p][s_rid[p][0]][0]) assert(s_rresp[p] == RESP_SLVERR);
          if (in_burst[p]) assert(s_rid[p][0] == burst_id[p]);
        end
        if (s_bvalid[p]) begin
          assert(s_bid[p][7:1] == 0);
          assert(wr_count[p][s_bid[p][0]] != 0);
          assert(w_ahead[p] != 0);
          if (wr_err[p][s_bid[p][0]][0]) assert(s_bresp[p] == RESP_SLVERR);
        end

        // Nothing owed while the unit reports idle, but for a last beat or a B on its channel
        if (idle) begin
          assert(rd_count[p][0] + rd_count[p][1] == (s_rvalid[p] && s_rlast[p]));
          assert(wr_count[p][0] + wr_count[p][1] == s_bvalid[p]);
        end
        for (i = 0; i < IDS; i = i + 1) begin
          assert(rd_count[p][i] < DEPTH && wr_count[p][i] < DEPTH);
        end
      end

      // A request is at the hot path at most once
      if (disp_fire) assert(!at_hot[disp_tag] && !parked[disp_tag]);
      if (park_fire) assert(parked[park_tag] && !at_job[park_tag]);
    end
  end

  // A response stays on its channel until taken
  always @(posedge clk) begin
    if (!init && !$past(init)) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if ($past(s_rvalid[p] && !rready[p])) begin
          assert(s_rvalid[p] && s_rid[p] == $past(s_rid[p]) && s_rlast[p] == $past(s_rlast[p]));
        end
        if ($past(s_bvalid[p] && !bready[p])) begin
          assert(s_bvalid[p] && s_bid[p] == $past(s_bid[p]));
        end
      end
    end
  end

`ifdef COVER
  // Depth reached: two reads of one ID in flight and both answered, and a B
  reg two_in_flight;
  reg [1:0] last_beats;
  reg b_seen;
  always @(posedge clk) begin
    if (init) begin
      two_in_flight <= 1'b0;
      last_beats <= 0;
      b_seen <= 1'b0;
    end else begin
      if (rd_count[0][0] >= 2) two_in_flight <= 1'b1;
      if (two_in_flight && r_fire[0] && s_rlast[0] && s_rid[0][0] == 0 && last_beats != 3)
        last_beats <= last_beats + 1;
      if (b_fire[0]) b_seen <= 1'b1;
    end
  end
  always @* begin
    if (!init) begin
      cover(rd_count[0][0] >= 2);
      cover(last_beats == 2);
      cover(b_seen);
      cover(two_in_flight && b_seen && last_beats == 2);
    end
  end
`endif
`endif

`ifdef LOCKS
  // While a job holds a page no request on it is dispatched or at the hot path
  always @* begin
    if (!init) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (hold_granted[p]) begin
          assert(hold_on[p]);
          assert(!(disp_valid && disp_hpn == hold_hpn[p]));
          for (k = 0; k < TRACKERS; k = k + 1) begin
            assert(!(at_hot[k] && hot_hpn[k] == hold_hpn[p]));
          end
        end
      end
      assert(!(hold_granted == 2'b11 && hold_hpn[0] == hold_hpn[1]));
    end
  end

  // Invariants of the tracker table and the response paths, read through the shell. They were
  // written for an induction that did not close, and hold in every trace the proof checks.
  localparam TRK_ACTIVE = 3'd2;
  localparam TRK_PARKED = 3'd3;
  localparam TRK_DONE = 3'd4;

  // Trackers held by the response paths: a read burst, a read free and a write free per port
  wire [11:0] channel_busy = {free_wr, free_rd, burst_active};
  wire [11:0][6:0] channel_tag = {free_wr_tag, free_rd_tag, burst_tag};
  always @* begin
    if (!init) begin
      for (k = 0; k < TRACKERS; k = k + 1) begin
        if (at_hot[k]) begin
          assert(trk_valid[k] && trk_state[k] == TRK_ACTIVE && !trk_disp_pend[k]);
          assert(hot_hpn[k] == trk_hpn[k]);
          assert(!(disp_valid && disp_tag == k));
          assert(!parked[k]);
        end
        if (trk_disp_pend[k]) assert(trk_valid[k] && trk_state[k] == TRK_ACTIVE);
        assert(trk_valid[k] == (trk_state[k] != 3'd0) && trk_state[k] <= TRK_DONE);
        if (parked[k]) assert(trk_valid[k] && trk_state[k] == TRK_PARKED);
        for (p = 0; p < 2; p = p + 1) begin
          if (hold_granted[p]) begin
            assert(!(trk_valid[k] && trk_state[k] == TRK_ACTIVE && trk_hpn[k] == hold_hpn[p]));
          end
        end
      end
      if (disp_valid) begin
        assert(disp_tag < TRACKERS && trk_valid[disp_tag] && trk_state[disp_tag] == TRK_ACTIVE);
        assert(disp_hpn == trk_hpn[disp_tag] && !trk_disp_pend[disp_tag]);
      end
      for (p = 0; p < 2; p = p + 1) begin
        assert(hold_on[p] == hold_valid[p]);
        if (hold_on[p]) assert(hold_hpn[p] == hold_valid_hpn[p]);
      end

      // The search stage holds a request just taken, and a response path only finished ones
      assert(search_agree);
      if (search_valid) begin
        assert(search_tag < TRACKERS && trk_valid[search_tag]);
        assert(trk_state[search_tag] != TRK_ACTIVE && trk_state[search_tag] != TRK_PARKED);
        assert(!at_hot[search_tag] && !parked[search_tag] && !trk_disp_pend[search_tag]);
      end
      assert(chain_clear == 4'hf);
      assert(succ_clear == 6'h3f);
      for (p = 0; p < 12; p = p + 1) begin
        for (k = p + 1; k < 12; k = k + 1) begin
          if (channel_busy[p] && channel_busy[k]) assert(channel_tag[p] != channel_tag[k]);
        end
      end
      for (p = 0; p < 4; p = p + 1) begin
        if (burst_active[p]) begin
          assert(burst_tag[p] < TRACKERS && trk_valid[burst_tag[p]]);
          assert(trk_state[burst_tag[p]] == TRK_DONE);
        end
        if (free_rd[p]) begin
          assert(free_rd_tag[p] < TRACKERS && trk_valid[free_rd_tag[p]]);
          assert(trk_state[free_rd_tag[p]] == TRK_DONE);
        end
        if (free_wr[p]) begin
          assert(free_wr_tag[p] < TRACKERS && trk_valid[free_wr_tag[p]]);
          assert(trk_state[free_wr_tag[p]] == TRK_DONE);
        end
      end
    end
  end

`ifdef COVER
  // Depth reached: a hold granted after a request on its page left the hot path, and a request
  // on a page dispatched after its hold was released
  reg page_served;
  reg held_after;
  reg released;
  always @(posedge clk) begin
    if (init) begin
      page_served <= 1'b0;
      held_after <= 1'b0;
      released <= 1'b0;
    end else begin
      if (hot_done_valid && hold_on[0] && hot_hpn[hot_done_tag] == hold_hpn[0]) page_served <= 1'b1;
      if (page_served && hold_granted[0]) held_after <= 1'b1;
      if (held_after && hold_release[0]) released <= 1'b1;
    end
  end
  always @* begin
    if (!init) begin
      cover(hold_granted[0]);
      cover(held_after);
      cover(released && disp_fire && disp_hpn == hold_hpn[0]);
    end
  end
`endif
`endif

endmodule
