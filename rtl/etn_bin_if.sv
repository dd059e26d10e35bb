// =============================================================================
// etn_bin_if.sv : bin writes from binning into the banks
// =============================================================================

interface etn_bin_if;
  import etn_pkg::*;

  logic                   valid;
  logic [     BEAT_W-1:0] beat;
  logic [LANES*BIN_W-1:0] values;
  logic [      TAG_W-1:0] tag;
  logic [     BANK_W-1:0] bank;
  logic                   model_bank;
  logic                   scrub;
  logic [     STEP_W-1:0] step;

  modport src(
      output valid,
      output beat,
      output values,
      output tag,
      output bank,
      output model_bank,
      output scrub,
      output step
  );
  modport dst(
      input valid,
      input beat,
      input values,
      input tag,
      input bank,
      input model_bank,
      input scrub,
      input step
  );
endinterface : etn_bin_if
