// =============================================================================
// etn_tree_path_check.sv : bin search and level compare against free tables
// =============================================================================

// CHECK 0 proves that the lane bin b of a tracked beat has c[b-1] < x <= c[b]
// for any cut table. CHECK 1 proves the level compare and bin select for any
// node and bins. etn_tree_path_lemma takes the step from the bracket to every
// cut of a sorted list.
module etn_tree_path_check
  import etn_pkg::*;
#(
    parameter  int FEATURES = 16,
    parameter  int CHECK    = 0,
    localparam int Cuts     = (1 << CUT_STEPS) - 1,
    localparam int Beats    = beats_of(FEATURES)
) (
    input logic clk,

    // tracked beat, its step 0 read issued in this cycle
    input logic              mark,
    input logic [BEAT_W-1:0] mark_beat,
    input logic              mark_bank,

    // reads of other beats
    input logic [CUT_STEPS-1:0]             step_read,
    input logic [CUT_STEPS-1:0][BEAT_W-1:0] step_beat,
    input logic [CUT_STEPS-1:0]             step_model_bank,
    input logic [   FEAT_W-1:0]             feature,

    // level inputs
    input logic [FEATURES*BIN_W-1:0] bin_values,
    input logic [        SLOT_W-1:0] slot,
    input logic                      scrub,
    input logic                      scrub_branch
);

  localparam int BeatW = $clog2(Beats);
  localparam int TopAddrW = BeatW + CUT_STEPS;
  localparam int Last = CUT_STEPS - 1;
  localparam int Bracket = 0;
  localparam int Level = 1;
  localparam logic [BIN_W-1:0] Pad = BIN_W'(Cuts);

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  // The tables hold their value from a free start, so the solver takes them as
  // constants.
  logic [MODEL_BANKS-1:0][Beats-1:0][Cuts-1:0][CUT_W-1:0] cuts;
  logic [ NODE_RAM_W-1:0]                                 node;

  always_ff @(posedge clk) begin
    cuts <= cuts;
    node <= node;
  end

  // Row m x 2^(BeatW+j) + b x 2^j + p of step j holds
  // c[p x 2^(7-j) + 2^(6-j) - 1] of beat b in model bank m. A step RAM is
  // told apart by its address width BeatW + j + 1.
  logic [(1<<TopAddrW)*CUT_W-1:0] cut_rows[TopAddrW+1];

  always_comb begin
    for (int a = 0; a <= TopAddrW; a++) cut_rows[a] = '0;
    for (int j = 0; j < CUT_STEPS; j++) begin
      for (int m = 0; m < MODEL_BANKS; m++) begin
        for (int b = 0; b < Beats; b++) begin
          for (int p = 0; p < (1 << j); p++) begin
            cut_rows[BeatW+j+1][((m<<(BeatW+j))+(b<<j)+p)*CUT_W+:CUT_W] =
                cuts[m][b][p*(1<<(CUT_STEPS-j))+(1<<(Last-j))-1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane
  // ---------------------------------------------------------------------------
  // The cut write port is held idle
  logic [CUT_STEPS-1:0]             lane_read;
  logic [CUT_STEPS-1:0][BEAT_W-1:0] lane_beat;
  logic [CUT_STEPS-1:0]             lane_model_bank;
  logic [CUT_STEPS-1:0][   BeatW:0] lane_addr;
  logic [    BIN_W-1:0]             bin;

  // Model bank and beat bits of each step address, as etn_binning selects
  // them for a read
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_addr
    assign lane_addr[j] = {lane_model_bank[j], lane_beat[j][BeatW-1:0]};
  end

  etn_bin_lane #(
      .FEATURES(FEATURES)
  ) u_lane (
      .clk        (clk),
      .cut_write  ('0),
      .cut_path   ('0),
      .cut_value  ('0),
      .step_enable(lane_read),
      .step_addr  (lane_addr),
      .feature    (feature),
      .bin        (bin)
  );

  // ---------------------------------------------------------------------------
  // Tracked beat
  // ---------------------------------------------------------------------------
  // Bit j of track marks the cycle in which step j of the tracked beat
  // compares. One beat is tracked at a time.
  logic              first = 1'b1;
  logic [    Last:0] track = '0;
  logic [BEAT_W-1:0] beat_q;
  logic              bank_q;
  logic [FEAT_W-1:0] value_q;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    track <= {track[Last-1:0], mark};
    if (mark) beat_q <= mark_beat;
    if (mark) bank_q <= mark_bank;
    if (track[0]) value_q <= feature;
  end

  // Reads of the tracked beat follow the binning schedule, and every other
  // read is free.
  always_comb begin
    lane_read       = step_read;
    lane_beat       = step_beat;
    lane_model_bank = step_model_bank;
    if (mark) begin
      lane_read[0]       = 1'b1;
      lane_beat[0]       = mark_beat;
      lane_model_bank[0] = mark_bank;
    end
    for (int j = 1; j < CUT_STEPS; j++) begin
      if (track[j-1]) begin
        lane_read[j]       = 1'b1;
        lane_beat[j]       = beat_q;
        lane_model_bank[j] = bank_q;
      end
    end
  end

  always_comb begin
    assume (!mark || track == '0);
    assume (mark_beat <= BEAT_W'(Beats - 1));
  end

  // ---------------------------------------------------------------------------
  // Bracket
  // ---------------------------------------------------------------------------
  logic [BIN_W-1:0] below_bin;
  logic [CUT_W-1:0] cut_above;
  logic [CUT_W-1:0] cut_below;

  assign below_bin = bin - 1'b1;
  assign cut_above = cuts[bank_q][beat_q][(bin==Pad)?'0 : bin];
  assign cut_below = cuts[bank_q][beat_q][(bin=='0)?'0 : below_bin];

  always_comb begin
    if (CHECK == Bracket && !first && track[Last]) begin
      assert (bin == Pad || $signed(value_q) <= $signed(cut_above));
      assert (bin == '0 || $signed(cut_below) < $signed(value_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Level compare
  // ---------------------------------------------------------------------------
  logic [FIDX_W-1:0] fidx;
  logic [ BIN_W-1:0] node_cut;
  logic [ BIN_W-1:0] picked;
  logic [       0:0] branch;
  logic              left;

  assign fidx     = node[NODE_W-1:BIN_W];
  assign node_cut = node[BIN_W-1:0];

  etn_tree_level #(
      .FEATURES(FEATURES),
      .LEVEL   (0)
  ) u_level (
      .clk         (clk),
      .read        (1'b1),
      .slot        (slot),
      .path        (1'b0),
      .read_bank   (1'b0),
      .bin_values  (bin_values),
      .scrub       (scrub),
      .scrub_branch(scrub_branch),
      .path_next   (branch),
      .fail_in     (1'b0),
      .fail_out    (),
      .load_we     (1'b0),
      .load_bank   (1'b0),
      .load_row    ('0),
      .load_data   ('0),
      .ram_write   ('0),
      .ram_read    ('0)
  );

  always_comb begin
    picked = '0;
    for (int f = 0; f < FEATURES; f++) begin
      if (fidx == FIDX_W'(f)) picked = bin_values[f*BIN_W+:BIN_W];
    end
  end

  // A feature index at or above FEATURES reads bin 0, and ties go left. A
  // scrub crossing takes its forced branch whatever the node holds.
  assign left = (int'(fidx) >= FEATURES) || (picked <= node_cut);

  always_comb begin
    assume (slot < SLOT_W'(SLOTS));
    if (CHECK == Level && !first) begin
      assert (branch[0] == (scrub ? scrub_branch : !left));
    end
  end

endmodule : etn_tree_path_check
