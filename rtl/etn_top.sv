// =============================================================================
// etn_top.sv : Etna-BDT trigger classifier top level
// =============================================================================

module etn_top
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // orbit marker
    input logic orbit,

    // event stream
    input logic              s_axis_tvalid,
    input logic [WORD_W-1:0] s_axis_tdata,
    input logic              s_axis_tuser,
    input logic              s_axis_tlast,

    // trigger word
    output logic              trig_valid,
    output logic [WORD_W-1:0] trig_word,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // AXI4-Lite subordinate
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // interrupt
    output logic irq
);

  // ---------------------------------------------------------------------------
  // Unit links
  // ---------------------------------------------------------------------------
  etn_time_if timebase ();
  etn_feat_if feat ();
  etn_meta_if xing_meta ();
  etn_bin_if bin_wr ();
  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();
  etn_leaf_if #(.ENGINES(ENGINES)) leaf ();
  etn_score_if score ();
  etn_word_if decided ();
  etn_word_if released ();
  etn_load_if load ();
  etn_model_bank_if model_bank ();
  etn_csr_if csr ();
  etn_axi_rd_if loader_rd ();
  etn_axi_rd_if play_rd ();
  etn_axi_wr_if spy_wr ();
  etn_play_if play_line ();

  // ---------------------------------------------------------------------------
  // Event input and timebase
  // ---------------------------------------------------------------------------
  etn_event_in #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH)
  ) u_event_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr          (csr.event_in),
      .timebase     (timebase.src),
      .play         (play_line.dst),
      .feat         (feat.src),
      .meta         (xing_meta.src),
      .model_bank   (model_bank.timebase)
  );

  // ---------------------------------------------------------------------------
  // Binning and bin banks
  // ---------------------------------------------------------------------------
  etn_binning #(
      .FEATURES(FEATURES)
  ) u_binning (
      .clk(clk),
      .rst_n(rst_n),
      .feat(feat.dst),
      .load(load.cut),
      .bin_wr(bin_wr.src)
  );

  etn_bin_bank #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) u_bin_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .bin_wr  (bin_wr.dst),
      .bank    (bank.src)
  );

  // ---------------------------------------------------------------------------
  // Tree engines
  // ---------------------------------------------------------------------------
  logic [ENGINES*LEAF_W-1:0] engine_leaves;
  logic [       ENGINES-1:0] engine_fails;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    etn_engine #(
        .FEATURES (FEATURES),
        .DEPTH    (DEPTH),
        .ENGINE_ID(e)
    ) u_engine (
        .clk (clk),
        .bank(bank.dst),
        .load(load.dst),
        .leaf(engine_leaves[e*LEAF_W+:LEAF_W]),
        .fail(engine_fails[e])
    );
  end

  assign leaf.valid      = bank.leaf_valid;
  assign leaf.slot       = bank.leaf_slot;
  assign leaf.tag        = bank.leaf_tag;
  assign leaf.leaves     = engine_leaves;
  assign leaf.model_bank = bank.leaf_model_bank;
  assign leaf.fails      = engine_fails;

  // ---------------------------------------------------------------------------
  // Scores, decision and release
  // ---------------------------------------------------------------------------
  etn_score_reduce #(
      .ENGINES(ENGINES),
      .CLASSES(CLASSES)
  ) u_score_reduce (
      .clk  (clk),
      .rst_n(rst_n),
      .leaf (leaf.dst),
      .load (load.dst),
      .score(score.src)
  );

  etn_decision #(
      .ENGINES(ENGINES),
      .DEPTH  (DEPTH),
      .CLASSES(CLASSES)
  ) u_decision (
      .clk  (clk),
      .rst_n(rst_n),
      .score(score.dst),
      .meta (xing_meta.dst),
      .load (load.dst),
      .csr  (csr.decision),
      .word (decided.src)
  );

  etn_latency_seq #(
      .ENGINES(ENGINES),
      .DEPTH  (DEPTH)
  ) u_latency_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .word_in (decided.dst),
      .word_out(released.src),
      .csr     (csr.seq)
  );

  assign trig_valid = released.valid;
  assign trig_word  = released.word;

  // ---------------------------------------------------------------------------
  // Model loader and AXI4 port
  // ---------------------------------------------------------------------------
  etn_model_loader #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_model_loader (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr.loader),
      .axi(loader_rd.mgr),
      .load(load.src),
      .model_bank(model_bank.loader)
  );

  // ---------------------------------------------------------------------------
  // Spy and playback
  // ---------------------------------------------------------------------------
  etn_spy #(
      .FEATURES(FEATURES)
  ) u_spy (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .feat    (feat.dst),
      .meta    (xing_meta.dst),
      .word    (released.dst),
      .csr     (csr.spy),
      .axi     (spy_wr.mgr)
  );

  etn_playback #(
      .FEATURES(FEATURES)
  ) u_playback (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .csr     (csr.playback),
      .axi     (play_rd.mgr),
      .play    (play_line.src)
  );

  etn_axi_port u_axi_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .loader_rd    (loader_rd.sub),
      .play_rd      (play_rd.sub),
      .spy_wr       (spy_wr.sub),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  etn_regs #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .csr           (csr.regs),
      .model_bank    (model_bank.regs),
      .irq           (irq)
  );

endmodule : etn_top
