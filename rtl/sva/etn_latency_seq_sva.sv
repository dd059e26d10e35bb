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

  // ---------------------------------------------------------------------------
  // Arrivals by crossing
  // ---------------------------------------------------------------------------
  // Bit i of arrived_line is set when a word arrived in crossing xseq - 1 - i.
  // The word of crossing n arrives in crossing n + ArriveLag and is due at
  // phase 0 of crossing n + ReleaseLag.
  localparam int Lines = ReleaseLag - ArriveLag;

  logic             arrived;
  logic [Lines-1:0] arrived_line;
  logic             crossing_end;
  logic             expected;

  assign crossing_end = locked && (phase == PHASE_W'(XingCycles - 1));
  assign expected     = due_cycle && arrived_line[Lines-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived      <= 1'b0;
      arrived_line <= '0;
    end else if (crossing_end) begin
      arrived      <= 1'b0;
      arrived_line <= {arrived_line[Lines-2:0], arrived || in_valid};
    end else if (in_valid) begin
      arrived <= 1'b1;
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

  a_release_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expected);

  a_rate_mirror :
  assert property (@(posedge clk) trig_valid == out_valid);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

`else
  // ---------------------------------------------------------------------------
  // Timebase and word schedule for the proof
  // ---------------------------------------------------------------------------
  // The timebase follows etn_event_in. It reads unlocked, phase 0 and crossing
  // 0 from the cycle after a reset cycle until lock, and lock may come at any
  // phase and crossing. The proof clock toggles every solver step and the
  // flops take their inputs in the step before a rising edge, so the rules
  // bind the inputs in that step only.
  logic               init_done = 1'b0;
  logic               prev_rst_n;
  logic               prev_locked;
  logic [PHASE_W-1:0] prev_phase;
  logic [  TAG_W-1:0] prev_xseq;
  logic               running;

  always_ff @(posedge clk) begin
    init_done   <= 1'b1;
    prev_rst_n  <= rst_n;
    prev_locked <= locked;
    prev_phase  <= phase;
    prev_xseq   <= xseq;
  end

  assign running = init_done && prev_rst_n && prev_locked;

  always_comb begin
    if (!clk) begin
      if (!init_done) assume (!rst_n);
      if (!init_done || !prev_rst_n) assume (!locked);
      if (!locked) assume (phase == '0 && xseq == '0);
      assume (phase <= PHASE_W'(XingCycles - 1));
      if (running) assume (locked);
      if (running && prev_phase != PHASE_W'(XingCycles - 1)) begin
        assume (phase == prev_phase + 1'b1 && xseq == prev_xseq);
      end
      if (running && prev_phase == PHASE_W'(XingCycles - 1)) begin
        assume (phase == '0 && xseq == prev_xseq + 1'b1);
      end
      assume (!in_valid || (locked && phase == PHASE_W'(ArrivePhase)
          && in_tag == xseq - TAG_W'(ArriveLag)));
    end
  end

  // Release as single expressions
  always_ff @(posedge clk) begin
    f_release_schedule : assert (!rst_n || out_valid == expected);
    f_release_tag : assert (!out_valid || out_tag == due_tag);
    f_rate_mirror : assert (trig_valid == out_valid);
    f_release_seen : cover (rst_n && out_valid);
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
