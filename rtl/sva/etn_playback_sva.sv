// =============================================================================
// etn_playback_sva.sv : playback buffer, read and hand-over checks
// =============================================================================

module etn_playback_sva
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic clk,
    input logic rst_n,

    // control
    input logic play_en,
    input logic play_busy,
    input logic play_src,
    input logic play_miss,
    input logic play_err,
    input logic enable,
    input logic live,
    input logic active,

    // read port
    input logic                  arvalid,
    input logic                  arready,
    input logic                  arshown,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  rvalid,
    input logic                  rlast,

    // buffer accounting
    input logic [5:0] reserved,
    input logic [5:0] buffered,
    input logic [5:0] owed,
    input logic [4:0] in_flight,
    input logic       issue,
    input logic [3:0] issue_lines,
    input logic       skip,
    input logic       withdraw,
    input logic [1:0] debt,

    // event input link
    input logic              start,
    input logic              take,
    input logic              source,
    input logic              line_ok,
    input logic              beat_valid,
    input logic [BEAT_W-1:0] beat
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int CrossingCycles = XING_CYCLES;

  // ---------------------------------------------------------------------------
  // Own count of requested beats and reads since the enable
  // ---------------------------------------------------------------------------
  logic ar_waiting;
  logic ar_held;
  logic new_request;
  logic first_show;
  logic ar_done;
  logic read_end;
  int   reads_out;
  int   beats_out;
  int   since_take;
  int   beats_due;
  int   next_beat;
  int   lines_taken;
  int   lines_passed;

  assign new_request = arvalid && !ar_waiting;
  assign first_show  = arvalid && arshown && !ar_held;
  assign ar_done     = arvalid && arready;
  assign read_end    = rvalid && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      ar_held    <= 1'b0;
      reads_out  <= 0;
    end else begin
      ar_waiting <= arvalid && !arready;
      ar_held    <= arvalid && arshown && !arready;
      reads_out  <= reads_out + int'(ar_done) - int'(read_end);
    end
  end

  // Beats of accepted reads not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n || enable) begin
      beats_out <= 0;
    end else begin
      beats_out <= beats_out + (ar_done ? int'(arlen) + 1 : 0) - int'(rvalid);
    end
  end

  // Beats handed to the event input after each take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take <= CrossingCycles;
      beats_due  <= 0;
      next_beat  <= 0;
    end else begin
      if (take) begin
        since_take <= 1;
        beats_due  <= line_ok ? BEATS : 0;
        next_beat  <= 0;
      end else begin
        if (since_take < CrossingCycles) since_take <= since_take + 1;
        if (beat_valid) begin
          beats_due <= beats_due - 1;
          next_beat <= next_beat + 1;
        end
      end
    end
  end

  // Lines taken and lines passed by the reader, read or skipped, since the
  // enable, both in ring order
  always_ff @(posedge clk) begin
    if (!rst_n || enable) begin
      lines_taken  <= 0;
      lines_passed <= 0;
    end else begin
      lines_taken  <= lines_taken + int'(take);
      lines_passed <= lines_passed + (issue ? int'(issue_lines) : 0) + int'(skip);
    end
  end

  // First line and line count of the waiting request. The tail of a split
  // line counts no line, because its line went out with the first half.
  int   request_first;
  int   request_lines;
  logic took;
  logic took_front;

  always_ff @(posedge clk) begin
    if (!rst_n || enable) begin
      request_first <= 0;
      request_lines <= 0;
    end else if (issue) begin
      request_first <= lines_passed;
      request_lines <= int'(issue_lines);
    end else if (withdraw) begin
      request_first <= request_first + 1;
      request_lines <= request_lines - 1;
    end else if (ar_done || !arvalid) begin
      request_lines <= 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) took <= 1'b0;
    else took <= take;
  end

  // The line taken in the last cycle is the first of a request not on the pins
  assign took_front = took && request_lines > 0 && request_first + 1 == lines_taken && !ar_held;

  // Lines issued and not yet arrived while active, since the enable
  int   lines_out;
  int   arrive_beat;
  logic line_arrives;
  logic miss_q;

  assign line_arrives = rvalid && active && (arrive_beat == BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || enable) begin
      lines_out   <= 0;
      arrive_beat <= 0;
    end else begin
      lines_out <= lines_out + (issue ? int'(issue_lines) : 0) - int'(line_arrives) -
          int'(withdraw);
      if (rvalid && active) arrive_beat <= (arrive_beat == BEATS - 1) ? 0 : arrive_beat + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) miss_q <= 1'b0;
    else miss_q <= take && !line_ok;
  end

  // Reserved lines are buffered or still in flight, and owed lines in flight
  logic lines_held;
  logic owed_in_flight;

  assign lines_held = !active || int'(reserved) - int'(buffered) == lines_out;
  assign owed_in_flight = !active || int'(owed) <= lines_out;

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Buffer occupancy and reservation
  // ---------------------------------------------------------------------------
  a_lines_held :
  assert property (@(posedge clk) disable iff (!rst_n) lines_held);

  a_owed_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) owed_in_flight);

  a_reserved_max :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 6'(PLAY_BUF_LINES));

  a_buffered_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) buffered + owed <= reserved);

  a_owed_or_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed != '0 && buffered != '0));

  // Lines not yet buffered cover every beat still due on R, a waiting request
  // included
  a_reserve_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      live |-> (int'(reserved) - int'(buffered)) * BEATS >=
          beats_out + (arvalid ? int'(arlen) + 1 : 0));

  a_issue_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> int'(reserved) + int'(issue_lines) <= PLAY_BUF_LINES);

  a_issue_live :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> live);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= 5'(AXI_MAX_OUTST) && int'(in_flight) == reads_out);

  // Lines are taken ahead of their reads only once every reserved line is
  a_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      debt != '0 |-> buffered == '0 && reserved == owed);

  a_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) debt != '1);

  // ---------------------------------------------------------------------------
  // Catch-up, a line skipped only once taken and never read after that
  // ---------------------------------------------------------------------------
  a_skip_taken :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> live && lines_passed < lines_taken);

  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(skip && issue));

  a_issue_untaken :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> lines_passed >= lines_taken);

  a_debt_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    debt != '0 |-> int'(debt) + int'(took) == lines_taken - lines_passed);

  // A request first shown after the cycle 0 of a take is never for the line
  // taken, and a line taken while its request waits off the pins is
  // withdrawn in the next cycle
  a_show_untaken :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_show && request_lines > 0 |-> request_first - lines_taken >= 0);

  a_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw == took_front);

  a_withdraw_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !arvalid);

  // ---------------------------------------------------------------------------
  // Enable and drain
  // ---------------------------------------------------------------------------
  a_enable_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> !arvalid && reads_out == int'(read_end));

  a_enable_set :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> play_en && play_busy);

  a_busy_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid || reads_out > int'(read_end)) |-> play_busy);

  a_new_request_live :
  assert property (@(posedge clk) disable iff (!rst_n) new_request |-> play_en);

  // ---------------------------------------------------------------------------
  // Lines handed over, one per crossing while playback is the source
  // ---------------------------------------------------------------------------
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take == (start && source));

  a_source_live :
  assert property (@(posedge clk) disable iff (!rst_n) source |-> live);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take [* CrossingCycles - 1]);

  a_play_src :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> play_src == source);

  a_beat_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beats_due > 0 && since_take >= 2 && since_take < CrossingCycles
          && int'(beat) == next_beat);

  a_beats_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_take == CrossingCycles - 1 |-> beats_due == int'(beat_valid));

  a_miss_error :
  assert property (@(posedge clk) disable iff (!rst_n) play_miss |-> play_err);

  a_miss_take :
  assert property (@(posedge clk) disable iff (!rst_n) play_miss == miss_q);

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready && arshown |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 9'(araddr[11:4]) + 9'(arlen) < 9'(AXI_PAGE_B / AXI_BEAT_B));

  // Whole lines, or one side of a line split at a 4 KB boundary
  a_ar_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (int'(arlen) + 1) % BEATS == 0
          || 9'(araddr[11:4]) + 9'(arlen) == 9'(AXI_PAGE_B / AXI_BEAT_B - 1)
          || (araddr[11:4] == '0 && int'(arlen) + 1 < BEATS));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[3:0] == 4'd0);
