// =============================================================================
// etn_engine.sv : tree engine, one level of every tree a cycle
// =============================================================================

module etn_engine
  import etn_pkg::*;
#(
    parameter int FEATURES  = DEF_FEATURES,
    parameter int DEPTH     = DEF_DEPTH,
    parameter int ENGINE_ID = 0
) (
    input  logic                        clk,
           etn_bank_if.dst              bank,
           etn_load_if.dst              load,
    output logic           [LEAF_W-1:0] leaf,
    output logic                        fail
);

  localparam logic Group = 1'(ENGINE_ID / ENGINE_GROUP);
  localparam int Lane = ENGINE_ID % ENGINE_GROUP;
  localparam int LeafAddrW = SLOT_W + DEPTH;

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  logic                  load_mine;
  logic [     DEPTH-1:0] node_we;
  logic                  leaf_we;
  logic [NODE_RAM_W-1:0] node_data;
  logic [    LEAF_W-1:0] leaf_data;

  assign load_mine = load.we && (load.group == Group);
  assign leaf_we   = load_mine && (load.section == SEC_LEAF);
  assign node_data = load.data[LEAF_W*Lane+:NODE_RAM_W];
  assign leaf_data = load.data[LEAF_W*Lane+:LEAF_W];

  for (genvar l = 0; l < DEPTH; l++) begin : g_node_we
    localparam logic [2:0] Index = 3'(l);
    assign node_we[l] = load_mine && (load.section == SEC_NODE) && (load.index == Index);
  end

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    localparam int PathW = (l > 0) ? l : 1;

    logic                   read;
    logic [     SLOT_W-1:0] slot;
    logic [      PathW-1:0] path;
    logic                   read_bank;
    logic [            l:0] path_next;
    logic [MODEL_BANKS-1:0] ram_write;
    logic [MODEL_BANKS-1:0] ram_read;
    logic                   fail_in;
    logic                   fail_out;

    if (l == 0) begin : g_root
      assign read      = bank.start_valid;
      assign slot      = bank.start_slot;
      assign path      = 1'b0;
      assign read_bank = bank.start_model_bank;
      assign fail_in   = 1'b0;
    end else begin : g_inner
      assign read      = bank.level_valid[l-1];
      assign slot      = bank.level_slot[l-1];
      assign path      = g_level[l-1].path_next;
      assign read_bank = bank.level_model_bank[l-1];
      assign fail_in   = g_level[l-1].fail_out;
    end

    // Strobes of the one-port RAMs of a deeper level are decoded here, so that
    // in the level each RAM address bit is one AND-OR cell. A table write
    // takes the port, and a read of its bank in the same cycle is lost.
    if ((SLOTS << l) > REGFILE_WORDS) begin : g_ram_strobes
      for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
        assign ram_write[b] = node_we[l] && (load.bank == 1'(b));
        assign ram_read[b]  = read && (read_bank == 1'(b)) && !ram_write[b];
      end
    end else begin : g_no_ram
      assign ram_write = '0;
      assign ram_read  = '0;
    end

    etn_tree_level #(
        .FEATURES(FEATURES),
        .LEVEL   (l)
    ) u_level (
        .clk         (clk),
        .read        (read),
        .slot        (slot),
        .path        (path),
        .read_bank   (read_bank),
        .bin_values  (bank.level_bins[l]),
        .scrub       (bank.level_force[l]),
        .scrub_branch(bank.level_branch[l]),
        .path_next   (path_next),
        .fail_in     (fail_in),
        .fail_out    (fail_out),
        .load_we     (node_we[l]),
        .load_bank   (load.bank),
        .load_row    (load.row[SLOT_W+l-1:0]),
        .load_data   (node_data),
        .ram_write   (ram_write),
        .ram_read    (ram_read)
    );
  end

  // ---------------------------------------------------------------------------
  // Leaf table
  // ---------------------------------------------------------------------------
  // Read in the compare cycle of the last level, one RAM per bank
  logic                               leaf_read;
  logic                               leaf_read_bank;
  logic [MODEL_BANKS-1:0]             leaf_bank;
  logic [  LeafAddrW-1:0]             leaf_read_addr;
  logic [MODEL_BANKS-1:0][LEAF_W-1:0] leaf_rdata;
  logic [     LEAF_W-1:0]             leaf_next;

  assign leaf_read      = bank.level_valid[DEPTH-1];
  assign leaf_read_bank = bank.level_model_bank[DEPTH-1];
  assign leaf_read_addr = {bank.level_slot[DEPTH-1], g_level[DEPTH-1].path_next};

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_leaf_bank
    localparam logic Bank = 1'(b);

    logic                 bank_we;
    logic                 bank_read;
    logic [LeafAddrW-1:0] leaf_addr;

    assign bank_we   = leaf_we && (load.bank == Bank);
    assign bank_read = leaf_read && (leaf_read_bank == Bank);
    assign leaf_addr = bank_we ? load.row[LeafAddrW-1:0] : leaf_read_addr;

    etn_ram_sp #(
        .WORDS(SLOTS << DEPTH),
        .WIDTH(LEAF_W)
    ) u_leaves (
        .clk  (clk),
        .ce   (bank_read || bank_we),
        .we   (bank_we),
        .addr (leaf_addr),
        .wdata(leaf_data),
        .rdata(leaf_rdata[b])
    );
  end

  // One-hot bank select, one AND-OR cell a bit
  always_comb begin
    leaf_next = '0;
    for (int b = 0; b < MODEL_BANKS; b++) begin
      leaf_next = leaf_next | ({LEAF_W{leaf_bank[b]}} & leaf_rdata[b]);
    end
  end

  // The last level registers its failure in the compare cycle, so one more
  // register puts it beside the leaf
  always_ff @(posedge clk) begin
    leaf_bank <= MODEL_BANKS'(1) << leaf_read_bank;
    leaf      <= leaf_next;
    fail      <= g_level[DEPTH-1].fail_out;
  end

endmodule : etn_engine
