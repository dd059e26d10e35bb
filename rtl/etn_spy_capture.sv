// =============================================================================
// etn_spy_capture.sv : spy admission, frame sequence and line buffer writes
// =============================================================================

module etn_spy_capture
  import etn_pkg::*;
#(
    parameter  int FEATURES  = DEF_FEATURES,
    localparam int BufAddrW  = $clog2(SPY_BUF_BEATS),
    localparam int BeatAddrW = AXI_ADDR_W - $clog2(AXI_BEAT_B)
) (
    input logic clk,
    input logic rst_n,

    etn_feat_if.dst feat,
    etn_meta_if.dst meta,
    etn_word_if.dst word,

    // settings
    input logic                     enable,
    input logic                     score_mode,
    input logic                     park_mode,
    input logic [    BeatAddrW-1:0] base,
    input logic [    BeatAddrW-1:0] stride,
    input logic [FRAME_LINES_W-1:0] lines,
    input logic [FRAME_COUNT_W-1:0] frames,
    input logic [FRAME_STORE_W-1:0] park,
    input logic [    BeatAddrW-1:0] stat_base,

    // line beats accepted at the pins
    input logic line_beat_done,

    // line buffer write port
    output logic                buf_we,
    output logic [BufAddrW-1:0] buf_waddr,
    output logic [  WORD_W-1:0] buf_wdata,

    // line descriptors
    output logic                 desc_we,
    output logic [ BufAddrW-1:0] desc_slot,
    output logic [BeatAddrW-1:0] desc_line_addr,
    output logic [BeatAddrW-1:0] desc_stat_addr,
    output logic                 desc_full,
    output logic                 desc_parked,
    output logic                 desc_first,
    output logic                 desc_restart,
    output logic                 desc_last,
    output logic                 desc_trunc,

    // a line got its word beat
    output logic line_done,

    // status
    output logic busy,
    output logic start_pulse,
    output logic skip_pulse,
    output logic err_pulse
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int LineBeats = BEATS + 1;
  localparam int OccW = $clog2(SPY_BUF_BEATS + 1);
  localparam int PendW = $clog2((T_RELEASE - T_ADMIT) / XING_CYCLES + 1);
  localparam int Pending = 1 << PendW;
  localparam int DescCountW = 2;

  localparam logic [OccW-1:0] FullRoom = OccW'(SPY_BUF_BEATS - LineBeats);
  localparam logic [OccW-1:0] ScoreRoom = OccW'(SPY_BUF_BEATS - 1);
  localparam logic [BufAddrW-1:0] FullSlot = BufAddrW'(LineBeats);
  localparam logic [BufAddrW-1:0] WordOffset = BufAddrW'(BEATS);

  // ===========================================================================
  // Admission
  // ===========================================================================
  logic                     open_q;
  logic                     renumber_q;
  logic [FRAME_LINES_W-1:0] left_q;
  logic                     full_q;
  logic                     parked_q;
  logic                     restart_q;
  logic [FRAME_COUNT_W-1:0] ring_q;
  logic [         OccW-1:0] occupancy_q;

  logic                     admit_cycle;
  logic                     regs_ok;
  logic                     boundary;
  logic                     frame_start;
  logic                     frame_stop;
  logic                     line_full;
  logic                     fits;
  logic                     open_now;
  logic                     skip;
  logic                     admit;
  logic                     truncate;
  logic                     last_line;
  logic [     BufAddrW-1:0] slot_beats;

  // Decisions use the register values of the admission cycle itself
  assign admit_cycle = feat.valid && (feat.beat == '0);
  assign regs_ok = enable && (lines != '0) && (frames != '0)
      && (frames <= FRAME_COUNT_W'(MAX_FRAMES));
  // Lines left in the frame are zero after reset and after a stop, so the
  // count alone marks a frame boundary
  assign boundary = (left_q == '0);
  assign frame_start = admit_cycle && boundary && regs_ok;
  assign frame_stop = admit_cycle && boundary && !regs_ok;

  assign line_full = frame_start ? !(score_mode || meta.meta.playback) : full_q;
  assign fits = occupancy_q <= (line_full ? FullRoom : ScoreRoom);
  assign open_now = frame_start && fits;
  assign skip = frame_start && !fits;
  assign admit = open_now || (admit_cycle && !boundary && open_q && fits);
  assign truncate = admit_cycle && !boundary && open_q && !fits;
  assign last_line = frame_start ? (lines == FRAME_LINES_W'(1)) : (left_q == FRAME_LINES_W'(1));
  assign slot_beats = line_full ? FullSlot : BufAddrW'(1);

  // ---------------------------------------------------------------------------
  // Ring position
  // ---------------------------------------------------------------------------
  // The position after the last frame is kept unwrapped and wrapped against
  // the SPY_FRAMES of the next frame start, because a write between the two
  // starts can grow or shrink the ring.
  logic [FRAME_STORE_W-1:0] ring_pos;
  logic [FRAME_COUNT_W-1:0] ring_step;
  logic [FRAME_STORE_W-1:0] store;

  assign ring_pos  = (renumber_q || ring_q >= frames) ? '0 : ring_q[FRAME_STORE_W-1:0];
  assign ring_step = {1'b0, ring_pos} + 1'b1;
  assign store     = park_mode ? park : ring_pos;

  // ---------------------------------------------------------------------------
  // Frame sequence
  // ---------------------------------------------------------------------------
  logic [BeatAddrW-1:0] stat_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      renumber_q <= 1'b1;
      left_q     <= '0;
      full_q     <= 1'b0;
      parked_q   <= 1'b0;
      restart_q  <= 1'b0;
      ring_q     <= '0;
    end else if (frame_stop) begin
      open_q     <= 1'b0;
      renumber_q <= 1'b1;
    end else if (frame_start) begin
      left_q <= lines - 1'b1;
      open_q <= open_now && !last_line;
      if (open_now) begin
        renumber_q <= 1'b0;
        full_q     <= line_full;
        parked_q   <= park_mode;
        restart_q  <= renumber_q;
        ring_q     <= ring_step;
      end
    end else if (admit_cycle) begin
      left_q <= left_q - 1'b1;
      if (truncate || last_line) open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [BufAddrW-1:0] reserve_ptr_q;

  // Reservations count from the cycle after admission, and a beat accepted
  // at the pins in cycle t is freed by the pulse of cycle t+1, so the
  // admission compare sees beats accepted up to two cycles before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_q   <= '0;
      reserve_ptr_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + (admit ? OccW'(slot_beats) : '0) - OccW'(line_beat_done);
      if (admit) reserve_ptr_q <= reserve_ptr_q + slot_beats;
    end
  end

  // ===========================================================================
  // Line buffer
  // ===========================================================================
  logic [Pending-1:0] pend_admit_q;
  logic [Pending-1:0] pend_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pend_admit_q <= '0;
    else if (admit_cycle) pend_admit_q[feat.tag[PendW-1:0]] <= admit;
  end

  always_ff @(posedge clk) begin
    if (admit_cycle) pend_full_q[feat.tag[PendW-1:0]] <= line_full;
  end

  // Feature beats
  logic                feat_more_q;
  logic [BufAddrW-1:0] feat_ptr_q;
  logic                feat_first;
  logic                feat_we;
  logic [BufAddrW-1:0] feat_addr;

  assign feat_first = admit && line_full;
  assign feat_we    = feat_first || (feat_more_q && feat.valid);
  assign feat_addr  = feat_first ? reserve_ptr_q : feat_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feat_more_q <= 1'b0;
      feat_ptr_q  <= '0;
    end else begin
      if (feat.valid && feat.last) feat_more_q <= 1'b0;
      else if (feat_first) feat_more_q <= 1'b1;
      if (feat_we) feat_ptr_q <= feat_addr + 1'b1;
    end
  end

  // Word beats, in the order the lines were admitted
  logic [BufAddrW-1:0] word_ptr_q;
  logic [   PendW-1:0] fill_index;
  logic                fill_full;
  logic                fill;
  logic [BufAddrW-1:0] fill_addr;

  assign fill_index = word.tag[PendW-1:0];
  assign fill_full  = pend_full_q[fill_index];
  assign fill       = word.valid && pend_admit_q[fill_index];
  assign fill_addr  = word_ptr_q + (fill_full ? WordOffset : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) word_ptr_q <= '0;
    else if (fill) word_ptr_q <= word_ptr_q + (fill_full ? FullSlot : BufAddrW'(1));
  end

  assign line_done = fill;

  // Words are released in phase 0 and feature beats pass in later phases, so
  // the two writers never meet.
  assign buf_we    = fill || feat_we;
  assign buf_waddr = fill ? fill_addr : feat_addr;

  assign buf_wdata = fill ? word.word : feat.data;

  // ===========================================================================
  // Line addresses
  // ===========================================================================
  // Store s starts at BASE + s x LINES x STRIDE. After the frame opens, one
  // adder forms the status address, then s x STRIDE by Horner's rule, store
  // bits first, and then adds that product shifted by each set bit of LINES.
  // The last phase ends at the highest set bit of LINES, so the whole run
  // ends within the frame's first SPY_LINES crossings, and the lines admitted
  // meanwhile wait for it.
  localparam int StoreShiftW = FRAME_STORE_W + 1;

  logic [    BeatAddrW-1:0] line_addr_q;
  logic [    BeatAddrW-1:0] stride_q;
  logic [    BeatAddrW-1:0] product_q;
  logic [FRAME_LINES_W-1:0] lines_shift_q;
  logic [  StoreShiftW-1:0] store_shift_q;
  logic                     stat_step_q;

  logic                     store_step;
  logic                     lines_step;
  logic                     engine_idle;
  logic [    BeatAddrW-1:0] sum_a;
  logic [    BeatAddrW-1:0] sum_b;
  logic [    BeatAddrW-1:0] sum;

  // The store is shifted out MSB first behind a marker bit, so the Horner
  // phase ends when only the marker is left.
  assign store_step  = !stat_step_q && (store_shift_q[StoreShiftW-2:0] != '0);
  assign lines_step  = !stat_step_q && !store_step && (lines_shift_q != '0);
  assign engine_idle = !stat_step_q && !store_step && !lines_step;

  always_comb begin
    if (stat_step_q) begin
      sum_a = stat_addr_q;
      sum_b = BeatAddrW'(store_shift_q[StoreShiftW-1:1]);
    end else if (store_step) begin
      sum_a = product_q << 1;
      sum_b = store_shift_q[StoreShiftW-1] ? stride_q : '0;
    end else if (lines_step) begin
      sum_a = line_addr_q;
      sum_b = product_q;
    end else begin
      sum_a = line_addr_q;
      sum_b = stride_q;
    end
  end

  assign sum = sum_a + sum_b;

  // Lines waiting for their descriptor
  logic [DescCountW-1:0] desc_count_q;
  logic [  BufAddrW-1:0] desc_ptr_q;
  logic                  desc_first_q;
  logic                  newest_done_q;
  logic                  newest_last_q;
  logic                  newest_trunc_q;
  logic                  desc_only;

  // The newest line is held back until the next admission cycle tells
  // whether it ends the frame by truncation.
  assign desc_only = (desc_count_q == DescCountW'(1));
  assign desc_we   = engine_idle && (desc_count_q != '0) && (!desc_only || newest_done_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_shift_q <= '0;
      store_shift_q <= '0;
      stat_step_q   <= 1'b0;
    end else begin
      stat_step_q <= open_now;

      if (open_now) begin
        lines_shift_q <= lines;
        store_shift_q <= {store, 1'b1};
      end else if (store_step) begin
        store_shift_q <= store_shift_q << 1;
      end else if (lines_step) begin
        lines_shift_q <= lines_shift_q >> 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_now) begin
      line_addr_q <= base;
      stride_q    <= stride;
      product_q   <= '0;
      stat_addr_q <= stat_base;
    end else begin
      if (stat_step_q) stat_addr_q <= sum;

      if (store_step) begin
        product_q <= sum;
      end else if (lines_step) begin
        if (lines_shift_q[0]) line_addr_q <= sum;
        product_q <= product_q << 1;
      end else if (desc_we) begin
        line_addr_q <= sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_count_q   <= '0;
      desc_ptr_q     <= '0;
      desc_first_q   <= 1'b0;
      newest_done_q  <= 1'b0;
      newest_last_q  <= 1'b0;
      newest_trunc_q <= 1'b0;
    end else begin
      desc_count_q <= desc_count_q + DescCountW'(admit) - DescCountW'(desc_we);
      if (desc_we) desc_ptr_q <= desc_ptr_q + (full_q ? FullSlot : BufAddrW'(1));

      if (open_now) desc_first_q <= 1'b1;
      else if (desc_we) desc_first_q <= 1'b0;

      if (admit) begin
        newest_done_q  <= last_line;
        newest_last_q  <= last_line;
        newest_trunc_q <= 1'b0;
      end else if (truncate) begin
        newest_done_q  <= 1'b1;
        newest_last_q  <= 1'b1;
        newest_trunc_q <= 1'b1;
      end
    end
  end

  assign desc_slot      = desc_ptr_q;
  assign desc_line_addr = line_addr_q;
  assign desc_stat_addr = stat_addr_q;
  assign desc_full      = full_q;
  assign desc_parked    = parked_q;
  assign desc_first     = desc_first_q;
  assign desc_restart   = restart_q;
  assign desc_last      = desc_only && newest_last_q;
  assign desc_trunc     = desc_only && newest_trunc_q;

  // ===========================================================================
  // Status
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pulse <= 1'b0;
      skip_pulse  <= 1'b0;
      err_pulse   <= 1'b0;
    end else begin
      start_pulse <= open_now;
      skip_pulse  <= skip;
      err_pulse   <= skip || truncate;
    end
  end

  assign busy = open_q || (occupancy_q != '0);

endmodule : etn_spy_capture
