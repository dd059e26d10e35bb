// =============================================================================
// etn_gate_reset_tb.sv : gate-level reset from X, control outputs known
// =============================================================================

`timescale 1ns / 1ps

module etn_gate_reset_tb;
  import etn_pkg::*;

  localparam real PeriodNs = 2.5;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 64;
  localparam int ReadTimeout = 32;
  localparam logic [CSR_ADDR_W-1:0] ReadAddr = '0;

  // Top-level pins
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  orbit;
  logic                  s_axis_tvalid;
  logic [    WORD_W-1:0] s_axis_tdata;
  logic                  s_axis_tuser;
  logic                  s_axis_tlast;
  logic                  trig_valid;
  logic [    WORD_W-1:0] trig_word;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr;
  logic [           2:0] s_axil_awprot;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [          31:0] s_axil_wdata;
  logic [           3:0] s_axil_wstrb;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [CSR_ADDR_W-1:0] s_axil_araddr;
  logic [           2:0] s_axil_arprot;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic                  irq;

  etn_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit         (orbit),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .trig_valid    (trig_valid),
      .trig_word     (trig_word),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  always #(PeriodNs / 2.0) clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================
  int cycle = 0;
  int failures = 0;
  int checks = 0;

  function automatic void expect_low(string name, logic value);
    checks++;
    if (value !== 1'b0) begin
      failures++;
      if (failures <= 20)
        $display("FAIL cycle %0d: %s is %b in reset, expected 0", cycle, name, value);
    end
  endfunction

  function automatic void expect_known(string name, logic [31:0] value);
    checks++;
    if ($isunknown(value)) begin
      failures++;
      if (failures <= 20) $display("FAIL cycle %0d: %s is %b after reset", cycle, name, value);
    end
  endfunction

  // Low in every cycle in which rst_n is sampled low
  function automatic void check_in_reset();
    expect_low("s_axil_awready", s_axil_awready);
    expect_low("s_axil_wready", s_axil_wready);
    expect_low("s_axil_arready", s_axil_arready);
    expect_low("s_axil_bvalid", s_axil_bvalid);
    expect_low("s_axil_rvalid", s_axil_rvalid);
    expect_low("m_axi_awvalid", m_axi_awvalid);
    expect_low("m_axi_wvalid", m_axi_wvalid);
    expect_low("m_axi_arvalid", m_axi_arvalid);
    expect_low("trig_valid", trig_valid);
    expect_low("irq", irq);
  endfunction

  // Every control output and the AXI4-Lite outputs
  function automatic void check_known();
    expect_known("s_axil_awready", 32'(s_axil_awready));
    expect_known("s_axil_wready", 32'(s_axil_wready));
    expect_known("s_axil_arready", 32'(s_axil_arready));
    expect_known("s_axil_bvalid", 32'(s_axil_bvalid));
    expect_known("s_axil_bresp", 32'(s_axil_bresp));
    expect_known("s_axil_rvalid", 32'(s_axil_rvalid));
    expect_known("s_axil_rresp", 32'(s_axil_rresp));
    expect_known("s_axil_rdata", s_axil_rdata);
    expect_known("m_axi_awvalid", 32'(m_axi_awvalid));
    expect_known("m_axi_wvalid", 32'(m_axi_wvalid));
    expect_known("m_axi_bready", 32'(m_axi_bready));
    expect_known("m_axi_arvalid", 32'(m_axi_arvalid));
    expect_known("m_axi_rready", 32'(m_axi_rready));
    expect_known("trig_valid", 32'(trig_valid));
    expect_known("irq", 32'(irq));
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Inputs change and outputs are checked on the falling edge. Every data
  // input stays X, so only the valids, readies and rst_n carry values.
  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    cycle++;
  endtask

  initial begin
    rst_n          = 1'b0;
    orbit          = 1'b0;
    s_axis_tvalid  = 1'b0;
    s_axis_tdata   = 'x;
    s_axis_tuser   = 1'bx;
    s_axis_tlast   = 1'bx;
    m_axi_awready  = 1'b0;
    m_axi_wready   = 1'b0;
    m_axi_bid      = 'x;
    m_axi_bresp    = 'x;
    m_axi_bvalid   = 1'b0;
    m_axi_arready  = 1'b0;
    m_axi_rid      = 'x;
    m_axi_rdata    = 'x;
    m_axi_rresp    = 'x;
    m_axi_rlast    = 1'bx;
    m_axi_rvalid   = 1'b0;
    s_axil_awaddr  = 'x;
    s_axil_awprot  = 'x;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = 'x;
    s_axil_wstrb   = 'x;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = 'x;
    s_axil_arprot  = 'x;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;

    // Reset from X
    @(negedge clk);
    repeat (ResetCycles) begin
      check_in_reset();
      next_cycle();
    end
    rst_n = 1'b1;

    // Idle after reset
    repeat (IdleCycles) begin
      check_known();
      next_cycle();
    end

    // One register read, the first access after reset
    s_axil_araddr  = ReadAddr;
    s_axil_arprot  = 3'b000;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    for (
        int wait_cycles = 0; wait_cycles < ReadTimeout && !(s_axil_arready === 1'b1); wait_cycles++
    ) begin
      check_known();
      next_cycle();
    end
    check_known();
    next_cycle();
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    s_axil_arprot  = 'x;
    for (
        int wait_cycles = 0; wait_cycles < ReadTimeout && !(s_axil_rvalid === 1'b1); wait_cycles++
    ) begin
      check_known();
      next_cycle();
    end
    if (s_axil_rvalid !== 1'b1) begin
      failures++;
      $display("FAIL cycle %0d: no read response within %0d cycles", cycle, ReadTimeout);
    end
    check_known();
    next_cycle();
    s_axil_rready = 1'b0;
    repeat (8) begin
      check_known();
      next_cycle();
    end

    if (failures == 0) $display("etn_gate_reset_tb: PASS, %0d checks in %0d cycles", checks, cycle);
    else $display("etn_gate_reset_tb: FAIL, %0d of %0d checks failed", failures, checks);
    $finish;
  end

  // Watchdog
  initial begin
    #(PeriodNs * 1000.0);
    $display("etn_gate_reset_tb: FAIL, watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule : etn_gate_reset_tb
