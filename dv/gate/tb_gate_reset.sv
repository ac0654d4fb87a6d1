// Reset from unknown state: every control output must be known once reset is asserted long enough
module tb_gate_reset;
  import imc_pkg::*;

  logic clk;
  logic rst_n;
  int unsigned reset_cycles = 20;
  int unsigned check_cycles = 2000;

  logic [NUM_TENANTS-1:0] s_awready;
  logic [NUM_TENANTS-1:0] s_wready;
  logic [NUM_TENANTS-1:0] s_bvalid;
  logic [NUM_TENANTS-1:0] s_arready;
  logic [NUM_TENANTS-1:0] s_rvalid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic pready;
  logic pslverr;
  logic irq;

  // Every input but clock and reset is held at 0
  imc_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_awvalid('0),
      .o_s_awready(s_awready),
      .i_s_awid   ('0),
      .i_s_awaddr ('0),
      .i_s_awlen  ('0),
      .i_s_awsize ('0),
      .i_s_awburst('0),
      .i_s_awlock ('0),
      .i_s_wvalid ('0),
      .o_s_wready (s_wready),
      .i_s_wdata  ('0),
      .i_s_wstrb  ('0),
      .i_s_wlast  ('0),
      .o_s_bvalid (s_bvalid),
      .i_s_bready ('0),
      .o_s_bid    (),
      .o_s_bresp  (),
      .i_s_arvalid('0),
      .o_s_arready(s_arready),
      .i_s_arid   ('0),
      .i_s_araddr ('0),
      .i_s_arlen  ('0),
      .i_s_arsize ('0),
      .i_s_arburst('0),
      .i_s_arlock ('0),
      .o_s_rvalid (s_rvalid),
      .i_s_rready ('0),
      .o_s_rid    (),
      .o_s_rdata  (),
      .o_s_rresp  (),
      .o_s_rlast  (),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(1'b0),
      .o_m_awid   (),
      .o_m_awaddr (),
      .o_m_awlen  (),
      .o_m_awsize (),
      .o_m_awburst(),
      .o_m_awuser (),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (1'b0),
      .o_m_wdata  (),
      .o_m_wstrb  (),
      .o_m_wlast  (),
      .i_m_bvalid (1'b0),
      .o_m_bready (m_bready),
      .i_m_bid    ('0),
      .i_m_bresp  ('0),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(1'b0),
      .o_m_arid   (),
      .o_m_araddr (),
      .o_m_arlen  (),
      .o_m_arsize (),
      .o_m_arburst(),
      .o_m_aruser (),
      .i_m_rvalid (1'b0),
      .o_m_rready (m_rready),
      .i_m_rid    ('0),
      .i_m_rdata  ('0),
      .i_m_rresp  ('0),
      .i_m_rlast  (1'b0),
      .i_psel     (1'b0),
      .i_penable  (1'b0),
      .i_pwrite   (1'b0),
      .i_paddr    ('0),
      .i_pwdata   ('0),
      .o_prdata   (),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // Outputs that must be known, by name
  int errors = 0;
  bit reported[string];

  function automatic void check(string name, logic [NUM_TENANTS-1:0] value, int unsigned cycle,
                                int width = NUM_TENANTS);
    string bits;
    if ($isunknown(value) && !reported.exists(name)) begin
      reported[name] = 1'b1;
      errors++;
      bits = $sformatf("%b", value);
      $error("reset_x: %s is %s in cycle %0d after reset", name,
             bits.substr(NUM_TENANTS - width, NUM_TENANTS - 1), cycle);
    end
  endfunction

  task automatic check_all(int unsigned cycle);
    check("o_s_awready", s_awready, cycle);
    check("o_s_wready", s_wready, cycle);
    check("o_s_bvalid", s_bvalid, cycle);
    check("o_s_arready", s_arready, cycle);
    check("o_s_rvalid", s_rvalid, cycle);
    check("o_m_awvalid", NUM_TENANTS'(m_awvalid), cycle, 1);
    check("o_m_wvalid", NUM_TENANTS'(m_wvalid), cycle, 1);
    check("o_m_bready", NUM_TENANTS'(m_bready), cycle, 1);
    check("o_m_arvalid", NUM_TENANTS'(m_arvalid), cycle, 1);
    check("o_m_rready", NUM_TENANTS'(m_rready), cycle, 1);
    check("o_pready", NUM_TENANTS'(pready), cycle, 1);
    check("o_pslverr", NUM_TENANTS'(pslverr), cycle, 1);
    check("o_irq", NUM_TENANTS'(irq), cycle, 1);
  endtask

  // Reset, then sample at every falling edge
  // The check starts at the falling edge of the last reset cycle, so what the block drives in the
  // first cycle out of reset is already checked. With +reset_cycles=0 the reset is never asserted
  // and the check must fail, which shows that it sees an unknown output.
  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("check_cycles=%d", check_cycles));
    if (reset_cycles == 0) #0 rst_n = 1'b1;
    $display("reset_x: reset for %0d cycles, outputs checked for %0d cycles", reset_cycles,
             check_cycles);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    check_all(0);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= check_cycles; cycle++) begin
      @(negedge clk);
      check_all(cycle);
    end
    if (errors == 0) $display("RESULT: PASS reset_x");
    else $display("RESULT: FAIL reset_x (%0d outputs unknown)", errors);
    $finish;
  end

endmodule
