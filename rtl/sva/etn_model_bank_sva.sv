// =============================================================================
// etn_model_bank_sva.sv : bank activation, swap and refusal checks
// =============================================================================

module etn_model_bank_sva
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic orbit,

    // timebase
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic [   BX_W-1:0] bx,
    input logic [ORBIT_W-1:0] orbit_count,

    // registers
    input logic               run,
    input logic               abort_req,
    input logic               load_busy,
    input logic               swap_req,
    input logic               swap_with_load,
    input logic [ORBIT_W-1:0] swap_orbit,
    input logic [ORBIT_W-1:0] swap_orbit_copy,

    // scrub control, step counts and the crossing source
    input logic                          scrub_en,
    input logic [              BX_W-1:0] scrub_first,
    input logic [              BX_W-1:0] scrub_last,
    input logic [MODEL_BANKS*STEP_W-1:0] scrub_step,
    input logic                          play_source,

    // bank state
    input logic                          active,
    input logic                          activating,
    input logic                          swap_pending,
    input swap_cause_e                   swap_cause,
    input logic                          swap_done,
    input logic                          swap_err,
    input logic        [MODEL_BANKS-1:0] reading,

    // loader
    input logic [MODEL_BANKS-1:0] valid,
    input logic                   commit,
    input logic                   commit_bank,

    // crossing bank on the feature and label ports
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic [ TAG_W-1:0] feat_tag,
    input logic              feat_lead,
    input logic              feat_model_bank,
    input logic              feat_scrub,
    input logic [STEP_W-1:0] feat_step,
    input logic              meta_valid,
    input logic [ TAG_W-1:0] meta_tag,
    input logic              meta_model_bank,
    input logic              meta_model_valid,
    input logic              meta_scrub,
    input logic [STEP_W-1:0] meta_step
);

  localparam int ScoreCycle = t_score(DEPTH, ENGINES);
  localparam logic [ORBIT_W-1:0] HalfRange = ORBIT_W'(1) << (ORBIT_W - 1);

  // ---------------------------------------------------------------------------
  // Own view of boundaries, the taken orbit and the crossing banks
  // ---------------------------------------------------------------------------
  logic                              live_q;
  logic                              cycle0;
  logic                              cycle0_q;
  logic                              first_phase;
  logic            [    ORBIT_W-1:0] orbit_count_q;
  logic                              orbit_boundary;
  logic            [    ORBIT_W-1:0] taken_q;
  logic                              due_now;
  logic                              activation_bank_q;
  logic                              activation_made;
  swap_cause_e                       expected_refusal;
  logic            [MODEL_BANKS-1:0] valid_q;
  logic                              active_q;
  logic            [MODEL_BANKS-1:0] reading_q;
  logic                              crossing_bank     [ 1 << TAG_W];
  logic                              crossing_valid    [ 1 << TAG_W];
  longint unsigned                   cycle_q;
  longint unsigned                   last_take_q       [MODEL_BANKS];
  logic            [MODEL_BANKS-1:0] taken_once_q;
  logic            [MODEL_BANKS-1:0] reading_expected;
  logic                              active_valid;
  logic                              shadow_valid;
  logic                              marker_q;

  assign active_valid = valid[active];
  assign shadow_valid = valid[!active];

  // Own view of scrub crossings and steps
  logic                               in_window;
  logic                               scrub_now;
  logic                               scrub_q;
  logic                               load_busy_q;
  logic                               alternate_q;
  logic                               shadow_open;
  logic                               taken_bank;
  logic                               crossing_scrub[1 << TAG_W];
  logic [     STEP_W-1:0]             crossing_step [1 << TAG_W];
  logic [MODEL_BANKS-1:0][STEP_W-1:0] step_q;
  logic [MODEL_BANKS-1:0][STEP_W-1:0] step_expected;

  // The marker acts in the cycle after the pin
  always_ff @(posedge clk) begin
    if (!rst_n) marker_q <= 1'b0;
    else marker_q <= orbit;
  end

  // The lock cycle is cycle 0 of the lock crossing while locked still reads 0
  assign cycle0 = locked ? (phase == '0) : marker_q;
  assign first_phase = locked && (phase == '0);

  // Scrub crossing decided in cycle 0 from the BX port and the source
  assign in_window = (scrub_first <= scrub_last) ? (bx >= scrub_first && bx <= scrub_last) :
      (bx >= scrub_first || bx <= scrub_last);
  assign scrub_now = cycle0 && scrub_en && in_window && !play_source;

  // In cycle 1 the active port shows the bank A of the crossing. It takes the
  // other bank when it scrubs, the other bank was valid and no load was busy
  // in cycle 0, and the alternation bit is set.
  assign shadow_open = valid_q[!active] && !load_busy_q;
  assign taken_bank = active ^ (scrub_q && shadow_open && alternate_q);

  // In phase 0 the orbit count port already shows the new crossing's count
  assign orbit_boundary = first_phase && (orbit_count == orbit_count_q + 1'b1);
  assign due_now = swap_pending && orbit_boundary && ((orbit_count - taken_q) < HalfRange);
  assign activation_made = activating && (!locked || phase == '0);

  always_comb begin
    if (swap_with_load) expected_refusal = SC_WITH_LOAD;
    else if (!locked) expected_refusal = SC_UNLOCKED;
    else if (swap_pending) expected_refusal = SC_PENDING;
    else if (load_busy) expected_refusal = SC_LOAD_BUSY;
    else if (activating) expected_refusal = SC_ACTIVATING;
    else if (!shadow_valid) expected_refusal = SC_NO_SHADOW;
    else expected_refusal = SC_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q            <= 1'b0;
      cycle0_q          <= 1'b0;
      orbit_count_q     <= '0;
      taken_q           <= '0;
      activation_bank_q <= 1'b0;
      valid_q           <= '0;
      active_q          <= 1'b0;
      reading_q         <= '0;
      cycle_q           <= 0;
      taken_once_q      <= '0;
      scrub_q           <= 1'b0;
      load_busy_q       <= 1'b0;
      alternate_q       <= 1'b0;
      step_q            <= '0;
    end else begin
      live_q        <= 1'b1;
      cycle0_q      <= cycle0;
      orbit_count_q <= orbit_count;
      valid_q       <= valid;
      active_q      <= active;
      reading_q     <= reading;
      cycle_q       <= cycle_q + 1;
      scrub_q       <= scrub_now;
      load_busy_q   <= load_busy;
      step_q        <= scrub_step;
      if (swap_req && !swap_pending) taken_q <= swap_orbit;
      if (commit) activation_bank_q <= commit_bank;

      // The bank a crossing took, decided from the state of its cycle 0
      if (cycle0_q) begin
        crossing_bank[xseq]      <= taken_bank;
        crossing_valid[xseq]     <= valid_q[taken_bank];
        crossing_scrub[xseq]     <= scrub_q;
        crossing_step[xseq]      <= scrub_q ? step_q[taken_bank] : '0;
        last_take_q[taken_bank]  <= cycle_q - 1;
        taken_once_q[taken_bank] <= 1'b1;
        if (scrub_q && shadow_open) alternate_q <= !alternate_q;
      end
    end
  end

  // Reading of the cycle before, from the crossings that took each bank
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_expected
    assign reading_expected[b] = (cycle0_q && taken_bank == 1'(b)) ||
        (taken_once_q[b] && (cycle_q - 1 - last_take_q[b] <= longint'(ScoreCycle)));
  end

  // Step of each bank from the one of the cycle before: a commit into the bank
  // clears it, and a scrub crossing of the bank in that cycle advances it,
  // wrapping at DEPTH bits
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_step
    logic commit_here_q;

    always_ff @(posedge clk) begin
      if (!rst_n) commit_here_q <= 1'b0;
      else commit_here_q <= commit && commit_bank == 1'(b);
    end

    assign step_expected[b] = commit_here_q ? '0 :
        (cycle0_q && scrub_q && taken_bank == 1'(b)) ?
        STEP_W'((int'(step_q[b]) + 1) % (1 << DEPTH)) : step_q[b];
  end

  // ---------------------------------------------------------------------------
  // Swap point
  // ---------------------------------------------------------------------------
  a_swap_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(first_phase && bx == '0 && orbit_boundary) |=> !swap_done);

  a_swap_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    due_now |=> !swap_pending && (swap_done || swap_err));

  a_swap_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) !due_now |=> !swap_done);

  a_swap_flips :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |-> active != active_q);

  a_swap_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !swap_req |=> !swap_done || swap_cause == SC_DONE);

  // Without a valid shadow no swap can be pending, so the target cancel of a
  // due swap never happens
  a_pending_shadow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) swap_pending |-> shadow_valid);

  a_taken_orbit_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_req && expected_refusal == SC_NONE |-> swap_orbit_copy == swap_orbit);

  // ---------------------------------------------------------------------------
  // Activation
  // ---------------------------------------------------------------------------
  a_commit_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> commit_bank != active && !activating && !swap_pending);

  a_activation_decided :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> activating == $past(
      !run || !active_valid
  ));

  a_activation_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    activation_made |=> !activating && active == activation_bank_q);

  a_activation_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    activating && !activation_made |=> activating);

  a_activation_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) activating |-> !swap_pending);

  // ---------------------------------------------------------------------------
  // Active bank changes
  // ---------------------------------------------------------------------------
  a_active_change :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) active != $past(
      active
  ) |-> swap_done || $past(
      activation_made
  ));

  a_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(due_now && activation_made));

  // ---------------------------------------------------------------------------
  // Refusals and cancellation
  // ---------------------------------------------------------------------------
  a_refusal_cause :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |=> swap_cause == $past(
      expected_refusal
  ));

  a_refusal_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_req && expected_refusal != SC_NONE |=> swap_err);

  a_refusal_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_req && expected_refusal != SC_NONE && !due_now |=> swap_pending == $past(
      swap_pending
  ));

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_req && expected_refusal == SC_NONE |=> swap_pending && !swap_err && !swap_done);

  a_abort_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_req && swap_pending && !due_now |=> !swap_pending && swap_cause == SC_ABORT && swap_err);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_req && !swap_pending |=> !swap_pending && swap_cause == $past(
      swap_cause
  ) && !swap_err);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !swap_req && !abort_req && !due_now |=> swap_pending == $past(
      swap_pending
  ) && swap_cause == $past(
      swap_cause
  ) && !swap_done && !swap_err);

  // ---------------------------------------------------------------------------
  // Scrub steps
  // ---------------------------------------------------------------------------
  a_step_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> scrub_step == '0);

  a_step_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) scrub_step == step_expected);

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(scrub_step[STEP_W-1:0]) < (1 << DEPTH) && int'(scrub_step[STEP_W+:STEP_W]) < (1 << DEPTH));

  // A scrub crossing of a bank never meets a commit into it
  a_scrub_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |=> !(cycle0_q && scrub_q && taken_bank == $past(
      commit_bank
  )));

  // ---------------------------------------------------------------------------
  // Crossing banks
  // ---------------------------------------------------------------------------
  a_reading :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) reading_q == reading_expected);

  a_meta_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> meta_model_bank == crossing_bank[meta_tag] &&
        meta_model_valid == crossing_valid[meta_tag]);

  a_meta_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> meta_scrub == crossing_scrub[meta_tag] && meta_step == crossing_step[meta_tag]);

  a_feat_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    feat_valid || feat_lead |-> feat_model_bank == crossing_bank[feat_tag]);

  a_feat_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
    feat_valid || feat_lead |-> feat_scrub == crossing_scrub[feat_tag] &&
        feat_step == crossing_step[feat_tag]);

  a_lead_before_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) feat_lead |=> feat_valid && feat_beat == '0);

  a_beat0_after_lead :
  assert property (@(posedge clk) disable iff (!rst_n) !feat_lead |=> !(feat_valid && feat_beat == '0));

endmodule : etn_model_bank_sva

bind etn_event_in etn_model_bank_sva #(
    .ENGINES(ENGINES),
    .DEPTH  (DEPTH)
) u_etn_model_bank_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .orbit           (orbit),
    .locked          (timebase.locked),
    .phase           (timebase.phase),
    .xseq            (timebase.xseq),
    .bx              (csr.bx),
    .orbit_count     (csr.orbit),
    .run             (csr.run),
    .abort_req       (csr.abort_req),
    .load_busy       (csr.load_busy),
    .scrub_en        (csr.scrub_en),
    .scrub_first     (csr.scrub_first),
    .scrub_last      (csr.scrub_last),
    .scrub_step      (csr.scrub_step),
    .play_source     (play.source),
    .swap_req        (model_bank.swap_req),
    .swap_with_load  (model_bank.swap_with_load),
    .swap_orbit      (model_bank.swap_orbit),
    .swap_orbit_copy (swap_orbit_q),
    .active          (model_bank.active),
    .activating      (model_bank.activating),
    .swap_pending    (model_bank.swap_pending),
    .swap_cause      (model_bank.swap_cause),
    .swap_done       (model_bank.swap_done),
    .swap_err        (model_bank.swap_err),
    .reading         (model_bank.reading),
    .valid           (model_bank.valid),
    .commit          (model_bank.commit),
    .commit_bank     (model_bank.commit_bank),
    .feat_valid      (feat.valid),
    .feat_beat       (feat.beat),
    .feat_tag        (feat.tag),
    .feat_lead       (feat.lead),
    .feat_model_bank (feat.model_bank),
    .feat_scrub      (feat.scrub),
    .feat_step       (feat.step),
    .meta_valid      (meta.valid),
    .meta_tag        (meta.tag),
    .meta_model_bank (meta.meta.model_bank),
    .meta_model_valid(meta.meta.model_valid),
    .meta_scrub      (meta.meta.scrub),
    .meta_step       (meta.meta.step)
);
