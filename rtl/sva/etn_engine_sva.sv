// =============================================================================
// etn_engine_sva.sv : engine table write, read address and parity checks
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
    input logic [ DEPTH-1:0]             level_model_bank,

    // scrub crossings and parity failures
    input logic [DEPTH-1:0] level_force,
    input logic [DEPTH-1:0] level_branch,
    input logic [DEPTH-1:0] leaf_path,
    input logic             leaf_valid,
    input logic             fail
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

  for (genvar l = 0; l < DEPTH; l++) begin : g_level_slot
    a_level_slot :
    assert property (level_valid[l] |-> level_slot[l] <= LastSlot);
  end

  // ---------------------------------------------------------------------------
  // Scrub crossings
  // ---------------------------------------------------------------------------
  // Branch bits of the levels, delayed so that row d holds the bits of the
  // slot whose level compare was d cycles ago. A slot's level k compare lies
  // l - 1 - k cycles before its level l address.
  logic [DEPTH-1:0][DEPTH-1:0] branch_line;

  assign branch_line[0] = level_branch;

  always_ff @(posedge clk) begin
    for (int d = 1; d < DEPTH; d++) branch_line[d] <= branch_line[d-1];
  end

  // Path of the level l read, level 0 branch first, that the step of a
  // scrub crossing gives for the slot in the compare cycle of level l - 1
  logic [DEPTH:1][DEPTH-1:0] step_row;

  always_comb begin
    for (int l = 1; l <= DEPTH; l++) begin
      step_row[l] = '0;
      for (int k = 0; k < l; k++) step_row[l][l-1-k] = branch_line[l-1-k][k];
    end
  end

  // The level names are those of the engine that holds this checker
  for (genvar l = 1; l < DEPTH; l++) begin : g_scrub
    localparam int Level = l;

    a_scrub_row :
    assert property (level_valid[l-1] && level_force[l-1]
        |-> g_level[Level].path == step_row[l][l-1:0]);
  end

  a_scrub_leaf :
  assert property (level_valid[DEPTH-1] && level_force[DEPTH-1] |-> leaf_path == step_row[DEPTH]);

  // ---------------------------------------------------------------------------
  // Parity failures
  // ---------------------------------------------------------------------------
  // The expected failure is the XOR of the RAM read data of the slot's bank,
  // picked by the bank bit of the level stage. The level's own bank select,
  // parity tree and fail registers are not used. A level with both banks in
  // one macro has no select, so there the read data is the compared word.
  logic [DEPTH-1:0] word_odd;

  for (genvar l = 0; l < DEPTH; l++) begin : g_word
    localparam int Level = l;

    logic [MODEL_BANKS-1:0][NODE_RAM_W-1:0] bank_word;

    if (node_in_regfile(l)) begin : g_one_ram
      assign bank_word = {MODEL_BANKS{g_level[Level].u_level.g_regfile.u_nodes.rdata}};
    end else begin : g_bank_rams
      for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
        if ((SLOTS << l) <= REGFILE_WORDS) begin : g_regfile
          assign bank_word[b] = g_level[Level].u_level.g_banks.g_bank[b].g_regfile.u_nodes.rdata;
        end else begin : g_ram
          assign bank_word[b] = g_level[Level].u_level.g_banks.g_bank[b].g_ram.u_nodes.rdata;
        end
      end
    end

    assign word_odd[l] = level_valid[l] && ^bank_word[level_model_bank[l]];
  end

  // Odd words of each level, shifted to the leaf register of their slot,
  // which follows the level l compare by DEPTH + 1 - l cycles
  logic [DEPTH-1:0][DEPTH+1:0] odd_line;

  for (genvar l = 0; l < DEPTH; l++) begin : g_odd
    assign odd_line[l][0] = word_odd[l];

    always_ff @(posedge clk) begin
      for (int d = 1; d <= DEPTH + 1; d++) odd_line[l][d] <= odd_line[l][d-1];
    end
  end

  logic slot_odd;

  always_comb begin
    slot_odd = 1'b0;
    for (int l = 0; l < DEPTH; l++) slot_odd = slot_odd | odd_line[l][DEPTH+1-l];
  end

  a_fail_from_words :
  assert property (leaf_valid |-> fail == slot_odd)
  else $error("engine fail %0b, node words of the slot give %0b", fail, slot_odd);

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
    .level_model_bank(bank.level_model_bank),
    .level_force     (bank.level_force),
    .level_branch    (bank.level_branch),
    .leaf_path       (g_level[DEPTH-1].path_next),
    .leaf_valid      (bank.leaf_valid),
    .fail            (fail)
);
