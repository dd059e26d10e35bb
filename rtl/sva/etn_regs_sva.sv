// =============================================================================
// etn_regs_sva.sv : register port, RC counter and interrupt checks
// =============================================================================

module etn_regs_sva
  import etn_pkg::*;
#(
    parameter int DEPTH = DEF_DEPTH,
    parameter int CLASSES = DEF_CLASSES,
    localparam int Counters = 10,  // ERR_SHORT to ERR_PLAY, SPY_SKIPPED, ERR_PARITY
    localparam int Rows = Counters + 2 + 2 * MAX_CLASSES,
    localparam int RowW = $clog2(Rows),
    localparam int PendW = $clog2(Rows + 1)
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [          31:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,

    // commands
    input logic load_req,
    input logic abort_req,
    input logic swap_req,
    input logic swap_with_load,

    // model bank register and status
    input logic        [    ORBIT_W-1:0] swap_orbit,
    input logic                          load_wait,
    input logic                          active,
    input logic        [MODEL_BANKS-1:0] valid,
    input logic                          swap_pending,
    input swap_cause_e                   swap_cause,

    // interrupt and counter sources
    input logic load_done,
    input logic load_err,
    input logic err_short,
    input logic err_long,
    input logic err_late,
    input logic err_missing,
    input logic err_extra,
    input logic err_stray,
    input logic err_orbit,
    input logic play_miss,
    input logic spy_skip,
    input logic spy_start,
    input logic spy_done,
    input logic spy_err,
    input logic play_start,
    input logic play_done,
    input logic play_err,
    input logic swap_done,
    input logic swap_err,

    // parity failures, passes and commits
    input logic                   perr_valid,
    input logic [MAX_CLASSES-1:0] perr_classes,
    input logic                   perr_bank,
    input logic                   perr_scrub,
    input logic [     STEP_W-1:0] perr_step,
    input logic [       BX_W-1:0] perr_bx,
    input logic [           15:0] perr_orbit,
    input logic                   pass_done,
    input logic                   pass_bank,
    input logic                   bank_commit,
    input logic                   bank_commit_bank,

    // scrub and injection fields
    input logic                    scrub_en,
    input logic [        BX_W-1:0] scrub_first,
    input logic [        BX_W-1:0] scrub_last,
    input logic                    inject_arm,
    input logic [  INJ_WORD_W-1:0] inject_word,
    input logic [ENGINE_GROUP-1:0] inject_lanes,
    input logic                    inject_take,

    // rate window
    input logic                   trig_valid,
    input logic [MAX_CLASSES-1:0] trig_bits,
    input logic                   rate_word,
    input logic                   rate_end,
    input logic                   rate_window_write,

    // counter rows
    input logic [ Rows-1:0] row_event,
    input logic [ Rows-1:0] row_clear,
    input logic [PendW-1:0] row_pend          [Rows],
    input logic [ RowW-1:0] slot_q,
    input logic [      1:0] upper_pend,
    input logic             read_counter_q,
    input logic             read_fresh_q,
    input logic [PendW-1:0] read_pend_q,
    input logic             read_pass_q,
    input logic             read_upper_fresh_q,
    input logic [      1:0] read_upper_pend_q,

    // interrupt state
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq
);

  localparam logic [ERRCNT_W-1:0] CountMax = '1;

  // word index of counter n
  function automatic logic [CSR_ADDR_W-3:0] counter_index(input int n);
    if (n < Counters - 2) return R_ERR_SHORT[CSR_ADDR_W-1:2] + (CSR_ADDR_W - 2)'(n);
    return n == Counters - 2 ? R_SPY_SKIPPED[CSR_ADDR_W-1:2] : R_ERR_PARITY[CSR_ADDR_W-1:2];
  endfunction


  logic                         aw_hs;
  logic                         w_hs;
  logic                         b_hs;
  logic                         ar_hs;
  logic                         r_hs;
  logic                         aw_open;
  logic                         w_open;
  logic                         ar_open;
  logic [       CSR_ADDR_W-1:0] aw_addr;
  logic [                 31:0] w_data;
  logic [                  3:0] w_strb;
  logic                         handshake;
  logic                         commit;
  /* verilator lint_off UNUSEDSIGNAL */
  // the byte offset within the word is ignored
  logic [       CSR_ADDR_W-1:0] commit_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [                 31:0] commit_data;
  logic [                  3:0] commit_strb;
  logic                         ctrl_write;
  logic                         load_written;
  logic                         abort_written;
  logic                         swap_written;
  logic                         swap_orbit_write;
  logic                         status_read;
  logic [                 31:0] swap_orbit_expected;
  logic [            IRQ_W-1:0] irq_event;
  logic [            IRQ_W-1:0] irq_w1c;
  logic [         Counters-1:0] count_event;
  logic [         Counters-1:0] count_clear;
  logic [Counters*ERRCNT_W-1:0] count_now;
  logic [                 31:0] rate_total          [MAX_CLASSES];
  logic [                 31:0] rate_count          [MAX_CLASSES];
  logic [                 31:0] rate_seq;
  logic                         counter_read;
  logic [                 31:0] counter_value;
  logic [                 31:0] counter_expected;
  logic [           PASS_W-1:0] pass_count          [MODEL_BANKS];
  logic                         commit_pass_row;

  assign aw_hs = s_axil_awvalid && s_axil_awready;
  assign w_hs  = s_axil_wvalid && s_axil_wready;
  assign b_hs  = s_axil_bvalid && s_axil_bready;
  assign ar_hs = s_axil_arvalid && s_axil_arready;
  assign r_hs  = s_axil_rvalid && s_axil_rready;

  // ---------------------------------------------------------------------------
  // Transfer tracking
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_hs) aw_open <= 1'b1;
      else if (b_hs) aw_open <= 1'b0;
      if (w_hs) w_open <= 1'b1;
      else if (b_hs) w_open <= 1'b0;
      if (ar_hs) ar_open <= 1'b1;
      else if (r_hs) ar_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) aw_addr <= s_axil_awaddr;
    if (w_hs) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Write handshake as seen at the port, and the write cycle after it
  assign handshake = (aw_hs && (w_hs || w_open)) || (w_hs && aw_open);

  always_ff @(posedge clk) begin
    if (!rst_n) commit <= 1'b0;
    else commit <= handshake;
  end

  always_ff @(posedge clk) begin
    if (handshake) begin
      commit_addr <= aw_hs ? s_axil_awaddr : aw_addr;
      commit_data <= w_hs ? s_axil_wdata : w_data;
      commit_strb <= w_hs ? s_axil_wstrb : w_strb;
    end
  end

  // LOAD and ABORT are in byte lane 0
  assign ctrl_write       = commit && commit_addr[CSR_ADDR_W-1:2] == R_CTRL[CSR_ADDR_W-1:2];
  assign load_written     = ctrl_write && commit_strb[0] && commit_data[CTRL_LOAD];
  assign abort_written    = ctrl_write && commit_strb[0] && commit_data[CTRL_ABORT];
  assign swap_written     = ctrl_write && commit_strb[0] && commit_data[CTRL_SWAP];
  assign swap_orbit_write = commit && commit_addr[CSR_ADDR_W-1:2] == R_SWAP_ORBIT[CSR_ADDR_W-1:2];
  assign status_read      = ar_hs && s_axil_araddr[CSR_ADDR_W-1:2] == R_STATUS[CSR_ADDR_W-1:2];

  always_comb begin
    swap_orbit_expected = swap_orbit;
    for (int b = 0; b < 4; b++) begin
      if (commit_strb[b]) swap_orbit_expected[8*b+:8] = commit_data[8*b+:8];
    end
  end

  always_comb begin
    irq_w1c = '0;
    if (commit && commit_addr[CSR_ADDR_W-1:2] == R_IRQ_STATUS[CSR_ADDR_W-1:2]) begin
      for (int b = 0; b < IRQ_W; b++) irq_w1c[b] = commit_data[b] && commit_strb[b/8];
    end
  end

  assign irq_event[IRQ_LOAD_DONE] = load_done;
  assign irq_event[IRQ_LOAD_ERR] = load_err;
  assign irq_event[IRQ_INPUT_ERR] = err_short || err_long || err_late || err_missing ||
      err_extra || err_stray;
  assign irq_event[IRQ_ORBIT_ERR] = err_orbit;
  assign irq_event[IRQ_SPY_START] = spy_start;
  assign irq_event[IRQ_SPY_DONE] = spy_done;
  assign irq_event[IRQ_SPY_ERR] = spy_err;
  assign irq_event[IRQ_PLAY_START] = play_start;
  assign irq_event[IRQ_PLAY_DONE] = play_done;
  assign irq_event[IRQ_PLAY_ERR] = play_err;
  assign irq_event[IRQ_SWAP_DONE] = swap_done;
  assign irq_event[IRQ_SWAP_ERR] = swap_err;
  assign irq_event[IRQ_PERR] = perr_valid;

  assign count_event = {
    perr_valid,
    spy_skip,
    play_miss,
    err_orbit,
    err_stray,
    err_extra,
    err_missing,
    err_late,
    err_long,
    err_short
  };

  // ---------------------------------------------------------------------------
  // Manager rules
  // ---------------------------------------------------------------------------
  m_aw_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  m_w_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  m_ar_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Subordinate handshake
  // ---------------------------------------------------------------------------
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !aw_open);

  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> !w_open);

  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !ar_open);

  a_b_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  a_r_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    handshake |=> !s_axil_bvalid ##1 s_axil_bvalid);

  a_write_blocks_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> !s_axil_awready && !s_axil_wready);

  a_r_next :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |=> s_axil_rvalid);

  a_b_blocks_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  a_r_blocks_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
               !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_ready_after_reset :
  assert property (@(posedge clk)
    !rst_n ##1 rst_n |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  a_abort_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req == abort_written);

  a_load_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) load_req == (load_written && !abort_written));

  a_swap_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req == (swap_written && !abort_written));

  a_swap_with_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_with_load == (swap_written && load_written && !abort_written));

  // ---------------------------------------------------------------------------
  // Model bank register and status
  // ---------------------------------------------------------------------------
  a_swap_orbit_reset :
  assert property (@(posedge clk) !rst_n |=> swap_orbit == '0);

  a_swap_orbit_write :
  assert property (@(posedge clk) disable iff (!rst_n) swap_orbit_write |=> swap_orbit == $past(
      swap_orbit_expected
  ));

  a_swap_orbit_keep :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_orbit_write |=> swap_orbit == $past(
      swap_orbit
  ));

  a_status_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_read |=> s_axil_rdata[ST_LOAD_WAIT] == $past(
      load_wait
  ) && s_axil_rdata[ST_ACTIVE] == $past(
      active
  ) && s_axil_rdata[ST_VALID+:MODEL_BANKS] == $past(
      valid
  ) && s_axil_rdata[ST_SWAP_PEND] == $past(
      swap_pending
  ) && s_axil_rdata[ST_SWAP_CAUSE+:4] == $past(
      swap_cause
  ));

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) rst_n |-> irq == |(irq_status & irq_enable));

  for (genvar b = 0; b < IRQ_W; b++) begin : g_irq
    a_set :
    assert property (@(posedge clk) disable iff (!rst_n) irq_event[b] |=> irq_status[b]);

    a_set_only_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      !irq_status[b] && !irq_event[b] |=> !irq_status[b]);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_w1c[b] && !irq_event[b] |=> !irq_status[b]);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_status[b] && !irq_w1c[b] |=> irq_status[b]);

    a_meet :
    assert property (@(posedge clk) disable iff (!rst_n)
      irq_w1c[b] && irq_event[b] |=> irq_status[b]);

    a_irq_after_event :
    assert property (@(posedge clk) disable iff (!rst_n) irq_event[b] |=> irq || !irq_enable[b]);
  end

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  // The counters are modelled here from their events and clears, and every
  // counter read is checked against the model value at the start of its
  // acceptance cycle
  always_comb begin
    for (int n = 0; n < Counters; n++) begin
      count_clear[n] = commit && commit_addr[CSR_ADDR_W-1:2] == counter_index(n);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < Counters; n++) begin
      if (!rst_n) count_now[ERRCNT_W*n+:ERRCNT_W] <= '0;
      else if (count_clear[n]) count_now[ERRCNT_W*n+:ERRCNT_W] <= ERRCNT_W'(count_event[n]);
      else if (count_event[n] && count_now[ERRCNT_W*n+:ERRCNT_W] != CountMax)
        count_now[ERRCNT_W*n+:ERRCNT_W] <= count_now[ERRCNT_W*n+:ERRCNT_W] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (!rst_n) begin
        rate_total[c] <= '0;
        rate_count[c] <= '0;
      end else if (rate_end) begin
        rate_total[c] <= '0;
        rate_count[c] <= rate_total[c] + 32'(trig_bits[c]);
      end else if (rate_window_write) begin
        rate_total[c] <= '0;
      end else if (rate_word && trig_bits[c]) begin
        rate_total[c] <= rate_total[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rate_seq <= '0;
    else if (rate_end) rate_seq <= rate_seq + 1'b1;
  end

  always_comb begin
    counter_read  = 1'b0;
    counter_value = '0;
    for (int n = 0; n < Counters; n++) begin
      if (s_axil_araddr[CSR_ADDR_W-1:2] == counter_index(n)) begin
        counter_read  = 1'b1;
        counter_value = 32'(count_now[ERRCNT_W*n+:ERRCNT_W]);
      end
    end
    if (s_axil_araddr[CSR_ADDR_W-1:2] == R_RATE_SEQ[CSR_ADDR_W-1:2]) begin
      counter_read  = 1'b1;
      counter_value = rate_seq;
    end
    if (s_axil_araddr[CSR_ADDR_W-1:2] == R_SCRUB_PASS[CSR_ADDR_W-1:2]) begin
      counter_read  = 1'b1;
      counter_value = {pass_count[1], pass_count[0]};
    end
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (s_axil_araddr[CSR_ADDR_W-1:2] == R_RATE_COUNT0[CSR_ADDR_W-1:2] + (CSR_ADDR_W - 2)'(c))
      begin
        counter_read  = 1'b1;
        counter_value = rate_count[c];
      end
    end
    counter_read = counter_read && ar_hs;
  end

  always_ff @(posedge clk) begin
    if (ar_hs) counter_expected <= counter_value;
  end

  a_window_end_word :
  assert property (@(posedge clk) disable iff (!rst_n) rate_end |-> rate_word && trig_valid);

  a_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_read |=> s_axil_rdata == counter_expected);

  // A row with its fresh flag set and nothing pending reads zero. The pass
  // row keeps a fresh flag and a pending count for each half.
  a_fresh_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && read_counter_q && read_fresh_q && read_pend_q == '0 |->
      s_axil_rdata[PASS_W-1:0] == '0 && (read_pass_q || s_axil_rdata == '0));

  a_upper_fresh_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && read_counter_q && read_pass_q && read_upper_fresh_q && read_upper_pend_q == '0
      |-> s_axil_rdata[31:PASS_W] == '0);

  // ---------------------------------------------------------------------------
  // Pending increments
  // ---------------------------------------------------------------------------
  // Every row is written back once a round, before its pending count can
  // overflow. Error rows hold up to Rows increments and rate rows three.
  for (genvar r = 0; r < Rows; r++) begin : g_row
    a_pend_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_event[r] && !row_clear[r] && slot_q != RowW'(r) |->
        row_pend[r] < PendW'(r < Counters ? Rows : 3));
  end

  a_upper_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_done && pass_bank && !commit_pass_row |-> upper_pend < 2'd3);

  // ---------------------------------------------------------------------------
  // Pass counts
  // ---------------------------------------------------------------------------
  // A commit into a bank restarts its count at the end of the commit cycle.
  // No pass of a bank is reported in the cycle of a commit into it, because
  // the load waits for the scrub crossings of its bank.
  logic                   pass_read;
  logic [MODEL_BANKS-1:0] restarted;

  assign commit_pass_row = slot_q == RowW'(Counters + 1);
  assign pass_read = ar_hs && s_axil_araddr[CSR_ADDR_W-1:2] == R_SCRUB_PASS[CSR_ADDR_W-1:2];

  always_ff @(posedge clk) begin
    for (int b = 0; b < MODEL_BANKS; b++) begin
      if (!rst_n || (bank_commit && bank_commit_bank == 1'(b))) pass_count[b] <= '0;
      else if (pass_done && pass_bank == 1'(b)) pass_count[b] <= pass_count[b] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < MODEL_BANKS; b++) begin
      restarted[b] <= rst_n && bank_commit && bank_commit_bank == 1'(b);
    end
  end

  a_pass_apart_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_commit && pass_done |-> pass_bank != bank_commit_bank);

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_pass
    a_pass_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      restarted[b] && pass_read |=> s_axil_rdata[PASS_W*b+:PASS_W] == '0);
  end

  // ---------------------------------------------------------------------------
  // Parity failure state
  // ---------------------------------------------------------------------------
  logic [MODEL_BANKS-1:0] perr_sticky;
  logic                   capture;
  logic [           31:0] info_expected;
  logic [           15:0] orbit_expected;
  logic                   info_read;
  logic                   orbit_read;
  logic [           31:0] info_next;

  always_ff @(posedge clk) begin
    for (int b = 0; b < MODEL_BANKS; b++) begin
      if (!rst_n) perr_sticky[b] <= 1'b0;
      else if (perr_valid && perr_bank == 1'(b)) perr_sticky[b] <= 1'b1;
      else if (bank_commit && bank_commit_bank == 1'(b)) perr_sticky[b] <= 1'b0;
    end
  end

  a_perr_apart_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_commit && perr_valid |-> perr_bank != bank_commit_bank);

  a_status_perr :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_read |=> s_axil_rdata[ST_PERR+:MODEL_BANKS] == $past(
      perr_sticky
  ));

  // The capture is made while PERR reads clear and in the write cycle of its
  // W1C, and held otherwise
  assign capture = perr_valid && (!irq_status[IRQ_PERR] || irq_w1c[IRQ_PERR]);

  always_comb begin
    info_next                   = '0;
    info_next[PI_BX+:BX_W]      = perr_bx;
    info_next[PI_PERR+:CLASSES] = perr_classes[CLASSES-1:0];
    info_next[PI_BANK]          = perr_bank;
    info_next[PI_SCRUB]         = perr_scrub;
    info_next[PI_STEP+:DEPTH]   = perr_step[DEPTH-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_expected  <= '0;
      orbit_expected <= '0;
    end else if (capture) begin
      info_expected  <= info_next;
      orbit_expected <= perr_orbit;
    end
  end

  assign info_read  = ar_hs && s_axil_araddr[CSR_ADDR_W-1:2] == R_PERR_INFO[CSR_ADDR_W-1:2];
  assign orbit_read = ar_hs && s_axil_araddr[CSR_ADDR_W-1:2] == R_PERR_ORBIT[CSR_ADDR_W-1:2];

  a_perr_info_read :
  assert property (@(posedge clk) disable iff (!rst_n) info_read |=> s_axil_rdata == $past(
      info_expected
  ));

  a_perr_orbit_read :
  assert property (@(posedge clk) disable iff (!rst_n) orbit_read |=> s_axil_rdata == 32'($past(
      orbit_expected
  )));

  // A report names a class, and a step only for a scrub crossing
  a_perr_report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    perr_valid |-> perr_classes != '0 && (perr_scrub || perr_step == '0));

  // ---------------------------------------------------------------------------
  // Scrub and injection fields
  // ---------------------------------------------------------------------------
  logic inject_write;
  logic scrub_write;

  assign inject_write = commit && commit_addr[CSR_ADDR_W-1:2] == R_PARITY_INJECT[CSR_ADDR_W-1:2];
  assign scrub_write  = commit && commit_addr[CSR_ADDR_W-1:2] == R_SCRUB[CSR_ADDR_W-1:2];

  a_arm_reset :
  assert property (@(posedge clk) !rst_n |=> !inject_arm);

  a_arm_take :
  assert property (@(posedge clk) disable iff (!rst_n) inject_take |=> !inject_arm);

  a_arm_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    inject_write && commit_strb[INJ_ARM/8] && !inject_take |=> inject_arm == $past(
      commit_data[INJ_ARM]
  ));

  a_arm_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inject_write && commit_strb[INJ_ARM/8]) && !inject_take |=> $stable(
      inject_arm
  ));

  a_inject_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !inject_write |=> $stable(
      inject_word
  ) && $stable(
      inject_lanes
  ));

  a_scrub_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_write |=> $stable(
      scrub_en
  ) && $stable(
      scrub_first
  ) && $stable(
      scrub_last
  ));

  a_scrub_reset :
  assert property (@(posedge clk) !rst_n |=> !scrub_en && scrub_first == '0 && scrub_last == '0);

