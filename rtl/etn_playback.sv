// =============================================================================
// etn_playback.sv : frame store reader and line feed to the event input
// =============================================================================

module etn_playback
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic               clk,
    input logic               rst_n,
          etn_time_if.dst     timebase,
          etn_csr_if.playback csr,
          etn_axi_rd_if.mgr   axi,
          etn_play_if.src     play
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BEATS = beats_of(FEATURES);
  localparam int BeatW = $clog2(BEATS);
  localparam int SlotW = $clog2(PLAY_BUF_LINES);
  localparam int CountW = $clog2(PLAY_BUF_LINES + 1);
  localparam int OutstW = $clog2(AXI_MAX_OUTST + 1);
  localparam int AddrW = AXI_ADDR_W - 4;
  localparam int PageW = $clog2(AXI_PAGE_B / AXI_BEAT_B);
  localparam int BurstW = $clog2(AXI_MAX_BEATS + 1);
  localparam int LenW = $clog2(AXI_MAX_BEATS);
  localparam int GroupLines = AXI_MAX_BEATS / BEATS;
  localparam int GroupW = $clog2(GroupLines + 1);
  localparam int LinesW = FRAME_LINES_W;
  localparam int StoreW = FRAME_STORE_W;
  localparam int StepW = $clog2(LinesW);
  localparam int RamWords = PLAY_BUF_LINES << BeatW;
  localparam int DebtW = 2;

  // Two banks when the buffer is deeper than the deepest regfile macro, so
  // no bank needs a read select behind it. The event input picks the bank.
  localparam int MacroWords = 128;
  localparam int Banks = (RamWords > MacroWords) ? 2 : 1;
  localparam int BankAddrW = $clog2(RamWords / Banks);

  localparam logic [BeatW-1:0] LastBeat = BeatW'(BEATS - 1);
  localparam logic [CountW-1:0] SwitchLines = CountW'(PLAY_SWITCH_LINES);
  localparam logic [StepW-1:0] StoreSteps = StepW'(StoreW - 1);

  typedef enum logic [1:0] {
    PS_IDLE   = 2'd0,
    PS_ACTIVE = 2'd1,
    PS_DRAIN  = 2'd2
  } play_state_e;

  typedef enum logic [2:0] {
    WS_IDLE     = 3'd0,
    WS_SPAN     = 3'd1,
    WS_SPAN_END = 3'd2,
    WS_STORE    = 3'd3,
    WS_BASE     = 3'd4,
    WS_WALK     = 3'd5
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  play_state_e                      state_q;
  logic                             live;
  logic                             params_ok;
  logic                             enable;
  logic                             read_end;
  logic                             reads_done;
  logic        [        OutstW-1:0] in_flight_q;

  // settings held from the enable
  logic        [         AddrW-1:0] base_q;
  logic        [         AddrW-1:0] stride_q;
  logic        [        LinesW-1:0] lines_last_q;
  logic                             settings_clk;
  logic        [        StoreW-1:0] frames_last_q;
  logic                             contig_q;

  // read position and its adder
  walk_state_e                      walk_q;
  logic        [         StepW-1:0] step_q;
  logic                             first_q;
  logic        [        StoreW-1:0] store_q;
  logic        [        StoreW-1:0] ring_q;
  logic        [        StoreW-1:0] ring_next;
  logic        [        StoreW-1:0] store_pick;
  logic        [         AddrW-1:0] span_q;
  logic        [         AddrW-1:0] iaddr_q;
  logic        [        LinesW-1:0] ileft_q;
  logic                             left_load;
  logic                             left_clk;
  logic                             a_shift;
  logic                             a_pass;
  logic                             b_stride;
  logic                             b_span;
  logic                             b_base;
  logic                             b_beats;
  logic        [         AddrW-1:0] add_a;
  logic        [         AddrW-1:0] add_b;
  logic        [         AddrW-1:0] add_sum;
  logic                             walk_step;
  logic                             span_load;
  logic                             position_clk;
  logic                             span_clk;

  // group of the next read
  logic        [        GroupW-1:0] group_lines;
  logic        [        GroupW-1:0] lines_wanted;
  logic        [        GroupW-1:0] lines_fit;
  logic                             group_split;
  logic                             page_end;
  logic                             grp_split_q;
  logic        [          LenW-1:0] grp_len_q;
  logic        [        GroupW-1:0] grp_lines_q;
  logic        [        BurstW-1:0] grp_beats;
  logic                             grp_last_q;
  logic                             moved_q;
  logic                             ready;
  logic                             issue;
  logic                             skip;
  logic                             advance;
  logic                             issue_tail;
  logic                             room;
  logic                             space;

  // read requests
  logic                             ar_valid_q;
  logic                             ar_held_q;
  logic                             ar_show;
  logic        [        GroupW-1:0] ar_lines_q;
  logic                             ar_front;
  logic                             ar_trim;
  logic        [         AddrW-1:0] ar_addr_q;
  logic        [          LenW-1:0] ar_len_q;
  logic                             request_load;
  logic                             request_clk;
  logic                             tail_q;
  logic        [        BurstW-1:0] page_room;

  // line buffer accounting
  logic        [        CountW-1:0] reserved_q;
  logic        [        CountW-1:0] buffered_q;
  logic        [        CountW-1:0] owed_q;
  logic                             take_q;
  logic                             take_free;
  logic                             take_flight;
  logic                             take_debt;
  logic                             take_withdraw;
  logic                             debt;
  logic        [         DebtW-1:0] debt_q;
  logic                             line_free;
  logic                             line_keep;

  // arriving beats
  logic                             beat_in;
  logic                             beat_err;
  logic                             line_in;
  logic                             line_start;
  logic        [         SlotW-1:0] aslot_q;
  logic        [         BeatW-1:0] abeat_q;
  logic        [PLAY_BUF_LINES-1:0] line_err_q;

  // lines handed to the event input
  logic        [         SlotW-1:0] tslot_q;
  logic                             rd_active_q;
  logic        [         BeatW-1:0] rd_beat_q;
  logic        [               1:0] bank_q;
  logic        [         BeatW-1:0] beat_q;
  logic                             switched_q;
  logic                             src_q;
  logic                             first_frame_q;
  logic        [        LinesW-1:0] taken_q;
  logic                             taken_step;
  logic                             taken_clk;
  logic                             take_first;
  logic                             take_last;
  logic                             take_done_q;
  logic                             miss;
  logic                             frame_load;
  logic                             frame_clk;

  // ===========================================================================
  // Enable, disable and drain
  // ===========================================================================
  assign live = (state_q == PS_ACTIVE) && csr.play_en;
  assign params_ok = (csr.play_lines != '0) && (csr.play_frames != '0) &&
      (csr.play_frames <= FRAME_COUNT_W'(MAX_FRAMES));

  // A read counts as returned in the cycle its last beat leaves the port
  assign read_end = axi.rvalid && axi.rlast;
  assign reads_done = !ar_show && (in_flight_q == OutstW'(read_end));
  assign enable = (state_q != PS_ACTIVE) && csr.play_en && params_ok && reads_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= PS_IDLE;
      in_flight_q <= '0;
    end else begin
      if (enable) state_q <= PS_ACTIVE;
      else if (state_q == PS_ACTIVE && !csr.play_en) state_q <= PS_DRAIN;
      else if (state_q == PS_DRAIN && reads_done) state_q <= PS_IDLE;

      in_flight_q <= in_flight_q + OutstW'(axi.arvalid && axi.arready) - OutstW'(read_end);
    end
  end

  // Held settings
  etn_clock_gate u_settings_gate (
      .clk (clk),
      .en  (enable),
      .gclk(settings_clk)
  );

  always_ff @(posedge settings_clk) begin
    base_q        <= csr.play_base[AXI_ADDR_W-1:4];
    stride_q      <= csr.play_stride[AXI_ADDR_W-1:4];
    lines_last_q  <= csr.play_lines - 1'b1;
    frames_last_q <= StoreW'(csr.play_frames - 1'b1);
    contig_q      <= (csr.play_stride[AXI_ADDR_W-1:4] == AddrW'(BEATS));
  end

  // ===========================================================================
  // Read position
  // ===========================================================================
  // One adder walks the lines and, between frames, forms the next frame start
  // BASE + store x LINES x STRIDE by shift and add, one multiplier bit a cycle.
  // The store span LINES x STRIDE is formed the same way after the enable.
  // Park mode and the park store are sampled when a frame start is formed.
  assign ring_next = (ring_q == frames_last_q) ? '0 : ring_q + 1'b1;
  assign store_pick = csr.play_park_mode ? csr.play_park : ring_next;

  assign a_shift = (walk_q == WS_SPAN || walk_q == WS_STORE) && !first_q;
  assign a_pass = (walk_q == WS_SPAN_END) || (walk_q == WS_BASE) || (walk_q == WS_WALK);
  assign b_stride = (walk_q == WS_SPAN && lines_last_q[step_q]) || (walk_q == WS_SPAN_END) ||
      (walk_q == WS_WALK && !contig_q);
  assign b_span = (walk_q == WS_STORE) && store_q[StoreW-1];
  assign b_base = (walk_q == WS_BASE);
  assign b_beats = (walk_q == WS_WALK) && contig_q;

  assign add_a = ({AddrW{a_shift}} & {iaddr_q[AddrW-2:0], 1'b0}) | ({AddrW{a_pass}} & iaddr_q);
  assign add_b = ({AddrW{b_stride}} & stride_q) | ({AddrW{b_span}} & span_q) |
      ({AddrW{b_base}} & base_q) | ({AddrW{b_beats}} & AddrW'(grp_beats));

  assign add_sum = add_a + add_b;

  assign walk_step = (walk_q != WS_IDLE && walk_q != WS_WALK) || advance;
  assign span_load = (walk_q == WS_SPAN_END);

  always_ff @(posedge clk) begin
    if (!rst_n || (state_q == PS_ACTIVE && !csr.play_en)) begin
      walk_q <= WS_IDLE;
    end else if (enable) begin
      walk_q <= WS_SPAN;
    end else begin
      unique case (walk_q)
        WS_SPAN:     if (step_q == '0) walk_q <= WS_SPAN_END;
        WS_SPAN_END: walk_q <= WS_STORE;
        WS_STORE:    if (step_q == '0) walk_q <= WS_BASE;
        WS_BASE:     walk_q <= WS_WALK;
        WS_WALK:     if (advance && grp_last_q) walk_q <= WS_STORE;
        default:     ;
      endcase
    end
  end

  // Position and span registers
  etn_clock_gate u_position_gate (
      .clk (clk),
      .en  (walk_step),
      .gclk(position_clk)
  );

  etn_clock_gate u_span_gate (
      .clk (clk),
      .en  (span_load),
      .gclk(span_clk)
  );

  always_ff @(posedge position_clk) iaddr_q <= add_sum;

  always_ff @(posedge span_clk) span_q <= add_sum;

  // Lines of the frame left after the current group
  assign left_load = !enable &&
      ((walk_q == WS_BASE) || (walk_q == WS_WALK && advance && !grp_last_q));

  etn_clock_gate u_left_gate (
      .clk (clk),
      .en  (left_load),
      .gclk(left_clk)
  );

  always_ff @(posedge left_clk) begin
    if (walk_q == WS_BASE) ileft_q <= lines_last_q;
    else ileft_q <= ileft_q - LinesW'(grp_lines_q);
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      step_q  <= '1;
      first_q <= 1'b1;
      ring_q  <= '0;
    end else begin
      unique case (walk_q)
        WS_SPAN: begin
          step_q  <= step_q - 1'b1;
          first_q <= 1'b0;
        end
        WS_SPAN_END: begin
          store_q <= csr.play_park_mode ? csr.play_park : '0;
          step_q  <= StoreSteps;
          first_q <= 1'b1;
        end
        WS_STORE: begin
          store_q <= store_q << 1;
          step_q  <= step_q - 1'b1;
          first_q <= 1'b0;
        end
        WS_WALK:
        if (advance && grp_last_q) begin
          ring_q  <= ring_next;
          store_q <= store_pick;
          step_q  <= StoreSteps;
          first_q <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Read requests
  // ===========================================================================
  // Contiguous lines of a frame share a read of up to GroupLines whole lines.
  // Near a 4 KB boundary a read holds the whole lines that fit before it, and
  // a line that crosses it is read alone in two bursts split there.
  assign page_end  = (iaddr_q[PageW-1:4] == '1);
  assign page_room = BurstW'(AXI_MAX_BEATS) - BurstW'(iaddr_q[3:0]);

  always_comb begin
    if (!contig_q || debt_q != '0) lines_wanted = GroupW'(1);
    else if (ileft_q >= LinesW'(GroupLines - 1)) lines_wanted = GroupW'(GroupLines);
    else lines_wanted = GroupW'(ileft_q) + 1'b1;

    lines_fit = '0;
    for (int n = 1; n <= GroupLines; n++) begin
      if (BurstW'(n * BEATS) <= page_room) lines_fit = GroupW'(n);
    end

    group_lines = (page_end && lines_fit < lines_wanted) ? lines_fit : lines_wanted;
    group_split = (group_lines == '0);
    if (group_split) group_lines = GroupW'(1);
  end

  // Group values are registered, so the position is left alone for one cycle
  // after every move.
  always_ff @(posedge clk) begin
    grp_lines_q <= group_lines;
    grp_split_q <= group_split;
    grp_len_q   <= group_split ? ~iaddr_q[LenW-1:0] : LenW'(BurstW'(group_lines) * BurstW'(BEATS) - 1'b1);
    grp_last_q <= (ileft_q < LinesW'(group_lines));
  end

  assign grp_beats = BurstW'(grp_lines_q) * BurstW'(BEATS);

  always_ff @(posedge clk) begin
    if (!rst_n) moved_q <= 1'b0;
    else moved_q <= enable || walk_step;
  end

  // A read ending this cycle frees its place for the next request
  assign room = (in_flight_q != OutstW'(AXI_MAX_OUTST)) || read_end;
  assign space = ({1'b0, reserved_q} + (CountW + 1)'(grp_lines_q)) <= (CountW + 1)'(PLAY_BUF_LINES);

  // A line already taken is skipped instead of read, one line a step. Groups
  // shrink to single lines while any taken line is ahead of the reader.
  assign ready = live && (walk_q == WS_WALK) && !moved_q;
  assign issue = ready && !debt && !ar_valid_q && !tail_q && room && space;
  assign skip = ready && debt && (grp_lines_q == GroupW'(1));
  assign advance = issue || skip;
  assign issue_tail = live && tail_q && !ar_valid_q && room;

  // Once PLAY_EN is clear, a request that the port has not put on the pins is
  // withdrawn. One already on the pins stays until it is accepted, as AXI4
  // requires. A take of the first line of a request that is not on the pins
  // withdraws it the same way in the settle cycle, or, when it holds more
  // lines, cuts that line off and shows the rest from the next cycle.
  assign ar_show = ar_valid_q && (csr.play_en || ar_held_q) && !take_withdraw;
  assign ar_trim = take_withdraw && (ar_lines_q != GroupW'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_held_q  <= 1'b0;
      tail_q     <= 1'b0;
    end else begin
      ar_held_q <= axi.arshown && !axi.arready;
      if (enable) begin
        tail_q <= 1'b0;
      end else if (issue) begin
        ar_valid_q <= 1'b1;
        tail_q     <= grp_split_q;
      end else if (issue_tail) begin
        ar_valid_q <= 1'b1;
        tail_q     <= 1'b0;
      end else if (axi.arready || (!ar_show && !ar_trim)) begin
        ar_valid_q <= 1'b0;
        if (take_withdraw) tail_q <= 1'b0;
      end
    end
  end

  // Lines of the waiting request, none for the tail of a split line
  always_ff @(posedge clk) begin
    if (!rst_n) ar_lines_q <= '0;
    else if (issue) ar_lines_q <= grp_lines_q;
    else if (ar_trim) ar_lines_q <= ar_lines_q - 1'b1;
    else if (axi.arready || !ar_show) ar_lines_q <= '0;
  end

  // The tail of a split line starts at the next page and holds the beats of
  // the line beyond its offset in the last 16-beat block. A request of
  // several lines never reaches a 4 KB boundary, so a trim leaves the page
  // bits alone.
  assign request_load = issue || issue_tail || ar_trim;

  etn_clock_gate u_request_gate (
      .clk (clk),
      .en  (request_load),
      .gclk(request_clk)
  );

  always_ff @(posedge request_clk) begin
    if (issue) begin
      ar_addr_q <= iaddr_q;
      ar_len_q  <= grp_len_q;
    end else if (ar_trim) begin
      ar_addr_q <= {ar_addr_q[AddrW-1:PageW], ar_addr_q[PageW-1:0] + PageW'(BEATS)};
      ar_len_q  <= ar_len_q - LenW'(BEATS);
    end else begin
      ar_addr_q <= {ar_addr_q[AddrW-1:PageW] + 1'b1, PageW'(0)};
      ar_len_q  <= ar_addr_q[LenW-1:0] + LenW'(BEATS - 1);
    end
  end

  assign axi.enabled = live;
  assign axi.arvalid = ar_show;
  assign axi.araddr = {ar_addr_q, 4'd0};
  assign axi.arlen = AXI_LEN_W'(ar_len_q);

  // ===========================================================================
  // Line buffer accounting
  // ===========================================================================
  // A take is settled the cycle after its cycle 0. Its line is freed when
  // buffered by then and owed when still in flight, and its beats are dropped
  // when they arrive. A line that is the first of the waiting request, which
  // was not on the pins in cycle 0, is withdrawn and freed at once. A line
  // taken before its read was issued is counted as debt and skipped by the
  // reader. Neither of the last two takes a buffer slot.
  //
  // While debt is left, the reader skips a line within eight cycles, a frame
  // change included, and takes come ten cycles apart. Two bits of debt are
  // therefore enough, and the checker asserts that they never fill.
  assign beat_in = axi.rvalid && (state_q == PS_ACTIVE);
  assign beat_err = axi.rresp[1];
  assign line_in = beat_in && (abeat_q == LastBeat);

  assign take_free = take_q && (buffered_q != '0);
  assign ar_front = (reserved_q == owed_q + CountW'(ar_lines_q)) && (ar_lines_q != '0);
  assign take_withdraw = take_q && (buffered_q == '0) && ar_front && !ar_held_q;
  assign take_flight = take_q && (buffered_q == '0) && (reserved_q != owed_q) && !take_withdraw;
  assign take_debt = take_q && (buffered_q == '0) && (reserved_q == owed_q);
  assign line_free = line_in && ((owed_q != '0) || take_flight);
  assign line_keep = line_in && !line_free;

  assign debt = (debt_q != '0) || take_debt;

  always_ff @(posedge clk) begin
    if (!rst_n) take_q <= 1'b0;
    else take_q <= play.take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enable) begin
      reserved_q <= '0;
      buffered_q <= '0;
      owed_q     <= '0;
      debt_q     <= '0;
      aslot_q    <= '0;
      abeat_q    <= '0;
      tslot_q    <= '0;
    end else begin
      reserved_q <= reserved_q + (issue ? CountW'(grp_lines_q) : '0) -
          CountW'(take_free || take_withdraw) - CountW'(line_free);
      buffered_q <= buffered_q - CountW'(take_free) + CountW'(line_keep);
      owed_q <= owed_q + CountW'(take_flight) - CountW'(line_free);
      debt_q <= debt_q + DebtW'(take_debt) - DebtW'(skip);

      if (beat_in) abeat_q <= (abeat_q == LastBeat) ? '0 : abeat_q + 1'b1;
      if (line_in) aslot_q <= aslot_q + 1'b1;
      if ((take_q && !rd_active_q && !take_debt && !take_withdraw) ||
          (rd_active_q && rd_beat_q == LastBeat)) begin
        tslot_q <= tslot_q + 1'b1;
      end
    end
  end

  // Error lines, one flag per slot, cleared by the first beat of its line
  assign line_start = beat_in && (abeat_q == '0);

  for (genvar s = 0; s < PLAY_BUF_LINES; s++) begin : g_err
    always_ff @(posedge clk) begin
      if (beat_in && aslot_q == SlotW'(s)) begin
        line_err_q[s] <= beat_err || (line_err_q[s] && !line_start);
      end
    end
  end

  // ===========================================================================
  // Line buffer
  // ===========================================================================
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                 we;
    logic                 re;
    logic [BankAddrW-1:0] waddr;
    logic [BankAddrW-1:0] raddr;

    assign we    = beat_in && (Banks == 1 || aslot_q[SlotW-1] == 1'(b));
    assign re    = rd_active_q && (Banks == 1 || tslot_q[SlotW-1] == 1'(b));
    assign waddr = BankAddrW'({aslot_q, abeat_q});
    assign raddr = BankAddrW'({tslot_q, rd_beat_q});

    etn_ram_1r1w #(
        .WORDS(RamWords / Banks),
        .WIDTH(WORD_W)
    ) u_lines (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(axi.rdata),
        .re   (re),
        .raddr(raddr),
        .rdata(play.data[b])
    );
  end

  if (Banks == 1) begin : g_one_bank
    assign play.data[1] = '0;
  end

  // ===========================================================================
  // Crossing feed
  // ===========================================================================
  assign play.source  = live && (switched_q || buffered_q >= SwitchLines);
  assign play.line_ok = (buffered_q != '0) && !line_err_q[tslot_q];

  // Beat k of a taken line is read at cycle k + 1 and passed on at cycle k + 2.
  // The take slot moves on after the last beat, or at once for a line missed
  // in flight. A skipped or withdrawn line has no slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      bank_q      <= '0;
    end else begin
      if (play.take && play.line_ok) rd_active_q <= 1'b1;
      else if (rd_beat_q == LastBeat) rd_active_q <= 1'b0;
      bank_q[0] <= rd_active_q && (Banks == 1 || !tslot_q[SlotW-1]);
      bank_q[1] <= rd_active_q && (Banks == 2 && tslot_q[SlotW-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (play.take) begin
      rd_beat_q <= '0;
    end else if (rd_active_q) begin
      rd_beat_q <= rd_beat_q + 1'b1;
    end
    beat_q <= rd_beat_q;
  end

  assign play.bank = bank_q;
  assign play.beat = BEAT_W'(beat_q);

  // ===========================================================================
  // Source, frames and events
  // ===========================================================================
  assign miss = play.take && !play.line_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switched_q <= 1'b0;
      src_q      <= 1'b0;
    end else begin
      if (enable) switched_q <= 1'b0;
      else if (play.take) switched_q <= 1'b1;
      if (play.start) src_q <= play.source;
    end
  end

  // Lines taken in the current frame
  assign take_first = (taken_q == '0);
  assign take_last  = (taken_q == lines_last_q);

  assign taken_step = enable || take_q;

  etn_clock_gate u_taken_gate (
      .clk (clk),
      .en  (taken_step),
      .gclk(taken_clk)
  );

  always_ff @(posedge taken_clk) begin
    if (enable || take_done_q) taken_q <= '0;
    else taken_q <= taken_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enable) first_frame_q <= 1'b1;
    else if (csr.play_done) first_frame_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.play_start <= 1'b0;
      csr.play_done  <= 1'b0;
      csr.play_miss  <= 1'b0;
      csr.play_err   <= 1'b0;
    end else begin
      csr.play_start <= play.take && take_first;
      csr.play_done  <= play.take && take_last;
      csr.play_miss  <= miss;
      csr.play_err   <= miss || (axi.rvalid && beat_err);
    end
  end

  always_ff @(posedge clk) take_done_q <= take_last;

  // PLAY_FRAME counts finished frames from 0 after each enable
  assign frame_load = !rst_n || csr.play_done;

  etn_clock_gate u_frame_gate (
      .clk (clk),
      .en  (frame_load),
      .gclk(frame_clk)
  );

  always_ff @(posedge frame_clk) begin
    if (!rst_n || first_frame_q) csr.play_frame <= '0;
    else csr.play_frame <= csr.play_frame + 1'b1;
  end

  assign csr.play_src  = play.start ? play.source : src_q;
  assign csr.play_busy = enable || live || !reads_done;

endmodule : etn_playback
