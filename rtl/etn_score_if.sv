// =============================================================================
// etn_score_if.sv : final class scores, once a crossing
// =============================================================================

interface etn_score_if;
  import etn_pkg::*;

  logic                           valid;
  logic [              TAG_W-1:0] tag;
  logic [MAX_CLASSES*SCORE_W-1:0] scores;
  logic [        MAX_CLASSES-1:0] perr;

  modport src(output valid, output tag, output scores, output perr);
  modport dst(input valid, input tag, input scores, input perr);
endinterface : etn_score_if
