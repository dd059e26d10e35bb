// =============================================================================
// etn_event_in_sva.sv : timebase and event schedule checks
// =============================================================================

module etn_event_in_sva
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic clk,
    input logic rst_n,
    input logic orbit,

    // timebase
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic [ BANK_W-1:0] bank,
    input logic [  AGE_W-1:0] age,

    // feature beats
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic              feat_last,
    input logic [WORD_W-1:0] feat_data,
    input logic [ TAG_W-1:0] feat_tag,
    input logic [BANK_W-1:0] feat_bank,

    // crossing labels
    input logic                   meta_valid,
    input logic       [TAG_W-1:0] meta_tag,
    input ev_status_e             meta_status,
    input logic                   meta_playback,
    input logic                   meta_scrub,

    // playback link
    input logic play_start,
    input logic play_take,
    input logic play_source,
    input logic play_line_ok,
    input logic play_beat_valid,

    // error pulses
    input logic err_short,
    input logic err_long,
    input logic err_late,
    input logic err_missing,
    input logic err_extra,
    input logic err_stray,
    input logic err_orbit
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int CrossingCycles = XING_CYCLES;

  // ---------------------------------------------------------------------------
  // Own count of phase and crossings since lock
  // ---------------------------------------------------------------------------
  logic        seen_q;
  int unsigned phase_q;
  int unsigned crossing_q;
  int unsigned prior_crossing;
  ev_status_e  status_q;
  logic        status_known_q;
  int unsigned orbit_pulses_q;
  logic        any_error;
  logic        marker_q;

  logic        cycle0;
  logic        play_now;
  logic        play_q;
  logic        play_ok_q;
  logic        prior_play_q;
  logic        prior_ok_q;
  logic        input_error;

  assign prior_crossing = crossing_q - 1;
  assign input_error = err_short || err_long || err_late || err_missing || err_extra || err_stray;
  assign any_error = input_error || err_orbit;

  // The marker acts in the cycle after the pin
  always_ff @(posedge clk) begin
    if (!rst_n) marker_q <= 1'b0;
    else marker_q <= orbit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q     <= 1'b0;
      phase_q    <= 0;
      crossing_q <= 0;
    end else if (!seen_q) begin
      if (marker_q) begin
        seen_q  <= 1'b1;
        phase_q <= 1;
      end
    end else begin
      phase_q <= (phase_q == CrossingCycles - 1) ? 0 : phase_q + 1;
      if (phase_q == CrossingCycles - 1) crossing_q <= crossing_q + 1;
    end
  end

  // Source of the crossing in the window and of the one before it
  assign cycle0   = seen_q ? (phase_q == 0) : marker_q;
  assign play_now = cycle0 ? play_source : play_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      play_q       <= 1'b0;
      play_ok_q    <= 1'b0;
      prior_play_q <= 1'b0;
      prior_ok_q   <= 1'b0;
    end else if (cycle0) begin
      play_q       <= play_source;
      play_ok_q    <= play_line_ok;
      prior_play_q <= play_q;
      prior_ok_q   <= play_ok_q;
    end
  end

  // Status of the crossing whose beats are on the feature port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_known_q <= 1'b0;
      status_q       <= EV_VALID;
    end else if (meta_valid) begin
      status_known_q <= 1'b1;
      status_q       <= meta_status;
    end
  end

  // Orbit error pulses come one cycle after the marker, so the pulses of one
  // crossing fall in phases 1 to 9 and the following phase 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_pulses_q <= 0;
    end else if (seen_q && phase_q == 1) begin
      orbit_pulses_q <= err_orbit ? 1 : 0;
    end else if (err_orbit) begin
      orbit_pulses_q <= orbit_pulses_q + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Before lock
  // ---------------------------------------------------------------------------
  a_quiet_before_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    !seen_q |-> !locked && !feat_valid && !meta_valid && !any_error);

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase < PHASE_W'(CrossingCycles));

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_q |-> locked && (int'(phase) == phase_q));

  a_xseq :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> xseq == TAG_W'(crossing_q));

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> int'(bank) == crossing_q % 3);

  a_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_q |-> int'(age) == ((crossing_q > 15) ? 15 : crossing_q));

  // ---------------------------------------------------------------------------
  // Labels, once a crossing at cycle T_META
  // ---------------------------------------------------------------------------
  a_meta_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid == (seen_q && crossing_q >= 1 && phase_q == T_META - CrossingCycles));

  a_meta_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> meta_tag == TAG_W'(prior_crossing));

  // ---------------------------------------------------------------------------
  // Feature beats at T_FEAT + k
  // ---------------------------------------------------------------------------
  a_feat_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    feat_valid == (seen_q && crossing_q >= 1 && phase_q >= T_FEAT - CrossingCycles
        && phase_q < T_FEAT - CrossingCycles + BEATS));

  a_feat_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    feat_valid |-> (int'(feat_beat) == phase_q - (T_FEAT - CrossingCycles))
        && (feat_last == (int'(feat_beat) == BEATS - 1))
        && (feat_tag == TAG_W'(prior_crossing))
        && (int'(feat_bank) == prior_crossing % 3));

  a_feat_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    feat_valid && status_known_q && status_q != EV_VALID |-> feat_data == '0);

  // ---------------------------------------------------------------------------
  // Playback crossings
  // ---------------------------------------------------------------------------
  a_play_start :
  assert property (@(posedge clk) disable iff (!rst_n) play_start == cycle0);

  a_play_take :
  assert property (@(posedge clk) disable iff (!rst_n) play_take == (cycle0 && play_source));

  // Error pulses trail their cycle by one, so a playback crossing shows none
  // from its cycle 1 to the next cycle 0.
  a_play_no_input_error :
  assert property (@(posedge clk) disable iff (!rst_n) play_now |=> !input_error);

  a_play_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    play_beat_valid |-> play_now && !cycle0 && play_ok_q);

  a_meta_play :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> meta_playback == prior_play_q);

  a_meta_play_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> prior_play_q ? (meta_status == (prior_ok_q ? EV_VALID : EV_PLAY_MISS))
        : (meta_status != EV_PLAY_MISS));

  // A replayed frame may place filled crossings anywhere, so a playback
  // crossing never scrubs
  a_play_no_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) meta_valid && meta_playback |-> !meta_scrub);

  // ---------------------------------------------------------------------------
  // Scrub crossings
  // ---------------------------------------------------------------------------
  // The word of a scrub crossing carries STATUS SCRUB in place of the event
  // status, which still reaches the error counts
  a_scrub_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid |-> (meta_status == EV_SCRUB) == meta_scrub);

  // ---------------------------------------------------------------------------
  // Window status counts
  // ---------------------------------------------------------------------------
  // The late and missing pulses of a window fall in the cycle before its label
  // is presented, and each window counts exactly once. The label of a scrub
  // crossing carries SCRUB in place of the window status.
  a_late_label :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_late |=> meta_valid && (meta_status == EV_LATE || meta_scrub));

  a_late_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    !err_late |=> !(meta_valid && meta_status == EV_LATE));

  a_missing_label :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_missing |=> meta_valid && (meta_status == EV_MISSING || meta_scrub));

  a_missing_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    !err_missing |=> !(meta_valid && meta_status == EV_MISSING));

  // ---------------------------------------------------------------------------
  // Orbit errors
  // ---------------------------------------------------------------------------
  a_orbit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_orbit && phase_q != 1 |-> orbit_pulses_q == 0);

endmodule : etn_event_in_sva

bind etn_event_in etn_event_in_sva #(
    .FEATURES(FEATURES)
) u_etn_event_in_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .orbit          (orbit),
    .locked         (timebase.locked),
    .phase          (timebase.phase),
    .xseq           (timebase.xseq),
    .bank           (timebase.bank),
    .age            (timebase.age),
    .feat_valid     (feat.valid),
    .feat_beat      (feat.beat),
    .feat_last      (feat.last),
    .feat_data      (feat.data),
    .feat_tag       (feat.tag),
    .feat_bank      (feat.bank),
    .meta_valid     (meta.valid),
    .meta_tag       (meta.tag),
    .meta_status    (meta.meta.status),
    .meta_playback  (meta.meta.playback),
    .meta_scrub     (meta.meta.scrub),
    .play_start     (play.start),
    .play_take      (play.take),
    .play_source    (play.source),
    .play_line_ok   (play.line_ok),
    .play_beat_valid(|play.bank),
    .err_short      (csr.err_short),
    .err_long       (csr.err_long),
    .err_late       (csr.err_late),
    .err_missing    (csr.err_missing),
    .err_extra      (csr.err_extra),
    .err_stray      (csr.err_stray),
    .err_orbit      (csr.err_orbit)
);
