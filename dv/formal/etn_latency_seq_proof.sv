// =============================================================================
// etn_latency_seq_proof.sv : sequencer alone with a free timebase and words
// =============================================================================

// The bound checker etn_latency_seq_sva, read with FORMAL defined, holds the
// timebase and word arrival rules and the release properties. The stage
// invariants below let the induction close in a few cycles. The held words
// are read from etn_ram_1r1w_words, whose words are visible flops.
module etn_latency_seq_proof
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic               rst_n,
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic [ BANK_W-1:0] bank,
    input logic [  AGE_W-1:0] age,
    input logic               in_valid,
    input logic [  TAG_W-1:0] in_tag,
    input logic [ WORD_W-1:0] in_word
);

  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_time_if timebase ();
  etn_word_if word_in ();
  etn_word_if word_out ();
  etn_csr_if csr ();

  assign timebase.locked = locked;
  assign timebase.phase  = phase;
  assign timebase.xseq   = xseq;
  assign timebase.bank   = bank;
  assign timebase.age    = age;

  assign word_in.valid   = in_valid;
  assign word_in.tag     = in_tag;
  assign word_in.word    = in_word;

  etn_latency_seq #(
      .ENGINES(ENGINES),
      .DEPTH  (DEPTH)
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .word_in (word_in.dst),
      .word_out(word_out.src),
      .csr     (csr.seq)
  );

  // ---------------------------------------------------------------------------
  // Stage invariants
  // ---------------------------------------------------------------------------
  localparam int TWord = t_word(DEPTH, ENGINES);
  localparam int ShiftPhase = TWord % XING_CYCLES;
  localparam int ArriveLag = TWord / XING_CYCLES;
  localparam int ReleaseLag = T_RELEASE / XING_CYCLES;
  localparam int Stages = 1 + (T_RELEASE - 1 - TWord) / XING_CYCLES;
  localparam int SlotW = $clog2(Stages);
  localparam int HeldW = WF_SEQ;

  logic                         settled = 1'b0;
  logic                         shifted;
  logic [Stages-1:0]            line;
  logic [Stages-1:0]            expect_valid;
  logic [Stages-1:0][TAG_W-1:0] expect_tag;
  logic [Stages-1:0][TAG_W-1:0] slot_tag;

  always_ff @(posedge clk) begin
    settled <= 1'b1;
  end

  // Stage 0 takes the word of this crossing at the end of the shift phase
  assign shifted = phase > PHASE_W'(ShiftPhase);
  assign line    = u_seq.u_etn_latency_seq_sva.arrived_line;

  always_comb begin
    for (int k = 0; k < Stages; k++) begin
      if (shifted) begin
        expect_valid[k] = (k == 0) ? u_seq.u_etn_latency_seq_sva.arrived : line[(k>0)?k-1 : 0];
        expect_tag[k]   = xseq - TAG_W'(k + ArriveLag);
      end else begin
        expect_valid[k] = line[k];
        expect_tag[k]   = xseq - TAG_W'(k + 1 + ArriveLag);
      end
      slot_tag[k] = u_seq.u_held_ram.words[expect_tag[k][SlotW-1:0]][HeldW+:TAG_W];
    end
  end

  always_comb begin
    if (!clk && settled && !locked) begin
      assert (u_seq.held_valid == '0);
      assert (line == '0);
      assert (!u_seq.u_etn_latency_seq_sva.arrived);
    end
    if (!clk && settled && locked) begin
      assert (shifted || !u_seq.u_etn_latency_seq_sva.arrived);
      for (int k = 0; k < Stages; k++) begin
        assert (u_seq.held_valid[k] == expect_valid[k]);
        assert (!u_seq.held_valid[k] || slot_tag[k] == expect_tag[k]);
      end
      if (phase == '0 && u_seq.release_q) begin
        assert (u_seq.held_tag == xseq - TAG_W'(ReleaseLag));
      end
    end
  end

endmodule : etn_latency_seq_proof
