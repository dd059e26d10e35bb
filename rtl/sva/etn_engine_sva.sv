// =============================================================================
// etn_engine_sva.sv : engine table write and read address checks
// =============================================================================

module etn_engine_sva
  import etn_pkg::*;
#(
    parameter int DEPTH = DEF_DEPTH
) (
    input logic clk,

    // table writes
    input logic [DEPTH-1:0] node_we,
    input logic             leaf_we,
    input logic [ROW_W-1:0] load_row,
    input logic             load_bank,

    // reads
    input logic                          start_valid,
    input logic [SLOT_W-1:0]             start_slot,
    input logic [ DEPTH-1:0]             level_valid,
    input logic [ DEPTH-1:0][SLOT_W-1:0] level_slot,
    input logic [ DEPTH-1:0]             level_model_bank
);

  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS - 1);

  // The engine has no reset, so checks start after the first clock edge,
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
  // Table writes
  // ---------------------------------------------------------------------------
  a_write_one_table :
  assert property ($onehot0({node_we, leaf_we}));

  for (genvar l = 0; l < DEPTH; l++) begin : g_node
    localparam logic [ROW_W-1:0] Rows = ROW_W'(SLOTS << l);

    a_node_row :
    assert property (node_we[l] |-> load_row < Rows);
  end

  localparam logic [ROW_W-1:0] LeafRows = ROW_W'(SLOTS << DEPTH);

  a_leaf_row :
  assert property (leaf_we |-> load_row < LeafRows);

  // The loader writes only a bank that no crossing in flight reads
  a_leaf_write_other_bank :
  assert property (leaf_we && level_valid[DEPTH-1] |-> load_bank != level_model_bank[DEPTH-1]);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_start_slot :
  assert property (start_valid |-> start_slot <= LastSlot);

  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    a_level_slot :
    assert property (level_valid[l] |-> level_slot[l] <= LastSlot);
  end

endmodule : etn_engine_sva

bind etn_engine etn_engine_sva #(
    .DEPTH(DEPTH)
) u_etn_engine_sva (
    .clk             (clk),
    .node_we         (node_we),
    .leaf_we         (leaf_we),
    .load_row        (load.row),
    .load_bank       (load.bank),
    .start_valid     (bank.start_valid),
    .start_slot      (bank.start_slot),
    .level_valid     (bank.level_valid),
    .level_slot      (bank.level_slot),
    .level_model_bank(bank.level_model_bank)
);
