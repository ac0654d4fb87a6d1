// Proof harness of the memory port's grant bound: a tenant whose request stays ready is granted
// within N cycles, N from the interface specification (Tenant isolation)
module imc_formal_memport (
    input wire clk,

    input wire [3:0]      rd_valid,
    input wire [3:0][1:0] rd_tenant,
    input wire [3:0][1:0] rd_class,
    input wire [3:0]      rd_bg,
    input wire [3:0][3:0] rd_len,
    input wire [3:0]      wr_valid,
    input wire [3:0][1:0] wr_tenant,
    input wire [3:0][1:0] wr_class,
    input wire [3:0]      wr_bg,
    input wire [3:0][3:0] wr_len,

    input wire        ar_room,
    input wire        aw_room,
    input wire [6:0]  rd_group_free,
    input wire [6:0]  wr_group_free,
    input wire [13:0] bg_room
);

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
  localparam SHARED_GROUP = 6;
  localparam DEBT_FLOOR = DEBT - 1 + 4 * BURST;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // Weights of the run and the tenant watched
`ifdef MIXED_WEIGHTS
  wire [3:0][3:0] weight = {4'd15, 4'd15, 4'd15, 4'd1};
  wire [1:0] watched = 2'd0;
`else
  wire [3:0][3:0] weight = {4'd1, 4'd1, 4'd1, 4'd1};
  (* anyconst *) reg [1:0] watched;
`endif

  wire [3:0] rd_ready;
  wire [3:0] wr_ready;

  imc_formal_memport_shell dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_valid     (rd_valid),
      .i_rd_tenant    (rd_tenant),
      .i_rd_class     (rd_class),
      .i_rd_bg        (rd_bg),
      .i_rd_len       (rd_len),
      .o_rd_ready     (rd_ready),
      .i_wr_valid     (wr_valid),
      .i_wr_tenant    (wr_tenant),
      .i_wr_class     (wr_class),
      .i_wr_bg        (wr_bg),
      .i_wr_len       (wr_len),
      .o_wr_ready     (wr_ready),
      .i_ar_room      (ar_room),
      .i_aw_room      (aw_room),
      .i_rd_group_free(rd_group_free),
      .i_wr_group_free(wr_group_free),
      .i_bg_room      (bg_room),
      .i_weight       (weight)
  );

  // Quantum, turns out of the deepest debt, and the bound
  function automatic [10:0] quantum(input [3:0] w);
    quantum = ((w == 0) ? 11'd1 : {7'd0, w}) << UNIT_LOG2;
  endfunction

  wire [10:0] watched_quantum = quantum(weight[watched]);
  wire [5:0] turns = DEBT_FLOOR / watched_quantum + 1;
  reg [16:0] bound;
  integer v;
  always @* begin
    bound = 1 + 2 * (4 * turns + 1);
    for (v = 0; v < 4; v = v + 1) begin
      if (v != watched) bound = bound + (turns + 1) * quantum(weight[v]) + DEBT_FLOOR;
    end
  end

  // Requests are steady until granted, with a known class
  integer s;
  always @* begin
    for (s = 0; s < 4; s = s + 1) begin
      assume(rd_class[s] != 2'd3 && wr_class[s] != 2'd3);
      assume(rd_len[s] < BURST && wr_len[s] < BURST);
    end
    if (init) assume(rd_valid == 0 && wr_valid == 0);
  end

  always @(posedge clk) begin
    if (!init) begin
      for (s = 0; s < 4; s = s + 1) begin
        if ($past(rd_valid[s] && !rd_ready[s])) begin
          assume(rd_valid[s] && rd_tenant[s] == $past(rd_tenant[s]) &&
                 rd_class[s] == $past(rd_class[s]) && rd_bg[s] == $past(rd_bg[s]) &&
                 rd_len[s] == $past(rd_len[s]));
        end
        if ($past(wr_valid[s] && !wr_ready[s])) begin
          assume(wr_valid[s] && wr_tenant[s] == $past(wr_tenant[s]) &&
                 wr_class[s] == $past(wr_class[s]) && wr_bg[s] == $past(wr_bg[s]) &&
                 wr_len[s] == $past(wr_len[s]));
        end
      end
    end
  end

  // A request is ready when a slot of its group or a shared slot is free, its queue has room
  // and a background request fits the limiter
  function automatic [2:0] group(input [1:0] tenant, input [1:0] mclass, input bg);
    if (mclass == 2'd0) group = bg ? 3'd4 : {1'b0, tenant};
    else if (mclass == 2'd1) group = 3'd5;
    else group = 3'd6;
  endfunction

  reg ready;
  reg granted;
  always @* begin
    ready   = 1'b0;
    granted = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      if (rd_valid[s] && rd_tenant[s] == watched && ar_room &&
          (rd_group_free[group(rd_tenant[s], rd_class[s], rd_bg[s])] ||
           rd_group_free[SHARED_GROUP]) &&
          (!rd_bg[s] || (rd_len[s] + 14'd1 <= bg_room))) begin
        ready = 1'b1;
      end
      if (wr_valid[s] && wr_tenant[s] == watched && aw_room &&
          (wr_group_free[group(wr_tenant[s], wr_class[s], wr_bg[s])] ||
           wr_group_free[SHARED_GROUP]) &&
          (!wr_bg[s] || (wr_len[s] + 14'd1 <= bg_room))) begin
        ready = 1'b1;
      end
      if ((rd_valid[s] && rd_ready[s] && rd_tenant[s] == watched) ||
          (wr_valid[s] && wr_ready[s] && wr_tenant[s] == watched)) begin
        granted = 1'b1;
      end
    end
  end

  // Cycles the watched tenant has been ready without a grant
  reg [16:0] waited;
  always @(posedge clk) begin
    if (init || !ready || granted) waited <= 0;
    else waited <= waited + 1;
  end

  always @* begin
    if (!init) assert(waited < bound);
  end

endmodule
