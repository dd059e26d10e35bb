// =============================================================================
// etn_equiv_regs.sv : registers against their fault copy
// =============================================================================

module etn_equiv_regs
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
    input logic                   commit_bank,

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
  // Both versions on the same inputs
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_original ();
  etn_csr_if csr_mutant ();
  etn_model_bank_if bank_original ();
  etn_model_bank_if bank_mutant ();

  // AXI4-Lite outputs of each version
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

  port_t port_original;
  port_t port_mutant;

  // inputs of the original
  assign csr_original.model_ok      = model_ok;
  assign csr_original.load_busy     = load_busy;
  assign csr_original.load_drain    = load_drain;
  assign csr_original.load_cause    = load_cause_e'(load_cause);
  assign csr_original.load_done     = load_done;
  assign csr_original.load_err      = load_err;
  assign csr_original.model_crc     = model_crc;
  assign csr_original.locked        = locked;
  assign csr_original.bx            = bx;
  assign csr_original.orbit         = orbit;
  assign csr_original.err_short     = err_short;
  assign csr_original.err_long      = err_long;
  assign csr_original.err_late      = err_late;
  assign csr_original.err_missing   = err_missing;
  assign csr_original.err_extra     = err_extra;
  assign csr_original.err_stray     = err_stray;
  assign csr_original.err_orbit     = err_orbit;
  assign csr_original.trig_valid    = trig_valid;
  assign csr_original.trig_bits     = trig_bits;
  assign csr_original.spy_frame     = spy_frame;
  assign csr_original.spy_busy      = spy_busy;
  assign csr_original.spy_skip      = spy_skip;
  assign csr_original.spy_start     = spy_start;
  assign csr_original.spy_done      = spy_done;
  assign csr_original.spy_err       = spy_err;
  assign csr_original.play_frame    = play_frame;
  assign csr_original.play_src      = play_src;
  assign csr_original.play_busy     = play_busy;
  assign csr_original.play_miss     = play_miss;
  assign csr_original.play_start    = play_start;
  assign csr_original.play_done     = play_done;
  assign csr_original.play_err      = play_err;
  assign bank_original.active       = active;
  assign bank_original.swap_pending = swap_pending;
  assign bank_original.swap_cause   = swap_cause_e'(swap_cause);
  assign bank_original.swap_done    = swap_done;
  assign bank_original.swap_err     = swap_err;
  assign bank_original.valid        = valid;
  assign bank_original.load_wait    = load_wait;
  assign bank_original.commit       = commit;
  assign bank_original.commit_bank  = commit_bank;
  assign csr_original.scrub_step    = scrub_step;
  assign csr_original.inject_take   = inject_take;
  assign csr_original.perr_valid    = perr_valid;
  assign csr_original.perr_classes  = perr_classes;
  assign csr_original.perr_bank     = perr_bank;
  assign csr_original.perr_scrub    = perr_scrub;
  assign csr_original.perr_step     = perr_step;
  assign csr_original.perr_bx       = perr_bx;
  assign csr_original.perr_orbit    = perr_orbit;
  assign csr_original.pass_done     = pass_done;
  assign csr_original.pass_bank     = pass_bank;

  // inputs of the mutant
  assign csr_mutant.model_ok        = model_ok;
  assign csr_mutant.load_busy       = load_busy;
  assign csr_mutant.load_drain      = load_drain;
  assign csr_mutant.load_cause      = load_cause_e'(load_cause);
  assign csr_mutant.load_done       = load_done;
  assign csr_mutant.load_err        = load_err;
  assign csr_mutant.model_crc       = model_crc;
  assign csr_mutant.locked          = locked;
  assign csr_mutant.bx              = bx;
  assign csr_mutant.orbit           = orbit;
  assign csr_mutant.err_short       = err_short;
  assign csr_mutant.err_long        = err_long;
  assign csr_mutant.err_late        = err_late;
  assign csr_mutant.err_missing     = err_missing;
  assign csr_mutant.err_extra       = err_extra;
  assign csr_mutant.err_stray       = err_stray;
  assign csr_mutant.err_orbit       = err_orbit;
  assign csr_mutant.trig_valid      = trig_valid;
  assign csr_mutant.trig_bits       = trig_bits;
  assign csr_mutant.spy_frame       = spy_frame;
  assign csr_mutant.spy_busy        = spy_busy;
  assign csr_mutant.spy_skip        = spy_skip;
  assign csr_mutant.spy_start       = spy_start;
  assign csr_mutant.spy_done        = spy_done;
  assign csr_mutant.spy_err         = spy_err;
  assign csr_mutant.play_frame      = play_frame;
  assign csr_mutant.play_src        = play_src;
  assign csr_mutant.play_busy       = play_busy;
  assign csr_mutant.play_miss       = play_miss;
  assign csr_mutant.play_start      = play_start;
  assign csr_mutant.play_done       = play_done;
  assign csr_mutant.play_err        = play_err;
  assign bank_mutant.active         = active;
  assign bank_mutant.swap_pending   = swap_pending;
  assign bank_mutant.swap_cause     = swap_cause_e'(swap_cause);
  assign bank_mutant.swap_done      = swap_done;
  assign bank_mutant.swap_err       = swap_err;
  assign bank_mutant.valid          = valid;
  assign bank_mutant.load_wait      = load_wait;
  assign bank_mutant.commit         = commit;
  assign bank_mutant.commit_bank    = commit_bank;
  assign csr_mutant.scrub_step      = scrub_step;
  assign csr_mutant.inject_take     = inject_take;
  assign csr_mutant.perr_valid      = perr_valid;
  assign csr_mutant.perr_classes    = perr_classes;
  assign csr_mutant.perr_bank       = perr_bank;
  assign csr_mutant.perr_scrub      = perr_scrub;
  assign csr_mutant.perr_step       = perr_step;
  assign csr_mutant.perr_bx         = perr_bx;
  assign csr_mutant.perr_orbit      = perr_orbit;
  assign csr_mutant.pass_done       = pass_done;
  assign csr_mutant.pass_bank       = pass_bank;

  etn_regs #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_original (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(port_original.awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (port_original.wready),
      .s_axil_bresp  (port_original.bresp),
      .s_axil_bvalid (port_original.bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(port_original.arready),
      .s_axil_rdata  (port_original.rdata),
      .s_axil_rresp  (port_original.rresp),
      .s_axil_rvalid (port_original.rvalid),
      .s_axil_rready (s_axil_rready),
      .csr           (csr_original.regs),
      .model_bank    (bank_original.regs),
      .irq           (port_original.irq)
  );

  etn_regs_mutant #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(port_mutant.awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (port_mutant.wready),
      .s_axil_bresp  (port_mutant.bresp),
      .s_axil_bvalid (port_mutant.bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(port_mutant.arready),
      .s_axil_rdata  (port_mutant.rdata),
      .s_axil_rresp  (port_mutant.rresp),
      .s_axil_rvalid (port_mutant.rvalid),
      .s_axil_rready (s_axil_rready),
      .csr           (csr_mutant.regs),
      .model_bank    (bank_mutant.regs),
      .irq           (port_mutant.irq)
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
  // Both versions power up in the same state. The relation is asserted in
  // every cycle as well, because the induction step needs it as invariant.
  // A slot past the last row would read a word that the RAM model leaves
  // free, so the slots are held in range as part of the state relation
  localparam int Rows = 12 + 2 * MAX_CLASSES;

  logic            same_state;
  logic [Rows-1:0] same_row;

  assign same_state = (u_original.u_axil.aw_held == u_mutant.u_axil.aw_held) &&
      (u_original.u_axil.w_held == u_mutant.u_axil.w_held) &&
      (u_original.u_axil.b_pending == u_mutant.u_axil.b_pending) &&
      (u_original.u_axil.wr_en == u_mutant.u_axil.wr_en) &&
      (u_original.u_axil.b_err == u_mutant.u_axil.b_err) &&
      (u_original.u_axil.aw_index == u_mutant.u_axil.aw_index) &&
      (u_original.u_axil.w_data == u_mutant.u_axil.w_data) &&
      (u_original.u_axil.w_strb == u_mutant.u_axil.w_strb) &&
      (u_original.u_axil.r_pending == u_mutant.u_axil.r_pending) &&
      (u_original.u_axil.r_err == u_mutant.u_axil.r_err) &&
      (u_original.u_axil.r_data == u_mutant.u_axil.r_data) &&
      (u_original.rw_word == u_mutant.rw_word) &&
      (u_original.rate_fresh == u_mutant.rate_fresh) &&
      (u_original.rate_left == u_mutant.rate_left) &&
      (u_original.rate_bank == u_mutant.rate_bank) &&
      (u_original.slot == u_mutant.slot) && (u_original.slot < Rows) &&
      (u_original.slot_q == u_mutant.slot_q) && (u_original.slot_q < Rows) &&
      (u_original.read_counter_q == u_mutant.read_counter_q) &&
      (u_original.read_fresh_q == u_mutant.read_fresh_q) &&
      (u_original.read_pend_q == u_mutant.read_pend_q) &&
      (u_original.read_sat_q == u_mutant.read_sat_q) &&
      (u_original.u_counts.words == u_mutant.u_counts.words) &&
      (u_original.u_counts.rdata == u_mutant.u_counts.rdata) &&
      (u_original.u_count_copy.words == u_mutant.u_count_copy.words) &&
      (u_original.u_count_copy.rdata == u_mutant.u_count_copy.rdata) &&
      (u_original.irq_status == u_mutant.irq_status) &&
      (u_original.upper_fresh == u_mutant.upper_fresh) &&
      (u_original.upper_pend == u_mutant.upper_pend) &&
      (u_original.read_pass_q == u_mutant.read_pass_q) &&
      (u_original.read_upper_fresh_q == u_mutant.read_upper_fresh_q) &&
      (u_original.read_upper_pend_q == u_mutant.read_upper_pend_q) &&
      (u_original.perr_sticky == u_mutant.perr_sticky) &&
      (u_original.captured == u_mutant.captured) &&
      (u_original.capture_bx == u_mutant.capture_bx) &&
      (u_original.capture_classes == u_mutant.capture_classes) &&
      (u_original.capture_bank == u_mutant.capture_bank) &&
      (u_original.capture_scrub == u_mutant.capture_scrub) &&
      (u_original.capture_step == u_mutant.capture_step) &&
      (u_original.capture_orbit == u_mutant.capture_orbit) &&
      (u_original.inject_arm == u_mutant.inject_arm) && (same_row == '1);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign same_row[r] = (u_original.g_row[r].fresh == u_mutant.g_row[r].fresh) &&
        (u_original.g_row[r].pend == u_mutant.g_row[r].pend);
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
    assert (port_original == port_mutant);

    // fields
    assert (csr_original.run == csr_mutant.run);
    assert (csr_original.orbit_len == csr_mutant.orbit_len);
    assert (csr_original.prescale == csr_mutant.prescale);
    assert (csr_original.prescale_wr == csr_mutant.prescale_wr);
    assert (csr_original.model_base == csr_mutant.model_base);
    assert (csr_original.model_len == csr_mutant.model_len);
    assert (csr_original.model_line == csr_mutant.model_line);
    assert (csr_original.model_stride == csr_mutant.model_stride);
    assert (csr_original.load_req == csr_mutant.load_req);
    assert (csr_original.abort_req == csr_mutant.abort_req);
    assert (csr_original.spy_en == csr_mutant.spy_en);
    assert (csr_original.spy_score == csr_mutant.spy_score);
    assert (csr_original.spy_park_mode == csr_mutant.spy_park_mode);
    assert (csr_original.spy_base == csr_mutant.spy_base);
    assert (csr_original.spy_stride == csr_mutant.spy_stride);
    assert (csr_original.spy_lines == csr_mutant.spy_lines);
    assert (csr_original.spy_frames == csr_mutant.spy_frames);
    assert (csr_original.spy_park == csr_mutant.spy_park);
    assert (csr_original.spy_stat_base == csr_mutant.spy_stat_base);
    assert (csr_original.play_en == csr_mutant.play_en);
    assert (csr_original.play_park_mode == csr_mutant.play_park_mode);
    assert (csr_original.play_base == csr_mutant.play_base);
    assert (csr_original.play_stride == csr_mutant.play_stride);
    assert (csr_original.play_lines == csr_mutant.play_lines);
    assert (csr_original.play_frames == csr_mutant.play_frames);
    assert (csr_original.play_park == csr_mutant.play_park);
    assert (csr_original.scrub_en == csr_mutant.scrub_en);
    assert (csr_original.scrub_first == csr_mutant.scrub_first);
    assert (csr_original.scrub_last == csr_mutant.scrub_last);
    assert (csr_original.inject_arm == csr_mutant.inject_arm);
    assert (csr_original.inject_word == csr_mutant.inject_word);
    assert (csr_original.inject_lanes == csr_mutant.inject_lanes);

    // bank commands
    assert (bank_original.swap_req == bank_mutant.swap_req);
    assert (bank_original.swap_with_load == bank_mutant.swap_with_load);
    assert (bank_original.swap_orbit == bank_mutant.swap_orbit);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A STATUS read that returns a swap cause
  always_comb begin
    if (!first) begin
      cover (port_original.rvalid && port_original.rdata[ST_SWAP_CAUSE+:4] != 4'd0);
    end
  end

endmodule : etn_equiv_regs
