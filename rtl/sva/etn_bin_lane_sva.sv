// =============================================================================
// etn_bin_lane_sva.sv : cut search pipeline checks
// =============================================================================

module etn_bin_lane_sva
  import etn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [CUT_STEPS-1:0]             step_read,
    input logic [CUT_STEPS-1:0]             cut_write,
    input logic [   FEAT_W-1:0]             feature,
    input logic [    BIN_W-1:0]             bin,
    input logic [CUT_STEPS-1:0]             decision,
    input logic [CUT_STEPS-1:0][FEAT_W-1:0] value,
    input logic [CUT_STEPS-1:0][ CUT_W-1:0] cut,
    input logic [   FEAT_W-1:0]             last_value
);

  localparam int Last = CUT_STEPS - 1;

  // ---------------------------------------------------------------------------
  // History of inputs and decisions
  // ---------------------------------------------------------------------------
  logic [   Last:0][   FEAT_W-1:0] feature_line;
  logic [   Last:0][CUT_STEPS-1:0] decision_line;
  logic [BIN_W-1:0]                expected_bin;
  logic                            last_live_q;

  assign feature_line[0]  = feature;
  assign decision_line[0] = decision;

  always_ff @(posedge clk) begin
    feature_line[Last:1]  <= feature_line[Last-1:0];
    decision_line[Last:1] <= decision_line[Last-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_live_q <= 1'b0;
    else last_live_q <= step_read[Last];
  end

  // Bit Last-j of the bin was decided by step j, Last-j cycles ago
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_bit
    assign expected_bin[Last-j] = decision_line[Last-j][j];
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A row write never takes the port from a read
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (cut_write & step_read) == '0);

  a_write_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cut_write));

  a_value_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    last_live_q |-> last_value == feature_line[Last]);

  a_bin_bits :
  assert property (@(posedge clk) disable iff (!rst_n) last_live_q |-> bin == expected_bin);

  a_bin_known :
  assert property (@(posedge clk) disable iff (!rst_n) last_live_q |-> !$isunknown(bin));

  // Ties go left at every step, so a feature equal to c[k] gets a bin of at
  // most k.
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_tie
    a_tie_left :
    assert property (@(posedge clk) disable iff (!rst_n) value[j] == cut[j] |-> !decision[j]);
  end

endmodule : etn_bin_lane_sva

// The lane has no reset of its own and sees only the RAM enables, so the
// checker takes the binning reset and reads
bind etn_bin_lane etn_bin_lane_sva u_etn_bin_lane_sva (
    .clk(clk),
    .rst_n(etn_binning.rst_n),
    .step_read(etn_binning.step_read),
    .cut_write(cut_write),
    .feature(feature),
    .bin(bin),
    .decision({
      g_step[6].decision,
      g_step[5].decision,
      g_step[4].decision,
      g_step[3].decision,
      g_step[2].decision,
      g_step[1].decision,
      g_step[0].decision
    }),
    .value({
      g_step[6].value,
      g_step[5].value,
      g_step[4].value,
      g_step[3].value,
      g_step[2].value,
      g_step[1].value,
      g_step[0].value
    }),
    .cut({
      g_step[6].cut,
      g_step[5].cut,
      g_step[4].cut,
      g_step[3].cut,
      g_step[2].cut,
      g_step[1].cut,
      g_step[0].cut
    }),
    .last_value(g_step[6].value)
);
