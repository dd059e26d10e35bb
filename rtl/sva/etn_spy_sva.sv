// =============================================================================
// etn_spy_sva.sv : spy buffer, write protocol and frame content checks
// =============================================================================

module etn_spy_sva
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   PHASE_W-1:0] phase,
    input logic                  feat_valid,
    input logic [    BEAT_W-1:0] feat_beat,
    input logic [     TAG_W-1:0] feat_tag,
    input logic [     TAG_W-1:0] meta_tag,
    input logic                  word_valid,
    input logic                  admit,
    input logic                  refuse,
    input logic                  line_full,
    input logic [           8:0] occupancy,
    input logic                  open_now,
    input logic                  engine_idle,
    input logic                  desc_pending,
    input logic                  desc_room,
    input logic                  desc_we,
    input logic                  line_done,
    input logic                  line_taken,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic                  wlast,
    input logic                  wline,
    input logic                  wline_done,
    input logic                  bvalid,
    input logic                  answer_ready,
    input logic                  spy_start,
    input logic                  spy_skip,
    input logic                  spy_busy
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int LineBeats = BEATS + 1;
  // The trackers are rings indexed from their head, so each takes a power of
  // two above its largest fill and never writes over its head. A full buffer
  // holds SPY_BUF_BEATS one-beat lines. A frame of up to 2^16 - 1 lines is
  // written before its status record, and lines of the next frames may
  // follow it before the record. Proofs run short traces, so the trackers are
  // cut down there and their fill is proved to stay in range.
`ifdef FORMAL
  localparam int Lines = 32;
  localparam int Written = 16;
`else
  localparam int Lines = 1 << $clog2(SPY_BUF_BEATS + 1);
  localparam int Written = 1 << (FRAME_LINES_W + 1);
