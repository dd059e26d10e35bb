// =============================================================================
// etn_regs_pair.svh : etn_regs wiring of the register miters
// =============================================================================

// Both register miters (etn_equiv_regs.sv, etn_m42_regs_miter.sv) wire their
// two copies of etn_regs through these macros. The module that takes them
// must have the AXI4-Lite and status inputs of etn_regs by name, clk, rst_n
// and the parameters FEATURES, ENGINES, DEPTH and CLASSES. The commit bank is
// an argument, because the m42 miter gives each copy its own.

// Unit status and bank state into one copy
`define REGS_PAIR_INPUTS(CSR, BANK, COMMIT_BANK) \
  assign CSR.model_ok      = model_ok; \
  assign CSR.load_busy     = load_busy; \
  assign CSR.load_drain    = load_drain; \
  assign CSR.load_cause    = load_cause_e'(load_cause); \
  assign CSR.load_done     = load_done; \
  assign CSR.load_err      = load_err; \
  assign CSR.model_crc     = model_crc; \
  assign CSR.locked        = locked; \
  assign CSR.bx            = bx; \
  assign CSR.orbit         = orbit; \
  assign CSR.err_short     = err_short; \
  assign CSR.err_long      = err_long; \
  assign CSR.err_late      = err_late; \
  assign CSR.err_missing   = err_missing; \
  assign CSR.err_extra     = err_extra; \
  assign CSR.err_stray     = err_stray; \
  assign CSR.err_orbit     = err_orbit; \
  assign CSR.trig_valid    = trig_valid; \
  assign CSR.trig_bits     = trig_bits; \
  assign CSR.spy_frame     = spy_frame; \
  assign CSR.spy_busy      = spy_busy; \
  assign CSR.spy_skip      = spy_skip; \
  assign CSR.spy_start     = spy_start; \
  assign CSR.spy_done      = spy_done; \
  assign CSR.spy_err       = spy_err; \
  assign CSR.play_frame    = play_frame; \
  assign CSR.play_src      = play_src; \
  assign CSR.play_busy     = play_busy; \
  assign CSR.play_miss     = play_miss; \
  assign CSR.play_start    = play_start; \
  assign CSR.play_done     = play_done; \
  assign CSR.play_err      = play_err; \
  assign BANK.active       = active; \
  assign BANK.swap_pending = swap_pending; \
  assign BANK.swap_cause   = swap_cause_e'(swap_cause); \
  assign BANK.swap_done    = swap_done; \
  assign BANK.swap_err     = swap_err; \
  assign BANK.valid        = valid; \
  assign BANK.load_wait    = load_wait; \
  assign BANK.commit       = commit; \
  assign BANK.commit_bank  = COMMIT_BANK; \
  assign CSR.scrub_step    = scrub_step; \
  assign CSR.inject_take   = inject_take; \
  assign CSR.perr_valid    = perr_valid; \
  assign CSR.perr_classes  = perr_classes; \
  assign CSR.perr_bank     = perr_bank; \
  assign CSR.perr_scrub    = perr_scrub; \
  assign CSR.perr_step     = perr_step; \
  assign CSR.perr_bx       = perr_bx; \
  assign CSR.perr_orbit    = perr_orbit; \
  assign CSR.pass_done     = pass_done; \
  assign CSR.pass_bank     = pass_bank;

// One copy on the AXI4-Lite inputs, its outputs into PORT
`define REGS_PAIR_UNIT(MODULE, NAME, PORT, CSR, BANK) \
  MODULE #( \
      .FEATURES(FEATURES), \
      .ENGINES (ENGINES), \
      .DEPTH   (DEPTH), \
      .CLASSES (CLASSES) \
  ) NAME ( \
      .clk           (clk), \
      .rst_n         (rst_n), \
      .s_axil_awaddr (s_axil_awaddr), \
      .s_axil_awprot (s_axil_awprot), \
      .s_axil_awvalid(s_axil_awvalid), \
      .s_axil_awready(PORT.awready), \
      .s_axil_wdata  (s_axil_wdata), \
      .s_axil_wstrb  (s_axil_wstrb), \
      .s_axil_wvalid (s_axil_wvalid), \
      .s_axil_wready (PORT.wready), \
      .s_axil_bresp  (PORT.bresp), \
      .s_axil_bvalid (PORT.bvalid), \
      .s_axil_bready (s_axil_bready), \
      .s_axil_araddr (s_axil_araddr), \
      .s_axil_arprot (s_axil_arprot), \
      .s_axil_arvalid(s_axil_arvalid), \
      .s_axil_arready(PORT.arready), \
      .s_axil_rdata  (PORT.rdata), \
      .s_axil_rresp  (PORT.rresp), \
      .s_axil_rvalid (PORT.rvalid), \
      .s_axil_rready (s_axil_rready), \
      .csr           (CSR.regs), \
      .model_bank    (BANK.regs), \
      .irq           (PORT.irq) \
  );

