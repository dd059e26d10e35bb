// =============================================================================
// etn_formal_clock.v : core clock for multiclock proofs
// =============================================================================

// Read with the Yosys Verilog front end, because read_slang has no global
// clock. The clock toggles on every solver step, so one core cycle is two
// steps.
module etn_formal_clock (
    output reg clk
);

  initial clk = 1'b0;

  always @($global_clock) clk <= !clk;

endmodule
