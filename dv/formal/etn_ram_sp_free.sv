// =============================================================================
// etn_ram_sp_free.sv : one-port table returning free words
// =============================================================================

// Takes the place of etn_ram_sp in the scrub path proof, as
// etn_ram_1r1w_free.sv does for the register files. A node table returns the
// free word of its level and a leaf table the free leaf.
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

  logic             unused_inputs;
  logic [WIDTH-1:0] word;

  assign unused_inputs = ^{we, addr, wdata};

  if (WIDTH == NODE_RAM_W) begin : g_node
    assign word = WIDTH'(etn_formal_scrub_path.free_node[AddrW-SLOT_W]);
  end else begin : g_leaf
    assign word = WIDTH'(etn_formal_scrub_path.free_leaf);
  end

  always_ff @(posedge clk) begin
    if (ce) rdata <= word;
  end

endmodule : etn_ram_sp
