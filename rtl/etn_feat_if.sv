// =============================================================================
// etn_feat_if.sv : event beats from the event buffer
// =============================================================================

interface etn_feat_if;
  import etn_pkg::*;

  logic              valid;
  logic [BEAT_W-1:0] beat;
  logic              last;
  logic [WORD_W-1:0] data;
  logic [ TAG_W-1:0] tag;
  logic [BANK_W-1:0] bank;
  logic              model_bank;
  logic              scrub;
  logic [STEP_W-1:0] step;
  logic              lead;

  modport src(
      output valid,
      output beat,
      output last,
      output data,
      output tag,
      output bank,
      output model_bank,
      output scrub,
      output step,
      output lead
  );
  modport dst(
      input valid,
      input beat,
      input last,
      input data,
      input tag,
      input bank,
      input model_bank,
      input scrub,
      input step,
      input lead
  );
endinterface : etn_feat_if