`endif
  localparam int MaxLines = (Lines - 1 < SPY_BUF_BEATS) ? Lines - 1 : SPY_BUF_BEATS;
  localparam int LinesW = $clog2(Lines);
  localparam int WrittenW = $clog2(Written);
  localparam int CountW = 16;

  logic admit_cycle;
  logic aw_hand;
  logic w_hand;

  assign admit_cycle = feat_valid && (feat_beat == '0);
  assign aw_hand     = awvalid && awready;
  assign w_hand      = wvalid && wready;

  // ---------------------------------------------------------------------------
  // Buffer occupancy
  // ---------------------------------------------------------------------------
  int slot_beats;
  int reserved;

  assign slot_beats = line_full ? LineBeats : 1;

  always_ff @(posedge clk) begin
    if (!rst_n) reserved <= 0;
    else reserved <= reserved + (admit ? slot_beats : 0) - int'(wline_done);
  end

  // ---------------------------------------------------------------------------
  // Bursts awaiting a response, lines filled and taken
  // ---------------------------------------------------------------------------
  int outstanding;
  int filled;
  int taken;
  int described;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      filled      <= 0;
      taken       <= 0;
      described   <= 0;
    end else begin
      outstanding <= outstanding + int'(aw_hand) - int'(bvalid);
      filled      <= filled + int'(line_done);
      taken       <= taken + int'(line_taken);
      described   <= described + int'(desc_we);
    end
  end

  // ---------------------------------------------------------------------------
  // Lines admitted, in order, and the W beats that carry them
  // ---------------------------------------------------------------------------
  logic [ TAG_W-1:0] line_tag    [Lines];
  logic              line_is_full[Lines];
  logic [LinesW-1:0] line_head;
  int                line_fill;
  int                line_beat;
  logic              head_full;
  logic              word_beat;

  assign head_full = line_is_full[line_head];
  assign word_beat = w_hand && wline && (line_beat == (head_full ? BEATS : 0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_head <= '0;
      line_fill <= 0;
      line_beat <= 0;
    end else begin
      line_fill <= line_fill + int'(admit) - int'(word_beat);
      if (admit) begin
        line_tag[line_head+LinesW'(line_fill)]     <= feat_tag;
        line_is_full[line_head+LinesW'(line_fill)] <= line_full;
      end
      if (w_hand && wline) begin
        if (word_beat) begin
          line_beat <= 0;
          line_head <= line_head + 1'b1;
        end else begin
          line_beat <= line_beat + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lines written and not yet claimed by a status record
  // ---------------------------------------------------------------------------
  // A break is a line whose sequence number does not follow the line before
  // it. Breaks are counted cumulatively so the breaks inside any run of
  // lines are a difference of two entries.
  logic [   TAG_W-1:0] last_seq;
  int                  breaks;
  logic [   TAG_W-1:0] seq;
  logic                seq_break;
  int                  done_breaks[Written];
  logic [    BX_W-1:0] done_bx    [Written];
  logic [        15:0] done_orbit [Written];
  logic                done_full  [Written];
  logic [WrittenW-1:0] done_head;
  int                  done_fill;

  assign seq       = wdata[WF_SEQ+:TAG_W];
  assign seq_break = (seq != last_seq + 1'b1);

  // Status record of the beat on W
  logic                status_beat;
  logic [  CountW-1:0] status_lines;
  logic [    BX_W-1:0] status_bx;
  logic [        15:0] status_orbit;
  logic                status_scores;
  logic [WrittenW-1:0] status_last;
  logic                frame_ok;

  assign status_beat = w_hand && !wline;
  assign status_lines = wdata[STAT_LINES+:CountW];
  assign status_bx = wdata[STAT_BX+:BX_W];
  assign status_orbit = wdata[STAT_ORBIT+:16];
  assign status_scores = wdata[STAT_SCORES];
  assign status_last = done_head + WrittenW'(status_lines) - 1'b1;

  // Every frame holds the consecutive crossings its record claims, starting at
  // the crossing whose BX and orbit it gives, in the mode it gives.
  assign frame_ok = (status_lines != '0) && (int'(status_lines) <= done_fill)
      && (done_breaks[status_last] == done_breaks[done_head])
      && (done_bx[done_head] == status_bx) && (done_orbit[done_head] == status_orbit)
      && (done_full[done_head] == !status_scores);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seq  <= '0;
      breaks    <= 0;
      done_head <= '0;
      done_fill <= 0;
    end else begin
      done_fill <= done_fill + int'(word_beat) - (status_beat ? int'(status_lines) : 0);
      if (word_beat) begin
        last_seq <= seq;
        breaks <= breaks + int'(seq_break);
        done_breaks[done_head+WrittenW'(done_fill)] <= breaks + int'(seq_break);
        done_bx[done_head+WrittenW'(done_fill)] <= wdata[WF_BX+:BX_W];
        done_orbit[done_head+WrittenW'(done_fill)] <= wdata[WF_ORBIT+:16];
        done_full[done_head+WrittenW'(done_fill)] <= head_full;
      end
      if (status_beat) done_head <= done_head + WrittenW'(status_lines);
    end
  end

  // ---------------------------------------------------------------------------
  // Write requests held from the last cycle
  // ---------------------------------------------------------------------------
  logic                            aw_wait_q;
  logic                            w_wait_q;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] aw_payload_q;
  logic [          AXI_DATA_W+1:0] w_payload_q;
  logic                            aw_kept;
  logic                            w_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= awvalid && !awready;
      w_wait_q  <= wvalid && !wready;
    end
    aw_payload_q <= {awaddr, awlen};
    w_payload_q  <= {wdata, wlast, wline};
  end

  assign aw_kept = !aw_wait_q || (awvalid && {awaddr, awlen} == aw_payload_q);
  assign w_kept  = !w_wait_q || (wvalid && {wdata, wlast, wline} == w_payload_q);

  // ---------------------------------------------------------------------------
  // Bursts paired in order, W before or after its AW
  // ---------------------------------------------------------------------------
  localparam int Pairs = 8;

  int                   pair_ahead;
  int                   pair_fill;
  int                   write_beat;
  logic                 w_known;
  logic [AXI_LEN_W-1:0] w_len;
  logic [AXI_LEN_W-1:0] head_len;
  logic                 aw_matches;
  logic                 w_last_right;

  etn_write_pairing #(
      .PAIRS(Pairs)
  ) u_pairing (
      .clk         (clk),
      .rst_n       (rst_n),
      .aw_done     (aw_hand),
      .awlen       (awlen),
      .w_done      (w_hand),
      .wlast       (wlast),
      .pair_ahead  (pair_ahead),
      .pair_fill   (pair_fill),
      .write_beat  (write_beat),
      .w_known     (w_known),
      .w_len       (w_len),
      .head_len    (head_len),
      .aw_matches  (aw_matches),
      .w_last_right(w_last_right)
  );

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Schedule the spy relies on
  // ---------------------------------------------------------------------------
  a_admit_labels :
  assert property (@(posedge clk) disable iff (!rst_n) admit_cycle |-> meta_tag == feat_tag);

  a_word_phase :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> phase == '0);

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) reserved >= 0 && reserved <= SPY_BUF_BEATS);

  a_occupancy_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(occupancy) == reserved);

  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit |-> reserved + slot_beats <= SPY_BUF_BEATS);

  a_refuse_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      refuse |-> reserved + slot_beats > SPY_BUF_BEATS);

  a_lines_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) line_fill >= 0 && line_fill <= MaxLines);

  // ---------------------------------------------------------------------------
  // Descriptors and complete lines
  // ---------------------------------------------------------------------------
  a_desc_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) line_done |-> described > filled);

  a_engine_done_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_now |-> engine_idle);

  a_desc_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> desc_room);

  a_desc_done_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_now |-> !desc_pending);

  a_burst_complete_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_taken |-> filled > taken);

  a_word_carries_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_beat |-> line_fill > 0 && seq == line_tag[line_head]);

  a_w_line_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) w_hand && wline |-> line_fill > 0);

  // ---------------------------------------------------------------------------
  // Write handshakes
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast, wline}
  ));

  a_pairs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) pair_fill < Pairs);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hand && w_known |-> wlast == (write_beat == int'(w_len)));

  a_aw_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_hand && pair_ahead <= 0 |-> (pair_ahead < 0 ?
      awlen == head_len : write_beat <= int'(awlen)));

  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding >= 0 && outstanding <= SPY_MAX_BURSTS);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> outstanding > 0);

  a_response_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> answer_ready);

  a_status_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) w_hand && !wline |-> wlast);

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  a_frame_lines :
  assert property (@(posedge clk) disable iff (!rst_n) status_beat |-> frame_ok);

  a_written_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) done_fill >= 0 && done_fill < Written);

  a_idle_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      !spy_busy |-> line_fill == 0 && done_fill == 0 && outstanding == 0);

  a_start_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !admit_cycle ##1 !admit_cycle |=> !spy_start);

  a_skip_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !admit_cycle ##1 !admit_cycle |=> !spy_skip);
`endif

  // ---------------------------------------------------------------------------
  // One-expression forms for Yosys
  // ---------------------------------------------------------------------------
  f_frame_lines :
  assert property (@(posedge clk) !rst_n || !status_beat || frame_ok);

  f_desc_before_fill :
  assert property (@(posedge clk) !rst_n || !line_done || described > filled);

  f_tracked :
  assert property (@(posedge clk) !rst_n ||
      (line_fill >= 0 && line_fill <= MaxLines && done_fill >= 0 && done_fill < Written));

  f_aw_held :
  assert property (@(posedge clk) !rst_n || aw_kept);

  f_w_held :
  assert property (@(posedge clk) !rst_n || w_kept);

  f_w_last :
  assert property (@(posedge clk) !rst_n || w_last_right);

  f_aw_after_w :
  assert property (@(posedge clk) !rst_n || aw_matches);

  f_pairs_tracked :
  assert property (@(posedge clk) !rst_n || pair_fill < Pairs);

