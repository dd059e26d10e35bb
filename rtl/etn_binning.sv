// =============================================================================
// etn_binning.sv : feature binning by pipelined cut search
// =============================================================================

module etn_binning
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic           clk,
    input logic           rst_n,
          etn_feat_if.dst feat,
          etn_load_if.cut load,
          etn_bin_if.src  bin_wr
);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage s holds the beat whose step s compares in this cycle. A beat enters
  // stage 0 with its feature and leaves stage 6 with its bins.
  logic [CUT_STEPS-1:0]             stage_valid;
  logic [CUT_STEPS-1:0][BEAT_W-1:0] stage_beat;
  logic [CUT_STEPS-1:0][ TAG_W-1:0] stage_tag;
  logic [CUT_STEPS-1:0][BANK_W-1:0] stage_bank;

  assign stage_valid[0] = feat.valid;
  assign stage_beat[0]  = feat.beat;
  assign stage_tag[0]   = feat.tag;
  assign stage_bank[0]  = feat.bank;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[CUT_STEPS-1:1] <= '0;
    else stage_valid[CUT_STEPS-1:1] <= stage_valid[CUT_STEPS-2:0];
  end

  always_ff @(posedge clk) begin
    stage_beat[CUT_STEPS-1:1] <= stage_beat[CUT_STEPS-2:0];
    stage_tag[CUT_STEPS-1:1]  <= stage_tag[CUT_STEPS-2:0];
    stage_bank[CUT_STEPS-1:1] <= stage_bank[CUT_STEPS-2:0];
  end

  // ---------------------------------------------------------------------------
  // Step reads
  // ---------------------------------------------------------------------------
  logic [CUT_STEPS-1:0]             step_read;
  logic [CUT_STEPS-1:0][BEAT_W-1:0] step_beat;

  // Step 0 is read one cycle ahead of its feature. Beats of an event arrive in
  // order, so the row is the beat after the current one, or beat 0 when no
  // event is in progress. Step 0 reads every cycle for this reason.
  assign step_read[0] = 1'b1;
  assign step_beat[0] = (feat.valid && !feat.last) ? feat.beat + 1'b1 : '0;

  assign step_read[CUT_STEPS-1:1] = stage_valid[CUT_STEPS-2:0];
  assign step_beat[CUT_STEPS-1:1] = stage_beat[CUT_STEPS-2:0];

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [LANES*BIN_W-1:0] values;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    etn_bin_lane #(
        .FEATURES(FEATURES),
        .LANE    (i)
    ) u_lane (
        .clk      (clk),
        .load     (load),
        .step_read(step_read),
        .step_beat(step_beat),
        .feature  (feat.data[i*FEAT_W+:FEAT_W]),
        .bin      (values[i*BIN_W+:BIN_W])
    );
  end

  assign bin_wr.valid      = stage_valid[CUT_STEPS-1];
  assign bin_wr.beat       = stage_beat[CUT_STEPS-1];
  assign bin_wr.values     = values;
  assign bin_wr.tag        = stage_tag[CUT_STEPS-1];
  assign bin_wr.bank       = stage_bank[CUT_STEPS-1];

  // Interface skeleton of the second model bank
  assign bin_wr.model_bank = 1'b0;
  assign load.cut_free     = 1'b0;

endmodule : etn_binning
