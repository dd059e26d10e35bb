// =============================================================================
// etn_equiv_regs.sv : registers against their fault copy
// =============================================================================

`include "etn_regs_pair.svh"

module etn_equiv_regs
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
    input logic                   commit_bank,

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
  // Both versions on the same inputs
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr_original ();
  etn_csr_if csr_mutant ();
  etn_model_bank_if bank_original ();
  etn_model_bank_if bank_mutant ();

  // AXI4-Lite outputs of each version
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

  port_t port_original;
  port_t port_mutant;

  // inputs of the original
  `REGS_PAIR_INPUTS(csr_original, bank_original, commit_bank)

  // inputs of the mutant
  `REGS_PAIR_INPUTS(csr_mutant, bank_mutant, commit_bank)

  `REGS_PAIR_UNIT(etn_regs, u_original, port_original, csr_original, bank_original)
  `REGS_PAIR_UNIT(etn_regs_mutant, u_mutant, port_mutant, csr_mutant, bank_mutant)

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
  // Both versions power up in the same state. The relation is asserted in
  // every cycle as well, because the induction step needs it as invariant.
  `REGS_PAIR_SAME_STATE(u_original, u_mutant)

  always_comb begin
    if (first) assume (same_state);
    assert (same_state);
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  `REGS_PAIR_SAME_OUTPUTS(port_original, port_mutant, csr_original, csr_mutant, bank_original,
                          bank_mutant)

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A STATUS read that returns a swap cause
  always_comb begin
    if (!first) begin
      cover (port_original.rvalid && port_original.rdata[ST_SWAP_CAUSE+:4] != 4'd0);
    end
  end

endmodule : etn_equiv_regs
