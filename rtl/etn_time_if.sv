// =============================================================================
// etn_time_if.sv : timebase broadcast from the event input
// =============================================================================

interface etn_time_if;
  import etn_pkg::*;

  logic               locked;
  logic [PHASE_W-1:0] phase;
  logic [  TAG_W-1:0] xseq;
  logic [ BANK_W-1:0] bank;
  logic [  AGE_W-1:0] age;

  modport src(output locked, output phase, output xseq, output bank, output age);
  modport dst(input locked, input phase, input xseq, input bank, input age);
endinterface : etn_time_if
