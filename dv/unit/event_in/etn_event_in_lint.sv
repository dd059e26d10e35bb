// =============================================================================
// etn_event_in_lint.sv : lint harness for the event input
// =============================================================================

module etn_event_in_lint
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic clk,
    input logic rst_n,
    input logic orbit,

    // event stream
    input logic              s_axis_tvalid,
    input logic [WORD_W-1:0] s_axis_tdata,
    input logic              s_axis_tuser,
    input logic              s_axis_tlast,

    // register fields
    input logic            run,
    input logic [BX_W-1:0] orbit_len,

    // status and error pulses
    output logic               locked,
    output logic [   BX_W-1:0] bx,
    output logic [ORBIT_W-1:0] orbit_count,
    output logic               err_short,
    output logic               err_long,
    output logic               err_late,
    output logic               err_missing,
    output logic               err_extra,
    output logic               err_stray,
    output logic               err_orbit,

    // timebase
    output logic               time_locked,
    output logic [PHASE_W-1:0] time_phase,
    output logic [  TAG_W-1:0] time_xseq,
    output logic [ BANK_W-1:0] time_bank,
    output logic [  AGE_W-1:0] time_age,

    // feature beats
    output logic              feat_valid,
    output logic [BEAT_W-1:0] feat_beat,
    output logic              feat_last,
    output logic [WORD_W-1:0] feat_data,
    output logic [ TAG_W-1:0] feat_tag,
    output logic [BANK_W-1:0] feat_bank,

    // crossing labels
    output logic                   meta_valid,
    output logic       [TAG_W-1:0] meta_tag,
    output xing_meta_t             meta_fields
);

  etn_csr_if csr ();
  etn_time_if timebase ();
  etn_feat_if feat ();
  etn_meta_if xing_meta ();

  assign csr.run       = run;
  assign csr.orbit_len = orbit_len;

  etn_event_in #(
      .FEATURES(FEATURES)
  ) u_event_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .orbit        (orbit),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr          (csr.event_in),
      .timebase     (timebase.src),
      .feat         (feat.src),
      .meta         (xing_meta.src)
  );

  assign locked      = csr.locked;
  assign bx          = csr.bx;
  assign orbit_count = csr.orbit;
  assign err_short   = csr.err_short;
  assign err_long    = csr.err_long;
  assign err_late    = csr.err_late;
  assign err_missing = csr.err_missing;
  assign err_extra   = csr.err_extra;
  assign err_stray   = csr.err_stray;
  assign err_orbit   = csr.err_orbit;

  assign time_locked = timebase.locked;
  assign time_phase  = timebase.phase;
  assign time_xseq   = timebase.xseq;
  assign time_bank   = timebase.bank;
  assign time_age    = timebase.age;

  assign feat_valid  = feat.valid;
  assign feat_beat   = feat.beat;
  assign feat_last   = feat.last;
  assign feat_data   = feat.data;
  assign feat_tag    = feat.tag;
  assign feat_bank   = feat.bank;

  assign meta_valid  = xing_meta.valid;
  assign meta_tag    = xing_meta.tag;
  assign meta_fields = xing_meta.meta;

endmodule : etn_event_in_lint
