// =============================================================================
// etn_bank_control_tb.sv : bank activation, swap, refusal and scrub timing
// =============================================================================

module etn_bank_control_tb;
  import etn_pkg::*;

  parameter int FEATURES = 16;
  parameter int ENGINES = 4;
  parameter int DEPTH = 4;

  localparam int ScoreCycle = t_score(DEPTH, ENGINES);
  localparam int Beats = beats_of(FEATURES);
  localparam int OrbitLen = 3;
  localparam int Cycles = 4096;

  localparam logic [31:0] CtrlRun = 32'h1;
  localparam logic [31:0] CtrlLoad = 32'h2;
  localparam logic [31:0] CtrlAbort = 32'h4;
  localparam logic [31:0] CtrlSwap = 32'h8;
  localparam logic [31:0] SwapIrqs = 32'hC00;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic orbit = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  etn_csr_if csr ();
  etn_play_if play ();
  etn_time_if timebase ();
  etn_feat_if feat ();
  etn_meta_if meta ();
  etn_model_bank_if model_bank ();

  logic [CSR_ADDR_W-1:0] awaddr = '0;
  logic                  awvalid = 1'b0;
  logic                  awready;
  logic [          31:0] wdata = '0;
  logic [           3:0] wstrb = '0;
  logic                  wvalid = 1'b0;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic [CSR_ADDR_W-1:0] araddr = '0;
  logic                  arvalid = 1'b0;
  logic                  arready;
  logic [          31:0] rdata;
  logic [           1:0] rresp;
  logic                  rvalid;
  logic                  irq;

  etn_event_in #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH)
  ) u_event_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(1'b0),
      .s_axis_tdata ('0),
      .s_axis_tuser (1'b0),
      .s_axis_tlast (1'b0),
      .csr          (csr.event_in),
      .play         (play.dst),
      .timebase     (timebase.src),
      .feat         (feat.src),
      .meta         (meta.src),
      .model_bank   (model_bank.timebase)
  );

  etn_regs #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (1)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .csr           (csr.regs),
      .model_bank    (model_bank.regs),
      .irq           (irq)
  );

  // Playback, spy, sequencer and loader status stay idle. The loader's bank
  // outputs follow the schedule of each scenario.
  logic play_source = 1'b0;

  assign play.source = play_source;
  assign play.line_ok = 1'b0;
  assign play.bank = '0;
  assign play.beat = '0;
  assign play.data = '0;

  assign csr.model_ok = 1'b0;
  assign csr.load_drain = 1'b0;
  assign csr.load_cause = LC_NONE;
  assign csr.load_done = 1'b0;
  assign csr.load_err = 1'b0;
  assign csr.model_crc = '0;
  assign csr.trig_valid = 1'b0;
  assign csr.trig_bits = '0;
  assign csr.spy_frame = '0;
  assign csr.spy_busy = 1'b0;
  assign csr.spy_skip = 1'b0;
  assign csr.spy_start = 1'b0;
  assign csr.spy_done = 1'b0;
  assign csr.spy_err = 1'b0;
  assign csr.play_frame = '0;
  assign csr.play_src = 1'b0;
  assign csr.play_busy = 1'b0;
  assign csr.play_miss = 1'b0;
  assign csr.play_start = 1'b0;
  assign csr.play_done = 1'b0;
  assign csr.play_err = 1'b0;

  logic       load_busy = 1'b0;
  logic [1:0] valid = '0;
  logic       commit = 1'b0;
  logic       commit_bank = 1'b0;

  assign csr.load_busy = load_busy;
  assign model_bank.valid = valid;
  assign model_bank.commit = commit;
  assign model_bank.commit_bank = commit_bank;
  assign model_bank.load_wait = 1'b0;

  // ---------------------------------------------------------------------------
  // Schedule, by cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CSR_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
  } write_t;

  logic                         reset_at    [int];
  logic                         orbit_at    [int];
  write_t                       write_at    [int];
  logic        [CSR_ADDR_W-1:0] read_at     [int];
  logic        [          31:0] read_data   [int];
  logic                         busy_at     [int];
  logic        [           1:0] valid_at    [int];
  logic                         commit_at   [int];
  logic                         source_at   [int];

  // sampled outputs, by cycle
  logic                         s_active    [Cycles];
  logic                         s_activating[Cycles];
  logic                         s_pending   [Cycles];
  swap_cause_e                  s_cause     [Cycles];
  logic                         s_done      [Cycles];
  logic                         s_err       [Cycles];
  logic        [           1:0] s_reading   [Cycles];
  logic        [     IRQ_W-1:0] s_irq_status[Cycles];
  logic                         s_irq       [Cycles];
  logic                         s_locked    [Cycles];
  logic                         s_meta_valid[Cycles];
  logic                         s_meta_bank [Cycles];
  logic                         s_meta_model[Cycles];
  logic                         s_feat_valid[Cycles];
  logic        [    BEAT_W-1:0] s_feat_beat [Cycles];
  logic                         s_feat_lead [Cycles];
  logic                         s_feat_bank [Cycles];
  logic                         s_swap_req  [Cycles];
  logic                         s_meta_scrub[Cycles];
  logic        [    STEP_W-1:0] s_meta_step [Cycles];
  ev_status_e                   s_status    [Cycles];
  logic                         s_feat_scrub[Cycles];
  logic        [    STEP_W-1:0] s_feat_step [Cycles];
  logic        [  2*STEP_W-1:0] s_step      [Cycles];

  int                           errors = 0;
  int                           checks = 0;

  // Inputs of cycle c are driven just after its rising edge. Writes and
  // markers are scheduled by the cycle in which they act, which is the cycle
  // after the one they are driven on the pins.
  always @(posedge clk) begin
    cycle = cycle + 1;
    #1;
    rst_n  = !reset_at.exists(cycle);
    orbit  = orbit_at.exists(cycle + 1);
    commit = commit_at.exists(cycle);
    if (commit_at.exists(cycle)) commit_bank = commit_at[cycle];
    if (busy_at.exists(cycle)) load_busy = busy_at[cycle];
    if (valid_at.exists(cycle)) valid = valid_at[cycle];
    awvalid = write_at.exists(cycle + 1);
    wvalid  = write_at.exists(cycle + 1);
    if (write_at.exists(cycle + 1)) begin
      awaddr = write_at[cycle+1].addr;
      wdata  = write_at[cycle+1].data;
      wstrb  = write_at[cycle+1].strb;
    end
    arvalid = read_at.exists(cycle);
    if (read_at.exists(cycle)) araddr = read_at[cycle];
    play_source = source_at.exists(cycle);
  end

  // Outputs of cycle c are sampled late in the cycle
  always @(posedge clk) begin
    #8;
    if (cycle < Cycles) begin
      s_active[cycle]     = model_bank.active;
      s_activating[cycle] = model_bank.activating;
      s_pending[cycle]    = model_bank.swap_pending;
      s_cause[cycle]      = model_bank.swap_cause;
      s_done[cycle]       = model_bank.swap_done;
      s_err[cycle]        = model_bank.swap_err;
      s_reading[cycle]    = model_bank.reading;
      s_irq_status[cycle] = u_regs.irq_status;
      s_irq[cycle]        = irq;
      s_locked[cycle]     = timebase.locked;
      s_meta_valid[cycle] = meta.valid;
      s_meta_bank[cycle]  = meta.meta.model_bank;
      s_meta_model[cycle] = meta.meta.model_valid;
      s_feat_valid[cycle] = feat.valid;
      s_feat_beat[cycle]  = feat.beat;
      s_feat_lead[cycle]  = feat.lead;
      s_feat_bank[cycle]  = feat.model_bank;
      s_swap_req[cycle]   = model_bank.swap_req;
      s_meta_scrub[cycle] = meta.meta.scrub;
      s_meta_step[cycle]  = meta.meta.step;
      s_status[cycle]     = meta.meta.status;
      s_feat_scrub[cycle] = feat.scrub;
      s_feat_step[cycle]  = feat.step;
      s_step[cycle]       = csr.scrub_step;
    end
    if (write_at.exists(cycle + 1) && !(awready && wready)) begin
      errors++;
      $display("cycle %0d: write to 0x%03h not accepted", cycle, write_at[cycle+1].addr);
    end
    if (bvalid != write_at.exists(cycle - 1)) begin
      errors++;
      $display("cycle %0d: BVALID %0d", cycle, bvalid);
    end
    if (read_at.exists(cycle) && !arready) begin
      errors++;
      $display("cycle %0d: read of 0x%03h not accepted", cycle, read_at[cycle]);
    end
    if (read_at.exists(cycle - 1)) read_data[cycle-1] = rdata;
  end

  // ---------------------------------------------------------------------------
  // Schedule and check helpers
  // ---------------------------------------------------------------------------
  function automatic void write(input int c, input logic [CSR_ADDR_W-1:0] addr,
                                input logic [31:0] data, input logic [3:0] strb = 4'hF);
    write_at[c] = '{addr: addr, data: data, strb: strb};
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic void check_read(input int c, input logic [31:0] mask, input logic [31:0] value,
                                     input string what);
    check(read_data.exists(c) && ((read_data[c] & mask) == value), $sformatf(
          "%s: read in cycle %0d gave 0x%08h, expected 0x%08h under 0x%08h",
          what,
          c,
          read_data.exists(
              c
          ) ? read_data[c] : 32'hDEAD_BEEF,
          value,
          mask
          ));
  endfunction

  // A refused SWAP or a cancel in cycle w: cause from w + 1, error pulse in
  // w + 1 only, IRQ_STATUS bit from w + 2
  function automatic void check_error(input int w, input swap_cause_e cause, input string what);
    check(s_cause[w+1] == cause, $sformatf(
          "%s: cause %0d in cycle %0d, expected %0d", what, s_cause[w+1], w + 1, cause));
    check(!s_err[w] && s_err[w+1] && !s_err[w+2], $sformatf("%s: error pulse at %0d", what, w + 1));
    check(s_irq_status[w+2][IRQ_SWAP_ERR], $sformatf("%s: SWAP_ERR at %0d", what, w + 2));
  endfunction

  // A swap in boundary cycle b
  function automatic void check_swap(input int b, input logic to_bank, input string what);
    check(s_active[b] == !to_bank && s_active[b+1] == to_bank, $sformatf(
          "%s: active %0d to %0d at %0d", what, s_active[b], s_active[b+1], b));
    check(s_pending[b] && !s_pending[b+1], $sformatf("%s: pending cleared at %0d", what, b + 1));
    check(!s_done[b] && s_done[b+1] && !s_done[b+2], $sformatf("%s: done pulse", what));
    check(!s_irq_status[b+1][IRQ_SWAP_DONE] && s_irq_status[b+2][IRQ_SWAP_DONE], $sformatf(
          "%s: SWAP_DONE from %0d", what, b + 2));
  endfunction

  function automatic void check_no_change(input int from, input int to, input string what);
    for (int c = from; c < to; c++) begin
      check(s_active[c+1] == s_active[c] && !s_done[c+1], $sformatf(
            "%s: no swap in cycle %0d", what, c));
    end
  endfunction

  // Crossing with cycle 0 at c: label at c + T_META, lead at c + T_FEAT - 1
  function automatic void check_crossing(input int c, input logic bank, input logic model,
                                         input string what);
    check(
        s_meta_valid[c+T_META] && s_meta_bank[c+T_META] == bank && s_meta_model[c+T_META] == model,
        $sformatf(
        "%s: crossing of %0d label bank %0d valid %0d, expected %0d %0d",
        what,
        c,
        s_meta_bank[c+T_META],
        s_meta_model[c+T_META],
        bank,
        model
        ));
    check(s_feat_lead[c+T_FEAT-1] && !s_feat_valid[c+T_FEAT-1] && s_feat_bank[c+T_FEAT-1] == bank,
          $sformatf("%s: lead of crossing %0d", what, c));
    for (int k = 0; k < Beats; k++) begin
      check(
          s_feat_valid[c+T_FEAT+k] && s_feat_beat[c+T_FEAT+k] == BEAT_W'(k) &&
                !s_feat_lead[c+T_FEAT+k] && s_feat_bank[c+T_FEAT+k] == bank,
          $sformatf("%s: beat %0d of crossing %0d", what, k, c));
    end
  endfunction

  // Scrub crossing with cycle 0 at c, or a crossing that does not scrub
  function automatic void check_scrub(input int c, input logic scrub, input logic bank,
                                      input int step, input string what);
    check(
        s_meta_valid[c+T_META] && s_meta_scrub[c+T_META] == scrub && (!scrub ||
          (s_meta_bank[c+T_META] == bank && s_meta_model[c+T_META] &&
           int'(s_meta_step[c+T_META]) == step && s_status[c+T_META] == EV_SCRUB)),
        $sformatf(
        "%s: crossing of %0d scrub %0d bank %0d step %0d status %0d, expected %0d %0d %0d",
        what,
        c,
        s_meta_scrub[c+T_META],
        s_meta_bank[c+T_META],
        s_meta_step[c+T_META],
        s_status[c+T_META],
        scrub,
        bank,
        step
        ));
    check(s_feat_scrub[c+T_FEAT-1] == scrub && (!scrub || int'(s_feat_step[c+T_FEAT-1]) == step),
          $sformatf("%s: lead of crossing %0d", what, c));
  endfunction

  // Reset in cycles base and base + 1, first cycle out of reset returned
  function automatic int reset_from(input int base);
    reset_at[base] = 1'b1;
    reset_at[base+1] = 1'b1;
    busy_at[base] = 1'b0;
    valid_at[base] = '0;
    return base + 2;
  endfunction

  task automatic run_to(input int c);
    while (cycle < c) @(posedge clk);
    #9;
  endtask

  // ---------------------------------------------------------------------------
  // Scenario A: reset values, refusals before lock, activation before lock
  // ---------------------------------------------------------------------------
  task automatic scenario_a(input int base, output int next);
    int t0;
    int w;
    int t;
    int lock;

    t0 = reset_from(base);

    read_at[t0] = R_STATUS;
    read_at[t0+2] = R_VERSION;
    write(t0 + 2, R_SWAP_ORBIT, 32'h1234_5678);
    write(t0 + 5, R_SWAP_ORBIT, 32'hAABB_CCDD, 4'b0101);
    read_at[t0+8] = R_SWAP_ORBIT;
    write(t0 + 8, R_IRQ_ENABLE, SwapIrqs);

    // SWAP before lock, read in the write cycle returns the old cause
    w = t0 + 11;
    write(w, R_CTRL, CtrlSwap);
    read_at[w]   = R_STATUS;
    read_at[w+2] = R_STATUS;
    read_at[w+4] = R_CTRL;
    write(w + 4, R_IRQ_STATUS, SwapIrqs);
    write(w + 7, R_CTRL, CtrlSwap | CtrlLoad);
    write(w + 10, R_CTRL, CtrlSwap | CtrlAbort);
    write(w + 13, R_CTRL, CtrlAbort);

    // First load commits before lock with RUN clear
    busy_at[t0+26] = 1'b1;
    t = t0 + 40;
    commit_at[t] = 1'b1;
    busy_at[t+1] = 1'b0;
    valid_at[t+1] = 2'b10;
    write(t + 1, R_CTRL, CtrlSwap);
    read_at[t+2] = R_STATUS;
    write(t + 4, R_ORBIT_LEN, OrbitLen);

    // Lock, SWAP in the lock cycle, then with no valid shadow
    lock = t0 + 60;
    orbit_at[lock] = 1'b1;
    write(lock, R_CTRL, CtrlSwap);
    write(lock + 3, R_CTRL, CtrlSwap);
    next = lock + 80;
    run_to(next - 1);

    check_read(t0, '1, 32'h0, "STATUS after reset");
    check_read(t0 + 2, '1, VERSION_VALUE, "VERSION");
    check_read(t0 + 8, '1, 32'h12BB_56DD, "SWAP_ORBIT by lanes");
    check(s_cause[t0] == SC_NONE && !s_active[t0] && !s_pending[t0], "reset bank state");

    check_read(w, 32'hF_F000, 32'h0, "STATUS in the SWAP cycle");
    check_error(w, SC_UNLOCKED, "SWAP unlocked");
    check(!s_irq_status[w+1][IRQ_SWAP_ERR], "SWAP_ERR clear in w + 1");
    check(!s_irq[w+1] && s_irq[w+2], "irq from w + 2");
    check_read(w + 2, 32'hF_F000, 32'h5_0000, "STATUS after SWAP unlocked");
    check_read(w + 4, 32'hF, 32'h0, "CTRL reads SWAP as 0");
    check(!s_irq_status[w+6][IRQ_SWAP_ERR], "SWAP_ERR cleared");
    check_error(w + 7, SC_WITH_LOAD, "SWAP with LOAD unlocked");
    check(!s_swap_req[w+10] && s_cause[w+11] == SC_WITH_LOAD && !s_err[w+11], "SWAP with ABORT");
    check(s_cause[w+14] == SC_WITH_LOAD && !s_err[w+14], "ABORT alone, nothing pending");

    check(!s_activating[t] && s_activating[t+1] && !s_activating[t+2],
          "activation window unlocked");
    check(!s_active[t+1] && s_active[t+2], "activation unlocked in t + 3");
    check_error(t + 1, SC_UNLOCKED, "SWAP in the activation cycle before lock");
    check_read(t + 2, 32'hF_F008, 32'h5_5000, "STATUS after activation");

    check(!s_locked[lock] && s_locked[lock+1], "lock");
    check_error(lock, SC_UNLOCKED, "SWAP in the lock cycle");
    check_error(lock + 3, SC_NO_SHADOW, "SWAP without shadow");
    check_crossing(lock, 1'b1, 1'b1, "lock crossing");
    check_crossing(lock + 10, 1'b1, 1'b1, "second crossing");
    check(s_reading[lock-1] == 2'b00 && s_reading[lock] == 2'b10, "reading from the lock cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario B: activation at a crossing, shadow load, swaps and meetings
  // ---------------------------------------------------------------------------
  task automatic scenario_b(input int base, output int next);
    int t0;
    int lock;
    int t;
    int reset_boundary;
    logic [31:0] run = CtrlRun;
    int clear_at[] = '{100, 137, 176, 207, 236, 268, 388, 398, 458};

    t0   = reset_from(base);
    lock = t0 + 10;

    write(t0 + 2, R_ORBIT_LEN, OrbitLen);
    for (int k = 0; k <= 39; k += OrbitLen) orbit_at[lock+10*k] = 1'b1;

    // Crossing k has cycle 0 at lock + 10k and orbit count k / 3, and the
    // marker at crossing 40 reloads BX and advances the count to 14
    orbit_at[lock+400] = 1'b1;

    // First load, RUN clear, commit in phase 5 of crossing 2
    busy_at[t0+4] = 1'b1;
    t = lock + 25;
    commit_at[t] = 1'b1;
    busy_at[t+1] = 1'b0;
    valid_at[t+1] = 2'b10;
    write(lock + 27, R_CTRL, CtrlSwap);
    write(lock + 33, R_CTRL, run);

    // Second load into the shadow with RUN set, SWAP during and at the commit
    busy_at[lock+40] = 1'b1;
    write(lock + 42, R_CTRL, run | CtrlSwap);
    commit_at[lock+60] = 1'b0;
    write(lock + 60, R_CTRL, run | CtrlSwap);
    busy_at[lock+61]  = 1'b0;
    valid_at[lock+61] = 2'b11;

    // Swap at orbit 4 (crossing 12), SWAP while pending, later SWAP_ORBIT
    write(lock + 63, R_SWAP_ORBIT, 32'd4);
    write(lock + 66, R_CTRL, run | CtrlSwap);
    write(lock + 70, R_CTRL, run | CtrlSwap);
    write(lock + 74, R_SWAP_ORBIT, 32'd9);
    read_at[lock+68]  = R_STATUS;
    read_at[lock+122] = R_STATUS;

    // ABORT cancels, then ABORT in the boundary cycle of crossing 15
    write(lock + 130, R_CTRL, run | CtrlSwap);
    write(lock + 140, R_CTRL, run | CtrlAbort);
    write(lock + 143, R_SWAP_ORBIT, 32'd0);
    write(lock + 146, R_CTRL, run | CtrlSwap);
    write(lock + 150, R_CTRL, run | CtrlAbort);

    // SWAP, then SWAP with LOAD, in a boundary cycle
    write(lock + 153, R_CTRL, run | CtrlSwap);
    write(lock + 180, R_CTRL, run | CtrlSwap);
    write(lock + 183, R_CTRL, run | CtrlSwap);
    write(lock + 210, R_CTRL, run | CtrlSwap | CtrlLoad);

    // SWAP in the cycle before a boundary
    write(lock + 239, R_CTRL, run | CtrlSwap);

    // O - S = 2^31 - 1 swaps at crossing 27, O - S = 2^31 never does
    write(lock + 242, R_SWAP_ORBIT, 32'h8000_000A);
    write(lock + 245, R_CTRL, run | CtrlSwap);
    write(lock + 274, R_CTRL, run | CtrlSwap);
    write(lock + 335, R_CTRL, run | CtrlAbort);

    // O - S = -1 does not swap at crossing 36, O - S = 0 swaps at crossing 39
    write(lock + 339, R_SWAP_ORBIT, 32'd13);
    write(lock + 342, R_CTRL, run | CtrlSwap);

    // Marker reload at crossing 40, then a wrap without marker
    write(lock + 380, R_SWAP_ORBIT, 32'd14);
    write(lock + 392, R_CTRL, run | CtrlSwap);
    write(lock + 404, R_SWAP_ORBIT, 32'd16);
    write(lock + 410, R_CTRL, run | CtrlSwap);

    // SWAP_DONE cleared ahead of each swap
    foreach (clear_at[i]) write(lock + clear_at[i], R_IRQ_STATUS, SwapIrqs);

    // Reset in a boundary cycle
    write(lock + 469, R_SWAP_ORBIT, 32'd0);
    write(lock + 472, R_CTRL, run | CtrlSwap);
    reset_boundary = lock + 490;
    reset_at[reset_boundary] = 1'b1;
    busy_at[reset_boundary] = 1'b0;
    valid_at[reset_boundary] = '0;

    next = reset_boundary + 10;
    run_to(next - 1);

    // activation at the first cycle 0 after the commit
    check(s_activating[t+1] && s_activating[lock+30] && !s_activating[lock+31],
          "activation waits for the crossing");
    check(!s_active[lock+30] && s_active[lock+31], "activation at crossing 3");
    check_error(lock + 27, SC_ACTIVATING, "SWAP while the commit waits");
    check_crossing(lock + 20, 1'b0, 1'b0, "crossing before activation");
    check_crossing(lock + 30, 1'b1, 1'b1, "crossing at activation");
    check(s_reading[lock+20+ScoreCycle] == 2'b11 && s_reading[lock+21+ScoreCycle] == 2'b10,
          "bank 0 read to T_SCORE of its last crossing");

    // shadow load with RUN set
    check_error(lock + 42, SC_LOAD_BUSY, "SWAP during a load");
    check_error(lock + 60, SC_LOAD_BUSY, "SWAP in the commit cycle");
    check(!s_activating[lock+61] && s_active[lock+71], "no activation with RUN set");

    // swap at orbit 4
    check(s_pending[lock+67] && !s_pending[lock+66] && s_cause[lock+67] == SC_NONE,
          "SWAP accepted");
    check_error(lock + 70, SC_PENDING, "SWAP while pending");
    check_read(lock + 68, 32'hF_F008, 32'h0_F000, "STATUS with a swap pending");
    check_read(lock + 122, 32'hF_F008, 32'h1_6000, "STATUS after the swap");
    check(s_pending[lock+71], "still pending");
    check_no_change(lock + 67, lock + 120, "before orbit 4");
    check_swap(lock + 120, 1'b0, "swap at orbit 4");
    check(s_cause[lock+121] == SC_DONE, "cause DONE");
    check_crossing(lock + 110, 1'b1, 1'b1, "crossing before the swap");
    check_crossing(lock + 120, 1'b0, 1'b1, "crossing at the swap");

    // ABORT
    check(s_pending[lock+131], "SWAP to orbit 9 pending");
    check(!s_pending[lock+141] && s_pending[lock+140], "ABORT cancels");
    check_error(lock + 140, SC_ABORT, "ABORT");
    check_swap(lock + 150, 1'b1, "ABORT in the boundary cycle");
    check(s_cause[lock+151] == SC_DONE && !s_err[lock+151], "ABORT at the boundary ignored");

    // SWAP and SWAP with LOAD at a boundary
    check_swap(lock + 180, 1'b0, "SWAP in the boundary cycle");
    check_error(lock + 180, SC_PENDING, "SWAP in the boundary cycle");
    check_swap(lock + 210, 1'b1, "SWAP with LOAD in the boundary cycle");
    check_error(lock + 210, SC_WITH_LOAD, "SWAP with LOAD in the boundary cycle");

    // SWAP one cycle before the boundary
    check_swap(lock + 240, 1'b0, "SWAP in the cycle before a boundary");

    // compare window
    check_swap(lock + 270, 1'b1, "O - S = 2^31 - 1");
    check_no_change(lock + 275, lock + 335, "O - S = 2^31");
    check(s_pending[lock+335] && !s_pending[lock+336], "far swap cancelled by ABORT");
    check_no_change(lock + 343, lock + 390, "O - S = -1");
    check_swap(lock + 390, 1'b0, "O - S = 0");
    check_swap(lock + 400, 1'b1, "marker reload");
    check_no_change(lock + 411, lock + 460, "wrap without marker, orbit 15");
    check_swap(lock + 460, 1'b0, "wrap without marker, orbit 16");

    // reset in the boundary cycle
    check(s_pending[reset_boundary] && !s_active[reset_boundary], "pending before reset");
    check(
        !s_active[reset_boundary+1] && !s_pending[reset_boundary+1] && !s_done[reset_boundary+1] &&
              s_cause[reset_boundary+1] == SC_NONE && s_irq_status[reset_boundary+1] == '0,
        "reset in the boundary cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario C: RUN at the commit and the bank valid bit
  // ---------------------------------------------------------------------------
  task automatic scenario_c(input int base, output int next);
    int t0;
    int lock;

    t0   = reset_from(base);
    lock = t0 + 10;

    write(t0 + 1, R_ORBIT_LEN, OrbitLen);
    write(t0 + 4, R_CTRL, CtrlRun);
    orbit_at[lock] = 1'b1;

    // RUN set and no valid bank: the commit activates
    busy_at[t0+6] = 1'b1;
    commit_at[lock+15] = 1'b1;
    busy_at[lock+16] = 1'b0;
    valid_at[lock+16] = 2'b10;

    // RUN cleared in the commit cycle: the commit sees RUN set
    busy_at[lock+30] = 1'b1;
    commit_at[lock+39] = 1'b0;
    write(lock + 39, R_CTRL, 32'h0);
    busy_at[lock+40]   = 1'b0;
    valid_at[lock+40]  = 2'b11;

    // RUN set in the commit cycle: the commit sees RUN clear, and the next
    // cycle is cycle 0
    valid_at[lock+50]  = 2'b10;
    busy_at[lock+50]   = 1'b1;
    commit_at[lock+69] = 1'b0;
    write(lock + 69, R_CTRL, CtrlRun);
    busy_at[lock+70]  = 1'b0;
    valid_at[lock+70] = 2'b11;

    // RUN cleared after the crossing sampled it: the commit sees RUN clear
    write(lock + 82, R_CTRL, 32'h0);
    valid_at[lock+84] = 2'b01;
    busy_at[lock+84] = 1'b1;
    commit_at[lock+89] = 1'b1;
    busy_at[lock+90] = 1'b0;
    valid_at[lock+90] = 2'b11;

    next = lock + 140;
    run_to(next - 1);

    check(!s_active[lock+20] && s_active[lock+21], "activation with no valid active bank");
    check_crossing(lock + 10, 1'b0, 1'b0, "crossing before the first model");
    check_crossing(lock + 20, 1'b1, 1'b1, "crossing of the first model");
    check(s_reading[lock+10+ScoreCycle][0] && !s_reading[lock+11+ScoreCycle][0],
          "bank 0 reading ends at T_SCORE");
    check(!s_reading[lock+19][1] && s_reading[lock+20][1], "bank 1 reading from cycle 0");

    check(!s_activating[lock+40] && s_active[lock+51], "RUN cleared at the commit");
    check(s_activating[lock+70] && !s_activating[lock+71], "commit waits one cycle");
    check(s_active[lock+70] && !s_active[lock+71], "RUN set at the commit");
    check_crossing(lock + 60, 1'b1, 1'b1, "crossing before the second activation");
    check_crossing(lock + 70, 1'b0, 1'b1, "crossing at the second activation");
    check(s_activating[lock+90] && !s_active[lock+90] && s_active[lock+91],
          "RUN cleared within the crossing before the commit");
    check_crossing(lock + 90, 1'b1, 1'b1, "crossing at the third activation");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario D: scrub crossings, their banks and steps
  // ---------------------------------------------------------------------------
  // The window runs from BX 2 to BX 0 across the wrap, so crossing k of
  // orbit length 3 scrubs when k % 3 is 0 or 2. It starts at crossing 3,
  // because the SCRUB write in cycle 0 of crossing 2 applies from the next one.
  task automatic scenario_d(input int base, output int next);
    int t0;
    int lock;
    logic [31:0] run = CtrlRun;
    logic [31:0] window = 32'h8000_0002;

    t0   = reset_from(base);
    lock = t0 + 10;

    write(t0 + 2, R_ORBIT_LEN, OrbitLen);
    for (int k = 0; k <= 33; k += OrbitLen) orbit_at[lock+10*k] = 1'b1;

    // Bank 1 loaded and active before lock, RUN set after lock
    busy_at[t0+3]   = 1'b1;
    commit_at[t0+6] = 1'b1;
    busy_at[t0+7]   = 1'b0;
    valid_at[t0+7]  = 2'b10;
    write(lock + 5, R_CTRL, run);

    // SCRUB written in cycle 0 of crossing 2
    write(lock + 20, R_SCRUB, window);

    // Bank 0 loaded into the shadow, so scrub crossings alternate
    busy_at[lock+62] = 1'b1;
    commit_at[lock+75] = 1'b0;
    busy_at[lock+76] = 1'b0;
    valid_at[lock+76] = 2'b11;

    // LOAD in cycle 0 of crossing 12, which takes the shadow, committed after
    // the crossing's cycle T_SCORE
    busy_at[lock+121] = 1'b1;
    valid_at[lock+121] = 2'b10;
    commit_at[lock+195] = 1'b0;
    busy_at[lock+196] = 1'b0;
    valid_at[lock+196] = 2'b11;

    // Playback is the source of crossing 18
    source_at[lock+180] = 1'b1;

    // Swap at the BX 0 crossing 21, orbit 7
    write(lock + 197, R_SWAP_ORBIT, 32'd7);
    write(lock + 203, R_CTRL, run | CtrlSwap);

    // Bank 1 reloaded with RUN clear, activated in cycle 0 of crossing 27
    write(lock + 245, R_CTRL, 32'h0);
    busy_at[lock+246] = 1'b1;
    valid_at[lock+246] = 2'b01;
    commit_at[lock+265] = 1'b1;
    busy_at[lock+266] = 1'b0;
    valid_at[lock+266] = 2'b11;

    // A load busy over cycle 0 of crossing 32 that leaves both banks valid, as
    // a refused LOAD does
    busy_at[lock+318] = 1'b1;
    busy_at[lock+321] = 1'b0;

    next = lock + 340 + ScoreCycle;
    run_to(next - 1);

    // SCRUB in cycle 0, and the active bank alone while the shadow is invalid
    check_scrub(lock + 20, 1'b0, 1'b0, 0, "SCRUB written in cycle 0");
    check_scrub(lock + 30, 1'b1, 1'b1, 0, "first scrub crossing");
    check_scrub(lock + 40, 1'b0, 1'b0, 0, "BX 1 outside the window");
    check_scrub(lock + 50, 1'b1, 1'b1, 1, "BX 2");
    check_scrub(lock + 60, 1'b1, 1'b1, 2, "BX 0");

    // alternation once the shadow is valid
    check_scrub(lock + 80, 1'b1, 1'b1, 3, "alternation, active bank");
    check_scrub(lock + 90, 1'b1, 1'b0, 0, "alternation, shadow bank");
    check_scrub(lock + 110, 1'b1, 1'b1, 4, "alternation, active bank again");

    // LOAD in cycle 0 of a scrub crossing of the shadow
    check_scrub(lock + 120, 1'b1, 1'b0, 1, "LOAD in cycle 0 of a shadow scrub crossing");
    check(
        s_reading[lock+120][0] && s_reading[lock+120+ScoreCycle][0] &&
          !s_reading[lock+121+ScoreCycle][0],
        "shadow read to T_SCORE of its scrub crossing");
    check_scrub(lock + 140, 1'b1, 1'b1, 5, "busy load, active bank");
    check_scrub(lock + 150, 1'b1, 1'b1, 6, "busy load, active bank again");

    // playback crossing in the window
    check_scrub(lock + 170, 1'b1, 1'b1, 7, "before playback");
    check_scrub(lock + 180, 1'b0, 1'b0, 0, "playback in the window");
    check(
        s_step[lock+195] == {STEP_W'(8), STEP_W'(2)} && s_step[lock+196] == {
          STEP_W'(8), STEP_W'(0)},
        "step restarted at the commit");
    check_scrub(lock + 200, 1'b1, 1'b1, 8, "stream again, no step taken by playback");

    // swap at BX 0 within the window
    check_swap(lock + 210, 1'b0, "swap in a scrub crossing");
    check_scrub(lock + 210, 1'b1, 1'b1, 9, "swap at BX 0, shadow after the swap");
    check_scrub(lock + 230, 1'b1, 1'b0, 0, "after the swap, active bank");
    check_scrub(lock + 240, 1'b1, 1'b1, 10, "after the swap, shadow bank");

    // activation in cycle 0 of a scrub crossing
    check_scrub(lock + 260, 1'b1, 1'b0, 1, "busy load before the activation");
    check(!s_active[lock+270] && s_active[lock+271], "activation at crossing 27");
    check_scrub(lock + 270, 1'b1, 1'b1, 0, "activation, active bank after it");
    check_scrub(lock + 290, 1'b1, 1'b0, 2, "after the activation, shadow bank");

    // BUSY at the start of cycle 0 keeps the crossing on the active bank and
    // the alternation bit as it was
    check_scrub(lock + 300, 1'b1, 1'b1, 1, "before the busy crossing");
    check_scrub(lock + 320, 1'b1, 1'b1, 2, "busy with a valid shadow");
    check_scrub(lock + 330, 1'b1, 1'b0, 3, "shadow after the busy crossing");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int next;
    scenario_a(1, next);
    scenario_b(next, next);
    scenario_c(next, next);
    scenario_d(next, next);
    if (checks == 0) errors++;
    if (errors == 0) $display("PASS bank control, %0d checks", checks);
    else $display("FAIL bank control: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule : etn_bank_control_tb
