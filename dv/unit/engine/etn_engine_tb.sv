// =============================================================================
// etn_engine_tb.sv : bin banks and tree engines against a tree walk
// =============================================================================

module etn_engine_tb;
  import etn_pkg::*;

  parameter int FEATURES = DEF_FEATURES;
  parameter int DEPTH = DEF_DEPTH;

  localparam int Engines = 2 * ENGINE_GROUP;
  localparam int Beats = beats_of(FEATURES);
  localparam int Groups = 2;
  localparam int NodeRows = SLOTS << (DEPTH - 1);
  localparam int LeafRows = SLOTS << DEPTH;
  localparam int TagBase = 250;

  typedef logic [FEATURES*BIN_W-1:0] event_bins_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  etn_time_if timebase ();
  etn_bin_if bin_wr ();
  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();
  etn_load_if load ();

  logic [Engines*LEAF_W-1:0] leaves;

  assign timebase.locked = 1'b1;
  assign timebase.phase  = '0;
  assign timebase.xseq   = '0;
  assign timebase.bank   = '0;
  assign timebase.age    = '0;

  etn_bin_bank #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) u_bin_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .bin_wr  (bin_wr.dst),
      .bank    (bank.src)
  );

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    etn_engine #(
        .FEATURES (FEATURES),
        .DEPTH    (DEPTH),
        .ENGINE_ID(e)
    ) u_engine (
        .clk (clk),
        .bank(bank.dst),
        .load(load.dst),
        .leaf(leaves[e*LEAF_W+:LEAF_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Model tables and stimulus schedule
  // ---------------------------------------------------------------------------
  logic         [        NODE_W-1:0] node_table     [Engines][   DEPTH] [NodeRows];
  logic         [        LEAF_W-1:0] leaf_table     [Engines][LeafRows];

  // bin writes and table writes, by the cycle they are driven in
  logic                              bin_valid_at   [int];
  logic         [        BEAT_W-1:0] bin_beat_at    [int];
  logic         [        BANK_W-1:0] bin_bank_at    [int];
  logic         [         TAG_W-1:0] bin_tag_at     [int];
  logic         [   LANES*BIN_W-1:0] bin_values_at  [int];
  logic                              load_we_at     [int];
  img_section_e                      load_section_at[int];
  logic         [               2:0] load_index_at  [int];
  logic                              load_group_at  [int];
  logic         [         ROW_W-1:0] load_row_at    [int];
  logic         [        WORD_W-1:0] load_data_at   [int];
  int                                reset_at       [int];

  // expected leaf port, by cycle
  logic         [        SLOT_W-1:0] expect_slot    [int];
  logic         [         TAG_W-1:0] expect_tag     [int];
  logic         [Engines*LEAF_W-1:0] expect_leaves  [int];
  event_bins_t                       expect_bins    [int];

  int                                ties = 0;
  int                                pads = 0;
  int                                high_index = 0;
  int                                lefts = 0;
  int                                rights = 0;
  int                                errors = 0;
  int                                checked = 0;
  int                                last_cycle = 0;

  function automatic logic [BIN_W-1:0] random_bin();
    int pick = $urandom_range(99);
    if (pick < 45) return BIN_W'($urandom_range(127));
    if (pick < 90) return BIN_W'($urandom_range(67, 60));
    if (pick < 95) return '0;
    return 7'd127;
  endfunction

  function automatic logic [NODE_W-1:0] random_node();
    int pick = $urandom_range(99);
    logic [FIDX_W-1:0] index;
    logic [BIN_W-1:0] cut;
    if (FEATURES < MAX_FEATURES && pick < 15)
      index = FIDX_W'($urandom_range(MAX_FEATURES - 1, FEATURES));
    else index = FIDX_W'($urandom_range(FEATURES - 1));
    pick = $urandom_range(99);
    if (pick < 20) cut = 7'd127;
    else if (pick < 60) cut = BIN_W'($urandom_range(67, 60));
    else if (pick < 65) cut = '0;
    else cut = BIN_W'($urandom_range(126));
    return {index, cut};
  endfunction

  function automatic void make_tables();
    for (int e = 0; e < Engines; e++) begin
      for (int l = 0; l < DEPTH; l++) begin
        for (int r = 0; r < NodeRows; r++)
        node_table[e][l][r] = (r < (SLOTS << l)) ? random_node() : 'x;
      end
      for (int r = 0; r < LeafRows; r++) leaf_table[e][r] = LEAF_W'($urandom());
    end
  endfunction

  // Rows in image order, one every cycle with some idle and foreign rows
  function automatic int schedule_load(input int start);
    int at = start;
    for (int l = 0; l < DEPTH; l++) begin
      for (int g = 0; g < Groups; g++) begin
        for (int r = 0; r < (SLOTS << l); r++) begin
          logic [WORD_W-1:0] data = '0;
          for (int i = 0; i < ENGINE_GROUP; i++) begin
            data[LEAF_W*i+:NODE_W] = node_table[ENGINE_GROUP*g+i][l][r];
          end
          at = schedule_noise(at);
          schedule_row(at, SEC_NODE, 3'(l), g, r, data);
          at++;
        end
      end
    end
    for (int g = 0; g < Groups; g++) begin
      for (int r = 0; r < LeafRows; r++) begin
        logic [WORD_W-1:0] data = '0;
        for (int i = 0; i < ENGINE_GROUP; i++) begin
          data[LEAF_W*i+:LEAF_W] = leaf_table[ENGINE_GROUP*g+i][r];
        end
        at = schedule_noise(at);
        schedule_row(at, SEC_LEAF, 3'd0, g, r, data);
        at++;
      end
    end
    return at;
  endfunction

  function automatic void schedule_row(input int at, input img_section_e section,
                                       input logic [2:0] index, input int group, input int row,
                                       input logic [WORD_W-1:0] data);
    load_we_at[at]      = 1'b1;
    load_section_at[at] = section;
    load_index_at[at]   = index;
    load_group_at[at]   = 1'(group);
    load_row_at[at]     = ROW_W'(row);
    load_data_at[at]    = data;
  endfunction

  // Idle cycles with a loaded bus, and rows of other sections or of an
  // unused node level, which every engine must ignore.
  function automatic int schedule_noise(input int at);
    int pick = $urandom_range(99);
    logic [WORD_W-1:0] junk = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (pick < 3) begin
      load_we_at[at]      = 1'b0;
      load_section_at[at] = SEC_NODE;
      load_index_at[at]   = '0;
      load_group_at[at]   = 1'b0;
      load_row_at[at]     = '0;
      load_data_at[at]    = junk;
      return at + 1;
    end
    if (pick < 6) begin
      schedule_row(at, SEC_CUT, 3'($urandom_range(7)), $urandom_range(1), $urandom_range(SLOTS - 1),
                   junk);
      return at + 1;
    end
    if (pick < 8 && DEPTH < MAX_DEPTH) begin
      schedule_row(at, SEC_NODE, 3'($urandom_range(MAX_DEPTH - 1, DEPTH)), $urandom_range(1),
                   $urandom_range(SLOTS - 1), junk);
      return at + 1;
    end
    return at;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference tree walk
  // ---------------------------------------------------------------------------
  function automatic logic [LEAF_W-1:0] walk(input int engine, input int slot,
                                             input event_bins_t event_bins);
    int node_index = 0;
    for (int l = 0; l < DEPTH; l++) begin
      logic [NODE_W-1:0] node = node_table[engine][l][slot*(1<<l)+node_index];
      int feature = int'(node[NODE_W-1:BIN_W]);
      int cut = int'(node[BIN_W-1:0]);
      int bin = (feature < FEATURES) ? int'(event_bins[feature*BIN_W+:BIN_W]) : 0;
      if (bin == cut) ties++;
      if (cut == 127) pads++;
      if (feature >= FEATURES) high_index++;
      if (bin <= cut) begin
        node_index = 2 * node_index;
        lefts++;
      end else begin
        node_index = 2 * node_index + 1;
        rights++;
      end
    end
    return leaf_table[engine][slot*(1<<DEPTH)+node_index];
  endfunction

  function automatic void show_walk(input int engine, input int slot,
                                    input event_bins_t event_bins);
    int node_index = 0;
    for (int l = 0; l < DEPTH; l++) begin
      logic [NODE_W-1:0] node = node_table[engine][l][slot*(1<<l)+node_index];
      int feature = int'(node[NODE_W-1:BIN_W]);
      int bin = (feature < FEATURES) ? int'(event_bins[feature*BIN_W+:BIN_W]) : 0;
      $display("  level %0d row %0d node %h bin %0d cut %0d", l, slot * (1 << l) + node_index,
               node, bin, node[BIN_W-1:0]);
      node_index = 2 * node_index + ((bin > int'(node[BIN_W-1:0])) ? 1 : 0);
    end
    $display("  leaf row %0d", slot * (1 << DEPTH) + node_index);
  endfunction

  // Crossing n opens at first + 10 n, and its bank is n mod 3
  function automatic void schedule_crossing(input int first, input int n, input bit evaluated);
    event_bins_t event_bins;
    int          open = first + SLOTS * n;
    for (int f = 0; f < FEATURES; f++) event_bins[f*BIN_W+:BIN_W] = random_bin();
    for (int k = 0; k < Beats; k++) begin
      bin_valid_at[open+T_BIN-1+k]  = 1'b1;
      bin_beat_at[open+T_BIN-1+k]   = BEAT_W'(k);
      bin_bank_at[open+T_BIN-1+k]   = BANK_W'(n % 3);
      bin_tag_at[open+T_BIN-1+k]    = TAG_W'(TagBase + n);
      bin_values_at[open+T_BIN-1+k] = event_bins[k*LANES*BIN_W+:LANES*BIN_W];
    end
    if (!evaluated) return;
    for (int s = 0; s < SLOTS; s++) begin
      logic [Engines*LEAF_W-1:0] expected;
      for (int e = 0; e < Engines; e++) expected[e*LEAF_W+:LEAF_W] = walk(e, s, event_bins);
      expect_slot[open+t_leaf(DEPTH)+s]   = SLOT_W'(s);
      expect_tag[open+t_leaf(DEPTH)+s]    = TAG_W'(TagBase + n);
      expect_leaves[open+t_leaf(DEPTH)+s] = expected;
      expect_bins[open+t_leaf(DEPTH)+s]   = event_bins;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers and leaf monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int next;
    next = cycle + 1;
    cycle <= next;

    if (reset_at.exists(next)) rst_n <= 1'b0;
    else if (next > 4) rst_n <= 1'b1;

    bin_wr.valid <= bin_valid_at.exists(next);
    bin_wr.beat <= bin_valid_at.exists(next) ? bin_beat_at[next] : BEAT_W'($urandom());
    bin_wr.bank <= bin_valid_at.exists(next) ? bin_bank_at[next] : BANK_W'($urandom_range(2));
    bin_wr.tag <= bin_valid_at.exists(next) ? bin_tag_at[next] : TAG_W'($urandom());
    bin_wr.values <= bin_valid_at.exists(
        next
    ) ? bin_values_at[next] : (LANES * BIN_W)'({$urandom(), $urandom()});

    if (load_we_at.exists(next)) begin
      load.we      <= load_we_at[next];
      load.section <= load_section_at[next];
      load.index   <= load_index_at[next];
      load.group   <= load_group_at[next];
      load.row     <= load_row_at[next];
      load.data    <= load_data_at[next];
    end else begin
      load.we      <= 1'b0;
      load.section <= img_section_e'($urandom_range(6));
      load.index   <= 3'($urandom());
      load.group   <= 1'($urandom());
      load.row     <= ROW_W'($urandom());
      load.data    <= {$urandom(), $urandom(), $urandom(), $urandom()};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (bank.leaf_valid !== expect_slot.exists(cycle)) begin
        errors++;
        $display("ERROR cycle %0d: leaf_valid %b, expected %b", cycle, bank.leaf_valid,
                 expect_slot.exists(cycle));
      end else if (bank.leaf_valid) begin
        checked++;
        if (bank.leaf_slot !== expect_slot[cycle] || bank.leaf_tag !== expect_tag[cycle]) begin
          errors++;
          $display("ERROR cycle %0d: slot %0d tag %0d, expected slot %0d tag %0d", cycle,
                   bank.leaf_slot, bank.leaf_tag, expect_slot[cycle], expect_tag[cycle]);
        end
        for (int e = 0; e < Engines; e++) begin
          if (leaves[e*LEAF_W+:LEAF_W] !== expect_leaves[cycle][e*LEAF_W+:LEAF_W]) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR cycle %0d: engine %0d slot %0d leaf %h, expected %h", cycle, e,
                       bank.leaf_slot, leaves[e*LEAF_W+:LEAF_W],
                       expect_leaves[cycle][e*LEAF_W+:LEAF_W]);
              show_walk(e, int'(expect_slot[cycle]), expect_bins[cycle]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int at;
    int first;
    int n;

    string wave;

    if ($value$plusargs("wave=%s", wave)) begin
      $dumpfile(wave);
      $dumpvars(0, etn_engine_tb);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // first model, written with nothing to evaluate
    make_tables();
    at = schedule_load(20);

    // back-to-back crossings through every bank, then a gap
    first = at + 7;
    for (n = 0; n < 16; n++) schedule_crossing(first, n, 1'b1);
    n = 20;
    schedule_crossing(first, n, 1'b1);
    n = 22;
    for (; n < 30; n++) schedule_crossing(first, n, 1'b1);
    at = first + SLOTS * n + t_leaf(DEPTH) + SLOTS + 5;
    run_until(at);

    // second model, then reset during evaluation
    // Rows are scheduled a few cycles ahead of the driver
    make_tables();
    at = schedule_load(at + 4);
    n  = (at - first) / SLOTS + 2;
    for (int i = 0; i < 10; i++) schedule_crossing(first, n + i, 1'b1);
    n += 10;
    schedule_crossing(first, n, 1'b0);
    at = first + SLOTS * (n - 1) + T_E0 + 5;
    drop_expected_from(at);
    reset_at[at]   = 1;
    reset_at[at+1] = 1;
    reset_at[at+2] = 1;
    for (int c = at; c < at + 3; c++) void'(bin_valid_at.delete(c));
    n += 6;
    for (int i = 0; i < 12; i++) schedule_crossing(first, n + i, 1'b1);
    n += 12;
    at = first + SLOTS * n + t_leaf(DEPTH) + SLOTS + 5;
    run_until(at);

    $display(
        "checked %0d leaf cycles of %0d engines, %0d tie, %0d cut 127, %0d high index, %0d left, %0d right nodes",
        checked, Engines, ties, pads, high_index, lefts, rights);
    if (ties == 0 || pads == 0 || lefts == 0 || rights == 0 || (FEATURES < MAX_FEATURES && high_index == 0)) begin
      errors++;
      $display("ERROR: a node case was not reached");
    end
    if (checked == 0) errors++;
    if (errors == 0) $display("PASS FEATURES=%0d DEPTH=%0d", FEATURES, DEPTH);
    else $display("FAIL FEATURES=%0d DEPTH=%0d: %0d errors", FEATURES, DEPTH, errors);
    $finish;
  end

  task automatic run_until(input int at);
    while (cycle < at) @(posedge clk);
  endtask

  // A reset abandons every crossing in evaluation
  function automatic void drop_expected_from(input int at);
    int keys[$];
    foreach (expect_slot[c]) if (c >= at) keys.push_back(c);
    foreach (keys[i]) begin
      expect_slot.delete(keys[i]);
      expect_tag.delete(keys[i]);
      expect_leaves.delete(keys[i]);
    end
  endfunction

endmodule : etn_engine_tb
