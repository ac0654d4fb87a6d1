// Proof harness of imc_ingress: responses (RESPONSES) and page holds (LOCKS)
`ifndef TRACKERS_N
`define TRACKERS_N 3
`endif
`ifndef RESERVED_N
`define RESERVED_N 0
`endif

module imc_formal_ingress (
    input wire clk,

    // Host side of port 0
    input wire       awvalid,
    input wire       awid,
    input wire       awhigh,
    input wire       awpage,
    input wire [1:0] awline,
    input wire [1:0] awunit,
    input wire [2:0] awsize,
    input wire [1:0] awburst,
    input wire       wvalid,
    input wire       bready,
    input wire       arvalid,
    input wire       arid,
    input wire       arhigh,
    input wire       arpage,
    input wire [1:0] arline,
    input wire [1:0] arunit,
    input wire [1:0] arlen,
    input wire [2:0] arsize,
    input wire [1:0] arburst,
    input wire       rready,

    // Downstream units
    input wire       disp_ready,
    input wire       host_room,
    input wire       hot_done_valid,
    input wire [2:0] hot_done_tag,
    input wire       hot_done_err,
    input wire       hot_done_replay,
    input wire [1:0] hot_done_park,
    input wire [5:0] hot_done_park_line,
    input wire       job_done_valid,
    input wire [2:0] job_done_tag,
    input wire       job_done_err,
    input wire       job_done_replay,
    input wire       park_ready,
    input wire       hold_req_valid,
    input wire       hold_req_job,
    input wire       hold_req_page,
    input wire [1:0] hold_release,

    // Choice of the watched request
    input wire watch_pick,
    input wire watch_write
);

  localparam TRACKERS = `TRACKERS_N;
  localparam RESERVED = `RESERVED_N;
  localparam SHARED = TRACKERS - 4 * RESERVED;
  localparam COUNT_W = 4;
  localparam RESP_SLVERR = 2'd2;
  localparam TRK_ACTIVE = 3'd2;

  // Reset in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // Configuration of tenant 0, fixed for a run. The other tenants are disabled and idle.
  (* anyconst *) reg tenant_en;
  (* anyconst *) reg [1:0] part_base;
  (* anyconst *) reg [1:0] part_limit;
  (* anyconst *) reg [1:0] shared_cap;

  // Addresses: bit 36 reaches above 64 GiB, bit 12 picks one of two pages, bits 7:4 pick the
  // 16-byte unit inside the first four lines
  wire [39:0] awaddr = {3'd0, awhigh, 23'd0, awpage, 4'd0, awline, awunit, 4'd0};
  wire [39:0] araddr = {3'd0, arhigh, 23'd0, arpage, 4'd0, arline, arunit, 4'd0};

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
  wire [TRACKERS-1:0]       trk_valid;
  wire [TRACKERS-1:0][2:0]  trk_state;
  wire [TRACKERS-1:0][23:0] trk_hpn;
  wire [TRACKERS-1:0]       trk_disp_pend;
  wire [TRACKERS-1:0][1:0]  trk_tenant;
  wire [TRACKERS-1:0]       trk_write;
  wire [TRACKERS-1:0]       succ_valid;
  wire [TRACKERS-1:0][6:0]  succ;
  wire [1:0]       hold_valid;
  wire [1:0][23:0] hold_hpn;
  wire             search_valid;
  wire [6:0]       search_tag;
  wire             search_agree;
  wire [3:0]       burst_active;
  wire [3:0][6:0]  burst_tag;
  wire [3:0]       free_rd;
  wire [3:0][6:0]  free_rd_tag;
  wire [3:0]       free_wr;
  wire [3:0][6:0]  free_wr_tag;
  wire [3:0]       chain_valid;
  wire [3:0][6:0]  chain_tag;
  wire [3:0]       wchain_valid;
  wire [3:0][6:0]  wchain_tag;
  wire [3:0][2:0]  queue_count;
  wire [3:0][23:0] queue_hpn;
  wire             alloc_valid;
  wire [6:0]       alloc_idx;
  wire [TRACKERS-1:0][7:0]  trk_id;
  wire [TRACKERS-1:0][7:0]  trk_len;
  wire [TRACKERS-1:0]       trk_err;
  wire [TRACKERS-1:0][1:0]  trk_resp;
  wire [TRACKERS-1:0]       trk_searched;
  wire [TRACKERS-1:0]       trk_wait_prev;
  wire [TRACKERS-1:0]       trk_tail;
  wire [TRACKERS-1:0]       trk_wdone;
  wire             search_bypass;
  wire [6:0]       search_bypass_tag;
  wire [TRACKERS-1:0]       search_match;
  wire [3:0]       queue_write;
  wire [3:0][7:0]  queue_id;
  wire [3:0][1:0]  queue_err;
  wire [3:0][7:0]  queue_len;
  wire             rsp_rvalid;
  wire [7:0]       rsp_id;
  wire [7:0]       rsp_len;
  wire [7:0]       rsp_beat;
  wire             rsp_err;
  wire [1:0]       rsp_resp;
  wire             wq_head_valid;
  wire [6:0]       wq_head_tag;
  wire [7:0]       wq_head_len;
  wire [7:0]       wq_beat;
  wire [2:0]       wq_count;
  wire [1:0]       wq_rd_ptr;
  wire [1:0]       wq_wr_ptr;
  wire [TRACKERS-1:0][6:0]  wq_entry;
  wire             wq_stage_valid;
  wire             wq_stage_last;
  wire [6:0]       wq_stage_tag;
  wire [2:0]       pq_count;
  wire [1:0]       pq_rd_ptr;
  wire [1:0]       pq_wr_ptr;
  wire [TRACKERS-1:0][6:0]  pq_entry;

  // Writes are single beats, so WLAST is always high
  imc_formal_ingress_shell dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_awvalid         ({3'd0, awvalid}),
      .o_s_awready         (s_awready),
      .i_s_awid            ({31'd0, awid}),
      .i_s_awaddr          ({120'd0, awaddr}),
      .i_s_awlen           (32'd0),
      .i_s_awsize          ({9'd0, awsize}),
      .i_s_awburst         ({6'd0, awburst}),
      .i_s_wvalid          ({3'd0, wvalid}),
      .o_s_wready          (s_wready),
      .i_s_wlast           (4'hf),
      .o_s_bvalid          (s_bvalid),
      .i_s_bready          ({3'd0, bready}),
      .o_s_bid             (s_bid),
      .o_s_bresp           (s_bresp),
      .i_s_arvalid         ({3'd0, arvalid}),
      .o_s_arready         (s_arready),
      .i_s_arid            ({31'd0, arid}),
      .i_s_araddr          ({120'd0, araddr}),
      .i_s_arlen           ({30'd0, arlen}),
      .i_s_arsize          ({9'd0, arsize}),
      .i_s_arburst         ({6'd0, arburst}),
      .o_s_rvalid          (s_rvalid),
      .i_s_rready          ({3'd0, rready}),
      .o_s_rid             (s_rid),
      .o_s_rresp           (s_rresp),
      .o_s_rlast           (s_rlast),
      .i_tenant_en         ({3'd0, tenant_en}),
      .i_part_base         ({72'd0, 22'd0, part_base}),
      .i_part_limit        ({72'd0, 22'd0, part_limit}),
      .i_shared_trk_cap    ({18'd0, 4'd0, shared_cap}),
      .o_disp_valid        (disp_valid),
      .i_disp_ready        (disp_ready),
      .i_host_room         ({3'd0, host_room}),
      .o_disp_tag          (disp_tag),
      .o_disp_tenant       (disp_tenant),
      .o_disp_write        (disp_write),
      .o_disp_hpn          (disp_hpn),
      .o_disp_first_line   (disp_first_line),
      .o_disp_last_line    (disp_last_line),
      .i_hot_done_valid    (hot_done_valid),
      .i_hot_done_tag      ({4'd0, hot_done_tag}),
      .i_hot_done_resp     ({hot_done_err, 1'b0}),
      .i_hot_done_replay   (hot_done_replay),
      .i_hot_done_park     (hot_done_park),
      .i_hot_done_park_line(hot_done_park_line),
      .i_job_done_valid    (job_done_valid),
      .o_job_done_ready    (job_done_ready),
      .i_job_done_tag      ({4'd0, job_done_tag}),
      .i_job_done_resp     ({job_done_err, 1'b0}),
      .i_job_done_replay   (job_done_replay),
      .o_park_valid        (park_valid),
      .i_park_ready        (park_ready),
      .o_park_tag          (park_tag),
      .o_park_hpn          (park_hpn),
      .i_hold_req_valid    (hold_req_valid),
      .o_hold_req_ready    (hold_req_ready),
      .i_hold_req_job      (hold_req_job),
      .i_hold_req_hpn      ({23'd0, hold_req_page}),
      .o_hold_granted      (hold_granted),
      .o_hold_waiting      (hold_waiting),
      .i_hold_release      (hold_release),
      .o_idle              (idle),
      .o_trk_valid         (trk_valid),
      .o_trk_state         (trk_state),
      .o_trk_hpn           (trk_hpn),
      .o_trk_disp_pend     (trk_disp_pend),
      .o_trk_tenant        (trk_tenant),
      .o_trk_write         (trk_write),
      .o_succ_valid        (succ_valid),
      .o_succ              (succ),
      .o_hold_valid        (hold_valid),
      .o_hold_hpn          (hold_hpn),
      .o_search_valid      (search_valid),
      .o_search_tag        (search_tag),
      .o_search_agree      (search_agree),
      .o_burst_active      (burst_active),
      .o_burst_tag         (burst_tag),
      .o_free_rd           (free_rd),
      .o_free_rd_tag       (free_rd_tag),
      .o_free_wr           (free_wr),
      .o_free_wr_tag       (free_wr_tag),
      .o_chain_valid       (chain_valid),
      .o_chain_tag         (chain_tag),
      .o_wchain_valid      (wchain_valid),
      .o_wchain_tag        (wchain_tag),
      .o_queue_count       (queue_count),
      .o_queue_hpn         (queue_hpn),
      .o_alloc_valid       (alloc_valid),
      .o_alloc_idx         (alloc_idx),
      .o_trk_id            (trk_id),
      .o_trk_len           (trk_len),
      .o_trk_err           (trk_err),
      .o_trk_resp          (trk_resp),
      .o_trk_searched      (trk_searched),
      .o_trk_wait_prev     (trk_wait_prev),
      .o_trk_tail          (trk_tail),
      .o_trk_wdone         (trk_wdone),
      .o_search_bypass     (search_bypass),
      .o_search_bypass_tag (search_bypass_tag),
      .o_search_match      (search_match),
      .o_queue_write       (queue_write),
      .o_queue_id          (queue_id),
      .o_queue_err         (queue_err),
      .o_queue_len         (queue_len),
      .o_burst_rvalid      (rsp_rvalid),
      .o_burst_id          (rsp_id),
      .o_burst_len         (rsp_len),
      .o_burst_beat        (rsp_beat),
      .o_burst_err         (rsp_err),
      .o_burst_resp        (rsp_resp),
      .o_wq_head_valid     (wq_head_valid),
      .o_wq_head_tag       (wq_head_tag),
      .o_wq_head_len       (wq_head_len),
      .o_wq_beat           (wq_beat),
      .o_wq_count          (wq_count),
      .o_wq_rd_ptr         (wq_rd_ptr),
      .o_wq_wr_ptr         (wq_wr_ptr),
      .o_wq_entry          (wq_entry),
      .o_wq_stage_valid    (wq_stage_valid),
      .o_wq_stage_last     (wq_stage_last),
      .o_wq_stage_tag      (wq_stage_tag),
      .o_pq_count          (pq_count),
      .o_pq_rd_ptr         (pq_rd_ptr),
      .o_pq_wr_ptr         (pq_wr_ptr),
      .o_pq_entry          (pq_entry)
  );

  // Port 0 responses
  wire       r_valid = s_rvalid[0];
  wire [7:0] r_id = s_rid[0];
  wire [1:0] r_resp = s_rresp[0];
  wire       r_last = s_rlast[0];
  wire       b_valid = s_bvalid[0];
  wire [7:0] b_id = s_bid[0];
  wire [1:0] b_resp = s_bresp[0];

  wire ar_fire = arvalid && s_arready[0];
  wire aw_fire = awvalid && s_awready[0];
  wire w_fire = wvalid && s_wready[0];
  wire r_fire = r_valid && rready;
  wire b_fire = b_valid && bready;
  wire r_last_fire = r_fire && r_last;
  wire disp_fire = disp_valid && disp_ready;
  wire park_fire = park_valid && park_ready;
  wire hold_fire = hold_req_valid && hold_req_ready;

  // Shared-tracker cap within the shared pool
  always @* assume(shared_cap <= SHARED);

  // Nothing is offered in the reset cycle
  always @* begin
    if (init) begin
      assume(!awvalid && !wvalid && !arvalid);
      assume(!hold_req_valid && hold_release == 2'b00);
      assume(!hot_done_valid && !job_done_valid);
    end
  end

  // Host and job handshakes: a raised VALID stays with its payload until READY
  always @(posedge clk) begin
    if (!init) begin
      if ($past(arvalid && !s_arready[0])) begin
        assume(arvalid && arid == $past(arid) && araddr == $past(araddr) &&
               arlen == $past(arlen) && arsize == $past(arsize) && arburst == $past(arburst));
      end
      if ($past(awvalid && !s_awready[0])) begin
        assume(awvalid && awid == $past(awid) && awaddr == $past(awaddr) &&
               awsize == $past(awsize) && awburst == $past(awburst));
      end
      if ($past(wvalid && !s_wready[0])) assume(wvalid);
      if ($past(hold_req_valid && !hold_req_ready)) begin
        assume(hold_req_valid && hold_req_job == $past(hold_req_job) &&
               hold_req_page == $past(hold_req_page));
      end
    end
  end

  // Requests at the hot path, parked, and handed to a job
  reg [TRACKERS-1:0] at_hot;
  reg [TRACKERS-1:0] parked;
  reg [TRACKERS-1:0] at_job;
  reg [TRACKERS-1:0] hot_page;
  reg [1:0] hold_on;
  reg [1:0] hold_page;

  // The hot path completes only what it was given, and a job only what was parked
  always @* begin : downstream
    integer j;
    if (hot_done_valid) begin
      assume(hot_done_tag < TRACKERS && at_hot[hot_done_tag]);
      if (hot_done_park != 2'd0) assume(!hot_done_replay);
    end
    if (job_done_valid) begin
`ifdef LOCKS
      // Any parked request, handed over or not, which only widens the environment
      assume(job_done_tag < TRACKERS && parked[job_done_tag]);
`else
      assume(job_done_tag < TRACKERS && at_job[job_done_tag]);
`endif
    end
    for (j = 0; j < 2; j = j + 1) begin
      if (hold_release[j]) assume(hold_on[j] && hold_granted[j]);
    end
  end

  always @(posedge clk) begin : track
    integer j;
    if (init) begin
      at_hot  <= 0;
      parked  <= 0;
      at_job  <= 0;
      hold_on <= 0;
    end else begin
      if (disp_fire) begin
        at_hot[disp_tag]    <= 1'b1;
        hot_page[disp_tag]  <= disp_hpn[0];
      end
      if (hot_done_valid) begin
        at_hot[hot_done_tag] <= 1'b0;
        if (hot_done_park != 2'd0 && !hot_done_replay) parked[hot_done_tag] <= 1'b1;
      end
      if (park_fire) at_job[park_tag] <= 1'b1;
      if (job_done_valid) begin
        at_job[job_done_tag] <= 1'b0;
        parked[job_done_tag] <= 1'b0;
      end
      for (j = 0; j < 2; j = j + 1) begin
        if (hold_release[j]) hold_on[j] <= 1'b0;
      end
      if (hold_fire) begin
        hold_on[hold_req_job]   <= 1'b1;
        hold_page[hold_req_job] <= hold_req_page;
      end
    end
  end

  // Invariants of the tracker table, the holds and the response paths, read through the shell.
  // They are asserted with both properties, which they help make inductive.
  localparam TRK_PARKED = 3'd3;
  localparam TRK_DONE = 3'd4;
  always @* begin : invariants
    integer k;
    integer p;
    integer q;
    k = 0;
    p = 0;
    q = 0;
    if (!init) begin
      for (k = 0; k < TRACKERS; k = k + 1) begin
        assert(trk_valid[k] == (trk_state[k] != 3'd0) && trk_state[k] <= TRK_DONE);
        if (trk_valid[k]) assert(trk_tenant[k] == 2'd0 && trk_hpn[k][23:1] == 0);
        if (at_hot[k]) begin
          assert(trk_valid[k] && trk_state[k] == TRK_ACTIVE && !trk_disp_pend[k]);
          assert(hot_page[k] == trk_hpn[k][0] && !parked[k]);
          assert(!(disp_valid && disp_tag == k));
        end
        if (trk_disp_pend[k]) assert(trk_valid[k] && trk_state[k] == TRK_ACTIVE);
        if (parked[k]) assert(trk_valid[k] && trk_state[k] == TRK_PARKED);
        if (succ_valid[k]) assert(succ[k] < TRACKERS && succ[k] != k);
      end
      if (disp_valid) begin
        assert(disp_tag < TRACKERS && trk_valid[disp_tag] && trk_state[disp_tag] == TRK_ACTIVE);
        assert(disp_hpn == trk_hpn[disp_tag] && !trk_disp_pend[disp_tag]);
      end
      for (p = 0; p < 2; p = p + 1) begin
        assert(hold_on[p] == hold_valid[p]);
        if (hold_on[p]) assert(hold_hpn[p] == {23'd0, hold_page[p]});
      end
      for (q = 0; q < 4; q = q + 1) begin
        if (q < queue_count[0]) assert(queue_hpn[q][23:1] == 0);
      end
      assert(queue_count[0] <= 4);
      assert(search_agree);
      if (search_valid) begin
        assert(search_tag < TRACKERS && trk_valid[search_tag]);
        assert(trk_state[search_tag] != TRK_ACTIVE && trk_state[search_tag] != TRK_PARKED);
        assert(!at_hot[search_tag] && !parked[search_tag] && !trk_disp_pend[search_tag]);
      end
      for (p = 0; p < 4; p = p + 1) begin
        if (p != 0) begin
          assert(!burst_active[p] && !free_rd[p] && !free_wr[p] && queue_count[p] == 0);
          assert(!chain_valid[p] && !wchain_valid[p]);
        end
        if (burst_active[p]) begin
          assert(burst_tag[p] < TRACKERS && trk_valid[burst_tag[p]]);
          assert(trk_state[burst_tag[p]] == TRK_DONE && !trk_write[burst_tag[p]]);
        end
        if (free_rd[p]) begin
          assert(free_rd_tag[p] < TRACKERS && trk_valid[free_rd_tag[p]]);
          assert(trk_state[free_rd_tag[p]] == TRK_DONE && !trk_write[free_rd_tag[p]]);
        end
        if (free_wr[p]) begin
          assert(free_wr_tag[p] < TRACKERS && trk_valid[free_wr_tag[p]]);
          assert(trk_state[free_wr_tag[p]] == TRK_DONE && trk_write[free_wr_tag[p]]);
        end
        if (chain_valid[p]) assert(free_rd[p] && chain_tag[p] != free_rd_tag[p]);
        if (wchain_valid[p]) assert(free_wr[p] && wchain_tag[p] != free_wr_tag[p]);
        if (burst_active[p] && free_rd[p]) assert(burst_tag[p] != free_rd_tag[p]);
      end
    end
  end

`ifdef RESPONSES
  // Owed responses per ID, W beats owed to accepted AWs, and the burst on R
  reg [1:0][COUNT_W-1:0] rd_owed;
  reg [1:0][COUNT_W-1:0] wr_owed;
  reg [COUNT_W-1:0] w_owed;
  reg [1:0] beat;
  reg in_burst;
  reg burst_id;

  // One request, chosen freely at its handshake, is followed to its response. It is answered
  // after the same-ID requests accepted before it, with its own length and error.
  reg watch_on;
  reg watch_done;
  reg watch_is_write;
  reg watch_id;
  reg [1:0] watch_len;
  reg watch_err;
  reg [COUNT_W-1:0] watch_older;
  reg [COUNT_W-1:0] watch_w_left;

  wire ar_err = !tenant_en || arburst == 2'd0 || arhigh || arpage < part_base ||
      {1'b0, arpage} >= {1'b0, part_limit};
  wire aw_err = !tenant_en || awburst == 2'd0 || awhigh || awpage < part_base ||
      {1'b0, awpage} >= {1'b0, part_limit};
  wire watch_rd_start = !watch_on && watch_pick && !watch_write && ar_fire;
  wire watch_wr_start = !watch_on && watch_pick && watch_write && aw_fire;
  wire watch_wait = watch_on && !watch_done;
  wire watch_r_turn = watch_wait && !watch_is_write && watch_older == 0 && r_valid &&
      r_id[0] == watch_id;
  wire watch_b_turn = watch_wait && watch_is_write && watch_older == 0 && b_valid &&
      b_id[0] == watch_id;

  always @(posedge clk) begin : count
    integer i;
    if (init) begin
      rd_owed  <= 0;
      wr_owed  <= 0;
      w_owed   <= 0;
      beat     <= 0;
      in_burst <= 1'b0;
      burst_id <= 1'b0;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        rd_owed[i] <= rd_owed[i] + (ar_fire && arid == i) - (r_last_fire && r_id[0] == i);
        wr_owed[i] <= wr_owed[i] + (aw_fire && awid == i) - (b_fire && b_id[0] == i);
      end
      w_owed <= w_owed + aw_fire - w_fire;
      if (r_fire) begin
        beat     <= r_last ? 2'd0 : beat + 2'd1;
        in_burst <= !r_last;
        burst_id <= r_id[0];
      end
    end
  end

  always @(posedge clk) begin : watch
    if (init) begin
      watch_on       <= 1'b0;
      watch_done     <= 1'b0;
      watch_is_write <= 1'b0;
      watch_id       <= 1'b0;
      watch_len      <= 2'd0;
      watch_err      <= 1'b0;
      watch_older    <= 0;
      watch_w_left   <= 0;
    end else if (watch_rd_start) begin
      watch_on       <= 1'b1;
      watch_is_write <= 1'b0;
      watch_id       <= arid;
      watch_len      <= arlen;
      watch_err      <= ar_err;
      watch_older    <= rd_owed[arid] - (r_last_fire && r_id[0] == arid);
    end else if (watch_wr_start) begin
      watch_on       <= 1'b1;
      watch_is_write <= 1'b1;
      watch_id       <= awid;
      watch_err      <= aw_err;
      watch_older    <= wr_owed[awid] - (b_fire && b_id[0] == awid);
      watch_w_left   <= w_owed + 1'b1 - w_fire;
    end else if (watch_wait) begin
      if (watch_is_write) begin
        if (b_fire && b_id[0] == watch_id) begin
          if (watch_older != 0) watch_older <= watch_older - 1'b1;
          else watch_done <= 1'b1;
        end
        if (w_fire && watch_w_left != 0) watch_w_left <= watch_w_left - 1'b1;
      end else if (r_last_fire && r_id[0] == watch_id) begin
        if (watch_older != 0) watch_older <= watch_older - 1'b1;
        else watch_done <= 1'b1;
      end
    end
  end

  // Response channels in the previous cycle
  reg r_stalled;
  reg [7:0] r_prev_id;
  reg [1:0] r_prev_resp;
  reg r_prev_last;
  reg b_stalled;
  reg [7:0] b_prev_id;
  reg [1:0] b_prev_resp;
  always @(posedge clk) begin
    r_stalled   <= !init && r_valid && !rready;
    r_prev_id   <= r_id;
    r_prev_resp <= r_resp;
    r_prev_last <= r_last;
    b_stalled   <= !init && b_valid && !bready;
    b_prev_id   <= b_id;
    b_prev_resp <= b_resp;
  end

  always @* begin : check
    if (!init) begin
      // Every beat and every B answers an owed request of its ID
      if (r_valid) begin
        assert(r_id[7:1] == 0);
        assert(rd_owed[r_id[0]] != 0);
        if (in_burst) assert(r_id[0] == burst_id);
      end
      if (b_valid) begin
        assert(b_id[7:1] == 0);
        assert(wr_owed[b_id[0]] != 0);
      end
      if (w_fire) assert(w_owed != 0);

      // The watched request, at its turn: its own length and its error
      if (watch_r_turn) begin
        assert(r_last == (beat == watch_len));
        if (watch_err) assert(r_resp == RESP_SLVERR);
      end
      if (watch_b_turn) begin
        assert(watch_w_left == 0);
        if (watch_err) assert(b_resp == RESP_SLVERR);
      end

      // Nothing owed while the unit reports idle, but for a last beat or a B on its channel
      if (idle) begin
        assert(rd_owed[0] + rd_owed[1] == (r_valid && r_last));
        assert(wr_owed[0] + wr_owed[1] == b_valid);
      end
      assert(rd_owed[0] != {COUNT_W{1'b1}} && rd_owed[1] != {COUNT_W{1'b1}});
      assert(wr_owed[0] != {COUNT_W{1'b1}} && wr_owed[1] != {COUNT_W{1'b1}});
      assert(w_owed != {COUNT_W{1'b1}});

      // A request is at the hot path at most once, and only a parked one goes to a job
      if (disp_fire) assert(disp_tag < TRACKERS && !at_hot[disp_tag] && !parked[disp_tag]);
      if (park_fire) assert(park_tag < TRACKERS && parked[park_tag] && !at_job[park_tag]);

      // A response stays on its channel until taken
      if (r_stalled) begin
        assert(r_valid && r_id == r_prev_id && r_last == r_prev_last && r_resp == r_prev_resp);
      end
      if (b_stalled) assert(b_valid && b_id == b_prev_id && b_resp == b_prev_resp);
    end
  end

  // Where the watched request is: in the port queue, in a tracker, or gone from its tracker
  // with its last beat or its B still on the channel
  localparam AT_QUEUE = 2'd0;
  localparam AT_TRACKER = 2'd1;
  localparam AT_CHANNEL = 2'd2;
  reg [1:0] watch_where;
  reg [1:0] watch_slot;
  reg [6:0] watch_tag;
  always @(posedge clk) begin : locate
    if (init) begin
      watch_where <= AT_QUEUE;
      watch_slot  <= 2'd0;
      watch_tag   <= 7'd0;
    end else if (watch_rd_start || watch_wr_start) begin
      watch_where <= AT_QUEUE;
      watch_slot  <= queue_count[0][1:0] - alloc_valid + (watch_rd_start && aw_fire);
    end else if (watch_wait) begin
      if (watch_where == AT_QUEUE && alloc_valid) begin
        if (watch_slot == 2'd0) begin
          watch_where <= AT_TRACKER;
          watch_tag   <= alloc_idx;
        end else begin
          watch_slot <= watch_slot - 2'd1;
        end
      end
      if (watch_where == AT_TRACKER) begin
        if (watch_is_write ? free_wr[0] && free_wr_tag[0] == watch_tag :
                             free_rd[0] && free_rd_tag[0] == watch_tag)
          watch_where <= AT_CHANNEL;
      end
    end
  end

  // Order of the trackers: older[a * TRACKERS + b] is set when a was taken before b
  reg [TRACKERS*TRACKERS-1:0] older;
  always @(posedge clk) begin : order
    integer a;
    integer b;
    for (a = 0; a < TRACKERS; a = a + 1) begin
      for (b = 0; b < TRACKERS; b = b + 1) begin
        if (alloc_valid && alloc_idx == b) older[a*TRACKERS+b] <= trk_valid[a] && a != b;
        else if (alloc_valid && alloc_idx == a) older[a*TRACKERS+b] <= 1'b0;
      end
    end
  end

  // Requests of one ID and direction, and W beats still to come, by where they are
  reg [TRACKERS*TRACKERS-1:0] same;
  reg [TRACKERS-1:0] has_older;
  reg [TRACKERS-1:0] awaiting;
  reg [1:0][1:0][COUNT_W-1:0] queued_of;
  reg [1:0][1:0][COUNT_W-1:0] tracked_of;
  reg [1:0] r_out;
  reg [1:0] b_out;
  reg [COUNT_W-1:0] w_queued;
  reg [COUNT_W-1:0] w_awaiting;
  reg [COUNT_W-1:0] parked_count;
  reg [COUNT_W-1:0] at_job_count;
  reg [COUNT_W-1:0] watch_ahead;
  reg [COUNT_W-1:0] watch_w_ahead;
  always @* begin : derive
    integer a;
    integer b;
    integer d;
    integer c;
    integer q;
    for (a = 0; a < TRACKERS; a = a + 1) begin
      for (b = 0; b < TRACKERS; b = b + 1) begin
        same[a*TRACKERS+b] = trk_valid[a] && trk_valid[b] && a != b &&
            trk_write[a] == trk_write[b] && trk_id[a][0] == trk_id[b][0];
      end
    end
    for (b = 0; b < TRACKERS; b = b + 1) begin
      has_older[b] = 1'b0;
      for (a = 0; a < TRACKERS; a = a + 1) begin
        if (same[a*TRACKERS+b] && older[a*TRACKERS+b]) has_older[b] = 1'b1;
      end
      awaiting[b] = trk_valid[b] && trk_write[b] && !trk_wdone[b] &&
          !(wq_stage_valid && wq_stage_tag == b);
    end
    for (d = 0; d < 2; d = d + 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        queued_of[d][c] = 0;
        tracked_of[d][c] = 0;
        for (q = 0; q < 4; q = q + 1) begin
          if (q < queue_count[0] && queue_write[q] == d && queue_id[q][0] == c)
            queued_of[d][c] = queued_of[d][c] + 1'b1;
        end
        for (a = 0; a < TRACKERS; a = a + 1) begin
          if (trk_valid[a] && trk_write[a] == d && trk_id[a][0] == c)
            tracked_of[d][c] = tracked_of[d][c] + 1'b1;
        end
      end
      r_out[d] = r_valid && r_last && r_id[0] == d && !free_rd[0];
      b_out[d] = b_valid && b_id[0] == d && !free_wr[0];
    end
    w_queued = 0;
    for (q = 0; q < 4; q = q + 1) begin
      if (q < queue_count[0] && queue_write[q]) w_queued = w_queued + 1'b1;
    end
    w_awaiting = 0;
    parked_count = 0;
    at_job_count = 0;
    for (a = 0; a < TRACKERS; a = a + 1) begin
      w_awaiting = w_awaiting + awaiting[a];
      parked_count = parked_count + parked[a];
      at_job_count = at_job_count + at_job[a];
    end

    // Same-ID requests ahead of the watched one, and W beats up to and including its own
    watch_ahead = 0;
    watch_w_ahead = 0;
    if (watch_where == AT_QUEUE) begin
      for (q = 0; q < 4; q = q + 1) begin
        if (q < watch_slot && queue_write[q] == watch_is_write && queue_id[q][0] == watch_id)
          watch_ahead = watch_ahead + 1'b1;
        if (q <= watch_slot && queue_write[q]) watch_w_ahead = watch_w_ahead + 1'b1;
      end
      watch_ahead = watch_ahead + tracked_of[watch_is_write][watch_id];
      watch_w_ahead = watch_w_ahead + w_awaiting;
    end else if (watch_where == AT_TRACKER) begin
      for (a = 0; a < TRACKERS; a = a + 1) begin
        for (b = 0; b < TRACKERS; b = b + 1) begin
          if (watch_tag == b && same[a*TRACKERS+b] && older[a*TRACKERS+b])
            watch_ahead = watch_ahead + 1'b1;
          if (watch_tag == b && awaiting[a] && (a == b || older[a*TRACKERS+b]))
            watch_w_ahead = watch_w_ahead + 1'b1;
        end
      end
    end
    if (watch_where != AT_CHANNEL)
      watch_ahead = watch_ahead + (watch_is_write ? b_out[watch_id] : r_out[watch_id]);
  end

  // Invariants that tie the harness counts and the watched request to the design. They are
  // asserted with the property, which they make inductive.
  always @* begin : response_invariants
    integer a;
    integer b;
    integer c;
    integer i;
    reg linked;
    a = 0;
    b = 0;
    c = 0;
    i = 0;
    linked = 1'b0;
    if (!init) begin
      // Counts
      for (c = 0; c < 2; c = c + 1) begin
        assert(rd_owed[c] == queued_of[0][c] + tracked_of[0][c] + r_out[c]);
        assert(wr_owed[c] == queued_of[1][c] + tracked_of[1][c] + b_out[c]);
      end
      assert(w_owed == w_queued + w_awaiting);

      // Port queue
      for (i = 0; i < 4; i = i + 1) begin
        if (i < queue_count[0]) begin
          assert(queue_id[i][7:1] == 0);
          if (queue_write[i]) assert(queue_len[i] == 0);
          else assert(queue_len[i][7:2] == 0);
        end
      end

      // Tracker fields, acceptance order and ID chains
      for (a = 0; a < TRACKERS; a = a + 1) begin
        if (trk_valid[a]) begin
          assert(trk_id[a][7:1] == 0);
          if (trk_write[a]) assert(trk_len[a] == 0);
          else assert(trk_len[a][7:2] == 0 && !trk_wdone[a]);
          if (trk_err[a]) assert(trk_state[a] == TRK_DONE && trk_resp[a] == RESP_SLVERR);
          if (!trk_searched[a]) assert(search_valid && search_tag == a);
          if (trk_searched[a] && !trk_wait_prev[a]) assert(!has_older[a]);
          if (trk_wait_prev[a]) assert(trk_searched[a] && has_older[a]);
          if (trk_tail[a]) assert(trk_searched[a] && !succ_valid[a]);
          if (trk_searched[a] && !trk_tail[a]) assert(succ_valid[a]);
          if (succ_valid[a]) assert(trk_searched[a]);
          linked = 1'b0;
          for (b = 0; b < TRACKERS; b = b + 1) begin
            if (succ_valid[a] && succ[a] == b) assert(b != a && trk_valid[b]);
            if (b != a && trk_valid[b]) begin
              assert(older[a*TRACKERS+b] != older[b*TRACKERS+a]);
              for (c = 0; c < TRACKERS; c = c + 1) begin
                if (older[a*TRACKERS+b] && older[b*TRACKERS+c] && trk_valid[c] && c != a)
                  assert(older[a*TRACKERS+c]);
              end
              if (trk_tail[a] && trk_searched[b] && same[a*TRACKERS+b])
                assert(!older[a*TRACKERS+b]);
              if (succ_valid[a] && succ[a] == b) begin
                assert(same[a*TRACKERS+b] && older[a*TRACKERS+b]);
                assert(trk_searched[b] && trk_wait_prev[b]);
                for (c = 0; c < TRACKERS; c = c + 1) begin
                  if (same[a*TRACKERS+c] && older[a*TRACKERS+c] && c != b)
                    assert(!older[c*TRACKERS+b]);
                end
              end
            end
            if (succ_valid[b] && succ[b] == a) linked = 1'b1;
          end
          if (trk_wait_prev[a]) assert(linked);
        end else begin
          assert(!trk_tail[a] && !succ_valid[a]);
        end
      end

      // Search stage
      if (search_valid) begin
        for (a = 0; a < TRACKERS; a = a + 1) begin
          if (trk_valid[a] && a != search_tag) assert(older[a*TRACKERS+search_tag]);
          if (search_bypass && search_bypass_tag == a) begin
            assert(a != search_tag && trk_valid[a] && trk_searched[a]);
            assert(same[a*TRACKERS+search_tag]);
            for (b = 0; b < TRACKERS; b = b + 1) begin
              if (b != search_tag) assert(!(same[a*TRACKERS+b] && older[a*TRACKERS+b]));
            end
          end
          if (!search_bypass) begin
            if (search_match[a]) begin
              assert(a != search_tag);
              if (trk_valid[a]) assert(same[a*TRACKERS+search_tag] && trk_tail[a]);
              for (b = 0; b < TRACKERS; b = b + 1) begin
                if (b != a) assert(!search_match[b]);
                if (!trk_valid[a] && b != search_tag) assert(!same[b*TRACKERS+search_tag]);
              end
            end
            if (same[a*TRACKERS+search_tag] && trk_tail[a]) assert(search_match[a]);
          end
        end
        if (search_bypass) assert(search_bypass_tag < TRACKERS);
      end

      // Read burst on port 0
      if (r_valid) begin
        assert(rsp_rvalid && r_id == rsp_id && rsp_len[7:2] == 0);
        assert(r_last == (rsp_beat == rsp_len) && rsp_beat <= rsp_len);
        assert(r_resp == (rsp_resp == 2'd0 ? 2'd0 : RESP_SLVERR));
        assert(beat == rsp_beat[1:0]);
        if (!burst_active[0]) assert(rsp_beat == rsp_len);
      end else begin
        assert(!burst_active[0] && beat == 0);
      end
      assert(in_burst == (beat != 0));
      if (burst_active[0]) assert(r_valid && !r_last && rsp_beat < rsp_len && !free_rd[0]);
      if (free_rd[0]) assert(burst_tag[0] == free_rd_tag[0] && r_valid && r_last);
      for (a = 0; a < TRACKERS; a = a + 1) begin
        if ((burst_active[0] || free_rd[0]) && burst_tag[0] == a) begin
          assert(trk_valid[a] && !trk_write[a] && trk_state[a] == TRK_DONE && trk_searched[a]);
          assert(!trk_wait_prev[a] && !has_older[a]);
          assert(trk_id[a] == rsp_id && trk_len[a] == rsp_len && trk_err[a] == rsp_err);
          assert(trk_resp[a] == rsp_resp);
        end
        if (chain_valid[0] && free_rd_tag[0] == a) assert(succ_valid[a] && succ[a] == chain_tag[0]);
        if (free_wr[0] && free_wr_tag[0] == a) begin
          assert(trk_valid[a] && trk_write[a] && trk_state[a] == TRK_DONE && trk_searched[a]);
          assert(trk_wdone[a] && !trk_wait_prev[a] && !has_older[a]);
          assert(b_valid && b_id == trk_id[a]);
          assert(b_resp == (trk_resp[a] == 2'd0 ? 2'd0 : RESP_SLVERR));
        end
        if (wchain_valid[0] && free_wr_tag[0] == a) assert(succ_valid[a] && succ[a] == wchain_tag[0]);
      end
      if (b_valid) assert(b_id[7:1] == 0);

      // W bursts: the head and the queue behind it hold the writes still owed a beat, oldest first
      assert(wq_beat == 0);
      assert(wq_count <= TRACKERS && wq_rd_ptr < TRACKERS && wq_wr_ptr < TRACKERS);
      assert({1'b0, wq_wr_ptr} == ((wq_rd_ptr + wq_count >= TRACKERS) ?
             wq_rd_ptr + wq_count - TRACKERS : wq_rd_ptr + wq_count));
      assert(w_awaiting == wq_head_valid + wq_count);
      if (wq_count != 0) assert(wq_head_valid);
      if (wq_head_valid) assert(wq_head_len == 0 && wq_head_tag < TRACKERS);
      if (wq_stage_valid) assert(wq_stage_last && wq_stage_tag < TRACKERS);
      for (a = 0; a < TRACKERS; a = a + 1) begin
        if (wq_head_valid && wq_head_tag == a) assert(awaiting[a]);
        if (wq_stage_valid && wq_stage_tag == a) assert(trk_valid[a] && trk_write[a] && !trk_wdone[a]);
        for (b = 0; b < TRACKERS; b = b + 1) begin
          if (trk_valid[a] && trk_write[a] && trk_valid[b] && trk_write[b] && a != b && older[a*TRACKERS+b] &&
              !awaiting[b])
            assert(!awaiting[a]);
          if (wq_head_valid && wq_head_tag == a && awaiting[b] && b != a)
            assert(older[a*TRACKERS+b]);
        end
      end
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (i < wq_count) begin
          assert(wq_entry[i] < TRACKERS && wq_entry[i] != wq_head_tag);
          for (a = 0; a < TRACKERS; a = a + 1) begin
            if (wq_entry[i] == a) assert(awaiting[a]);
          end
        end
      end
      for (i = 0; i + 1 < TRACKERS; i = i + 1) begin
        if (i + 1 < wq_count) begin
          for (a = 0; a < TRACKERS; a = a + 1) begin
            for (b = 0; b < TRACKERS; b = b + 1) begin
              if (wq_entry[i] == a && wq_entry[i+1] == b) assert(a != b && older[a*TRACKERS+b]);
            end
          end
        end
      end

      // Park queue: every parked request is queued, in the park register or at a job, once
      assert(pq_count <= TRACKERS && pq_rd_ptr < TRACKERS && pq_wr_ptr < TRACKERS);
      assert({1'b0, pq_wr_ptr} == ((pq_rd_ptr + pq_count >= TRACKERS) ?
             pq_rd_ptr + pq_count - TRACKERS : pq_rd_ptr + pq_count));
      assert(parked_count == pq_count + park_valid + at_job_count);
      if (park_valid) assert(park_tag < TRACKERS);
      for (a = 0; a < TRACKERS; a = a + 1) begin
        if (at_job[a]) assert(parked[a]);
        if (park_valid && park_tag == a) assert(parked[a] && !at_job[a]);
      end
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (i < pq_count) begin
          assert(pq_entry[i] < TRACKERS && !(park_valid && park_tag == pq_entry[i]));
          for (a = 0; a < TRACKERS; a = a + 1) begin
            if (pq_entry[i] == a) assert(parked[a] && !at_job[a]);
          end
          for (c = 0; c < TRACKERS; c = c + 1) begin
            if (c != i && c < pq_count) assert(pq_entry[c] != pq_entry[i]);
          end
        end
      end

      // The watched request
      if (!watch_on) assert(!watch_done);
      if (watch_wait) begin
        assert(watch_where != 2'd3 && watch_older == watch_ahead);
        if (watch_is_write) assert(watch_w_left == watch_w_ahead || watch_where == AT_CHANNEL);
        if (watch_where == AT_QUEUE) begin
          assert(watch_slot < queue_count[0]);
          for (i = 0; i < 4; i = i + 1) begin
            if (watch_slot == i) begin
              assert(queue_write[i] == watch_is_write && queue_id[i][0] == watch_id);
              if (watch_err) assert(queue_err[i] != 2'd0);
              if (!watch_is_write) assert(queue_len[i][1:0] == watch_len);
            end
          end
        end
        if (watch_where == AT_TRACKER) begin
          assert(watch_tag < TRACKERS);
          for (a = 0; a < TRACKERS; a = a + 1) begin
            if (watch_tag == a) begin
              assert(trk_valid[a] && trk_write[a] == watch_is_write && trk_id[a][0] == watch_id);
              if (watch_err) assert(trk_err[a]);
              if (!watch_is_write) assert(trk_len[a][1:0] == watch_len);
            end
          end
        end
        if (watch_where == AT_CHANNEL) begin
          assert(watch_older == 0);
          if (watch_is_write) begin
            assert(b_valid && b_id[0] == watch_id && !free_wr[0] && watch_w_left == 0);
            if (watch_err) assert(b_resp == RESP_SLVERR);
          end else begin
            assert(r_valid && r_last && r_id[0] == watch_id && !free_rd[0]);
            assert(rsp_len[1:0] == watch_len && rsp_beat[1:0] == watch_len);
            if (watch_err) assert(r_resp == RESP_SLVERR);
          end
        end
      end
    end
  end

`ifdef COVER
  // A write or a read behind an older one of its ID answered in turn, a request taken while every
  // tracker was busy answered, and a request that a job sent back completed
  reg watch_had_older;
  reg watch_behind_full;
  reg [TRACKERS-1:0] replayed;
  reg replay_done;
  always @(posedge clk) begin : cover_state
    if (init) begin
      watch_had_older   <= 1'b0;
      watch_behind_full <= 1'b0;
      replayed          <= 0;
      replay_done       <= 1'b0;
    end else begin
      if (watch_rd_start && rd_owed[arid] != 0) watch_had_older <= 1'b1;
      if (watch_wr_start && wr_owed[awid] != 0) watch_had_older <= 1'b1;
      if ((watch_rd_start || watch_wr_start) && &trk_valid) watch_behind_full <= 1'b1;
      if (job_done_valid && job_done_replay) replayed[job_done_tag] <= 1'b1;
      if (hot_done_valid && !hot_done_replay && hot_done_park == 2'd0 && replayed[hot_done_tag])
        replay_done <= 1'b1;
    end
  end
  always @* begin
    if (!init) begin
      cover(watch_done && !watch_is_write && watch_had_older && watch_len != 0);
      cover(watch_done && watch_is_write && watch_had_older);
      cover(park_fire);
      cover(replay_done);
      cover(watch_done && watch_behind_full);
    end
  end
`endif
`endif

`ifdef LOCKS
  // While a job holds a page no request on it is ACTIVE, dispatched or at the hot path
  always @* begin : locks
    integer j;
    integer k;
    j = 0;
    k = 0;
    if (!init) begin
      for (j = 0; j < 2; j = j + 1) begin
        if (hold_granted[j]) begin
          assert(hold_on[j]);
          assert(!(disp_valid && disp_hpn == {23'd0, hold_page[j]}));
          for (k = 0; k < TRACKERS; k = k + 1) begin
            assert(!(at_hot[k] && hot_page[k] == hold_page[j]));
            assert(!(trk_valid[k] && trk_state[k] == TRK_ACTIVE &&
                     trk_hpn[k] == {23'd0, hold_page[j]}));
          end
        end
      end
      assert(!(hold_granted == 2'b11 && hold_page[0] == hold_page[1]));
      if (disp_valid) assert(disp_hpn[23:1] == 0);
    end
  end

`ifdef COVER
  // A grant that waited for a request on its page to leave the hot path, and a request on the
  // page dispatched after the release
  reg [1:0] drained;
  reg released;
  reg released_page;
  always @(posedge clk) begin : cover_state
    integer j;
    integer k;
    if (init) begin
      drained  <= 0;
      released <= 1'b0;
    end else begin
      for (j = 0; j < 2; j = j + 1) begin
        for (k = 0; k < TRACKERS; k = k + 1) begin
          if (hold_on[j] && !hold_granted[j] && at_hot[k] && hot_page[k] == hold_page[j])
            drained[j] <= 1'b1;
        end
        if (hold_release[j]) begin
          drained[j] <= 1'b0;
          released <= 1'b1;
          released_page <= hold_page[j];
        end
      end
    end
  end
  always @* begin
    if (!init) begin
      cover(hold_granted[0] && drained[0]);
      cover(hold_granted[1] && drained[1]);
      cover(released && disp_fire && disp_hpn[0] == released_page);
      cover(hold_granted == 2'b11);
    end
  end
`endif
`endif

endmodule
