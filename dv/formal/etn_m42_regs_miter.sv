// =============================================================================
// etn_m42_regs_miter.sv : registers against themselves, commit bank free
// =============================================================================

// Part (b) of the m42 proof for etn_regs, the reader of commit_bank in the
// pass counters and the sticky parity error bits. Two copies get the same
// register port and unit status, except that their commit_bank inputs are
// free and may differ while commit is low. Every output and register of the
// two copies is equal in every cycle. Both count RAMs are whole word models
// (etn_ram_1r1w_words.sv), so no RAM lemma is needed.
`include "etn_regs_pair.svh"

module etn_m42_regs_miter
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic [           2:0] s_axil_awprot,
    input logic                  s_axil_awvalid,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_bready,
    input logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic [           2:0] s_axil_arprot,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_rready,

    // loader status
    input logic        model_ok,
    input logic        load_busy,
    input logic        load_drain,
    input logic [ 3:0] load_cause,
    input logic        load_done,
    input logic        load_err,
    input logic [31:0] model_crc,

    // timebase and input status
    input logic                   locked,
    input logic [       BX_W-1:0] bx,
    input logic [    ORBIT_W-1:0] orbit,
    input logic                   err_short,
    input logic                   err_long,
    input logic                   err_late,
    input logic                   err_missing,
    input logic                   err_extra,
    input logic                   err_stray,
    input logic                   err_orbit,
    input logic                   trig_valid,
    input logic [MAX_CLASSES-1:0] trig_bits,

    // spy and playback status
    input logic [31:0] spy_frame,
    input logic        spy_busy,
    input logic        spy_skip,
    input logic        spy_start,
    input logic        spy_done,
    input logic        spy_err,
    input logic [31:0] play_frame,
    input logic        play_src,
    input logic        play_busy,
    input logic        play_miss,
    input logic        play_start,
    input logic        play_done,
    input logic        play_err,

    // bank state
    input logic                   active,
    input logic                   swap_pending,
    input logic [            3:0] swap_cause,
    input logic                   swap_done,
    input logic                   swap_err,
    input logic [MODEL_BANKS-1:0] valid,
    input logic                   load_wait,
    input logic                   commit,
    input logic                   commit_bank_first,
    input logic                   commit_bank_free,

    // scrub steps, injection and parity reports
    input logic [MODEL_BANKS*STEP_W-1:0] scrub_step,
    input logic                          inject_take,
    input logic                          perr_valid,
    input logic [       MAX_CLASSES-1:0] perr_classes,
    input logic                          perr_bank,
    input logic                          perr_scrub,
    input logic [            STEP_W-1:0] perr_step,
    input logic [              BX_W-1:0] perr_bx,
    input logic [                  15:0] perr_orbit,
    input logic                          pass_done,
    input logic                          pass_bank
);

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_first ();
  etn_csr_if csr_second ();
  etn_model_bank_if bank_first ();
  etn_model_bank_if bank_second ();

  // AXI4-Lite outputs of each copy
  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
    logic        irq;
  } port_t;

  port_t port_first;
  port_t port_second;

  // inputs of the first copy
  `REGS_PAIR_INPUTS(csr_first, bank_first, commit_bank_first)

  // The second copy takes the commit bank of the first while commit is high,
  // as the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  `REGS_PAIR_INPUTS(csr_second, bank_second, commit ? commit_bank_first : commit_bank_free)

  `REGS_PAIR_UNIT(etn_regs, u_first, port_first, csr_first, bank_first)
  `REGS_PAIR_UNIT(etn_regs, u_second, port_second, csr_second, bank_second)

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
  // Same state
  // ===========================================================================
  // Both copies power up in the same state. The relation is asserted in
  // every cycle as well, because the induction step needs it as invariant.
  `REGS_PAIR_SAME_STATE(u_first, u_second)

  always_comb begin
    if (first) assume (same_state);
    assert (same_state);
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  `REGS_PAIR_SAME_OUTPUTS(port_first, port_second, csr_first, csr_second, bank_first, bank_second)

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // differed is a formal initial value and marks a trace in which the two
  // commit banks differed without a commit
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!commit && commit_bank_first != commit_bank_free) differed <= 1'b1;
  end

  // A commit that restarts a pass counter and clears a sticky bit after the
  // banks differed
  always_comb begin
    if (!first) begin
      cover (differed && rst_n && commit && u_first.perr_sticky[commit_bank_first]);
    end
  end

endmodule : etn_m42_regs_miter
