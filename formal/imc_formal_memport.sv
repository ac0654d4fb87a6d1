// Proof harness of the memory port's grant bound: a tenant whose request stays ready is granted
// within N cycles, N from the interface specification (Tenant isolation)
module imc_formal_memport (
    input wire clk,

    input wire [10:0]      rd_valid,
    input wire [10:0][1:0] rd_tenant,
    input wire [10:0][1:0] rd_class,
    input wire [10:0]      rd_bg,
    input wire [10:0][3:0] rd_len,
    input wire [6:0]       wr_valid,
    input wire [6:0][1:0]  wr_tenant,
    input wire [6:0][1:0]  wr_class,
    input wire [6:0]       wr_bg,
    input wire [6:0][3:0]  wr_len,

    input wire        ar_room,
    input wire        aw_room,
    input wire [6:0]  rd_group_free,
    input wire [6:0]  wr_group_free,
    input wire [13:0] bg_rd_room,
    input wire [13:0] bg_wr_room,
    input wire        claim_valid,
    input wire [4:0]  claim_path,

    // Bursts leaving the port, free, so the arbiter sees any tenant in flight or not
    input wire       rd_done,
    input wire [1:0] rd_done_tenant,
    input wire       wr_done,
    input wire [1:0] wr_done_tenant
);

  localparam RD_SRC = 11;
  localparam WR_SRC = 7;
  localparam SHARED_PATHS = 3;
  localparam SHARED_GROUP = 6;

  // Beats per unit of weight, debt limit and longest burst, as the shell is read
`ifdef SMALL
  localparam UNIT_LOG2 = 0;
  localparam DEBT = 2;
  localparam BURST = 1;
`else
  localparam UNIT_LOG2 = 6;
  localparam DEBT = 512;
  localparam BURST = 16;
`endif

  // Deepest debt below zero, counting the charges still in flight
  localparam FLOOR = DEBT - 1 + 4 * BURST;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // Weights of the run, tenant 3 first, and the tenant watched
`ifdef ANY_WEIGHTS
  (* anyconst *) reg [15:0] weights;
`elsif MIXED_WEIGHTS
  wire [15:0] weights = {4'd15, 4'd15, 4'd15, 4'd1};
`else
  wire [15:0] weights = {4'd1, 4'd1, 4'd1, 4'd1};
`endif
  (* anyconst *) reg [1:0] watched;

  // Turns out of the deepest debt at a quantum, floor(FLOOR / quantum) + 1. Free weights take
  // the loop, which needs no divider, and fixed weights the division, which folds to a constant.
  function automatic [7:0] turns_of(input [10:0] quantum);
    integer step;
    begin
`ifdef ANY_WEIGHTS
      turns_of = 8'd1;
      for (step = 1; step <= FLOOR; step = step + 1) begin
        if (step * quantum <= FLOOR) turns_of = turns_of + 8'd1;
      end
