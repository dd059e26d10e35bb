// =============================================================================
// etn_event_in.sv : timebase, stream framer and event buffer
// =============================================================================

module etn_event_in
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // orbit marker
    input logic orbit,

    // event stream
    input logic              s_axis_tvalid,
    input logic [WORD_W-1:0] s_axis_tdata,
    input logic              s_axis_tuser,
    input logic              s_axis_tlast,

    etn_csr_if.event_in csr,
    etn_play_if.dst     play,
    etn_time_if.src     timebase,
    etn_feat_if.src     feat,
    etn_meta_if.src     meta,

    etn_model_bank_if.timebase model_bank
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int BufWords = 2 * BEATS;
  localparam int BufAddrW = $clog2(BufWords);
  localparam int CrossingCycles = XING_CYCLES;

  localparam logic [PHASE_W-1:0] LastPhase = PHASE_W'(CrossingCycles - 1);
  localparam logic [PHASE_W-1:0] LastStart = PHASE_W'(CrossingCycles - BEATS);
  localparam logic [PHASE_W-1:0] ReadFirst = PHASE_W'(T_FEAT - CrossingCycles - 1);
  localparam logic [PHASE_W-1:0] ReadLast = PHASE_W'(T_FEAT - CrossingCycles + BEATS - 2);
  localparam logic [BEAT_W-1:0] FinalBeat = BEAT_W'(BEATS - 1);
  localparam logic [BANK_W-1:0] FinalBank = BANK_W'(2);
  localparam int ScoreCycle = t_score(DEPTH, ENGINES);
  localparam int ReadAgeW = $clog2(ScoreCycle + 1);

  // ===========================================================================
  // Timebase
  // ===========================================================================
  logic               locked_q;
  logic [PHASE_W-1:0] phase_q;
  logic [   BX_W-1:0] bx_q;
  logic [ORBIT_W-1:0] orbit_q;
  logic [  TAG_W-1:0] xseq_q;
  logic [ BANK_W-1:0] bank_q;
  logic [  AGE_W-1:0] age_q;
  logic               run_q;
  logic               orbit_flag_q;
  logic               marker_q;

  logic               lock_now;
  logic               active;
  logic               first_phase;
  logic               last_phase;
  logic               crossing_start;
  logic [     BX_W:0] bx_inc;
  logic               wrap_due;
  logic               new_orbit;
  logic [   BX_W-1:0] bx_next;
  logic [ORBIT_W-1:0] orbit_next;
  logic               orbit_event;
  logic               orbit_count;
  logic               orbit_step;
  logic               crossing_step;
  logic               orbit_clk;
  logic               crossing_clk;

  // Orbit marker, registered at the pin
  always_ff @(posedge clk) begin
    if (!rst_n) marker_q <= 1'b0;
    else marker_q <= orbit;
  end

  // The lock cycle is phase 0 of the lock crossing while the state still
  // reads unlocked, so the framer and run sample treat it as active.
  assign lock_now       = !locked_q && marker_q;
  assign active         = locked_q || marker_q;
  assign first_phase    = locked_q && (phase_q == '0);
  assign last_phase     = locked_q && (phase_q == LastPhase);
  assign crossing_start = lock_now || first_phase;

  // BX and orbit count
  assign bx_inc         = {1'b0, bx_q} + 1'b1;
  assign wrap_due       = bx_inc >= {1'b0, csr.orbit_len};
  assign new_orbit      = wrap_due || marker_q;
  assign bx_next        = new_orbit ? '0 : bx_inc[BX_W-1:0];
  assign orbit_next     = orbit_q + ORBIT_W'(new_orbit);

  // Marker check, counted once per crossing
  assign orbit_event    = first_phase ? (marker_q != wrap_due) : (locked_q && marker_q);
  assign orbit_count    = orbit_event && (first_phase || !orbit_flag_q);

  // BX and orbit count take the new crossing's value at the end of phase 0,
  // because a marker in that cycle can still reload them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      phase_q  <= '0;
    end else if (lock_now) begin
      locked_q <= 1'b1;
      phase_q  <= PHASE_W'(1);
    end else if (locked_q) begin
      phase_q <= last_phase ? '0 : phase_q + 1'b1;
    end
  end

  // Crossing counters step once a crossing, through clock gates that are
  // also open in reset
  assign orbit_step    = !rst_n || first_phase;
  assign crossing_step = !rst_n || last_phase;

  etn_clock_gate u_orbit_gate (
      .clk (clk),
      .en  (orbit_step),
      .gclk(orbit_clk)
  );

  etn_clock_gate u_crossing_gate (
      .clk (clk),
      .en  (crossing_step),
      .gclk(crossing_clk)
  );

  always_ff @(posedge orbit_clk) begin
    if (!rst_n) begin
      bx_q    <= '0;
      orbit_q <= '0;
    end else begin
      bx_q    <= bx_next;
      orbit_q <= orbit_next;
    end
  end

  always_ff @(posedge crossing_clk) begin
    if (!rst_n) begin
      xseq_q <= '0;
      bank_q <= '0;
      age_q  <= '0;
    end else begin
      xseq_q <= xseq_q + 1'b1;
      bank_q <= (bank_q == FinalBank) ? '0 : bank_q + 1'b1;
      if (age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  // Crossing flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      orbit_flag_q <= 1'b0;
    end else begin
      if (crossing_start) run_q <= csr.run;

      if (first_phase) orbit_flag_q <= orbit_event;
      else if (orbit_event) orbit_flag_q <= 1'b1;
    end
  end

  assign timebase.locked = locked_q;
  assign timebase.phase  = phase_q;
  assign timebase.xseq   = xseq_q;
  assign timebase.bank   = bank_q;
  assign timebase.age    = age_q;

  assign csr.locked      = locked_q;
  assign csr.bx          = first_phase ? bx_next : bx_q;
  assign csr.orbit       = first_phase ? orbit_next : orbit_q;

  // ===========================================================================
  // Model banks
  // ===========================================================================
  logic                      active_q;
  logic                      activating_q;
  logic                      activation_bank_q;
  logic                      pending_q;
  swap_cause_e               swap_cause_q;
  logic                      swap_done_q;
  logic                      swap_err_q;
  logic        [ORBIT_W-1:0] swap_orbit_q;
  logic                      swap_orbit_clk;
  logic                      due_q;
  logic                      xing_model_bank_q;
  logic                      xing_model_valid_q;

  logic                      shadow_valid;
  logic                      activation_due;
  logic                      activate;
  logic                      swap_due;
  logic                      swap_take;
  logic                      swap_cancel;
  logic                      abort_cancel;
  swap_cause_e               refuse_cause;
  logic                      swap_accept;
  logic                      swap_refuse;
  logic                      active_next;
  // Only the sign of the lead is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ORBIT_W-1:0] orbit_lead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      due_next;

  assign shadow_valid   = model_bank.valid[!active_q];

  // Activation, decided at the commit and made at the next boundary. Before
  // lock every cycle counts as a boundary.
  assign activation_due = model_bank.commit && (!csr.run || !model_bank.valid[active_q]);
  assign activate       = activating_q && (!locked_q || first_phase);

  // Swap at an orbit boundary. A pending swap needs a valid shadow, so the
  // cancellation is a guard only.
  assign swap_due       = pending_q && due_q && first_phase && new_orbit;
  assign swap_take      = swap_due && shadow_valid;
  assign swap_cancel    = swap_due && !shadow_valid;
  assign abort_cancel   = csr.abort_req && pending_q && !swap_due;

  // Refusals in order of priority
  always_comb begin
    if (model_bank.swap_with_load) refuse_cause = SC_WITH_LOAD;
    else if (!locked_q) refuse_cause = SC_UNLOCKED;
    else if (pending_q) refuse_cause = SC_PENDING;
    else if (csr.load_busy) refuse_cause = SC_LOAD_BUSY;
    else if (activating_q) refuse_cause = SC_ACTIVATING;
    else if (!shadow_valid) refuse_cause = SC_NO_SHADOW;
    else refuse_cause = SC_NONE;
  end

  assign swap_accept = model_bank.swap_req && (refuse_cause == SC_NONE);
  assign swap_refuse = model_bank.swap_req && (refuse_cause != SC_NONE);

  assign active_next = activate ? activation_bank_q : active_q ^ swap_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q          <= 1'b0;
      activating_q      <= 1'b0;
      activation_bank_q <= 1'b0;
      pending_q         <= 1'b0;
      swap_cause_q      <= SC_NONE;
      swap_done_q       <= 1'b0;
      swap_err_q        <= 1'b0;
    end else begin
      active_q <= active_next;

      if (activate) begin
        activating_q <= 1'b0;
      end else if (activation_due) begin
        activating_q      <= 1'b1;
        activation_bank_q <= model_bank.commit_bank;
      end

      if (swap_due || abort_cancel) pending_q <= 1'b0;
      else if (swap_accept) pending_q <= 1'b1;

      // A SWAP refused at the boundary leaves its own cause
      if (model_bank.swap_req) swap_cause_q <= refuse_cause;
      else if (swap_due) swap_cause_q <= swap_take ? SC_DONE : SC_TARGET;
      else if (abort_cancel) swap_cause_q <= SC_ABORT;

      swap_done_q <= swap_take;
      swap_err_q  <= swap_refuse || swap_cancel || abort_cancel;
    end
  end

  // The copy follows SWAP_ORBIT while no swap is pending. A SWAP acts at
  // least three cycles after a SWAP_ORBIT write, so the copy already holds
  // the taken value in the write cycle of the SWAP and the compare below
  // needs no bypass. The copy is data and needs no reset, because no SWAP
  // is taken in the first cycle after reset.
  etn_clock_gate u_swap_orbit_gate (
      .clk (clk),
      .en  (!pending_q),
      .gclk(swap_orbit_clk)
  );

  always_ff @(posedge swap_orbit_clk) swap_orbit_q <= model_bank.swap_orbit;

  // Serial number compare for the next boundary, whose orbit count is
  // orbit_q + 1, so the sign of orbit_q + 1 - SWAP_ORBIT decides. It is
  // written as one sum with the complement, which maps to fewer cells than a
  // difference plus one.
  assign orbit_lead = orbit_q + ~swap_orbit_q + ORBIT_W'(2);
  assign due_next   = !orbit_lead[ORBIT_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) due_q <= 1'b0;
    else due_q <= due_next;
  end

  // ===========================================================================
  // Bank of the crossing, scrub crossings and steps
  // ===========================================================================
  logic                              next_in_window;
  logic                              zero_in_window;
  logic                              in_window;
  logic                              scrub_now;
  logic                              shadow_open;
  logic                              take_shadow;
  logic                              crossing_bank;
  logic                              alternate_q;
  logic [MODEL_BANKS-1:0][DEPTH-1:0] step_q;
  logic                              xing_scrub_q;
  logic [      DEPTH-1:0]            xing_step_q;

  // BX of the crossing's word in the window, which wraps past the last BX.
  // The window is compared with the incremented BX beside the wrap compare,
  // and the wrap then selects BX 0, to keep the compares off the wrap path.
  // The lock crossing has BX 0, because BX keeps its reset value until lock.
  assign next_in_window = (csr.scrub_first <= csr.scrub_last) ?
      ((bx_inc[BX_W-1:0] >= csr.scrub_first) && (bx_inc[BX_W-1:0] <= csr.scrub_last)) :
      ((bx_inc[BX_W-1:0] >= csr.scrub_first) || (bx_inc[BX_W-1:0] <= csr.scrub_last));
  assign zero_in_window = (csr.scrub_first == '0) || (csr.scrub_first > csr.scrub_last);
  assign in_window = (first_phase && !new_orbit) ? next_in_window : zero_in_window;

  // Decided at cycle 0 from the stream only. A is the bank after any swap or
  // activation of this cycle, and S the other one.
  assign scrub_now = crossing_start && csr.scrub_en && in_window && !play.source;
  assign shadow_open = model_bank.valid[!active_next] && !csr.load_busy;
  assign take_shadow = scrub_now && shadow_open && alternate_q;
  assign crossing_bank = active_next ^ take_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) alternate_q <= 1'b0;
    else if (scrub_now && shadow_open) alternate_q <= !alternate_q;
  end

  // Step count of each bank, restarted by a commit into it. No scrub crossing
  // of a bank meets its commit, because the bank is the target of a busy load.
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_step
    always_ff @(posedge clk) begin
      if (!rst_n) step_q[b] <= '0;
      else if (model_bank.commit && (model_bank.commit_bank == 1'(b))) step_q[b] <= '0;
      else if (scrub_now && (crossing_bank == 1'(b))) step_q[b] <= step_q[b] + 1'b1;
    end

    assign csr.scrub_step[b*STEP_W+:STEP_W] = STEP_W'(step_q[b]);
  end

  // Crossings in flight on each bank, from cycle 0 to cycle T_SCORE of the
  // last crossing that took the bank, scrub crossings of the shadow included.
  logic [MODEL_BANKS-1:0][ReadAgeW-1:0] read_age_q;

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_reading
    always_ff @(posedge clk) begin
      if (!rst_n) read_age_q[b] <= '0;
      else if (crossing_start && (crossing_bank == 1'(b))) read_age_q[b] <= ReadAgeW'(1);
      else if (read_age_q[b] == ReadAgeW'(ScoreCycle)) read_age_q[b] <= '0;
      else if (read_age_q[b] != '0) read_age_q[b] <= read_age_q[b] + 1'b1;
    end

    assign model_bank.reading[b] = (crossing_start && (crossing_bank == 1'(b))) ||
        (read_age_q[b] != '0);
  end

  assign model_bank.active       = active_q;
  assign model_bank.activating   = activating_q;
  assign model_bank.swap_pending = pending_q;
  assign model_bank.swap_cause   = swap_cause_q;
  assign model_bank.swap_done    = swap_done_q;
  assign model_bank.swap_err     = swap_err_q;

  // Each crossing takes its bank after any swap or activation of its cycle 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xing_model_bank_q  <= 1'b0;
      xing_model_valid_q <= 1'b0;
      xing_scrub_q       <= 1'b0;
      xing_step_q        <= '0;
    end else if (crossing_start) begin
      xing_model_bank_q  <= crossing_bank;
      xing_model_valid_q <= model_bank.valid[crossing_bank];
      xing_scrub_q       <= scrub_now;
      xing_step_q        <= scrub_now ? step_q[crossing_bank] : '0;
    end
  end

  // ===========================================================================
  // Framer
  // ===========================================================================
  typedef enum logic [1:0] {
    FR_IDLE = 2'd0,
    FR_OPEN = 2'd1,
    FR_DROP = 2'd2
  } frame_state_e;

  // Event source, the point where a playback line would be selected
  logic              play_q;
  logic              play_now;
  logic              play_beat;
  logic              stream_data;
  logic              src_valid;
  logic [WORD_W-1:0] src_data;
  logic              src_sof;
  logic              src_last;

  // The source is chosen at cycle 0 for the whole crossing
  assign play.start = crossing_start;
  assign play.take  = crossing_start && play.source;
  assign play_now   = crossing_start ? play.source : play_q;

  always_ff @(posedge clk) begin
    if (!rst_n) play_q <= 1'b0;
    else if (crossing_start) play_q <= play.source;
  end

  assign src_valid = s_axis_tvalid && !play_now;
  assign src_sof = s_axis_tuser;
  assign src_last = s_axis_tlast;
  assign play_beat = |play.bank;
  assign stream_data = !play_now;

  // Playback beats come only in a playback crossing, after its cycle 0, so
  // the crossing source selects the stream and the bank selects the buffer.
  assign src_data = ({WORD_W{stream_data}} & s_axis_tdata) |
      ({WORD_W{play.bank[0]}} & play.data[0]) | ({WORD_W{play.bank[1]}} & play.data[1]);

  frame_state_e              frame_q;
  frame_state_e              frame_next;
  logic         [BEAT_W-1:0] count_q;
  logic         [BEAT_W-1:0] count_next;
  logic                      taken_q;
  logic                      taken_next;
  ev_status_e                status_q;
  ev_status_e                status_next;
  ev_status_e                window_status;

  logic                      store;
  // The top beat bit stays zero when BEATS is 2
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [BEAT_W-1:0] store_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      hit_short;
  logic                      hit_long;
  logic                      hit_late;
  logic                      hit_missing;
  logic                      hit_extra;
  logic                      hit_stray;

  always_comb begin
    frame_next    = frame_q;
    count_next    = count_q;
    taken_next    = taken_q;
    status_next   = status_q;
    window_status = status_q;
    store         = 1'b0;
    store_beat    = count_q;
    hit_short     = 1'b0;
    hit_long      = 1'b0;
    hit_late      = 1'b0;
    hit_missing   = 1'b0;
    hit_extra     = 1'b0;
    hit_stray     = 1'b0;

    // Playback line, its status fixed at cycle 0
    if (play.take) begin
      taken_next  = 1'b1;
      status_next = play.line_ok ? EV_VALID : EV_PLAY_MISS;
      frame_next  = FR_IDLE;
    end

    if (play_beat) begin
      store      = 1'b1;
      store_beat = play.beat;
    end

    if (active && src_valid) begin
      // SOF closes an open event
      if (src_sof && frame_next == FR_OPEN) begin
        hit_short   = 1'b1;
        status_next = EV_SHORT;
        frame_next  = FR_IDLE;
      end

      // Slot claim, extra event or stray beat
      if (src_sof) begin
        if (!taken_next && phase_q <= LastStart) begin
          taken_next  = 1'b1;
          status_next = EV_LATE;
          frame_next  = FR_OPEN;
          count_next  = '0;
        end else begin
          hit_extra  = 1'b1;
          frame_next = FR_DROP;
        end
      end else if (frame_next == FR_IDLE) begin
        hit_stray = 1'b1;
      end

      // Store and close
      if (frame_next == FR_OPEN) begin
        store      = 1'b1;
        store_beat = count_next;
        if (src_last) begin
          frame_next = FR_IDLE;
          if (count_next == FinalBeat) begin
            status_next = EV_VALID;
          end else begin
            status_next = EV_SHORT;
            hit_short   = 1'b1;
          end
        end else if (count_next == FinalBeat) begin
          frame_next  = FR_DROP;
          status_next = EV_LONG;
          hit_long    = 1'b1;
        end else begin
          count_next = count_next + 1'b1;
        end
      end else if (frame_next == FR_DROP && src_last) begin
        frame_next = FR_IDLE;
      end
    end

    // End of window
    if (last_phase) begin
      if (frame_next == FR_OPEN) begin
        hit_late   = 1'b1;
        frame_next = FR_DROP;
      end
      if (taken_next) begin
        window_status = status_next;
      end else begin
        window_status = EV_MISSING;
        hit_missing   = 1'b1;
      end
      taken_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q <= FR_IDLE;
      taken_q <= 1'b0;
    end else begin
      frame_q <= frame_next;
      taken_q <= taken_next;
    end
  end

  // The beat count is used only while OPEN and the status only once taken
  always_ff @(posedge clk) begin
    count_q  <= count_next;
    status_q <= status_next;
  end

  // Error pulses, one cycle after the beat or marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.err_short   <= 1'b0;
      csr.err_long    <= 1'b0;
      csr.err_late    <= 1'b0;
      csr.err_missing <= 1'b0;
      csr.err_extra   <= 1'b0;
      csr.err_stray   <= 1'b0;
      csr.err_orbit   <= 1'b0;
    end else begin
      csr.err_short   <= hit_short;
      csr.err_long    <= hit_long;
      csr.err_late    <= hit_late;
      csr.err_missing <= hit_missing;
      csr.err_extra   <= hit_extra;
      csr.err_stray   <= hit_stray;
      csr.err_orbit   <= orbit_count;
    end
  end

  // ===========================================================================
  // Crossing labels
  // ===========================================================================
  logic       [ TAG_W-1:0] label_tag_q;
  logic       [BANK_W-1:0] label_bank_q;
  xing_meta_t              label_q;
  logic                    meta_valid_q;

  // Labels of crossing n are taken at its phase 9 and held until phase 9 of
  // crossing n+1, which covers the meta cycle and every feature beat.
  always_ff @(posedge crossing_clk) begin
    label_tag_q         <= xseq_q;
    label_bank_q        <= bank_q;
    label_q.orbit       <= orbit_q[15:0];
    label_q.bx          <= bx_q;
    label_q.status      <= xing_scrub_q ? EV_SCRUB : window_status;
    label_q.run         <= run_q;
    label_q.orbit_err   <= orbit_flag_q || orbit_event;
    label_q.playback    <= play_q;
    label_q.model_bank  <= xing_model_bank_q;
    label_q.model_valid <= xing_model_valid_q;
    label_q.scrub       <= xing_scrub_q;
    label_q.step        <= MAX_DEPTH'(xing_step_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) meta_valid_q <= 1'b0;
    else meta_valid_q <= first_phase;
  end

  assign meta.valid = meta_valid_q;
  assign meta.tag   = label_tag_q;
  assign meta.meta  = label_q;

  // ===========================================================================
  // Event buffer
  // ===========================================================================
  logic                write_odd;
  logic [BufAddrW-1:0] write_addr;
  logic                read_en;
  logic [  BEAT_W-1:0] read_beat;
  logic [BufAddrW-1:0] read_addr;
  logic [  WORD_W-1:0] read_data;
  logic                feat_valid_q;
  logic [  BEAT_W-1:0] feat_beat_q;
  logic                feat_last_q;

  // Rows of even crossings come first
  assign write_odd  = xseq_q[0];
  assign write_addr = BufAddrW'(store_beat) + (write_odd ? BufAddrW'(BEATS) : '0);

  // Beat k of crossing n is read at phase k+1 of crossing n+1
  assign read_en    = locked_q && (age_q != '0) && (phase_q >= ReadFirst) && (phase_q <= ReadLast);
  assign read_beat  = BEAT_W'(phase_q - ReadFirst);
  assign read_addr  = BufAddrW'(read_beat) + (label_tag_q[0] ? BufAddrW'(BEATS) : '0);

  etn_ram_1r1w #(
      .WORDS(BufWords),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .we   (store),
      .waddr(write_addr),
      .wdata(src_data),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feat_valid_q <= 1'b0;
      feat_last_q  <= 1'b0;
    end else begin
      feat_valid_q <= read_en;
      feat_last_q  <= read_en && (read_beat == FinalBeat);
    end
  end

  always_ff @(posedge clk) feat_beat_q <= read_beat;

  assign feat.valid      = feat_valid_q;
  assign feat.beat       = feat_beat_q;
  assign feat.last       = feat_last_q;
  assign feat.tag        = label_tag_q;
  assign feat.bank       = label_bank_q;

  // An event that did not close valid, and a scrub crossing, is evaluated as
  // all zero features
  assign feat.data       = (label_q.status == EV_VALID) ? read_data : '0;

  // Bank and scrub step of the crossing whose beats are fed, and the lead
  // cycle before beat 0
  assign feat.model_bank = label_q.model_bank;
  assign feat.scrub      = label_q.scrub;
  assign feat.step       = label_q.step;
  assign feat.lead       = read_en && (phase_q == ReadFirst);

endmodule : etn_event_in
