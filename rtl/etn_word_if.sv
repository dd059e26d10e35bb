// =============================================================================
// etn_word_if.sv : trigger word with its crossing tag
// =============================================================================

interface etn_word_if;
  import etn_pkg::*;

  logic              valid;
  logic [ TAG_W-1:0] tag;
  logic [WORD_W-1:0] word;

  modport src(output valid, output tag, output word);
  modport dst(input valid, input tag, input word);
endinterface : etn_word_if
