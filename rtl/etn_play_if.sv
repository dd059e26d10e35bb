// =============================================================================
// etn_play_if.sv : playback lines into the event input
// =============================================================================

interface etn_play_if;
  import etn_pkg::*;

  // event input to playback, cycle 0 of a crossing
  logic                          start;
  logic                          take;

  // playback to event input, one beat from one of two line buffer banks
  logic                          source;
  logic                          line_ok;
  logic [       1:0]             bank;
  logic [BEAT_W-1:0]             beat;
  logic [       1:0][WORD_W-1:0] data;

  modport src(
      input start,
      input take,
      output source,
      output line_ok,
      output bank,
      output beat,
      output data
  );

  modport dst(
      output start,
      output take,
      input source,
      input line_ok,
      input bank,
      input beat,
      input data
  );
endinterface : etn_play_if
