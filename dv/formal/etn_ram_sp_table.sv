// =============================================================================
// etn_ram_sp_table.sv : table RAM stand-in for the tree path proof
// =============================================================================

// Takes the place of etn_ram_sp in the tree path proof. The contents are the
// free tables of etn_tree_path_check, reached by name, and writes are ignored
// because the harness holds the cut write port idle. Cut RAMs are told apart
// by depth and the node RAM by width.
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

  logic [WORDS*WIDTH-1:0] content;
  logic                   unused_inputs;

  assign unused_inputs = ^{we, wdata};

  if (WIDTH == NODE_RAM_W) begin : g_node
    assign content = {WORDS{etn_tree_path_check.node}};
  end else begin : g_cut
    assign content = etn_tree_path_check.cut_rows[AddrW][WORDS*WIDTH-1:0];
  end

  // Read data follows the clock edge and holds while ce is low
  always_ff @(posedge clk) begin
    if (ce) rdata <= content[addr*WIDTH+:WIDTH];
  end

endmodule : etn_ram_sp
