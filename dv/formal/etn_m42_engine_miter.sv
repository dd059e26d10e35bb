// =============================================================================
// etn_m42_engine_miter.sv : tree engine against itself, bank free without write
// =============================================================================

// Part (b) of the m42 proof for etn_engine, the reader of load.bank in its
// node tables (etn_tree_level), the one-port RAM strobes of the deeper levels
// and its leaf tables. Two copies get the same bank stage and row-write
// ports, except that their load.bank inputs are free and may differ while
// load.we is low. Every output and every register of the two copies is equal
// in every cycle, and every RAM pair keeps the pin rules of the RAM lemma.
`include "etn_m42_pair.svh"

module etn_m42_engine_miter
  import etn_pkg::*;
#(
    parameter int FEATURES  = DEF_FEATURES,
    parameter int DEPTH     = DEF_DEPTH,
    parameter int ENGINE_ID = 0
) (
    // bank stages
    input logic                                  start_valid,
    input logic [SLOT_W-1:0]                     start_slot,
    input logic                                  start_model_bank,
    input logic [ DEPTH-1:0]                     level_valid,
    input logic [ DEPTH-1:0][        SLOT_W-1:0] level_slot,
    input logic [ DEPTH-1:0][FEATURES*BIN_W-1:0] level_bins,
    input logic [ DEPTH-1:0]                     level_model_bank,
    input logic [ DEPTH-1:0]                     level_force,
    input logic [ DEPTH-1:0]                     level_branch,
    input logic                                  leaf_valid,
    input logic [SLOT_W-1:0]                     leaf_slot,
    input logic [ TAG_W-1:0]                     leaf_tag,
    input logic                                  leaf_model_bank,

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

  logic              clk;
  logic [LEAF_W-1:0] leaf_first;
  logic [LEAF_W-1:0] leaf_second;
  logic              fail_first;
  logic              fail_second;

  etn_formal_clock u_clock (.clk(clk));

  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();
  etn_load_if load_first ();
  etn_load_if load_second ();

  assign bank.start_valid      = start_valid;
  assign bank.start_slot       = start_slot;
  assign bank.start_model_bank = start_model_bank;
  assign bank.level_valid      = level_valid;
  assign bank.level_slot       = level_slot;
  assign bank.level_bins       = level_bins;
  assign bank.level_model_bank = level_model_bank;
  assign bank.level_force      = level_force;
  assign bank.level_branch     = level_branch;
  assign bank.leaf_valid       = leaf_valid;
  assign bank.leaf_slot        = leaf_slot;
  assign bank.leaf_tag         = leaf_tag;
  assign bank.leaf_model_bank  = leaf_model_bank;

  assign load_first.we         = load_we;
  assign load_first.section    = img_section_e'(load_section);
  assign load_first.index      = load_index;
  assign load_first.group      = load_group;
  assign load_first.row        = load_row;
  assign load_first.data       = load_data;
  assign load_first.bank       = bank_first;
  assign load_second.we        = load_we;
  assign load_second.section   = img_section_e'(load_section);
  assign load_second.index     = load_index;
  assign load_second.group     = load_group;
  assign load_second.row       = load_row;
  assign load_second.data      = load_data;

  // The second copy takes the bank of the first while load.we is high, as
  // the loader miter shows for the two versions of the loader, and a free
  // bank otherwise
  assign load_second.bank      = load_we ? bank_first : bank_free;

  etn_engine #(
      .FEATURES (FEATURES),
      .DEPTH    (DEPTH),
      .ENGINE_ID(ENGINE_ID)
  ) u_first (
      .clk (clk),
      .bank(bank.dst),
      .load(load_first.dst),
      .leaf(leaf_first),
      .fail(fail_first)
  );

  etn_engine #(
      .FEATURES (FEATURES),
      .DEPTH    (DEPTH),
      .ENGINE_ID(ENGINE_ID)
  ) u_second (
      .clk (clk),
      .bank(bank.dst),
      .load(load_second.dst),
      .leaf(leaf_second),
      .fail(fail_second)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (leaf_first == leaf_second);
    assert (fail_first == fail_second);
  end

  // ---------------------------------------------------------------------------
  // Same power-up state, and equal state in every cycle
  // ---------------------------------------------------------------------------
  // The RAMs are paired, and the RAM lemma gives their words and read data
  logic [DEPTH-1:0] same_level;
  logic             same_state;

  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    if (node_in_regfile(l)) begin : g_regfile
      `M42_PAIR_1R1W(u_first.g_level[l].u_level.g_regfile.u_nodes,
                     u_second.g_level[l].u_level.g_regfile.u_nodes)
    end else begin : g_banks
      for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
        if ((SLOTS << l) <= REGFILE_WORDS) begin : g_regfile
          `M42_PAIR_1R1W(u_first.g_level[l].u_level.g_banks.g_bank[b].g_regfile.u_nodes,
                         u_second.g_level[l].u_level.g_banks.g_bank[b].g_regfile.u_nodes)
        end else begin : g_ram
          `M42_PAIR_SP(u_first.g_level[l].u_level.g_banks.g_bank[b].g_ram.u_nodes,
                       u_second.g_level[l].u_level.g_banks.g_bank[b].g_ram.u_nodes)
        end
      end
    end

    // the path register of the inner levels, the bank select of the levels
    // with a RAM for each bank and the parity failure of every level
    logic same_path;
    logic same_select;
    logic same_fail;

    if (l > 0) begin : g_path
      assign same_path = (u_first.g_level[l].u_level.g_path.path_q
          == u_second.g_level[l].u_level.g_path.path_q);
    end else begin : g_root
      assign same_path = 1'b1;
    end

    if (node_in_regfile(l)) begin : g_one_ram
      assign same_select = 1'b1;
    end else begin : g_bank_rams
      assign same_select = (u_first.g_level[l].u_level.g_banks.compare_bank
          == u_second.g_level[l].u_level.g_banks.compare_bank);
    end

    assign same_fail = (u_first.g_level[l].u_level.fail_out
        == u_second.g_level[l].u_level.fail_out);

    assign same_level[l] = same_path && same_select && same_fail;
  end

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_leaf_bank
    `M42_PAIR_SP(u_first.g_leaf_bank[b].u_leaves, u_second.g_leaf_bank[b].u_leaves)
  end

  assign same_state = (same_level == '1) && (u_first.leaf_bank == u_second.leaf_bank) &&
      (leaf_first == leaf_second) && (fail_first == fail_second);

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
    if (!first) begin
      cover (differed && u_first.node_we[DEPTH-1]);
      cover (differed && u_first.leaf_we);
    end
  end

endmodule : etn_m42_engine_miter
