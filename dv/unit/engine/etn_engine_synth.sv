// =============================================================================
// etn_engine_synth.sv : one engine on plain ports for area runs
// =============================================================================

module etn_engine_synth
  import etn_pkg::*;
#(
    parameter int FEATURES  = DEF_FEATURES,
    parameter int DEPTH     = DEF_DEPTH,
    parameter int ENGINE_ID = 0
) (
    input logic clk,

    // level control
    input logic                                  start_valid,
    input logic [SLOT_W-1:0]                     start_slot,
    input logic [ DEPTH-1:0]                     level_valid,
    input logic [ DEPTH-1:0][        SLOT_W-1:0] level_slot,
    input logic [ DEPTH-1:0][FEATURES*BIN_W-1:0] level_bins,

    // table writes
    input logic                      load_we,
    input img_section_e              load_section,
    input logic         [       2:0] load_index,
    input logic                      load_group,
    input logic         [ ROW_W-1:0] load_row,
    input logic         [WORD_W-1:0] load_data,

    output logic [LEAF_W-1:0] leaf
);

  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();
  etn_load_if load ();

  assign bank.start_valid = start_valid;
  assign bank.start_slot  = start_slot;
  assign bank.level_valid = level_valid;
  assign bank.level_slot  = level_slot;
  assign bank.level_bins  = level_bins;
  assign bank.leaf_valid  = 1'b0;
  assign bank.leaf_slot   = '0;
  assign bank.leaf_tag    = '0;

  assign load.we          = load_we;
  assign load.section     = load_section;
  assign load.index       = load_index;
  assign load.group       = load_group;
  assign load.row         = load_row;
  assign load.data        = load_data;

  etn_engine #(
      .FEATURES (FEATURES),
      .DEPTH    (DEPTH),
      .ENGINE_ID(ENGINE_ID)
  ) u_engine (
      .clk (clk),
      .bank(bank.dst),
      .load(load.dst),
      .leaf(leaf)
  );

endmodule : etn_engine_synth
