// =============================================================================
// etn_regs_sva.sv : register port handshake and interrupt checks
// =============================================================================

module etn_regs_sva
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [          31:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,

    // interrupt sources and state
    input logic             load_done,
    input logic             load_err,
    input logic             err_short,
    input logic             err_long,
    input logic             err_late,
    input logic             err_missing,
    input logic             err_extra,
    input logic             err_stray,
    input logic             err_orbit,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq
);

  localparam int IrqSources = IRQ_ORBIT_ERR + 1;

  logic                  aw_hs;
  logic                  w_hs;
  logic                  b_hs;
  logic                  ar_hs;
  logic                  r_hs;
  logic                  aw_open;
  logic                  w_open;
  logic                  ar_open;
  logic [CSR_ADDR_W-1:0] aw_addr;
  logic [          31:0] w_data;
  logic [           3:0] w_strb;
  logic                  commit;
  /* verilator lint_off UNUSEDSIGNAL */
  // the byte offset within the word is ignored
  logic [CSR_ADDR_W-1:0] commit_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          31:0] commit_data;
  logic [           3:0] commit_strb;
  logic [IrqSources-1:0] irq_event;
  logic [IrqSources-1:0] irq_w1c;

  assign aw_hs = s_axil_awvalid && s_axil_awready;
  assign w_hs  = s_axil_wvalid && s_axil_wready;
  assign b_hs  = s_axil_bvalid && s_axil_bready;
  assign ar_hs = s_axil_arvalid && s_axil_arready;
  assign r_hs  = s_axil_rvalid && s_axil_rready;

  // ---------------------------------------------------------------------------
  // Transfer tracking
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_hs) aw_open <= 1'b1;
      else if (b_hs) aw_open <= 1'b0;
      if (w_hs) w_open <= 1'b1;
      else if (b_hs) w_open <= 1'b0;
      if (ar_hs) ar_open <= 1'b1;
      else if (r_hs) ar_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) aw_addr <= s_axil_awaddr;
    if (w_hs) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Write acceptance cycle, as seen at the port
  assign commit      = (aw_hs && (w_hs || w_open)) || (w_hs && aw_open);
  assign commit_addr = aw_hs ? s_axil_awaddr : aw_addr;
  assign commit_data = w_hs ? s_axil_wdata : w_data;
  assign commit_strb = w_hs ? s_axil_wstrb : w_strb;

  always_comb begin
    irq_w1c = '0;
    if (commit && commit_addr[CSR_ADDR_W-1:2] == R_IRQ_STATUS[CSR_ADDR_W-1:2]) begin
      for (int b = 0; b < IrqSources; b++) irq_w1c[b] = commit_data[b] && commit_strb[b/8];
    end
  end

  assign irq_event[IRQ_LOAD_DONE] = load_done;
  assign irq_event[IRQ_LOAD_ERR] = load_err;
  assign irq_event[IRQ_INPUT_ERR] = err_short || err_long || err_late || err_missing ||
      err_extra || err_stray;
  assign irq_event[IRQ_ORBIT_ERR] = err_orbit;

  // ---------------------------------------------------------------------------
  // Manager rules
  // ---------------------------------------------------------------------------
  m_aw_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  m_w_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  m_ar_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Subordinate handshake
  // ---------------------------------------------------------------------------
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !aw_open);

  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> !w_open);

  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !ar_open);

  a_b_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  a_r_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  a_b_next :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> s_axil_bvalid);

  a_r_next :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |=> s_axil_rvalid);

  a_b_blocks_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  a_r_blocks_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
               !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_ready_after_reset :
  assert property (@(posedge clk)
    !rst_n ##1 rst_n |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) rst_n |-> irq == |(irq_status & irq_enable));

  a_irq_no_source :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status[IRQ_W-1:IrqSources] == '0);

  for (genvar b = 0; b < IrqSources; b++) begin : g_irq
    a_set :
    assert property (@(posedge clk) disable iff (!rst_n) irq_event[b] |=> irq_status[b]);

    a_set_only_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      !irq_status[b] && !irq_event[b] |=> !irq_status[b]);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_w1c[b] && !irq_event[b] |=> !irq_status[b]);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_status[b] && !irq_w1c[b] |=> irq_status[b]);
  end

endmodule : etn_regs_sva

bind etn_regs etn_regs_sva u_etn_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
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
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .load_done     (csr.load_done),
    .load_err      (csr.load_err),
    .err_short     (csr.err_short),
    .err_long      (csr.err_long),
    .err_late      (csr.err_late),
    .err_missing   (csr.err_missing),
    .err_extra     (csr.err_extra),
    .err_stray     (csr.err_stray),
    .err_orbit     (csr.err_orbit),
    .irq_status    (irq_status),
    .irq_enable    (irq_enable),
    .irq           (irq)
);
