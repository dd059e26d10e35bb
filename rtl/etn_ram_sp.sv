// =============================================================================
// etn_ram_sp.sv : one-port table RAM on ASAP7 fakeram macros
// =============================================================================

module etn_ram_sp #(
    parameter  int WORDS = 64,
    parameter  int WIDTH = 16,
    localparam int AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  localparam int Kinds = 15;
  localparam int KindDepth[Kinds] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      64,
      256,
      256,
      512
  };
  localparam int KindWidth[Kinds] = '{21, 25, 28, 256, 64, 32, 34, 256, 39, 46, 20, 22, 64, 128, 8};

  // Whole-depth macros come first because depth tiling costs a read mux in
  // standard cells, then the fewest macro bits, then the fewest macros.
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
      cost = ((dt > 1) ? (longint'(1) << 40) * dt : 0)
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

  logic [MacAddrW-1:0] mac_addr;
  logic [    SelW-1:0] row_sel;
  logic [PadWidth-1:0] wdata_pad;
  logic [PadWidth-1:0] rdata_row [RowTiles];

  assign wdata_pad = PadWidth'(wdata);

  if (AddrW > MacAddrW) begin : g_split
    assign mac_addr = addr[MacAddrW-1:0];
    assign row_sel  = SelW'(addr >> MacAddrW);
  end else begin : g_whole
    assign mac_addr = MacAddrW'(addr);
    assign row_sel  = '0;
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RowTiles; r++) begin : g_row
    logic row_ce;
    assign row_ce = ce && (RowTiles == 1 || row_sel == SelW'(r));

    for (genvar c = 0; c < ColTiles; c++) begin : g_col
      logic [MacWidth-1:0] wd;
      logic [MacWidth-1:0] rd;
      assign wd = wdata_pad[c*MacWidth+:MacWidth];
      assign rdata_row[r][c*MacWidth+:MacWidth] = rd;

      case (Kind)
        0: begin : g_m
          fakeram7_64x21 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        1: begin : g_m
          fakeram7_64x25 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        2: begin : g_m
          fakeram7_64x28 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        3: begin : g_m
          fakeram7_64x256 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        4: begin : g_m
          fakeram7_128x64 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        5: begin : g_m
          fakeram7_256x32 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        6: begin : g_m
          fakeram7_256x34 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        7: begin : g_m
          fakeram7_256x256 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        8: begin : g_m
          fakeram7_2048x39 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        9: begin : g_m
          fakeram_32x46 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        10: begin : g_m
          fakeram_64x20 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        11: begin : g_m
          fakeram_64x22 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        12: begin : g_m
          fakeram_256x64 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        13: begin : g_m
          fakeram_256x128 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        default:
        begin : g_m
          fakeram_512x8 u_mac (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(mac_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  if (RowTiles > 1) begin : g_rmux
    logic [SelW-1:0] row_sel_q;

    // Row select follows the read data by one cycle
    always_ff @(posedge clk) begin
      if (ce) row_sel_q <= row_sel;
    end

    assign rdata = rdata_row[row_sel_q][WIDTH-1:0];
  end else begin : g_rdirect
    assign rdata = rdata_row[0][WIDTH-1:0];
  end

endmodule : etn_ram_sp
