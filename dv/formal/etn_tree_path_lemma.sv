// =============================================================================
// etn_tree_path_lemma.sv : bracketed bin against every cut of a sorted list
// =============================================================================

// No design unit is read here. The free list is scanned once upward and once
// downward, one cut a cycle, so that every induction step compares fixed
// positions and uses one pair of adjacent cuts. With c[b-1] < x <= c[b] the
// two properties give bin b <= k exactly when x <= c[k], for every k.
module etn_tree_path_lemma
  import etn_pkg::*;
(
    input logic clk
);

  localparam int Cuts = (1 << CUT_STEPS) - 1;
  localparam int Last = Cuts - 1;
  localparam logic [BIN_W-1:0] Pad = BIN_W'(Cuts);
  localparam logic [BIN_W-1:0] LastCut = BIN_W'(Last);

  // ---------------------------------------------------------------------------
  // Free feature and bin, held from a free start
  // ---------------------------------------------------------------------------
  logic [FEAT_W-1:0] value;
  logic [ BIN_W-1:0] bin;

  always_ff @(posedge clk) begin
    value <= value;
    bin   <= bin;
  end

  // ---------------------------------------------------------------------------
  // Scans
  // ---------------------------------------------------------------------------
  // up[0] holds c[rising] and down[Last] holds c[falling]. Both start as the
  // same free list.
  logic                        first = 1'b1;
  logic [BIN_W-1:0]            rising = '0;
  logic [BIN_W-1:0]            falling = LastCut;
  logic [ Cuts-1:0][CUT_W-1:0] up;
  logic [ Cuts-1:0][CUT_W-1:0] down;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (rising != LastCut) begin
      rising <= rising + 1'b1;
      for (int i = 0; i < Last; i++) up[i] <= up[i+1];
    end
    if (falling != '0) begin
      falling <= falling - 1'b1;
      for (int i = 0; i < Last; i++) down[i+1] <= down[i];
    end
  end

  // Sorted list and bracketed bin, stated where the cuts pass position 0
  always_comb begin
    if (first) assume (up == down);
    if (rising != LastCut) assume ($signed(up[0]) <= $signed(up[1]));
    if (falling != '0) assume ($signed(down[Last-1]) <= $signed(down[Last]));
    if (rising == bin) assume ($signed(value) <= $signed(up[0]));
    if (rising + 1'b1 == bin) assume ($signed(up[0]) < $signed(value));
    if (falling == bin) assume ($signed(value) <= $signed(down[Last]));
    if (falling + 1'b1 == bin) assume ($signed(down[Last]) < $signed(value));
  end

  // ---------------------------------------------------------------------------
  // Every cut against the bin
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (rising < bin || $signed(value) <= $signed(up[0]));
    assert (falling >= bin || $signed(down[Last]) < $signed(value));
  end

endmodule : etn_tree_path_lemma
