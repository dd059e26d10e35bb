// =============================================================================
// etn_axi_port_sva.sv : AXI4 manager protocol checks
// =============================================================================

module etn_axi_port_sva
  import etn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  loader_arvalid,
    input logic                  loader_arready,
    input logic                  loader_arshown,
    input logic [AXI_ADDR_W-1:0] loader_araddr,
    input logic [ AXI_LEN_W-1:0] loader_arlen,
    input logic                  play_arvalid,
    input logic                  play_arready,
    input logic [AXI_ADDR_W-1:0] play_araddr,
    input logic [ AXI_LEN_W-1:0] play_arlen,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  spy_awvalid,
    input logic                  spy_awready,
    input logic [AXI_ADDR_W-1:0] spy_awaddr,
    input logic [ AXI_LEN_W-1:0] spy_awlen,
    input logic                  spy_wvalid,
    input logic                  spy_wready,
    input logic [AXI_DATA_W-1:0] spy_wdata,
    input logic                  spy_wlast,
    input logic                  spy_wline,
    input logic                  w_line,
    input logic                  wline_done
);

  localparam int PageBeats = AXI_PAGE_B / AXI_BEAT_B;

  logic ar_done;
  logic r_done;

  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign r_done  = m_axi_rvalid && m_axi_rready;

  // ---------------------------------------------------------------------------
  // Reset levels
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready);

  a_ready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_rready && m_axi_bready);

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
               m_axi_arcache, m_axi_arprot}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
               m_axi_awcache, m_axi_awprot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // The loader may withdraw a request the pins have not shown yet
  a_loader_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_arvalid && !loader_arready && loader_arshown |=> loader_arvalid &&
      $stable(
      {loader_araddr, loader_arlen}
  ));

  a_spy_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_awvalid && !spy_awready |=> spy_awvalid && $stable(
      {spy_awaddr, spy_awlen}
  ));

  a_spy_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_wvalid && !spy_wready |=> spy_wvalid && $stable(
      {spy_wdata, spy_wlast, spy_wline}
  ));

  a_play_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_arvalid && !play_arready |=> play_arvalid && $stable(
      {play_araddr, play_arlen}
  ));

  // ---------------------------------------------------------------------------
  // Request fields
  // ---------------------------------------------------------------------------
  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == AXI_SIZE_16B && m_axi_arburst == AXI_BURST_INCR &&
      m_axi_arcache == AXI_CACHE_MOD && m_axi_arprot == 3'd0 &&
      (m_axi_arid == ID_LOADER || m_axi_arid == ID_PLAY));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == ID_SPY && m_axi_awsize == AXI_SIZE_16B &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awcache == AXI_CACHE_MOD &&
      m_axi_awprot == 3'd0);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 9'(m_axi_araddr[11:4]) + 9'(m_axi_arlen) < 9'(PageBeats));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 9'(m_axi_awaddr[11:4]) + 9'(m_axi_awlen) < 9'(PageBeats));

  // ---------------------------------------------------------------------------
  // Bursts in flight and RLAST
  // ---------------------------------------------------------------------------
  localparam int Queue = AXI_MAX_OUTST;
  localparam int QueueW = $clog2(Queue);

  logic [AXI_LEN_W-1:0] burst_len [2] [Queue];
  logic [   QueueW-1:0] queue_head[2];
  int                   queue_fill[2];
  int                   beat_count[2];
  int                   in_flight;
  logic                 r_known;
  int                   r_source;
  int                   ar_source;

  assign r_known   = (m_axi_rid == ID_LOADER) || (m_axi_rid == ID_PLAY);
  assign r_source  = (m_axi_rid == ID_PLAY) ? 1 : 0;
  assign ar_source = (m_axi_arid == ID_PLAY) ? 1 : 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
      for (int s = 0; s < 2; s++) begin
        queue_head[s] <= '0;
        queue_fill[s] <= 0;
        beat_count[s] <= 0;
      end
    end else begin
      in_flight <= in_flight + int'(ar_done) - int'(r_done && r_known && m_axi_rlast);
      for (int s = 0; s < 2; s++) begin
        queue_fill[s] <= queue_fill[s] + int'(ar_done && ar_source == s) -
            int'(r_done && r_known && r_source == s && m_axi_rlast);
      end
      if (ar_done) begin
        burst_len[ar_source][queue_head[ar_source]+QueueW'(queue_fill[ar_source])] <= m_axi_arlen;
      end
      if (r_done && r_known) begin
        if (m_axi_rlast) begin
          beat_count[r_source] <= 0;
          queue_head[r_source] <= queue_head[r_source] + 1'b1;
        end else begin
          beat_count[r_source] <= beat_count[r_source] + 1;
        end
      end
    end
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= AXI_MAX_OUTST);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_done && r_known |-> queue_fill[r_source] > 0);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_done && r_known && queue_fill[r_source] > 0 |->
      m_axi_rlast == (beat_count[r_source] == int'(burst_len[r_source][queue_head[r_source]])));

  // ---------------------------------------------------------------------------
  // Write bursts, W after AW and WLAST
  // ---------------------------------------------------------------------------
  localparam int Writes = 2 * SPY_MAX_BURSTS;
  localparam int WritesW = $clog2(Writes);

  logic                 aw_done;
  logic                 w_done;
  logic [AXI_LEN_W-1:0] write_len   [Writes];
  logic [  WritesW-1:0] write_head;
  int                   write_fill;
  int                   write_beat;
  logic                 line_beat_q;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done  = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head <= '0;
      write_fill <= 0;
      write_beat <= 0;
    end else begin
      write_fill <= write_fill + int'(aw_done) - int'(w_done && m_axi_wlast);
      if (aw_done) write_len[write_head+WritesW'(write_fill)] <= m_axi_awlen;
      if (w_done) begin
        if (m_axi_wlast) begin
          write_beat <= 0;
          write_head <= write_head + 1'b1;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    line_beat_q <= rst_n && w_done && w_line;
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> write_fill > 0 || aw_done);

  a_writes_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) write_fill < Writes);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_done && write_fill > 0 |-> m_axi_wlast == (write_beat == int'(write_len[write_head])));

  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_done && write_fill > 0 |-> write_beat <= int'(write_len[write_head]));

  a_wline_done :
  assert property (@(posedge clk) disable iff (!rst_n) wline_done == line_beat_q);

  a_wline_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !wline_done);

endmodule : etn_axi_port_sva

bind etn_axi_port etn_axi_port_sva u_etn_axi_port_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .loader_arvalid(loader_rd.arvalid),
    .loader_arready(loader_rd.arready),
    .loader_arshown(loader_rd.arshown),
    .loader_araddr (loader_rd.araddr),
    .loader_arlen  (loader_rd.arlen),
    .play_arvalid  (play_rd.arvalid),
    .play_arready  (play_rd.arready),
    .play_araddr   (play_rd.araddr),
    .play_arlen    (play_rd.arlen),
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
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .spy_awvalid   (spy_wr.awvalid),
    .spy_awready   (spy_wr.awready),
    .spy_awaddr    (spy_wr.awaddr),
    .spy_awlen     (spy_wr.awlen),
    .spy_wvalid    (spy_wr.wvalid),
    .spy_wready    (spy_wr.wready),
    .spy_wdata     (spy_wr.wdata),
    .spy_wlast     (spy_wr.wlast),
    .spy_wline     (spy_wr.wline),
    .w_line        (w_line),
    .wline_done    (spy_wr.wline_done)
);
