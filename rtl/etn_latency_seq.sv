// =============================================================================
// etn_latency_seq.sv : holds trigger words until their release cycle
// =============================================================================

module etn_latency_seq
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic           clk,
    input logic           rst_n,
          etn_time_if.dst timebase,
          etn_word_if.dst word_in,
          etn_word_if.src word_out,
          etn_csr_if.seq  csr
);

  localparam int XingCycles = XING_CYCLES;
  localparam int TWord = t_word(DEPTH, ENGINES);
  localparam int ReleaseLag = T_RELEASE / XingCycles;

  // Words move one stage per crossing in the phase they arrive in, so the
  // last stage holds crossing n in cycle T_RELEASE of crossing n.
  localparam int ShiftPhase = TWord % XingCycles;
  localparam int Stages = 1 + (T_RELEASE - 1 - TWord) / XingCycles;
  localparam int HeldW = WF_BANK + 1;
  localparam int PadW = WF_SEQ - HeldW;

  // Stage read in phase 9 for the release in the next phase 0
  localparam int Peek = (ShiftPhase == XingCycles - 1) ? Stages - 2 : Stages - 1;

  if (Stages > SEQ_WORDS || Stages < 2) begin : g_stage_check
    $error("etn_latency_seq: %0d stages do not fit the word schedule", Stages);
  end

  // ---------------------------------------------------------------------------
  // Word stages
  // ---------------------------------------------------------------------------
  logic              shift;
  logic              shift_clk;
  logic [Stages-1:0] held_valid;
  logic [ HeldW-1:0] held_bits     [Stages];
  logic [ TAG_W-1:0] held_tag      [Stages];
  logic              unused_inputs;

  assign unused_inputs = ^{timebase.bank, timebase.age, word_in.word[WORD_W-1:HeldW]};
  assign shift = timebase.locked && (timebase.phase == PHASE_W'(ShiftPhase));

  etn_clock_gate u_shift_gate (
      .clk (clk),
      .en  (shift),
      .gclk(shift_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else if (shift) begin
      held_valid <= {held_valid[Stages-2:0], word_in.valid};
    end
  end

  always_ff @(posedge shift_clk) begin
    held_bits[0] <= word_in.word[HeldW-1:0];
    held_tag[0]  <= word_in.tag;
    for (int k = 1; k < Stages; k++) begin
      held_bits[k] <= held_bits[k-1];
      held_tag[k]  <= held_tag[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  logic release_due;
  logic release_q;

  assign release_due = timebase.locked && (timebase.phase == PHASE_W'(XingCycles - 1))
      && held_valid[Peek] && (held_tag[Peek] == timebase.xseq - TAG_W'(ReleaseLag - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_due;
    end
  end

  // trig_valid must read low in a cycle with rst_n low, which the register
  // alone cannot give, so reset gates it directly.
  assign word_out.valid = release_q && rst_n;
  assign word_out.tag   = held_tag[Stages-1];
  assign word_out.word  = {held_tag[Stages-1], PadW'(0), held_bits[Stages-1]};

  assign csr.trig_valid = word_out.valid;
  assign csr.trig_bits  = held_bits[Stages-1][WF_TRIG+:MAX_CLASSES];

endmodule : etn_latency_seq
