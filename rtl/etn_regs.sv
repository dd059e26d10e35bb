// =============================================================================
// etn_regs.sv : AXI4-Lite registers, counters and interrupt
// =============================================================================

module etn_regs
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is ignored by the register port
    input  logic [           2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is ignored by the register port
    input  logic [           2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // fields, status and events
    etn_csr_if.regs csr,

    // interrupt
    output logic irq
);

  // ---------------------------------------------------------------------------
  // Local sizes and constants
  // ---------------------------------------------------------------------------
  localparam int IndexW = CSR_ADDR_W - 2;
  localparam int RateW = 32;
  localparam int ErrSources = 7;  // ERR_SHORT to ERR_ORBIT
  localparam int IrqSources = IRQ_ORBIT_ERR + 1;
  localparam int CtrlW = CTRL_PLAY_PARK + 1;
  localparam int LinesW = 16;
  localparam int FramesW = 6;
  localparam int ParkW = 5;

  localparam logic [CtrlW-1:0] CtrlStored = CtrlW'(
      (1 << CTRL_RUN) | (1 << CTRL_SPY_EN) | (1 << CTRL_SPY_SCORE) |
      (1 << CTRL_SPY_PARK) | (1 << CTRL_PLAY_EN) | (1 << CTRL_PLAY_PARK));

  localparam logic [31:0] BuildValue = {
    5'd0, 3'(CLASSES), 4'd0, 4'(DEPTH), 3'd0, 5'(ENGINES), 8'(FEATURES)
  };

  /* verilator lint_off UNUSEDSIGNAL */
  // offsets are word aligned
  function automatic logic [IndexW-1:0] index_of(input logic [CSR_ADDR_W-1:0] offset);
    return offset[CSR_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word n of a block of registers
  function automatic logic [IndexW-1:0] index_at(input logic [CSR_ADDR_W-1:0] first,
                                                 input logic [IndexW-1:0] n);
    return index_of(first) + n;
  endfunction

  function automatic logic [31:0] apply_strobes(input logic [31:0] old, input logic [31:0] data,
                                                input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  function automatic logic in_block(input logic [IndexW-1:0] index,
                                    input logic [CSR_ADDR_W-1:0] first,
                                    input logic [CSR_ADDR_W-1:0] last);
    return index >= index_of(first) && index <= index_of(last);
  endfunction

  // The map is a set of contiguous blocks
  function automatic logic mapped(input logic [IndexW-1:0] index);
    logic hit;
    hit = in_block(index, R_ID, R_BUILD);
    hit |= in_block(index, R_CTRL, R_STATUS);
    hit |= in_block(index, R_MODEL_BASE, R_MODEL_CRC);
    hit |= in_block(index, R_ORBIT_LEN, R_ORBIT_COUNT);
    hit |= in_block(index, R_PRESCALE0, R_PRESCALE0 + CSR_ADDR_W'(4 * (MAX_CLASSES - 1)));
    hit |= in_block(index, R_RATE_WINDOW, R_RATE_SEQ);
    hit |= in_block(index, R_RATE_COUNT0, R_RATE_COUNT0 + CSR_ADDR_W'(4 * (MAX_CLASSES - 1)));
    hit |= in_block(index, R_ERR_SHORT, R_IRQ_ENABLE);
    hit |= in_block(index, R_SPY_BASE, R_SPY_STAT_BASE);
    hit |= in_block(index, R_PLAY_BASE, R_PLAY_FRAME);
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                              wr_en;
  logic [                IndexW-1:0] wr_index;
  logic [                      31:0] wr_data;
  logic [                       3:0] wr_strb;
  logic [                IndexW-1:0] rd_index;
  logic [                      31:0] rd_data;
  logic                              wr_err;
  logic                              rd_err;
  logic [                      31:0] status_word;
  logic [                      31:0] bx_status_word;

  logic                              wr_ctrl;
  logic                              wr_rate_window;
  logic                              wr_irq_status;
  logic [           MAX_CLASSES-1:0] wr_prescale;
  logic [            ErrSources-1:0] wr_err_count;

  logic [                 CtrlW-1:0] ctrl;
  logic [                      31:0] model_base;
  logic [                      31:0] model_len;
  logic [                      31:0] model_line;
  logic [                      31:0] model_stride;
  logic [                  BX_W-1:0] orbit_len;
  logic [MAX_CLASSES*PRESCALE_W-1:0] prescale;

  logic [                 RateW-1:0] rate_window;
  logic [                 RateW-1:0] rate_window_next;
  logic [                 RateW-1:0] rate_left;
  logic [                 RateW-1:0] rate_seq;
  logic [                 RateW-1:0] rate_count       [MAX_CLASSES];
  logic                              rate_word;
  logic                              rate_end;

  logic [            ErrSources-1:0] err_event;
  logic [              ERRCNT_W-1:0] err_count        [ ErrSources];

  logic [            IrqSources-1:0] irq_event;
  logic [            IrqSources-1:0] irq_clear;
  logic [            IrqSources-1:0] irq_pending;
  logic [                 IRQ_W-1:0] irq_status;
  logic [                 IRQ_W-1:0] irq_enable;

  logic [                      31:0] spy_base;
  logic [                      31:0] spy_stride;
  logic [                LinesW-1:0] spy_lines;
  logic [               FramesW-1:0] spy_frames;
  logic [                 ParkW-1:0] spy_park;
  logic [                      31:0] spy_stat_base;
  logic [                      31:0] play_base;
  logic [                      31:0] play_stride;
  logic [                LinesW-1:0] play_lines;
  logic [               FramesW-1:0] play_frames;
  logic [                 ParkW-1:0] play_park;

  // old value with the strobed byte lanes of the current write
  function automatic logic [31:0] written(input logic [31:0] old);
    return apply_strobes(old, wr_data, wr_strb);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite port
  // ---------------------------------------------------------------------------
  etn_axil_sub u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_en         (wr_en),
      .wr_index      (wr_index),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_err        (wr_err),
      .rd_index      (rd_index),
      .rd_data       (rd_data),
      .rd_err        (rd_err)
  );

  assign wr_err         = !mapped(wr_index);
  assign rd_err         = !mapped(rd_index);

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  assign wr_ctrl        = wr_en && wr_index == index_of(R_CTRL);
  assign wr_rate_window = wr_en && wr_index == index_of(R_RATE_WINDOW);
  assign wr_irq_status  = wr_en && wr_index == index_of(R_IRQ_STATUS);

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_wr_prescale
    assign wr_prescale[c] = wr_en && wr_index == index_at(R_PRESCALE0, IndexW'(c));
  end

  for (genvar i = 0; i < ErrSources; i++) begin : g_wr_err
    assign wr_err_count[i] = wr_en && wr_index == index_at(R_ERR_SHORT, IndexW'(i));
  end

  // ---------------------------------------------------------------------------
  // Control and model registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl         <= '0;
      model_base   <= '0;
      model_len    <= '0;
      model_line   <= RST_MODEL_LINE;
      model_stride <= RST_MODEL_STRIDE;
      orbit_len    <= BX_W'(DEF_ORBIT_LEN);
    end else if (wr_en) begin
      case (wr_index)
        index_of(R_CTRL): ctrl <= CtrlW'(written(32'(ctrl))) & CtrlStored;
        index_of(R_MODEL_BASE): model_base <= written(model_base);
        index_of(R_MODEL_LEN): model_len <= written(model_len);
        index_of(R_MODEL_LINE): model_line <= written(model_line);
        index_of(R_MODEL_STRIDE): model_stride <= written(model_stride);
        index_of(R_ORBIT_LEN): orbit_len <= BX_W'(written(32'(orbit_len)));
        default: ;
      endcase
    end
  end

  // Prescales
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale <= {MAX_CLASSES{RST_PRESCALE}};
    end else begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        if (wr_prescale[c]) begin
          prescale[PRESCALE_W*c+:PRESCALE_W] <=
              PRESCALE_W'(written(32'(prescale[PRESCALE_W*c+:PRESCALE_W])));
        end
      end
    end
  end

  // Field outputs
  assign csr.run          = ctrl[CTRL_RUN];
  assign csr.orbit_len    = orbit_len;
  assign csr.prescale     = prescale;
  assign csr.prescale_wr  = wr_prescale;
  assign csr.model_base   = model_base;
  assign csr.model_len    = model_len;
  assign csr.model_line   = model_line;
  assign csr.model_stride = model_stride;

  // LOAD and ABORT are taken from byte 0 only, and ABORT wins
  assign csr.load_req     = wr_ctrl && wr_strb[0] && wr_data[CTRL_LOAD] && !wr_data[CTRL_ABORT];
  assign csr.abort_req    = wr_ctrl && wr_strb[0] && wr_data[CTRL_ABORT];

  // ---------------------------------------------------------------------------
  // Spy and playback settings
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_base      <= '0;
      spy_stride    <= '0;
      spy_lines     <= '0;
      spy_frames    <= '0;
      spy_park      <= '0;
      spy_stat_base <= '0;
      play_base     <= '0;
      play_stride   <= '0;
      play_lines    <= '0;
      play_frames   <= '0;
      play_park     <= '0;
    end else if (wr_en) begin
      case (wr_index)
        index_of(R_SPY_BASE): spy_base <= written(spy_base);
        index_of(R_SPY_STRIDE): spy_stride <= written(spy_stride);
        index_of(R_SPY_LINES): spy_lines <= LinesW'(written(32'(spy_lines)));
        index_of(R_SPY_FRAMES): spy_frames <= FramesW'(written(32'(spy_frames)));
        index_of(R_SPY_PARK): spy_park <= ParkW'(written(32'(spy_park)));
        index_of(R_SPY_STAT_BASE): spy_stat_base <= written(spy_stat_base);
        index_of(R_PLAY_BASE): play_base <= written(play_base);
        index_of(R_PLAY_STRIDE): play_stride <= written(play_stride);
        index_of(R_PLAY_LINES): play_lines <= LinesW'(written(32'(play_lines)));
        index_of(R_PLAY_FRAMES): play_frames <= FramesW'(written(32'(play_frames)));
        index_of(R_PLAY_PARK): play_park <= ParkW'(written(32'(play_park)));
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Rate counters
  // ---------------------------------------------------------------------------
  // A word released in the cycle of a RATE_WINDOW write belongs to the
  // discarded window and is not counted.
  assign rate_window_next = written(rate_window);
  assign rate_word        = csr.trig_valid && rate_window != '0 && !wr_rate_window;
  assign rate_end         = rate_word && rate_left == RateW'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_window <= RST_RATE_WINDOW;
      rate_left   <= RST_RATE_WINDOW;
      rate_seq    <= '0;
    end else begin
      if (wr_rate_window) begin
        rate_window <= rate_window_next;
        rate_left   <= rate_window_next;
      end else if (rate_end) begin
        rate_left <= rate_window;
      end else if (rate_word) begin
        rate_left <= rate_left - 1'b1;
      end
      if (rate_end) rate_seq <= rate_seq + 1'b1;
    end
  end

  // Classes at or above CLASSES never trigger, so they have no counter
  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_rate
    if (c < CLASSES) begin : g_count
      logic [RateW-1:0] total;
      logic [RateW-1:0] count;
      logic [RateW-1:0] total_next;

      assign total_next = total + RateW'(rate_word && csr.trig_bits[c]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          total <= '0;
          count <= '0;
        end else if (wr_rate_window || rate_end) begin
          total <= '0;
          if (rate_end) count <= total_next;
        end else begin
          total <= total_next;
        end
      end

      assign rate_count[c] = count;
    end else begin : g_none
      assign rate_count[c] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Error counters
  // ---------------------------------------------------------------------------
  assign err_event = {
    csr.err_orbit,
    csr.err_stray,
    csr.err_extra,
    csr.err_missing,
    csr.err_late,
    csr.err_long,
    csr.err_short
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ErrSources; i++) err_count[i] <= '0;
    end else begin
      for (int i = 0; i < ErrSources; i++) begin
        if (wr_err_count[i]) begin
          err_count[i] <= ERRCNT_W'(err_event[i]);
        end else if (err_event[i] && err_count[i] != '1) begin
          err_count[i] <= err_count[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  assign irq_event[IRQ_LOAD_DONE] = csr.load_done;
  assign irq_event[IRQ_LOAD_ERR] = csr.load_err;
  assign irq_event[IRQ_INPUT_ERR] = csr.err_short || csr.err_long || csr.err_late ||
      csr.err_missing || csr.err_extra || csr.err_stray;
  assign irq_event[IRQ_ORBIT_ERR] = csr.err_orbit;

  assign irq_clear = wr_irq_status ? IrqSources'(written('0)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= '0;
      irq_enable  <= '0;
    end else begin
      irq_pending <= (irq_pending & ~irq_clear) | irq_event;
      if (wr_en && wr_index == index_of(R_IRQ_ENABLE)) begin
        irq_enable <= IRQ_W'(written(32'(irq_enable)));
      end
    end
  end

  assign irq_status = IRQ_W'(irq_pending);

  // The pending bits clear only at the end of the first reset cycle
  assign irq = rst_n && |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------
  always_comb begin
    status_word                = '0;
    status_word[ST_MODEL_OK]   = csr.model_ok;
    status_word[ST_LOAD_BUSY]  = csr.load_busy;
    status_word[ST_LOAD_DRAIN] = csr.load_drain;
    status_word[ST_CAUSE+:4]   = csr.load_cause;
    status_word[ST_LOCKED]     = csr.locked;
  end

  always_comb begin
    bx_status_word           = '0;
    bx_status_word[BX_W-1:0] = csr.bx;
    bx_status_word[31:16]    = csr.orbit[15:0];
  end

  always_comb begin
    rd_data = '0;
    case (rd_index)
      index_of(R_ID):             rd_data = ID_VALUE;
      index_of(R_VERSION):        rd_data = VERSION_VALUE;
      index_of(R_BUILD):          rd_data = BuildValue;
      index_of(R_CTRL):           rd_data[CtrlW-1:0] = ctrl;
      index_of(R_STATUS):         rd_data = status_word;
      index_of(R_MODEL_BASE):     rd_data = model_base;
      index_of(R_MODEL_LEN):      rd_data = model_len;
      index_of(R_MODEL_LINE):     rd_data = model_line;
      index_of(R_MODEL_STRIDE):   rd_data = model_stride;
      index_of(R_MODEL_CRC):      rd_data = csr.model_crc;
      index_of(R_ORBIT_LEN):      rd_data[BX_W-1:0] = orbit_len;
      index_of(R_BX_STATUS):      rd_data = bx_status_word;
      index_of(R_ORBIT_COUNT):    rd_data = csr.orbit;
      index_of(R_PRESCALE0):      rd_data[PRESCALE_W-1:0] = prescale[0*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 1):   rd_data[PRESCALE_W-1:0] = prescale[1*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 2):   rd_data[PRESCALE_W-1:0] = prescale[2*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 3):   rd_data[PRESCALE_W-1:0] = prescale[3*PRESCALE_W+:PRESCALE_W];
      index_of(R_RATE_WINDOW):    rd_data = rate_window;
      index_of(R_RATE_SEQ):       rd_data = rate_seq;
      index_of(R_RATE_COUNT0):    rd_data = rate_count[0];
      index_at(R_RATE_COUNT0, 1): rd_data = rate_count[1];
      index_at(R_RATE_COUNT0, 2): rd_data = rate_count[2];
      index_at(R_RATE_COUNT0, 3): rd_data = rate_count[3];
      index_of(R_ERR_SHORT):      rd_data[ERRCNT_W-1:0] = err_count[0];
      index_of(R_ERR_LONG):       rd_data[ERRCNT_W-1:0] = err_count[1];
      index_of(R_ERR_LATE):       rd_data[ERRCNT_W-1:0] = err_count[2];
      index_of(R_ERR_MISSING):    rd_data[ERRCNT_W-1:0] = err_count[3];
      index_of(R_ERR_EXTRA):      rd_data[ERRCNT_W-1:0] = err_count[4];
      index_of(R_ERR_STRAY):      rd_data[ERRCNT_W-1:0] = err_count[5];
      index_of(R_ERR_ORBIT):      rd_data[ERRCNT_W-1:0] = err_count[6];
      index_of(R_IRQ_STATUS):     rd_data[IRQ_W-1:0] = irq_status;
      index_of(R_IRQ_ENABLE):     rd_data[IRQ_W-1:0] = irq_enable;
      index_of(R_SPY_BASE):       rd_data = spy_base;
      index_of(R_SPY_STRIDE):     rd_data = spy_stride;
      index_of(R_SPY_LINES):      rd_data[LinesW-1:0] = spy_lines;
      index_of(R_SPY_FRAMES):     rd_data[FramesW-1:0] = spy_frames;
      index_of(R_SPY_PARK):       rd_data[ParkW-1:0] = spy_park;
      index_of(R_SPY_STAT_BASE):  rd_data = spy_stat_base;
      index_of(R_PLAY_BASE):      rd_data = play_base;
      index_of(R_PLAY_STRIDE):    rd_data = play_stride;
      index_of(R_PLAY_LINES):     rd_data[LinesW-1:0] = play_lines;
      index_of(R_PLAY_FRAMES):    rd_data[FramesW-1:0] = play_frames;
      index_of(R_PLAY_PARK):      rd_data[ParkW-1:0] = play_park;
      default:                    ;
    endcase
  end

endmodule : etn_regs