endmodule : etn_regs_sva

bind etn_regs etn_regs_sva #(
    .DEPTH  (DEPTH),
    .CLASSES(CLASSES)
) u_etn_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .load_req          (csr.load_req),
    .abort_req         (csr.abort_req),
    .swap_req          (model_bank.swap_req),
    .swap_with_load    (model_bank.swap_with_load),
    .swap_orbit        (model_bank.swap_orbit),
    .load_wait         (model_bank.load_wait),
    .active            (model_bank.active),
    .valid             (model_bank.valid),
    .swap_pending      (model_bank.swap_pending),
    .swap_cause        (model_bank.swap_cause),
    .load_done         (csr.load_done),
    .load_err          (csr.load_err),
    .err_short         (csr.err_short),
    .err_long          (csr.err_long),
    .err_late          (csr.err_late),
    .err_missing       (csr.err_missing),
    .err_extra         (csr.err_extra),
    .err_stray         (csr.err_stray),
    .err_orbit         (csr.err_orbit),
    .play_miss         (csr.play_miss),
    .spy_skip          (csr.spy_skip),
    .spy_start         (csr.spy_start),
    .spy_done          (csr.spy_done),
    .spy_err           (csr.spy_err),
    .play_start        (csr.play_start),
    .play_done         (csr.play_done),
    .play_err          (csr.play_err),
    .swap_done         (model_bank.swap_done),
    .swap_err          (model_bank.swap_err),
    .perr_valid        (csr.perr_valid),
    .perr_classes      (csr.perr_classes),
    .perr_bank         (csr.perr_bank),
    .perr_scrub        (csr.perr_scrub),
    .perr_step         (csr.perr_step),
    .perr_bx           (csr.perr_bx),
    .perr_orbit        (csr.perr_orbit),
    .pass_done         (csr.pass_done),
    .pass_bank         (csr.pass_bank),
    .bank_commit       (model_bank.commit),
    .bank_commit_bank  (model_bank.commit_bank),
    .scrub_en          (csr.scrub_en),
    .scrub_first       (csr.scrub_first),
    .scrub_last        (csr.scrub_last),
    .inject_arm        (csr.inject_arm),
    .inject_word       (csr.inject_word),
    .inject_lanes      (csr.inject_lanes),
    .inject_take       (csr.inject_take),
    .trig_valid        (csr.trig_valid),
    .trig_bits         (csr.trig_bits),
    .rate_word         (rate_word),
    .rate_end          (rate_end),
    .rate_window_write (wr_rate_window),
    .row_event         (row_event),
    .row_clear         (row_clear),
    .row_pend          (row_pend),
    .slot_q            (slot_q),
    .upper_pend        (upper_pend),
    .read_counter_q    (read_counter_q),
    .read_fresh_q      (read_fresh_q),
    .read_pend_q       (read_pend_q),
    .read_pass_q       (read_pass_q),
    .read_upper_fresh_q(read_upper_fresh_q),
    .read_upper_pend_q (read_upper_pend_q),
    .irq_status        (irq_status),
    .irq_enable        (irq_enable),
    .irq               (irq)
);
