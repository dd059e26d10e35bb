// =============================================================================
// etn_tree_level.sv : node table and compare of one tree level
// =============================================================================

module etn_tree_level
  import etn_pkg::*;
#(
    parameter  int FEATURES = DEF_FEATURES,
    parameter  int LEVEL    = 0,
    localparam int PathW    = (LEVEL > 0) ? LEVEL : 1,
    localparam int AddrW    = SLOT_W + LEVEL
) (
    input logic clk,

    // address cycle
    input logic              read,
    input logic [SLOT_W-1:0] slot,
    // The root level has no path bits and leaves this input unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ PathW-1:0] path,
    /* verilator lint_on UNUSEDSIGNAL */

    // compare cycle
    input  logic [FEATURES*BIN_W-1:0] bin_values,
    output logic [           LEVEL:0] path_next,

    // table writes
    input logic              load_we,
    input logic [ AddrW-1:0] load_row,
    input logic [NODE_W-1:0] load_data
);

  logic [ AddrW-1:0] read_addr;
  logic [ AddrW-1:0] ram_addr;
  logic [NODE_W-1:0] node;
  logic [ BIN_W-1:0] bin;
  logic              branch;

  // ---------------------------------------------------------------------------
  // Node table
  // ---------------------------------------------------------------------------
  if (LEVEL > 0) begin : g_path
    logic [LEVEL-1:0] path_q;

    always_ff @(posedge clk) begin
      path_q <= path;
    end

    assign read_addr = {slot, path};
    assign path_next = {path_q, branch};
  end else begin : g_root
    assign read_addr = slot;
    assign path_next = branch;
  end

  // A table write takes the port, and a read in the same cycle is lost
  assign ram_addr = load_we ? load_row : read_addr;

  etn_ram_sp #(
      .WORDS(SLOTS << LEVEL),
      .WIDTH(NODE_W)
  ) u_nodes (
      .clk  (clk),
      .ce   (read || load_we),
      .we   (load_we),
      .addr (ram_addr),
      .wdata(load_data),
      .rdata(node)
  );

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  etn_bin_select #(
      .FEATURES(FEATURES)
  ) u_select (
      .index(node[NODE_W-1:BIN_W]),
      .bin_values(bin_values),
      .bin(bin)
  );

  // Ties go left
  assign branch = (bin > node[BIN_W-1:0]);

endmodule : etn_tree_level
