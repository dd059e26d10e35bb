// =============================================================================
// etn_decision_sva.sv : word per score, label lifetime and field checks
// =============================================================================

module etn_decision_sva
  import etn_pkg::*;
#(
    parameter int CLASSES    = DEF_CLASSES,
    parameter int META_IDX_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      score_valid,
    input logic         [ TAG_W-1:0] score_tag,
    input logic                      meta_valid,
    input logic         [ TAG_W-1:0] meta_tag,
    input logic                      meta_bank,
    input logic                      meta_model_valid,
    input logic                      load_we,
    input img_section_e              load_section,
    input logic                      load_bank,
    input logic                      threshold_bank,
    input logic                      word_valid,
    input logic         [ TAG_W-1:0] word_tag,
    input logic         [WORD_W-1:0] word
);

  localparam int MetaSlots = 1 << META_IDX_W;
  localparam int StatusW = $bits(ev_status_e);

  logic                   unmasked;
  logic [MAX_CLASSES-1:0] class_bits;
  logic [MAX_CLASSES-1:0] trig_bits;
  logic                   past_valid;
  logic                   past_valid2;
  logic                   prev_score_valid;
  logic [      TAG_W-1:0] prev_score_tag;
  logic [      TAG_W-1:0] prev_score_tag2;

  assign class_bits = word[WF_CLASS+:MAX_CLASSES];
  assign trig_bits  = word[WF_TRIG+:MAX_CLASSES];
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

  a_spare_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> word[WF_SEQ-1:WF_BANK+1] == '0);

  // ---------------------------------------------------------------------------
  // Model bank of the crossing
  // ---------------------------------------------------------------------------
  logic score_bank;
  logic expected_bank;
  logic expected_model;

  assign score_bank = shadow_bank[score_tag[META_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (score_valid) begin
      expected_bank  <= score_bank;
      expected_model <= shadow_model[score_tag[META_IDX_W-1:0]];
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
        && word[WF_SCORE+SCORE_W*MAX_CLASSES-1:WF_SCORE+SCORE_W*CLASSES] == '0);
  end

endmodule : etn_decision_sva

bind etn_decision etn_decision_sva #(
    .CLASSES   (CLASSES),
    .META_IDX_W(MetaIdxW)
) u_etn_decision_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .score_valid     (score.valid),
    .score_tag       (score.tag),
    .meta_valid      (meta.valid),
    .meta_tag        (meta.tag),
    .meta_bank       (meta.meta.model_bank),
    .meta_model_valid(meta.meta.model_valid),
    .load_we         (load.we),
    .load_section    (load.section),
    .load_bank       (load.bank),
    .threshold_bank  (labels.model_bank),
    .word_valid      (word.valid),
    .word_tag        (word.tag),
    .word            (word.word)
);
