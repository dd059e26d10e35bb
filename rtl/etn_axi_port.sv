// =============================================================================
// etn_axi_port.sv : AXI4 manager port, read arbiter and spy writes
// =============================================================================

module etn_axi_port
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sources
    etn_axi_rd_if.sub loader_rd,
    etn_axi_rd_if.sub play_rd,
    etn_axi_wr_if.sub spy_wr,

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
    output logic                  m_axi_rready
);

  localparam int OutstW = $clog2(AXI_MAX_OUTST + 1);
  localparam int BeatAddrW = AXI_ADDR_W - $clog2(AXI_BEAT_B);
  localparam int BurstLenW = $clog2(AXI_MAX_BEATS);
  localparam int AwSliceW = BeatAddrW + BurstLenW;
  localparam int SliceDepth = 2;
  localparam int SliceCountW = $clog2(SliceDepth + 1);

  localparam logic [OutstW-1:0] PlayLimit = OutstW'(AXI_MAX_OUTST - 1);
  localparam logic [OutstW-1:0] LoaderLimit = OutstW'(2);

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  logic              room;
  logic [OutstW-1:0] loader_outstanding;
  logic              loader_capped;
  logic              loader_waits;
  logic              play_capped;
  logic              pick_loader;
  logic              pick_play;
  logic              show_play;
  logic              ar_held;
  logic              held_play;
  logic              ar_done;
  logic [OutstW-1:0] outstanding;
  logic [OutstW-1:0] play_outstanding;
  logic              r_done;
  logic              r_play_done;

  // While playback is enabled a loader read goes out only while fewer than two
  // are outstanding, so at most 32 loader beats return ahead of a playback read.
  // Playback goes first, but never takes its sixteenth read from a loader
  // read that may go, which therefore goes out after at most 15 playback reads.
  assign room = (outstanding != OutstW'(AXI_MAX_OUTST));
  assign loader_outstanding = outstanding - play_outstanding;
  assign loader_capped = play_rd.enabled && (loader_outstanding >= LoaderLimit);
  assign loader_waits = loader_rd.arvalid && !loader_capped;
  assign play_capped = loader_waits && (play_outstanding == PlayLimit);
  assign pick_play = room && play_rd.arvalid && !play_capped;
  assign pick_loader = room && loader_waits && !pick_play;

  // The source request drives the pins directly, so a read issued by the
  // loader before an error reaches the bus in the next cycle and none is left
  // queued behind it. The choice is held until the request is taken.
  assign show_play = ar_held ? held_play : pick_play;

  // Valids and readies are gated with rst_n so they are low in the first
  // reset cycle too. Reset is not timed as a data path.
  assign m_axi_arvalid = rst_n && (ar_held || pick_loader || pick_play);
  assign ar_done = m_axi_arvalid && m_axi_arready;

  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = show_play ?
      {ID_PLAY, play_rd.araddr, play_rd.arlen} : {ID_LOADER, loader_rd.araddr, loader_rd.arlen};
  assign m_axi_arsize = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MOD;
  assign m_axi_arprot = 3'd0;

  assign loader_rd.arready = ar_done && !show_play;
  assign loader_rd.arshown = m_axi_arvalid && !show_play;
  assign play_rd.arshown = m_axi_arvalid && show_play;
  assign play_rd.arready = ar_done && show_play;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held          <= 1'b0;
      held_play        <= 1'b0;
      outstanding      <= '0;
      play_outstanding <= '0;
    end else begin
      ar_held          <= m_axi_arvalid && !m_axi_arready;
      held_play        <= show_play;
      outstanding      <= outstanding + OutstW'(ar_done) - OutstW'(r_done);
      play_outstanding <= play_outstanding + OutstW'(play_rd.arready) - OutstW'(r_play_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data routing
  // ---------------------------------------------------------------------------
  logic                  r_loader;
  logic                  r_play;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;

  assign m_axi_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_loader <= 1'b0;
      r_play   <= 1'b0;
    end else begin
      r_loader <= m_axi_rvalid && (m_axi_rid == ID_LOADER);
      r_play   <= m_axi_rvalid && (m_axi_rid == ID_PLAY);
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_data <= m_axi_rdata;
      r_resp <= m_axi_rresp;
      r_last <= m_axi_rlast;
    end
  end

  assign r_play_done = r_play && r_last;
  assign r_done = (r_loader || r_play) && r_last;

  assign loader_rd.rvalid = r_loader;
  assign loader_rd.rdata = r_data;
  assign loader_rd.rresp = r_resp;
  assign loader_rd.rlast = r_last;

  assign play_rd.rvalid = r_play;
  assign play_rd.rdata = r_data;
  assign play_rd.rresp = r_resp;
  assign play_rd.rlast = r_last;

  // ---------------------------------------------------------------------------
  // Write address queue
  // ---------------------------------------------------------------------------
  // Two entries let the spy plan the next burst, and send its W beats, while
  // the AW before it waits. A subordinate that takes AW only after the WLAST
  // of its burst still sees back-to-back W bursts.
  logic                   aw_pop;
  logic [   AwSliceW-1:0] aw_head;
  logic                   aw_empty;
  logic                   aw_full;
  logic [  BeatAddrW-1:0] aw_addr;
  logic [  BurstLenW-1:0] aw_len;

  // verilator lint_off UNUSEDSIGNAL
  // The fill level is not needed, full and empty are enough
  logic [SliceCountW-1:0] aw_count;
  // verilator lint_on UNUSEDSIGNAL

  etn_fifo #(
      .WIDTH(AwSliceW),
      .DEPTH(SliceDepth)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spy_wr.awvalid && !aw_full),
      .push_data({spy_wr.awaddr[AXI_ADDR_W-1-:BeatAddrW], spy_wr.awlen[BurstLenW-1:0]}),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  assign spy_wr.awready = !aw_full;
  assign {aw_addr, aw_len} = aw_head;
  assign aw_pop = m_axi_awvalid && m_axi_awready;

  assign m_axi_awvalid = rst_n && !aw_empty;
  assign m_axi_awid = ID_SPY;
  assign m_axi_awaddr = {aw_addr, ($clog2(AXI_BEAT_B))'(0)};
  assign m_axi_awlen = AXI_LEN_W'(aw_len);
  assign m_axi_awsize = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MOD;
  assign m_axi_awprot = 3'd0;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // The spy's own output stage holds every W beat until WREADY, and a beat
  // never waits for the AW of its burst.
  logic w_line;
  logic w_done;

  assign m_axi_wvalid = rst_n && spy_wr.wvalid;
  assign m_axi_wdata = spy_wr.wdata;
  assign m_axi_wlast = spy_wr.wlast;
  assign m_axi_wstrb = '1;
  assign spy_wr.wready = m_axi_wready;

  assign w_line = spy_wr.wline;
  assign w_done = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) spy_wr.wline_done <= 1'b0;
    else spy_wr.wline_done <= w_done && w_line;
  end

  // ---------------------------------------------------------------------------
  // Write response routing
  // ---------------------------------------------------------------------------
  logic       b_spy;
  logic [1:0] b_resp;

  assign m_axi_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) b_spy <= 1'b0;
    else b_spy <= m_axi_bvalid && (m_axi_bid == ID_SPY);
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) b_resp <= m_axi_bresp;
  end

  assign spy_wr.bvalid = b_spy;
  assign spy_wr.bresp  = b_resp;

endmodule : etn_axi_port
