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
  localparam int HeldW = WF_SEQ;
  localparam int EntryW = TAG_W + HeldW;

  // The RAM slot of a word is the low bits of its tag. A word is read in
  // phase 9 of the crossing before its release, and the next word of its
  // slot arrives Slots crossings after it, which is after that read.
  localparam int SlotW = $clog2(Stages);
  localparam int Slots = 1 << SlotW;

  // Stage read in phase 9 for the release in the next phase 0
  localparam int Peek = (ShiftPhase == XingCycles - 1) ? Stages - 2 : Stages - 1;

  if (Stages > SEQ_WORDS || Stages < 2) begin : g_stage_check
    $error("etn_latency_seq: %0d stages do not fit the word schedule", Stages);
  end

  // ---------------------------------------------------------------------------
  // Word stages
  // ---------------------------------------------------------------------------
  logic              shift;
  logic [Stages-1:0] held_valid;
  logic              unused_inputs;

  assign unused_inputs = ^{timebase.bank, timebase.age, word_in.word[WORD_W-1:HeldW]};
  assign shift = timebase.locked && (timebase.phase == PHASE_W'(ShiftPhase));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else if (shift) begin
      held_valid <= {held_valid[Stages-2:0], word_in.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Held words
  // ---------------------------------------------------------------------------
  logic              release_due;
  logic [ SlotW-1:0] due_slot;
  logic [EntryW-1:0] held_entry;
  logic [ TAG_W-1:0] held_tag;
  logic [ HeldW-1:0] held_bits;

  assign due_slot = SlotW'(timebase.xseq - TAG_W'(ReleaseLag - 1));

  etn_ram_1r1w #(
      .WORDS(Slots),
      .WIDTH(EntryW)
  ) u_held_ram (
      .clk  (clk),
      .we   (shift && word_in.valid),
      .waddr(word_in.tag[SlotW-1:0]),
      .wdata({word_in.tag, word_in.word[HeldW-1:0]}),
      .re   (release_due),
      .raddr(due_slot),
      .rdata(held_entry)
  );

  assign held_tag  = held_entry[HeldW+:TAG_W];
  assign held_bits = held_entry[HeldW-1:0];

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  logic release_q;

  assign release_due = timebase.locked && (timebase.phase == PHASE_W'(XingCycles - 1))
      && held_valid[Peek];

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
  assign word_out.tag   = held_tag;
  assign word_out.word  = {held_tag, held_bits};

  assign csr.trig_valid = word_out.valid;
  assign csr.trig_bits  = held_bits[WF_TRIG+:MAX_CLASSES];

endmodule : etn_latency_seq
