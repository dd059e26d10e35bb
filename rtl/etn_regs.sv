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
    etn_model_bank_if.regs model_bank,

    // interrupt
    output logic irq
);

  // ---------------------------------------------------------------------------
  // Local sizes and constants
  // ---------------------------------------------------------------------------
  localparam int IndexW = CSR_ADDR_W - 2;
  localparam int MapWords = 1 << IndexW;
  localparam int RateW = 32;
  localparam int HalfW = RateW / 2;
  localparam int ErrSources = 10;  // ERR_SHORT to ERR_PLAY, SPY_SKIPPED, ERR_PARITY
  localparam int CtrlW = CTRL_PLAY_PARK + 1;
  localparam int LinesW = 16;
  localparam int FramesW = 6;
  localparam int ParkW = 5;

  // Counter rows: ERR_*, SPY_SKIPPED and ERR_PARITY, RATE_SEQ, the pass
  // counts, then two banks of rate counts, one counting the live window and
  // one holding the last window
  localparam int RowSeq = ErrSources;
  localparam int RowPass = ErrSources + 1;
  localparam int RowRate = ErrSources + 2;
  localparam int Rows = RowRate + 2 * MAX_CLASSES;
  localparam int RowW = $clog2(Rows);

  // Increments wait at most Rows - 1 cycles for their row's commit. An error
  // source can fire every cycle, and the rate rows step at most once a
  // crossing.
  localparam int PendW = $clog2(Rows + 1);
  localparam int RatePendW = 2;

  localparam logic [CtrlW-1:0] CtrlStored = CtrlW'(
      (1 << CTRL_RUN) | (1 << CTRL_SPY_EN) | (1 << CTRL_SPY_SCORE) |
      (1 << CTRL_SPY_PARK) | (1 << CTRL_PLAY_EN) | (1 << CTRL_PLAY_PARK));

  localparam logic [31:0] BuildValue = {
    5'd0, 3'(CLASSES), 4'd0, 4'(DEPTH), 3'd0, 5'(ENGINES), 8'(FEATURES)
  };

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  typedef enum int {
    RW_CTRL,
    RW_MODEL_BASE,
    RW_MODEL_LEN,
    RW_MODEL_LINE,
    RW_MODEL_STRIDE,
    RW_SWAP_ORBIT,
    RW_ORBIT_LEN,
    RW_PRESCALE0,
    RW_PRESCALE1,
    RW_PRESCALE2,
    RW_PRESCALE3,
    RW_RATE_WINDOW,
    RW_IRQ_ENABLE,
    RW_SPY_BASE,
    RW_SPY_STRIDE,
    RW_SPY_LINES,
    RW_SPY_FRAMES,
    RW_SPY_PARK,
    RW_SPY_STAT_BASE,
    RW_PLAY_BASE,
    RW_PLAY_STRIDE,
    RW_PLAY_LINES,
    RW_PLAY_FRAMES,
    RW_PLAY_PARK,
    RW_SCRUB,
    RW_PARITY_INJECT,
    RW_REGS
  } rw_reg_e;

  typedef struct packed {
    logic [CSR_ADDR_W-1:0] offset;
    logic [31:0]           stored;
    logic [31:0]           reset;
  } rw_reg_t;

  // mask of the low width bits
  function automatic logic [31:0] low_bits(input int width);
    return 32'((64'd1 << width) - 1);
  endfunction

  // ARM of PARITY_INJECT is cleared by the loader and is kept apart
  localparam logic [31:0] BxBits = low_bits(BX_W);
  localparam logic [31:0] WordBits = low_bits(INJ_WORD_W);
  localparam logic [31:0] LaneBits = low_bits(ENGINE_GROUP);
  localparam logic [31:0] ScrubStored = (BxBits << SCRUB_FIRST) | (BxBits << SCRUB_LAST) |
      (32'd1 << SCRUB_EN);
  localparam logic [31:0] InjectStored = (WordBits << INJ_WORD) | (LaneBits << INJ_LANES);

  // offset, stored bits and reset value
  localparam rw_reg_t RwRegs[RW_REGS] = '{
      '{R_CTRL, 32'(CtrlStored), 32'd0},
      '{R_MODEL_BASE, low_bits(32), 32'd0},
      '{R_MODEL_LEN, low_bits(32), 32'd0},
      '{R_MODEL_LINE, low_bits(32), RST_MODEL_LINE},
      '{R_MODEL_STRIDE, low_bits(32), RST_MODEL_STRIDE},
      '{R_SWAP_ORBIT, low_bits(ORBIT_W), 32'd0},
      '{R_ORBIT_LEN, low_bits(BX_W), 32'(DEF_ORBIT_LEN)},
      '{R_PRESCALE0, low_bits(PRESCALE_W), 32'(RST_PRESCALE)},
      '{R_PRESCALE0 + CSR_ADDR_W'(4), low_bits(PRESCALE_W), 32'(RST_PRESCALE)},
      '{R_PRESCALE0 + CSR_ADDR_W'(8), low_bits(PRESCALE_W), 32'(RST_PRESCALE)},
      '{R_PRESCALE0 + CSR_ADDR_W'(12), low_bits(PRESCALE_W), 32'(RST_PRESCALE)},
      '{R_RATE_WINDOW, low_bits(RateW), RST_RATE_WINDOW},
      '{R_IRQ_ENABLE, low_bits(IRQ_W), 32'd0},
      '{R_SPY_BASE, low_bits(32), 32'd0},
      '{R_SPY_STRIDE, low_bits(32), 32'd0},
      '{R_SPY_LINES, low_bits(LinesW), 32'd0},
      '{R_SPY_FRAMES, low_bits(FramesW), 32'd0},
      '{R_SPY_PARK, low_bits(ParkW), 32'd0},
      '{R_SPY_STAT_BASE, low_bits(32), 32'd0},
      '{R_PLAY_BASE, low_bits(32), 32'd0},
      '{R_PLAY_STRIDE, low_bits(32), 32'd0},
      '{R_PLAY_LINES, low_bits(LinesW), 32'd0},
      '{R_PLAY_FRAMES, low_bits(FramesW), 32'd0},
      '{R_PLAY_PARK, low_bits(ParkW), 32'd0},
      '{R_SCRUB, ScrubStored, 32'd0},
      '{R_PARITY_INJECT, InjectStored, 32'd0}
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

  // Words from first to last, one bit a word index
  function automatic logic [MapWords-1:0] block(input logic [CSR_ADDR_W-1:0] first,
                                                input logic [CSR_ADDR_W-1:0] last);
    logic [MapWords-1:0] words;
    for (int i = 0; i < MapWords; i++) begin
      words[i] = i >= int'(index_of(first)) && i <= int'(index_of(last));
    end
    return words;
  endfunction

  // The map is a set of contiguous blocks. It is a constant table, so the
  // address check costs no range comparators.
  function automatic logic [MapWords-1:0] map_of_blocks();
    logic [MapWords-1:0] map;
    map = block(R_ID, R_BUILD);
    map |= block(R_CTRL, R_STATUS);
    map |= block(R_MODEL_BASE, R_SWAP_ORBIT);
    map |= block(R_ORBIT_LEN, R_ORBIT_COUNT);
    map |= block(R_PRESCALE0, R_PRESCALE0 + CSR_ADDR_W'(4 * (MAX_CLASSES - 1)));
    map |= block(R_RATE_WINDOW, R_RATE_SEQ);
    map |= block(R_RATE_COUNT0, R_RATE_COUNT0 + CSR_ADDR_W'(4 * (MAX_CLASSES - 1)));
    map |= block(R_ERR_SHORT, R_IRQ_ENABLE);
    map |= block(R_SPY_BASE, R_SPY_STAT_BASE);
    map |= block(R_PLAY_BASE, R_PLAY_FRAME);
    map |= block(R_SCRUB, R_PARITY_INJECT);
    return map;
  endfunction

  localparam logic [MapWords-1:0] Map = map_of_blocks();

  // ERR_SHORT to ERR_PLAY are contiguous, and SPY_SKIPPED and ERR_PARITY
  // stand apart
  function automatic logic [CSR_ADDR_W-1:0] err_offset(input int n);
    if (n < ErrSources - 2) return R_ERR_SHORT + CSR_ADDR_W'(4 * n);
    return n == ErrSources - 2 ? R_SPY_SKIPPED : R_ERR_PARITY;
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
  logic                              swap_cmd;
  logic                              swap_with_load;
  logic                              wr_rate_window;
  logic                              wr_irq_status;
  logic [           MAX_CLASSES-1:0] wr_prescale;
  logic [            ErrSources-1:0] wr_err_count;

  logic [                      31:0] rw_word            [RW_REGS];
  logic [                 CtrlW-1:0] ctrl;
  logic [                      31:0] model_base;
  logic [                      31:0] model_len;
  logic [                      31:0] model_line;
  logic [                      31:0] model_stride;
  logic [               ORBIT_W-1:0] swap_orbit;
  logic [                  BX_W-1:0] orbit_len;
  logic [MAX_CLASSES*PRESCALE_W-1:0] prescale;

  logic [                 RateW-1:0] rate_window;
  logic [                 RateW-1:0] rate_left;
  logic [                 RateW-1:0] rate_step_in;
  logic [                 RateW-1:0] rate_step;
  logic                              rate_live;
  logic                              rate_word;
  logic                              rate_last;
  logic                              rate_end;
  logic                              rate_restart;
  logic                              rate_fresh;
  logic                              rate_bank;
  logic                              left_en;
  logic                              left_clk;

  logic [            ErrSources-1:0] err_event;

  logic [                  Rows-1:0] row_event;
  logic [                  Rows-1:0] row_clear;
  logic [                  Rows-1:0] row_fresh;
  logic [                 PendW-1:0] row_pend           [   Rows];
  logic [                  RowW-1:0] slot;
  logic [                  RowW-1:0] slot_q;
  logic [           MODEL_BANKS-1:0] pass_event;
  logic [           MODEL_BANKS-1:0] pass_clear;
  logic                              upper_fresh;
  logic [             RatePendW-1:0] upper_pend;
  logic [                 RateW-1:0] commit_rdata;
  logic                              commit_pass;
  logic                              commit_upper_fresh;
  logic [                 RateW-1:0] commit_base;
  logic [                   PendW:0] commit_add;
  logic [                   HalfW:0] commit_lower;
  logic [             RatePendW-1:0] commit_carry;
  logic [                 HalfW-1:0] commit_upper;
  logic [                 RateW-1:0] commit_sum;
  logic [                 RateW-1:0] commit_value;
  logic                              rd_en;
  logic                              rd_counter;
  logic [                  RowW-1:0] rd_row;
  logic                              rd_pass;
  logic                              read_counter_q;
  logic                              read_fresh_q;
  logic [                 PendW-1:0] read_pend_q;
  logic                              read_sat_q;
  logic                              read_pass_q;
  logic                              read_upper_fresh_q;
  logic [             RatePendW-1:0] read_upper_pend_q;
  logic [                 RateW-1:0] read_rdata;
  logic [                 RateW-1:0] read_base;
  logic [                   HalfW:0] read_lower;
  logic [             RatePendW-1:0] read_carry;
  logic [                 HalfW-1:0] read_upper;
  logic [                 RateW-1:0] read_sum;
  logic [                 RateW-1:0] read_value;
  logic [                      31:0] axil_rdata;

  logic [                 IRQ_W-1:0] irq_event;
  logic [                 IRQ_W-1:0] irq_clear;
  logic [                 IRQ_W-1:0] irq_status;
  logic [                 IRQ_W-1:0] irq_enable;

  logic [                      31:0] spy_base;
  logic [                      31:0] spy_stride;
  logic [                LinesW-1:0] spy_lines;
  logic [               FramesW-1:0] spy_frames;
  logic [                 ParkW-1:0] spy_park;
  logic [                      31:0] spy_stat_base;
  logic [           MODEL_BANKS-1:0] perr_sticky;
  logic                              capture;
  logic                              captured;
  logic                              capture_clk;
  logic [                  BX_W-1:0] capture_bx;
  logic [               CLASSES-1:0] capture_classes;
  logic                              capture_bank;
  logic                              capture_scrub;
  logic [                 DEPTH-1:0] capture_step;
  logic [                      15:0] capture_orbit;
  logic [                      31:0] perr_info_word;
  logic [                      31:0] scrub_word;
  logic [                      31:0] inject_word;
  logic                              inject_arm;
  logic                              wr_inject;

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
      .s_axil_rdata  (axil_rdata),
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

  assign wr_err         = !Map[wr_index];
  assign rd_err         = !Map[rd_index];

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  assign wr_ctrl        = wr_en && wr_index == index_of(R_CTRL);
  assign wr_rate_window = wr_en && wr_index == index_of(R_RATE_WINDOW);
  assign wr_irq_status  = wr_en && wr_index == index_of(R_IRQ_STATUS);

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_wr_prescale
    assign wr_prescale[c] = wr_en && wr_index == index_at(R_PRESCALE0, IndexW'(c));
  end

  for (genvar n = 0; n < ErrSources; n++) begin : g_wr_err
    assign wr_err_count[n] = wr_en && wr_index == index_of(err_offset(n));
  end

  // ---------------------------------------------------------------------------
  // Control and model registers
  // ---------------------------------------------------------------------------
  assign ctrl         = CtrlW'(rw_word[RW_CTRL]);
  assign model_base   = rw_word[RW_MODEL_BASE];
  assign model_len    = rw_word[RW_MODEL_LEN];
  assign model_line   = rw_word[RW_MODEL_LINE];
  assign model_stride = rw_word[RW_MODEL_STRIDE];
  assign swap_orbit   = ORBIT_W'(rw_word[RW_SWAP_ORBIT]);
  assign orbit_len    = BX_W'(rw_word[RW_ORBIT_LEN]);
  assign rate_window  = rw_word[RW_RATE_WINDOW];
  assign irq_enable   = IRQ_W'(rw_word[RW_IRQ_ENABLE]);

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_prescale
    assign prescale[PRESCALE_W*c+:PRESCALE_W] = PRESCALE_W'(rw_word[RW_PRESCALE0+c]);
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

  // LOAD, ABORT and SWAP are taken from byte 0 only, and ABORT wins
  assign csr.load_req     = wr_ctrl && wr_strb[0] && wr_data[CTRL_LOAD] && !wr_data[CTRL_ABORT];
  assign csr.abort_req    = wr_ctrl && wr_strb[0] && wr_data[CTRL_ABORT];

  assign swap_cmd         = wr_ctrl && wr_strb[0] && wr_data[CTRL_SWAP] && !wr_data[CTRL_ABORT];
  assign swap_with_load   = swap_cmd && wr_data[CTRL_LOAD];

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  // Each used byte lane has its own clock gate, so a stored bit needs no hold
  // select. The gates are open during reset to load the reset values.
  for (genvar r = 0; r < RW_REGS; r++) begin : g_rw
    logic hit;

    assign hit = wr_en && wr_index == index_of(RwRegs[r].offset);

    for (genvar b = 0; b < 4; b++) begin : g_lane
      if (RwRegs[r].stored[8*b+:8] != '0) begin : g_used
        logic lane_en;
        logic lane_clk;

        assign lane_en = !rst_n || (hit && wr_strb[b]);

        etn_clock_gate u_gate (
            .clk (clk),
            .en  (lane_en),
            .gclk(lane_clk)
        );

        for (genvar i = 8 * b; i < 8 * b + 8; i++) begin : g_bit
          if (RwRegs[r].stored[i]) begin : g_held
            logic held;

            always_ff @(posedge lane_clk) begin
              held <= rst_n ? wr_data[i] : RwRegs[r].reset[i];
            end

            assign rw_word[r][i] = held;
          end else begin : g_none
            assign rw_word[r][i] = 1'b0;
          end
        end
      end else begin : g_unused
        assign rw_word[r][8*b+:8] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spy and playback settings
  // ---------------------------------------------------------------------------
  assign spy_base = rw_word[RW_SPY_BASE];
  assign spy_stride = rw_word[RW_SPY_STRIDE];
  assign spy_lines = LinesW'(rw_word[RW_SPY_LINES]);
  assign spy_frames = FramesW'(rw_word[RW_SPY_FRAMES]);
  assign spy_park = ParkW'(rw_word[RW_SPY_PARK]);
  assign spy_stat_base = rw_word[RW_SPY_STAT_BASE];
  assign play_base = rw_word[RW_PLAY_BASE];
  assign play_stride = rw_word[RW_PLAY_STRIDE];
  assign play_lines = LinesW'(rw_word[RW_PLAY_LINES]);
  assign play_frames = FramesW'(rw_word[RW_PLAY_FRAMES]);
  assign play_park = ParkW'(rw_word[RW_PLAY_PARK]);

  assign csr.spy_en = ctrl[CTRL_SPY_EN];
  assign csr.spy_score = ctrl[CTRL_SPY_SCORE];
  assign csr.spy_park_mode = ctrl[CTRL_SPY_PARK];
  assign csr.spy_base = spy_base;
  assign csr.spy_stride = spy_stride;
  assign csr.spy_lines = spy_lines;
  assign csr.spy_frames = spy_frames;
  assign csr.spy_park = spy_park;
  assign csr.spy_stat_base = spy_stat_base;
  assign csr.play_en = ctrl[CTRL_PLAY_EN];
  assign csr.play_park_mode = ctrl[CTRL_PLAY_PARK];
  assign csr.play_base = play_base;
  assign csr.play_stride = play_stride;
  assign csr.play_lines = play_lines;
  assign csr.play_frames = play_frames;
  assign csr.play_park = play_park;

  // ---------------------------------------------------------------------------
  // Rate window
  // ---------------------------------------------------------------------------
  // A word released in the cycle of a RATE_WINDOW write belongs to the
  // discarded window and is not counted.
  assign rate_live = rate_window != '0;
  assign rate_word = csr.trig_valid && rate_live && !wr_rate_window;
  assign rate_last = csr.trig_valid &&
      (rate_fresh ? rate_window == RateW'(1) : rate_left == RateW'(1));
  assign rate_end = rate_last && !wr_rate_window;
  assign rate_restart = !rst_n || wr_rate_window || rate_end;

  // A new window counts down from RATE_WINDOW at its first word, so neither a
  // write nor a window end reloads the count
  assign rate_step_in = rate_fresh ? ~rate_window : ~rate_left;
  assign rate_step = rate_step_in + 1'b1;
  assign left_en = rate_word && !rate_last;

  always_ff @(posedge clk) begin
    if (rate_restart) rate_fresh <= 1'b1;
    else if (rate_word) rate_fresh <= 1'b0;
  end

  etn_clock_gate u_left_gate (
      .clk (clk),
      .en  (left_en),
      .gclk(left_clk)
  );

  always_ff @(posedge left_clk) rate_left <= ~rate_step;

  // The live bank counts the window, and a window end hands it over as the
  // RATE_COUNT bank
  always_ff @(posedge clk) begin
    if (!rst_n) rate_bank <= 1'b0;
    else if (rate_end) rate_bank <= !rate_bank;
  end

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  // RC counters saturate, and a clearing write loads the event of its own
  // cycle
  assign err_event = {
    csr.perr_valid,
    csr.spy_skip,
    csr.play_miss,
    csr.err_orbit,
    csr.err_stray,
    csr.err_extra,
    csr.err_missing,
    csr.err_late,
    csr.err_long,
    csr.err_short
  };

  for (genvar n = 0; n < ErrSources; n++) begin : g_err_row
    assign row_event[n] = err_event[n];
    assign row_clear[n] = !rst_n || wr_err_count[n];
  end

  assign row_event[RowSeq] = rate_end;
  assign row_clear[RowSeq] = !rst_n;

  // Pass count of bank 0 in the row, of bank 1 in the upper half kept beside
  // it. A commit into a bank restarts its count.
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_pass
    assign pass_event[b] = csr.pass_done && csr.pass_bank == b;
    assign pass_clear[b] = !rst_n || (model_bank.commit && model_bank.commit_bank == b);
  end

  assign row_event[RowPass] = pass_event[0];
  assign row_clear[RowPass] = pass_clear[0];

  // Classes at or above CLASSES never count
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
      localparam int Row = RowRate + b * MAX_CLASSES + c;

      assign row_event[Row] = c < CLASSES && rate_word && csr.trig_bits[c] && rate_bank == b;
      assign row_clear[Row] = !rst_n || (rate_bank == b ? wr_rate_window : rate_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter rows
  // ---------------------------------------------------------------------------
  // The counts live in a register file that is not reset. A row's fresh flag,
  // set by reset and by a clear, makes the row read as zero until its next
  // commit. Increments gather in a small pending count per row.
  for (genvar r = 0; r < Rows; r++) begin : g_row
    localparam int Width = r < ErrSources ? PendW : RatePendW;

    logic [Width-1:0] pend;
    logic             fresh;
    logic             commit;

    assign commit = slot_q == RowW'(r);

    always_ff @(posedge clk) begin
      if (row_clear[r]) begin
        fresh <= 1'b1;
        pend  <= Width'(rst_n && row_event[r]);
      end else if (commit) begin
        fresh <= 1'b0;
        pend  <= '0;
      end else begin
        pend <= pend + Width'(row_event[r]);
      end
    end

    assign row_fresh[r] = fresh;
    assign row_pend[r]  = PendW'(pend);
  end

  // Upper half of the pass row
  always_ff @(posedge clk) begin
    if (pass_clear[1]) begin
      upper_fresh <= 1'b1;
      upper_pend  <= RatePendW'(rst_n && pass_event[1]);
    end else if (commit_pass) begin
      upper_fresh <= 1'b0;
      upper_pend  <= '0;
    end else begin
      upper_pend <= upper_pend + RatePendW'(pass_event[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit schedule
  // ---------------------------------------------------------------------------
  // One row a cycle in a fixed round: read in slot t, written back in t + 1
  // with its pending count and that cycle's event. Reset holds slot_q at the
  // last row, so no row is committed twice or read while it is written.
  always_ff @(posedge clk) begin
    if (!rst_n || slot == RowW'(Rows - 1)) slot <= '0;
    else slot <= slot + 1'b1;
  end

  always_ff @(posedge clk) slot_q <= !rst_n ? RowW'(Rows - 1) : slot;

  // The pass row adds its halves apart, so the count of bank 0 wraps at
  // 65536 without a carry into the count of bank 1
  assign commit_pass = slot_q == RowW'(RowPass);
  assign commit_upper_fresh = commit_pass ? upper_fresh : row_fresh[slot_q];
  assign commit_base = {
    commit_upper_fresh ? '0 : commit_rdata[RateW-1:HalfW],
    row_fresh[slot_q] ? '0 : commit_rdata[HalfW-1:0]
  };
  assign commit_add = row_pend[slot_q] + row_event[slot_q];
  assign commit_lower = {1'b0, commit_base[HalfW-1:0]} + (HalfW + 1)'(commit_add);
  assign commit_carry = commit_pass ? upper_pend + RatePendW'(pass_event[1]) :
      RatePendW'(commit_lower[HalfW]);
  assign commit_upper = commit_base[RateW-1:HalfW] + HalfW'(commit_carry);
  assign commit_sum = {commit_upper, commit_lower[HalfW-1:0]};

  // An error count is at most 65535 plus one round of increments, so bit 16
  // marks its saturation
  assign commit_value = (slot_q < RowW'(ErrSources) && commit_sum[ERRCNT_W]) ?
      RateW'({ERRCNT_W{1'b1}}) : commit_sum;

  etn_ram_1r1w #(
      .WORDS(Rows),
      .WIDTH(RateW)
  ) u_counts (
      .clk  (clk),
      .we   (1'b1),
      .waddr(slot_q),
      .wdata(commit_value),
      .re   (1'b1),
      .raddr(slot),
      .rdata(commit_rdata)
  );

  // ---------------------------------------------------------------------------
  // Counter reads
  // ---------------------------------------------------------------------------
  // A copy of the counts serves the register reads. Its read data holds from
  // the cycle after the AR acceptance until the next counter read, so it
  // stands in for the read data register of the port.
  function automatic logic [RowW-1:0] row_of(input logic [IndexW-1:0] index);
    logic [RowW-1:0] row;
    row = '0;
    for (int n = 0; n < ErrSources; n++) begin
      if (index == index_of(err_offset(n))) row = RowW'(n);
    end
    if (index == index_of(R_RATE_SEQ)) row = RowW'(RowSeq);
    if (index == index_of(R_SCRUB_PASS)) row = RowW'(RowPass);
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (index == index_at(R_RATE_COUNT0, IndexW'(c))) begin
        row = RowW'(RowRate + (rate_bank ? 0 : MAX_CLASSES) + c);
      end
    end
    return row;
  endfunction

  function automatic logic counter_at(input logic [IndexW-1:0] index);
    logic hit;
    hit = index == index_of(R_RATE_SEQ) || index == index_of(R_SCRUB_PASS);
    for (int n = 0; n < ErrSources; n++) hit |= index == index_of(err_offset(n));
    for (int c = 0; c < MAX_CLASSES; c++) hit |= index == index_at(R_RATE_COUNT0, IndexW'(c));
    return hit;
  endfunction

  assign rd_en      = s_axil_arvalid && s_axil_arready;
  assign rd_counter = counter_at(rd_index);
  assign rd_row     = row_of(rd_index);
  assign rd_pass    = rd_row == RowW'(RowPass);

  etn_ram_1r1w #(
      .WORDS(Rows),
      .WIDTH(RateW)
  ) u_count_copy (
      .clk  (clk),
      .we   (1'b1),
      .waddr(slot_q),
      .wdata(commit_value),
      .re   (rd_en && rd_counter),
      .raddr(rd_row),
      .rdata(read_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) read_counter_q <= 1'b0;
    else if (rd_en) read_counter_q <= rd_counter;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_fresh_q       <= row_fresh[rd_row];
      read_pend_q        <= row_pend[rd_row];
      read_sat_q         <= rd_row < RowW'(ErrSources);
      read_pass_q        <= rd_pass;
      read_upper_fresh_q <= rd_pass ? upper_fresh : row_fresh[rd_row];
      read_upper_pend_q  <= upper_pend;
    end
  end

  assign read_base = {
    read_upper_fresh_q ? '0 : read_rdata[RateW-1:HalfW], read_fresh_q ? '0 : read_rdata[HalfW-1:0]
  };
  assign read_lower = {1'b0, read_base[HalfW-1:0]} + (HalfW + 1)'(read_pend_q);
  assign read_carry = read_pass_q ? read_upper_pend_q : RatePendW'(read_lower[HalfW]);
  assign read_upper = read_base[RateW-1:HalfW] + HalfW'(read_carry);
  assign read_sum = {read_upper, read_lower[HalfW-1:0]};
  assign read_value = (read_sat_q && read_sum[ERRCNT_W]) ? RateW'({ERRCNT_W{1'b1}}) : read_sum;
  assign s_axil_rdata = read_counter_q ? read_value : axil_rdata;

  // ---------------------------------------------------------------------------
  // Model bank commands
  // ---------------------------------------------------------------------------
  assign model_bank.swap_req = swap_cmd;
  assign model_bank.swap_with_load = swap_with_load;
  assign model_bank.swap_orbit = swap_orbit;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  assign irq_event[IRQ_LOAD_DONE] = csr.load_done;
  assign irq_event[IRQ_LOAD_ERR] = csr.load_err;
  assign irq_event[IRQ_INPUT_ERR] = csr.err_short || csr.err_long || csr.err_late ||
      csr.err_missing || csr.err_extra || csr.err_stray;
  assign irq_event[IRQ_ORBIT_ERR] = csr.err_orbit;
  assign irq_event[IRQ_SPY_START] = csr.spy_start;
  assign irq_event[IRQ_SPY_DONE] = csr.spy_done;
  assign irq_event[IRQ_SPY_ERR] = csr.spy_err;
  assign irq_event[IRQ_PLAY_START] = csr.play_start;
  assign irq_event[IRQ_PLAY_DONE] = csr.play_done;
  assign irq_event[IRQ_PLAY_ERR] = csr.play_err;
  assign irq_event[IRQ_SWAP_DONE] = model_bank.swap_done;
  assign irq_event[IRQ_SWAP_ERR] = model_bank.swap_err;
  assign irq_event[IRQ_PERR] = csr.perr_valid;

  assign irq_clear = wr_irq_status ? IRQ_W'(written('0)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_status <= '0;
    else irq_status <= (irq_status & ~irq_clear) | irq_event;
  end

  // The pending bits clear only at the end of the first reset cycle
  assign irq = rst_n && |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // Parity failures
  // ---------------------------------------------------------------------------
  // A bank's error bit clears when a load into it commits, and a failure of
  // the same cycle, which the drain rule excludes, keeps it set
  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_perr_bank
    always_ff @(posedge clk) begin
      if (!rst_n) perr_sticky[b] <= 1'b0;
      else if (csr.perr_valid && csr.perr_bank == b) perr_sticky[b] <= 1'b1;
      else if (model_bank.commit && model_bank.commit_bank == b) perr_sticky[b] <= 1'b0;
    end
  end

  // The first failure while PERR is clear, or in the write cycle of its W1C,
  // is captured. Until the first capture after reset both registers read 0,
  // so the data needs no reset.
  assign capture = csr.perr_valid && (!irq_status[IRQ_PERR] || irq_clear[IRQ_PERR]);

  always_ff @(posedge clk) begin
    if (!rst_n) captured <= 1'b0;
    else if (capture) captured <= 1'b1;
  end

  etn_clock_gate u_capture_gate (
      .clk (clk),
      .en  (capture),
      .gclk(capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    capture_bx      <= csr.perr_bx;
    capture_classes <= csr.perr_classes[CLASSES-1:0];
    capture_bank    <= csr.perr_bank;
    capture_scrub   <= csr.perr_scrub;
    capture_step    <= csr.perr_step[DEPTH-1:0];
    capture_orbit   <= csr.perr_orbit;
  end

  if (CLASSES < MAX_CLASSES) begin : g_unused_classes
    logic unused_classes;

    assign unused_classes = ^csr.perr_classes[MAX_CLASSES-1:CLASSES];
  end

  if (DEPTH < STEP_W) begin : g_unused_step
    logic unused_step;

    assign unused_step = ^csr.perr_step[STEP_W-1:DEPTH];
  end

  always_comb begin
    perr_info_word                   = '0;
    perr_info_word[PI_BX+:BX_W]      = capture_bx;
    perr_info_word[PI_PERR+:CLASSES] = capture_classes;
    perr_info_word[PI_BANK]          = capture_bank;
    perr_info_word[PI_SCRUB]         = capture_scrub;
    perr_info_word[PI_STEP+:DEPTH]   = capture_step;
  end

  // ---------------------------------------------------------------------------
  // Scrub and injection fields
  // ---------------------------------------------------------------------------
  assign scrub_word  = rw_word[RW_SCRUB];
  assign inject_word = rw_word[RW_PARITY_INJECT];

  // The loader takes ARM in the write cycle of a LOAD, never in that of a
  // PARITY_INJECT write
  always_ff @(posedge clk) begin
    if (!rst_n || csr.inject_take) inject_arm <= 1'b0;
    else if (wr_inject && wr_strb[INJ_ARM/8]) inject_arm <= wr_data[INJ_ARM];
  end

  assign wr_inject        = wr_en && wr_index == index_of(R_PARITY_INJECT);

  assign csr.scrub_en     = scrub_word[SCRUB_EN];
  assign csr.scrub_first  = scrub_word[SCRUB_FIRST+:BX_W];
  assign csr.scrub_last   = scrub_word[SCRUB_LAST+:BX_W];
  assign csr.inject_arm   = inject_arm;
  assign csr.inject_word  = inject_word[INJ_WORD+:INJ_WORD_W];
  assign csr.inject_lanes = inject_word[INJ_LANES+:ENGINE_GROUP];

  // ---------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------
  always_comb begin
    status_word                        = '0;
    status_word[ST_MODEL_OK]           = csr.model_ok;
    status_word[ST_LOAD_BUSY]          = csr.load_busy;
    status_word[ST_LOAD_DRAIN]         = csr.load_drain;
    status_word[ST_LOAD_WAIT]          = model_bank.load_wait;
    status_word[ST_CAUSE+:4]           = csr.load_cause;
    status_word[ST_LOCKED]             = csr.locked;
    status_word[ST_SPY_BUSY]           = csr.spy_busy;
    status_word[ST_PLAY_SRC]           = csr.play_src;
    status_word[ST_PLAY_BUSY]          = csr.play_busy;
    status_word[ST_ACTIVE]             = model_bank.active;
    status_word[ST_VALID+:MODEL_BANKS] = model_bank.valid;
    status_word[ST_SWAP_PEND]          = model_bank.swap_pending;
    status_word[ST_SWAP_CAUSE+:4]      = model_bank.swap_cause;
    status_word[ST_PERR+:MODEL_BANKS]  = perr_sticky;
  end

  always_comb begin
    bx_status_word           = '0;
    bx_status_word[BX_W-1:0] = csr.bx;
    bx_status_word[31:16]    = csr.orbit[15:0];
  end

  always_comb begin
    rd_data = '0;
    case (rd_index)
      index_of(R_ID):            rd_data = ID_VALUE;
      index_of(R_VERSION):       rd_data = VERSION_VALUE;
      index_of(R_BUILD):         rd_data = BuildValue;
      index_of(R_CTRL):          rd_data[CtrlW-1:0] = ctrl;
      index_of(R_STATUS):        rd_data = status_word;
      index_of(R_MODEL_BASE):    rd_data = model_base;
      index_of(R_MODEL_LEN):     rd_data = model_len;
      index_of(R_MODEL_LINE):    rd_data = model_line;
      index_of(R_MODEL_STRIDE):  rd_data = model_stride;
      index_of(R_MODEL_CRC):     rd_data = csr.model_crc;
      index_of(R_SWAP_ORBIT):    rd_data = swap_orbit;
      index_of(R_ORBIT_LEN):     rd_data[BX_W-1:0] = orbit_len;
      index_of(R_BX_STATUS):     rd_data = bx_status_word;
      index_of(R_ORBIT_COUNT):   rd_data = csr.orbit;
      index_of(R_PRESCALE0):     rd_data[PRESCALE_W-1:0] = prescale[0*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 1):  rd_data[PRESCALE_W-1:0] = prescale[1*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 2):  rd_data[PRESCALE_W-1:0] = prescale[2*PRESCALE_W+:PRESCALE_W];
      index_at(R_PRESCALE0, 3):  rd_data[PRESCALE_W-1:0] = prescale[3*PRESCALE_W+:PRESCALE_W];
      index_of(R_RATE_WINDOW):   rd_data = rate_window;
      index_of(R_IRQ_STATUS):    rd_data[IRQ_W-1:0] = irq_status;
      index_of(R_IRQ_ENABLE):    rd_data[IRQ_W-1:0] = irq_enable;
      index_of(R_SPY_BASE):      rd_data = spy_base;
      index_of(R_SPY_STRIDE):    rd_data = spy_stride;
      index_of(R_SPY_LINES):     rd_data[LinesW-1:0] = spy_lines;
      index_of(R_SPY_FRAMES):    rd_data[FramesW-1:0] = spy_frames;
      index_of(R_SPY_PARK):      rd_data[ParkW-1:0] = spy_park;
      index_of(R_SPY_FRAME):     rd_data = csr.spy_frame;
      index_of(R_SPY_STAT_BASE): rd_data = spy_stat_base;
      index_of(R_PLAY_BASE):     rd_data = play_base;
      index_of(R_PLAY_STRIDE):   rd_data = play_stride;
      index_of(R_PLAY_LINES):    rd_data[LinesW-1:0] = play_lines;
      index_of(R_PLAY_FRAMES):   rd_data[FramesW-1:0] = play_frames;
      index_of(R_PLAY_PARK):     rd_data[ParkW-1:0] = play_park;
      index_of(R_PLAY_FRAME):    rd_data = csr.play_frame;
      index_of(R_SCRUB):         rd_data = scrub_word;
      index_of(R_SCRUB_STEP):    rd_data[MODEL_BANKS*STEP_W-1:0] = csr.scrub_step;
      index_of(R_PERR_INFO):     if (captured) rd_data = perr_info_word;
      index_of(R_PERR_ORBIT):    if (captured) rd_data[15:0] = capture_orbit;
      index_of(R_PARITY_INJECT): rd_data = inject_word | (32'(inject_arm) << INJ_ARM);
      default:                   ;
    endcase
  end

endmodule : etn_regs
