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
    input logic                  loader_rvalid,
    input logic [AXI_DATA_W-1:0] loader_rdata,
    input logic [           1:0] loader_rresp,
    input logic                  loader_rlast,
    input logic                  play_enabled,
    input logic                  play_arvalid,
    input logic                  play_arready,
    input logic                  play_arshown,
    input logic [AXI_ADDR_W-1:0] play_araddr,
    input logic [ AXI_LEN_W-1:0] play_arlen,
    input logic                  play_rvalid,
    input logic [AXI_DATA_W-1:0] play_rdata,
    input logic [           1:0] play_rresp,
    input logic                  play_rlast,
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
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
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
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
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
    input logic                  spy_bvalid,
    input logic [           1:0] spy_bresp,
    input logic                  w_line,
    input logic                  wline_done
);

  localparam int PageBeats = AXI_PAGE_B / AXI_BEAT_B;

  logic ar_done;
  logic r_done;
  logic aw_done;
  logic w_done;
  logic b_done;

  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign r_done  = m_axi_rvalid && m_axi_rready;
  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done  = m_axi_wvalid && m_axi_wready;
  assign b_done  = m_axi_bvalid && m_axi_bready;

  // ---------------------------------------------------------------------------
  // Requests held from the last cycle
  // ---------------------------------------------------------------------------
  localparam int ArW = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 4 + 3;
  localparam int AwW = ArW;
  localparam int WW = AXI_DATA_W + AXI_STRB_W + 1;

  logic [ArW-1:0] ar_payload;
  logic [AwW-1:0] aw_payload;
  logic [ WW-1:0] w_payload;
  logic           ar_wait_q;
  logic           aw_wait_q;
  logic           w_wait_q;
  logic [ArW-1:0] ar_payload_q;
  logic [AwW-1:0] aw_payload_q;
  logic [ WW-1:0] w_payload_q;
  logic           ar_kept;
  logic           aw_kept;
  logic           w_kept;

  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  assign aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
      aw_wait_q <= m_axi_awvalid && !m_axi_awready;
      w_wait_q  <= m_axi_wvalid && !m_axi_wready;
    end
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q  <= w_payload;
  end

  assign ar_kept = !ar_wait_q || (m_axi_arvalid && ar_payload == ar_payload_q);
  assign aw_kept = !aw_wait_q || (m_axi_awvalid && aw_payload == aw_payload_q);
  assign w_kept  = !w_wait_q || (m_axi_wvalid && w_payload == w_payload_q);

  // ---------------------------------------------------------------------------
  // Read request source
  // ---------------------------------------------------------------------------
  logic ar_from_source;

  // A request accepted at the pins is the request of the one source told so
  assign ar_from_source = (m_axi_arid == ID_LOADER) ?
      loader_arready && !play_arready && {m_axi_araddr, m_axi_arlen} == {loader_araddr, loader_arlen}
      : play_arready && !loader_arready && {m_axi_araddr, m_axi_arlen} == {play_araddr, play_arlen};

  // ---------------------------------------------------------------------------
  // Responses in the cycle before
  // ---------------------------------------------------------------------------
  logic                  r_pin_valid_q;
  logic [  AXI_ID_W-1:0] r_pin_id_q;
  logic [AXI_DATA_W-1:0] r_pin_data_q;
  logic [           1:0] r_pin_resp_q;
  logic                  r_pin_last_q;
  logic                  b_pin_valid_q;
  logic [  AXI_ID_W-1:0] b_pin_id_q;
  logic [           1:0] b_pin_resp_q;
  logic                  loader_routed;
  logic                  play_routed;
  logic                  spy_routed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_pin_valid_q <= 1'b0;
      b_pin_valid_q <= 1'b0;
    end else begin
      r_pin_valid_q <= r_done;
      b_pin_valid_q <= b_done;
    end
    r_pin_id_q   <= m_axi_rid;
    r_pin_data_q <= m_axi_rdata;
    r_pin_resp_q <= m_axi_rresp;
    r_pin_last_q <= m_axi_rlast;
    b_pin_id_q   <= m_axi_bid;
    b_pin_resp_q <= m_axi_bresp;
  end

  // Every beat reaches the source of its ID in the next cycle, and no other
  assign loader_routed = (loader_rvalid == (r_pin_valid_q && r_pin_id_q == ID_LOADER)) &&
      (!loader_rvalid || {loader_rdata, loader_rresp, loader_rlast} ==
       {r_pin_data_q, r_pin_resp_q, r_pin_last_q});
  assign play_routed = (play_rvalid == (r_pin_valid_q && r_pin_id_q == ID_PLAY)) &&
      (!play_rvalid || {play_rdata, play_rresp, play_rlast} ==
       {r_pin_data_q, r_pin_resp_q, r_pin_last_q});
  assign spy_routed = (spy_bvalid == (b_pin_valid_q && b_pin_id_q == ID_SPY)) &&
      (!spy_bvalid || spy_bresp == b_pin_resp_q);

  // ---------------------------------------------------------------------------
  // Reads in flight and RLAST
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

  // ---------------------------------------------------------------------------
  // Loader reads beside playback
  // ---------------------------------------------------------------------------
  // A read counts up to and including the cycle after its RLAST beat. A
  // request already on the pins when playback is enabled is not a new one.
  localparam int LoaderShare = 2;

  int   loader_reads;
  logic loader_ar_new;
  logic loader_bounded;

  assign loader_reads = queue_fill[0] +
      int'(r_pin_valid_q && r_pin_id_q == ID_LOADER && r_pin_last_q);
  assign loader_ar_new = m_axi_arvalid && !ar_wait_q && m_axi_arid == ID_LOADER;
  assign loader_bounded = !(play_enabled && loader_ar_new) || loader_reads < LoaderShare;

  // ---------------------------------------------------------------------------
  // Write bursts at the pins
  // ---------------------------------------------------------------------------
  // W may lead AW. Bursts are paired in order.
  localparam int Pairs = 16;

  int                   pair_ahead;
  int                   pair_fill;
  int                   write_beat;
  int                   writes_out;
  logic                 w_known;
  logic [AXI_LEN_W-1:0] w_len;
  logic [AXI_LEN_W-1:0] head_len;
  logic                 aw_matches;
  logic                 w_last_right;

  etn_write_pairing #(
      .PAIRS(Pairs)
  ) u_pairing (
      .clk         (clk),
      .rst_n       (rst_n),
      .aw_done     (aw_done),
      .awlen       (m_axi_awlen),
      .w_done      (w_done),
      .wlast       (m_axi_wlast),
      .pair_ahead  (pair_ahead),
      .pair_fill   (pair_fill),
      .write_beat  (write_beat),
      .w_known     (w_known),
      .w_len       (w_len),
      .head_len    (head_len),
      .aw_matches  (aw_matches),
      .w_last_right(w_last_right)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) writes_out <= 0;
    else writes_out <= writes_out + int'(aw_done) - int'(b_done && m_axi_bid == ID_SPY);
  end

  // ---------------------------------------------------------------------------
  // Line beats
  // ---------------------------------------------------------------------------
  logic line_beat_q;

  always_ff @(posedge clk) begin
    line_beat_q <= rst_n && w_done && w_line;
  end

