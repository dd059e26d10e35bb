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

  // spy control
  logic                                     spy_en;
  logic                                     spy_score;
  logic                                     spy_park_mode;
  logic        [            AXI_ADDR_W-1:0] spy_base;
  logic        [            AXI_ADDR_W-1:0] spy_stride;
  logic        [         FRAME_LINES_W-1:0] spy_lines;
  logic        [         FRAME_COUNT_W-1:0] spy_frames;
  logic        [         FRAME_STORE_W-1:0] spy_park;
  logic        [            AXI_ADDR_W-1:0] spy_stat_base;

  // spy status and events
  logic        [                      31:0] spy_frame;
  logic                                     spy_busy;
  logic                                     spy_skip;
  logic                                     spy_start;
  logic                                     spy_done;
  logic                                     spy_err;

  // playback control
  logic                                     play_en;
  logic                                     play_park_mode;
  logic        [            AXI_ADDR_W-1:0] play_base;
  logic        [            AXI_ADDR_W-1:0] play_stride;
  logic        [         FRAME_LINES_W-1:0] play_lines;
  logic        [         FRAME_COUNT_W-1:0] play_frames;
  logic        [         FRAME_STORE_W-1:0] play_park;

  // playback status and events
  logic        [                      31:0] play_frame;
  logic                                     play_src;
  logic                                     play_busy;
  logic                                     play_miss;
  logic                                     play_start;
  logic                                     play_done;
  logic                                     play_err;

  // scrub control and step counts
  logic                                     scrub_en;
  logic        [                  BX_W-1:0] scrub_first;
  logic        [                  BX_W-1:0] scrub_last;
  logic        [    MODEL_BANKS*STEP_W-1:0] scrub_step;

  // parity injection of the next load, taken in the write cycle of its LOAD
  logic                                     inject_arm;
  logic        [            INJ_WORD_W-1:0] inject_word;
  logic        [          ENGINE_GROUP-1:0] inject_lanes;
  logic                                     inject_take;

  // Parity failure and completed pass of a crossing, decided in its cycle
  // T_SCORE and presented in the cycle after
  logic                                     perr_valid;
  logic        [           MAX_CLASSES-1:0] perr_classes;
  logic                                     perr_bank;
  logic                                     perr_scrub;
  logic        [                STEP_W-1:0] perr_step;
  logic        [                  BX_W-1:0] perr_bx;
  logic        [                      15:0] perr_orbit;
  logic                                     pass_done;
  logic                                     pass_bank;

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
      input trig_bits,
      output spy_en,
      output spy_score,
      output spy_park_mode,
      output spy_base,
      output spy_stride,
      output spy_lines,
      output spy_frames,
      output spy_park,
      output spy_stat_base,
      input spy_frame,
      input spy_busy,
      input spy_skip,
      input spy_start,
      input spy_done,
      input spy_err,
      output play_en,
      output play_park_mode,
      output play_base,
      output play_stride,
      output play_lines,
      output play_frames,
      output play_park,
      input play_frame,
      input play_src,
      input play_busy,
      input play_miss,
      input play_start,
      input play_done,
      input play_err,
      output scrub_en,
      output scrub_first,
      output scrub_last,
      input scrub_step,
      output inject_arm,
      output inject_word,
      output inject_lanes,
      input inject_take,
      input perr_valid,
      input perr_classes,
      input perr_bank,
      input perr_scrub,
      input perr_step,
      input perr_bx,
      input perr_orbit,
      input pass_done,
      input pass_bank
  );

  modport event_in(
      input run,
      input orbit_len,
      input abort_req,
      input load_busy,
      output locked,
      output bx,
      output orbit,
      output err_short,
      output err_long,
      output err_late,
      output err_missing,
      output err_extra,
      output err_stray,
      output err_orbit,
      input scrub_en,
      input scrub_first,
      input scrub_last,
      output scrub_step
  );

  modport decision(
      input prescale,
      input prescale_wr,
      input model_ok,
      output perr_valid,
      output perr_classes,
      output perr_bank,
      output perr_scrub,
      output perr_step,
      output perr_bx,
      output perr_orbit,
      output pass_done,
      output pass_bank
  );

  modport loader(
      input model_base,
      input model_len,
      input model_line,
      input model_stride,
      input load_req,
      input abort_req,
      input inject_arm,
      input inject_word,
      input inject_lanes,
      output inject_take,
      output model_ok,
      output load_busy,
      output load_drain,
      output load_cause,
      output load_done,
      output load_err,
      output model_crc
  );

  modport seq(output trig_valid, output trig_bits);

  modport spy(
      input spy_en,
      input spy_score,
      input spy_park_mode,
      input spy_base,
      input spy_stride,
      input spy_lines,
      input spy_frames,
      input spy_park,
      input spy_stat_base,
      output spy_frame,
      output spy_busy,
      output spy_skip,
      output spy_start,
      output spy_done,
      output spy_err
  );

  modport playback(
      input play_en,
      input play_park_mode,
      input play_base,
      input play_stride,
      input play_lines,
      input play_frames,
      input play_park,
      output play_frame,
      output play_src,
      output play_busy,
      output play_miss,
      output play_start,
      output play_done,
      output play_err
  );
endinterface : etn_csr_if
