// =============================================================================
// etn_m42_reduce_miter.sv : score reduce against itself, bank free without write
// =============================================================================

// Part (b) of the m42 proof for etn_score_reduce, the reader of load.bank in
// the write and read ports of its base and class map RAMs. Two copies get the
// same leaf and row-write ports, except that their load.bank inputs are free
// and may differ while load.we is low. Every output and every register of the
// two copies is equal in every cycle, and each RAM pair keeps the pin rules
// of the RAM lemma.
`include "etn_m42_pair.svh"

module etn_m42_reduce_miter
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic                          rst_n,
    input logic                          leaf_valid,
    input logic [            SLOT_W-1:0] leaf_slot,
    input logic [             TAG_W-1:0] leaf_tag,
    input logic [MAX_ENGINES*LEAF_W-1:0] leaves,
    input logic                          leaf_bank,
    input logic [       MAX_ENGINES-1:0] leaf_fails,
    input logic                          load_we,
    input logic [                   2:0] load_section,
    input logic [                   2:0] load_index,
    input logic                          load_group,
    input logic [             ROW_W-1:0] load_row,
    input logic [            WORD_W-1:0] load_data,
    input logic                          bank_first,
    input logic                          bank_free
);

  localparam int Stages = add_stages(ENGINES);

  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_leaf_if #(.ENGINES(ENGINES)) leaf ();
  etn_load_if load_first ();
  etn_load_if load_second ();
  etn_score_if score_first ();
  etn_score_if score_second ();

  assign leaf.valid          = leaf_valid;
  assign leaf.slot           = leaf_slot;
  assign leaf.tag            = leaf_tag;
  assign leaf.leaves         = leaves[ENGINES*LEAF_W-1:0];
  assign leaf.model_bank     = leaf_bank;
  assign leaf.fails          = leaf_fails[ENGINES-1:0];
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

  etn_score_reduce #(
      .ENGINES(ENGINES),
      .CLASSES(CLASSES)
  ) u_first (
      .clk  (clk),
      .rst_n(rst_n),
      .leaf (leaf.dst),
      .load (load_first.dst),
      .score(score_first.src)
  );

  etn_score_reduce #(
      .ENGINES(ENGINES),
      .CLASSES(CLASSES)
  ) u_second (
      .clk  (clk),
      .rst_n(rst_n),
      .leaf (leaf.dst),
      .load (load_second.dst),
      .score(score_second.src)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (score_first.valid == score_second.valid);
    assert (score_first.tag == score_second.tag);
    assert (score_first.scores == score_second.scores);
    assert (score_first.perr == score_second.perr);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state, and equal state in every cycle
  // ---------------------------------------------------------------------------
  logic [CLASSES-1:0] same_acc;
  logic [ Stages-1:0] same_stage;
  logic               same_state;

  `M42_PAIR_1R1W(u_first.u_base_ram, u_second.u_base_ram)
  `M42_PAIR_1R1W(u_first.u_map_ram, u_second.u_map_ram)

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    assign same_acc[c] = (u_first.g_class[c].g_used.acc == u_second.g_class[c].g_used.acc) &&
        (u_first.g_class[c].g_used.fail == u_second.g_class[c].g_used.fail);
  end

  for (genvar k = 0; k < Stages; k++) begin : g_stage
    assign same_stage[k] = (u_first.pipe_class[k] == u_second.pipe_class[k]) &&
        (u_first.sum_delay[k] == u_second.sum_delay[k]) &&
        (u_first.fail_delay[k] == u_second.fail_delay[k]);
  end

  assign same_state = (same_acc == '1) && (same_stage == '1) &&
      (u_first.slot_q == u_second.slot_q) && (u_first.pipe_first == u_second.pipe_first) &&
      (u_first.pipe_valid == u_second.pipe_valid) && (u_first.pipe_last == u_second.pipe_last) &&
      (u_first.crossing_tag == u_second.crossing_tag) && (u_first.take == u_second.take) &&
      (u_first.keep == u_second.keep) && (u_first.from_acc == u_second.from_acc) &&
      (u_first.restart == u_second.restart) && (u_first.from_base == u_second.from_base) &&
      (score_first.valid == score_second.valid);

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
    if (!first) cover (differed && u_first.base_we);
  end

endmodule : etn_m42_reduce_miter
