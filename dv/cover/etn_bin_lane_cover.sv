// =============================================================================
// etn_bin_lane_cover.sv : cut search cover points
// =============================================================================

module etn_bin_lane_cover
  import etn_pkg::*;
(
    input logic clk,

    input logic [CUT_STEPS-1:0] step_read,

    // first and last search steps
    input logic [FEAT_W-1:0] first_value,
    input logic [ CUT_W-1:0] first_cut,
    input logic [FEAT_W-1:0] last_value,
    input logic [ CUT_W-1:0] last_cut
);

  // The list padding (32767) equals a full-scale feature, which would hit the
  // points without a real cut.
  localparam logic [CUT_W-1:0] PadCut = {1'b0, {(CUT_W - 1) {1'b1}}};

  logic first_q;
  logic last_q;

  // Each step compares in the cycle after its read
  always_ff @(posedge clk) begin
    first_q <= step_read[0];
    last_q  <= step_read[CUT_STEPS-1];
  end

  feature_equals_cut_first :
  cover property (@(posedge clk) first_q && first_value == first_cut && first_cut != PadCut);
  feature_equals_cut_last :
  cover property (@(posedge clk) last_q && last_value == last_cut && last_cut != PadCut);

endmodule : etn_bin_lane_cover

bind etn_bin_lane etn_bin_lane_cover u_etn_bin_lane_cover (
    .clk        (clk),
    .step_read  (etn_binning.step_read),
    .first_value(g_step[0].value),
    .first_cut  (g_step[0].cut),
    .last_value (g_step[CUT_STEPS-1].value),
    .last_cut   (g_step[CUT_STEPS-1].cut)
);
