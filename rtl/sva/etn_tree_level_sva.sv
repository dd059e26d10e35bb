// =============================================================================
// etn_tree_level_sva.sv : node table bank check of one tree level
// =============================================================================

module etn_tree_level_sva (
    input logic clk,

    // address cycle
    input logic read,
    input logic read_bank,

    // table writes
    input logic load_we,
    input logic load_bank
);

  // The level has no reset, so checks start after the first clock edge,
  // which must fall inside the block reset.
  /* verilator lint_off PROCASSINIT */
  // Simulation-only flag, set once and never reset
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!started);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Never the bank read in the same cycle, whose one-port RAM would drop the read
  a_write_other_bank :
  assert property (load_we && read |-> load_bank != read_bank);

endmodule : etn_tree_level_sva

bind etn_tree_level etn_tree_level_sva u_etn_tree_level_sva (
    .clk      (clk),
    .read     (read),
    .read_bank(read_bank),
    .load_we  (load_we),
    .load_bank(load_bank)
);
