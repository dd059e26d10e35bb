// =============================================================================
// etn_formal_spy_frame.sv : spy and AXI4 port on a fixed crossing schedule
// =============================================================================

module etn_formal_spy_frame
  import etn_pkg::*;
#(
    parameter int FEATURES = 16
) (
    input logic clk,
    input logic rst_n,

    // registers, held through the trace
    input logic                     spy_en,
    input logic                     spy_score,
    input logic                     spy_park_mode,
    input logic [   AXI_ADDR_W-1:0] spy_base,
    input logic [   AXI_ADDR_W-1:0] spy_stride,
    input logic [FRAME_LINES_W-1:0] spy_lines,
    input logic [FRAME_COUNT_W-1:0] spy_frames,
    input logic [FRAME_STORE_W-1:0] spy_park,
    input logic [   AXI_ADDR_W-1:0] spy_stat_base,

    // crossing content
    input logic [3:0] word_bx,
    input logic       word_orbit,
    input logic       playback,
    input logic [3:0] release_crossings,

    // subordinate
    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int CycleW = 10;
  localparam int CountW = 8;

  // ===========================================================================
  // Crossing schedule
  // ===========================================================================
  // Crossing n has cycle 0 at cycle 10 n after reset, passes its feature
  // beats from cycle 12 and releases its word at cycle 0 of crossing
  // n + release_crossings. The event path releases it at crossing n + 9.
  // Shorter releases, down to 4 crossings, bring more frames within the
  // proof depth. Below 4 a word can arrive before the line descriptor of a
  // frame's first line, which f_desc_before_fill reports.
  logic               first = 1'b1;
  logic [ CycleW-1:0] cycle_q;
  logic [  TAG_W-1:0] crossing_q;
  logic [PHASE_W-1:0] phase_q;
  logic [  TAG_W-1:0] release_q;
  logic               word_on;
  logic [        3:0] release_hold;
  logic [ CycleW-1:0] release_cycle;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) begin
      cycle_q    <= '0;
      phase_q    <= '0;
      crossing_q <= '0;
    end else begin
      if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
      phase_q <= (phase_q == PHASE_W'(XING_CYCLES - 1)) ? '0 : phase_q + 1'b1;
      if (phase_q == PHASE_W'(XING_CYCLES - 1)) crossing_q <= crossing_q + 1'b1;
    end
    release_hold <= release_crossings;
  end

  etn_time_if timebase ();
  etn_feat_if feat ();
  etn_meta_if meta ();
  etn_word_if word ();
  etn_csr_if csr ();
  etn_axi_wr_if spy_wr ();
  etn_axi_rd_if loader_rd ();
  etn_axi_rd_if play_rd ();

  // Feature beats of the crossing before, in cycles 2 to BEATS + 1
  logic [TAG_W-1:0] feat_tag;

  assign feat_tag = crossing_q - 1'b1;

  assign timebase.locked = 1'b1;
  assign timebase.phase = phase_q;
  assign timebase.xseq = crossing_q;
  assign timebase.bank = '0;
  assign timebase.age = '0;

  assign feat.valid = rst_n && (cycle_q >= CycleW'(XING_CYCLES)) && (phase_q >= PHASE_W'(2))
      && (phase_q < PHASE_W'(2 + BEATS));
  assign feat.beat = BEAT_W'(phase_q - PHASE_W'(2));
  assign feat.last = (phase_q == PHASE_W'(1 + BEATS));
  assign feat.data = '0;
  assign feat.tag = feat_tag;
  assign feat.bank = '0;

  assign meta.valid = rst_n && (cycle_q >= CycleW'(XING_CYCLES)) && (phase_q == PHASE_W'(1));
  assign meta.tag = feat_tag;

  // The playback bit is the only meta field the spy reads
  always_comb begin
    meta.meta          = '0;
    meta.meta.playback = playback;
  end

  // Word of crossing m at cycle 0 of crossing m + release_crossings. Only
  // the fields the frame record refers to are filled in, and feature beats
  // are zero, to keep the buffer small for the solver.
  assign release_q = crossing_q - TAG_W'(release_crossings);
  assign release_cycle = CycleW'(XING_CYCLES) * CycleW'(release_crossings);
  assign word_on = rst_n && (phase_q == '0) && (cycle_q >= release_cycle);

  always_comb begin
    word.valid = word_on;
    word.tag = release_q;
    word.word = '0;
    word.word[WF_SEQ+:TAG_W] = release_q;
    word.word[WF_BX+:BX_W] = {word_bx, release_q};
    word.word[WF_ORBIT] = word_orbit;
  end

  // ===========================================================================
  // Spy and port
  // ===========================================================================
  assign csr.spy_en        = spy_en;
  assign csr.spy_score     = spy_score;
  assign csr.spy_park_mode = spy_park_mode;
  assign csr.spy_base      = spy_base;
  assign csr.spy_stride    = spy_stride;
  assign csr.spy_lines     = spy_lines;
  assign csr.spy_frames    = spy_frames;
  assign csr.spy_park      = spy_park;
  assign csr.spy_stat_base = spy_stat_base;

  etn_spy #(
      .FEATURES(FEATURES)
  ) u_spy (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase),
      .feat    (feat),
      .meta    (meta),
      .word    (word),
      .csr     (csr),
      .axi     (spy_wr)
  );

  assign loader_rd.enabled = 1'b0;
  assign loader_rd.arvalid = 1'b0;
  assign loader_rd.araddr  = '0;
  assign loader_rd.arlen   = '0;
  assign play_rd.enabled   = 1'b0;
  assign play_rd.arvalid   = 1'b0;
  assign play_rd.araddr    = '0;
  assign play_rd.arlen     = '0;

  logic m_axi_awvalid;
  logic m_axi_wvalid;
  logic m_axi_wlast;
  logic m_axi_bready;

  etn_axi_port u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .loader_rd    (loader_rd),
      .play_rd      (play_rd),
      .spy_wr       (spy_wr),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(),
      .m_axi_arready(1'b0),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready ()
  );

  // ===========================================================================
  // Subordinate, writes answered once AW and every W beat are in
  // ===========================================================================
  logic              aw_done;
  logic              w_end;
  logic              b_done;
  logic [CountW-1:0] aw_count;
  logic [CountW-1:0] w_count;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_end   = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_done  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
    end else begin
      aw_count <= aw_count + CountW'(aw_done) - CountW'(b_done);
      w_count  <= w_count + CountW'(w_end) - CountW'(b_done);
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  logic [AXI_ADDR_W*3+FRAME_LINES_W+FRAME_COUNT_W+FRAME_STORE_W+2:0] settings;
  logic [$bits(settings)-1:0] settings_q;

  assign settings = {
    spy_en,
    spy_score,
    spy_park_mode,
    spy_base,
    spy_stride,
    spy_lines,
    spy_frames,
    spy_park,
    spy_stat_base
  };

  always_ff @(posedge clk) settings_q <= settings;

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      assume (settings == settings_q);

      // Small frames, stores and addresses keep the traces short. Addresses
      // stay free within a 4 KB page, so lines still split at its end.
      assume (spy_lines >= FRAME_LINES_W'(1) && spy_lines <= FRAME_LINES_W'(3));
      assume (spy_frames <= FRAME_COUNT_W'(2) && spy_park < FRAME_STORE_W'(2));
      assume (spy_base < AXI_ADDR_W'(AXI_PAGE_B) && spy_stride < AXI_ADDR_W'(AXI_PAGE_B));
      assume (spy_stat_base < AXI_ADDR_W'(AXI_PAGE_B));
      assume (release_crossings == release_hold);
      assume (rst_n || (!m_axi_bvalid));
      assume (!m_axi_bvalid || (m_axi_bid == ID_SPY && aw_count != '0 && w_count != '0));
    end
    assume (release_crossings >= 4'd4 && release_crossings <= 4'(T_RELEASE / XING_CYCLES));
  end

  // The deep tasks hold SPY_LINES at DEEP and release every word 4 crossings
  // after admission, so that two frames of one line, or one of two lines,
  // end within their depth. With frames of one line AWREADY and WREADY are
  // held high as well, because the solver does not reach the second status
  // beat in time with them free. Write responses stay free.
`ifdef DEEP
  always_comb begin
    if (!first) begin
      assume (release_crossings == 4'd4 && spy_lines == FRAME_LINES_W'(`DEEP));
      if (`DEEP == 1) assume (m_axi_awready && m_axi_wready);
    end
  end
`endif

  // The reach tasks follow one fixed trace, frames written as soon as the
  // word arrives, which keeps their cover search short. The wrap trace fills
  // a ring of two stores twice. The full trace holds WREADY low, so the
  // buffer fills, a frame of two lines is truncated and the next skipped.
`ifdef REACH
`ifdef WRAP
  localparam logic [FRAME_COUNT_W-1:0] ReachFrames = FRAME_COUNT_W'(2);
`else
  localparam logic [FRAME_COUNT_W-1:0] ReachFrames = FRAME_COUNT_W'(1);
`endif
`ifdef FULL
  localparam logic [FRAME_LINES_W-1:0] ReachLines = FRAME_LINES_W'(2);
`else
  localparam logic [FRAME_LINES_W-1:0] ReachLines = FRAME_LINES_W'(1);
`endif

  always_comb begin
    if (!first) begin
      assume (rst_n && spy_en && !spy_score && !spy_park_mode && !playback);
      assume (spy_lines == ReachLines && spy_frames == ReachFrames);
      assume (spy_base == '0 && spy_stride == '0 && spy_stat_base == '0);
      assume (release_crossings == 4'd4 && m_axi_awready);
      assume (m_axi_bvalid == (aw_count != '0 && w_count != '0));
`ifdef FULL
      assume (!m_axi_wready);
`else
      assume (m_axi_wready);
`endif
    end
  end
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Traces that show the properties above are not vacuous
  logic       status_beat;
  logic [2:0] statuses;

  assign status_beat = u_spy.u_etn_spy_sva.status_beat;

  // Status beats written since reset
  always_ff @(posedge clk) begin
    if (!rst_n) statuses <= '0;
    else if (status_beat && statuses != '1) statuses <= statuses + 1'b1;
  end

  always_comb begin
    if (!first && rst_n) begin
      r_status : cover (status_beat);
      r_lap_second :
      cover (status_beat && statuses == 3'd3 && spy_frames == FRAME_COUNT_W'(2) && !spy_park_mode);
      r_truncate : cover (u_spy.u_capture.truncate);
      r_skip : cover (u_spy.u_capture.skip);
    end
  end

endmodule : etn_formal_spy_frame
