// =============================================================================
// etn_formal_bank.sv : bank control, loader and cut queue, free inputs
// =============================================================================

module etn_formal_bank
  import etn_pkg::*;
#(
    parameter int FEATURES = 16,
    parameter int ENGINES  = 4,
    parameter int DEPTH    = 4,
    parameter int CLASSES  = 1
) (
    input logic rst_n,
    input logic orbit,

    // event stream and playback lines
    input logic                          s_axis_tvalid,
    input logic [WORD_W-1:0]             s_axis_tdata,
    input logic                          s_axis_tuser,
    input logic                          s_axis_tlast,
    input logic                          play_source,
    input logic                          play_line_ok,
    input logic [       1:0]             play_bank,
    input logic [BEAT_W-1:0]             play_beat,
    input logic [       1:0][WORD_W-1:0] play_data,

    // register fields, free in every cycle
    input logic                  run,
    input logic [      BX_W-1:0] orbit_len,
    input logic [AXI_ADDR_W-1:0] model_base,
    input logic [          31:0] model_len,
    input logic [          31:0] model_line,
    input logic [          31:0] model_stride,
    input logic [   ORBIT_W-1:0] swap_orbit,

    // scrub window and parity injection, free in every cycle
    input logic                    scrub_en,
    input logic [        BX_W-1:0] scrub_first,
    input logic [        BX_W-1:0] scrub_last,
    input logic                    inject_arm,
    input logic [  INJ_WORD_W-1:0] inject_word,
    input logic [ENGINE_GROUP-1:0] inject_lanes,

    // CTRL writes
    input logic write,
    input logic write_load,
    input logic write_abort,
    input logic write_swap,

    // read port
    input logic                  arready,
    input logic                  arshown,
    input logic                  rvalid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast
);

  // ===========================================================================
  // Units
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr ();
  etn_play_if play ();
  etn_time_if timebase ();
  etn_feat_if feat ();
  etn_meta_if meta ();
  etn_model_bank_if model_bank ();
  etn_axi_rd_if axi ();
  etn_load_if load ();
  etn_bin_if bin_wr ();

  // CTRL bits as etn_regs decodes them, ABORT first
  assign csr.run                   = run;
  assign csr.orbit_len             = orbit_len;
  assign csr.model_base            = model_base;
  assign csr.model_len             = model_len;
  assign csr.model_line            = model_line;
  assign csr.model_stride          = model_stride;
  assign csr.scrub_en              = scrub_en;
  assign csr.scrub_first           = scrub_first;
  assign csr.scrub_last            = scrub_last;
  assign csr.inject_arm            = inject_arm;
  assign csr.inject_word           = inject_word;
  assign csr.inject_lanes          = inject_lanes;
  assign csr.load_req              = write && write_load && !write_abort;
  assign csr.abort_req             = write && write_abort;
  assign model_bank.swap_req       = write && write_swap && !write_abort;
  assign model_bank.swap_with_load = model_bank.swap_req && write_load;
  assign model_bank.swap_orbit     = swap_orbit;

  assign play.source               = play_source;
  assign play.line_ok              = play_line_ok;
  assign play.bank                 = play_bank;
  assign play.beat                 = play_beat;
  assign play.data                 = play_data;

  assign axi.arready               = arready;
  assign axi.arshown               = arshown;
  assign axi.rvalid                = rvalid;
  assign axi.rdata                 = rdata;
  assign axi.rresp                 = rresp;
  assign axi.rlast                 = rlast;

  etn_event_in #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH)
  ) u_event_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr          (csr.event_in),
      .play         (play.dst),
      .timebase     (timebase.src),
      .feat         (feat.src),
      .meta         (meta.src),
      .model_bank   (model_bank.timebase)
  );

  etn_model_loader #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_loader (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr.loader),
      .axi       (axi.mgr),
      .load      (load.src),
      .model_bank(model_bank.loader)
  );

  etn_binning #(
      .FEATURES(FEATURES)
  ) u_binning (
      .clk   (clk),
      .rst_n (rst_n),
      .feat  (feat.dst),
      .load  (load.cut),
      .bin_wr(bin_wr.src)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The flops take their inputs in the solver step before a rising edge, so
  // the rules bind the inputs in the steps with the clock low. A register
  // write is accepted at most every second cycle, and the read port answers
  // as any AXI4 subordinate may, counted in total as in the playback proof.
  localparam int BeatsW = 10;
  localparam int ReadsW = 6;

  // first and settled are formal initial values. first marks the reset cycle
  // that starts every trace, and the checks start once settled is set.
  logic              first = 1'b1;
  logic              settled = 1'b0;
  logic              last_write;
  logic              shown_q;
  logic              ar_done;
  logic [BeatsW-1:0] beats_due;
  logic [ReadsW-1:0] reads_due;

  assign ar_done = axi.arvalid && axi.arready;

  always_ff @(posedge clk) begin
    first      <= 1'b0;
    settled    <= !first;
    last_write <= write;
    shown_q    <= rst_n && axi.arvalid && axi.arshown && !axi.arready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_due <= '0;
      reads_due <= '0;
    end else begin
      beats_due <= beats_due + (ar_done ? BeatsW'(axi.arlen) + 1'b1 : '0) - BeatsW'(rvalid);
      reads_due <= reads_due + ReadsW'(ar_done) - ReadsW'(rvalid && rlast);
    end
  end

  always_comb begin
    if (!clk) begin
      if (first) begin
        assume (!rst_n);
      end else begin
        assume (!(write && last_write));
        assume (!shown_q || !axi.arvalid || arshown);
        assume (rst_n || !rvalid);
        assume (!rvalid || (beats_due != '0 && reads_due != '0));
        assume (!rvalid || !rlast || reads_due != ReadsW'(1) || beats_due == BeatsW'(1));
        assume (!rvalid || beats_due != BeatsW'(1) || (rlast && reads_due == ReadsW'(1)));
        assume (!rvalid || rlast || beats_due > BeatsW'(reads_due));
        assume (!rvalid || !rlast ||
            beats_due - 1'b1 <= BeatsW'(reads_due - 1'b1) * BeatsW'(AXI_MAX_BEATS));
      end
    end
  end

  // ===========================================================================
  // Own view of the bank state
  // ===========================================================================
  logic                   active;
  logic                   activating;
  logic                   pending;
  logic [MODEL_BANKS-1:0] reading;
  logic [MODEL_BANKS-1:0] valid;
  logic                   locked;
  logic [    PHASE_W-1:0] phase;
  logic                   cycle0;
  logic                   activation;
  logic                   load_accept;
  logic                   cut_write;
  logic                   cut_bank;
  logic                   marker;

  assign active      = model_bank.active;
  assign activating  = model_bank.activating;
  assign pending     = model_bank.swap_pending;
  assign reading     = model_bank.reading;
  assign valid       = model_bank.valid;
  assign locked      = timebase.locked;
  assign phase       = timebase.phase;

  // Cycle 0 of a crossing, the lock cycle included. The marker acts in the
  // cycle after the pin.
  assign cycle0      = locked ? (phase == '0) : marker;
  assign activation  = activating && (!locked || phase == '0);
  assign load_accept = csr.load_req && !csr.load_busy && !pending;
  assign cut_write   = |u_binning.cut_write;
  assign cut_bank    = u_binning.head_bank;

  logic                   last_rst_n;
  logic                   last_active;
  logic                   last_activation;
  logic [    ORBIT_W-1:0] last_orbit;
  logic                   swap_point;
  logic                   last_swap_point;
  logic                   cycle1;
  logic [MODEL_BANKS-1:0] cycle0_valid;
  logic                   target;
  logic                   in_window;
  logic                   cycle0_scrub;
  logic                   cycle0_busy;
  logic                   alternate;
  logic                   shadow_open;
  logic                   take_shadow;
  logic                   taken_bank;
  logic                   taken_shadow;
  logic                   taken_scrub;

  // An orbit boundary with a swap pending, from the count on the port
  assign swap_point = pending && locked && phase == '0 && csr.bx == '0 &&
      csr.orbit == last_orbit + 1'b1;

  // Scrub crossing by the BX of its word, which the port shows in cycle 0
  assign in_window = (scrub_first <= scrub_last) ?
      (csr.bx >= scrub_first && csr.bx <= scrub_last) :
      (csr.bx >= scrub_first || csr.bx <= scrub_last);

  always_ff @(posedge clk) begin
    marker          <= rst_n && orbit;
    last_rst_n      <= rst_n;
    last_active     <= active;
    last_activation <= activation;
    last_orbit      <= csr.orbit;
    last_swap_point <= swap_point;
    cycle1          <= rst_n && cycle0;
    cycle0_valid    <= valid;
    cycle0_scrub    <= scrub_en && in_window && !play_source;
    cycle0_busy     <= csr.load_busy;
    if (rst_n && load_accept) target <= activating ? active : !active;
  end

  // Bank taken, known in cycle 1 once the active bank of cycle 0 shows. A
  // scrub crossing takes the shadow every second time it is open.
  assign shadow_open = cycle0_scrub && cycle0_valid[!active] && !cycle0_busy;
  assign take_shadow = shadow_open && alternate;
  assign taken_bank  = active ^ take_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) alternate <= 1'b0;
    else if (cycle1 && shadow_open) alternate <= !alternate;
    if (cycle1) begin
      taken_shadow <= take_shadow;
      taken_scrub  <= cycle0_scrub;
    end
  end

  // Bank, valid bit and scrub flag of each crossing, kept for two crossings
  // by the low bit of the sequence number
  logic crossing_bank [2];
  logic crossing_valid[2];
  logic crossing_scrub[2];

  always_ff @(posedge clk) begin
    if (rst_n && cycle1) begin
      crossing_bank[timebase.xseq[0]]  <= taken_bank;
      crossing_valid[timebase.xseq[0]] <= cycle0_valid[taken_bank];
      crossing_scrub[timebase.xseq[0]] <= cycle0_scrub;
    end
  end

  // Cycles since the last cycle 0 that took each bank, known one cycle later
  localparam int TScore = t_score(DEPTH, ENGINES);
  localparam int SinceW = $clog2(TScore + 3);
  localparam logic [SinceW-1:0] SinceFar = SinceW'(TScore + 2);

  logic [MODEL_BANKS-1:0]             last_reading;
  logic [MODEL_BANKS-1:0][SinceW-1:0] since_take;
  logic [MODEL_BANKS-1:0]             reading_expected;
  logic                               reset_gone;

  always_ff @(posedge clk) begin
    last_reading <= reading;
    reset_gone   <= rst_n && last_rst_n;
    for (int b = 0; b < MODEL_BANKS; b++) begin
      if (!rst_n) since_take[b] <= SinceFar;
      else if (cycle1 && taken_bank == 1'(b)) since_take[b] <= SinceW'(2);
      else if (since_take[b] != SinceFar) since_take[b] <= since_take[b] + 1'b1;
    end
  end

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_expected
    assign reading_expected[b] = (cycle1 && taken_bank == 1'(b)) ||
        (since_take[b] != SinceFar && int'(since_take[b]) - 1 <= TScore);
  end

  // The event input counts the age of each bank from the cycle 0 of the
  // last crossing that took it, and the crossing in flight took its own bank
  logic [SinceW-1:0] crossing_since;

  assign crossing_since = since_take[u_event_in.xing_model_bank_q];

  always_comb begin
    if (!clk && settled && rst_n && reset_gone) begin
      h_since :
      assert (since_take[0] >= SinceW'(2) && since_take[0] <= SinceFar
          && since_take[1] >= SinceW'(2) && since_take[1] <= SinceFar
          && (locked ? cycle1 == (phase == PHASE_W'(1)) : (!cycle1
          && since_take[0] == SinceFar && since_take[1] == SinceFar)));
      h_crossing_since :
      assert (!locked || phase == PHASE_W'(1) ||
          crossing_since == ((phase == '0) ? SinceW'(XING_CYCLES) : SinceW'(phase)));
      h_alternate : assert (u_event_in.alternate_q == (alternate ^ (cycle1 && shadow_open)));
    end
  end

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_age
    logic [SinceW-1:0] read_age;

    assign read_age = SinceW'(u_event_in.read_age_q[b]);

    always_comb begin
      if (!clk && settled && rst_n && reset_gone) begin
        h_read_age :
        assert (read_age == ((cycle1 && taken_bank == 1'(b)) ? SinceW'(1) :
            (int'(since_take[b]) <= TScore) ? since_take[b] : '0));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!clk && settled) begin
      // ownership of the bank written
      f_write_owner : assert (!rst_n || !load.we || (!reading[load.bank] && active != load.bank));
      f_write_target : assert (!rst_n || !load.we || load.bank == target);
      f_cut_owner : assert (!rst_n || !cut_write || (!reading[cut_bank] && active != cut_bank));
      f_cut_target : assert (!rst_n || !cut_write || (cut_bank == target && cut_bank == load.bank));

      // readers of a bank from cycle 0 to cycle T_SCORE of every crossing on it
      f_reading : assert (!rst_n || !reset_gone || last_reading == reading_expected);

      // one bank per crossing
      f_meta_bank :
      assert (!rst_n || !meta.valid || (meta.meta.model_bank == crossing_bank[meta.tag[0]]
          && meta.meta.model_valid == crossing_valid[meta.tag[0]]
          && meta.meta.scrub == crossing_scrub[meta.tag[0]]));
      f_feat_bank :
      assert (!rst_n || !(feat.valid || feat.lead) || (feat.model_bank == crossing_bank[feat.tag[0]]
          && feat.scrub == crossing_scrub[feat.tag[0]]));

      // swap point and changes of the active bank
      f_swap_point : assert (!rst_n || !model_bank.swap_done || last_swap_point);
      f_swap_flips : assert (!rst_n || !model_bank.swap_done || active != last_active);
      f_active_change :
      assert (!last_rst_n || active == last_active || model_bank.swap_done || last_activation);

      // no swap pending without a valid shadow
      f_pending_shadow : assert (!pending || valid[!active]);
    end
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // The loader state against the bank state and the crossing labels against
  // the banks recorded above. They are proved with the properties.
  load_state_e             state;
  logic                    load_bank;
  logic                    activation_bank;
  logic                    labels_live;
  logic        [TAG_W-1:0] label_tag;
  xing_meta_t              labels;

  assign state = u_loader.state;
  assign load_bank = load.bank;
  assign activation_bank = u_event_in.activation_bank_q;
  assign labels_live = locked && (timebase.age != '0);
  assign label_tag = u_event_in.label_tag_q;
  assign labels = u_event_in.label_q;

  always_comb begin
    if (!clk && settled) begin
      h_read :
      assert (!(state == LS_READ || load.we) || (!activating && !pending && active != load_bank
          && !reading[load_bank] && !valid[load_bank] && load_bank == target));
      h_wait :
      assert (state != LS_WAIT || (!pending && !valid[load_bank] && load_bank == target
          && load_bank == (activating ? active : !active) && !u_loader.finish));
      h_finish :
      assert ((!u_loader.finish || state == LS_READ || state == LS_DRAIN)
          && (!u_loader.finish_ok || (u_loader.finish && state == LS_READ)));
      h_activating :
      assert (!activating || (!pending && valid[activation_bank] && activation_bank != active
          && state != LS_READ));
      h_pending :
      assert (!pending || (!activating && (state == LS_IDLE || state == LS_DRAIN)
          && !u_loader.finish_ok));
      h_timebase :
      assert (phase < PHASE_W'(XING_CYCLES) && (locked || (phase == '0 && timebase.xseq == '0
          && timebase.age == '0 && csr.bx == '0)) && (!locked || timebase.age != '0 || (phase != '0
          && timebase.xseq == '0)));
      h_crossing :
      assert (!locked || phase == '0 || (phase == PHASE_W'(1) ?
          (u_event_in.xing_model_bank_q == taken_bank && u_event_in.xing_scrub_q == cycle0_scrub) :
          (u_event_in.xing_model_bank_q == (active ^ taken_shadow)
          && u_event_in.xing_scrub_q == taken_scrub)));
      h_taken :
      assert (!locked || phase == '0 || phase == PHASE_W'(1) || ((!taken_shadow || taken_scrub)
          && !(activating && taken_shadow)));
      h_recorded :
      assert (!locked || phase == '0 || phase == PHASE_W'(1) || (
          crossing_bank[timebase.xseq[0]] == u_event_in.xing_model_bank_q
          && crossing_valid[timebase.xseq[0]] == u_event_in.xing_model_valid_q
          && crossing_scrub[timebase.xseq[0]] == u_event_in.xing_scrub_q));
      h_labels :
      assert (!labels_live || (label_tag == timebase.xseq - 1'b1
          && labels.model_bank == crossing_bank[label_tag[0]]
          && labels.model_valid == crossing_valid[label_tag[0]]
          && labels.scrub == crossing_scrub[label_tag[0]]));
      h_ports :
      assert ((!meta.valid || (locked && phase == PHASE_W'(1) && timebase.age != '0))
          && (!feat.valid || labels_live));
    end
  end

  // ===========================================================================
  // Cut queue helpers
  // ===========================================================================
  // Queued cut rows carry the target bank, and a target with rows queued is
  // neither valid, active nor read. The queue is empty at a commit, because
  // the node, leaf and trailer words follow the last cut row, one a cycle at
  // most, and the queue drains faster. The head waits at most BEATS cycles
  // for its step RAM, so drain counts BEATS + 1 cycles for every row behind
  // the head and the cycles the head still waits, and idle counts the cycles
  // since the last push. The schedule below is that of FEATURES 16, where the
  // reads of every step fall within one crossing.
  localparam int BEATS = beats_of(FEATURES);
  localparam int Groups = groups_of(ENGINES);
  localparam int QueueAddrW = $clog2(CUT_QUEUE_ROWS);
  localparam int BankBit = WORD_W;
  localparam int StepBit = WORD_W + 1 + $clog2(BEATS) + CUT_STEPS - 1;
  localparam int DrainMax = (BEATS + 1) * CUT_QUEUE_ROWS;
  localparam int IdleW = $clog2(DrainMax + 2);
  localparam logic [IdleW-1:0] IdleMax = '1;
  localparam int NodeWords = node_words(ENGINES, DEPTH);
  localparam int LeafRows = SLOTS * (1 << DEPTH);

  logic                          push;
  logic                          head_valid;
  logic         [           2:0] head_step;
  logic         [QueueAddrW-1:0] write_ptr;
  logic         [QueueAddrW-1:0] read_ptr;
  logic         [QueueAddrW-1:0] unread;
  logic                          queued;
  logic         [ CUT_STEPS-1:0] step_read;
  logic         [ CUT_STEPS-1:0] stage_valid;
  int                            head_wait;
  int                            drain;
  int                            after_cut;
  logic         [     IdleW-1:0] idle;
  img_section_e                  section;
  logic         [           2:0] index;
  logic         [     ROW_W-1:0] row;
  logic         [     ROW_W-1:0] block_last;

  assign push        = u_binning.push;
  assign head_valid  = u_binning.head_valid;
  assign head_step   = 3'(u_binning.head_step);
  assign write_ptr   = u_binning.u_queue.write_ptr;
  assign read_ptr    = u_binning.u_queue.read_ptr;
  assign unread      = write_ptr - read_ptr;
  assign queued      = head_valid || (unread != '0);
  assign step_read   = u_binning.step_read;
  assign stage_valid = u_binning.stage_valid;
  assign head_wait   = step_read[head_step] ? int'(head_step) + BEATS + 1 - int'(phase) : 0;
  assign drain       = (BEATS + 1) * int'(unread) + (head_valid ? head_wait : 0);
  assign section     = u_loader.section;
  assign index       = u_loader.index;
  assign row         = u_loader.row;
  assign block_last  = u_loader.block_last;

  // Image words received after the last cut row
  always_comb begin
    after_cut = 0;
    if (section == SEC_NODE) begin
      after_cut = Groups * SLOTS * ((1 << index) - 1) + int'(u_loader.group) * SLOTS * (1 << index)
          + int'(row);
    end else if (section == SEC_LEAF) begin
      after_cut = NodeWords + int'(u_loader.group) * LeafRows + int'(row);
    end else if (section == SEC_TRAIL) begin
      after_cut = NodeWords + Groups * LeafRows;
    end
  end

  always_ff @(posedge clk) begin
    if (push) idle <= '0;
    else if (idle != IdleMax) idle <= idle + 1'b1;
  end

  always_comb begin
    if (!clk && settled) begin
      // rows and target
      q_queue_owner :
      assert (!(queued || push) || (load_bank == target && target == !active && !activating
          && !pending && !valid[target] && !reading[target] && state != LS_WAIT));
      q_head_bank :
      assert (!head_valid || (u_binning.head_bank == target && head_step < 3'(CUT_STEPS)));
      q_pointers : assert (head_valid || unread <= QueueAddrW'(1));

      // drain against the image words left
      q_schedule :
      assert ((!feat.valid || (locked && phase >= PHASE_W'(2) && phase <= PHASE_W'(BEATS + 1)))
          && (!feat.last || (feat.valid && phase == PHASE_W'(BEATS + 1)))
          && (!feat.lead || phase == PHASE_W'(1)));
      q_drain : assert (!queued || int'(idle) + drain <= DrainMax);
      q_position :
      assert (section == SEC_HEADER || section == SEC_CONST0 || section == SEC_CONST1
          || section == SEC_CUT || idle == IdleMax || after_cut <= int'(idle) + 1);
      q_push :
      assert (!push || section == SEC_CUT || (section == SEC_NODE && index == '0
          && !u_loader.group && row == '0));
      q_trailer : assert (!u_loader.finish_ok || section == SEC_TRAIL);
      q_layout :
      assert ((!(section == SEC_HEADER || section == SEC_CONST0 || section == SEC_CONST1)
          || (index == '0 && !u_loader.group && row == '0))
          && (section != SEC_CUT || (index < 3'(CUT_STEPS) && !u_loader.group
          && int'(block_last) == BEATS * (1 << index) - 1 && row <= block_last))
          && (section != SEC_NODE || (index < 3'(DEPTH) && int'(u_loader.group) < Groups
          && int'(block_last) == SLOTS * (1 << index) - 1 && row <= block_last))
          && (section != SEC_LEAF || (index == '0 && int'(u_loader.group) < Groups
          && int'(block_last) == LeafRows - 1 && row <= block_last)));
    end
  end

  for (genvar k = 1; k < CUT_STEPS; k++) begin : g_stage
    always_comb begin
      if (!clk && settled) begin
        q_stage :
        assert (!stage_valid[k] || (locked && phase >= PHASE_W'(k + 2)
            && phase <= PHASE_W'(k + BEATS + 1)));
      end
    end
  end

  for (genvar i = 0; i < CUT_QUEUE_ROWS; i++) begin : g_row
    logic [QueueAddrW-1:0] behind;

    assign behind = QueueAddrW'(i) - read_ptr;

    always_comb begin
      if (!clk && settled) begin
        q_row_bank :
        assert (behind >= unread || (u_binning.u_queue.u_rows.words[i][BankBit] == target
            && u_binning.u_queue.u_rows.words[i][StepBit+:3] < 3'(CUT_STEPS)));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Traces that show the properties above are not vacuous. A commit needs
  // the whole image and is out of reach of a cover run.
  always_comb begin
    if (!clk && settled && rst_n) begin
      r_cut_row : cover (load.we && load.section == SEC_CUT && load.bank);
      r_cut_write : cover (cut_write && cut_bank && |step_read);
      r_head_waits : cover (head_valid && step_read[head_step] && unread != '0);
      r_meta : cover (meta.valid && meta.tag == '0);
      r_feat : cover (feat.valid && feat.tag == '0 && feat.last);
      r_swap_refused : cover (model_bank.swap_err && locked);
      r_scrub : cover (meta.valid && meta.meta.scrub && meta.meta.status == EV_SCRUB);
    end
  end

endmodule : etn_formal_bank
