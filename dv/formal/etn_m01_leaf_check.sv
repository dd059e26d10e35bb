// =============================================================================
// etn_m01_leaf_check.sv : leaf port rules at the top level
// =============================================================================

module etn_m01_leaf_check
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic                  rst_n,
    input logic                  orbit,
    input logic                  s_axis_tvalid,
    input logic [    WORD_W-1:0] s_axis_tdata,
    input logic                  s_axis_tuser,
    input logic                  s_axis_tlast,
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic [           2:0] s_axil_awprot,
    input logic                  s_axil_awvalid,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_bready,
    input logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic [           2:0] s_axil_arprot,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_rready
);

  // ---------------------------------------------------------------------------
  // Top level, every input free
  // ---------------------------------------------------------------------------
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_top #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit         (orbit),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .trig_valid    (),
      .trig_word     (),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_wvalid  (),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (),
      .s_axil_bresp  (),
      .s_axil_bvalid (),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (),
      .s_axil_rready (s_axil_rready),
      .irq           ()
  );

  // ---------------------------------------------------------------------------
  // Leaf port rules
  // ---------------------------------------------------------------------------
  logic              leaf_valid;
  logic [SLOT_W-1:0] leaf_slot;

  assign leaf_valid = u_top.leaf.valid;
  assign leaf_slot  = u_top.leaf.slot;

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;
  logic last_rst_n;
  logic last_valid;

  always_ff @(posedge clk) begin
    first      <= 1'b0;
    last_rst_n <= rst_n;
    last_valid <= leaf_valid;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      // reset clears
      assert (last_rst_n || !leaf_valid);
      // held until reset
      assert (!(last_rst_n && last_valid) || leaf_valid);
      // idle slot
      assert (leaf_valid || leaf_slot == '0);
      // first slot
      assert (!leaf_valid || last_valid || leaf_slot == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // running is a formal initial value and marks a trace in which one crossing
  // followed another on the leaf port
  logic crossing_follows;
  logic running = 1'b0;

  assign crossing_follows = !first && last_rst_n && last_valid && leaf_valid && leaf_slot == '0;

  always_ff @(posedge clk) begin
    if (crossing_follows) running <= 1'b1;
  end

  always_comb begin
    cover (crossing_follows);
    cover (running && !last_rst_n && last_valid);
  end

endmodule : etn_m01_leaf_check
