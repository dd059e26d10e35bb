// =============================================================================
// etn_score_reduce_sva.sv : slot order and score timing checks
// =============================================================================

module etn_score_reduce_sva
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES
) (
    input logic              clk,
    input logic              rst_n,
    input logic              leaf_valid,
    input logic [SLOT_W-1:0] leaf_slot,
    input logic [ TAG_W-1:0] leaf_tag,
    input logic              score_valid,
    input logic [ TAG_W-1:0] score_tag
);

  localparam int Latency = SLOTS + add_stages(ENGINES);
  localparam int SettleW = $clog2(Latency + 1);

  // ---------------------------------------------------------------------------
  // History depth after reset
  // ---------------------------------------------------------------------------
  logic [SettleW-1:0] settle;
  logic               settled;

  assign settled = (settle == SettleW'(Latency));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (!settled) begin
      settle <= settle + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot order
  // ---------------------------------------------------------------------------
  logic              prev_valid;
  logic [SLOT_W-1:0] prev_slot;
  logic [ TAG_W-1:0] prev_tag;

  always_ff @(posedge clk) begin
    prev_valid <= leaf_valid;
    prev_slot  <= leaf_slot;
    prev_tag   <= leaf_tag;
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> leaf_slot < SLOT_W'(SLOTS));

  a_slot_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid && leaf_slot != '0 && settled
      |-> prev_valid && prev_slot == leaf_slot - 1'b1 && prev_tag == leaf_tag);

  a_slot_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_valid && prev_slot != SLOT_W'(SLOTS - 1) && settled
      |-> leaf_valid && leaf_slot == prev_slot + 1'b1);

  // ---------------------------------------------------------------------------
  // One score per crossing
  // ---------------------------------------------------------------------------
  logic [Latency-1:0] start_line;
  logic [  TAG_W-1:0] tag_line   [Latency];

  always_ff @(posedge clk) begin
    start_line  <= {start_line[Latency-2:0], leaf_valid && leaf_slot == '0};
    tag_line[0] <= leaf_tag;
    for (int k = 1; k < Latency; k++) begin
      tag_line[k] <= tag_line[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf valid shape, the environment of the formal equivalence of m01
  // ---------------------------------------------------------------------------
  a_leaf_reset :
  assert property (@(posedge clk) !rst_n |=> !leaf_valid);

  a_leaf_held :
  assert property (@(posedge clk) rst_n && leaf_valid |=> leaf_valid);

  a_leaf_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !leaf_valid |-> leaf_slot == '0);

  a_leaf_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid && !prev_valid |-> leaf_slot == '0);

  a_score_time :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> score_valid == start_line[Latency-1]);

  a_score_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && score_valid |-> score_tag == tag_line[Latency-1]);

endmodule : etn_score_reduce_sva

bind etn_score_reduce etn_score_reduce_sva #(
    .ENGINES(ENGINES)
) u_etn_score_reduce_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .leaf_valid (leaf.valid),
    .leaf_slot  (leaf.slot),
    .leaf_tag   (leaf.tag),
    .score_valid(score.valid),
    .score_tag  (score.tag)
);
