// =============================================================================
// etn_m42_event_in_miter.sv : event input against itself, commit bank free
// =============================================================================

// Part (b) of the m42 proof for etn_event_in, the reader of commit_bank in its
// activation bank and scrub step counts. Two copies get the same stream,
// marker, register, playback and bank ports, except that their commit_bank
// inputs are free and may differ while commit is low. Every output and every register and clock gate
// latch of the two copies is equal in every cycle, and the RAM pair keeps the
// pin rules of the RAM lemma.
`include "etn_m42_pair.svh"

module etn_m42_event_in_miter
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH
) (
    input logic rst_n,

    // marker and stream
    input logic              orbit,
    input logic              s_axis_tvalid,
    input logic [WORD_W-1:0] s_axis_tdata,
    input logic              s_axis_tuser,
    input logic              s_axis_tlast,

    // registers
    input logic            run,
    input logic [BX_W-1:0] orbit_len,
    input logic            abort_req,
    input logic            load_busy,
    input logic            scrub_en,
    input logic [BX_W-1:0] scrub_first,
    input logic [BX_W-1:0] scrub_last,

    // playback
    input logic                          play_source,
    input logic                          play_line_ok,
    input logic [       1:0]             play_bank,
    input logic [BEAT_W-1:0]             play_beat,
    input logic [       1:0][WORD_W-1:0] play_data,

    // bank commands and loader state, and a free commit bank for the second
    // copy
    input logic                   swap_req,
    input logic                   swap_with_load,
    input logic [    ORBIT_W-1:0] swap_orbit,
    input logic [MODEL_BANKS-1:0] valid,
    input logic                   commit,
    input logic                   commit_bank_first,
    input logic                   commit_bank_free
);

  localparam int BufWords = 2 * beats_of(FEATURES);

  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_first ();
  etn_csr_if csr_second ();
  etn_play_if play_first ();
  etn_play_if play_second ();
  etn_time_if time_first ();
  etn_time_if time_second ();
  etn_feat_if feat_first ();
  etn_feat_if feat_second ();
  etn_meta_if meta_first ();
  etn_meta_if meta_second ();
  etn_model_bank_if bank_first ();
  etn_model_bank_if bank_second ();

  assign csr_first.run              = run;
  assign csr_first.orbit_len        = orbit_len;
  assign csr_first.abort_req        = abort_req;
  assign csr_first.load_busy        = load_busy;
  assign csr_first.scrub_en         = scrub_en;
  assign csr_first.scrub_first      = scrub_first;
  assign csr_first.scrub_last       = scrub_last;
  assign csr_second.run             = run;
  assign csr_second.orbit_len       = orbit_len;
  assign csr_second.abort_req       = abort_req;
  assign csr_second.load_busy       = load_busy;
  assign csr_second.scrub_en        = scrub_en;
  assign csr_second.scrub_first     = scrub_first;
  assign csr_second.scrub_last      = scrub_last;

  assign play_first.source          = play_source;
  assign play_first.line_ok         = play_line_ok;
  assign play_first.bank            = play_bank;
  assign play_first.beat            = play_beat;
  assign play_first.data            = play_data;
  assign play_second.source         = play_source;
  assign play_second.line_ok        = play_line_ok;
  assign play_second.bank           = play_bank;
  assign play_second.beat           = play_beat;
  assign play_second.data           = play_data;

  assign bank_first.swap_req        = swap_req;
  assign bank_first.swap_with_load  = swap_with_load;
  assign bank_first.swap_orbit      = swap_orbit;
  assign bank_first.valid           = valid;
  assign bank_first.commit          = commit;
  assign bank_first.commit_bank     = commit_bank_first;
  assign bank_second.swap_req       = swap_req;
  assign bank_second.swap_with_load = swap_with_load;
  assign bank_second.swap_orbit     = swap_orbit;
  assign bank_second.valid          = valid;
  assign bank_second.commit         = commit;

  // The second copy takes the commit bank of the first while commit is high,
  // as the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  assign bank_second.commit_bank    = commit ? commit_bank_first : commit_bank_free;

  etn_event_in #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH)
  ) u_first (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr          (csr_first.event_in),
      .timebase     (time_first.src),
      .play         (play_first.dst),
      .feat         (feat_first.src),
      .meta         (meta_first.src),
      .model_bank   (bank_first.timebase)
  );

  etn_event_in #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH)
  ) u_second (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr          (csr_second.event_in),
      .timebase     (time_second.src),
      .play         (play_second.dst),
      .feat         (feat_second.src),
      .meta         (meta_second.src),
      .model_bank   (bank_second.timebase)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    // registers
    assert (csr_first.locked == csr_second.locked);
    assert (csr_first.bx == csr_second.bx);
    assert (csr_first.orbit == csr_second.orbit);
    assert (csr_first.err_short == csr_second.err_short);
    assert (csr_first.err_long == csr_second.err_long);
    assert (csr_first.err_late == csr_second.err_late);
    assert (csr_first.err_missing == csr_second.err_missing);
    assert (csr_first.err_extra == csr_second.err_extra);
    assert (csr_first.err_stray == csr_second.err_stray);
    assert (csr_first.err_orbit == csr_second.err_orbit);
    assert (csr_first.scrub_step == csr_second.scrub_step);

    // timebase
    assert (time_first.locked == time_second.locked);
    assert (time_first.phase == time_second.phase);
    assert (time_first.xseq == time_second.xseq);
    assert (time_first.bank == time_second.bank);
    assert (time_first.age == time_second.age);

    // playback
    assert (play_first.start == play_second.start);
    assert (play_first.take == play_second.take);

    // features and labels
    assert (feat_first.valid == feat_second.valid);
    assert (feat_first.beat == feat_second.beat);
    assert (feat_first.last == feat_second.last);
    assert (feat_first.data == feat_second.data);
    assert (feat_first.tag == feat_second.tag);
    assert (feat_first.bank == feat_second.bank);
    assert (feat_first.model_bank == feat_second.model_bank);
    assert (feat_first.scrub == feat_second.scrub);
    assert (feat_first.step == feat_second.step);
    assert (feat_first.lead == feat_second.lead);
    assert (meta_first.valid == meta_second.valid);
    assert (meta_first.tag == meta_second.tag);
    assert (meta_first.meta == meta_second.meta);

    // bank state
    assert (bank_first.active == bank_second.active);
    assert (bank_first.activating == bank_second.activating);
    assert (bank_first.swap_pending == bank_second.swap_pending);
    assert (bank_first.swap_cause == bank_second.swap_cause);
    assert (bank_first.swap_done == bank_second.swap_done);
    assert (bank_first.swap_err == bank_second.swap_err);
    assert (bank_first.reading == bank_second.reading);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state, and equal state in every cycle
  // ---------------------------------------------------------------------------
  logic same_time;
  logic same_bank;
  logic same_frame;
  logic same_label;
  logic same_buffer;
  logic same_gates;

  assign same_time = (u_first.locked_q == u_second.locked_q) &&
      (u_first.phase_q == u_second.phase_q) && (u_first.bx_q == u_second.bx_q) &&
      (u_first.orbit_q == u_second.orbit_q) && (u_first.xseq_q == u_second.xseq_q) &&
      (u_first.bank_q == u_second.bank_q) && (u_first.age_q == u_second.age_q) &&
      (u_first.run_q == u_second.run_q) && (u_first.orbit_flag_q == u_second.orbit_flag_q) &&
      (u_first.marker_q == u_second.marker_q);

  assign same_bank = (u_first.active_q == u_second.active_q) &&
      (u_first.activating_q == u_second.activating_q) &&
      (u_first.activation_bank_q == u_second.activation_bank_q) &&
      (u_first.pending_q == u_second.pending_q) &&
      (u_first.swap_cause_q == u_second.swap_cause_q) &&
      (u_first.swap_done_q == u_second.swap_done_q) &&
      (u_first.swap_err_q == u_second.swap_err_q) &&
      (u_first.swap_orbit_q == u_second.swap_orbit_q) && (u_first.due_q == u_second.due_q) &&
      (u_first.read_age_q == u_second.read_age_q) &&
      (u_first.alternate_q == u_second.alternate_q) && (u_first.step_q == u_second.step_q) &&
      (u_first.xing_model_bank_q == u_second.xing_model_bank_q) &&
      (u_first.xing_model_valid_q == u_second.xing_model_valid_q) &&
      (u_first.xing_scrub_q == u_second.xing_scrub_q) &&
      (u_first.xing_step_q == u_second.xing_step_q);

  assign same_frame = (u_first.play_q == u_second.play_q) &&
      (u_first.frame_q == u_second.frame_q) && (u_first.taken_q == u_second.taken_q) &&
      (u_first.count_q == u_second.count_q) && (u_first.status_q == u_second.status_q) &&
      (csr_first.err_short == csr_second.err_short) &&
      (csr_first.err_long == csr_second.err_long) &&
      (csr_first.err_late == csr_second.err_late) &&
      (csr_first.err_missing == csr_second.err_missing) &&
      (csr_first.err_extra == csr_second.err_extra) &&
      (csr_first.err_stray == csr_second.err_stray) &&
      (csr_first.err_orbit == csr_second.err_orbit);

  assign same_label = (u_first.label_tag_q == u_second.label_tag_q) &&
      (u_first.label_bank_q == u_second.label_bank_q) &&
      (u_first.label_q == u_second.label_q) &&
      (u_first.meta_valid_q == u_second.meta_valid_q);

  `M42_PAIR_1R1W(u_first.u_buffer, u_second.u_buffer)

  assign same_buffer = (u_first.feat_valid_q == u_second.feat_valid_q) &&
      (u_first.feat_last_q == u_second.feat_last_q) &&
      (u_first.feat_beat_q == u_second.feat_beat_q);

  assign same_gates = (u_first.u_orbit_gate.en_latched == u_second.u_orbit_gate.en_latched) &&
      (u_first.u_crossing_gate.en_latched == u_second.u_crossing_gate.en_latched) &&
      (u_first.u_swap_orbit_gate.en_latched == u_second.u_swap_orbit_gate.en_latched);

  always_comb begin
    if (first) begin
      assume (same_time && same_bank && same_frame && same_label && same_buffer && same_gates);
    end
    assert (same_time);
    assert (same_bank);
    assert (same_frame);
    assert (same_label);
    assert (same_buffer);
    assert (same_gates);
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // differed is a formal initial value and marks a trace in which the two
  // commit banks differed without a commit
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!commit && commit_bank_first != commit_bank_free) differed <= 1'b1;
  end

  always_comb begin
    if (!first) cover (differed && u_first.activation_due && !u_first.activate);
  end

endmodule : etn_m42_event_in_miter
