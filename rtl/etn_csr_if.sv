// =============================================================================
// etn_csr_if.sv : register fields, status and event pulses
// =============================================================================

interface etn_csr_if;
  import etn_pkg::*;

  // control from the registers
  logic                                     run;
  logic        [                  BX_W-1:0] orbit_len;
  logic        [MAX_CLASSES*PRESCALE_W-1:0] prescale;
  logic        [           MAX_CLASSES-1:0] prescale_wr;
  logic        [            AXI_ADDR_W-1:0] model_base;
  logic        [                      31:0] model_len;
  logic        [                      31:0] model_line;
  logic        [                      31:0] model_stride;
  logic                                     load_req;
  logic                                     abort_req;

  // loader status
  logic                                     model_ok;
  logic                                     load_busy;
  logic                                     load_drain;
  load_cause_e                              load_cause;
  logic                                     load_done;
  logic                                     load_err;
  logic        [                      31:0] model_crc;

  // timebase and input status
  logic                                     locked;
  logic        [                  BX_W-1:0] bx;
  logic        [               ORBIT_W-1:0] orbit;
  logic                                     err_short;
  logic                                     err_long;
  logic                                     err_late;
  logic                                     err_missing;
  logic                                     err_extra;
  logic                                     err_stray;
  logic                                     err_orbit;

  // released words for the rate counters
  logic                                     trig_valid;
  logic        [           MAX_CLASSES-1:0] trig_bits;

  modport regs(
      output run,
      output orbit_len,
      output prescale,
      output prescale_wr,
      output model_base,
      output model_len,
      output model_line,
      output model_stride,
      output load_req,
      output abort_req,
      input model_ok,
      input load_busy,
      input load_drain,
      input load_cause,
      input load_done,
      input load_err,
      input model_crc,
      input locked,
      input bx,
      input orbit,
      input err_short,
      input err_long,
      input err_late,
      input err_missing,
      input err_extra,
      input err_stray,
      input err_orbit,
      input trig_valid,
      input trig_bits
  );

  modport event_in(
      input run,
      input orbit_len,
      output locked,
      output bx,
      output orbit,
      output err_short,
      output err_long,
      output err_late,
      output err_missing,
      output err_extra,
      output err_stray,
      output err_orbit
  );

  modport decision(input prescale, input prescale_wr, input model_ok);

  modport loader(
      input model_base,
      input model_len,
      input model_line,
      input model_stride,
      input load_req,
      input abort_req,
      output model_ok,
      output load_busy,
      output load_drain,
      output load_cause,
      output load_done,
      output load_err,
      output model_crc
  );

  modport seq(output trig_valid, output trig_bits);
endinterface : etn_csr_if
