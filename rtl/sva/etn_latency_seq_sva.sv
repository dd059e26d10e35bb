// =============================================================================
// etn_latency_seq_sva.sv : constant release latency and occupancy checks
// =============================================================================

module etn_latency_seq_sva
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic               clk,
    input logic               rst_n,
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic               in_valid,
    input logic [  TAG_W-1:0] in_tag,
    input logic               out_valid,
    input logic [  TAG_W-1:0] out_tag,
    input logic               trig_valid
);

  localparam int XingCycles = XING_CYCLES;
  localparam int TWord = t_word(DEPTH, ENGINES);
  localparam int ArrivePhase = TWord % XingCycles;
  localparam int ArriveLag = TWord / XingCycles;
  localparam int ReleaseLag = T_RELEASE / XingCycles;
  localparam int Tags = 1 << TAG_W;
  localparam int HeldW = $clog2(Tags + 1);

  // ---------------------------------------------------------------------------
  // Words waiting for release
  // ---------------------------------------------------------------------------
  logic [ Tags-1:0] pending;
  logic [HeldW-1:0] held;
  logic [TAG_W-1:0] due_tag;
  logic             due_cycle;
  logic             due;

  assign due_tag   = xseq - TAG_W'(ReleaseLag);
  assign due_cycle = locked && (phase == '0);
  assign due       = due_cycle && pending[due_tag];

  // A word is retired at its release cycle whether or not it left, so a
  // missed release is reported once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      held    <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if ((in_valid && in_tag == TAG_W'(t)) || (pending[t] && !(due_cycle && due_tag == TAG_W'(t)))) begin
          pending[t] <= 1'b1;
        end else begin
          pending[t] <= 1'b0;
        end
      end
      held <= held + HeldW'(in_valid) - HeldW'(due);
    end
  end

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Input schedule
  // ---------------------------------------------------------------------------
  a_input_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> locked && phase == PHASE_W'(ArrivePhase) && in_tag == xseq - TAG_W'(ArriveLag));

  a_input_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !pending[in_tag]);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HeldW'(SEQ_WORDS));

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  a_release_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) due_cycle |-> out_valid == pending[due_tag]);

  a_release_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> due_cycle && out_tag == due_tag);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pending[out_tag]);

  a_rate_mirror :
  assert property (@(posedge clk) trig_valid == out_valid);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

`else
  // ---------------------------------------------------------------------------
  // Timebase and word schedule for the proof
  // ---------------------------------------------------------------------------
  logic               init_done = 1'b0;
  logic               prev_locked;
  logic [PHASE_W-1:0] prev_phase;
  logic [  TAG_W-1:0] prev_xseq;

  always_ff @(posedge clk) begin
    init_done   <= 1'b1;
    prev_locked <= locked && rst_n;
    prev_phase  <= phase;
    prev_xseq   <= xseq;
  end

  always_comb begin
    if (!init_done) assume (!rst_n);
    if (!rst_n || !prev_locked) assume (phase == '0 && xseq == '0);
    if (!rst_n) assume (!locked);
    if (rst_n && prev_locked) assume (locked);
    if (rst_n && prev_locked && prev_phase != PHASE_W'(XingCycles - 1)) begin
      assume (phase == prev_phase + 1'b1 && xseq == prev_xseq);
    end
    if (rst_n && prev_locked && prev_phase == PHASE_W'(XingCycles - 1)) begin
      assume (phase == '0 && xseq == prev_xseq + 1'b1);
    end
    assume (!in_valid || (locked && phase == PHASE_W'(ArrivePhase)
        && in_tag == xseq - TAG_W'(ArriveLag)));
  end

  // Constant latency and occupancy as single expressions for the proof
  always_ff @(posedge clk) begin
    f_constant_latency : assert (!rst_n || out_valid == due);
    f_occupancy : assert (!rst_n || held <= HeldW'(SEQ_WORDS));
  end
`endif

endmodule : etn_latency_seq_sva

bind etn_latency_seq etn_latency_seq_sva #(
    .ENGINES(ENGINES),
    .DEPTH  (DEPTH)
) u_etn_latency_seq_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .locked    (timebase.locked),
    .phase     (timebase.phase),
    .xseq      (timebase.xseq),
    .in_valid  (word_in.valid),
    .in_tag    (word_in.tag),
    .out_valid (word_out.valid),
    .out_tag   (word_out.tag),
    .trig_valid(csr.trig_valid)
);
