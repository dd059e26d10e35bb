// =============================================================================
// etn_load_if.sv : loader row-write bus to every table
// =============================================================================

interface etn_load_if;
  import etn_pkg::*;

  logic                      we;
  img_section_e              section;
  logic         [       2:0] index;
  logic                      group;
  logic         [ ROW_W-1:0] row;
  logic         [WORD_W-1:0] data;

  // target model bank, held for the whole load
  logic                      bank;

  // one queued cut row written into its step RAM
  logic                      cut_free;

  modport src(
      output we,
      output section,
      output index,
      output group,
      output row,
      output data,
      output bank,
      input cut_free
  );
  modport dst(input we, input section, input index, input group, input row, input data, input bank);
  modport cut(
      input we,
      input section,
      input index,
      input group,
      input row,
      input data,
      input bank,
      output cut_free
  );
endinterface : etn_load_if