`ifndef FORMAL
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
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ));

  // A source may withdraw a request the pins have not shown yet
  a_loader_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_arvalid && !loader_arready && loader_arshown |=> loader_arvalid &&
      $stable(
      {loader_araddr, loader_arlen}
  ));

  a_play_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_arvalid && !play_arready && play_arshown |=> play_arvalid && $stable(
      {play_araddr, play_arlen}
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

  a_ar_source :
  assert property (@(posedge clk) disable iff (!rst_n) ar_done |-> ar_from_source);

  a_ar_taken :
  assert property (@(posedge clk) disable iff (!rst_n) loader_arready || play_arready |-> ar_done);

  // ---------------------------------------------------------------------------
  // Reads in flight, RLAST and routing
  // ---------------------------------------------------------------------------
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= AXI_MAX_OUTST);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_done && r_known |-> queue_fill[r_source] > 0);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_done && r_known && queue_fill[r_source] > 0 |->
      m_axi_rlast == (beat_count[r_source] == int'(burst_len[r_source][queue_head[r_source]])));

  a_loader_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_enabled && loader_ar_new |-> loader_reads < LoaderShare);

  a_r_loader_routed :
  assert property (@(posedge clk) disable iff (!rst_n) loader_routed);

  a_r_play_routed :
  assert property (@(posedge clk) disable iff (!rst_n) play_routed);

  a_b_spy_routed :
  assert property (@(posedge clk) disable iff (!rst_n) spy_routed);

  // ---------------------------------------------------------------------------
  // Write bursts, pairing and WLAST
  // ---------------------------------------------------------------------------
  a_writes_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_out >= 0 && writes_out <= SPY_MAX_BURSTS);

  a_pairs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) pair_fill < Pairs);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_done && w_known |-> m_axi_wlast == (write_beat == int'(w_len)));

  a_aw_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_done && pair_ahead <= 0 |-> (pair_ahead < 0 ?
      m_axi_awlen == head_len : write_beat <= int'(m_axi_awlen)));

  a_wline_done :
  assert property (@(posedge clk) disable iff (!rst_n) wline_done == line_beat_q);

  a_wline_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !wline_done);
`endif

  // ---------------------------------------------------------------------------
  // One-expression forms for Yosys
  // ---------------------------------------------------------------------------
  f_ar_held :
  assert property (@(posedge clk) !rst_n || ar_kept);

  f_aw_held :
  assert property (@(posedge clk) !rst_n || aw_kept);

  f_w_held :
  assert property (@(posedge clk) !rst_n || w_kept);

  f_ar_source :
  assert property (@(posedge clk) !rst_n || !ar_done || ar_from_source);

  f_ar_taken :
  assert property (@(posedge clk) !rst_n || !(loader_arready || play_arready) || ar_done);

  f_in_flight :
  assert property (@(posedge clk) !rst_n || in_flight <= AXI_MAX_OUTST);

  f_loader_bound :
  assert property (@(posedge clk) !rst_n || loader_bounded);

  f_r_routed :
  assert property (@(posedge clk) !rst_n || (loader_routed && play_routed));

  f_b_routed :
  assert property (@(posedge clk) !rst_n || spy_routed);

  f_writes_out :
  assert property (@(posedge clk) !rst_n || (writes_out >= 0 && writes_out <= SPY_MAX_BURSTS));

  f_pairs_tracked :
  assert property (@(posedge clk) !rst_n || pair_fill < Pairs);

  f_w_last :
  assert property (@(posedge clk) !rst_n || w_last_right);

  f_aw_after_w :
  assert property (@(posedge clk) !rst_n || aw_matches);

