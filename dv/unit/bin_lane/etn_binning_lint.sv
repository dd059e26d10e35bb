// =============================================================================
// etn_binning_lint.sv : lint harness for the binning
// =============================================================================

module etn_binning_lint
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic clk,
    input logic rst_n,

    // feature beats
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic              feat_last,
    input logic [WORD_W-1:0] feat_data,
    input logic [ TAG_W-1:0] feat_tag,
    input logic [BANK_W-1:0] feat_bank,

    // table writes
    input logic                      load_we,
    input img_section_e              load_section,
    input logic         [       2:0] load_index,
    input logic                      load_group,
    input logic         [ ROW_W-1:0] load_row,
    input logic         [WORD_W-1:0] load_data,

    // bin writes
    output logic                   bin_valid,
    output logic [     BEAT_W-1:0] bin_beat,
    output logic [LANES*BIN_W-1:0] bin_values,
    output logic [      TAG_W-1:0] bin_tag,
    output logic [     BANK_W-1:0] bin_bank
);

  etn_feat_if feat ();
  etn_load_if load ();
  etn_bin_if bin_wr ();

  assign feat.valid   = feat_valid;
  assign feat.beat    = feat_beat;
  assign feat.last    = feat_last;
  assign feat.data    = feat_data;
  assign feat.tag     = feat_tag;
  assign feat.bank    = feat_bank;

  assign load.we      = load_we;
  assign load.section = load_section;
  assign load.index   = load_index;
  assign load.group   = load_group;
  assign load.row     = load_row;
  assign load.data    = load_data;

  etn_binning #(
      .FEATURES(FEATURES)
  ) u_binning (
      .clk   (clk),
      .rst_n (rst_n),
      .feat  (feat.dst),
      .load  (load.dst),
      .bin_wr(bin_wr.src)
  );

  assign bin_valid  = bin_wr.valid;
  assign bin_beat   = bin_wr.beat;
  assign bin_values = bin_wr.values;
  assign bin_tag    = bin_wr.tag;
  assign bin_bank   = bin_wr.bank;

endmodule : etn_binning_lint
