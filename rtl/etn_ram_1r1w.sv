// =============================================================================
// etn_ram_1r1w.sv : 1R1W buffer RAM on ASAP7 fakeregfile macros
// =============================================================================

module etn_ram_1r1w #(
    parameter  int WORDS = 16,
    parameter  int WIDTH = 128,
    localparam int AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  localparam int Kinds = 3;
  localparam int KindDepth[Kinds] = '{32, 64, 128};
  localparam int KindWidth[Kinds] = '{46, 64, 64};

  // A macro that holds the whole depth comes first, to avoid a read mux in
  // standard cells, then the fewest macro bits, then the fewest macros. The
  // penalty for tiling is flat, so a buffer deeper than every macro is still
  // shaped by its bit count.
  function automatic int pick_kind();
    longint best_cost;
    int     best;
    best_cost = -1;
    best      = 0;
    for (int k = 0; k < Kinds; k++) begin
      longint dt;
      longint wt;
      longint cost;
      dt = (longint'(WORDS) + longint'(KindDepth[k]) - 1) / longint'(KindDepth[k]);
      wt = (longint'(WIDTH) + longint'(KindWidth[k]) - 1) / longint'(KindWidth[k]);
      cost = ((dt > 1) ? (longint'(1) << 40) : 0)
           + dt * wt * longint'(KindDepth[k]) * longint'(KindWidth[k]) * 64 + dt * wt;
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best      = k;
      end
    end
    return best;
  endfunction

  localparam int Kind = pick_kind();
  localparam int MacDepth = KindDepth[Kind];
  localparam int MacWidth = KindWidth[Kind];
  localparam int MacAddrW = $clog2(MacDepth);
  localparam int RowTiles = (WORDS + MacDepth - 1) / MacDepth;
  localparam int ColTiles = (WIDTH + MacWidth - 1) / MacWidth;
  localparam int SelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;
  localparam int PadWidth = ColTiles * MacWidth;

  logic [MacAddrW-1:0] mac_waddr;
  logic [MacAddrW-1:0] mac_raddr;
  logic [    SelW-1:0] wsel;
  logic [    SelW-1:0] rsel;
  logic [PadWidth-1:0] wdata_pad;
  logic [PadWidth-1:0] rdata_row [RowTiles];

  assign wdata_pad = PadWidth'(wdata);

  if (AddrW > MacAddrW) begin : g_split
    assign mac_waddr = waddr[MacAddrW-1:0];
    assign mac_raddr = raddr[MacAddrW-1:0];
    assign wsel      = SelW'(waddr >> MacAddrW);
    assign rsel      = SelW'(raddr >> MacAddrW);
  end else begin : g_whole
    assign mac_waddr = MacAddrW'(waddr);
    assign mac_raddr = MacAddrW'(raddr);
    assign wsel      = '0;
    assign rsel      = '0;
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RowTiles; r++) begin : g_row
    logic row_we;
    logic row_re;
    assign row_we = we && (RowTiles == 1 || wsel == SelW'(r));
    assign row_re = re && (RowTiles == 1 || rsel == SelW'(r));

    for (genvar c = 0; c < ColTiles; c++) begin : g_col
      logic [MacWidth-1:0] wd;
      logic [MacWidth-1:0] rd;
      assign wd = wdata_pad[c*MacWidth+:MacWidth];
      assign rdata_row[r][c*MacWidth+:MacWidth] = rd;

      case (Kind)
        0: begin : g_m
          fakeregfile_32x46 u_mac (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (mac_waddr),
              .wdata_in (wd),
              .wmask_in ({MacWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (mac_raddr),
              .rdata_out(rd)
          );
        end
        1: begin : g_m
          fakeregfile_64x64 u_mac (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (mac_waddr),
              .wdata_in (wd),
              .wmask_in ({MacWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (mac_raddr),
              .rdata_out(rd)
          );
        end
        default:
        begin : g_m
          fakeregfile_128x64 u_mac (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (mac_waddr),
              .wdata_in (wd),
              .wmask_in ({MacWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (mac_raddr),
              .rdata_out(rd)
          );
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  if (RowTiles > 1) begin : g_rmux
    logic [SelW-1:0] rsel_q;

    always_ff @(posedge clk) begin
      if (re) rsel_q <= rsel;
    end

    assign rdata = rdata_row[rsel_q][WIDTH-1:0];
  end else begin : g_rdirect
    assign rdata = rdata_row[0][WIDTH-1:0];
  end

endmodule : etn_ram_1r1w