endmodule : etn_spy_sva

bind etn_spy etn_spy_sva #(
    .FEATURES(FEATURES)
) u_etn_spy_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (timebase.phase),
    .feat_valid  (feat.valid),
    .feat_beat   (feat.beat),
    .feat_tag    (feat.tag),
    .meta_tag    (meta.tag),
    .word_valid  (word.valid),
    .admit       (u_capture.admit),
    .refuse      (u_capture.skip || u_capture.truncate),
    .line_full   (u_capture.line_full),
    .occupancy   (u_capture.occupancy_q),
    .open_now    (u_capture.open_now),
    .engine_idle (u_capture.engine_idle),
    .desc_pending(u_capture.desc_count_q - 2'(u_capture.desc_we) != '0),
    .desc_room   (u_capture.desc_count_q != 2'd3 || u_capture.desc_we),
    .desc_we     (u_capture.desc_we),
    .line_done   (line_done),
    .line_taken  (u_writer.line_taken),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .awaddr      (axi.awaddr),
    .awlen       (axi.awlen),
    .wvalid      (axi.wvalid),
    .wready      (axi.wready),
    .wdata       (axi.wdata),
    .wlast       (axi.wlast),
    .wline       (axi.wline),
    .wline_done  (axi.wline_done),
    .bvalid      (axi.bvalid),
    .answer_ready(u_writer.answer_ready_q),
    .spy_start   (csr.spy_start),
    .spy_skip    (csr.spy_skip),
    .spy_busy    (csr.spy_busy)
);
