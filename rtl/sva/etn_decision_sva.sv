// =============================================================================
// etn_decision_sva.sv : word, label, mask and report checks
// =============================================================================

module etn_decision_sva
  import etn_pkg::*;
#(
    parameter int DEPTH      = DEF_DEPTH,
    parameter int CLASSES    = DEF_CLASSES,
    parameter int META_IDX_W = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           score_valid,
    input logic         [      TAG_W-1:0] score_tag,
    input logic         [MAX_CLASSES-1:0] score_perr,
    input logic                           meta_valid,
    input logic         [      TAG_W-1:0] meta_tag,
    input logic                           meta_bank,
    input logic                           meta_model_valid,
    input logic                           meta_scrub,
    input logic         [  MAX_DEPTH-1:0] meta_step,
    input logic                           load_we,
    input img_section_e                   load_section,
    input logic                           load_bank,
    input logic                           threshold_bank,
    input logic                           word_valid,
    input logic         [      TAG_W-1:0] word_tag,
    input logic         [     WORD_W-1:0] word,

    // prescale settings
    input logic [MAX_CLASSES*PRESCALE_W-1:0] prescale,
    input logic [MAX_CLASSES-1:0] prescale_wr,

    // failure and pass reports
    input logic perr_valid,
    input logic [MAX_CLASSES-1:0] perr_classes,
    input logic perr_bank,
    input logic perr_scrub,
    input logic [STEP_W-1:0] perr_step,
    input logic [BX_W-1:0] perr_bx,
    input logic [15:0] perr_orbit,
    input logic pass_done,
    input logic pass_bank
);

  localparam int MetaSlots = 1 << META_IDX_W;
  localparam int StatusW = $bits(ev_status_e);

  logic                   unmasked;
  logic [MAX_CLASSES-1:0] class_bits;
  logic [MAX_CLASSES-1:0] trig_bits;
  logic [MAX_CLASSES-1:0] perr_bits;
  logic                   past_valid;
  logic                   past_valid2;
  logic                   prev_score_valid;
  logic [      TAG_W-1:0] prev_score_tag;
  logic [      TAG_W-1:0] prev_score_tag2;

  assign class_bits = word[WF_CLASS+:MAX_CLASSES];
  assign trig_bits  = word[WF_TRIG+:MAX_CLASSES];
  assign perr_bits  = word[WF_PERR+:MAX_CLASSES];
  assign unmasked   = word[WF_RUN] && word[WF_MODEL] && (word[WF_STATUS+:StatusW] == EV_VALID);

  always_ff @(posedge clk) begin
    past_valid       <= rst_n;
    past_valid2      <= past_valid && rst_n;
    prev_score_valid <= score_valid;
    prev_score_tag   <= score_tag;
    prev_score_tag2  <= prev_score_tag;
  end

  // ---------------------------------------------------------------------------
  // Tags of the labels held in the table
  // ---------------------------------------------------------------------------
  logic [TAG_W-1:0] shadow_tag[MetaSlots];
  logic [MetaSlots-1:0] shadow_valid;
  logic [MetaSlots-1:0] shadow_bank;
  logic [MetaSlots-1:0] shadow_model;
  logic [MetaSlots-1:0] shadow_scrub;
  logic [MAX_DEPTH-1:0] shadow_step[MetaSlots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (meta_valid) begin
      shadow_valid[meta_tag[META_IDX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid) begin
      shadow_tag[meta_tag[META_IDX_W-1:0]]   <= meta_tag;
      shadow_bank[meta_tag[META_IDX_W-1:0]]  <= meta_bank;
      shadow_model[meta_tag[META_IDX_W-1:0]] <= meta_model_valid;
      shadow_scrub[meta_tag[META_IDX_W-1:0]] <= meta_scrub;
      shadow_step[meta_tag[META_IDX_W-1:0]]  <= meta_step;
    end
  end

  a_labels_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid |-> shadow_valid[score_tag[META_IDX_W-1:0]]
      && shadow_tag[score_tag[META_IDX_W-1:0]] == score_tag);

  // The label select and the bank select are registered from the tag
  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && score_valid |-> score_tag == prev_score_tag && score_tag == prev_score_tag2);

  // ---------------------------------------------------------------------------
  // One word per score
  // ---------------------------------------------------------------------------
  a_word_per_score :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> word_valid == prev_score_valid);

  a_word_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && word_valid |-> word_tag == prev_score_tag && word[WF_SEQ+:TAG_W] == word_tag);

  // ---------------------------------------------------------------------------
  // Word fields
  // ---------------------------------------------------------------------------
  a_trig_needs_class :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> (trig_bits & ~class_bits) == '0);

  a_trig_needs_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !unmasked |-> trig_bits == '0);

  a_perr_masks_trig :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> (trig_bits & perr_bits) == '0);

  a_perr_needs_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && !word[WF_MODEL] |-> perr_bits == '0);

  // ---------------------------------------------------------------------------
  // Model bank of the crossing
  // ---------------------------------------------------------------------------
  logic                   score_bank;
  logic                   expected_bank;
  logic                   expected_model;
  logic                   expected_scrub;
  logic [  MAX_DEPTH-1:0] expected_step;
  logic [MAX_CLASSES-1:0] expected_perr;

  assign score_bank = shadow_bank[score_tag[META_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (score_valid) begin
      expected_bank  <= score_bank;
      expected_model <= shadow_model[score_tag[META_IDX_W-1:0]];
      expected_scrub <= shadow_scrub[score_tag[META_IDX_W-1:0]];
      expected_step  <= shadow_step[score_tag[META_IDX_W-1:0]];
      expected_perr  <= score_perr;
    end
  end

  a_word_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && word_valid |-> word[WF_BANK] == expected_bank && word[WF_MODEL] == expected_model);

  // The thresholds are read in the cycle before score valid
  a_threshold_bank :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && score_valid |-> $past(
      threshold_bank
  ) == score_bank);

  // The thresholds of a bank never change while they are read for one of
  // its crossings, nor in its decision
  a_threshold_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_we && load_section == SEC_CONST1 |-> !(score_valid && score_bank == load_bank));

  a_threshold_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_we && load_section == SEC_CONST1 |=> !(score_valid && score_bank == $past(
      load_bank
  )));

  if (CLASSES < MAX_CLASSES) begin : g_unused_classes
    a_unused_classes_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid |-> class_bits[MAX_CLASSES-1:CLASSES] == '0
        && perr_bits[MAX_CLASSES-1:CLASSES] == '0
        && word[WF_SCORE+SCORE_W*MAX_CLASSES-1:WF_SCORE+SCORE_W*CLASSES] == '0);
  end

  // ---------------------------------------------------------------------------
  // Parity failure per class
  // ---------------------------------------------------------------------------
  a_word_perr :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && word_valid |-> perr_bits == (expected_perr & {MAX_CLASSES{expected_model}}));

  // Each class is decided from its own PERR bit by a prescale count of its
  // own, so a failure of one class changes no trigger bit of another. The
  // model runs one cycle behind the decision, on the fields of the word.
  logic [MAX_CLASSES*PRESCALE_W-1:0] prev_prescale;
  logic [           MAX_CLASSES-1:0] prev_prescale_wr;
  logic [           MAX_CLASSES-1:0] model_candidate;
  logic [           MAX_CLASSES-1:0] model_trig;
  logic [            PRESCALE_W-1:0] model_count      [MAX_CLASSES];
  logic [            PRESCALE_W-1:0] model_prescale   [MAX_CLASSES];

  always_ff @(posedge clk) begin
    prev_prescale    <= prescale;
    prev_prescale_wr <= prescale_wr;
  end

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      model_prescale[c] = prev_prescale[PRESCALE_W*c+:PRESCALE_W];
      model_candidate[c] = c < CLASSES && word_valid && unmasked && class_bits[c] && !perr_bits[c]
          && model_prescale[c] != '0;
      model_trig[c] = model_candidate[c] && model_count[c] + 1'b1 == model_prescale[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (!rst_n || !past_valid || prev_prescale_wr[c]) model_count[c] <= '0;
      else if (model_candidate[c]) model_count[c] <= model_trig[c] ? '0 : model_count[c] + 1'b1;
    end
  end

  a_trig_per_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && word_valid |-> trig_bits == model_trig);

  // ---------------------------------------------------------------------------
  // Failure and pass reports
  // ---------------------------------------------------------------------------
  a_perr_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> perr_valid == (word_valid && perr_bits != '0));

  a_perr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      perr_valid |-> perr_classes == perr_bits && perr_bank == word[WF_BANK]
      && perr_bx == word[WF_BX+:BX_W] && perr_orbit == word[WF_ORBIT+:16]
      && perr_scrub == expected_scrub
      && perr_step == (expected_scrub ? STEP_W'(expected_step) : '0));

  a_pass_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> pass_done == (word_valid && expected_scrub && expected_model
      && (&expected_step[DEPTH-2:0])));

  // The step of a scrub crossing has DEPTH bits
  if (DEPTH < MAX_DEPTH) begin : g_step_width
    a_step_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        meta_valid && meta_scrub |-> meta_step[MAX_DEPTH-1:DEPTH] == '0);
  end

  a_pass_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> pass_bank == word[WF_BANK]);

