// =============================================================================
// etn_ram_1r1w_table.sv : node register-file stand-in for the tree path proof
// =============================================================================

// Takes the place of etn_ram_1r1w in the tree path proof, whose level 0 node
// table sits in a register file. Every word is the free node of
// etn_tree_path_check, and writes are ignored because the harness holds the
// write port idle.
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

  logic unused_inputs;

  assign unused_inputs = ^{we, waddr, wdata, raddr};

  // Read data follows the clock edge and holds while re is low
  always_ff @(posedge clk) begin
    if (re) rdata <= WIDTH'(etn_tree_path_check.node);
  end

endmodule : etn_ram_1r1w
