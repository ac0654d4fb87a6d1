// The arbiter of imc_memport (both channels' request selection and the deficit round robin),
// wired as in imc_memport, with the slot, queue and limiter state and the claim as inputs
module imc_formal_memport_shell
  import imc_pkg::*;
  import imc_memport_pkg::*;
#(
    parameter int QUANTUM_UNIT_LOG2 = QUANTUM_SHIFT,
    parameter int DEBT_LIMIT = DEBT_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_MEM_RD_SRC-1:0]               i_rd_valid,
    input  logic [NUM_MEM_RD_SRC-1:0][TENANT_W-1:0] i_rd_tenant,
    input  logic [NUM_MEM_RD_SRC-1:0][         1:0] i_rd_class,
    input  logic [NUM_MEM_RD_SRC-1:0]               i_rd_bg,
    input  logic [NUM_MEM_RD_SRC-1:0][         3:0] i_rd_len,
    output logic [NUM_MEM_RD_SRC-1:0]               o_rd_ready,
    input  logic [   NUM_MEM_WR_SRC-1:0]               i_wr_valid,
    input  logic [   NUM_MEM_WR_SRC-1:0][TENANT_W-1:0] i_wr_tenant,
    input  logic [   NUM_MEM_WR_SRC-1:0][         1:0] i_wr_class,
    input  logic [   NUM_MEM_WR_SRC-1:0]               i_wr_bg,
    input  logic [   NUM_MEM_WR_SRC-1:0][         3:0] i_wr_len,
    output logic [   NUM_MEM_WR_SRC-1:0]               o_wr_ready,

    input logic                  i_ar_room,
    input logic                  i_aw_room,
    input logic [NUM_GROUPS-1:0] i_rd_group_free,
    input logic [NUM_GROUPS-1:0] i_wr_group_free,
    input logic [ BG_USED_W-1:0] i_bg_rd_room,
    input logic [ BG_USED_W-1:0] i_bg_wr_room,
    input logic                  i_claim_valid,
    input logic [    PATH_W-1:0] i_claim_path,

    input logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight,
    input logic                                 i_rd_done,
    input logic [TENANT_W-1:0]                  i_rd_done_tenant,
    input logic                                 i_wr_done,
    input logic [TENANT_W-1:0]                  i_wr_done_tenant,

    // Arbiter state for the proof's invariants
    output logic [NUM_TENANTS-1:0][DEFICIT_W-1:0] o_deficit,
    output logic [   TENANT_W-1:0]                o_turn,
    output logic                                  o_refill,
    output logic                                  o_advance,
    output logic                                  o_rd_charge,
    output logic [   TENANT_W-1:0]                o_rd_charge_tenant,
    output logic [    BEATS_W-1:0]                o_rd_charge_beats,
    output logic                                  o_wr_charge,
    output logic [   TENANT_W-1:0]                o_wr_charge_tenant,
    output logic [    BEATS_W-1:0]                o_wr_charge_beats,

    // Background turn
    output logic [   NUM_TENANTS-1:0]               o_bg_first,
    output logic [   NUM_TENANTS-1:0]               o_fg_hold,
    output logic [   NUM_TENANTS-1:0]               o_served_hold,
    output logic [   NUM_TENANTS-1:0][STREAK_W-1:0] o_streak,
    output logic [NUM_MEM_RD_SRC-1:0]               o_rd_served,
    output logic [   NUM_MEM_WR_SRC-1:0]               o_wr_served,
    output logic                                    o_held_mismatch,
    output logic [   NUM_TENANTS-1:0]               o_fg_cycle,
    output logic [     NUM_PATHS-1:0]               o_held_same
);

  mem_req_t [NUM_MEM_RD_SRC-1:0] rd_req;
  mem_req_t [NUM_MEM_WR_SRC-1:0] wr_req;
  logic rd_grant_valid;
  mem_req_t rd_grant_req;
  logic [NUM_TENANTS-1:0] rd_pending;
  logic [NUM_TENANTS-1:0] rd_issuable;
  logic wr_grant_valid;
  mem_req_t wr_grant_req;
  logic [NUM_TENANTS-1:0] wr_pending;
  logic [NUM_TENANTS-1:0] wr_issuable;
  logic [NUM_TENANTS-1:0] allow;
  logic [NUM_TENANTS-1:0] borrow;
  logic [TENANT_W-1:0] turn;
  logic [TENANT_W-1:0] rd_borrow_turn;
  logic [TENANT_W-1:0] wr_borrow_turn;
  logic [NUM_MEM_RD_SRC-1:0] rd_grant;
  logic [NUM_MEM_WR_SRC-1:0] wr_grant;
  logic [MEM_RD_SRC_W-1:0] rd_grant_src;
  logic [MEM_WR_SRC_W-1:0] wr_grant_src;
  logic [NUM_MEM_RD_SRC-1:0] rd_claim;
  logic [NUM_MEM_WR_SRC-1:0] wr_claim;
  logic [NUM_TENANTS-1:0] bg_first;
  logic [NUM_TENANTS-1:0][NUM_MEM_RD_SRC-1:0] rd_served;
  logic [NUM_TENANTS-1:0][NUM_MEM_WR_SRC-1:0] wr_served;
  logic [NUM_TENANTS-1:0] fg_hold;
  logic [NUM_TENANTS-1:0] served_hold;
  logic [NUM_TENANTS-1:0] rd_bg_valid;
  logic [NUM_TENANTS-1:0] wr_bg_valid;
  logic [NUM_TENANTS-1:0] rd_unserved_valid;
  logic [NUM_TENANTS-1:0] wr_unserved_valid;
  logic [NUM_TENANTS-1:0] rd_held_ready;
  logic [NUM_TENANTS-1:0] wr_held_ready;
  logic [NUM_TENANTS-1:0] rd_held_unserved;
  logic [NUM_TENANTS-1:0] wr_held_unserved;

  // Claimed path, decoded as the limiter does
  always_comb begin
    rd_claim = '0;
    wr_claim = '0;
    for (int path = 0; path < NUM_PATHS; path++) begin
      if (i_claim_path == PATH_W'(path)) begin
        if (path < NUM_MEM_RD_SRC) rd_claim[path] = 1'b1;
        else wr_claim[path-NUM_MEM_RD_SRC] = 1'b1;
      end
    end
  end

  // Request payloads
  always_comb begin
    for (int src = 0; src < NUM_MEM_RD_SRC; src++) begin
      rd_req[src] = '{
          addr: '0,
          len: MEM_LEN_W'(i_rd_len[src]),
          tenant: i_rd_tenant[src],
          mclass: mem_class_e'(i_rd_class[src]),
          bg: i_rd_bg[src],
          ctx: '0
      };
    end
    for (int src = 0; src < NUM_MEM_WR_SRC; src++) begin
      wr_req[src] = '{
          addr: '0,
          len: MEM_LEN_W'(i_wr_len[src]),
          tenant: i_wr_tenant[src],
          mclass: mem_class_e'(i_wr_class[src]),
          bg: i_wr_bg[src],
          ctx: '0
      };
    end
  end

  imc_memport_issue #(
      .WRITE  (1'b0),
      .NUM_SRC(NUM_MEM_RD_SRC)
  ) u_rd_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_rd_valid),
      .i_req           (rd_req),
      .i_room          (i_ar_room),
      .i_group_free    (i_rd_group_free),
      .i_group_slot    ('0),
      .i_bg_room       (i_bg_rd_room),
      .i_bg_room_all   ('1),
      .i_claim_valid   (i_claim_valid),
      .i_claim_mine    (rd_claim),
      .i_allow         (allow),
      .i_borrow        (borrow),
      .i_turn          (turn),
      .i_borrow_turn   (rd_borrow_turn),
      .i_bg_first      (bg_first),
      .i_served        (rd_served),
      .i_fg_hold       (fg_hold),
      .i_served_hold   (served_hold),
      .o_grant         (rd_grant),
      .o_grant_valid   (rd_grant_valid),
      .o_grant_src     (rd_grant_src),
      .o_grant_slot    (),
      .o_grant_req     (rd_grant_req),
      .o_pending       (rd_pending),
      .o_issuable      (rd_issuable),
      .o_bg_valid      (rd_bg_valid),
      .o_unserved_valid(rd_unserved_valid),
      .o_held_ready    (rd_held_ready),
      .o_held_unserved (rd_held_unserved),
      .o_path_bg       (),
      .o_path_wait     ()
  );

  assign o_rd_ready = rd_grant;

  imc_memport_issue #(
      .WRITE  (1'b1),
      .NUM_SRC(NUM_MEM_WR_SRC)
  ) u_wr_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_wr_valid),
      .i_req           (wr_req),
      .i_room          (i_aw_room),
      .i_group_free    (i_wr_group_free),
      .i_group_slot    ('0),
      .i_bg_room       (i_bg_wr_room),
      .i_bg_room_all   ('1),
      .i_claim_valid   (i_claim_valid),
      .i_claim_mine    (wr_claim),
      .i_allow         (allow),
      .i_borrow        (borrow),
      .i_turn          (turn),
      .i_borrow_turn   (wr_borrow_turn),
      .i_bg_first      (bg_first),
      .i_served        (wr_served),
      .i_fg_hold       (fg_hold),
      .i_served_hold   (served_hold),
      .o_grant         (wr_grant),
      .o_grant_valid   (wr_grant_valid),
      .o_grant_src     (wr_grant_src),
      .o_grant_slot    (),
      .o_grant_req     (wr_grant_req),
      .o_pending       (wr_pending),
      .o_issuable      (wr_issuable),
      .o_bg_valid      (wr_bg_valid),
      .o_unserved_valid(wr_unserved_valid),
      .o_held_ready    (wr_held_ready),
      .o_held_unserved (wr_held_unserved),
      .o_path_bg       (),
      .o_path_wait     ()
  );

  assign o_wr_ready = wr_grant;

  assign fg_hold = bg_first & (rd_held_ready | wr_held_ready);
  assign served_hold = rd_held_unserved | wr_held_unserved;

  imc_memport_drr #(
      .QUANTUM_UNIT_LOG2(QUANTUM_UNIT_LOG2),
      .DEBT_LIMIT       (DEBT_LIMIT)
  ) u_drr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_weight   (i_weight),
      .i_pending  (rd_pending | wr_pending),
      .i_issuable (rd_issuable | wr_issuable),
      .i_rd_charge(rd_grant_valid),
      .i_rd_tenant(rd_grant_req.tenant),
      .i_rd_beats (BEATS_W'(rd_grant_req.len) + 1'b1),
      .i_wr_charge(wr_grant_valid),
      .i_wr_tenant(wr_grant_req.tenant),
      .i_wr_beats (BEATS_W'(wr_grant_req.len) + 1'b1),
      .i_rd_done  (i_rd_done),
      .i_rd_done_tenant(i_rd_done_tenant),
      .i_wr_done  (i_wr_done),
      .i_wr_done_tenant(i_wr_done_tenant),
      .i_rd_src   (rd_grant_src),
      .i_rd_bg    (rd_grant_req.bg),
      .i_wr_src   (wr_grant_src),
      .i_wr_bg    (wr_grant_req.bg),
      .i_bg_valid (rd_bg_valid | wr_bg_valid),
      .i_unserved_valid(rd_unserved_valid | wr_unserved_valid),
      .o_allow    (allow),
      .o_borrow   (borrow),
      .o_turn     (turn),
      .o_rd_borrow_turn(rd_borrow_turn),
      .o_wr_borrow_turn(wr_borrow_turn),
      .o_bg_first (bg_first),
      .o_rd_served(rd_served),
      .o_wr_served(wr_served)
  );

  // Arbiter state
  assign o_deficit = u_drr.deficit_r;
  assign o_turn = u_drr.turn_r;
  assign o_refill = u_drr.refill_r;
  assign o_advance = u_drr.advance;
  assign o_rd_charge = u_drr.rd_charge_r;
  assign o_rd_charge_tenant = u_drr.rd_tenant_r;
  assign o_rd_charge_beats = u_drr.rd_beats_r;
  assign o_wr_charge = u_drr.wr_charge_r;
  assign o_wr_charge_tenant = u_drr.wr_tenant_r;
  assign o_wr_charge_beats = u_drr.wr_beats_r;
  assign o_bg_first = bg_first;
  assign o_fg_hold = fg_hold;
  assign o_served_hold = served_hold;
  assign o_streak = u_drr.streak_r;

  // Served bit of each path for the tenant of its request
  always_comb begin
    for (int src = 0; src < NUM_MEM_RD_SRC; src++) begin
      o_rd_served[src] = rd_served[i_rd_tenant[src]][src];
    end
    for (int src = 0; src < NUM_MEM_WR_SRC; src++) begin
      o_wr_served[src] = wr_served[i_wr_tenant[src]][src];
    end
  end

  // Paths whose held copy is the request at the input
  always_comb begin
    for (int src = 0; src < NUM_MEM_RD_SRC; src++) begin
      o_held_same[src] = u_rd_issue.held_r[src] && !u_rd_issue.granted_r[src] && i_rd_valid[src] &&
          i_rd_bg[src] && u_rd_issue.held_tenant_r[src] == i_rd_tenant[src] &&
          u_rd_issue.held_group_r[src] ==
          reserved_group(mem_class_e'(i_rd_class[src]), i_rd_bg[src], i_rd_tenant[src]) &&
          u_rd_issue.held_beats_r[src] == BEATS_W'(i_rd_len[src]) + 1'b1;
    end
    for (int src = 0; src < NUM_MEM_WR_SRC; src++) begin
      o_held_same[NUM_MEM_RD_SRC+src] = u_wr_issue.held_r[src] && !u_wr_issue.granted_r[src] &&
          i_wr_valid[src] && i_wr_bg[src] && u_wr_issue.held_tenant_r[src] == i_wr_tenant[src] &&
          u_wr_issue.held_group_r[src] ==
          reserved_group(mem_class_e'(i_wr_class[src]), i_wr_bg[src], i_wr_tenant[src]) &&
          u_wr_issue.held_beats_r[src] == BEATS_W'(i_wr_len[src]) + 1'b1;
    end
  end

  assign o_fg_cycle = u_drr.fg_cycle;

  // A held copy that checks ready while its request is not
  assign o_held_mismatch = (u_rd_issue.held_ok & ~u_rd_issue.ready_ok) != '0 ||
      (u_wr_issue.held_ok & ~u_wr_issue.ready_ok) != '0;

endmodule
