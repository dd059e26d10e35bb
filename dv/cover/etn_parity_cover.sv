// =============================================================================
// etn_parity_cover.sv : parity failures, scrub passes and meeting points
// =============================================================================

module etn_parity_cover
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // timebase and source
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [  TAG_W-1:0] xseq,
    input logic [   BX_W-1:0] bx,
    input logic               play_src,

    // crossing labels at the decision
    input logic             label_valid,
    input logic [TAG_W-1:0] label_tag,
    input logic             label_scrub,
    input logic             label_bank,

    // scrub registers and step counts
    input logic                scrub_en,
    input logic [    BX_W-1:0] scrub_first,
    input logic [    BX_W-1:0] scrub_last,
    input logic [2*STEP_W-1:0] scrub_step,

    // loads, banks and injection
    input logic load_req,
    input logic load_busy,
    input logic load_drain,
    input logic load_bank,
    input logic swapped,
    input logic activating,
    input logic inject_arm,
    input logic inject_take,

    // failures and passes at the decision
    input logic perr_valid,
    input logic perr_scrub,
    input logic pass_done,

    // AXI4-Lite write handshakes, IRQ_STATUS.PERR in lane 1
    input logic                  axil_aw,
    input logic [CSR_ADDR_W-1:2] axil_word,
    input logic                  axil_w,
    input logic                  axil_perr
);

  localparam logic [CSR_ADDR_W-1:0] IrqOffset = CSR_ADDR_W'('h0A0);
  localparam int LabelCycle = 11;
  localparam int ScoreCycle = t_score(DEPTH, ENGINES);
  localparam int AgeW = $clog2(ScoreCycle + 2);

  // ===========================================================================
  // Window and step of the crossing
  // ===========================================================================
  logic                cycle0;
  logic                in_window;
  logic                window_q;
  logic [2*STEP_W-1:0] scrub_step_q;
  logic                step_moved;
  logic                play_src_q;
  logic                inject_arm_q;
  logic [ BX_W+BX_W:0] scrub_q;
  logic                scrub_changed;

  assign cycle0 = locked && phase == '0;
  assign in_window = scrub_en && (scrub_first <= scrub_last ? bx >= scrub_first && bx <= scrub_last
                                                            : bx >= scrub_first || bx <= scrub_last);

  // A step moves at the end of cycle 0 of a scrub crossing, so it reads
  // changed in cycle 1. A commit restarts it at another phase.
  assign step_moved = locked && phase == PHASE_W'(1) && scrub_step != scrub_step_q;
  assign scrub_changed = {scrub_en, scrub_first, scrub_last} != scrub_q;

  always_ff @(posedge clk) begin
    scrub_step_q <= scrub_step;
    play_src_q   <= play_src;
    inject_arm_q <= inject_arm;
    scrub_q      <= {scrub_en, scrub_first, scrub_last};
    if (!rst_n) window_q <= 1'b0;
    else if (cycle0) window_q <= in_window;
  end

  // ===========================================================================
  // IRQ_STATUS writes with PERR at the port
  // ===========================================================================
  // The write cycle is the cycle after the handshake, and the half of the
  // write accepted first is held until the handshake
  logic                  aw_held_q;
  logic                  w_held_q;
  logic [CSR_ADDR_W-1:2] word_q;
  logic                  perr_q;
  logic                  write_accepted;
  logic                  perr_clear;
  logic                  perr_clear_q;

  assign write_accepted = (axil_aw || aw_held_q) && (axil_w || w_held_q);
  assign perr_clear = write_accepted && (axil_aw ? axil_word : word_q) == IrqOffset[CSR_ADDR_W-1:2]
      && (axil_w ? axil_perr : perr_q);

  always_ff @(posedge clk) begin
    if (!rst_n || write_accepted) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (axil_aw) begin
        aw_held_q <= 1'b1;
        word_q    <= axil_word;
      end
      if (axil_w) begin
        w_held_q <= 1'b1;
        perr_q   <= axil_perr;
      end
    end
    perr_clear_q <= rst_n && perr_clear;
  end

  // ===========================================================================
  // LOAD against the scrub crossings in flight
  // ===========================================================================
  // The label of a crossing reaches the decision in its cycle 11, so every
  // LOAD that starts is delayed by 11 cycles and compared there with the
  // labels. A LOAD starts when the loader leaves idle for a wait or a read,
  // which shows one cycle after its write, together with its target bank.
  logic                              accept_q;
  logic                              accept_cycle0_q;
  logic [      TAG_W-1:0]            accept_tag_q;
  logic                              load_start;

  logic [ LabelCycle-1:1]            start_line;
  logic [ LabelCycle-1:1]            cycle0_line;
  logic [ LabelCycle-1:1]            bank_line;
  logic [ LabelCycle-1:1][TAG_W-1:0] tag_line;

  logic                              late_start;
  logic                              late_cycle0;
  logic                              late_bank;
  logic [      TAG_W-1:0]            late_tag;
  logic [MODEL_BANKS-1:0][ AgeW-1:0] flight_age;
  logic                              label_meets;
  logic                              flight_meets;

  assign load_start = accept_q && load_busy && !load_drain;

  always_ff @(posedge clk) begin
    accept_q        <= rst_n && load_req && !load_busy;
    accept_cycle0_q <= cycle0;
    accept_tag_q    <= xseq;
  end

  // Delay line, stage d holding the LOAD written d + 1 cycles ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_line <= '0;
    end else begin
      start_line <= {start_line[LabelCycle-2:1], load_start};
    end
    cycle0_line <= {cycle0_line[LabelCycle-2:1], accept_cycle0_q};
    bank_line   <= {bank_line[LabelCycle-2:1], load_bank};
    tag_line    <= {tag_line[LabelCycle-2:1], accept_tag_q};
  end

  assign late_start  = start_line[LabelCycle-1];
  assign late_cycle0 = cycle0_line[LabelCycle-1];
  assign late_bank   = bank_line[LabelCycle-1];
  assign late_tag    = tag_line[LabelCycle-1];

  // Cycles from cycle 0 of the last scrub crossing of each bank whose label
  // has been seen, counted on the delayed time of the LOAD, and 0 once that
  // crossing is past its cycle T_SCORE
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_age[b] <= '0;
      end else if (label_valid && label_scrub && label_bank == 1'(b)) begin
        flight_age[b] <= AgeW'(1);
      end else if (flight_age[b] == AgeW'(ScoreCycle)) begin
        flight_age[b] <= '0;
      end else if (flight_age[b] != '0) begin
        flight_age[b] <= flight_age[b] + 1'b1;
      end
    end
  end

  assign label_meets = late_start && label_valid && label_tag == late_tag && label_scrub &&
      label_bank == late_bank;
  assign flight_meets = late_start && flight_age[late_bank] != '0;

  // ===========================================================================
  // Failures, passes and injection
  // ===========================================================================
  parity_event_failure :
  cover property (@(posedge clk) disable iff (!rst_n) perr_valid && !perr_scrub);
  parity_scrub_failure :
  cover property (@(posedge clk) disable iff (!rst_n) perr_valid && perr_scrub);
  parity_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done);
  parity_inject_take :
  cover property (@(posedge clk) disable iff (!rst_n) inject_take && inject_arm);

  // ===========================================================================
  // Meeting points
  // ===========================================================================
  meet_scrub_write_cycle0 :
  cover property (@(posedge clk) disable iff (!rst_n) locked && phase == PHASE_W'(1) && scrub_changed);
  meet_load_scrub_cycle0 :
  cover property (@(posedge clk) disable iff (!rst_n) late_cycle0 && label_meets);
  meet_load_scrub_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flight_meets);
  meet_swap_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) swapped && step_moved);
  meet_activation_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) (activating && cycle0) ##1 step_moved);
  meet_swap_bx0_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      swapped && step_moved && bx == '0 && scrub_first > scrub_last);
  meet_play_window :
  cover property (@(posedge clk) disable iff (!rst_n) play_src && !play_src_q && window_q);
  meet_stream_window :
  cover property (@(posedge clk) disable iff (!rst_n) !play_src && play_src_q && window_q);
  meet_inject_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_busy && inject_arm && !inject_arm_q);
  meet_perr_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) perr_valid && perr_clear_q);
  meet_reset_window :
  cover property (@(posedge clk) (rst_n && window_q && locked) ##1 !rst_n);

endmodule : etn_parity_cover

bind etn_top etn_parity_cover #(
    .ENGINES(ENGINES),
    .DEPTH  (DEPTH)
) u_etn_parity_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .locked     (csr.locked),
    .phase      (timebase.phase),
    .xseq       (timebase.xseq),
    .bx         (csr.bx),
    .play_src   (csr.play_src),
    .label_valid(xing_meta.valid),
    .label_tag  (xing_meta.tag),
    .label_scrub(xing_meta.meta.scrub),
    .label_bank (xing_meta.meta.model_bank),
    .scrub_en   (csr.scrub_en),
    .scrub_first(csr.scrub_first),
    .scrub_last (csr.scrub_last),
    .scrub_step (csr.scrub_step),
    .load_req   (csr.load_req),
    .load_busy  (csr.load_busy),
    .load_drain (csr.load_drain),
    .load_bank  (model_bank.commit_bank),
    .swapped    (model_bank.swap_done),
    .activating (model_bank.activating),
    .inject_arm (csr.inject_arm),
    .inject_take(csr.inject_take),
    .perr_valid (csr.perr_valid),
    .perr_scrub (csr.perr_scrub),
    .pass_done  (csr.pass_done),
    .axil_aw    (s_axil_awvalid && s_axil_awready),
    .axil_word  (s_axil_awaddr[CSR_ADDR_W-1:2]),
    .axil_w     (s_axil_wvalid && s_axil_wready),
    .axil_perr  (s_axil_wstrb[1] && s_axil_wdata[12])
);
