// =============================================================================
// etn_formal_axi_port.sv : AXI4 port with free sources and subordinate
// =============================================================================

module etn_formal_axi_port
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sources
    input logic                  loader_arvalid,
    input logic [AXI_ADDR_W-1:0] loader_araddr,
    input logic [ AXI_LEN_W-1:0] loader_arlen,
    input logic                  play_enabled,
    input logic                  play_arvalid,
    input logic [AXI_ADDR_W-1:0] play_araddr,
    input logic [ AXI_LEN_W-1:0] play_arlen,
    input logic                  spy_awvalid,
    input logic [AXI_ADDR_W-1:0] spy_awaddr,
    input logic [ AXI_LEN_W-1:0] spy_awlen,
    input logic                  spy_wvalid,
    input logic [AXI_DATA_W-1:0] spy_wdata,
    input logic                  spy_wlast,
    input logic                  spy_wline,

    // subordinate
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
    input logic                  m_axi_rvalid
);

  localparam int CountW = 8;
  localparam int SpyAhead = 3;
  localparam int SpyQueue = 4;
  localparam int SpyQueueW = $clog2(SpyQueue);

  // ===========================================================================
  // Port
  // ===========================================================================
  etn_axi_rd_if loader_rd ();
  etn_axi_rd_if play_rd ();
  etn_axi_wr_if spy_wr ();

  logic                m_axi_awvalid;
  logic                m_axi_wvalid;
  logic                m_axi_wlast;
  logic                m_axi_arvalid;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic                m_axi_rready;
  logic                m_axi_bready;

  assign loader_rd.enabled = 1'b0;
  assign loader_rd.arvalid = loader_arvalid;
  assign loader_rd.araddr  = loader_araddr;
  assign loader_rd.arlen   = loader_arlen;
  assign play_rd.enabled   = play_enabled;
  assign play_rd.arvalid   = play_arvalid;
  assign play_rd.araddr    = play_araddr;
  assign play_rd.arlen     = play_arlen;
  assign spy_wr.awvalid    = spy_awvalid;
  assign spy_wr.awaddr     = spy_awaddr;
  assign spy_wr.awlen      = spy_awlen;
  assign spy_wr.wvalid     = spy_wvalid;
  assign spy_wr.wdata      = spy_wdata;
  assign spy_wr.wlast      = spy_wlast;
  assign spy_wr.wline      = spy_wline;

  etn_axi_port u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .loader_rd    (loader_rd),
      .play_rd      (play_rd),
      .spy_wr       (spy_wr),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ===========================================================================
  // Last cycle
  // ===========================================================================
  // first is a formal initial value and marks the first cycle of every trace
  logic                            first = 1'b1;
  logic                            loader_wait_q;
  logic                            play_wait_q;
  logic                            aw_wait_q;
  logic                            w_wait_q;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] loader_ar_q;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] play_ar_q;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] aw_q;
  logic [          AXI_DATA_W+1:0] w_q;

  always_ff @(posedge clk) begin
    first         <= 1'b0;
    loader_wait_q <= rst_n && loader_arvalid && loader_rd.arshown && !loader_rd.arready;
    play_wait_q   <= rst_n && play_arvalid && play_rd.arshown && !play_rd.arready;
    aw_wait_q     <= rst_n && spy_awvalid && !spy_wr.awready;
    w_wait_q      <= rst_n && spy_wvalid && !spy_wr.wready;
    loader_ar_q   <= {loader_araddr, loader_arlen};
    play_ar_q     <= {play_araddr, play_arlen};
    aw_q          <= {spy_awaddr, spy_awlen};
    w_q           <= {spy_wdata, spy_wlast, spy_wline};
  end

  // ===========================================================================
  // Spy source, bursts in order and within budget
  // ===========================================================================
  logic                 spy_aw_done;
  logic                 spy_w_done;
  logic [   CountW-1:0] spy_ahead;
  logic [   CountW-1:0] spy_out;
  logic [AXI_LEN_W-1:0] spy_len     [SpyQueue];
  logic [SpyQueueW-1:0] spy_head;
  logic [AXI_LEN_W-1:0] spy_beat;

  assign spy_aw_done = spy_awvalid && spy_wr.awready;
  assign spy_w_done  = spy_wvalid && spy_wr.wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_ahead <= '0;
      spy_out   <= '0;
      spy_head  <= '0;
      spy_beat  <= '0;
    end else begin
      spy_ahead <= spy_ahead + CountW'(spy_aw_done) - CountW'(spy_w_done && spy_wlast);
      spy_out   <= spy_out + CountW'(spy_aw_done) - CountW'(spy_wr.bvalid);
      if (spy_aw_done) spy_len[spy_head+SpyQueueW'(spy_ahead)] <= spy_awlen;
      if (spy_w_done) begin
        spy_beat <= spy_wlast ? '0 : spy_beat + 1'b1;
        if (spy_wlast) spy_head <= spy_head + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Subordinate
  // ===========================================================================
  // The subordinate answers from the checker's own counts. It sends beats
  // only for IDs with reads outstanding and leaves RLAST free, so bursts may
  // end early, and it answers a write once its AW and its last W beat are in.
  logic r_source;
  int   reads_out  [2];
  int   writes_out;
  int   pair_ahead;

  assign r_source   = (m_axi_rid == ID_PLAY);
  assign reads_out  = u_port.u_etn_axi_port_sva.queue_fill;
  assign writes_out = u_port.u_etn_axi_port_sva.writes_out;
  assign pair_ahead = u_port.u_etn_axi_port_sva.u_pairing.pair_ahead;

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      // sources hold what the pins have shown
      assume (!loader_wait_q || (loader_arvalid && {loader_araddr, loader_arlen} == loader_ar_q));
      assume (!play_wait_q || (play_arvalid && {play_araddr, play_arlen} == play_ar_q));
      assume (!aw_wait_q || (spy_awvalid && {spy_awaddr, spy_awlen} == aw_q));
      assume (!w_wait_q || (spy_wvalid && {spy_wdata, spy_wlast, spy_wline} == w_q));
      assume (!loader_arvalid || loader_arlen < AXI_LEN_W'(AXI_MAX_BEATS));
      assume (!play_arvalid || play_arlen < AXI_LEN_W'(AXI_MAX_BEATS));
      assume (!spy_awvalid || spy_awlen < AXI_LEN_W'(AXI_MAX_BEATS));

      // spy W after its AW, WLAST on beat AWLEN + 1, bursts within budget
      assume (!spy_wvalid || spy_ahead != '0);
      assume (!spy_wvalid || spy_wlast == (spy_beat == spy_len[spy_head]));
      assume (!spy_awvalid || spy_ahead < CountW'(SpyAhead));
      assume (!spy_awvalid || spy_out < CountW'(SPY_MAX_BURSTS));

      // subordinate answers only what was asked, in order per ID
      assume (rst_n || (!m_axi_rvalid && !m_axi_bvalid));
      assume (!m_axi_rvalid || m_axi_rid == ID_LOADER || m_axi_rid == ID_PLAY);
      assume (!m_axi_rvalid || reads_out[r_source] > 0);
      assume (!m_axi_bvalid || (m_axi_bid == ID_SPY && writes_out > 0 && writes_out > pair_ahead));
    end
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // Relations between the port, the checker counts and the spy source. They
  // are proved with the properties and let k-induction close at small depth.
  // The AW queue of the port holds the newest AWs taken from the spy. The
  // oldest of them may belong to W bursts already finished, which the
  // checker then holds as W bursts ahead.
  localparam int AwQueue = 2;
  localparam int Pairs = 16;
  localparam int PairsW = $clog2(Pairs);

  logic [          1:0] aw_queued;
  logic                 port_b_spy;
  int                   in_flight;
  logic [AXI_LEN_W-1:0] aw_queue_len[AwQueue];
  logic [AXI_LEN_W-1:0] pair_len    [  Pairs];
  logic [   PairsW-1:0] pair_head;

  assign aw_queued  = 2'(u_port.u_aw_slice.count);
  assign port_b_spy = u_port.b_spy;
  assign in_flight  = u_port.u_etn_axi_port_sva.in_flight;
  assign pair_len   = u_port.u_etn_axi_port_sva.u_pairing.pair_len;
  assign pair_head  = u_port.u_etn_axi_port_sva.u_pairing.pair_head;

  for (genvar j = 0; j < AwQueue; j++) begin : g_aw_queue
    assign aw_queue_len[j] = AXI_LEN_W'(u_port.u_aw_slice.store[1'(u_port.u_aw_slice.rd_ptr + 1'(j))][3:0]);
  end

  always_comb begin
    if (!first && rst_n) begin
      h_outstanding :
      assert (in_flight + int'(u_port.r_done) == int'(u_port.outstanding) &&
          int'(u_port.outstanding) <= AXI_MAX_OUTST &&
          (!u_port.ar_held || int'(u_port.outstanding) < AXI_MAX_OUTST));
      h_reads_split :
      assert (reads_out[0] >= 0 && reads_out[1] >= 0 && reads_out[0] + reads_out[1] == in_flight);
      h_play_reads :
      assert (int'(u_port.play_outstanding) == reads_out[1] + int'(u_port.r_play_done));
      h_writes : assert (int'(spy_out) == writes_out + int'(aw_queued) + int'(port_b_spy));
      h_ahead :
      assert (pair_ahead == int'(spy_ahead) - int'(aw_queued) && aw_queued <= 2'(AwQueue) &&
          u_port.u_aw_slice.wr_ptr == 1'(u_port.u_aw_slice.rd_ptr + 1'(aw_queued)));
      h_beat : assert (u_port.u_etn_axi_port_sva.u_pairing.write_beat == int'(spy_beat));
      h_source :
      assert (spy_ahead <= CountW'(SpyAhead) && spy_out <= CountW'(SPY_MAX_BURSTS) &&
          spy_ahead <= spy_out && (spy_ahead == '0 ? spy_beat == '0 : spy_beat <= spy_len[spy_head]));
    end
  end

  // AWs at the pins whose W bursts are not finished
  for (genvar i = 0; i < SpyQueue; i++) begin : g_pairs
    always_comb begin
      if (!first && rst_n && i < int'(spy_ahead)) begin
        h_source_len : assert (spy_len[spy_head+SpyQueueW'(i)] < AXI_LEN_W'(AXI_MAX_BEATS));
      end
      if (!first && rst_n && i < pair_ahead) begin
        h_pair_len : assert (pair_len[pair_head+PairsW'(i)] == spy_len[spy_head+SpyQueueW'(i)]);
      end
    end
  end

  // AWs still queued in the port
  for (genvar j = 0; j < AwQueue; j++) begin : g_queued
    always_comb begin
      if (!first && rst_n && j < int'(aw_queued)) begin
        h_queued_len :
        assert (j + pair_ahead < 0 ?
            pair_len[pair_head + PairsW'(j)] == aw_queue_len[j] :
            spy_len[spy_head + SpyQueueW'(j + pair_ahead)] == aw_queue_len[j]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Traces that show the properties above are not vacuous
  always_comb begin
    if (!first && rst_n) begin
      r_w_leads : cover (pair_ahead < 0);
      r_reads_full : cover (in_flight == AXI_MAX_OUTST);
      r_writes_full : cover (writes_out == SPY_MAX_BURSTS);
      r_loader_capped : cover (u_port.loader_capped && loader_arvalid && play_arvalid);
    end
  end

endmodule : etn_formal_axi_port
