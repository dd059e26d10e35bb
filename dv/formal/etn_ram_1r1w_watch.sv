// =============================================================================
// etn_ram_1r1w_watch.sv : node register file holding the watched row
// =============================================================================

// Takes the place of etn_ram_1r1w in the parity proof. Only the words of the
// watched row of etn_formal_parity are stored, one a bank, and every other
// read returns a free word of even parity, so the proof covers that row of
// any table. The level of a table is told by its depth, and a depth that is
// a power of two holds both banks with the bank as the top address bit. The
// read timing is that of the macro model.
module etn_ram_1r1w
  import etn_pkg::*;
#(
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

  localparam bit Shared = (WORDS & (WORDS - 1)) == 0;
  localparam int Level = Shared ? AddrW - SLOT_W - 1 : AddrW - SLOT_W;
  localparam int Held = Shared ? MODEL_BANKS : 1;
  localparam int RowW = Shared ? AddrW - 1 : AddrW;

  logic                        watched;
  logic [ RowW-1:0]            watch;
  logic [ Held-1:0][AddrW-1:0] watch_addr;
  logic [ Held-1:0][WIDTH-1:0] held;
  logic [WIDTH-1:0]            other;
  logic [WIDTH-1:0]            read_word;

  assign watched = (etn_formal_parity.watch_level == 3'(Level));
  assign watch   = etn_formal_parity.watch_row[RowW-1:0];

  for (genvar b = 0; b < Held; b++) begin : g_held
    if (Shared) begin : g_shared
      assign watch_addr[b] = {1'(b), watch};
    end else begin : g_single
      assign watch_addr[b] = watch;
    end

    always_ff @(posedge clk) begin
      if (we && watched && waddr == watch_addr[b]) held[b] <= wdata;
    end
  end

  // PARITY_BREAK flips bit 0 of every word outside the watched row, which the
  // proof must refute
`ifdef PARITY_BREAK
  assign other = WIDTH'(etn_formal_parity.free_node[Level]) ^ WIDTH'(1);
`else
  assign other = WIDTH'(etn_formal_parity.free_node[Level]);
`endif

  always_comb begin
    read_word = other;
    for (int b = 0; b < Held; b++) begin
      if (watched && raddr == watch_addr[b]) read_word = held[b];
    end
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= read_word;
  end

endmodule : etn_ram_1r1w
