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

  localparam int BeatW = $clog2(beats_of(FEATURES));
  localparam int RowW = BeatW + CUT_STEPS - 1;
  localparam int StepW = $clog2(CUT_STEPS);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage s holds the beat whose step s compares in this cycle. A beat enters
  // stage 0 with its feature and leaves stage 6 with its bins.
  logic [CUT_STEPS-1:0]             stage_valid;
  logic [CUT_STEPS-1:0][BEAT_W-1:0] stage_beat;
  logic [CUT_STEPS-1:0][ TAG_W-1:0] stage_tag;
  logic [CUT_STEPS-1:0][BANK_W-1:0] stage_bank;
  logic [CUT_STEPS-1:0]             stage_model_bank;

  assign stage_valid[0]      = feat.valid;
  assign stage_beat[0]       = feat.beat;
  assign stage_tag[0]        = feat.tag;
  assign stage_bank[0]       = feat.bank;
  assign stage_model_bank[0] = feat.model_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[CUT_STEPS-1:1] <= '0;
    else stage_valid[CUT_STEPS-1:1] <= stage_valid[CUT_STEPS-2:0];
  end

  always_ff @(posedge clk) begin
    stage_beat[CUT_STEPS-1:1]       <= stage_beat[CUT_STEPS-2:0];
    stage_tag[CUT_STEPS-1:1]        <= stage_tag[CUT_STEPS-2:0];
    stage_bank[CUT_STEPS-1:1]       <= stage_bank[CUT_STEPS-2:0];
    stage_model_bank[CUT_STEPS-1:1] <= stage_model_bank[CUT_STEPS-2:0];
  end

  // ---------------------------------------------------------------------------
  // Step reads
  // ---------------------------------------------------------------------------
  logic [CUT_STEPS-1:0]             step_read;
  logic [CUT_STEPS-1:0][BEAT_W-1:0] step_beat;
  logic [CUT_STEPS-1:0]             step_model_bank;

  // Step 0 is read one cycle ahead of its feature: beat 0 in the lead cycle,
  // and the next beat in every feed cycle but the last. A lead never meets a
  // feed that is not the last, so the row is 0 in the lead cycle.
  assign step_read[0]                   = feat.lead || (feat.valid && !feat.last);
  assign step_beat[0]                   = (feat.valid && !feat.last) ? feat.beat + 1'b1 : '0;
  assign step_model_bank[0]             = feat.model_bank;

  assign step_read[CUT_STEPS-1:1]       = stage_valid[CUT_STEPS-2:0];
  assign step_beat[CUT_STEPS-1:1]       = stage_beat[CUT_STEPS-2:0];
  assign step_model_bank[CUT_STEPS-1:1] = stage_model_bank[CUT_STEPS-2:0];

  // ---------------------------------------------------------------------------
  // Cut row queue
  // ---------------------------------------------------------------------------
  logic                 push;
  logic                 head_valid;
  logic [    StepW-1:0] head_step;
  logic [     RowW-1:0] head_row;
  logic                 head_bank;
  logic [   WORD_W-1:0] head_data;
  logic [CUT_STEPS-1:0] cut_write;
  logic                 cut_free_q;

  assign push = load.we && (load.section == SEC_CUT) && (load.index < 3'(CUT_STEPS));

  etn_cut_queue #(
      .ROW_BITS(RowW)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_step (load.index[StepW-1:0]),
      .push_row  (load.row[RowW-1:0]),
      .push_bank (load.bank),
      .push_data (load.data),
      .head_valid(head_valid),
      .head_step (head_step),
      .head_row  (head_row),
      .head_bank (head_bank),
      .head_data (head_data),
      .pop       (|cut_write)
  );

  // The head row goes into its step RAM in every lane when that RAM has no
  // read in this cycle
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_write
    assign cut_write[j] = head_valid && (head_step == StepW'(j)) && !step_read[j];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) cut_free_q <= 1'b0;
    else cut_free_q <= |cut_write;
  end

  assign load.cut_free = cut_free_q;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [  CUT_STEPS-1:0]          step_enable;
  logic [  CUT_STEPS-1:0][BeatW:0] step_addr;
  logic [LANES*BIN_W-1:0]          values;

  // The RAM enables and the model bank and beat bits of each step address are
  // the same in every lane, so they are made here once. The model bank is the
  // top address bit.
  assign step_enable = cut_write | step_read;

  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_addr
    assign step_addr[j] = cut_write[j] ? {head_bank, head_row[BeatW+j-1:j]} :
        {step_model_bank[j], step_beat[j][BeatW-1:0]};
  end

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    etn_bin_lane #(
        .FEATURES(FEATURES)
    ) u_lane (
        .clk        (clk),
        .cut_write  (cut_write),
        .cut_path   (head_row[CUT_STEPS-2:0]),
        .cut_value  (head_data[i*CUT_W+:CUT_W]),
        .step_enable(step_enable),
        .step_addr  (step_addr),
        .feature    (feat.data[i*FEAT_W+:FEAT_W]),
        .bin        (values[i*BIN_W+:BIN_W])
    );
  end

  assign bin_wr.valid      = stage_valid[CUT_STEPS-1];
  assign bin_wr.beat       = stage_beat[CUT_STEPS-1];
  assign bin_wr.values     = values;
  assign bin_wr.tag        = stage_tag[CUT_STEPS-1];
  assign bin_wr.bank       = stage_bank[CUT_STEPS-1];
  assign bin_wr.model_bank = stage_model_bank[CUT_STEPS-1];

  // ---------------------------------------------------------------------------
  // Scrub flag and step
  // ---------------------------------------------------------------------------
  // They follow each beat through the stages as its model bank does
  logic [CUT_STEPS-1:0]             stage_scrub;
  logic [CUT_STEPS-1:0][STEP_W-1:0] stage_step;

  assign stage_scrub[0] = feat.scrub;
  assign stage_step[0]  = feat.step;

  always_ff @(posedge clk) begin
    stage_scrub[CUT_STEPS-1:1] <= stage_scrub[CUT_STEPS-2:0];
    stage_step[CUT_STEPS-1:1]  <= stage_step[CUT_STEPS-2:0];
  end

  assign bin_wr.scrub = stage_scrub[CUT_STEPS-1];
  assign bin_wr.step  = stage_step[CUT_STEPS-1];

endmodule : etn_binning