endmodule : etn_axi_port_sva

bind etn_axi_port etn_axi_port_sva u_etn_axi_port_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .loader_arvalid(loader_rd.arvalid),
    .loader_arready(loader_rd.arready),
    .loader_arshown(loader_rd.arshown),
    .loader_araddr (loader_rd.araddr),
    .loader_arlen  (loader_rd.arlen),
    .loader_rvalid (loader_rd.rvalid),
    .loader_rdata  (loader_rd.rdata),
    .loader_rresp  (loader_rd.rresp),
    .loader_rlast  (loader_rd.rlast),
    .play_enabled  (play_rd.enabled),
    .play_arvalid  (play_rd.arvalid),
    .play_arready  (play_rd.arready),
    .play_arshown  (play_rd.arshown),
    .play_araddr   (play_rd.araddr),
    .play_arlen    (play_rd.arlen),
    .play_rvalid   (play_rd.rvalid),
    .play_rdata    (play_rd.rdata),
    .play_rresp    (play_rd.rresp),
    .play_rlast    (play_rd.rlast),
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
    .spy_awvalid   (spy_wr.awvalid),
    .spy_awready   (spy_wr.awready),
    .spy_awaddr    (spy_wr.awaddr),
    .spy_awlen     (spy_wr.awlen),
    .spy_wvalid    (spy_wr.wvalid),
    .spy_wready    (spy_wr.wready),
    .spy_wdata     (spy_wr.wdata),
    .spy_wlast     (spy_wr.wlast),
    .spy_wline     (spy_wr.wline),
    .spy_bvalid    (spy_wr.bvalid),
    .spy_bresp     (spy_wr.bresp),
    .w_line        (w_line),
    .wline_done    (spy_wr.wline_done)
);
