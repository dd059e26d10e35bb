// =============================================================================
// etn_m01_reduce_miter.sv : score reduce against its m01 copy
// =============================================================================

module etn_m01_reduce_miter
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
    input logic                          load_bank
);

  localparam int Stages = add_stages(ENGINES);
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS - 1);

  // ---------------------------------------------------------------------------
  // Both versions on one leaf and load port
  // ---------------------------------------------------------------------------
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_leaf_if #(.ENGINES(ENGINES)) leaf ();
  etn_load_if load ();
  etn_score_if score_original ();
  etn_score_if score_mutant ();

  assign leaf.valid      = leaf_valid;
  assign leaf.slot       = leaf_slot;
  assign leaf.tag        = leaf_tag;
  assign leaf.leaves     = leaves[ENGINES*LEAF_W-1:0];
  assign leaf.model_bank = leaf_bank;
  assign leaf.fails      = leaf_fails[ENGINES-1:0];
  assign load.we         = load_we;
  assign load.section    = img_section_e'(load_section);
  assign load.index      = load_index;
  assign load.group      = load_group;
  assign load.row        = load_row;
  assign load.data       = load_data;
  assign load.bank       = load_bank;

  etn_score_reduce #(
      .ENGINES(ENGINES),
      .CLASSES(CLASSES)
  ) u_original (
      .clk  (clk),
      .rst_n(rst_n),
      .leaf (leaf.dst),
      .load (load.dst),
      .score(score_original.src)
  );

  etn_score_reduce_m01 #(
      .ENGINES(ENGINES),
      .CLASSES(CLASSES)
  ) u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .leaf (leaf.dst),
      .load (load.dst),
      .score(score_mutant.src)
  );

  // ---------------------------------------------------------------------------
  // Leaf port rules of the top level
  // ---------------------------------------------------------------------------
  // first is a formal initial value and marks the first cycle of every trace
  logic              first = 1'b1;
  logic              last_rst_n;
  logic              last_valid;
  logic [SLOT_W-1:0] last_slot;
  logic              last_bank;

  always_ff @(posedge clk) begin
    first      <= 1'b0;
    last_rst_n <= rst_n;
    last_valid <= leaf_valid;
    last_slot  <= leaf_slot;
    last_bank  <= leaf_bank;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      // reset clears
      assume (last_rst_n || !leaf_valid);
      // held until reset
      assume (!(last_rst_n && last_valid) || leaf_valid);
      // idle slot
      assume (leaf_valid || leaf_slot == '0);
      // first slot
      assume (!leaf_valid || last_valid || leaf_slot == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (score_original.valid == score_mutant.valid);
    assert (score_original.tag == score_mutant.tag);
    assert (score_original.scores == score_mutant.scores);
    assert (score_original.perr == score_mutant.perr);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state
  // ---------------------------------------------------------------------------
  always_comb begin
    if (first) begin
      assume (score_original.valid == score_mutant.valid);
      assume (u_original.pipe_valid == u_mutant.pipe_valid);
      assume (u_original.pipe_first == u_mutant.pipe_first);
      assume (u_original.pipe_last == u_mutant.pipe_last);
      assume (u_original.slot_q == u_mutant.slot_q);
      assume (u_original.crossing_tag == u_mutant.crossing_tag);
      assume (u_original.take == u_mutant.take);
      assume (u_original.keep == u_mutant.keep);
      assume (u_original.from_acc == u_mutant.from_acc);
      assume (u_original.restart == u_mutant.restart);
      assume (u_original.from_base == u_mutant.from_base);
      assume (u_original.u_base_ram.words == u_mutant.u_base_ram.words);
      assume (u_original.u_base_ram.rdata == u_mutant.u_base_ram.rdata);
      assume (u_original.u_map_ram.words == u_mutant.u_map_ram.words);
      assume (u_original.u_map_ram.rdata == u_mutant.u_map_ram.rdata);
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_init
    always_comb begin
      if (first) begin
        assume (u_original.g_class[c].g_used.acc == u_mutant.g_class[c].g_used.acc);
        assume (u_original.g_class[c].g_used.fail == u_mutant.g_class[c].g_used.fail);
      end
    end
  end

  for (genvar k = 0; k < Stages; k++) begin : g_stage_init
    always_comb begin
      if (first) begin
        if (k > 0) assume (u_original.pipe_class[k] == u_mutant.pipe_class[k]);
        assume (u_original.sum_delay[k] == u_mutant.sum_delay[k]);
        assume (u_original.fail_delay[k] == u_mutant.fail_delay[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction step
  // ---------------------------------------------------------------------------
  // Every register has the same state in both copies, because the fault
  // reaches only the next score valid. The two slot valids of the last stage
  // differ only in the cycle in which the first valid stage reaches the stage
  // before the last, and the last stage then holds an idle slot 0.
  always_comb begin
    assert (u_original.pipe_valid == u_mutant.pipe_valid);
    assert (u_original.pipe_first == u_mutant.pipe_first);
    assert (u_original.pipe_last == u_mutant.pipe_last);
    assert (u_original.slot_q == u_mutant.slot_q);
    assert (u_original.crossing_tag == u_mutant.crossing_tag);
    assert (u_original.take == u_mutant.take);
    assert (u_original.keep == u_mutant.keep);
    assert (u_original.from_acc == u_mutant.from_acc);
    assert (u_original.restart == u_mutant.restart);
    assert (u_original.from_base == u_mutant.from_base);
    assert (u_original.u_base_ram.words == u_mutant.u_base_ram.words);
    assert (u_original.u_base_ram.rdata == u_mutant.u_base_ram.rdata);
    assert (u_original.u_map_ram.words == u_mutant.u_map_ram.words);
    assert (u_original.u_map_ram.rdata == u_mutant.u_map_ram.rdata);
    if (!first) begin
      assert (u_original.pipe_valid[0] == (last_rst_n && last_valid));
      assert (u_original.pipe_last[0] == (last_slot == LastSlot));
      assert (u_original.pipe_first[0] == (last_slot == '0));
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    always_comb begin
      assert (u_original.g_class[c].g_used.acc == u_mutant.g_class[c].g_used.acc);
      assert (u_original.g_class[c].g_used.fail == u_mutant.g_class[c].g_used.fail);
    end
  end

  for (genvar k = 0; k < Stages; k++) begin : g_stage_check
    always_comb begin
      assert (u_original.pipe_class[k] == u_mutant.pipe_class[k]);
      assert (u_original.sum_delay[k] == u_mutant.sum_delay[k]);
      assert (u_original.fail_delay[k] == u_mutant.fail_delay[k]);
    end
  end

  // The valid stages fill from index 0 without gaps, and the stage behind
  // the first valid one holds an idle slot 0.
  for (genvar k = 0; k + 1 < Stages; k++) begin : g_fill_check
    always_comb begin
      if (!first) begin
        assert (!u_original.pipe_valid[k+1] || u_original.pipe_valid[k]);
        assert (!u_original.pipe_valid[k] || u_original.pipe_valid[k+1]
            || (u_original.pipe_first[k] && !u_original.pipe_last[k+1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // split is a formal initial value and marks a trace in which the slot valid
  // of the last stage, the line of the fault, differed between the two copies
  // after reset
  logic valid_differ;
  logic split = 1'b0;

  assign valid_differ = (u_original.sum_valid != u_mutant.sum_valid);

  always_ff @(posedge clk) begin
    if (!first && last_rst_n && valid_differ) split <= 1'b1;
  end

  always_comb begin
    cover (!first && last_rst_n && valid_differ);
    cover (split && score_original.valid);
  end

endmodule : etn_m01_reduce_miter
