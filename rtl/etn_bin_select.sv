// =============================================================================
// etn_bin_select.sv : bin select and parity check of a node word
// =============================================================================

module etn_bin_select
  import etn_pkg::*;
#(
    parameter int                    FEATURES = DEF_FEATURES,
    // bits of the checked word that arrive inverted
    parameter logic [NODE_RAM_W-1:0] INVERTED = '0
) (
    input  logic [        FIDX_W-1:0] index,
    input  logic [FEATURES*BIN_W-1:0] bin_values,
    output logic [         BIN_W-1:0] bin,

    // parity check of the node word
    input  logic [NODE_RAM_W-1:0] check,
    output logic                  odd
);

  localparam int LaneW = $clog2(LANES);
  localparam int BeatW = FIDX_W - LaneW;
  localparam int Beats = beats_of(FEATURES);
  localparam int Groups = FEATURES / 3;

  logic [Beats-1:0] beat_hot;
  logic [LANES-1:0] lane_hot;

  // The parity tree sits here rather than beside the bank select, because
  // synthesis merged it into the select and spent some 70 cells a level on
  // it instead of 13 XOR cells.
  assign odd = ^(check ^ INVERTED);

  // Index decode, beat and lane
  for (genvar k = 0; k < Beats; k++) begin : g_beat_hot
    localparam logic [BeatW-1:0] Code = BeatW'(k);
    assign beat_hot[k] = (index[FIDX_W-1:LaneW] == Code);
  end

  for (genvar i = 0; i < LANES; i++) begin : g_lane_hot
    localparam logic [LaneW-1:0] Code = LaneW'(i);
    assign lane_hot[i] = (index[LaneW-1:0] == Code);
  end

  localparam int Rest = FEATURES - 3 * Groups;
  localparam int Parts = Groups + Rest;

  // AND-OR per bin bit, three features per cell. Feature f is picked by its
  // beat line and its lane line, so an index at or above FEATURES reads 0.
  for (genvar b = 0; b < BIN_W; b++) begin : g_bit
    logic [Parts-1:0] part;

    for (genvar g = 0; g < Groups; g++) begin : g_group
      localparam int F0 = 3 * g;
      localparam int F1 = 3 * g + 1;
      localparam int F2 = 3 * g + 2;
      etn_and_or3 u_and_or (
          .term_a({beat_hot[F0/LANES], lane_hot[F0%LANES], bin_values[F0*BIN_W+b]}),
          .term_b({beat_hot[F1/LANES], lane_hot[F1%LANES], bin_values[F1*BIN_W+b]}),
          .term_c({beat_hot[F2/LANES], lane_hot[F2%LANES], bin_values[F2*BIN_W+b]}),
          .out   (part[g])
      );
    end

    for (genvar r = 0; r < Rest; r++) begin : g_rest
      localparam int F = 3 * Groups + r;
      assign part[Groups+r] = beat_hot[F/LANES] & lane_hot[F%LANES] & bin_values[F*BIN_W+b];
    end

    assign bin[b] = |part;
  end

endmodule : etn_bin_select