`endif

  // ---------------------------------------------------------------------------
  // One-expression forms for Yosys
  // ---------------------------------------------------------------------------
  f_reserved_max :
  assert property (@(posedge clk) !rst_n || reserved <= 6'(PLAY_BUF_LINES));

  f_buffered_reserved :
  assert property (@(posedge clk) !rst_n || buffered + owed <= reserved);

  f_owed_or_buffered :
  assert property (@(posedge clk) !rst_n || owed == '0 || buffered == '0);

  f_lines_held :
  assert property (@(posedge clk) !rst_n || lines_held);

  f_owed_in_flight :
  assert property (@(posedge clk) !rst_n || owed_in_flight);

  f_debt :
  assert property (@(posedge clk) !rst_n || debt == '0 || (buffered == '0 && reserved == owed));

  f_debt_bound :
  assert property (@(posedge clk) !rst_n || debt != '1);

  f_miss_take :
  assert property (@(posedge clk) !rst_n || play_miss == miss_q);

  f_beat_window :
  assert property (@(posedge clk) !rst_n || !beat_valid ||
      (beats_due > 0 && since_take >= 2 && since_take < CrossingCycles && int'(beat) == next_beat));

  f_beats_done :
  assert property (@(posedge clk) !rst_n || since_take != CrossingCycles - 1 ||
      beats_due == int'(beat_valid));

endmodule : etn_playback_sva

bind etn_playback etn_playback_sva #(
    .FEATURES(FEATURES)
) u_etn_playback_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .play_en    (csr.play_en),
    .play_busy  (csr.play_busy),
    .play_src   (csr.play_src),
    .play_miss  (csr.play_miss),
    .play_err   (csr.play_err),
    .enable     (enable),
    .live       (live),
    .active     (state_q == PS_ACTIVE),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .arshown    (axi.arshown),
    .araddr     (axi.araddr),
    .arlen      (axi.arlen),
    .rvalid     (axi.rvalid),
    .rlast      (axi.rlast),
    .reserved   (6'(reserved_q)),
    .buffered   (6'(buffered_q)),
    .owed       (6'(owed_q)),
    .in_flight  (5'(in_flight_q)),
    .issue      (issue),
    .issue_lines(4'(grp_lines_q)),
    .skip       (skip),
    .withdraw   (take_withdraw),
    .debt       (2'(debt_q)),
    .start      (play.start),
    .take       (play.take),
    .source     (play.source),
    .line_ok    (play.line_ok),
    .beat_valid (|play.bank),
    .beat       (play.beat)
);
