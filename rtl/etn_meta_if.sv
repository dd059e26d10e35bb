// =============================================================================
// etn_meta_if.sv : per-crossing labels for the decision
// =============================================================================

interface etn_meta_if;
  import etn_pkg::*;

  logic                   valid;
  logic       [TAG_W-1:0] tag;
  xing_meta_t             meta;

  modport src(output valid, output tag, output meta);
  modport dst(input valid, input tag, input meta);
endinterface : etn_meta_if
