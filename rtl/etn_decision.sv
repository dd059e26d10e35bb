// =============================================================================
// etn_decision.sv : class bits, masks, prescale and trigger word
// =============================================================================

module etn_decision
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic               clk,
    input logic               rst_n,
          etn_score_if.dst    score,
          etn_meta_if.dst     meta,
          etn_load_if.dst     load,
          etn_csr_if.decision csr,
          etn_word_if.src     word
);

  localparam int XingCycles = XING_CYCLES;
  localparam int TScore = t_score(DEPTH, ENGINES);

  // Crossings whose labels are alive at once. The entry of crossing n may be
  // rewritten by a later crossing at the end of its decision cycle, which is
  // safe because the entry is read within that cycle.
  localparam int MetaAlive = (TScore - T_META + XingCycles - 1) / XingCycles;
  localparam int MetaIdxW = $clog2(MetaAlive);
  localparam int MetaSlots = 1 << MetaIdxW;

  // ---------------------------------------------------------------------------
  // Thresholds of both banks
  // ---------------------------------------------------------------------------
  logic               threshold_we;
  logic [SCORE_W-1:0] threshold_set[MODEL_BANKS][CLASSES];

  logic               unused_load;

  assign threshold_we = load.we && (load.section == SEC_CONST1);
  assign unused_load  = ^{load.index, load.group, load.row};

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
    logic               threshold_clk;
    logic [SCORE_W-1:0] threshold     [CLASSES];

    etn_clock_gate u_threshold_gate (
        .clk (clk),
        .en  (threshold_we && (load.bank == 1'(b))),
        .gclk(threshold_clk)
    );

    always_ff @(posedge threshold_clk) begin
      for (int c = 0; c < CLASSES; c++) begin
        threshold[c] <= load.data[CONST_THRESH+SCORE_W*c+:SCORE_W];
      end
    end

    assign threshold_set[b] = threshold;
  end

  // ---------------------------------------------------------------------------
  // Crossing labels
  // ---------------------------------------------------------------------------
  xing_meta_t meta_table [MetaSlots];
  xing_meta_t labels;
  logic       unused_tag;

  assign unused_tag = ^{meta.tag[TAG_W-1:MetaIdxW], score.tag[TAG_W-1:MetaIdxW]};

  for (genvar i = 0; i < MetaSlots; i++) begin : g_meta
    logic       entry_we;
    logic       entry_clk;
    xing_meta_t entry;

    assign entry_we = meta.valid && (meta.tag[MetaIdxW-1:0] == MetaIdxW'(i));

    etn_clock_gate u_gate (
        .clk (clk),
        .en  (entry_we),
        .gclk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry <= meta.meta;
    end

    assign meta_table[i] = entry;
  end

  // The tag of the deciding crossing is stable from two cycles before score
  // valid, so the entry select is taken one-hot from a register, one AND-OR
  // cell a bit.
  logic [MetaSlots-1:0] label_hot;

  always_ff @(posedge clk) begin
    label_hot <= MetaSlots'(1) << score.tag[MetaIdxW-1:0];
  end

  always_comb begin
    labels = '0;
    for (int i = 0; i < MetaSlots; i++) begin
      labels = labels | ({$bits(xing_meta_t) {label_hot[i]}} & meta_table[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Thresholds of the crossing's bank
  // ---------------------------------------------------------------------------
  logic [MODEL_BANKS-1:0] decide_bank;
  logic [    SCORE_W-1:0] threshold   [CLASSES];
  logic                   unused_csr;

  // The labels of the deciding crossing are already stable a cycle before
  // score.valid, so the one-hot bank select is taken from a register to keep
  // the table lookup out of the compare path.
  always_ff @(posedge clk) begin
    decide_bank <= MODEL_BANKS'(1) << labels.model_bank;
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      threshold[c] = '0;
      for (int b = 0; b < MODEL_BANKS; b++) begin
        threshold[c] = threshold[c] | ({SCORE_W{decide_bank[b]}} & threshold_set[b][c]);
      end
    end
  end

  assign unused_csr = csr.model_ok;

  // ---------------------------------------------------------------------------
  // Class bits and prescale
  // ---------------------------------------------------------------------------
  logic                   unmasked;
  logic [MAX_CLASSES-1:0] class_bits;
  logic [MAX_CLASSES-1:0] trig_bits;

  assign unmasked = labels.run && (labels.status == EV_VALID) && labels.model_valid;

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    if (c < CLASSES) begin : g_used
      logic [   SCORE_W-1:0] class_score;
      logic [PRESCALE_W-1:0] prescale;
      logic [PRESCALE_W-1:0] count;
      logic                  enabled;
      logic                  reached;
      logic                  candidate;
      logic                  at_threshold;
      logic                  score_bit;
      logic                  threshold_bit;

      assign class_score = score.scores[SCORE_W*c+:SCORE_W];

      // Signed compare as a chain from the least significant bit, with the
      // sign bits flipped, and a tie sets the bit
      always_comb begin
        at_threshold = 1'b1;
        for (int i = 0; i < SCORE_W; i++) begin
          score_bit = class_score[i] ^ (i == SCORE_W - 1);
          threshold_bit = threshold[c][i] ^ (i == SCORE_W - 1);
          at_threshold  = (score_bit && !threshold_bit) || ((score_bit == threshold_bit) && at_threshold);
        end
      end

      assign class_bits[c] = at_threshold;

      assign prescale      = csr.prescale[PRESCALE_W*c+:PRESCALE_W];
      assign enabled       = (prescale != '0);
      assign reached       = (count + 1'b1 == prescale);
      assign candidate     = score.valid && unmasked && class_bits[c];
      assign trig_bits[c]  = candidate && enabled && reached;

      // A PRESCALE write clears the count after a candidate of the same cycle
      // has used the old value and count.
      always_ff @(posedge clk) begin
        if (!rst_n || csr.prescale_wr[c]) begin
          count <= '0;
        end else if (candidate && enabled) begin
          count <= reached ? '0 : count + 1'b1;
        end
      end
    end else begin : g_unused
      logic unused_prescale;

      assign unused_prescale = ^{csr.prescale[PRESCALE_W*c+:PRESCALE_W], csr.prescale_wr[c]};
      assign class_bits[c]   = 1'b0;
      assign trig_bits[c]    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger word
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] word_next;
  logic              word_clk;

  always_comb begin
    word_next = '0;
    for (int c = 0; c < CLASSES; c++) begin
      word_next[WF_SCORE+SCORE_W*c+:SCORE_W] = score.scores[SCORE_W*c+:SCORE_W];
    end
    word_next[WF_CLASS+:MAX_CLASSES]         = class_bits;
    word_next[WF_TRIG+:MAX_CLASSES]          = trig_bits;
    word_next[WF_BX+:BX_W]                   = labels.bx;
    word_next[WF_ORBIT+:$bits(labels.orbit)] = labels.orbit;
    word_next[WF_STATUS+:$bits(ev_status_e)] = labels.status;
    word_next[WF_PLAYBACK]                   = labels.playback;
    word_next[WF_RUN]                        = labels.run;
    word_next[WF_MODEL]                      = labels.model_valid;
    word_next[WF_ORBITERR]                   = labels.orbit_err;
    word_next[WF_BANK]                       = labels.model_bank;
    word_next[WF_SEQ+:TAG_W]                 = score.tag;
  end

  etn_clock_gate u_word_gate (
      .clk (clk),
      .en  (score.valid),
      .gclk(word_clk)
  );

  always_ff @(posedge word_clk) begin
    word.word <= word_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word.valid <= 1'b0;
    end else begin
      word.valid <= score.valid;
    end
  end

  assign word.tag = word.word[WF_SEQ+:TAG_W];

endmodule : etn_decision
