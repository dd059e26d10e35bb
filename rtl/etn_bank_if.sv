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

  // level stages, bins of the bank selected for each level
  logic [ DEPTH-1:0]                     level_valid;
  logic [ DEPTH-1:0][        SLOT_W-1:0] level_slot;
  logic [ DEPTH-1:0][FEATURES*BIN_W-1:0] level_bins;

  // registered leaf stage
  logic                                  leaf_valid;
  logic [SLOT_W-1:0]                     leaf_slot;
  logic [ TAG_W-1:0]                     leaf_tag;

  modport src(
      output start_valid,
      output start_slot,
      output level_valid,
      output level_slot,
      output level_bins,
      output leaf_valid,
      output leaf_slot,
      output leaf_tag
  );
  modport dst(
      input start_valid,
      input start_slot,
      input level_valid,
      input level_slot,
      input level_bins,
      input leaf_valid,
      input leaf_slot,
      input leaf_tag
  );
endinterface : etn_bank_if
