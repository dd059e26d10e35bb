// =============================================================================
// etn_m01_decision_miter.sv : decision word against scores outside score valid
// =============================================================================

module etn_m01_decision_miter
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic                                    rst_n,
    input logic                                    score_valid,
    input logic       [                 TAG_W-1:0] score_tag,
    input logic       [   MAX_CLASSES*SCORE_W-1:0] scores_first,
    input logic       [   MAX_CLASSES*SCORE_W-1:0] scores_second,
    input logic       [           MAX_CLASSES-1:0] score_perr,
    input logic                                    meta_valid,
    input logic       [                 TAG_W-1:0] meta_tag,
    input xing_meta_t                              meta_label,
    input logic                                    load_we,
    input logic       [                       2:0] load_section,
    input logic       [                       2:0] load_index,
    input logic                                    load_group,
    input logic       [                 ROW_W-1:0] load_row,
    input logic       [                WORD_W-1:0] load_data,
    input logic                                    load_bank,
    input logic       [MAX_CLASSES*PRESCALE_W-1:0] prescale,
    input logic       [           MAX_CLASSES-1:0] prescale_wr,
    input logic                                    model_ok
);

  // ---------------------------------------------------------------------------
  // Two decisions on one port, the scores differ while score valid is low
  // ---------------------------------------------------------------------------
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_score_if score_first ();
  etn_score_if score_second ();
  etn_meta_if meta ();
  etn_load_if load ();
  etn_csr_if csr_first ();
  etn_csr_if csr_second ();
  etn_word_if word_first ();
  etn_word_if word_second ();

  assign score_first.valid      = score_valid;
  assign score_first.tag        = score_tag;
  assign score_first.scores     = scores_first;
  assign score_first.perr       = score_perr;
  assign score_second.valid     = score_valid;
  assign score_second.tag       = score_tag;
  assign score_second.scores    = scores_second;
  assign score_second.perr      = score_perr;
  assign meta.valid             = meta_valid;
  assign meta.tag               = meta_tag;
  assign meta.meta              = meta_label;
  assign load.we                = load_we;
  assign load.section           = img_section_e'(load_section);
  assign load.index             = load_index;
  assign load.group             = load_group;
  assign load.row               = load_row;
  assign load.data              = load_data;
  assign load.bank              = load_bank;
  assign csr_first.prescale     = prescale;
  assign csr_first.prescale_wr  = prescale_wr;
  assign csr_first.model_ok     = model_ok;
  assign csr_second.prescale    = prescale;
  assign csr_second.prescale_wr = prescale_wr;
  assign csr_second.model_ok    = model_ok;

  etn_decision #(
      .ENGINES(ENGINES),
      .DEPTH  (DEPTH),
      .CLASSES(CLASSES)
  ) u_first (
      .clk  (clk),
      .rst_n(rst_n),
      .score(score_first.dst),
      .meta (meta.dst),
      .load (load.dst),
      .csr  (csr_first.decision),
      .word (word_first.src)
  );

  etn_decision #(
      .ENGINES(ENGINES),
      .DEPTH  (DEPTH),
      .CLASSES(CLASSES)
  ) u_second (
      .clk  (clk),
      .rst_n(rst_n),
      .score(score_second.dst),
      .meta (meta.dst),
      .load (load.dst),
      .csr  (csr_second.decision),
      .word (word_second.src)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (!score_valid || scores_first == scores_second);
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (word_first.valid == word_second.valid);
    assert (word_first.tag == word_second.tag);
    assert (word_first.word == word_second.word);
    assert (csr_first.perr_valid == csr_second.perr_valid);
    assert (csr_first.perr_classes == csr_second.perr_classes);
    assert (csr_first.perr_bank == csr_second.perr_bank);
    assert (csr_first.perr_scrub == csr_second.perr_scrub);
    assert (csr_first.perr_step == csr_second.perr_step);
    assert (csr_first.perr_bx == csr_second.perr_bx);
    assert (csr_first.perr_orbit == csr_second.perr_orbit);
    assert (csr_first.pass_done == csr_second.pass_done);
    assert (csr_first.pass_bank == csr_second.pass_bank);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state, and equal state for the induction step
  // ---------------------------------------------------------------------------
  always_comb begin
    if (first) begin
      assume (word_first.valid == word_second.valid);
      assume (word_first.word == word_second.word);
      assume (u_first.u_word_gate.en_latched == u_second.u_word_gate.en_latched);
      assume (u_first.u_label_ram.words == u_second.u_label_ram.words);
      assume (u_first.u_label_ram.rdata == u_second.u_label_ram.rdata);
      assume (u_first.u_threshold_ram.words == u_second.u_threshold_ram.words);
      assume (u_first.u_threshold_ram.rdata == u_second.u_threshold_ram.rdata);
      assume (u_first.perr_valid == u_second.perr_valid);
      assume (u_first.pass_done == u_second.pass_done);
      assume (u_first.scrub == u_second.scrub);
      assume (u_first.step == u_second.step);
    end
    assert (u_first.u_word_gate.en_latched == u_second.u_word_gate.en_latched);
    assert (u_first.u_label_ram.words == u_second.u_label_ram.words);
    assert (u_first.u_label_ram.rdata == u_second.u_label_ram.rdata);
    assert (u_first.u_threshold_ram.words == u_second.u_threshold_ram.words);
    assert (u_first.u_threshold_ram.rdata == u_second.u_threshold_ram.rdata);
    assert (u_first.perr_valid == u_second.perr_valid);
    assert (u_first.pass_done == u_second.pass_done);
    assert (u_first.scrub == u_second.scrub);
    assert (u_first.step == u_second.step);
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    always_comb begin
      if (first) assume (u_first.g_class[c].g_used.count == u_second.g_class[c].g_used.count);
      assert (u_first.g_class[c].g_used.count == u_second.g_class[c].g_used.count);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // differed is a formal initial value and marks a trace in which the scores
  // differed while score valid was low
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!first && !score_valid && scores_first != scores_second) differed <= 1'b1;
  end

  always_comb begin
    cover (differed && word_first.valid);
  end

endmodule : etn_m01_decision_miter
