// =============================================================================
// etn_m42_loader_miter.sv : model loader against its m42 copy
// =============================================================================

// Part (a) of the m42 proof. The loader and its m42 copy, whose load_bank
// resets to 1, run on the same free inputs from one power-up state. Every
// output is equal in every cycle, except the target bank outputs: load.bank
// is equal whenever load.we is high, and commit_bank whenever commit is high.
//
// The CRC unit of both copies is the stand-in of etn_m42_crc32_shared.sv,
// whose value is the free input crc_shared, one value for both copies. The
// miter shows that the two CRC units get equal inputs in every cycle, and the
// crc task (etn_m42_crc32_miter.sv) that two CRC units on equal inputs from
// one power-up state give equal values, so the shared value stands for both.
// The CRC value is a register, so no path runs from its inputs to its value
// in one cycle. The CRC update is a parity of 160 bits for each of 32 bits,
// and the SMT solvers take many minutes to match it between two copies,
// which PDR does in seconds on the CRC unit alone.
module etn_m42_loader_miter
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic rst_n,

    // register fields and commands
    input logic [  AXI_ADDR_W-1:0] model_base,
    input logic [            31:0] model_len,
    input logic [            31:0] model_line,
    input logic [            31:0] model_stride,
    input logic                    load_req,
    input logic                    abort_req,
    input logic                    inject_arm,
    input logic [  INJ_WORD_W-1:0] inject_word,
    input logic [ENGINE_GROUP-1:0] inject_lanes,

    // read port
    input logic                  arready,
    input logic                  arshown,
    input logic                  rvalid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // cut queue and bank state
    input logic                   cut_free,
    input logic                   active,
    input logic                   activating,
    input logic                   swap_pending,
    input logic [MODEL_BANKS-1:0] reading,

    // CRC value of both copies
    input logic [31:0] crc_shared
);

  // ===========================================================================
  // Both versions on the same inputs
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_original ();
  etn_csr_if csr_mutant ();
  etn_axi_rd_if axi_original ();
  etn_axi_rd_if axi_mutant ();
  etn_load_if load_original ();
  etn_load_if load_mutant ();
  etn_model_bank_if bank_original ();
  etn_model_bank_if bank_mutant ();

  assign csr_original.model_base    = model_base;
  assign csr_original.model_len     = model_len;
  assign csr_original.model_line    = model_line;
  assign csr_original.model_stride  = model_stride;
  assign csr_original.load_req      = load_req;
  assign csr_original.abort_req     = abort_req;
  assign csr_original.inject_arm    = inject_arm;
  assign csr_original.inject_word   = inject_word;
  assign csr_original.inject_lanes  = inject_lanes;
  assign csr_mutant.model_base      = model_base;
  assign csr_mutant.model_len       = model_len;
  assign csr_mutant.model_line      = model_line;
  assign csr_mutant.model_stride    = model_stride;
  assign csr_mutant.load_req        = load_req;
  assign csr_mutant.abort_req       = abort_req;
  assign csr_mutant.inject_arm      = inject_arm;
  assign csr_mutant.inject_word     = inject_word;
  assign csr_mutant.inject_lanes    = inject_lanes;

  assign axi_original.arready       = arready;
  assign axi_original.arshown       = arshown;
  assign axi_original.rvalid        = rvalid;
  assign axi_original.rdata         = rdata;
  assign axi_original.rresp         = rresp;
  assign axi_original.rlast         = rlast;
  assign axi_mutant.arready         = arready;
  assign axi_mutant.arshown         = arshown;
  assign axi_mutant.rvalid          = rvalid;
  assign axi_mutant.rdata           = rdata;
  assign axi_mutant.rresp           = rresp;
  assign axi_mutant.rlast           = rlast;

  assign load_original.cut_free     = cut_free;
  assign load_mutant.cut_free       = cut_free;

  assign bank_original.active       = active;
  assign bank_original.activating   = activating;
  assign bank_original.swap_pending = swap_pending;
  assign bank_original.reading      = reading;
  assign bank_mutant.active         = active;
  assign bank_mutant.activating     = activating;
  assign bank_mutant.swap_pending   = swap_pending;
  assign bank_mutant.reading        = reading;

  etn_model_loader #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_original (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr_original.loader),
      .axi       (axi_original.mgr),
      .load      (load_original.src),
      .model_bank(bank_original.loader)
  );

  etn_model_loader_m42 #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (CLASSES)
  ) u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr_mutant.loader),
      .axi       (axi_mutant.mgr),
      .load      (load_mutant.src),
      .model_bank(bank_mutant.loader)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // ===========================================================================
  // Same state but the target bank
  // ===========================================================================
  // Both versions power up in the same state. Every register and clock gate
  // latch but load_bank is equal in every cycle, and asserted as invariant
  // of the induction step.
  logic same_state;
  logic same_gates;

  assign same_state = (u_original.state == u_mutant.state) &&
      (u_original.finish == u_mutant.finish) && (u_original.finish_ok == u_mutant.finish_ok) &&
      (u_original.first_cause == u_mutant.first_cause) &&
      (u_original.length_match == u_mutant.length_match) &&
      (csr_original.model_ok == csr_mutant.model_ok) &&
      (csr_original.load_cause == csr_mutant.load_cause) &&
      (csr_original.model_crc == csr_mutant.model_crc) &&
      (u_original.line_beats == u_mutant.line_beats) &&
      (u_original.stride_beats == u_mutant.stride_beats) &&
      (u_original.next_addr == u_mutant.next_addr) &&
      (u_original.line_next == u_mutant.line_next) &&
      (u_original.line_left == u_mutant.line_left) &&
      (u_original.total_left == u_mutant.total_left) &&
      (u_original.cut_walk == u_mutant.cut_walk) && (u_original.ar_addr == u_mutant.ar_addr) &&
      (u_original.ar_len == u_mutant.ar_len) &&
      (u_original.ar_reserved == u_mutant.ar_reserved) &&
      (u_original.ar_valid == u_mutant.ar_valid) && (u_original.issued == u_mutant.issued) &&
      (u_original.cut_room == u_mutant.cut_room) &&
      (u_original.cut_pending == u_mutant.cut_pending) &&
      (u_original.section == u_mutant.section) && (u_original.index == u_mutant.index) &&
      (u_original.group == u_mutant.group) && (u_original.row == u_mutant.row) &&
      (u_original.block_last == u_mutant.block_last) &&
      (load_original.we == load_mutant.we) && (load_original.section == load_mutant.section) &&
      (load_original.index == load_mutant.index) && (load_original.group == load_mutant.group) &&
      (load_original.row == load_mutant.row) && (load_original.data == load_mutant.data) &&
      (u_original.bank_valid == u_mutant.bank_valid) &&
      (u_original.inject_armed == u_mutant.inject_armed) &&
      (u_original.inject_left == u_mutant.inject_left) &&
      (u_original.inject_lanes == u_mutant.inject_lanes);

  assign same_gates =
      (u_original.u_result_gate.en_latched == u_mutant.u_result_gate.en_latched) &&
      (u_original.u_walk_gate.en_latched == u_mutant.u_walk_gate.en_latched) &&
      (u_original.u_request_gate.en_latched == u_mutant.u_request_gate.en_latched) &&
      (u_original.u_position_gate.en_latched == u_mutant.u_position_gate.en_latched) &&
      (u_original.u_data_gate.en_latched == u_mutant.u_data_gate.en_latched);

  always_comb begin
    if (first) begin
      assume (same_state);
      assume (same_gates);
      assume (u_original.load_bank == u_mutant.load_bank);
    end
    assert (same_state);
    assert (same_gates);
  end

  // Equal inputs of the two CRC units
  always_comb begin
    assert (u_original.u_crc32.rst_n == u_mutant.u_crc32.rst_n);
    assert (u_original.u_crc32.clear == u_mutant.u_crc32.clear);
    assert (u_original.u_crc32.enable == u_mutant.u_crc32.enable);
    assert (u_original.u_crc32.data == u_mutant.u_crc32.data);
  end

  // ===========================================================================
  // Target bank
  // ===========================================================================
  // bank_set marks a start that was not refused since reset, which writes the
  // target bank of both copies with the same value. Until then the load has
  // only been idle or draining a refused start, so no row is written, no load
  // finishes good, no commit is raised and the load does not wait for its
  // bank. The target banks differ only before it, and every read of them,
  // on the row-write bus, in the commit and in the wait (with the valid bit
  // set at the commit), falls after it. The last assertion is a_bank_set of
  // rtl/sva/etn_model_loader_sva.sv, which Verilator checks in every run.
  logic bank_set;
  logic bank_differ;

  always_ff @(posedge clk) begin
    if (!rst_n) bank_set <= 1'b0;
    else if (load_req && !csr_original.load_busy && !swap_pending) bank_set <= 1'b1;
  end

  assign bank_differ = (u_original.load_bank != u_mutant.load_bank);

  always_comb begin
    if (!first) begin
      if (!bank_set) begin
        assert (u_original.state == LS_IDLE || u_original.state == LS_DRAIN);
        assert (!u_original.finish_ok);
        assert (!load_original.we);
      end
      assert (!bank_differ || !bank_set);
      if (rst_n) begin
        assert (!(load_original.we || bank_original.commit || bank_original.load_wait) || bank_set);
      end
    end
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  always_comb begin
    // loader status
    assert (csr_original.model_ok == csr_mutant.model_ok);
    assert (csr_original.load_busy == csr_mutant.load_busy);
    assert (csr_original.load_drain == csr_mutant.load_drain);
    assert (csr_original.load_cause == csr_mutant.load_cause);
    assert (csr_original.load_done == csr_mutant.load_done);
    assert (csr_original.load_err == csr_mutant.load_err);
    assert (csr_original.model_crc == csr_mutant.model_crc);
    assert (csr_original.inject_take == csr_mutant.inject_take);

    // read port
    assert (axi_original.enabled == axi_mutant.enabled);
    assert (axi_original.arvalid == axi_mutant.arvalid);
    assert (axi_original.araddr == axi_mutant.araddr);
    assert (axi_original.arlen == axi_mutant.arlen);

    // row-write bus, the bank qualified by the write
    assert (load_original.we == load_mutant.we);
    assert (load_original.section == load_mutant.section);
    assert (load_original.index == load_mutant.index);
    assert (load_original.group == load_mutant.group);
    assert (load_original.row == load_mutant.row);
    assert (load_original.data == load_mutant.data);
    assert (!load_original.we || load_original.bank == load_mutant.bank);

    // bank state, the commit bank qualified by the commit
    assert (bank_original.valid == bank_mutant.valid);
    assert (bank_original.commit == bank_mutant.commit);
    assert (!bank_original.commit || bank_original.commit_bank == bank_mutant.commit_bank);
    assert (bank_original.load_wait == bank_mutant.load_wait);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // differed is a formal initial value and marks a trace in which the two
  // target banks differed after reset
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!first && rst_n && bank_differ) differed <= 1'b1;
  end

  always_comb begin
    if (!first) begin
      // the fault shows on both bank outputs
      cover (rst_n && bank_differ && load_original.bank != load_mutant.bank);
      // a refused start drains and ends with the banks still apart
      cover (differed && bank_differ && csr_original.load_err);
      // a start joins the banks, then waits for its bank or writes rows
      cover (differed && bank_original.load_wait);
      cover (differed && load_original.we);
    end
  end

endmodule : etn_m42_loader_miter
