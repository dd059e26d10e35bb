// =============================================================================
// etn_ram_sp_watch.sv : one-port table holding the watched node row
// =============================================================================

// Takes the place of etn_ram_sp in the parity proof, as
// etn_ram_1r1w_watch.sv does for the register files. A node table of one
// bank keeps the word of the watched row, and every other node read returns
// a free word of even parity. The leaf tables return free words. A write
// cycle returns the old word, as the macro model does.
module etn_ram_sp
  import etn_pkg::*;
#(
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

  if (WIDTH == NODE_RAM_W) begin : g_node
    localparam int Level = AddrW - SLOT_W;

    logic [AddrW-1:0] watch;
    logic             hit;
    logic [WIDTH-1:0] held;
    logic [WIDTH-1:0] other;

    assign watch = etn_formal_parity.watch_row[AddrW-1:0];
    assign hit   = (etn_formal_parity.watch_level == 3'(Level)) && (addr == watch);

    // PARITY_BREAK flips bit 0 of every word outside the watched row
`ifdef PARITY_BREAK
    assign other = WIDTH'(etn_formal_parity.free_node[Level]) ^ WIDTH'(1);
`else
    assign other = WIDTH'(etn_formal_parity.free_node[Level]);
`endif

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we && hit) held <= wdata;
        rdata <= hit ? held : other;
      end
    end
  end else begin : g_leaf
    logic unused_inputs;

    assign unused_inputs = ^{we, addr, wdata};

    always_ff @(posedge clk) begin
      if (ce) rdata <= WIDTH'(etn_formal_parity.free_leaf);
    end
  end

endmodule : etn_ram_sp
