// Deficit round robin over tenants, shared by the read and write channels. The turn
// tenant is refilled with its quantum when the turn arrives and keeps the turn while
// its deficit is above zero and it has a request pending or a burst in flight. Every deficit
// is held to its tenant's current quantum. A channel that no tenant with deficit left can use
// goes to a tenant that borrows against its next turns, down to DEBT_MAX, and the borrowers
// of each channel take turns from that channel's own pointer. Charges are applied
// one cycle after the grant, so a tenant can overdraw by a few bursts, and every debt
// is carried into the tenant's next turn. The same registered grants count each tenant's
// foreground grant cycles while it has background waiting, give its background one grant
// cycle in BG_EVERY, and keep the set of its background paths served in the current round.
module imc_memport_drr
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
  parameter int QUANTUM_UNIT_LOG2 = QUANTUM_SHIFT,
  parameter int DEBT_LIMIT = DEBT_MAX
) (
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight,
  input  logic [NUM_TENANTS-1:0]               i_pending,
  input  logic [NUM_TENANTS-1:0]               i_issuable,

  input  logic                i_rd_charge,
  input  logic [TENANT_W-1:0] i_rd_tenant,
  input  logic [BEATS_W-1:0]  i_rd_beats,
  input  logic                i_wr_charge,
  input  logic [TENANT_W-1:0] i_wr_tenant,
  input  logic [BEATS_W-1:0]  i_wr_beats,

  input  logic                i_rd_done,
  input  logic [TENANT_W-1:0] i_rd_done_tenant,
  input  logic                i_wr_done,
  input  logic [TENANT_W-1:0] i_wr_done_tenant,

  input  logic [MEM_RD_SRC_W-1:0] i_rd_src,
  input  logic                    i_rd_bg,
  input  logic [MEM_WR_SRC_W-1:0] i_wr_src,
  input  logic                    i_wr_bg,
  input  logic [NUM_TENANTS-1:0]  i_bg_valid,
  input  logic [NUM_TENANTS-1:0]  i_unserved_valid,

  output logic [NUM_TENANTS-1:0] o_allow,
  output logic [NUM_TENANTS-1:0] o_borrow,
  output logic [TENANT_W-1:0]    o_turn,
  output logic [TENANT_W-1:0]    o_rd_borrow_turn,
  output logic [TENANT_W-1:0]    o_wr_borrow_turn,

  output logic [NUM_TENANTS-1:0]                     o_bg_first,
  output logic [NUM_TENANTS-1:0][NUM_MEM_RD_SRC-1:0] o_rd_served,
  output logic [NUM_TENANTS-1:0][NUM_MEM_WR_SRC-1:0] o_wr_served
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  deficit_t [NUM_TENANTS-1:0] deficit_r;
  deficit_t [NUM_TENANTS-1:0] deficit_nxt;
  logic [TENANT_W-1:0] turn_r;
  logic [TENANT_W-1:0] turn_nxt;
  logic refill_r;
  logic rd_charge_r;
  logic [TENANT_W-1:0] rd_tenant_r;
  logic [BEATS_W-1:0] rd_beats_r;
  logic wr_charge_r;
  logic [TENANT_W-1:0] wr_tenant_r;
  logic [BEATS_W-1:0] wr_beats_r;
  logic [NUM_TENANTS-1:0] positive;
  logic [NUM_TENANTS-1:0] can_borrow;
  logic starved;
  logic advance;
  logic [MEM_RD_SRC_W-1:0] rd_src_r;
  logic rd_bg_r;
  logic [MEM_WR_SRC_W-1:0] wr_src_r;
  logic wr_bg_r;
  logic [NUM_TENANTS-1:0] bg_valid_r;
  logic [NUM_TENANTS-1:0][STREAK_W-1:0] streak_r;
  logic [NUM_TENANTS-1:0][STREAK_W-1:0] streak_nxt;
  logic [NUM_TENANTS-1:0][NUM_MEM_RD_SRC-1:0] rd_served_r;
  logic [NUM_TENANTS-1:0][NUM_MEM_WR_SRC-1:0] wr_served_r;
  logic [NUM_TENANTS-1:0] fg_cycle;
  logic [NUM_TENANTS-1:0] bg_cycle;
  logic [NUM_TENANTS-1:0][FLIGHT_W-1:0] flight_r;
  logic [NUM_TENANTS-1:0] busy;
  logic [TENANT_W-1:0] rd_borrow_turn_r;
  logic [TENANT_W-1:0] wr_borrow_turn_r;
  deficit_t [NUM_TENANTS-1:0] quantum_beats;

  // Charge register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_charge_r <= 1'b0;
      wr_charge_r <= 1'b0;
      bg_valid_r <= '0;
    end else begin
      rd_charge_r <= i_rd_charge;
      wr_charge_r <= i_wr_charge;
      bg_valid_r <= i_bg_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_tenant_r <= i_rd_tenant;
    rd_beats_r  <= i_rd_beats;
    wr_tenant_r <= i_wr_tenant;
    wr_beats_r  <= i_wr_beats;
    rd_src_r    <= i_rd_src;
    rd_bg_r     <= i_rd_bg;
    wr_src_r    <= i_wr_src;
    wr_bg_r     <= i_wr_bg;
  end

  // Bursts in flight per tenant
  // A read counts from its registered grant to its last R beat and a write to its B.
  // A tenant whose paths are empty while its bursts are in flight is still backlogged: its next
  // request is on the way from the units, which can only refill a path as buffers come back.
  // The ingress frees a write's buffer lines only when the write completes, after its B.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        flight_r[tenant] <= flight_r[tenant] +
            FLIGHT_W'(rd_charge_r && rd_tenant_r == TENANT_W'(tenant)) +
            FLIGHT_W'(wr_charge_r && wr_tenant_r == TENANT_W'(tenant)) -
            FLIGHT_W'(i_rd_done && i_rd_done_tenant == TENANT_W'(tenant)) -
            FLIGHT_W'(i_wr_done && i_wr_done_tenant == TENANT_W'(tenant));
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      busy[tenant] = i_pending[tenant] || flight_r[tenant] != '0;
    end
  end

  // Deficit update
  // The cap applies in every cycle, not only at the refill, so a weight written lower also
  // lowers a credit kept from an earlier turn. It acts on the registered deficit and charges,
  // off the grant path.
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      deficit_t value;
      quantum_beats[tenant] = deficit_t'(
          {1'b0, (i_weight[tenant] == '0) ? WEIGHT_W'(1) : i_weight[tenant]}) <<< QUANTUM_UNIT_LOG2;
      value = deficit_r[tenant];
      if (rd_charge_r && rd_tenant_r == TENANT_W'(tenant)) begin
        value = value - deficit_t'({1'b0, rd_beats_r});
      end
      if (wr_charge_r && wr_tenant_r == TENANT_W'(tenant)) begin
        value = value - deficit_t'({1'b0, wr_beats_r});
      end
      if (refill_r && turn_r == TENANT_W'(tenant)) begin
        value = value + quantum_beats[tenant];
      end
      deficit_nxt[tenant] = (value > quantum_beats[tenant]) ? quantum_beats[tenant] : value;
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      positive[tenant] = deficit_r[tenant] > 0;
      can_borrow[tenant] = deficit_r[tenant] > -deficit_t'(DEBT_LIMIT);
    end
  end

  // Turn
  // The turn also moves on when its tenant has nothing ready (blocked, or waiting for its
  // bursts in flight) while a tenant that has run out of credit could issue, so the turn
  // tenant never stalls the others for long.
  assign starved = !i_issuable[turn_r] && ((i_issuable & ~can_borrow) != '0);
  assign advance = !refill_r && (!busy[turn_r] || !positive[turn_r] || starved);

  always_comb begin
    turn_nxt = turn_r + 1'b1;
    for (int step = NUM_TENANTS; step >= 1; step--) begin
      logic [TENANT_W-1:0] tenant;
      tenant = turn_r + TENANT_W'(step);
      if (busy[tenant]) begin
        turn_nxt = tenant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
      turn_r <= '0;
      refill_r <= 1'b1;
    end else begin
      deficit_r <= deficit_nxt;
      refill_r <= advance;
      if (advance) begin
        turn_r <= turn_nxt;
      end
    end
  end

  // Borrowers' order
  // Each channel has its own borrow pointer, which moves past the tenant that channel granted
  // without credit. Ordered from the turn, the tenant after the turn tenant would take nearly
  // every borrowed grant. With one pointer for both channels, a tenant that borrows on one
  // channel in every cycle would keep resetting the other channel's order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_borrow_turn_r <= '0;
      wr_borrow_turn_r <= '0;
    end else begin
      if (rd_charge_r && !positive[rd_tenant_r]) begin
        rd_borrow_turn_r <= rd_tenant_r + 1'b1;
      end
      if (wr_charge_r && !positive[wr_tenant_r]) begin
        wr_borrow_turn_r <= wr_tenant_r + 1'b1;
      end
    end
  end

  // Grant cycles of each tenant, from the charge register
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      logic rd_mine;
      logic wr_mine;
      rd_mine = rd_charge_r && rd_tenant_r == TENANT_W'(tenant);
      wr_mine = wr_charge_r && wr_tenant_r == TENANT_W'(tenant);
      bg_cycle[tenant] = (rd_mine && rd_bg_r) || (wr_mine && wr_bg_r);
      fg_cycle[tenant] = (rd_mine || wr_mine) && !bg_cycle[tenant];
    end
  end

  // Background turn
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      streak_nxt[tenant] = streak_r[tenant];
      if (bg_cycle[tenant] || !bg_valid_r[tenant]) begin
        streak_nxt[tenant] = '0;
      end else if (fg_cycle[tenant] && streak_r[tenant] != STREAK_W'(BG_EVERY - 1)) begin
        streak_nxt[tenant] = streak_r[tenant] + 1'b1;
      end
      o_bg_first[tenant] = streak_r[tenant] == STREAK_W'(BG_EVERY - 1) && !bg_cycle[tenant];
    end
  end

  // Served background paths
  // A grant counts as served from the next cycle on, through the charge register, until the
  // set holds it. The set is cleared once no unserved path of the tenant has a request.
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      o_rd_served[tenant] = rd_served_r[tenant];
      o_wr_served[tenant] = wr_served_r[tenant];
      if (rd_charge_r && rd_bg_r && rd_tenant_r == TENANT_W'(tenant)) begin
        o_rd_served[tenant][rd_src_r] = 1'b1;
      end
      if (wr_charge_r && wr_bg_r && wr_tenant_r == TENANT_W'(tenant)) begin
        o_wr_served[tenant][wr_src_r] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streak_r <= '0;
      rd_served_r <= '0;
      wr_served_r <= '0;
    end else begin
      streak_r <= streak_nxt;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        rd_served_r[tenant] <= i_unserved_valid[tenant] ? o_rd_served[tenant] : '0;
        wr_served_r[tenant] <= i_unserved_valid[tenant] ? o_wr_served[tenant] : '0;
      end
    end
  end

  assign o_allow = positive;
  assign o_borrow = can_borrow;
  assign o_turn  = turn_r;
  assign o_rd_borrow_turn = rd_borrow_turn_r;
  assign o_wr_borrow_turn = wr_borrow_turn_r;

  // Assertions
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_assert
    a_deficit_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deficit_r[tenant] > -deficit_t'(2048) && deficit_r[tenant] < deficit_t'(1024));
    a_deficit_within_quantum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deficit_r[tenant] <= $past(quantum_beats[tenant]));
    a_flight_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r[tenant] >= FLIGHT_W'(i_rd_done && i_rd_done_tenant == TENANT_W'(tenant)) +
          FLIGHT_W'(i_wr_done && i_wr_done_tenant == TENANT_W'(tenant)));
    a_flight_within_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r[tenant] <= FLIGHT_W'(NUM_RD_SLOTS + NUM_WR_SLOTS));
  end

endmodule
