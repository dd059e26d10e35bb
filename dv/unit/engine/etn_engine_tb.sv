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
  localparam int Stages = DEPTH + 1;
  localparam int FirstRead = T_E0 - 1;
  localparam int LastRead = T_E0 + DEPTH + SLOTS - 2;

  typedef logic [FEATURES*BIN_W-1:0] event_bins_t;
  typedef logic [NODE_RAM_W-1:0] node_word_t;

  // Node words are flipped in the RAM models through the C++ backdoor
  import "DPI-C" context function int etn_tb_node_flip(
    input int engine,
    input int level,
    input int bank,
    input int row,
    input int bit_index
  );
  import "DPI-C" context function int etn_tb_node_read(
    input int engine,
    input int level,
    input int bank,
    input int row
  );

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
  logic [       Engines-1:0] fails;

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
        .leaf(leaves[e*LEAF_W+:LEAF_W]),
        .fail(fails[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Model tables and stimulus schedule
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              we;
    img_section_e      section;
    logic [2:0]        index;
    logic              group;
    logic [ROW_W-1:0]  row;
    logic [WORD_W-1:0] data;
  } load_row_t;

  // one model in each bank, node words with their parity bit
  node_word_t                       node_table     [MODEL_BANKS] [Engines][   DEPTH] [NodeRows];
  logic        [        LEAF_W-1:0] leaf_table     [MODEL_BANKS] [Engines][LeafRows];

  // bin writes and table writes, by the cycle they are driven in
  logic                             bin_valid_at   [int];
  logic        [        BEAT_W-1:0] bin_beat_at    [int];
  logic        [        BANK_W-1:0] bin_bank_at    [int];
  logic        [         TAG_W-1:0] bin_tag_at     [int];
  logic        [   LANES*BIN_W-1:0] bin_values_at  [int];
  logic                             bin_model_at   [int];
  logic                             bin_scrub_at   [int];
  logic        [        STEP_W-1:0] bin_step_at    [int];
  load_row_t                        load_at        [int];
  logic                             load_bank_at   [int];
  int                               reset_at       [int];

  // rows of the load being built
  load_row_t                        load_rows      [          $];

  // expected leaf port, by cycle
  logic        [        SLOT_W-1:0] expect_slot    [int];
  logic        [         TAG_W-1:0] expect_tag     [int];
  logic        [Engines*LEAF_W-1:0] expect_leaves  [int];
  logic        [       Engines-1:0] expect_fails   [int];
  logic                             expect_model   [int];
  event_bins_t                      expect_bins    [int];
  logic                             expect_scrub   [int];
  logic        [        STEP_W-1:0] expect_step    [int];

  // expected model bank of the start stage (0) and level l (l + 1), by
  // cycle * Stages + stage
  logic                             expect_stage   [int];

  // evaluated crossings, open cycle and model bank
  int                               xing_open      [          $];
  logic                             xing_model     [          $];

  int                               ties = 0;
  int                               pads = 0;
  int                               high_index = 0;
  int                               lefts = 0;
  int                               rights = 0;
  int                               distinct = 0;
  int                               errors = 0;
  int                               checked = 0;
  int                               checked_bank   [MODEL_BANKS];
  int                               staged = 0;

  // scrub crossings, node flips and parity failures
  typedef struct {
    int engine;
    int level;
    int bank;
    int row;
    int bit_index;
  } flip_t;

  flip_t flips               [int]        [      $];
  int    even_row = 0;
  bit    scrub_read          [MODEL_BANKS][Engines] [DEPTH][NodeRows];
  int    scrubbed = 0;
  int    failed_slots = 0;
  int    failed_scrubs = 0;
  int    even_reads = 0;
  int    flipped = 0;
  bit    flipped_even = 1'b0;

  // The loops of the table, load and schedule functions and of the test
  // sequence are kept rolled. Verilator would otherwise unroll them into every
  // inlined call, and that code was most of the C++ of the smaller builds.
  function automatic logic [BIN_W-1:0] random_bin();
    int pick = $urandom_range(99);
    if (pick < 45) return BIN_W'($urandom_range(127));
    if (pick < 90) return BIN_W'($urandom_range(67, 60));
    if (pick < 95) return '0;
    return 7'd127;
  endfunction

  function automatic node_word_t with_parity(input logic [NODE_W-1:0] node);
    return {^node, node};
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

  function automatic void make_tables(input int model);
    /*verilator unroll_disable*/
    for (int e = 0; e < Engines; e++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < DEPTH; l++) begin
        for (int r = 0; r < NodeRows; r++)
        node_table[model][e][l][r] = (r < (SLOTS << l)) ? with_parity(random_node()) : 'x;
      end
      for (int r = 0; r < LeafRows; r++) leaf_table[model][e][r] = LEAF_W'($urandom());
    end
  endfunction

  // Rows of one model in image order, with some idle and foreign rows after
  // the first
  function automatic void build_load(input int model);
    load_rows.delete();
    /*verilator unroll_disable*/
    for (int l = 0; l < DEPTH; l++) begin
      /*verilator unroll_disable*/
      for (int g = 0; g < Groups; g++) begin
        for (int r = 0; r < (SLOTS << l); r++) begin
          logic [WORD_W-1:0] data = '0;
          // The bits above the node word are not stored
          for (int i = 0; i < ENGINE_GROUP; i++) begin
            data[LEAF_W*i+:LEAF_W] = {2'($urandom()), node_table[model][ENGINE_GROUP*g+i][l][r]};
          end
          add_noise();
          add_row(1'b1, SEC_NODE, 3'(l), g, r, data);
        end
      end
    end
    /*verilator unroll_disable*/
    for (int g = 0; g < Groups; g++) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < LeafRows; r++) begin
        logic [WORD_W-1:0] data = '0;
        for (int i = 0; i < ENGINE_GROUP; i++) begin
          data[LEAF_W*i+:LEAF_W] = leaf_table[model][ENGINE_GROUP*g+i][r];
        end
        add_noise();
        add_row(1'b1, SEC_LEAF, 3'd0, g, r, data);
      end
    end
  endfunction

  function automatic void add_row(input logic we, input img_section_e section,
                                  input logic [2:0] index, input int group, input int row,
                                  input logic [WORD_W-1:0] data);
    load_row_t entry;
    entry.we      = we;
    entry.section = section;
    entry.index   = index;
    entry.group   = 1'(group);
    entry.row     = ROW_W'(row);
    entry.data    = data;
    load_rows.push_back(entry);
  endfunction

  // Idle cycles with a loaded bus, and rows of other sections or of an
  // unused node level, which every engine must ignore.
  function automatic void add_noise();
    int pick = (load_rows.size() == 0) ? 99 : $urandom_range(99);
    logic [WORD_W-1:0] junk = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (pick < 3) add_row(1'b0, SEC_NODE, '0, 0, 0, junk);
    else if (pick < 6)
      add_row(1'b1, SEC_CUT, 3'($urandom_range(7)), $urandom_range(1), $urandom_range(SLOTS - 1),
              junk);
    else if (pick < 8 && DEPTH < MAX_DEPTH)
      add_row(1'b1, SEC_NODE, 3'($urandom_range(MAX_DEPTH - 1, DEPTH)), $urandom_range(1),
              $urandom_range(SLOTS - 1), junk);
  endfunction

  // Idle rows spread over the load, so that its last row lands where wanted
  function automatic void stretch_load(input int idle);
    for (int i = 0; i < idle; i++) begin
      load_row_t entry;
      entry.we      = 1'b0;
      entry.section = img_section_e'($urandom_range(6));
      entry.index   = 3'($urandom());
      entry.group   = 1'($urandom());
      entry.row     = ROW_W'($urandom());
      entry.data    = {$urandom(), $urandom(), $urandom(), $urandom()};
      load_rows.insert($urandom_range(load_rows.size() - 1, 1), entry);
    end
  endfunction

  // The bank is held over the whole load, idle rows included. Returns the
  // cycle after the last row.
  function automatic int place_load(input int start, input logic model);
    foreach (load_rows[i]) begin
      load_at[start+i]      = load_rows[i];
      load_bank_at[start+i] = model;
    end
    return start + load_rows.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Reference tree walk
  // ---------------------------------------------------------------------------
  // A scrub crossing takes bit l of its step as the level l branch. The
  // failure is set when any word read has odd parity.
  function automatic logic [LEAF_W-1:0] walk(
      input int model, input int engine, input int slot, input event_bins_t event_bins,
      input bit count, input bit scrub, input logic [STEP_W-1:0] step, output bit fail);
    int node_index = 0;
    fail = 1'b0;
    /*verilator unroll_disable*/
    for (int l = 0; l < DEPTH; l++) begin
      node_word_t node = node_table[model][engine][l][slot*(1<<l)+node_index];
      int feature = int'(node[NODE_W-1:BIN_W]);
      int cut = int'(node[BIN_W-1:0]);
      int bin = (feature < FEATURES) ? int'(event_bins[feature*BIN_W+:BIN_W]) : 0;
      bit right = scrub ? step[l] : (bin > cut);
      if (count && !scrub) begin
        if (bin == cut) ties++;
        if (cut == 127) pads++;
        if (feature >= FEATURES) high_index++;
        if (bin <= cut) lefts++;
        else rights++;
      end
      if (count && scrub) scrub_read[model][engine][l][slot*(1<<l)+node_index] = 1'b1;
      if (count && flipped_even && model == 0 && engine == 5 && l == 1
          && slot * 2 + node_index == even_row)
        even_reads++;
      fail = fail | (^node);
      node_index = 2 * node_index + (right ? 1 : 0);
    end
    return leaf_table[model][engine][slot*(1<<DEPTH)+node_index];
  endfunction

  function automatic void show_walk(input int model, input int engine, input int slot,
                                    input event_bins_t event_bins, input bit scrub,
                                    input logic [STEP_W-1:0] step);
    int node_index = 0;
    for (int l = 0; l < DEPTH; l++) begin
      node_word_t node = node_table[model][engine][l][slot*(1<<l)+node_index];
      int feature = int'(node[NODE_W-1:BIN_W]);
      int bin = (feature < FEATURES) ? int'(event_bins[feature*BIN_W+:BIN_W]) : 0;
      bit right = scrub ? step[l] : (bin > int'(node[BIN_W-1:0]));
      $display("  bank %0d level %0d row %0d node %h bin %0d cut %0d scrub %0d", model, l,
               slot * (1 << l) + node_index, node, bin, node[BIN_W-1:0], scrub);
      node_index = 2 * node_index + (right ? 1 : 0);
    end
    $display("  leaf row %0d", slot * (1 << DEPTH) + node_index);
  endfunction

  // A crossing of the earlier phases is a scrub crossing one time in five,
  // with a step from the whole range
  function automatic void schedule_mixed(input int first, input int n, input logic model);
    bit scrub = ($urandom_range(4) == 0);
    schedule_crossing(first, n, model, 1'b1, scrub, STEP_W'($urandom_range((1 << DEPTH) - 1)));
  endfunction

  // The model tables follow each flip, so crossings scheduled after it expect
  // the flipped word
  function automatic void add_flip(input int at, input int engine, input int level, input int bank,
                                   input int row, input int bit_index);
    flip_t flip;
    flip.engine = engine;
    flip.level = level;
    flip.bank = bank;
    flip.row = row;
    flip.bit_index = bit_index;
    flips[at].push_back(flip);
    node_table[bank][engine][level][row][bit_index] = !node_table[bank][engine][level][row][bit_index];
  endfunction

  // One root parity bit, a cut bit of the last level, a feature bit, an even
  // flip that parity misses, and one bit of every level of bank 1
  function automatic void add_flips(input int at);
    int even_bit;
    add_flip(at, 3, 0, 0, 2, NODE_PARITY);
    add_flip(at, 9, DEPTH - 1, 0, $urandom_range((SLOTS << (DEPTH - 1)) - 1), $urandom_range(6));
    add_flip(at, 12, 2, 0, $urandom_range((SLOTS << 2) - 1), $urandom_range(12, 7));
    even_row = $urandom_range((SLOTS << 1) - 1);
    even_bit = $urandom_range(11);
    add_flip(at, 5, 1, 0, even_row, even_bit);
    add_flip(at, 5, 1, 0, even_row, even_bit + 1 + $urandom_range(12 - even_bit));
    /*verilator unroll_disable*/
    for (int l = 0; l < DEPTH; l++) begin
      add_flip(at, (5 * l + 1) % Engines, l, 1, $urandom_range((SLOTS << l) - 1), $urandom_range(
               NODE_RAM_W - 1));
    end
  endfunction

  function automatic int open_of(input int first, input int n);
    return first + SLOTS * n;
  endfunction

  // Crossing n opens at first + 10 n, its bin bank is n mod 3 and its model
  // bank is given. The walks use the tables as they are now, so a model is
  // replaced only after every crossing of its bank is scheduled.
  function automatic void schedule_crossing(input int first, input int n, input logic model,
                                            input bit evaluated, input bit scrub = 1'b0,
                                            input logic [STEP_W-1:0] step = '0);
    event_bins_t event_bins;
    int          open = open_of(first, n);
    /*verilator unroll_disable*/
    for (int f = 0; f < FEATURES; f++) event_bins[f*BIN_W+:BIN_W] = random_bin();
    /*verilator unroll_disable*/
    for (int k = 0; k < Beats; k++) begin
      bin_valid_at[open+T_BIN-1+k]  = 1'b1;
      bin_beat_at[open+T_BIN-1+k]   = BEAT_W'(k);
      bin_bank_at[open+T_BIN-1+k]   = BANK_W'(n % 3);
      bin_tag_at[open+T_BIN-1+k]    = TAG_W'(TagBase + n);
      bin_values_at[open+T_BIN-1+k] = event_bins[k*LANES*BIN_W+:LANES*BIN_W];
      bin_model_at[open+T_BIN-1+k]  = model;
      bin_scrub_at[open+T_BIN-1+k]  = scrub;
      bin_step_at[open+T_BIN-1+k]   = step;
    end
    if (!evaluated) return;
    if (scrub) scrubbed++;
    xing_open.push_back(open);
    xing_model.push_back(model);
    /*verilator unroll_disable*/
    for (int s = 0; s < SLOTS; s++) begin
      logic [Engines*LEAF_W-1:0] expected;
      logic [       Engines-1:0] expected_fails;
      /*verilator unroll_disable*/
      for (int e = 0; e < Engines; e++) begin
        bit fail;
        bit other_fail;
        expected[e*LEAF_W+:LEAF_W] = walk(int'(model), e, s, event_bins, 1'b1, scrub, step, fail);
        expected_fails[e] = fail;
        if (expected[e*LEAF_W+:LEAF_W] != walk(
                int'(!model), e, s, event_bins, 1'b0, scrub, step, other_fail
            ))
          distinct++;
        if (fail) failed_slots++;
        if (fail && scrub) failed_scrubs++;
      end
      expect_slot[open+t_leaf(DEPTH)+s]   = SLOT_W'(s);
      expect_tag[open+t_leaf(DEPTH)+s]    = TAG_W'(TagBase + n);
      expect_leaves[open+t_leaf(DEPTH)+s] = expected;
      expect_fails[open+t_leaf(DEPTH)+s]  = expected_fails;
      expect_model[open+t_leaf(DEPTH)+s]  = model;
      expect_bins[open+t_leaf(DEPTH)+s]   = event_bins;
      expect_scrub[open+t_leaf(DEPTH)+s]  = scrub;
      expect_step[open+t_leaf(DEPTH)+s]   = step;
      /*verilator unroll_disable*/
      for (int stage = 0; stage < Stages; stage++)
      expect_stage[(open+FirstRead+stage+s)*Stages+stage] = model;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers and monitors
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
    bin_wr.model_bank <= bin_valid_at.exists(next) ? bin_model_at[next] : 1'($urandom());
    bin_wr.scrub <= bin_valid_at.exists(next) ? bin_scrub_at[next] : 1'($urandom());
    bin_wr.step <= bin_valid_at.exists(next) ? bin_step_at[next] : STEP_W'($urandom());

    // Flips are scheduled at an edge where no crossing reads a node table
    if (flips.exists(next)) begin
      foreach (flips[next][i]) begin
        flip_t flip;
        flip = flips[next][i];
        if (etn_tb_node_flip(
                flip.engine, flip.level, flip.bank, flip.row, flip.bit_index
            ) != 1) begin
          errors++;
          $display("ERROR cycle %0d: no node at engine %0d level %0d bank %0d row %0d", next,
                   flip.engine, flip.level, flip.bank, flip.row);
        end
        flipped++;
      end
      foreach (flips[next][i]) begin
        flip_t flip;
        int    word;
        flip = flips[next][i];
        word = etn_tb_node_read(flip.engine, flip.level, flip.bank, flip.row);
        if (word != int'(node_table[flip.bank][flip.engine][flip.level][flip.row])) begin
          errors++;
          $display("ERROR cycle %0d: engine %0d level %0d bank %0d row %0d reads %h, expected %h",
                   next, flip.engine, flip.level, flip.bank, flip.row, word,
                   node_table[flip.bank][flip.engine][flip.level][flip.row]);
        end
      end
    end

    if (load_at.exists(next)) begin
      load.we      <= load_at[next].we;
      load.section <= load_at[next].section;
      load.index   <= load_at[next].index;
      load.group   <= load_at[next].group;
      load.row     <= load_at[next].row;
      load.data    <= load_at[next].data;
      load.bank    <= load_bank_at[next];
    end else begin
      load.we      <= 1'b0;
      load.section <= img_section_e'($urandom_range(6));
      load.index   <= 3'($urandom());
      load.group   <= 1'($urandom());
      load.row     <= ROW_W'($urandom());
      load.data    <= {$urandom(), $urandom(), $urandom(), $urandom()};
      load.bank    <= 1'($urandom());
    end
  end

  // Leaf port
  always @(posedge clk) begin
    if (rst_n) begin
      if (bank.leaf_valid !== expect_slot.exists(cycle)) begin
        errors++;
        $display("ERROR cycle %0d: leaf_valid %b, expected %b", cycle, bank.leaf_valid,
                 expect_slot.exists(cycle));
      end else if (bank.leaf_valid) begin
        checked++;
        checked_bank[int'(expect_model[cycle])]++;
        if (bank.leaf_slot !== expect_slot[cycle] || bank.leaf_tag !== expect_tag[cycle]
            || bank.leaf_model_bank !== expect_model[cycle]) begin
          errors++;
          $display("ERROR cycle %0d: slot %0d tag %0d bank %b, expected slot %0d tag %0d bank %b",
                   cycle, bank.leaf_slot, bank.leaf_tag, bank.leaf_model_bank, expect_slot[cycle],
                   expect_tag[cycle], expect_model[cycle]);
        end
        for (int e = 0; e < Engines; e++) begin
          if (leaves[e*LEAF_W+:LEAF_W] !== expect_leaves[cycle][e*LEAF_W+:LEAF_W]
              || fails[e] !== expect_fails[cycle][e]) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR cycle %0d: engine %0d slot %0d leaf %h fail %b, expected %h %b",
                       cycle, e, bank.leaf_slot, leaves[e*LEAF_W+:LEAF_W], fails[e],
                       expect_leaves[cycle][e*LEAF_W+:LEAF_W], expect_fails[cycle][e]);
              show_walk(int'(expect_model[cycle]), e, int'(expect_slot[cycle]), expect_bins[cycle],
                        expect_scrub[cycle], expect_step[cycle]);
            end
          end
        end
      end
    end
  end

  // Model bank of the start stage and of every level
  always @(posedge clk) begin
    if (rst_n) begin
      for (int stage = 0; stage < Stages; stage++) begin
        int   key;
        logic valid;
        logic model;
        key   = cycle * Stages + stage;
        valid = (stage == 0) ? bank.start_valid : bank.level_valid[stage-1];
        model = (stage == 0) ? bank.start_model_bank : bank.level_model_bank[stage-1];
        if (valid !== expect_stage.exists(key)) begin
          errors++;
          $display("ERROR cycle %0d: stage %0d valid %b, expected %b", cycle, stage, valid,
                   expect_stage.exists(key));
        end else if (valid) begin
          staged++;
          if (model !== expect_stage[key]) begin
            errors++;
            $display("ERROR cycle %0d: stage %0d model bank %b, expected %b", cycle, stage, model,
                     expect_stage[key]);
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
    int last_open;
    int next_bank0;
    int scrubs;

    string wave;

    if ($value$plusargs("wave=%s", wave)) begin
      $dumpfile(wave);
      $dumpvars(0, etn_engine_tb);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checked_bank = '{default: 0};
    foreach (scrub_read[b, e, l, r]) scrub_read[b][e][l][r] = 1'b0;

    // model A into bank 0, with nothing to evaluate
    make_tables(0);
    build_load(0);
    at    = place_load(20, 1'b0);
    first = at + 7;

    // Model B goes into bank 1 under back-to-back crossings of bank 0. The
    // last row is written in the cycle before the first read of bank 1.
    make_tables(1);
    build_load(1);
    n = (3 + load_rows.size() - FirstRead + SLOTS) / SLOTS;
    stretch_load(open_of(first, n) + FirstRead - (first + 3 + load_rows.size()));
    void'(place_load(first + 3, 1'b1));
    for (int i = 0; i < n; i++) schedule_crossing(first, i, 1'b0, 1'b1);

    // both banks in turn, with a gap
    /*verilator unroll_disable*/
    for (int i = 0; i < 24; i++) begin
      if (i == 9 || i == 10 || i == 15) continue;
      schedule_mixed(first, n + i, 1'(i % 2 == 0));
      if (i % 2 == 1) last_open = open_of(first, n + i);
    end
    n += 24;

    // Model C replaces model A in bank 0 under back-to-back crossings of
    // bank 1. The first row is written in the cycle after the last read of
    // bank 0, and the last in the cycle before its next read.
    make_tables(0);
    build_load(0);
    at = last_open + LastRead + 1;
    next_bank0 = (at + load_rows.size() - first - FirstRead + SLOTS) / SLOTS;
    stretch_load(open_of(first, next_bank0) + FirstRead - (at + load_rows.size()));
    void'(place_load(at, 1'b0));
    for (; n < next_bank0; n++) schedule_crossing(first, n, 1'b1, 1'b1);

    // both banks in turn again, with a gap
    /*verilator unroll_disable*/
    for (int i = 0; i < 16; i++) begin
      if (i == 7) continue;
      schedule_mixed(first, n + i, 1'(i % 2 == 1));
    end
    n += 18;

    // reset during evaluation, then both banks in turn
    /*verilator unroll_disable*/
    for (int i = 0; i < 10; i++) schedule_crossing(first, n + i, 1'(i % 2 == 1), 1'b1);
    n += 10;
    schedule_crossing(first, n, 1'b0, 1'b0);
    at = open_of(first, n - 1) + T_E0 + 5;
    drop_expected_from(at);
    reset_at[at]   = 1;
    reset_at[at+1] = 1;
    reset_at[at+2] = 1;
    for (int c = at; c < at + 3; c++) void'(bin_valid_at.delete(c));
    n += 6;
    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++) schedule_mixed(first, n + i, 1'(i % 2 == 0));
    n += 12;

    // Node words of both banks flipped between crossings, after the last read
    // of the earlier ones. Then a scrub pass of each bank, steps 0 up in bank
    // 0 and from 2^(DEPTH-1) up in bank 1, with an ordinary crossing after
    // every four.
    add_flips(open_of(first, n + 4));
    flipped_even = 1'b1;
    n += 5;
    scrubs = 0;
    /*verilator unroll_disable*/
    while (scrubs < (1 << DEPTH)) begin
      if (n % 5 == 4) begin
        schedule_crossing(first, n, 1'($urandom()), 1'b1);
      end else begin
        logic model;
        int   step;
        model = 1'(scrubs % 2);
        step  = scrubs / 2 + (model ? (1 << (DEPTH - 1)) : 0);
        schedule_crossing(first, n, model, 1'b1, 1'b1, STEP_W'(step));
        scrubs++;
      end
      n++;
    end

    check_schedule();
    run_until(open_of(first, n) + t_leaf(DEPTH) + SLOTS + 5);

    $display(
        "checked %0d leaf cycles of %0d engines (bank 0 %0d, bank 1 %0d), %0d stage cycles, %0d leaves that differ between banks",
        checked, Engines, checked_bank[0], checked_bank[1], staged, distinct);
    $display("%0d tie, %0d cut 127, %0d high index, %0d left, %0d right nodes", ties, pads,
             high_index, lefts, rights);
    if (ties == 0 || pads == 0 || lefts == 0 || rights == 0 || (FEATURES < MAX_FEATURES && high_index == 0)) begin
      errors++;
      $display("ERROR: a node case was not reached");
    end
    if (checked == 0 || checked_bank[0] == 0 || checked_bank[1] == 0 || distinct == 0) begin
      errors++;
      $display("ERROR: a bank was not evaluated or the two models were not told apart");
    end
    $display(
        "%0d scrub crossings, %0d flipped bits, %0d failed slot paths (%0d in scrubs), %0d reads of the even flip",
        scrubbed, flipped, failed_slots, failed_scrubs, even_reads);
    check_scrub_rows();
    if (failed_slots == 0 || failed_scrubs == 0 || even_reads == 0) begin
      errors++;
      $display("ERROR: a parity case was not reached");
    end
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
      expect_fails.delete(keys[i]);
      expect_model.delete(keys[i]);
    end
    keys.delete();
    foreach (expect_stage[k]) if (k >= at * Stages) keys.push_back(k);
    foreach (keys[i]) expect_stage.delete(keys[i]);
  endfunction

  // The schedule must keep every table write off the bank of the crossings
  // in evaluation. Crossings read while the other bank is written, and the
  // writes next to a read of their own bank, are counted.
  function automatic void check_schedule();
    int beside = 0;
    int opened = 0;
    int closed = 0;
    foreach (xing_open[x]) begin
      bit written = 1'b0;
      for (int c = xing_open[x] + FirstRead; c <= xing_open[x] + LastRead; c++) begin
        if (load_at.exists(c) && load_at[c].we) begin
          if (load_bank_at[c] == xing_model[x]) begin
            errors++;
            $display("ERROR: schedule writes bank %0d in cycle %0d while crossing at %0d reads it",
                     xing_model[x], c, xing_open[x]);
          end else begin
            written = 1'b1;
          end
        end
      end
      if (written) beside++;
      if (wrote(xing_open[x] + FirstRead - 1, xing_model[x])) opened++;
      if (wrote(xing_open[x] + LastRead + 1, xing_model[x])) closed++;
    end
    $display(
        "%0d crossings read while the other bank was written, %0d right after and %0d right before a write of their own bank",
        beside, opened, closed);
    if (beside == 0 || opened == 0 || closed == 0) begin
      errors++;
      $display("ERROR: a bank schedule case was not reached");
    end
  endfunction

  // Every node row of both banks is read by some scrub crossing
  function automatic void check_scrub_rows();
    int missed = 0;
    for (int b = 0; b < MODEL_BANKS; b++)
    for (int e = 0; e < Engines; e++)
    for (int l = 0; l < DEPTH; l++)
    for (int r = 0; r < (SLOTS << l); r++) if (!scrub_read[b][e][l][r]) missed++;
    if (missed != 0) begin
      errors++;
      $display("ERROR: %0d node rows never read by a scrub crossing", missed);
    end
  endfunction

  function automatic bit wrote(input int c, input logic model);
    return load_at.exists(c) && load_at[c].we && load_bank_at[c] == model;
  endfunction

endmodule : etn_engine_tb
