// =============================================================================
// etn_formal_play_buffer.sv : playback with free registers and memory
// =============================================================================

module etn_formal_play_buffer
  import etn_pkg::*;
#(
    parameter int FEATURES = 16
) (
    input logic rst_n,

    // registers
    input logic                     play_en,
    input logic                     play_park_mode,
    input logic [   AXI_ADDR_W-1:0] play_base,
    input logic [   AXI_ADDR_W-1:0] play_stride,
    input logic [FRAME_LINES_W-1:0] play_lines,
    input logic [FRAME_COUNT_W-1:0] play_frames,
    input logic [FRAME_STORE_W-1:0] play_park,

    // read port
    input logic       arshown,
    input logic       arready,
    input logic       rvalid,
    input logic [1:0] rresp,
    input logic       rlast,

    // crossing phase after reset
    input logic [PHASE_W-1:0] phase_init
);

  // ===========================================================================
  // Playback
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_time_if timebase ();
  etn_csr_if csr ();
  etn_axi_rd_if axi ();
  etn_play_if play ();

  assign timebase.locked    = 1'b1;
  assign timebase.phase     = '0;
  assign timebase.xseq      = '0;
  assign timebase.bank      = '0;
  assign timebase.age       = '0;

  assign csr.play_en        = play_en;
  assign csr.play_park_mode = play_park_mode;
  assign csr.play_base      = play_base;
  assign csr.play_stride    = play_stride;
  assign csr.play_lines     = play_lines;
  assign csr.play_frames    = play_frames;
  assign csr.play_park      = play_park;

  assign axi.arready        = arready && axi.arshown;
  assign axi.arshown        = arshown && axi.arvalid;
  assign axi.rvalid         = rvalid;
  assign axi.rdata          = '0;
  assign axi.rresp          = rresp;
  assign axi.rlast          = rlast;

  etn_playback #(
      .FEATURES(FEATURES)
  ) u_playback (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase),
      .csr     (csr),
      .axi     (axi),
      .play    (play)
  );

  // ===========================================================================
  // Crossing cycle 0 from the event input
  // ===========================================================================
  logic               first = 1'b1;
  logic [PHASE_W-1:0] phase_q;
  logic               shown_q;

  // The port keeps a request shown until it is accepted
  always_ff @(posedge clk) begin
    first   <= 1'b0;
    shown_q <= rst_n && axi.arshown && !axi.arready;
    if (first) phase_q <= phase_init;
    else phase_q <= (phase_q == PHASE_W'(XING_CYCLES - 1)) ? '0 : phase_q + 1'b1;
  end

  assign play.start = rst_n && (phase_q == '0);
  assign play.take  = play.start && play.source;

  // ===========================================================================
  // Memory, beats and reads counted in total
  // ===========================================================================
  // Beats never outnumber those asked for, every read due keeps from 1 to 16
  // beats, and the last beat due closes the last read due. Every AXI4 answer obeys
  // this, with bursts of any split.
  localparam int BeatsW = 10;
  localparam int ReadsW = 6;

  logic              ar_done;
  logic [BeatsW-1:0] beats_due;
  logic [ReadsW-1:0] reads_due;

  assign ar_done = axi.arvalid && axi.arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_due <= '0;
      reads_due <= '0;
    end else begin
      beats_due <= beats_due + (ar_done ? BeatsW'(axi.arlen) + 1'b1 : '0) - BeatsW'(rvalid);
      reads_due <= reads_due + ReadsW'(ar_done) - ReadsW'(rvalid && rlast);
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (first) begin
      assume (!rst_n);
      assume (phase_init < PHASE_W'(XING_CYCLES));
    end else begin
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

  // The reach task holds the registers and takes every request at once,
  // which keeps its cover search short. The memory answers stay free.
`ifdef REACH
  always_comb begin
    if (!first) begin
      assume (rst_n && play_en && !play_park_mode && arshown && arready);
      assume (play_lines == FRAME_LINES_W'(64) && play_frames == FRAME_COUNT_W'(1));
      assume (play_base == '0 && play_stride == AXI_ADDR_W'(16 * beats_of(FEATURES)));
    end
  end
`endif

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // While active, the beats still due for the lines issued are those asked
  // for on AR, plus those of a request not yet accepted and of the second
  // half of a line split at 4 KB. The waiting request holds whole lines, or
  // the first half of a split line. Until the pins show it, it is the last
  // group the reader passed and none of its lines is owed. They are proved
  // with the properties and let k-induction close at small depth.
  localparam int BEATS = beats_of(FEATURES);
  localparam int LenW = $clog2(AXI_MAX_BEATS);

  logic              active;
  logic [BeatsW-1:0] head_beats;
  logic [BeatsW-1:0] tail_beats;
  logic [    LenW:0] tail_sum;
  int                lines_out;
  int                arrive_beat;
  int                lines_passed;
  int                request_first;
  int                request_lines;
  int                request_beats;

  assign active = (u_playback.state_q == 2'd1);
  assign lines_out = u_playback.u_etn_playback_sva.lines_out;
  assign arrive_beat = u_playback.u_etn_playback_sva.arrive_beat;
  assign lines_passed = u_playback.u_etn_playback_sva.lines_passed;
  assign request_first = u_playback.u_etn_playback_sva.request_first;
  assign request_lines = u_playback.u_etn_playback_sva.request_lines;
  assign request_beats = int'(u_playback.ar_len_q) + 1;
  assign head_beats = u_playback.ar_valid_q ? BeatsW'(u_playback.ar_len_q) + 1'b1 : '0;
  assign tail_sum = (LenW + 1)'(u_playback.ar_addr_q[LenW-1:0]) + (LenW + 1)'(BEATS);
  assign tail_beats = u_playback.tail_q ? BeatsW'(tail_sum[LenW-1:0]) : '0;

  always_comb begin
    if (!first && rst_n) begin
      h_reads :
      assert (reads_due == ReadsW'(u_playback.in_flight_q) && reads_due <= ReadsW'(AXI_MAX_OUTST)
          && BeatsW'(reads_due) <= beats_due && beats_due <= BeatsW'(reads_due) * BeatsW'(AXI_MAX_BEATS)
          && (!u_playback.ar_valid_q || reads_due < ReadsW'(AXI_MAX_OUTST)));
      h_state : assert (u_playback.state_q != 2'd3 && u_playback.walk_q <= 3'd5);
      h_arrive :
      assert (arrive_beat >= 0 && arrive_beat < BEATS && int'(u_playback.abeat_q) == arrive_beat);
      h_tail :
      assert (!u_playback.tail_q ||
          (tail_sum >= (LenW + 1)'(AXI_MAX_BEATS + 1) && tail_sum < (LenW + 1)'(AXI_MAX_BEATS + BEATS)));
      h_request :
      assert (request_lines == int'(u_playback.ar_lines_q) &&
          u_playback.take_q == u_playback.u_etn_playback_sva.took &&
          u_playback.ar_held_q == u_playback.u_etn_playback_sva.ar_held &&
          (request_lines == 0 || (u_playback.ar_valid_q &&
          (u_playback.ar_held_q || request_first + request_lines == lines_passed) &&
          (u_playback.tail_q ? request_lines == 1 && u_playback.ar_len_q == ~u_playback.ar_addr_q[LenW-1:0]
          : request_beats == request_lines * BEATS))));
      if (active) begin
        h_beats :
        assert (lines_out * BEATS - arrive_beat ==
            int'(beats_due) + int'(head_beats) + int'(tail_beats));
        h_pending :
        assert (u_playback.ar_held_q || int'(u_playback.owed_q) + request_lines <= lines_out);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Traces that show the properties above are not vacuous
  always_comb begin
    if (!first && rst_n) begin
      r_handed : cover (play.take && play.line_ok);
      r_missed : cover (play.take && !play.line_ok);
      r_full : cover (u_playback.reserved_q == 6'(PLAY_BUF_LINES));
    end
  end

endmodule : etn_formal_play_buffer
