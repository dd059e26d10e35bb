// =============================================================================
// etn_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module etn_clock_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (1'b0),
      .GCLK(gclk)
  );
`else
  logic en_latched;

  // Enable is latched while the clock is low, as in the library cell
  always_latch begin
    if (!clk) en_latched = en;
  end

  assign gclk = clk & en_latched;
`endif

endmodule : etn_clock_gate
