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
  // after the entry was read.
  localparam int MetaAlive = (TScore - T_META + XingCycles - 1) / XingCycles;
  localparam int MetaIdxW = $clog2(MetaAlive);
  localparam int MetaSlots = 1 << MetaIdxW;
  localparam int MetaW = $bits(xing_meta_t);
  localparam int ThresholdW = SCORE_W * CLASSES;

  // ---------------------------------------------------------------------------
  // Crossing labels
  // ---------------------------------------------------------------------------
  // The tag of the deciding crossing is stable from two cycles before score
  // valid. The label RAM is read every cycle, so its read data holds the
  // labels of that crossing from the cycle before score valid on. A read of
  // the entry written in the same cycle is skipped, because the macro does
  // not define its data. That happens only in the decision cycle, after the
  // labels were read.
  xing_meta_t labels;
  logic       label_read;
  logic       unused_tag;

  assign label_read = !(meta.valid && (meta.tag[MetaIdxW-1:0] == score.tag[MetaIdxW-1:0]));
  assign unused_tag = ^{meta.tag[TAG_W-1:MetaIdxW], score.tag[TAG_W-1:MetaIdxW]};

  etn_ram_1r1w #(
      .WORDS(MetaSlots),
      .WIDTH(MetaW)
  ) u_label_ram (
      .clk  (clk),
      .we   (meta.valid),
      .waddr(meta.tag[MetaIdxW-1:0]),
      .wdata(meta.meta),
      .re   (label_read),
      .raddr(score.tag[MetaIdxW-1:0]),
      .rdata(labels)
  );

  // ---------------------------------------------------------------------------
  // Thresholds of both banks
  // ---------------------------------------------------------------------------
  // The threshold RAM is read with the bank of the labels, one cycle behind
  // them, so the thresholds of the deciding crossing are read out in its
  // score valid cycle. A bank is written only after the threshold compare of
  // its last crossing in flight, and a read of the bank being written is
  // skipped.
  logic                  threshold_we;
  logic                  threshold_read;
  logic [ThresholdW-1:0] threshold_word;
  logic [   SCORE_W-1:0] threshold      [CLASSES];
  logic                  unused_load;
  logic                  unused_csr;

  assign threshold_we   = load.we && (load.section == SEC_CONST1);
  assign threshold_read = !(threshold_we && (load.bank == labels.model_bank));
  assign unused_load    = ^{load.index, load.group, load.row};
  assign unused_csr     = csr.model_ok;

  etn_ram_1r1w #(
      .WORDS(MODEL_BANKS),
      .WIDTH(ThresholdW)
  ) u_threshold_ram (
      .clk  (clk),
      .we   (threshold_we),
      .waddr(load.bank),
      .wdata(load.data[CONST_THRESH+:ThresholdW]),
      .re   (threshold_read),
      .raddr(labels.model_bank),
      .rdata(threshold_word)
  );

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      threshold[c] = threshold_word[SCORE_W*c+:SCORE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Class bits and prescale
  // ---------------------------------------------------------------------------
  logic                   unmasked;
  logic [MAX_CLASSES-1:0] class_bits;
  logic [MAX_CLASSES-1:0] trig_bits;
  logic [MAX_CLASSES-1:0] perr;

  assign unmasked = labels.run && (labels.status == EV_VALID) && labels.model_valid;

  // Failures of an invalid bank are not reported
  assign perr     = score.perr & {MAX_CLASSES{labels.model_valid}};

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
      assign candidate     = score.valid && unmasked && class_bits[c] && !perr[c];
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
    word_next[WF_PERR+:MAX_CLASSES]          = perr;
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

  // ---------------------------------------------------------------------------
  // Parity failure and pass reports
  // ---------------------------------------------------------------------------
  // The report is taken from the word register, which loads in the decision
  // cycle, so only the scrub flag and step need flops of their own.
  logic             perr_valid;
  logic             pass_done;
  logic             scrub;
  logic [DEPTH-1:0] step;
  logic             pass_last;

  assign pass_last = &labels.step[DEPTH-2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perr_valid <= 1'b0;
      pass_done  <= 1'b0;
    end else begin
      perr_valid <= score.valid && (perr != '0);
      pass_done  <= score.valid && labels.scrub && labels.model_valid && pass_last;
    end
  end

  always_ff @(posedge word_clk) begin
    scrub <= labels.scrub;
    step  <= labels.scrub ? labels.step[DEPTH-1:0] : '0;
  end

  assign csr.perr_valid   = perr_valid;
  assign csr.perr_classes = word.word[WF_PERR+:MAX_CLASSES];
  assign csr.perr_bank    = word.word[WF_BANK];
  assign csr.perr_scrub   = scrub;
  assign csr.perr_step    = STEP_W'(step);
  assign csr.perr_bx      = word.word[WF_BX+:BX_W];
  assign csr.perr_orbit   = word.word[WF_ORBIT+:16];
  assign csr.pass_done    = pass_done;
  assign csr.pass_bank    = word.word[WF_BANK];

endmodule : etn_decision
