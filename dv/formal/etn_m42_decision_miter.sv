// =============================================================================
// etn_m42_decision_miter.sv : decision against itself, bank free without write
// =============================================================================

// Part (b) of the m42 proof for etn_decision, the reader of load.bank in the
// write and read ports of its threshold RAM. Two copies get the same score,
// label, row-write and register ports, except that their load.bank inputs are
// free and may differ while load.we is low. Every output and every register
// and clock gate latch of the two copies is equal in every cycle, and each
// RAM pair keeps the pin rules of the RAM lemma.
`include "etn_m42_pair.svh"

module etn_m42_decision_miter
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic                                    rst_n,
    input logic                                    score_valid,
    input logic       [                 TAG_W-1:0] score_tag,
    input logic       [   MAX_CLASSES*SCORE_W-1:0] scores,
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
    input logic                                    bank_first,
    input logic                                    bank_free,
    input logic       [MAX_CLASSES*PRESCALE_W-1:0] prescale,
    input logic       [           MAX_CLASSES-1:0] prescale_wr,
    input logic                                    model_ok
);

  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_score_if score ();
  etn_meta_if meta ();
  etn_load_if load_first ();
  etn_load_if load_second ();
  etn_csr_if csr_first ();
  etn_csr_if csr_second ();
  etn_word_if word_first ();
  etn_word_if word_second ();

  assign score.valid            = score_valid;
  assign score.tag              = score_tag;
  assign score.scores           = scores;
  assign score.perr             = score_perr;
  assign meta.valid             = meta_valid;
  assign meta.tag               = meta_tag;
  assign meta.meta              = meta_label;
  assign load_first.we          = load_we;
  assign load_first.section     = img_section_e'(load_section);
  assign load_first.index       = load_index;
  assign load_first.group       = load_group;
  assign load_first.row         = load_row;
  assign load_first.data        = load_data;
  assign load_first.bank        = bank_first;
  assign load_second.we         = load_we;
  assign load_second.section    = img_section_e'(load_section);
  assign load_second.index      = load_index;
  assign load_second.group      = load_group;
  assign load_second.row        = load_row;
  assign load_second.data       = load_data;

  // The second copy takes the bank of the first while load.we is high, as
  // the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  assign load_second.bank       = load_we ? bank_first : bank_free;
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
      .score(score.dst),
      .meta (meta.dst),
      .load (load_first.dst),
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
      .score(score.dst),
      .meta (meta.dst),
      .load (load_second.dst),
      .csr  (csr_second.decision),
      .word (word_second.src)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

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
  // Same power-up state, and equal state in every cycle
  // ---------------------------------------------------------------------------
  logic [CLASSES-1:0] same_count;
  logic               same_state;

  `M42_PAIR_1R1W(u_first.u_label_ram, u_second.u_label_ram)
  `M42_PAIR_1R1W(u_first.u_threshold_ram, u_second.u_threshold_ram)

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    assign same_count[c] = (u_first.g_class[c].g_used.count == u_second.g_class[c].g_used.count);
  end

  assign same_state = (same_count == '1) &&
      (u_first.u_word_gate.en_latched == u_second.u_word_gate.en_latched) &&
      (word_first.word == word_second.word) && (word_first.valid == word_second.valid) &&
      (u_first.perr_valid == u_second.perr_valid) && (u_first.pass_done == u_second.pass_done) &&
      (u_first.scrub == u_second.scrub) && (u_first.step == u_second.step);

  always_comb begin
    if (first) assume (same_state);
    assert (same_state);
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // differed is a formal initial value and marks a trace in which the two
  // banks differed without a write
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!load_we && bank_first != bank_free) differed <= 1'b1;
  end

  always_comb begin
    if (!first) cover (differed && u_first.threshold_we);
  end

endmodule : etn_m42_decision_miter
