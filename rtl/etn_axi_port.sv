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

  localparam int AwSliceW = AXI_ADDR_W + AXI_LEN_W;
  localparam int WSliceW = AXI_DATA_W + 2;
  localparam int AheadW = $clog2(SPY_MAX_BURSTS + 1);
  localparam int OutstW = $clog2(AXI_MAX_OUTST + 1);
  localparam int SliceDepth = 2;
  localparam int SliceCountW = $clog2(SliceDepth + 1);

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  logic              room;
  logic              pick_loader;
  logic              pick_play;
  logic              show_play;
  logic              ar_held;
  logic              held_play;
  logic              ar_done;
  logic              play_next;
  logic [OutstW-1:0] outstanding;
  logic              r_done;

  assign room = (outstanding != OutstW'(AXI_MAX_OUTST));
  assign pick_loader = room && loader_rd.arvalid && (!play_rd.arvalid || !play_next);
  assign pick_play = room && play_rd.arvalid && (!loader_rd.arvalid || play_next);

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
      ar_held     <= 1'b0;
      held_play   <= 1'b0;
      play_next   <= 1'b0;
      outstanding <= '0;
    end else begin
      ar_held   <= m_axi_arvalid && !m_axi_arready;
      held_play <= show_play;
      if (ar_done) play_next <= !show_play;
      outstanding <= outstanding + OutstW'(ar_done) - OutstW'(r_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data routing
  // ---------------------------------------------------------------------------
  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;
  logic                  r_loader;
  logic                  r_play;

  assign m_axi_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_id    <= '0;
      r_resp  <= '0;
      r_last  <= 1'b0;
    end else begin
      r_valid <= m_axi_rvalid;
      r_id    <= m_axi_rid;
      r_resp  <= m_axi_rresp;
      r_last  <= m_axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) r_data <= m_axi_rdata;
  end

  assign r_loader = r_valid && (r_id == ID_LOADER);
  assign r_play = r_valid && (r_id == ID_PLAY);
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
  // Spy write slices
  // ---------------------------------------------------------------------------
  logic                   aw_pop;
  logic [   AwSliceW-1:0] aw_head;
  logic                   aw_empty;
  logic                   aw_full;
  logic                   w_pop;
  logic [    WSliceW-1:0] w_head;
  logic                   w_empty;
  logic                   w_full;
  logic                   w_line;

  // verilator lint_off UNUSEDSIGNAL
  // Slice fill levels are not needed, full and empty are enough
  logic [SliceCountW-1:0] aw_count;
  logic [SliceCountW-1:0] w_count;
  // verilator lint_on UNUSEDSIGNAL

  etn_fifo #(
      .WIDTH(AwSliceW),
      .DEPTH(SliceDepth)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spy_wr.awvalid && !aw_full),
      .push_data({spy_wr.awaddr, spy_wr.awlen}),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  etn_fifo #(
      .WIDTH(WSliceW),
      .DEPTH(SliceDepth)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spy_wr.wvalid && !w_full),
      .push_data({spy_wr.wdata, spy_wr.wlast, spy_wr.wline}),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      .full     (w_full),
      .count    (w_count)
  );

  assign spy_wr.awready = !aw_full;
  assign spy_wr.wready = !w_full;

  assign m_axi_awvalid = rst_n && !aw_empty;
  assign aw_pop = m_axi_awvalid && m_axi_awready;
  assign m_axi_awid = ID_SPY;
  assign {m_axi_awaddr, m_axi_awlen} = aw_head;
  assign m_axi_awsize = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MOD;
  assign m_axi_awprot = 3'd0;

  // ---------------------------------------------------------------------------
  // Write data after its address
  // ---------------------------------------------------------------------------
  logic [AheadW-1:0] aw_ahead;
  logic [AheadW-1:0] aw_ahead_next;
  logic              w_open;

  // A W beat goes to the pins only once the AW of its burst was accepted in an
  // earlier cycle. The gate is a flop, so WVALID does not wait on AWREADY
  // combinationally.
  assign aw_ahead_next = aw_ahead + AheadW'(aw_pop) - AheadW'(w_pop && m_axi_wlast);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead <= '0;
      w_open   <= 1'b0;
    end else begin
      aw_ahead <= aw_ahead_next;
      w_open   <= (aw_ahead_next != '0);
    end
  end

  assign m_axi_wvalid = rst_n && !w_empty && w_open;
  assign w_pop = m_axi_wvalid && m_axi_wready;
  assign {m_axi_wdata, m_axi_wlast, w_line} = w_head;
  assign m_axi_wstrb = '1;

  always_ff @(posedge clk) begin
    if (!rst_n) spy_wr.wline_done <= 1'b0;
    else spy_wr.wline_done <= w_pop && w_line;
  end

  // ---------------------------------------------------------------------------
  // Write response routing
  // ---------------------------------------------------------------------------
  logic                b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [         1:0] b_resp;

  assign m_axi_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_id    <= '0;
      b_resp  <= '0;
    end else begin
      b_valid <= m_axi_bvalid;
      b_id    <= m_axi_bid;
      b_resp  <= m_axi_bresp;
    end
  end

  assign spy_wr.bvalid = b_valid && (b_id == ID_SPY);
  assign spy_wr.bresp  = b_resp;

endmodule : etn_axi_port