endmodule : etn_decision_sva

bind etn_decision etn_decision_sva #(
    .DEPTH     (DEPTH),
    .CLASSES   (CLASSES),
    .META_IDX_W(MetaIdxW)
) u_etn_decision_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .score_valid     (score.valid),
    .score_tag       (score.tag),
    .score_perr      (score.perr),
    .meta_valid      (meta.valid),
    .meta_tag        (meta.tag),
    .meta_bank       (meta.meta.model_bank),
    .meta_model_valid(meta.meta.model_valid),
    .meta_scrub      (meta.meta.scrub),
    .meta_step       (meta.meta.step),
    .load_we         (load.we),
    .load_section    (load.section),
    .load_bank       (load.bank),
    .threshold_bank  (labels.model_bank),
    .word_valid      (word.valid),
    .word_tag        (word.tag),
    .word            (word.word),
    .prescale        (csr.prescale),
    .prescale_wr     (csr.prescale_wr),
    .perr_valid      (csr.perr_valid),
    .perr_classes    (csr.perr_classes),
    .perr_bank       (csr.perr_bank),
    .perr_scrub      (csr.perr_scrub),
    .perr_step       (csr.perr_step),
    .perr_bx         (csr.perr_bx),
    .perr_orbit      (csr.perr_orbit),
    .pass_done       (csr.pass_done),
    .pass_bank       (csr.pass_bank)
);
