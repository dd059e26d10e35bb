// =============================================================================
// etn_top_cover.sv : cover points seen at the ports
// =============================================================================

module etn_top_cover
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic clk,
    input logic rst_n,
    input logic orbit,

    // event stream
    input logic s_axis_tvalid,
    input logic s_axis_tuser,
    input logic s_axis_tlast,

    // trigger word
    input logic              trig_valid,
    input logic [WORD_W-1:0] trig_word,

    // AXI4 manager
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,

    // AXI4-Lite handshakes
    input logic axil_aw,
    input logic axil_w,
    input logic axil_ar,

    // register block status and events
    input logic        locked,
    input logic        load_busy,
    input load_cause_e load_cause,
    input logic        err_short,
    input logic        err_extra,
    input logic        err_stray,
    input logic        spy_busy,
    input logic        spy_skip,
    input logic        play_src,
    input logic        play_busy
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int PageBytes = AXI_PAGE_B;
  localparam int PageW = $clog2(PageBytes);
  localparam int CountW = 8;

  // Trigger word fields
  localparam int StatusLsb = 108;
  localparam int ModelBit = 113;
  localparam logic signed [SCORE_W-1:0] ScoreMax = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam logic signed [SCORE_W-1:0] ScoreMin = {1'b1, {(SCORE_W - 1) {1'b0}}};

  // ===========================================================================
  // Event framing
  // ===========================================================================
  ev_status_e              word_status;
  logic                    word_model;
  logic       [CountW-1:0] stream_beats_q;
  logic       [CountW-1:0] stream_beats;
  logic                    early_q;
  logic                    early_qq;
  logic                    early_last;

  assign word_status = ev_status_e'(trig_word[StatusLsb+:3]);
  assign word_model = trig_word[ModelBit];

  // Beats since the last SOF, counting this one
  assign stream_beats = s_axis_tuser ? CountW'(1) : stream_beats_q + 1'b1;
  assign early_last   = locked && s_axis_tvalid && s_axis_tlast && (stream_beats == CountW'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_beats_q <= '0;
      early_q        <= 1'b0;
      early_qq       <= 1'b0;
    end else begin
      if (s_axis_tvalid) stream_beats_q <= stream_beats;
      early_q  <= early_last;
      early_qq <= early_q;
    end
  end

  event_valid :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_VALID);
  event_short :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_SHORT);
  event_long :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_LONG);
  event_late :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_LATE);
  event_missing :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_MISSING);
  event_playmiss :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && word_status == EV_PLAY_MISS);
  event_extra :
  cover property (@(posedge clk) disable iff (!rst_n) err_extra);
  event_stray :
  cover property (@(posedge clk) disable iff (!rst_n) err_stray);
  tlast_early :
  cover property (@(posedge clk) disable iff (!rst_n) err_short && (early_q || early_qq));

  // ===========================================================================
  // Full-scale scores
  // ===========================================================================
  logic score_max;
  logic score_min;

  always_comb begin
    score_max = 1'b0;
    score_min = 1'b0;
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if ($signed(trig_word[c*SCORE_W+:SCORE_W]) == ScoreMax) score_max = 1'b1;
      if ($signed(trig_word[c*SCORE_W+:SCORE_W]) == ScoreMin) score_min = 1'b1;
    end
  end

  score_full_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && word_model && word_status == EV_VALID && score_max);
  score_full_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && word_model && word_status == EV_VALID && score_min);

  // ===========================================================================
  // Load results
  // ===========================================================================
  logic              r_beat;
  logic [CountW-1:0] load_beats_q;

  assign r_beat = rvalid && rready;

  // Good loader beats since the load began
  always_ff @(posedge clk) begin
    if (!rst_n || !load_busy) load_beats_q <= '0;
    else if (r_beat && rid == ID_LOADER && rresp == AXI_RESP_OKAY && load_beats_q != '1)
      load_beats_q <= load_beats_q + 1'b1;
  end

  load_ok :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_OK);
  load_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_SLVERR);
  load_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_DECERR);
  load_crc :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_CRC);
  load_header :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_HEADER);
  load_length :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_LENGTH);
  load_abort :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_ABORT);
  load_param :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_PARAM);
  load_slverr_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_busy && r_beat && rid == ID_LOADER && rresp == AXI_RESP_SLVERR && load_beats_q >= CountW'(BEATS));

  // ===========================================================================
  // Bursts split at 4 KB
  // ===========================================================================
  // A split is a burst ending on a 4 KB boundary followed, for the same ID, by
  // one that starts there. The playback and spy pairs must also add up to one
  // line, so a pair of whole-line bursts is not taken for a split.
  logic [AXI_ADDR_W-1:0] ar_end;
  logic [AXI_ADDR_W-1:0] aw_end;
  logic                  ar_page_end;
  logic                  aw_page_end;
  logic [AXI_ADDR_W-1:0] loader_next_q;
  logic [AXI_ADDR_W-1:0] play_next_q;
  logic [AXI_ADDR_W-1:0] spy_next_q;
  logic [ AXI_LEN_W-1:0] play_len_q;
  logic [ AXI_LEN_W-1:0] spy_len_q;
  logic                  loader_head_q;
  logic                  play_head_q;
  logic                  spy_head_q;
  logic                  ar_take;
  logic                  aw_take;

  assign ar_take     = arvalid && arready;
  assign aw_take     = awvalid && awready;
  assign ar_end      = araddr + ((AXI_ADDR_W'(arlen) + 1'b1) << 4);
  assign aw_end      = awaddr + ((AXI_ADDR_W'(awlen) + 1'b1) << 4);
  assign ar_page_end = ar_end[PageW-1:0] == '0;
  assign aw_page_end = aw_end[PageW-1:0] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loader_head_q <= 1'b0;
      play_head_q   <= 1'b0;
      spy_head_q    <= 1'b0;
    end else begin
      if (ar_take && arid == ID_LOADER)
        loader_head_q <= ar_page_end && arlen != AXI_LEN_W'(AXI_MAX_BEATS - 1);
      if (ar_take && arid == ID_PLAY) play_head_q <= ar_page_end;
      if (aw_take && awid == ID_SPY) spy_head_q <= aw_page_end;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take && arid == ID_LOADER) begin
      loader_next_q <= ar_end;
    end
    if (ar_take && arid == ID_PLAY) begin
      play_next_q <= ar_end;
      play_len_q  <= arlen;
    end
    if (aw_take && awid == ID_SPY) begin
      spy_next_q <= aw_end;
      spy_len_q  <= awlen;
    end
  end

  loader_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_take && arid == ID_LOADER && loader_head_q && araddr == loader_next_q);
  play_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_take && arid == ID_PLAY && play_head_q && araddr == play_next_q
      && int'(play_len_q) + int'(arlen) + 2 == BEATS);
  spy_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_take && awid == ID_SPY && spy_head_q && awaddr == spy_next_q
      && int'(spy_len_q) + int'(awlen) + 2 == BEATS + 1);

  // ===========================================================================
  // Outstanding transfers
  // ===========================================================================
  // Reads count from the AR handshake to the RLAST beat, writes from the WLAST
  // beat to the B handshake.
  logic [CountW-1:0] reads_q;
  logic [CountW-1:0] writes_q;
  logic              r_done;
  logic              w_done;
  logic              b_done;

  assign r_done = r_beat && rlast;
  assign w_done = wvalid && wready && wlast;
  assign b_done = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= reads_q + CountW'(ar_take) - CountW'(r_done);
      writes_q <= writes_q + CountW'(w_done) - CountW'(b_done);
    end
  end

  reads_16 :
  cover property (@(posedge clk) disable iff (!rst_n) reads_q == CountW'(AXI_MAX_OUTST));
  writes_32 :
  cover property (@(posedge clk) disable iff (!rst_n) writes_q == CountW'(32));

  // ===========================================================================
  // Spy and playback
  // ===========================================================================
  logic play_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) play_src_q <= 1'b0;
    else play_src_q <= play_src;
  end

  spy_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) spy_skip);
  source_to_play :
  cover property (@(posedge clk) disable iff (!rst_n) play_src && !play_src_q);
  source_to_stream :
  cover property (@(posedge clk) disable iff (!rst_n) !play_src && play_src_q);

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Each point starts in the last cycle before reset, so the power-on reset,
  // which the testbench holds from the first cycle, never matches.
  localparam int ResetMax = 16;

  logic traffic;
  logic lite_write;

  assign traffic = reads_q != '0 || writes_q != '0 || (locked && s_axis_tvalid) || load_busy || spy_busy || play_busy;
  assign lite_write = axil_aw || axil_w;

  reset_reads :
  cover property (@(posedge clk) (rst_n && reads_q != '0) ##1 !rst_n);
  reset_writes :
  cover property (@(posedge clk) (rst_n && writes_q != '0) ##1 !rst_n);
  reset_stream :
  cover property (@(posedge clk) (rst_n && locked && s_axis_tvalid) ##1 !rst_n);
  reset_load :
  cover property (@(posedge clk) (rst_n && load_busy) ##1 !rst_n);
  reset_load_one :
  cover property (@(posedge clk) (rst_n && load_busy) ##1 !rst_n ##1 rst_n);
  reset_spy :
  cover property (@(posedge clk) (rst_n && spy_busy) ##1 !rst_n);
  reset_play :
  cover property (@(posedge clk) (rst_n && play_busy) ##1 !rst_n);
  reset_first_write :
  cover property (@(posedge clk) (rst_n && traffic) ##1 !rst_n [* 1: ResetMax] ##1 (rst_n && lite_write));
  reset_first_read :
  cover property (@(posedge clk) (rst_n && traffic) ##1 !rst_n [* 1: ResetMax] ##1 (rst_n && axil_ar));
  reset_first_marker :
  cover property (@(posedge clk) (rst_n && traffic) ##1 !rst_n [* 1: ResetMax] ##1 (rst_n && orbit));

endmodule : etn_top_cover

bind etn_top etn_top_cover #(
    .FEATURES(FEATURES)
) u_etn_top_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .orbit        (orbit),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .trig_valid   (trig_valid),
    .trig_word    (trig_word),
    .awid         (m_axi_awid),
    .awaddr       (m_axi_awaddr),
    .awlen        (m_axi_awlen),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .wlast        (m_axi_wlast),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .arid         (m_axi_arid),
    .araddr       (m_axi_araddr),
    .arlen        (m_axi_arlen),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .rid          (m_axi_rid),
    .rresp        (m_axi_rresp),
    .rlast        (m_axi_rlast),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .axil_aw      (s_axil_awvalid && s_axil_awready),
    .axil_w       (s_axil_wvalid && s_axil_wready),
    .axil_ar      (s_axil_arvalid && s_axil_arready),
    .locked       (csr.locked),
    .load_busy    (csr.load_busy),
    .load_cause   (csr.load_cause),
    .err_short    (csr.err_short),
    .err_extra    (csr.err_extra),
    .err_stray    (csr.err_stray),
    .spy_busy     (csr.spy_busy),
    .spy_skip     (csr.spy_skip),
    .play_src     (csr.play_src),
    .play_busy    (csr.play_busy)
);
