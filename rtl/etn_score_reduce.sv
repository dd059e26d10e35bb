// =============================================================================
// etn_score_reduce.sv : slot adder tree, class scores and failures
// =============================================================================

module etn_score_reduce
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int CLASSES = DEF_CLASSES
) (
    input logic            clk,
    input logic            rst_n,
          etn_leaf_if.dst  leaf,
          etn_load_if.dst  load,
          etn_score_if.src score
);

  localparam int Stages = add_stages(ENGINES);
  localparam int SumW = LEAF_W + Stages;
  localparam int TotalW = ((SumW > SCORE_W) ? SumW : SCORE_W) + 1;
  localparam logic [SCORE_W-1:0] ScoreMax = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam logic [SCORE_W-1:0] ScoreMin = {1'b1, {(SCORE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // The whole tree adds in one cycle and its sum, the narrowest point, is
  // delayed to the last stage of the slot control. Registers between the
  // adder levels would hold about three times the bits.
  for (genvar k = 0; k <= Stages; k++) begin : g_level
    localparam int Nodes = (ENGINES + (1 << k) - 1) >> k;
    localparam int NodeW = LEAF_W + k;

    logic [Nodes*NodeW-1:0] node;

    if (k == 0) begin : g_leaves
      assign node = leaf.leaves;
    end else begin : g_add
      localparam int Inputs = (ENGINES + (1 << (k - 1)) - 1) >> (k - 1);
      localparam int InputW = NodeW - 1;

      for (genvar j = 0; j < Nodes; j++) begin : g_node
        logic [InputW-1:0] left;
        logic [InputW-1:0] right;

        assign left = g_level[k-1].node[2*j*InputW+:InputW];

        if (2 * j + 1 < Inputs) begin : g_pair
          assign right = g_level[k-1].node[(2*j+1)*InputW+:InputW];
        end else begin : g_single
          assign right = '0;
        end

        assign node[j*NodeW+:NodeW] = {left[InputW-1], left} + {right[InputW-1], right};
      end
    end
  end

  logic [SumW-1:0] sum_delay [Stages];

  // Slot failure, delayed with the sum
  logic            fail_delay[Stages];

  always_ff @(posedge clk) begin
    sum_delay[0]  <= g_level[Stages].node;
    fail_delay[0] <= |leaf.fails;
    for (int k = 1; k < Stages; k++) begin
      sum_delay[k]  <= sum_delay[k-1];
      fail_delay[k] <= fail_delay[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Model constants of both banks
  // ---------------------------------------------------------------------------
  // Both RAMs hold one word per bank. The class map is read every cycle with
  // the bank of the leaf port, and the base scores once at slot 0 and held
  // until the slot reaches the accumulators. A bank is written only while
  // none of its crossings is summed, and a map read of the bank being
  // written is skipped, because the macro does not define its data.
  localparam int BaseW = SCORE_W * CLASSES;
  localparam int MapW = CLASS_W * SLOTS;

  logic             base_we;
  logic             map_we;
  logic             map_read;
  logic [BaseW-1:0] base_word;
  logic [ MapW-1:0] map_word;
  logic             unused_load;

  assign base_we     = load.we && (load.section == SEC_CONST0);
  assign map_we      = load.we && (load.section == SEC_CONST1);
  assign map_read    = !(map_we && (load.bank == leaf.model_bank));
  assign unused_load = ^{load.index, load.group, load.row};

  etn_ram_1r1w #(
      .WORDS(MODEL_BANKS),
      .WIDTH(BaseW)
  ) u_base_ram (
      .clk  (clk),
      .we   (base_we),
      .waddr(load.bank),
      .wdata(load.data[CONST_BASE+:BaseW]),
      .re   (leaf.valid && leaf.slot == '0),
      .raddr(leaf.model_bank),
      .rdata(base_word)
  );

  etn_ram_1r1w #(
      .WORDS(MODEL_BANKS),
      .WIDTH(MapW)
  ) u_map_ram (
      .clk  (clk),
      .we   (map_we),
      .waddr(load.bank),
      .wdata(load.data[CONST_MAP+:MapW]),
      .re   (map_read),
      .raddr(leaf.model_bank),
      .rdata(map_word)
  );

  // ---------------------------------------------------------------------------
  // Slot control alongside the tree
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] slot_q;
  logic [CLASS_W-1:0] slot_class;
  logic [Stages-1:0] pipe_valid;
  logic [Stages-1:0] pipe_first;
  logic [Stages-1:0] pipe_last;
  logic [CLASS_W-1:0] pipe_class[Stages];
  logic [TAG_W-1:0] crossing_tag;

  // Class of the slot in the first stage, from the map read in the cycle before
  always_comb begin
    slot_class = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_q == SLOT_W'(s)) slot_class = map_word[CLASS_W*s+:CLASS_W];
    end
  end

  assign pipe_class[0] = slot_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[Stages-2:0], leaf.valid};
    end
  end

  always_ff @(posedge clk) begin
    slot_q     <= leaf.slot;
    pipe_first <= {pipe_first[Stages-2:0], leaf.slot == '0};
    pipe_last  <= {pipe_last[Stages-2:0], leaf.slot == SLOT_W'(SLOTS - 1)};
    for (int k = 1; k < Stages; k++) begin
      pipe_class[k] <= pipe_class[k-1];
    end
  end

  // The tag of slot 9 is held until the score leaves, which is always before
  // the next crossing's slot 9 arrives.
  always_ff @(posedge clk) begin
    if (leaf.valid && leaf.slot == SLOT_W'(SLOTS - 1)) crossing_tag <= leaf.tag;
  end

  // ---------------------------------------------------------------------------
  // Saturating class accumulators
  // ---------------------------------------------------------------------------
  // One adder serves the class of the slot. The selects of the last stage are
  // registered one-hot from the stage before, so each is one AND-OR term:
  // take (the slot's class takes its clamped sum), restart (another class of
  // a slot 0 starts from its base), keep, and the start of the slot's class
  // from its accumulator or from its base.
  logic [   SumW-1:0] slot_sum;
  logic               next_valid;
  logic               next_first;
  logic [CLASSES-1:0] next_hit;
  logic [CLASSES-1:0] take;
  logic [CLASSES-1:0] keep;
  logic [CLASSES-1:0] restart;
  logic [CLASSES-1:0] from_acc;
  logic [CLASSES-1:0] from_base;
  logic [SCORE_W-1:0] base        [CLASSES];
  logic [SCORE_W-1:0] acc_set     [CLASSES];
  logic [SCORE_W-1:0] class_start;
  logic [ TotalW-1:0] total;
  logic [SCORE_W-1:0] clamped;
  logic               in_range;

  assign slot_sum   = sum_delay[Stages-1];
  assign next_valid = rst_n && pipe_valid[Stages-2];

  assign next_first = pipe_first[Stages-2];

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      next_hit[c] = (pipe_class[Stages-2] == CLASS_W'(c));
      base[c]     = base_word[SCORE_W*c+:SCORE_W];
    end
  end

  always_ff @(posedge clk) begin
    take      <= {CLASSES{next_valid}} & next_hit;
    keep      <= {CLASSES{!next_valid}} | (~next_hit & {CLASSES{!next_first}});
    from_acc  <= next_hit & {CLASSES{!next_first}};
    restart   <= ~next_hit & {CLASSES{next_valid && next_first}};
    from_base <= next_hit & {CLASSES{next_first}};
  end

  // Start of the slot's class
  always_comb begin
    class_start = '0;
    for (int c = 0; c < CLASSES; c++) begin
      class_start = class_start | ({SCORE_W{from_acc[c]}} & acc_set[c])
          | ({SCORE_W{from_base[c]}} & base[c]);
    end
  end

  assign total = {{(TotalW - SCORE_W) {class_start[SCORE_W-1]}}, class_start}
      + {{(TotalW - SumW) {slot_sum[SumW-1]}}, slot_sum};

  // Bits above the 18-bit range must all equal the sign bit
  assign in_range = (total[TotalW-1:SCORE_W-1] == '0) || (total[TotalW-1:SCORE_W-1] == '1);

  always_comb begin
    if (in_range) clamped = total[SCORE_W-1:0];
    else if (total[TotalW-1]) clamped = ScoreMin;
    else clamped = ScoreMax;
  end

  // The failure flag of a class uses the same selects as its score. A slot
  // that takes the class adds its failure, and a restart clears the flag.
  logic slot_fail;

  assign slot_fail = fail_delay[Stages-1];

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    if (c < CLASSES) begin : g_used
      logic [SCORE_W-1:0] acc;
      logic [SCORE_W-1:0] acc_next;
      logic               fail;

      always_comb begin
        acc_next = ({SCORE_W{take[c]}} & clamped) | ({SCORE_W{keep[c]}} & acc)
            | ({SCORE_W{restart[c]}} & base[c]);
      end

      always_ff @(posedge clk) begin
        acc  <= acc_next;
        fail <= (take[c] && (slot_fail || (from_acc[c] && fail))) || (keep[c] && fail);
      end

      assign acc_set[c]                       = acc;
      assign score.scores[SCORE_W*c+:SCORE_W] = acc;
      assign score.perr[c]                    = fail;
    end else begin : g_unused
      assign score.scores[SCORE_W*c+:SCORE_W] = '0;
      assign score.perr[c]                    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Score output
  // ---------------------------------------------------------------------------
  logic sum_valid;

  assign sum_valid = pipe_valid[Stages-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score.valid <= 1'b0;
    end else begin
      score.valid <= sum_valid && pipe_last[Stages-1];
    end
  end

  assign score.tag = crossing_tag;

endmodule : etn_score_reduce
