// =============================================================================
// etn_engine_lint.sv : lint harness for the bin banks and engines
// =============================================================================

module etn_engine_lint
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int DEPTH    = DEF_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // timebase
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic [ BANK_W-1:0] xbank,
    input logic [  AGE_W-1:0] age,

    // bin writes
    input logic                   bin_valid,
    input logic [     BEAT_W-1:0] bin_beat,
    input logic [LANES*BIN_W-1:0] bin_values,
    input logic [      TAG_W-1:0] bin_tag,
    input logic [     BANK_W-1:0] bin_bank,

    // table writes
    input logic                      load_we,
    input img_section_e              load_section,
    input logic         [       2:0] load_index,
    input logic                      load_group,
    input logic         [ ROW_W-1:0] load_row,
    input logic         [WORD_W-1:0] load_data,

    // leaves
    output logic                             leaf_valid,
    output logic [               SLOT_W-1:0] leaf_slot,
    output logic [                TAG_W-1:0] leaf_tag,
    output logic [ENGINE_GROUP*2*LEAF_W-1:0] leaves,

    // fields other units read
    output logic spare
);

  localparam int Engines = ENGINE_GROUP * 2;

  etn_time_if timebase ();
  etn_bin_if bin_wr ();
  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();
  etn_load_if load ();

  assign timebase.locked = locked;
  assign timebase.phase  = phase;
  assign timebase.xseq   = xseq;
  assign timebase.bank   = xbank;
  assign timebase.age    = age;

  assign bin_wr.valid    = bin_valid;
  assign bin_wr.beat     = bin_beat;
  assign bin_wr.values   = bin_values;
  assign bin_wr.tag      = bin_tag;
  assign bin_wr.bank     = bin_bank;

  assign load.we         = load_we;
  assign load.section    = load_section;
  assign load.index      = load_index;
  assign load.group      = load_group;
  assign load.row        = load_row;
  assign load.data       = load_data;

  etn_bin_bank #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) u_bin_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .bin_wr  (bin_wr.dst),
      .bank    (bank.src)
  );

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    etn_engine #(
        .FEATURES (FEATURES),
        .DEPTH    (DEPTH),
        .ENGINE_ID(e)
    ) u_engine (
        .clk (clk),
        .bank(bank.dst),
        .load(load.dst),
        .leaf(leaves[e*LEAF_W+:LEAF_W])
    );
  end

  // The timebase and the high row bits are read by other units at the top
  assign spare = ^{timebase.locked, timebase.phase, timebase.xseq, timebase.bank, timebase.age, load.row};

  assign leaf_valid = bank.leaf_valid;
  assign leaf_slot = bank.leaf_slot;
  assign leaf_tag = bank.leaf_tag;

endmodule : etn_engine_lint