`else
      turns_of = FLOOR / quantum + 1;
`endif
    end
  endfunction

  function automatic [15:0] bound_of(input [1:0] tenant, input [3:0][10:0] quantum);
    integer other;
    reg [7:0] turns;
    begin
      turns = turns_of(quantum[tenant]);
      bound_of = 16'd1 + 16'd2 * (16'd4 * turns + 16'd1);
      for (other = 0; other < 4; other = other + 1) begin
        if (other != tenant) bound_of = bound_of + (turns + 16'd1) * quantum[other] + FLOOR;
      end
    end
  endfunction

  // Quantum of each tenant and the bound of the tenant watched. With fixed weights the bound is
  // taken from a table of all four tenants, so that no arithmetic depends on the free choice.
  reg [3:0][10:0] quantum;
  reg [7:0] watched_turns;
  reg [15:0] bound;
  integer v;
  always @* begin
    for (v = 0; v < 4; v = v + 1) begin
      quantum[v] = {7'd0, (weights[4*v+:4] == 4'd0) ? 4'd1 : weights[4*v+:4]} << UNIT_LOG2;
    end
`ifdef ANY_WEIGHTS
    watched_turns = turns_of(quantum[watched]);
    bound = 16'd1 + 16'd2 * (16'd4 * watched_turns + 16'd1);
    for (v = 0; v < 4; v = v + 1) begin
      if (v != watched) bound = bound + (watched_turns + 16'd1) * quantum[v] + FLOOR;
    end
`else
    watched_turns = 8'd0;
    bound = 16'd0;
    for (v = 0; v < 4; v = v + 1) begin
      if (watched == v) begin
        watched_turns = turns_of(quantum[v]);
        bound = bound_of(v, quantum);
      end
    end
`endif
  end

  wire [10:0] rd_ready;
  wire [6:0] wr_ready;
  wire [3:0][12:0] deficit;
  wire [1:0] turn;
  wire refill;
  wire advance;
  wire rd_charge;
  wire [1:0] rd_charge_tenant;
  wire [8:0] rd_charge_beats;
  wire wr_charge;
  wire [1:0] wr_charge_tenant;
  wire [8:0] wr_charge_beats;
  wire [3:0] bg_first;
  wire [3:0] fg_hold;
  wire [3:0] served_hold;
  wire [3:0][1:0] streak;
  wire [10:0] rd_served;
  wire [6:0] wr_served;
  wire held_mismatch;
  wire [3:0] fg_cycle;
  wire [17:0] held_same;

  imc_formal_memport_shell dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rd_valid        (rd_valid),
      .i_rd_tenant       (rd_tenant),
      .i_rd_class        (rd_class),
      .i_rd_bg           (rd_bg),
      .i_rd_len          (rd_len),
      .o_rd_ready        (rd_ready),
      .i_wr_valid        (wr_valid),
      .i_wr_tenant       (wr_tenant),
      .i_wr_class        (wr_class),
      .i_wr_bg           (wr_bg),
      .i_wr_len          (wr_len),
      .o_wr_ready        (wr_ready),
      .i_ar_room         (ar_room),
      .i_aw_room         (aw_room),
      .i_rd_group_free   (rd_group_free),
      .i_wr_group_free   (wr_group_free),
      .i_bg_rd_room      (bg_rd_room),
      .i_bg_wr_room      (bg_wr_room),
      .i_claim_valid     (claim_valid),
      .i_claim_path      (claim_path),
      .i_weight          (weights),
      .i_rd_done         (rd_done),
      .i_rd_done_tenant  (rd_done_tenant),
      .i_wr_done         (wr_done),
      .i_wr_done_tenant  (wr_done_tenant),
      .o_deficit         (deficit),
      .o_turn            (turn),
      .o_refill          (refill),
      .o_advance         (advance),
      .o_rd_charge       (rd_charge),
      .o_rd_charge_tenant(rd_charge_tenant),
      .o_rd_charge_beats (rd_charge_beats),
      .o_wr_charge       (wr_charge),
      .o_wr_charge_tenant(wr_charge_tenant),
      .o_wr_charge_beats (wr_charge_beats),
      .o_bg_first        (bg_first),
      .o_fg_hold         (fg_hold),
      .o_served_hold     (served_hold),
      .o_streak          (streak),
      .o_rd_served       (rd_served),
      .o_wr_served       (wr_served),
      .o_held_mismatch   (held_mismatch),
      .o_fg_cycle        (fg_cycle),
      .o_held_same       (held_same)
  );

  // Requests of a known class and at most BURST beats, none in reset
  integer s;
  always @* begin
    for (s = 0; s < RD_SRC; s = s + 1) begin
      assume(rd_class[s] != 2'd3 && rd_len[s] < BURST);
    end
    for (s = 0; s < WR_SRC; s = s + 1) begin
      assume(wr_class[s] != 2'd3 && wr_len[s] < BURST);
    end
    if (init) assume(rd_valid == 0 && wr_valid == 0);
    assume(claim_path < 5'd18);
  end

  // The paths after the shared ones belong to one tenant each and carry foreground only, as the
  // memory port requires
  always @* begin
    for (s = SHARED_PATHS; s < RD_SRC; s = s + 1) begin
      assume(rd_tenant[s] == (s - SHARED_PATHS) % 4 && !rd_bg[s]);
    end
    for (s = SHARED_PATHS; s < WR_SRC; s = s + 1) begin
      assume(wr_tenant[s] == s - SHARED_PATHS && !wr_bg[s]);
    end
  end

  // A request that is not granted stays, unchanged, as the memory port requires of its
  // requesters
  reg [10:0] rd_kept;
  reg [6:0] wr_kept;
  reg [10:0][10:0] rd_kept_req;
  reg [6:0][10:0] wr_kept_req;
  always @(posedge clk) begin
    rd_kept <= rd_valid & ~rd_ready;
    wr_kept <= wr_valid & ~wr_ready;
    for (s = 0; s < RD_SRC; s = s + 1) begin
      rd_kept_req[s] <= {rd_tenant[s], rd_class[s], rd_bg[s], rd_len[s], 2'd0};
    end
    for (s = 0; s < WR_SRC; s = s + 1) begin
      wr_kept_req[s] <= {wr_tenant[s], wr_class[s], wr_bg[s], wr_len[s], 2'd0};
    end
  end

  always @* begin
    if (!init) begin
      for (s = 0; s < RD_SRC; s = s + 1) begin
        if (rd_kept[s]) begin
          assume(rd_valid[s] && rd_kept_req[s] == {rd_tenant[s], rd_class[s], rd_bg[s], rd_len[s], 2'd0});
        end
      end
      for (s = 0; s < WR_SRC; s = s + 1) begin
        if (wr_kept[s]) begin
          assume(wr_valid[s] && wr_kept_req[s] == {wr_tenant[s], wr_class[s], wr_bg[s], wr_len[s], 2'd0});
        end
      end
    end
  end

  // A request is ready when a slot of its group or a shared slot is free, its queue has room
  // and a background request fits the limiter's room
  function automatic [2:0] group(input [1:0] tenant, input [1:0] mclass, input bg);
    if (mclass == 2'd0) group = bg ? 3'd4 : {1'b0, tenant};
    else if (mclass == 2'd1) group = 3'd5;
    else group = 3'd6;
  endfunction

  reg ready;
  reg [3:0] granted_to;
  always @* begin
    ready = 1'b0;
    granted_to = 4'd0;
    for (s = 0; s < RD_SRC; s = s + 1) begin
      if (rd_valid[s] && rd_tenant[s] == watched && ar_room &&
          (rd_group_free[group(rd_tenant[s], rd_class[s], rd_bg[s])] ||
           rd_group_free[SHARED_GROUP]) &&
          (!rd_bg[s] || ({10'd0, rd_len[s]} + 14'd1 <= bg_rd_room &&
                         (!claim_valid || claim_path == s)))) begin
        ready = 1'b1;
      end
      if (rd_valid[s] && rd_ready[s]) granted_to[rd_tenant[s]] = 1'b1;
    end
    for (s = 0; s < WR_SRC; s = s + 1) begin
      if (wr_valid[s] && wr_tenant[s] == watched && aw_room &&
          (wr_group_free[group(wr_tenant[s], wr_class[s], wr_bg[s])] ||
           wr_group_free[SHARED_GROUP]) &&
          (!wr_bg[s] || ({10'd0, wr_len[s]} + 14'd1 <= bg_wr_room &&
                         (!claim_valid || claim_path == s + RD_SRC)))) begin
        ready = 1'b1;
      end
      if (wr_valid[s] && wr_ready[s]) granted_to[wr_tenant[s]] = 1'b1;
    end
  end

  wire granted = granted_to[watched];

  // A background request of the watched tenant on the watched path that stays ready, and the
  // foreground grant cycles of the tenant meanwhile
  (* anyconst *) reg [4:0] watched_path;
  reg path_ready;
  reg [3:0] bg_granted_to;
  always @* begin
    path_ready = 1'b0;
    bg_granted_to = 4'd0;
    for (s = 0; s < RD_SRC; s = s + 1) begin
      if (watched_path == s && rd_valid[s] && rd_bg[s] && rd_tenant[s] == watched && ar_room &&
          (rd_group_free[group(rd_tenant[s], rd_class[s], rd_bg[s])] ||
           rd_group_free[SHARED_GROUP]) &&
          {10'd0, rd_len[s]} + 14'd1 <= bg_rd_room && (!claim_valid || claim_path == s)) begin
        path_ready = 1'b1;
      end
      if (rd_valid[s] && rd_ready[s] && rd_bg[s]) bg_granted_to[rd_tenant[s]] = 1'b1;
    end
    for (s = 0; s < WR_SRC; s = s + 1) begin
      if (watched_path == s + RD_SRC && wr_valid[s] && wr_bg[s] && wr_tenant[s] == watched && aw_room &&
          (wr_group_free[group(wr_tenant[s], wr_class[s], wr_bg[s])] ||
           wr_group_free[SHARED_GROUP]) &&
          {10'd0, wr_len[s]} + 14'd1 <= bg_wr_room && (!claim_valid || claim_path == s + RD_SRC)) begin
        path_ready = 1'b1;
      end
      if (wr_valid[s] && wr_ready[s] && wr_bg[s]) bg_granted_to[wr_tenant[s]] = 1'b1;
    end
  end

  wire bg_waiting = !init && path_ready && !bg_granted_to[watched];
  reg [19:0] bg_waited;
  reg [3:0] fg_cycles;
  always @(posedge clk) begin
    if (!bg_waiting) begin
      bg_waited <= 20'd0;
      fg_cycles <= 4'd0;
    end else begin
      bg_waited <= bg_waited + 20'd1;
      if (granted) fg_cycles <= fg_cycles + 4'd1;
    end
  end

  wire [1:0] watched_streak = streak[watched];
  wire watched_pending = fg_cycle[watched];
  wire waiting = !init && ready && !granted;

  // Cycles the watched tenant has been ready without a grant
  reg [15:0] waited;

  // Since the wait began: cycles in which each other tenant was granted, cycles without such a
  // grant, refills of each tenant and turn arrivals
  reg [3:0][15:0] taken;
  reg [15:0] idle;
  reg [3:0][7:0] refills;
  reg [7:0] arrivals;

  integer t;
  always @(posedge clk) begin
    if (!waiting) begin
      waited   <= 16'd0;
      taken    <= 64'd0;
      idle     <= 16'd0;
      refills  <= 32'd0;
      arrivals <= 8'd0;
    end else begin
      waited <= waited + 16'd1;
      for (t = 0; t < 4; t = t + 1) begin
        if (granted_to[t]) taken[t] <= taken[t] + 16'd1;
        if (refill && turn == t) refills[t] <= refills[t] + 8'd1;
      end
      if (granted_to == 4'd0) idle <= idle + 16'd1;
      if (advance) arrivals <= arrivals + 8'd1;
    end
  end

  // Place of the turn in the round that ends with the watched tenant's refill: 0 after that
  // refill, 1 to 3 at the tenants after it, 4 at the watched tenant before its refill
  wire [1:0] turn_place = turn - watched - 2'd1;
  wire [2:0] progress = (turn == watched) ? (refill ? 3'd4 : 3'd0) : {1'b0, turn_place} + 3'd1;

  wire [7:0] watched_refills = refills[watched];
  wire [9:0] refill_sum = refills[0] + refills[1] + refills[2] + refills[3];
  wire [17:0] taken_sum = taken[0] + taken[1] + taken[2] + taken[3];

`ifndef COVER
  // Grant bound, and the background bound (K + 1) N + 1 at K = 4
  always @* begin
    if (!init) assert(waited < bound);
    if (!init) assert({4'd0, bg_waited} < 24'd5 * bound + 24'd1);
  end

`ifndef BOUND_ONLY
  // Lemmas of the derivation
  always @* begin
    if (!init) begin
      assert(rd_charge_beats >= 9'd1 && rd_charge_beats <= BURST);
      assert(wr_charge_beats >= 9'd1 && wr_charge_beats <= BURST);
      assert(waited != 0 || (taken == 0 && idle == 0 && refills == 0 && arrivals == 0));
      assert({2'd0, waited} <= taken_sum + idle);
      assert(idle <= arrivals + refill_sum);
      assert(refill_sum + refill <= arrivals + 1);
      assert(arrivals <= 4 * watched_refills + progress);
      assert(watched_refills <= watched_turns);
      assert(watched_refills != watched_turns || progress == 0);
    end
  end

  // Lemmas of the background turn: a held copy is ready only with its request, the streak
  // stays below K, no foreground grant while the turn holds it back, and no served path
  // granted while an unserved path of its tenant is ready
  always @* begin
    if (!init) begin
      assert(!held_mismatch);
      for (s = 0; s < RD_SRC; s = s + 1) begin
        if (rd_valid[s] && rd_ready[s]) begin
          assert(rd_bg[s] || !fg_hold[rd_tenant[s]]);
          assert(!rd_bg[s] || !rd_served[s] || !served_hold[rd_tenant[s]]);
        end
      end
      for (s = 0; s < WR_SRC; s = s + 1) begin
        if (wr_valid[s] && wr_ready[s]) begin
          assert(wr_bg[s] || !fg_hold[wr_tenant[s]]);
          assert(!wr_bg[s] || !wr_served[s] || !served_hold[wr_tenant[s]]);
        end
      end
      for (s = 0; s < 4; s = s + 1) begin
        assert(streak[s] <= 2'd3);
      end
    end
  end

  // Lemmas of the background bound: at most K foreground grant cycles while the watched request
  // stays ready, counted by the streak and the charge register until it saturates, each
  // followed by a wait below N, and the request held from its second cycle on
  always @* begin
    if (!init) begin
      assume(watched_path < 5'd18);
      assert(fg_cycles <= 4'd4);
      assert(watched_streak == 2'd3 || fg_cycles <= {2'd0, watched_streak} + watched_pending);
      assert({4'd0, bg_waited} <= fg_cycles * bound + waited);
      assert(bg_waited != 0 || fg_cycles == 0);
      assert(bg_waited == 0 || held_same[watched_path]);
    end
  end
`endif
`else
  // A wait through two refills that ends in a grant, a wait with both channels granted to
  // other tenants, and a wait in which the turn leaves a blocked tenant that still has credit
  wire [12:0] turn_deficit = deficit[turn];
  always @* begin
    if (!init) begin
      cover(granted && waited >= 16'd12 && watched_refills >= 8'd2);
      cover(waiting && rd_ready != 0 && wr_ready != 0);
      cover(waiting && granted_to == 0 && advance && turn != watched && !turn_deficit[12] &&
            turn_deficit != 0);
    end
  end
`endif

  genvar x;
  generate
    for (x = 0; x < 4; x = x + 1) begin : g_tenant
      wire signed [23:0] credit = {{11{deficit[x][12]}}, deficit[x]};
      wire signed [23:0] in_flight =
          ((rd_charge && rd_charge_tenant == x) ? {15'd0, rd_charge_beats} : 24'sd0) +
          ((wr_charge && wr_charge_tenant == x) ? {15'd0, wr_charge_beats} : 24'sd0);
      wire signed [23:0] effective = credit - in_flight;
      wire [19:0] refilled = {12'd0, refills[x]} * quantum[x];
      wire signed [23:0] gained = {4'd0, refilled} + quantum[x];
      wire signed [23:0] climbed = {4'd0, refilled} - FLOOR;
      wire [1:0] place = x - watched - 1;
      wire passed = (progress > {1'b0, place} + 3'd1) || (turn == x && !refill);

`ifdef COVER
      // The watched tenant at the deepest debt
      always @* begin
        if (!init && watched == x) cover(waiting && effective == -FLOOR);
      end
`elsif BOUND_ONLY
`else
      always @* begin
        if (!init) begin
          assert(credit <= $signed({13'd0, quantum[x]}));
          assert(effective >= -FLOOR);
          if (watched == x) begin
            // Never charged while it waits, and one quantum up at each refill
            assert(taken[x] == 0);
            assert(effective >= 1 || effective >= climbed);
          end else begin
            // Each grant costs a beat out of what the tenant held and was refilled with
            assert($signed({8'd0, taken[x]}) + effective <= gained);
            assert(refills[x] <= watched_refills + passed);
          end
        end
      end
`endif
    end
  endgenerate

endmodule
