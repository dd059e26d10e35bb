// =============================================================================
// etn_bank_if.sv : selected bins and level control for the engines
// =============================================================================

interface etn_bank_if #(
    parameter int FEATURES = etn_pkg::DEF_FEATURES,
    parameter int DEPTH    = etn_pkg::DEF_DEPTH
);
  import etn_pkg::*;

  // level 0 node address cycle, one ahead of the level 0 compare
  logic                                  start_valid;
  logic [SLOT_W-1:0]                     start_slot;
  logic                                  start_model_bank;

  // level stages, bins of the bank selected for each level
  logic [ DEPTH-1:0]                     level_valid;
  logic [ DEPTH-1:0][        SLOT_W-1:0] level_slot;
  logic [ DEPTH-1:0][FEATURES*BIN_W-1:0] level_bins;
  logic [ DEPTH-1:0]                     level_model_bank;

  // scrub crossing in the compare cycle of each level, and its forced branch
  logic [ DEPTH-1:0]                     level_force;
  logic [ DEPTH-1:0]                     level_branch;

  // registered leaf stage
  logic                                  leaf_valid;
  logic [SLOT_W-1:0]                     leaf_slot;
  logic [ TAG_W-1:0]                     leaf_tag;
  logic                                  leaf_model_bank;

  modport src(
      output start_valid,
      output start_slot,
      output start_model_bank,
      output level_valid,
      output level_slot,
      output level_bins,
      output level_model_bank,
      output level_force,
      output level_branch,
      output leaf_valid,
      output leaf_slot,
      output leaf_tag,
      output leaf_model_bank
  );
  modport dst(
      input start_valid,
      input start_slot,
      input start_model_bank,
      input level_valid,
      input level_slot,
      input level_bins,
      input level_model_bank,
      input level_force,
      input level_branch,
      input leaf_valid,
      input leaf_slot,
      input leaf_tag,
      input leaf_model_bank
  );
endinterface : etn_bank_if
