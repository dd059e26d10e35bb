// =============================================================================
// etn_score_if.sv : final class scores, once a crossing
// =============================================================================

interface etn_score_if;
  import etn_pkg::*;

  logic                           valid;
  logic [              TAG_W-1:0] tag;
  logic [MAX_CLASSES*SCORE_W-1:0] scores;

  modport src(output valid, output tag, output scores);
  modport dst(input valid, input tag, input scores);
endinterface : etn_score_if
