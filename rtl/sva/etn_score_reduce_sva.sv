// =============================================================================
// etn_score_reduce_sva.sv : slot order, score timing and failure checks
// =============================================================================

module etn_score_reduce_sva
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           leaf_valid,
    input logic         [     SLOT_W-1:0] leaf_slot,
    input logic         [      TAG_W-1:0] leaf_tag,
    input logic                           leaf_bank,
    input logic         [    ENGINES-1:0] leaf_fails,
    input logic         [    CLASS_W-1:0] slot_class,
    input logic                           load_we,
    input img_section_e                   load_section,
    input logic                           load_bank,
    input logic                           score_valid,
    input logic         [      TAG_W-1:0] score_tag,
    input logic         [MAX_CLASSES-1:0] score_perr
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
  logic              prev_bank;

  // The valid copy is reset with the leaf port, so that it never shows a
  // slot from before a reset of one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) prev_valid <= 1'b0;
    else prev_valid <= leaf_valid;
  end

  always_ff @(posedge clk) begin
    prev_slot <= leaf_slot;
    prev_tag  <= leaf_tag;
    prev_bank <= leaf_bank;
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> leaf_slot < SLOT_W'(SLOTS));

  a_slot_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid && leaf_slot != '0 && settled
      |-> prev_valid && prev_slot == leaf_slot - 1'b1 && prev_tag == leaf_tag);

  a_slot_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid && leaf_slot != '0 && prev_valid |-> leaf_bank == prev_bank);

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

  // ---------------------------------------------------------------------------
  // Constants of a bank unchanged while its crossing is summed
  // ---------------------------------------------------------------------------
  localparam int Stages = add_stages(ENGINES);

  logic [Stages:0] stage_valid;
  logic [Stages:0] stage_bank;
  logic [Stages:0] stage_hit;
  logic            const_we;

  assign stage_valid[0] = leaf_valid;
  assign stage_bank[0] = leaf_bank;
  assign const_we = load_we && (load_section == SEC_CONST0 || load_section == SEC_CONST1);

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid[Stages:1] <= '0;
    else stage_valid[Stages:1] <= stage_valid[Stages-1:0];
    stage_bank[Stages:1] <= stage_bank[Stages-1:0];
  end

  for (genvar k = 0; k <= Stages; k++) begin : g_stage
    assign stage_hit[k] = stage_valid[k] && (stage_bank[k] == load_bank);
  end

  a_constants_apart :
  assert property (@(posedge clk) disable iff (!rst_n) const_we |-> stage_hit == '0);

  a_score_time :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> score_valid == start_line[Latency-1]);

  a_score_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && score_valid |-> score_tag == tag_line[Latency-1]);

  // ---------------------------------------------------------------------------
  // Failure per class
  // ---------------------------------------------------------------------------
  // The failures of a crossing are gathered here by the class of each slot,
  // one cycle after the leaves, where the class map has been read. A class
  // at or above CLASSES never reports a failure.
  logic                   fail_q;
  logic                   fail_valid_q;
  logic                   fail_first_q;
  logic                   fail_last_q;
  logic [MAX_CLASSES-1:0] fail_hit;
  logic [MAX_CLASSES-1:0] fail_gather;
  logic [MAX_CLASSES-1:0] fail_expected;

  always_ff @(posedge clk) begin
    fail_q       <= |leaf_fails;
    fail_valid_q <= rst_n && leaf_valid;
    fail_first_q <= leaf_slot == '0;
    fail_last_q  <= leaf_slot == SLOT_W'(SLOTS - 1);
  end

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      fail_hit[c] = c < CLASSES && fail_q && slot_class == CLASS_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (fail_valid_q) begin
      fail_gather <= (fail_first_q ? '0 : fail_gather) | fail_hit;
      if (fail_last_q) fail_expected <= (fail_first_q ? '0 : fail_gather) | fail_hit;
    end
  end

  a_score_perr :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && score_valid |-> score_perr == fail_expected);

endmodule : etn_score_reduce_sva

bind etn_score_reduce etn_score_reduce_sva #(
    .ENGINES(ENGINES),
    .CLASSES(CLASSES)
) u_etn_score_reduce_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .leaf_valid  (leaf.valid),
    .leaf_slot   (leaf.slot),
    .leaf_tag    (leaf.tag),
    .leaf_bank   (leaf.model_bank),
    .leaf_fails  (leaf.fails),
    .slot_class  (slot_class),
    .load_we     (load.we),
    .load_section(load.section),
    .load_bank   (load.bank),
    .score_valid (score.valid),
    .score_tag   (score.tag),
    .score_perr  (score.perr)
);
