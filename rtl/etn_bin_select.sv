// =============================================================================
// etn_bin_select.sv : one-hot bin select for a node compare
// =============================================================================

module etn_bin_select
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input  logic [        FIDX_W-1:0] index,
    input  logic [FEATURES*BIN_W-1:0] bin_values,
    output logic [         BIN_W-1:0] bin
);

  localparam int LaneW = $clog2(LANES);
  localparam int BeatW = FIDX_W - LaneW;
  localparam int Beats = beats_of(FEATURES);

  logic [Beats-1:0]            beat_hot;
  logic [LANES-1:0]            lane_hot;
  logic [Beats-1:0][BIN_W-1:0] beat_bin;

  // Index decode, beat and lane
  for (genvar k = 0; k < Beats; k++) begin : g_beat_hot
    localparam logic [BeatW-1:0] Code = BeatW'(k);
    assign beat_hot[k] = (index[FIDX_W-1:LaneW] == Code);
  end

  for (genvar i = 0; i < LANES; i++) begin : g_lane_hot
    localparam logic [LaneW-1:0] Code = LaneW'(i);
    assign lane_hot[i] = (index[LaneW-1:0] == Code);
  end

  // AND-OR of the bins, lane within each beat and then beat. ASAP7 has no
  // MUX2 cell, and this split maps smaller than a single 64-way AND-OR.
  // An index at or above FEATURES selects no beat and reads 0.
  always_comb begin
    bin = '0;
    for (int k = 0; k < Beats; k++) begin
      beat_bin[k] = '0;
      for (int i = 0; i < LANES; i++) begin
        beat_bin[k] = beat_bin[k] | (bin_values[(k*LANES+i)*BIN_W+:BIN_W] & {BIN_W{lane_hot[i]}});
      end
      bin = bin | (beat_bin[k] & {BIN_W{beat_hot[k]}});
    end
  end

endmodule : etn_bin_select
