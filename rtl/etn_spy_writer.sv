// =============================================================================
// etn_spy_writer.sv : spy write bursts, responses and frame status
// =============================================================================

module etn_spy_writer
  import etn_pkg::*;
#(
    parameter  int FEATURES  = DEF_FEATURES,
    localparam int BufAddrW  = $clog2(SPY_BUF_BEATS),
    localparam int BeatAddrW = AXI_ADDR_W - $clog2(AXI_BEAT_B)
) (
    input logic clk,
    input logic rst_n,

    // a line got its word beat
    input logic line_done,

    // line descriptors
    input logic                 desc_we,
    input logic [ BufAddrW-1:0] desc_slot,
    input logic [BeatAddrW-1:0] desc_line_addr,
    input logic [BeatAddrW-1:0] desc_stat_addr,
    input logic                 desc_full,
    input logic                 desc_parked,
    input logic                 desc_first,
    input logic                 desc_restart,
    input logic                 desc_last,
    input logic                 desc_trunc,

    // line buffer read port
    output logic                buf_re,
    output logic [BufAddrW-1:0] buf_raddr,
    input  logic [  WORD_W-1:0] buf_rdata,

    etn_axi_wr_if.mgr axi,

    // status
    output logic [31:0] frame_number,
    output logic        busy,
    output logic        done_pulse,
    output logic        err_pulse
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int LineBeats = BEATS + 1;
  localparam int BurstBeatsW = $clog2(LineBeats + 1);
  localparam int PageBeats = AXI_PAGE_B / AXI_BEAT_B;
  localparam int PageBeatW = $clog2(PageBeats);
  localparam int ReadyW = $clog2(SPY_BUF_BEATS + 1);
  localparam int OutstW = $clog2(SPY_MAX_BURSTS + 1);
  // Every frame spends at least a line burst and its status write of the
  // bursts in flight, so half as many frame records cover the response budget.
  localparam int Slots = SPY_MAX_BURSTS / 2;
  localparam int SlotW = $clog2(Slots);
  localparam int AnswerW = $clog2(SPY_MAX_BURSTS);
  localparam int PlanDepth = 2;
  localparam int PlanCountW = $clog2(PlanDepth + 1);
  localparam int FrameNoW = STAT_BX - STAT_FRAME;
  localparam int OrbitW = STAT_LINES - STAT_ORBIT - 4;

  localparam logic [BurstBeatsW-1:0] FullBeats = BurstBeatsW'(LineBeats);

  typedef struct packed {
    logic [BeatAddrW-1:0] line_addr;
    logic [BeatAddrW-1:0] stat_addr;
    logic                 full;
    logic                 parked;
    logic                 first;
    logic                 restart;
    logic                 last;
    logic                 trunc;
  } desc_t;

  // Frame fields known when its first burst is issued
  typedef struct packed {
    logic [BeatAddrW-1:0] stat_addr;
    logic                 parked;
    logic                 scores;
    logic                 restart;
  } frame_head_t;

  // Frame fields known when its last word beat leaves
  typedef struct packed {
    logic                     trunc;
    logic [FRAME_LINES_W-1:0] lines;
    logic [OrbitW-1:0]        orbit;
    logic [BX_W-1:0]          bx;
  } frame_tail_t;

  // Burst order shared by AW and W
  typedef struct packed {
    logic                   status;
    logic [BurstBeatsW-1:0] beats;
    logic                   line_end;
    logic                   frame_end;
    logic                   trunc;
    logic                   restart;
    logic                   parked;
    logic                   scores;
  } plan_t;

  // Write responses expected, in issue order
  typedef struct packed {
    logic                status;
    logic                frame_end;
    logic [FrameNoW-1:0] number;
  } answer_t;

  typedef enum logic [1:0] {
    PL_IDLE   = 2'd0,
    PL_LINE   = 2'd1,
    PL_SPLIT  = 2'd2,
    PL_STATUS = 2'd3
  } plan_state_e;

  // ===========================================================================
  // Descriptors and frame records
  // ===========================================================================
  desc_t                desc_wdata;
  desc_t                desc;
  logic                 desc_re;
  logic  [BufAddrW-1:0] plan_ptr_q;

  assign desc_wdata = '{
          line_addr: desc_line_addr,
          stat_addr: desc_stat_addr,
          full: desc_full,
          parked: desc_parked,
          first: desc_first,
          restart: desc_restart,
          last: desc_last,
          trunc: desc_trunc
      };

  etn_ram_1r1w #(
      .WORDS(SPY_BUF_BEATS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .clk  (clk),
      .we   (desc_we),
      .waddr(desc_slot),
      .wdata(desc_wdata),
      .re   (desc_re),
      .raddr(plan_ptr_q),
      .rdata(desc)
  );

  logic                    head_we;
  logic        [SlotW-1:0] head_waddr;
  frame_head_t             head_wdata;
  logic                    head_re;
  logic        [SlotW-1:0] head_raddr;
  frame_head_t             head;

  etn_ram_1r1w #(
      .WORDS(Slots),
      .WIDTH($bits(frame_head_t))
  ) u_head (
      .clk  (clk),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .re   (head_re),
      .raddr(head_raddr),
      .rdata(head)
  );

  logic                    tail_we;
  logic        [SlotW-1:0] tail_waddr;
  frame_tail_t             tail_wdata;
  logic                    tail_re;
  logic        [SlotW-1:0] tail_raddr;
  frame_tail_t             tail;

  etn_ram_1r1w #(
      .WORDS(Slots),
      .WIDTH($bits(frame_tail_t))
  ) u_tail (
      .clk  (clk),
      .we   (tail_we),
      .waddr(tail_waddr),
      .wdata(tail_wdata),
      .re   (tail_re),
      .raddr(tail_raddr),
      .rdata(tail)
  );

  // ===========================================================================
  // Burst planner
  // ===========================================================================
  plan_state_e              state_q;
  logic        [ReadyW-1:0] ready_q;
  logic        [OutstW-1:0] outstanding_q;
  logic        [   SlotW:0] alloc_ptr_q;
  logic        [   SlotW:0] status_ptr_q;
  logic        [   SlotW:0] answer_ptr_q;
  logic        [   SlotW:0] free_ptr_q;

  logic                     plan_push;
  plan_t                    plan_in;
  logic                     plan_full;
  logic                     status_due;
  logic                     slots_full;
  logic                     can_issue;
  logic                     issue;
  logic                     line_taken;
  logic                     answer_pop;

  // The port queues AW, so a burst is offered only when the queue can take it
  assign status_due = (answer_ptr_q != status_ptr_q);
  assign slots_full = (alloc_ptr_q[SlotW-1:0] == free_ptr_q[SlotW-1:0])
      && (alloc_ptr_q[SlotW] != free_ptr_q[SlotW]);
  assign can_issue = axi.awready && (outstanding_q != OutstW'(SPY_MAX_BURSTS)) && !plan_full;

  // RAM read data lasts one cycle, so the entry the planner works on is read
  // again in every cycle it waits.
  assign desc_re = (state_q != PL_STATUS);
  assign head_re = status_due;
  assign head_raddr = status_ptr_q[SlotW-1:0];

  // Line geometry from the descriptor on the RAM output
  logic [BurstBeatsW-1:0] line_beats;
  logic [    PageBeatW:0] page_room;
  logic                   split;
  logic [BurstBeatsW-1:0] first_beats;
  logic [  BeatAddrW-1:0] next_page;

  assign line_beats  = desc.full ? FullBeats : BurstBeatsW'(1);
  assign page_room   = (PageBeatW + 1)'(PageBeats) - {1'b0, desc.line_addr[PageBeatW-1:0]};
  assign split       = page_room < (PageBeatW + 1)'(line_beats);
  assign first_beats = split ? BurstBeatsW'(page_room) : line_beats;
  assign next_page   = {desc.line_addr[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};

  plan_state_e                   state_next;
  logic        [  BeatAddrW-1:0] issue_addr;
  logic        [BurstBeatsW-1:0] issue_beats;
  logic                          first_burst;

  always_comb begin
    state_next  = state_q;
    issue       = 1'b0;
    issue_addr  = desc.line_addr;
    issue_beats = first_beats;
    first_burst = 1'b0;
    line_taken  = 1'b0;
    plan_in     = '0;

    case (state_q)
      PL_IDLE: begin
        if (status_due) state_next = PL_STATUS;
        else if (ready_q != '0) state_next = PL_LINE;
      end

      // Statuses go first, and a line waits for a frame slot, so the line
      // returns to idle rather than hold the planner.
      PL_LINE: begin
        if (status_due || (desc.first && slots_full)) begin
          state_next = PL_IDLE;
        end else if (can_issue) begin
          issue             = 1'b1;
          first_burst       = desc.first;
          plan_in.beats     = first_beats;
          plan_in.line_end  = !split;
          plan_in.frame_end = !split && desc.last;
          plan_in.trunc     = desc.trunc;
          if (split) begin
            state_next = PL_SPLIT;
          end else begin
            line_taken = 1'b1;
            state_next = PL_IDLE;
          end
        end
      end

      PL_SPLIT: begin
        issue_addr  = next_page;
        issue_beats = line_beats - first_beats;
        if (can_issue) begin
          issue             = 1'b1;
          plan_in.beats     = line_beats - first_beats;
          plan_in.line_end  = 1'b1;
          plan_in.frame_end = desc.last;
          plan_in.trunc     = desc.trunc;
          line_taken        = 1'b1;
          state_next        = PL_IDLE;
        end
      end

      default: begin
        issue_addr  = head.stat_addr;
        issue_beats = BurstBeatsW'(1);
        if (can_issue) begin
          issue           = 1'b1;
          plan_in.status  = 1'b1;
          plan_in.beats   = BurstBeatsW'(1);
          plan_in.restart = head.restart;
          plan_in.parked  = head.parked;
          plan_in.scores  = head.scores;
          state_next      = PL_IDLE;
        end
      end
    endcase
  end

  assign plan_push = issue;
  assign head_we = first_burst;
  assign head_waddr = alloc_ptr_q[SlotW-1:0];
  assign head_wdata = '{
          stat_addr: desc.stat_addr,
          parked: desc.parked,
          scores: !desc.full,
          restart: desc.restart
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= PL_IDLE;
      ready_q       <= '0;
      outstanding_q <= '0;
      plan_ptr_q    <= '0;
      alloc_ptr_q   <= '0;
      status_ptr_q  <= '0;
    end else begin
      state_q       <= state_next;
      ready_q       <= ready_q + ReadyW'(line_done) - ReadyW'(line_taken);
      outstanding_q <= outstanding_q + OutstW'(issue) - OutstW'(answer_pop);
      if (line_taken) plan_ptr_q <= plan_ptr_q + BufAddrW'(line_beats);
      if (first_burst) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (issue && state_q == PL_STATUS) status_ptr_q <= status_ptr_q + 1'b1;
    end
  end

  assign axi.awvalid = issue;
  assign axi.awaddr  = {issue_addr, ($clog2(AXI_BEAT_B))'(0)};
  assign axi.awlen   = AXI_LEN_W'(issue_beats - 1'b1);

  // ===========================================================================
  // Beat reader
  // ===========================================================================
  plan_t                  plan_head;
  logic                   plan_pop;
  logic                   plan_empty;

  // verilator lint_off UNUSEDSIGNAL
  // The plan FIFO fill level is not needed, full and empty are enough
  logic  [PlanCountW-1:0] plan_count;
  // verilator lint_on UNUSEDSIGNAL

  etn_fifo #(
      .WIDTH($bits(plan_t)),
      .DEPTH(PlanDepth)
  ) u_plan (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (plan_push),
      .push_data(plan_in),
      .pop      (plan_pop),
      .pop_data (plan_head),
      .empty    (plan_empty),
      .full     (plan_full),
      .count    (plan_count)
  );

  logic [   BufAddrW-1:0] read_ptr_q;
  logic [BurstBeatsW-1:0] beat_q;
  logic [        SlotW:0] tail_ptr_q;
  logic [        SlotW:0] free_next;
  logic [      Slots-1:0] werr_q;

  logic                   out_valid_q;
  logic                   out_status_q;
  logic                   out_last_q;
  logic                   out_word_q;
  logic                   out_frame_end_q;
  logic                   out_trunc_q;
  logic                   out_restart_q;
  logic                   out_parked_q;
  logic                   out_scores_q;
  logic                   out_werr_q;

  logic                   hand;
  logic                   take;
  logic                   take_line;
  logic                   burst_end;

  assign hand = out_valid_q && axi.wready;
  assign take = (!out_valid_q || axi.wready) && !plan_empty;
  assign take_line = take && !plan_head.status;
  assign burst_end = plan_head.status || (beat_q == plan_head.beats - 1'b1);
  assign plan_pop = take && burst_end;

  // RAM read data lasts one cycle. A line beat is read again in every cycle
  // it waits for WREADY, and the record of the oldest frame slot is read in
  // every cycle, so the W data always comes from a read of the cycle before.
  assign buf_re = take_line || (out_valid_q && !out_status_q);
  assign buf_raddr = take_line ? read_ptr_q + 1'b1 : read_ptr_q;

  // A frame slot is freed when its status beat leaves
  assign free_next = free_ptr_q + (SlotW + 1)'(hand && out_status_q);
  assign tail_re = (alloc_ptr_q != free_ptr_q);
  assign tail_raddr = free_next[SlotW-1:0];

  // The read pointer names the last beat read, so it starts one below 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_q  <= '1;
      beat_q      <= '0;
      free_ptr_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      read_ptr_q <= buf_raddr;
      free_ptr_q <= free_next;
      if (take) begin
        beat_q      <= burst_end ? '0 : beat_q + 1'b1;
        out_valid_q <= 1'b1;
      end else if (hand) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_status_q    <= plan_head.status;
      out_last_q      <= burst_end;
      out_word_q      <= !plan_head.status && plan_head.line_end && burst_end;
      out_frame_end_q <= !plan_head.status && plan_head.frame_end && burst_end;
      out_trunc_q     <= plan_head.trunc;
      out_restart_q   <= plan_head.restart;
      out_parked_q    <= plan_head.parked;
      out_scores_q    <= plan_head.scores;
      out_werr_q      <= werr_q[free_next[SlotW-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame tail
  // ---------------------------------------------------------------------------
  logic                     fresh_q;
  logic [FRAME_LINES_W-1:0] line_count_q;
  logic [         BX_W-1:0] first_bx_q;
  logic [       OrbitW-1:0] first_orbit_q;
  logic                     word_hand;
  logic [         BX_W-1:0] word_bx;
  logic [       OrbitW-1:0] word_orbit;

  assign word_hand = hand && out_word_q;
  assign word_bx = buf_rdata[WF_BX+:BX_W];
  assign word_orbit = buf_rdata[WF_ORBIT+:OrbitW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q      <= 1'b1;
      line_count_q <= '0;
      tail_ptr_q   <= '0;
    end else if (word_hand) begin
      fresh_q      <= out_frame_end_q;
      line_count_q <= out_frame_end_q ? '0 : line_count_q + 1'b1;
      if (out_frame_end_q) tail_ptr_q <= tail_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_hand && fresh_q) begin
      first_bx_q    <= word_bx;
      first_orbit_q <= word_orbit;
    end
  end

  assign tail_we = word_hand && out_frame_end_q;
  assign tail_waddr = tail_ptr_q[SlotW-1:0];
  assign tail_wdata = '{
          trunc: out_trunc_q,
          lines: line_count_q + 1'b1,
          orbit: fresh_q ? word_orbit : first_orbit_q,
          bx: fresh_q ? word_bx : first_bx_q
      };

  // ---------------------------------------------------------------------------
  // W data
  // ---------------------------------------------------------------------------
  logic [FrameNoW-1:0] next_number_q;
  logic [FrameNoW-1:0] status_number;
  logic [  WORD_W-1:0] status_word;

  assign status_number = out_restart_q ? '0 : next_number_q;

  always_comb begin
    status_word                            = '0;
    status_word[STAT_FRAME+:FrameNoW]      = status_number;
    status_word[STAT_BX+:BX_W]             = tail.bx;
    status_word[STAT_ORBIT+:OrbitW]        = tail.orbit;
    status_word[STAT_LINES+:FRAME_LINES_W] = tail.lines;
    status_word[STAT_TRUNC]                = tail.trunc;
    status_word[STAT_WERR]                 = out_werr_q;
    status_word[STAT_SCORES]               = out_scores_q;
    status_word[STAT_PARKED]               = out_parked_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_number_q <= '0;
    else if (hand && out_status_q) next_number_q <= status_number + 1'b1;
  end

  assign axi.wdata  = out_status_q ? status_word : buf_rdata;
  assign axi.wvalid = out_valid_q;
  assign axi.wlast  = out_last_q;
  assign axi.wline  = !out_status_q;

  // ===========================================================================
  // Write responses
  // ===========================================================================
  // The expected responses wait in a RAM that is read at the next head in
  // every cycle. An entry is on the RAM output from the second cycle after its
  // WLAST handshake, and its response reaches the spy no earlier, one cycle
  // at the pins and one in the port.
  answer_t                answer_in;
  answer_t                answer;
  logic                   answer_push;
  logic                   write_error;
  logic    [   AnswerW:0] answer_wr_q;
  logic    [   AnswerW:0] answer_rd_q;
  logic    [   AnswerW:0] answer_rd_next;
  logic                   answer_re;
  logic                   answer_ready_q;
  logic    [FrameNoW-1:0] frame_q;

  assign answer_in = '{status: out_status_q, frame_end: out_frame_end_q, number: status_number};
  assign answer_push = hand && out_last_q;
  assign answer_pop = axi.bvalid;
  assign write_error = axi.bresp[1];
  assign answer_rd_next = answer_rd_q + (AnswerW + 1)'(answer_pop);
  assign answer_re = (answer_rd_next != answer_wr_q);

  etn_ram_1r1w #(
      .WORDS(SPY_MAX_BURSTS),
      .WIDTH($bits(answer_t))
  ) u_answer (
      .clk  (clk),
      .we   (answer_push),
      .waddr(answer_wr_q[AnswerW-1:0]),
      .wdata(answer_in),
      .re   (answer_re),
      .raddr(answer_rd_next[AnswerW-1:0]),
      .rdata(answer)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_wr_q    <= '0;
      answer_rd_q    <= '0;
      answer_ready_q <= 1'b0;
      answer_ptr_q   <= '0;
      frame_q        <= '0;
      done_pulse     <= 1'b0;
      err_pulse      <= 1'b0;
    end else begin
      if (answer_push) answer_wr_q <= answer_wr_q + 1'b1;
      answer_rd_q    <= answer_rd_next;
      answer_ready_q <= answer_re;
      if (answer_pop && !answer.status && answer.frame_end) answer_ptr_q <= answer_ptr_q + 1'b1;
      if (answer_pop && answer.status) frame_q <= answer.number;
      done_pulse <= answer_pop && answer.status;
      err_pulse  <= answer_pop && write_error;
    end
  end

  // Write error flag of each frame slot, cleared when the slot is taken
  always_ff @(posedge clk) begin
    if (first_burst) werr_q[alloc_ptr_q[SlotW-1:0]] <= 1'b0;
    if (answer_pop && !answer.status && write_error) werr_q[answer_ptr_q[SlotW-1:0]] <= 1'b1;
  end

  assign frame_number = frame_q;
  assign busy = (alloc_ptr_q != free_ptr_q) || (outstanding_q != '0);

endmodule : etn_spy_writer
