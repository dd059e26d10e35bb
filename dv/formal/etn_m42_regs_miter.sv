// =============================================================================
// etn_m42_regs_miter.sv : registers against themselves, commit bank free
// =============================================================================

// Part (b) of the m42 proof for etn_regs, the reader of commit_bank in the
// pass counters and the sticky parity error bits. Two copies get the same
// register port and unit status, except that their commit_bank inputs are
// free and may differ while commit is low. Every output and register of the
// two copies is equal in every cycle. Both count RAMs are whole word models
// (etn_ram_1r1w_words.sv), so no RAM lemma is needed.
module etn_m42_regs_miter
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic [           2:0] s_axil_awprot,
    input logic                  s_axil_awvalid,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_bready,
    input logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic [           2:0] s_axil_arprot,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_rready,

    // loader status
    input logic        model_ok,
    input logic        load_busy,
    input logic        load_drain,
    input logic [ 3:0] load_cause,
    input logic        load_done,
    input logic        load_err,
    input logic [31:0] model_crc,

    // timebase and input status
    input logic                   locked,
    input logic [       BX_W-1:0] bx,
    input logic [    ORBIT_W-1:0] orbit,
    input logic                   err_short,
    input logic                   err_long,
    input logic                   err_late,
    input logic                   err_missing,
    input logic                   err_extra,
    input logic                   err_stray,
    input logic                   err_orbit,
    input logic                   trig_valid,
    input logic [MAX_CLASSES-1:0] trig_bits,

    // spy and playback status
    input logic [31:0] spy_frame,
    input logic        spy_busy,
    input logic        spy_skip,
    input logic        spy_start,
    input logic        spy_done,
    input logic        spy_err,
    input logic [31:0] play_frame,
    input logic        play_src,
    input logic        play_busy,
    input logic        play_miss,
    input logic        play_start,
    input logic        play_done,
    input logic        play_err,

    // bank state
    input logic                   active,
    input logic                   swap_pending,
    input logic [            3:0] swap_cause,
    input logic                   swap_done,
    input logic                   swap_err,
    input logic [MODEL_BANKS-1:0] valid,
    input logic                   load_wait,
    input logic                   commit,
    input logic                   commit_bank_first,
    input logic                   commit_bank_free,

    // scrub steps, injection and parity reports
    input logic [MODEL_BANKS*STEP_W-1:0] scrub_step,
    input logic                          inject_take,
    input logic                          perr_valid,
    input logic [       MAX_CLASSES-1:0] perr_classes,
    input logic                          perr_bank,
    input logic                          perr_scrub,
    input logic [            STEP_W-1:0] perr_step,
    input logic [              BX_W-1:0] perr_bx,
    input logic [                  15:0] perr_orbit,
    input logic                          pass_done,
    input logic                          pass_bank
);

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_first ();
  etn_csr_if csr_second ();
  etn_model_bank_if bank_first ();
  etn_model_bank_if bank_second ();

  // AXI4-Lite outputs of each copy
  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
    logic        irq;
  } port_t;

  port_t port_first;
  port_t port_second;

  // inputs of the first copy
  assign csr_first.model_ok       = model_ok;
  assign csr_first.load_busy      = load_busy;
  assign csr_first.load_drain     = load_drain;
  assign csr_first.load_cause     = load_cause_e'(load_cause);
  assign csr_first.load_done      = load_done;
  assign csr_first.load_err       = load_err;
  assign csr_first.model_crc      = model_crc;
  assign csr_first.locked         = locked;
  assign csr_first.bx             = bx;
  assign csr_first.orbit          = orbit;
  assign csr_first.err_short      = err_short;
  assign csr_first.err_long       = err_long;
  assign csr_first.err_late       = err_late;
  assign csr_first.err_missing    = err_missing;
  assign csr_first.err_extra      = err_extra;
  assign csr_first.err_stray      = err_stray;
  assign csr_first.err_orbit      = err_orbit;
  assign csr_first.trig_valid     = trig_valid;
  assign csr_first.trig_bits      = trig_bits;
  assign csr_first.spy_frame      = spy_frame;
  assign csr_first.spy_busy       = spy_busy;
  assign csr_first.spy_skip       = spy_skip;
  assign csr_first.spy_start      = spy_start;
  assign csr_first.spy_done       = spy_done;
  assign csr_first.spy_err        = spy_err;
  assign csr_first.play_frame     = play_frame;
  assign csr_first.play_src       = play_src;
  assign csr_first.play_busy      = play_busy;
  assign csr_first.play_miss      = play_miss;
  assign csr_first.play_start     = play_start;
  assign csr_first.play_done      = play_done;
  assign csr_first.play_err       = play_err;
  assign bank_first.active        = active;
  assign bank_first.swap_pending  = swap_pending;
  assign bank_first.swap_cause    = swap_cause_e'(swap_cause);
  assign bank_first.swap_done     = swap_done;
  assign bank_first.swap_err      = swap_err;
  assign bank_first.valid         = valid;
  assign bank_first.load_wait     = load_wait;
  assign bank_first.commit        = commit;
  assign bank_first.commit_bank   = commit_bank_first;
  assign csr_first.scrub_step     = scrub_step;
  assign csr_first.inject_take    = inject_take;
  assign csr_first.perr_valid     = perr_valid;
  assign csr_first.perr_classes   = perr_classes;
  assign csr_first.perr_bank      = perr_bank;
  assign csr_first.perr_scrub     = perr_scrub;
  assign csr_first.perr_step      = perr_step;
  assign csr_first.perr_bx        = perr_bx;
  assign csr_first.perr_orbit     = perr_orbit;
  assign csr_first.pass_done      = pass_done;
  assign csr_first.pass_bank      = pass_bank;

  // inputs of the second copy
  assign csr_second.model_ok      = model_ok;
  assign csr_second.load_busy     = load_busy;
  assign csr_second.load_drain    = load_drain;
  assign csr_second.load_cause    = load_cause_e'(load_cause);
  assign csr_second.load_done     = load_done;
  assign csr_second.load_err      = load_err;
  assign csr_second.model_crc     = model_crc;
  assign csr_second.locked        = locked;
  assign csr_second.bx            = bx;
  assign csr_second.orbit         = orbit;
  assign csr_second.err_short     = err_short;
  assign csr_second.err_long      = err_long;
  assign csr_second.err_late      = err_late;
  assign csr_second.err_missing   = err_missing;
  assign csr_second.err_extra     = err_extra;
  assign csr_second.err_stray     = err_stray;
  assign csr_second.err_orbit     = err_orbit;
  assign csr_second.trig_valid    = trig_valid;
  assign csr_second.trig_bits     = trig_bits;
  assign csr_second.spy_frame     = spy_frame;
  assign csr_second.spy_busy      = spy_busy;
  assign csr_second.spy_skip      = spy_skip;
  assign csr_second.spy_start     = spy_start;
  assign csr_second.spy_done      = spy_done;
  assign csr_second.spy_err       = spy_err;
  assign csr_second.play_frame    = play_frame;
  assign csr_second.play_src      = play_src;
  assign csr_second.play_busy     = play_busy;
  assign csr_second.play_miss     = play_miss;
  assign csr_second.play_start    = play_start;
  assign csr_second.play_done     = play_done;
  assign csr_second.play_err      = play_err;
  assign bank_second.active       = active;
  assign bank_second.swap_pending = swap_pending;
  assign bank_second.swap_cause   = swap_cause_e'(swap_cause);
  assign bank_second.swap_done    = swap_done;
  assign bank_second.swap_err     = swap_err;
  assign bank_second.valid        = valid;
  assign bank_second.load_wait    = load_wait;
  assign bank_second.commit       = commit;

  // The second copy takes the commit bank of the first while commit is high,
  // as the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  assign bank_second.commit_bank  = commit ? commit_bank_first : commit_bank_free;

  assign csr_second.scrub_step    = scrub_step;
  assign csr_second.inject_take   = inject_take;
  assign csr_second.perr_valid    = perr_valid;
  assign csr_second.perr_classes  = perr_classes;
  assign csr_second.perr_bank     = perr_bank;
  assign csr_second.perr_scrub    = perr_scrub;
  assign csr_second.perr_step     = perr_step;
  assign csr_second.perr_bx       = perr_bx;
  assign csr_second.perr_orbit    = perr_orbit;
  assign csr_second.pass_done     = pass_done;
  assign csr_second.pass_bank     = pass_bank;

  etn_regs #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(port_first.awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (port_first.wready),
      .s_axil_bresp  (port_first.bresp),
      .s_axil_bvalid (port_first.bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(port_first.arready),
      .s_axil_rdata  (port_first.rdata),
      .s_axil_rresp  (port_first.rresp),
      .s_axil_rvalid (port_first.rvalid),
      .s_axil_rready (s_axil_rready),
      .csr           (csr_first.regs),
      .model_bank    (bank_first.regs),
      .irq           (port_first.irq)
  );

  etn_regs #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_second (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(port_second.awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (port_second.wready),
      .s_axil_bresp  (port_second.bresp),
      .s_axil_bvalid (port_second.bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(port_second.arready),
      .s_axil_rdata  (port_second.rdata),
      .s_axil_rresp  (port_second.rresp),
      .s_axil_rvalid (port_second.rvalid),
      .s_axil_rready (s_axil_rready),
      .csr           (csr_second.regs),
      .model_bank    (bank_second.regs),
      .irq           (port_second.irq)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // ===========================================================================
  // Same state
  // ===========================================================================
  // Both copies power up in the same state. The relation is asserted in
  // every cycle as well, because the induction step needs it as invariant.
  // A slot past the last row would read a word that the RAM model leaves
  // free, so the slots are held in range as part of the state relation
  localparam int Rows = 12 + 2 * MAX_CLASSES;

  logic            same_state;
  logic [Rows-1:0] same_row;

  assign same_state = (u_first.u_axil.aw_held == u_second.u_axil.aw_held) &&
      (u_first.u_axil.w_held == u_second.u_axil.w_held) &&
      (u_first.u_axil.b_pending == u_second.u_axil.b_pending) &&
      (u_first.u_axil.wr_en == u_second.u_axil.wr_en) &&
      (u_first.u_axil.b_err == u_second.u_axil.b_err) &&
      (u_first.u_axil.aw_index == u_second.u_axil.aw_index) &&
      (u_first.u_axil.w_data == u_second.u_axil.w_data) &&
      (u_first.u_axil.w_strb == u_second.u_axil.w_strb) &&
      (u_first.u_axil.r_pending == u_second.u_axil.r_pending) &&
      (u_first.u_axil.r_err == u_second.u_axil.r_err) &&
      (u_first.u_axil.r_data == u_second.u_axil.r_data) &&
      (u_first.rw_word == u_second.rw_word) &&
      (u_first.rate_fresh == u_second.rate_fresh) &&
      (u_first.rate_left == u_second.rate_left) &&
      (u_first.rate_bank == u_second.rate_bank) &&
      (u_first.slot == u_second.slot) && (u_first.slot < Rows) &&
      (u_first.slot_q == u_second.slot_q) && (u_first.slot_q < Rows) &&
      (u_first.read_counter_q == u_second.read_counter_q) &&
      (u_first.read_fresh_q == u_second.read_fresh_q) &&
      (u_first.read_pend_q == u_second.read_pend_q) &&
      (u_first.read_sat_q == u_second.read_sat_q) &&
      (u_first.u_counts.words == u_second.u_counts.words) &&
      (u_first.u_counts.rdata == u_second.u_counts.rdata) &&
      (u_first.u_count_copy.words == u_second.u_count_copy.words) &&
      (u_first.u_count_copy.rdata == u_second.u_count_copy.rdata) &&
      (u_first.irq_status == u_second.irq_status) &&
      (u_first.upper_fresh == u_second.upper_fresh) &&
      (u_first.upper_pend == u_second.upper_pend) &&
      (u_first.read_pass_q == u_second.read_pass_q) &&
      (u_first.read_upper_fresh_q == u_second.read_upper_fresh_q) &&
      (u_first.read_upper_pend_q == u_second.read_upper_pend_q) &&
      (u_first.perr_sticky == u_second.perr_sticky) &&
      (u_first.captured == u_second.captured) &&
      (u_first.capture_bx == u_second.capture_bx) &&
      (u_first.capture_classes == u_second.capture_classes) &&
      (u_first.capture_bank == u_second.capture_bank) &&
      (u_first.capture_scrub == u_second.capture_scrub) &&
      (u_first.capture_step == u_second.capture_step) &&
      (u_first.capture_orbit == u_second.capture_orbit) &&
      (u_first.inject_arm == u_second.inject_arm) && (same_row == '1);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign same_row[r] = (u_first.g_row[r].fresh == u_second.g_row[r].fresh) &&
        (u_first.g_row[r].pend == u_second.g_row[r].pend);
  end

  always_comb begin
    if (first) assume (same_state);
    assert (same_state);
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  always_comb begin
    // register port and interrupt
    assert (port_first == port_second);

    // fields
    assert (csr_first.run == csr_second.run);
    assert (csr_first.orbit_len == csr_second.orbit_len);
    assert (csr_first.prescale == csr_second.prescale);
    assert (csr_first.prescale_wr == csr_second.prescale_wr);
    assert (csr_first.model_base == csr_second.model_base);
    assert (csr_first.model_len == csr_second.model_len);
    assert (csr_first.model_line == csr_second.model_line);
    assert (csr_first.model_stride == csr_second.model_stride);
    assert (csr_first.load_req == csr_second.load_req);
    assert (csr_first.abort_req == csr_second.abort_req);
    assert (csr_first.spy_en == csr_second.spy_en);
    assert (csr_first.spy_score == csr_second.spy_score);
    assert (csr_first.spy_park_mode == csr_second.spy_park_mode);
    assert (csr_first.spy_base == csr_second.spy_base);
    assert (csr_first.spy_stride == csr_second.spy_stride);
    assert (csr_first.spy_lines == csr_second.spy_lines);
    assert (csr_first.spy_frames == csr_second.spy_frames);
    assert (csr_first.spy_park == csr_second.spy_park);
    assert (csr_first.spy_stat_base == csr_second.spy_stat_base);
    assert (csr_first.play_en == csr_second.play_en);
    assert (csr_first.play_park_mode == csr_second.play_park_mode);
    assert (csr_first.play_base == csr_second.play_base);
    assert (csr_first.play_stride == csr_second.play_stride);
    assert (csr_first.play_lines == csr_second.play_lines);
    assert (csr_first.play_frames == csr_second.play_frames);
    assert (csr_first.play_park == csr_second.play_park);
    assert (csr_first.scrub_en == csr_second.scrub_en);
    assert (csr_first.scrub_first == csr_second.scrub_first);
    assert (csr_first.scrub_last == csr_second.scrub_last);
    assert (csr_first.inject_arm == csr_second.inject_arm);
    assert (csr_first.inject_word == csr_second.inject_word);
    assert (csr_first.inject_lanes == csr_second.inject_lanes);

    // bank commands
    assert (bank_first.swap_req == bank_second.swap_req);
    assert (bank_first.swap_with_load == bank_second.swap_with_load);
    assert (bank_first.swap_orbit == bank_second.swap_orbit);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // differed is a formal initial value and marks a trace in which the two
  // commit banks differed without a commit
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!commit && commit_bank_first != commit_bank_free) differed <= 1'b1;
  end

  // A commit that restarts a pass counter and clears a sticky bit after the
  // banks differed
  always_comb begin
    if (!first) begin
      cover (differed && rst_n && commit && u_first.perr_sticky[commit_bank_first]);
    end
  end

endmodule : etn_m42_regs_miter
