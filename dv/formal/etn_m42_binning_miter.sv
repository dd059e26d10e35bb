// =============================================================================
// etn_m42_binning_miter.sv : binning against itself, bank free without write
// =============================================================================

// Part (b) of the m42 proof for etn_binning, the reader of load.bank through
// its cut row queue. Two copies get the same feature and row-write ports,
// except that their load.bank inputs are free and may differ while load.we is
// low. Every output and every register of the two copies is equal in every
// cycle, and every RAM pair keeps the pin rules of the RAM lemma.
`include "etn_m42_pair.svh"

module etn_m42_binning_miter
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES
) (
    input logic rst_n,

    // feature port
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic              feat_last,
    input logic [WORD_W-1:0] feat_data,
    input logic [ TAG_W-1:0] feat_tag,
    input logic [BANK_W-1:0] feat_bank,
    input logic              feat_model_bank,
    input logic              feat_lead,
    input logic              feat_scrub,
    input logic [STEP_W-1:0] feat_step,

    // row-write port, and a free target bank for the second copy
    input logic              load_we,
    input logic [       2:0] load_section,
    input logic [       2:0] load_index,
    input logic              load_group,
    input logic [ ROW_W-1:0] load_row,
    input logic [WORD_W-1:0] load_data,
    input logic              bank_first,
    input logic              bank_free
);

  localparam int BeatW = $clog2(beats_of(FEATURES));

  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_feat_if feat ();
  etn_load_if load_first ();
  etn_load_if load_second ();
  etn_bin_if bin_first ();
  etn_bin_if bin_second ();

  assign feat.valid          = feat_valid;
  assign feat.beat           = feat_beat;
  assign feat.last           = feat_last;
  assign feat.data           = feat_data;
  assign feat.tag            = feat_tag;
  assign feat.bank           = feat_bank;
  assign feat.model_bank     = feat_model_bank;
  assign feat.lead           = feat_lead;
  assign feat.scrub          = feat_scrub;
  assign feat.step           = feat_step;

  assign load_first.we       = load_we;
  assign load_first.section  = img_section_e'(load_section);
  assign load_first.index    = load_index;
  assign load_first.group    = load_group;
  assign load_first.row      = load_row;
  assign load_first.data     = load_data;
  assign load_first.bank     = bank_first;
  assign load_second.we      = load_we;
  assign load_second.section = img_section_e'(load_section);
  assign load_second.index   = load_index;
  assign load_second.group   = load_group;
  assign load_second.row     = load_row;
  assign load_second.data    = load_data;

  // The second copy takes the bank of the first while load.we is high, as
  // the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  assign load_second.bank    = load_we ? bank_first : bank_free;

  etn_binning #(
      .FEATURES(FEATURES)
  ) u_first (
      .clk   (clk),
      .rst_n (rst_n),
      .feat  (feat.dst),
      .load  (load_first.cut),
      .bin_wr(bin_first.src)
  );

  etn_binning #(
      .FEATURES(FEATURES)
  ) u_second (
      .clk   (clk),
      .rst_n (rst_n),
      .feat  (feat.dst),
      .load  (load_second.cut),
      .bin_wr(bin_second.src)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (bin_first.valid == bin_second.valid);
    assert (bin_first.beat == bin_second.beat);
    assert (bin_first.values == bin_second.values);
    assert (bin_first.tag == bin_second.tag);
    assert (bin_first.bank == bin_second.bank);
    assert (bin_first.model_bank == bin_second.model_bank);
    assert (bin_first.scrub == bin_second.scrub);
    assert (bin_first.step == bin_second.step);
    assert (load_first.cut_free == load_second.cut_free);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state, and equal state in every cycle
  // ---------------------------------------------------------------------------
  // The RAMs are paired, and the RAM lemma gives their words and read data
  logic             same_state;
  logic [LANES-1:0] same_lane;

  assign same_state = (u_first.stage_valid == u_second.stage_valid) &&
      (u_first.stage_beat == u_second.stage_beat) && (u_first.stage_tag == u_second.stage_tag) &&
      (u_first.stage_bank == u_second.stage_bank) &&
      (u_first.stage_model_bank == u_second.stage_model_bank) &&
      (u_first.stage_scrub == u_second.stage_scrub) &&
      (u_first.stage_step == u_second.stage_step) &&
      (u_first.cut_free_q == u_second.cut_free_q) &&
      (u_first.u_queue.write_ptr == u_second.u_queue.write_ptr) &&
      (u_first.u_queue.read_ptr == u_second.u_queue.read_ptr) &&
      (u_first.u_queue.head_valid == u_second.u_queue.head_valid) && (same_lane == '1);

  `M42_PAIR_1R1W(u_first.u_queue.u_rows, u_second.u_queue.u_rows)

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    logic [CUT_STEPS-1:0] same_step;

    for (genvar j = 0; j < CUT_STEPS; j++) begin : g_step
      `M42_PAIR_SP(u_first.g_lane[i].u_lane.g_step[j].u_cuts,
                   u_second.g_lane[i].u_lane.g_step[j].u_cuts)

      if (j == 0) begin : g_head
        assign same_step[j] = 1'b1;
      end else begin : g_tail
        assign same_step[j] =
            (u_first.g_lane[i].u_lane.g_step[j].g_tail.value_q
            == u_second.g_lane[i].u_lane.g_step[j].g_tail.value_q) &&
            (u_first.g_lane[i].u_lane.g_step[j].g_tail.prefix_q
            == u_second.g_lane[i].u_lane.g_step[j].g_tail.prefix_q);
      end
    end

    assign same_lane[i] = (same_step == '1);
  end

  always_comb begin
    if (first) assume (same_state);
    assert (same_state);
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // differed is a formal initial value and marks a trace in which the two
  // banks differed without a write
  logic differed = 1'b0;

  always_ff @(posedge clk) begin
    if (!load_we && bank_first != bank_free) differed <= 1'b1;
  end

  always_comb begin
    if (!first) cover (differed && u_first.cut_write != '0);
  end

endmodule : etn_m42_binning_miter
