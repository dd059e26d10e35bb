// =============================================================================
// etn_gate_unit_tb.sv : gate-level reset from X of one unit
// =============================================================================

`timescale 1ns / 1ps

module etn_gate_unit_tb;

  localparam real PeriodNs = 2.5;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 100;
  localparam int MaxOutputs = 64;
  localparam int MaxMessages = 40;

  logic clk = 1'b0;
  logic rst_n;

  always #(PeriodNs / 2.0) clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================
  int    cycle = 0;
  int    checks = 0;
  int    failures = 0;
  int    messages = 0;
  int    fail_count [MaxOutputs];
  int    first_fail [MaxOutputs];
  string fail_name  [MaxOutputs];

  function automatic string bits(logic [63:0] value, int width);
    string text = "";
    for (int i = width - 1; i >= 0; i--) text = {text, $sformatf("%b", value[i])};
    return text;
  endfunction

  function automatic void record(int index, string name, string text);
    failures++;
    if (fail_count[index] == 0) begin
      first_fail[index] = cycle;
      fail_name[index]  = name;
    end
    fail_count[index]++;
    if (messages < MaxMessages) begin
      messages++;
      $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // Exact value, X and Z included
  function automatic void expect_value(int index, string name, int width, logic [63:0] value,
                                       logic [63:0] want, string when);
    logic [63:0] mask = (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
    checks++;
    if ((value & mask) !== (want & mask))
      record(index, name, $sformatf(
             "%s is %s %s, expected %s", name, bits(value, width), when, bits(want, width)));
  endfunction

  function automatic void expect_known(int index, string name, int width, logic [63:0] value);
    logic [63:0] mask = (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
    checks++;
    if ($isunknown(value & mask))
      record(index, name, $sformatf("%s is %s after reset", name, bits(value, width)));
  endfunction

  // Ports, instance, drivers and check lists of the unit under test
  `include "etn_gate_unit_ports.svh"

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Inputs change on the falling edge. Outputs are checked a quarter period
  // later, so a change of rst_n or an input has passed through the gates.
  task automatic settle();
    #(PeriodNs / 4.0);
  endtask

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    cycle++;
  endtask

  initial begin
    for (int i = 0; i < MaxOutputs; i++) begin
      fail_count[i] = 0;
      first_fail[i] = -1;
    end
    rst_n = 1'b0;
    drive_unknown();

    // Reset from X. Cycle 0 is checked before the first rising edge, while
    // every flop is still X.
    repeat (ResetCycles) begin
      settle();
      check_reset();
      if (cycle == ResetCycles - 1) note_reset_unknown();
      next_cycle();
    end

    // Idle after reset
    rst_n = 1'b1;
    drive_idle();
    repeat (IdleCycles) begin
      settle();
      check_after();
      next_cycle();
    end
    note_data_unknown();

    // Result
    for (int i = 0; i < MaxOutputs; i++) begin
      if (fail_count[i] > 0)
        $display(
            "FAIL output %s: first at cycle %0d, %0d failing checks",
            fail_name[i],
            first_fail[i],
            fail_count[i]
        );
    end
    if (ControlCount == 0)
      $display("etn_gate_unit_tb: NO CHECK, %s has no control output, %0d cycles", UnitName, cycle);
    else if (failures == 0)
      $display("etn_gate_unit_tb: PASS, %s, %0d checks in %0d cycles", UnitName, checks, cycle);
    else
      $display(
          "etn_gate_unit_tb: FAIL, %s, %0d of %0d checks failed in %0d cycles",
          UnitName,
          failures,
          checks,
          cycle
      );
    $finish;
  end

  // Watchdog
  initial begin
    #(PeriodNs * (ResetCycles + IdleCycles + 20));
    $display("etn_gate_unit_tb: FAIL, watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule : etn_gate_unit_tb
