// The arbiter of imc_memport (both channels' request selection and the deficit round robin),
// wired as in imc_memport, with the slot, queue and limiter state as inputs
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
    input  logic [   NUM_MEM_SRC-1:0]               i_wr_valid,
    input  logic [   NUM_MEM_SRC-1:0][TENANT_W-1:0] i_wr_tenant,
    input  logic [   NUM_MEM_SRC-1:0][         1:0] i_wr_class,
    input  logic [   NUM_MEM_SRC-1:0]               i_wr_bg,
    input  logic [   NUM_MEM_SRC-1:0][         3:0] i_wr_len,
    output logic [   NUM_MEM_SRC-1:0]               o_wr_ready,

    input logic                  i_ar_room,
    input logic                  i_aw_room,
    input logic [NUM_GROUPS-1:0] i_rd_group_free,
    input logic [NUM_GROUPS-1:0] i_wr_group_free,
    input logic [ BG_USED_W-1:0] i_bg_rd_room,
    input logic [ BG_USED_W-1:0] i_bg_wr_room,

    input logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_weight,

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
    output logic [    BEATS_W-1:0]                o_wr_charge_beats
);

  mem_req_t [NUM_MEM_RD_SRC-1:0] rd_req;
  mem_req_t [NUM_MEM_SRC-1:0] wr_req;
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
    for (int src = 0; src < NUM_MEM_SRC; src++) begin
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
      .i_valid      (i_rd_valid),
      .i_req        (rd_req),
      .i_room       (i_ar_room),
      .i_group_free (i_rd_group_free),
      .i_group_slot ('0),
      .i_bg_room    (i_bg_rd_room),
      .i_allow      (allow),
      .i_borrow     (borrow),
      .i_turn       (turn),
      .o_grant      (o_rd_ready),
      .o_grant_valid(rd_grant_valid),
      .o_grant_src  (),
      .o_grant_slot (),
      .o_grant_req  (rd_grant_req),
      .o_pending    (rd_pending),
      .o_issuable   (rd_issuable)
  );

  imc_memport_issue #(
      .WRITE  (1'b1),
      .NUM_SRC(NUM_MEM_SRC)
  ) u_wr_issue (
      .i_valid      (i_wr_valid),
      .i_req        (wr_req),
      .i_room       (i_aw_room),
      .i_group_free (i_wr_group_free),
      .i_group_slot ('0),
      .i_bg_room    (i_bg_wr_room),
      .i_allow      (allow),
      .i_borrow     (borrow),
      .i_turn       (turn),
      .o_grant      (o_wr_ready),
      .o_grant_valid(wr_grant_valid),
      .o_grant_src  (),
      .o_grant_slot (),
      .o_grant_req  (wr_grant_req),
      .o_pending    (wr_pending),
      .o_issuable   (wr_issuable)
  );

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
      .o_allow    (allow),
      .o_borrow   (borrow),
      .o_turn     (turn)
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

endmodule
