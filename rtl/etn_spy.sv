// =============================================================================
// etn_spy.sv : spy capture of crossings into host frame stores
// =============================================================================

module etn_spy
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic             clk,
    input logic             rst_n,
          etn_time_if.dst   timebase,
          etn_feat_if.dst   feat,
          etn_meta_if.dst   meta,
          etn_word_if.dst   word,
          etn_csr_if.spy    csr,
          etn_axi_wr_if.mgr axi
);

  localparam int BufAddrW = $clog2(SPY_BUF_BEATS);
  localparam int BeatAddrW = AXI_ADDR_W - $clog2(AXI_BEAT_B);

  logic                 line_done;
  logic                 buf_we;
  logic [ BufAddrW-1:0] buf_waddr;
  logic [   WORD_W-1:0] buf_wdata;
  logic                 buf_re;
  logic [ BufAddrW-1:0] buf_raddr;
  logic [   WORD_W-1:0] buf_rdata;
  logic                 desc_we;
  logic [ BufAddrW-1:0] desc_slot;
  logic [BeatAddrW-1:0] desc_line_addr;
  logic [BeatAddrW-1:0] desc_stat_addr;
  logic                 desc_full;
  logic                 desc_parked;
  logic                 desc_first;
  logic                 desc_restart;
  logic                 desc_last;
  logic                 desc_trunc;
  logic                 capture_busy;
  logic                 capture_err;
  logic                 writer_busy;
  logic                 writer_err;

  // ---------------------------------------------------------------------------
  // Admission, frames and line addresses
  // ---------------------------------------------------------------------------
  etn_spy_capture #(
      .FEATURES(FEATURES)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .feat          (feat),
      .meta          (meta),
      .word          (word),
      .enable        (csr.spy_en),
      .score_mode    (csr.spy_score),
      .park_mode     (csr.spy_park_mode),
      .base          (csr.spy_base[AXI_ADDR_W-1-:BeatAddrW]),
      .stride        (csr.spy_stride[AXI_ADDR_W-1-:BeatAddrW]),
      .lines         (csr.spy_lines),
      .frames        (csr.spy_frames),
      .park          (csr.spy_park),
      .stat_base     (csr.spy_stat_base[AXI_ADDR_W-1-:BeatAddrW]),
      .line_beat_done(axi.wline_done),
      .buf_we        (buf_we),
      .buf_waddr     (buf_waddr),
      .buf_wdata     (buf_wdata),
      .desc_we       (desc_we),
      .desc_slot     (desc_slot),
      .desc_line_addr(desc_line_addr),
      .desc_stat_addr(desc_stat_addr),
      .desc_full     (desc_full),
      .desc_parked   (desc_parked),
      .desc_first    (desc_first),
      .desc_restart  (desc_restart),
      .desc_last     (desc_last),
      .desc_trunc    (desc_trunc),
      .line_done     (line_done),
      .busy          (capture_busy),
      .start_pulse   (csr.spy_start),
      .skip_pulse    (csr.spy_skip),
      .err_pulse     (capture_err)
  );

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------
  etn_ram_1r1w #(
      .WORDS(SPY_BUF_BEATS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bursts, responses and frame status
  // ---------------------------------------------------------------------------
  etn_spy_writer #(
      .FEATURES(FEATURES)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .line_done     (line_done),
      .desc_we       (desc_we),
      .desc_slot     (desc_slot),
      .desc_line_addr(desc_line_addr),
      .desc_stat_addr(desc_stat_addr),
      .desc_full     (desc_full),
      .desc_parked   (desc_parked),
      .desc_first    (desc_first),
      .desc_restart  (desc_restart),
      .desc_last     (desc_last),
      .desc_trunc    (desc_trunc),
      .buf_re        (buf_re),
      .buf_raddr     (buf_raddr),
      .buf_rdata     (buf_rdata),
      .axi           (axi),
      .frame_number  (csr.spy_frame),
      .busy          (writer_busy),
      .done_pulse    (csr.spy_done),
      .err_pulse     (writer_err)
  );

  assign csr.spy_err  = capture_err || writer_err;
  assign csr.spy_busy = capture_busy || writer_busy;

endmodule : etn_spy