// Equal registers of copies A and B, slots in range. A slot past the last row
// would read a word that the RAM model leaves free, so the slots are held in
// range as part of the relation.
`define REGS_PAIR_SAME_STATE(A, B) \
  localparam int Rows = 12 + 2 * MAX_CLASSES; \
 \
  logic            same_state; \
  logic [Rows-1:0] same_row; \
 \
  assign same_state = (A.u_axil.aw_held == B.u_axil.aw_held) && \
      (A.u_axil.w_held == B.u_axil.w_held) && \
      (A.u_axil.b_pending == B.u_axil.b_pending) && \
      (A.u_axil.wr_en == B.u_axil.wr_en) && \
      (A.u_axil.b_err == B.u_axil.b_err) && \
      (A.u_axil.aw_index == B.u_axil.aw_index) && \
      (A.u_axil.w_data == B.u_axil.w_data) && \
      (A.u_axil.w_strb == B.u_axil.w_strb) && \
      (A.u_axil.r_pending == B.u_axil.r_pending) && \
      (A.u_axil.r_err == B.u_axil.r_err) && \
      (A.u_axil.r_data == B.u_axil.r_data) && \
      (A.rw_word == B.rw_word) && \
      (A.rate_fresh == B.rate_fresh) && \
      (A.rate_left == B.rate_left) && \
      (A.rate_bank == B.rate_bank) && \
      (A.slot == B.slot) && (A.slot < Rows) && \
      (A.slot_q == B.slot_q) && (A.slot_q < Rows) && \
      (A.read_counter_q == B.read_counter_q) && \
      (A.read_fresh_q == B.read_fresh_q) && \
      (A.read_pend_q == B.read_pend_q) && \
      (A.read_sat_q == B.read_sat_q) && \
      (A.u_counts.words == B.u_counts.words) && \
      (A.u_counts.rdata == B.u_counts.rdata) && \
      (A.u_count_copy.words == B.u_count_copy.words) && \
      (A.u_count_copy.rdata == B.u_count_copy.rdata) && \
      (A.irq_status == B.irq_status) && \
      (A.upper_fresh == B.upper_fresh) && \
      (A.upper_pend == B.upper_pend) && \
      (A.read_pass_q == B.read_pass_q) && \
      (A.read_upper_fresh_q == B.read_upper_fresh_q) && \
      (A.read_upper_pend_q == B.read_upper_pend_q) && \
      (A.perr_sticky == B.perr_sticky) && \
      (A.captured == B.captured) && \
      (A.capture_bx == B.capture_bx) && \
      (A.capture_classes == B.capture_classes) && \
      (A.capture_bank == B.capture_bank) && \
      (A.capture_scrub == B.capture_scrub) && \
      (A.capture_step == B.capture_step) && \
      (A.capture_orbit == B.capture_orbit) && \
      (A.inject_arm == B.inject_arm) && (same_row == '1); \
 \
  for (genvar r = 0; r < Rows; r++) begin : g_row \
    assign same_row[r] = (A.g_row[r].fresh == B.g_row[r].fresh) && \
        (A.g_row[r].pend == B.g_row[r].pend); \
  end

// Equal register port, fields and bank commands
`define REGS_PAIR_SAME_OUTPUTS(PORT_A, PORT_B, CSR_A, CSR_B, BANK_A, BANK_B) \
  always_comb begin \
    assert (PORT_A == PORT_B); \
 \
    assert (CSR_A.run == CSR_B.run); \
    assert (CSR_A.orbit_len == CSR_B.orbit_len); \
    assert (CSR_A.prescale == CSR_B.prescale); \
    assert (CSR_A.prescale_wr == CSR_B.prescale_wr); \
    assert (CSR_A.model_base == CSR_B.model_base); \
    assert (CSR_A.model_len == CSR_B.model_len); \
    assert (CSR_A.model_line == CSR_B.model_line); \
    assert (CSR_A.model_stride == CSR_B.model_stride); \
    assert (CSR_A.load_req == CSR_B.load_req); \
    assert (CSR_A.abort_req == CSR_B.abort_req); \
    assert (CSR_A.spy_en == CSR_B.spy_en); \
    assert (CSR_A.spy_score == CSR_B.spy_score); \
    assert (CSR_A.spy_park_mode == CSR_B.spy_park_mode); \
    assert (CSR_A.spy_base == CSR_B.spy_base); \
    assert (CSR_A.spy_stride == CSR_B.spy_stride); \
    assert (CSR_A.spy_lines == CSR_B.spy_lines); \
    assert (CSR_A.spy_frames == CSR_B.spy_frames); \
    assert (CSR_A.spy_park == CSR_B.spy_park); \
    assert (CSR_A.spy_stat_base == CSR_B.spy_stat_base); \
    assert (CSR_A.play_en == CSR_B.play_en); \
    assert (CSR_A.play_park_mode == CSR_B.play_park_mode); \
    assert (CSR_A.play_base == CSR_B.play_base); \
    assert (CSR_A.play_stride == CSR_B.play_stride); \
    assert (CSR_A.play_lines == CSR_B.play_lines); \
    assert (CSR_A.play_frames == CSR_B.play_frames); \
    assert (CSR_A.play_park == CSR_B.play_park); \
    assert (CSR_A.scrub_en == CSR_B.scrub_en); \
    assert (CSR_A.scrub_first == CSR_B.scrub_first); \
    assert (CSR_A.scrub_last == CSR_B.scrub_last); \
    assert (CSR_A.inject_arm == CSR_B.inject_arm); \
    assert (CSR_A.inject_word == CSR_B.inject_word); \
    assert (CSR_A.inject_lanes == CSR_B.inject_lanes); \
 \
    assert (BANK_A.swap_req == BANK_B.swap_req); \
    assert (BANK_A.swap_with_load == BANK_B.swap_with_load); \
    assert (BANK_A.swap_orbit == BANK_B.swap_orbit); \
  end
