// =============================================================================
// etn_formal_parity.sv : node parity from loader write to engine check
// =============================================================================

module etn_formal_parity
  import etn_pkg::*;
#(
    parameter int FEATURES  = 16,
    parameter int ENGINES   = 4,
    parameter int DEPTH     = 4,
    parameter int ENGINE_ID = 3
) (
    input logic rst_n,

    // register fields, free in every cycle
    input logic                    load_req,
    input logic                    abort_req,
    input logic [  AXI_ADDR_W-1:0] model_base,
    input logic [            31:0] model_len,
    input logic [            31:0] model_line,
    input logic [            31:0] model_stride,
    input logic                    inject_arm,
    input logic [  INJ_WORD_W-1:0] inject_word,
    input logic [ENGINE_GROUP-1:0] inject_lanes,

    // bank state
    input logic                   active,
    input logic                   activating,
    input logic                   swap_pending,
    input logic [MODEL_BANKS-1:0] reading,

    // read port
    input logic                  arready,
    input logic                  arshown,
    input logic                  rvalid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // slot starts, bins and forced branches
    input logic                                  start_valid,
    input logic [SLOT_W-1:0]                     start_slot,
    input logic                                  start_model_bank,
    input logic [ DEPTH-1:0][FEATURES*BIN_W-1:0] level_bins,
    input logic [ DEPTH-1:0]                     level_force,
    input logic [ DEPTH-1:0]                     level_branch,

    // table words other than the watched row
    input logic [ DEPTH-1:0][NODE_RAM_W-1:0] free_node,
    input logic [LEAF_W-1:0]                 free_leaf
);

  localparam int Beats = beats_of(FEATURES);
  localparam int Groups = groups_of(ENGINES);
  localparam logic Group = 1'(ENGINE_ID / ENGINE_GROUP);
  localparam int Lane = ENGINE_ID % ENGINE_GROUP;
  localparam int NodeFirst = 3 + cut_words(FEATURES);
  localparam int Stages = DEPTH + 2;

  // ===========================================================================
  // Units
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_csr_if csr ();
  etn_model_bank_if model_bank ();
  etn_axi_rd_if axi ();
  etn_load_if load ();
  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();

  logic [LEAF_W-1:0] leaf;
  logic              fail;

  assign csr.load_req            = load_req;
  assign csr.abort_req           = abort_req;
  assign csr.model_base          = model_base;
  assign csr.model_len           = model_len;
  assign csr.model_line          = model_line;
  assign csr.model_stride        = model_stride;
  assign csr.inject_arm          = inject_arm;
  assign csr.inject_word         = inject_word;
  assign csr.inject_lanes        = inject_lanes;
  assign model_bank.active       = active;
  assign model_bank.activating   = activating;
  assign model_bank.swap_pending = swap_pending;
  assign model_bank.reading      = reading;
  assign axi.arready             = arready;
  assign axi.arshown             = arshown;
  assign axi.rvalid              = rvalid;
  assign axi.rdata               = rdata;
  assign axi.rresp               = rresp;
  assign axi.rlast               = rlast;
  assign load.cut_free           = 1'b0;

  etn_model_loader #(
      .FEATURES(FEATURES),
      .ENGINES (ENGINES),
      .DEPTH   (DEPTH),
      .CLASSES (1)
  ) u_loader (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr.loader),
      .axi       (axi.mgr),
      .load      (load.src),
      .model_bank(model_bank.loader)
  );

  etn_engine #(
      .FEATURES (FEATURES),
      .DEPTH    (DEPTH),
      .ENGINE_ID(ENGINE_ID)
  ) u_engine (
      .clk (clk),
      .bank(bank.dst),
      .load(load.dst),
      .leaf(leaf),
      .fail(fail)
  );

  // ===========================================================================
  // Level stages
  // ===========================================================================
  // The stages follow the slot starts as in etn_bin_bank, with free bins and
  // free forced branches, so every path of every slot is taken.
  logic [Stages-1:0]             stage_valid;
  logic [Stages-1:0][SLOT_W-1:0] stage_slot;
  logic [Stages-1:0]             stage_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], start_valid};
    end
    stage_slot <= {stage_slot[Stages-2:0], start_slot};
    stage_bank <= {stage_bank[Stages-2:0], start_model_bank};
  end

  assign bank.start_valid      = start_valid;
  assign bank.start_slot       = start_slot;
  assign bank.start_model_bank = start_model_bank;
  assign bank.level_valid      = stage_valid[DEPTH-1:0];
  assign bank.level_slot       = stage_slot[DEPTH-1:0];
  assign bank.level_model_bank = stage_bank[DEPTH-1:0];
  assign bank.level_bins       = level_bins;
  assign bank.level_force      = level_force;
  assign bank.level_branch     = level_branch;
  assign bank.leaf_valid       = stage_valid[DEPTH+1];
  assign bank.leaf_slot        = stage_slot[DEPTH+1];
  assign bank.leaf_tag         = '0;
  assign bank.leaf_model_bank  = stage_bank[DEPTH+1];

  // ===========================================================================
  // Environment
  // ===========================================================================
  // first and settled are formal initial values. The flops take their inputs
  // in the solver step before a rising edge, so the rules bind the inputs in
  // the steps with the clock low. No table read meets a write of its bank,
  // as the drain rule of the loader gives, and every table word but the
  // watched row has even parity.
  logic first = 1'b1;
  logic settled = 1'b0;
  logic bank_read_meets;

  always_ff @(posedge clk) begin
    first   <= 1'b0;
    settled <= !first;
  end

  always_comb begin
    bank_read_meets = start_valid && (start_model_bank == load.bank);
    for (int s = 0; s < DEPTH; s++) begin
      bank_read_meets = bank_read_meets || (stage_valid[s] && (stage_bank[s] == load.bank));
    end
  end

  always_comb begin
    if (!clk) begin
      if (first) assume (!rst_n);
      assume (start_slot < SLOT_W'(SLOTS));
      assume (!(load.we && bank_read_meets));
      for (int l = 0; l < DEPTH; l++) assume (^free_node[l] == 1'b0);
    end
  end

  // ===========================================================================
  // Watched row
  // ===========================================================================
  // Free start values, held
  logic [      2:0] watch_level;
  logic [ROW_W-1:0] watch_row;

  always_ff @(posedge clk) begin
    watch_level <= watch_level;
    watch_row   <= watch_row;
  end

  always_comb begin
    assume (int'(watch_level) < DEPTH);
    assume (int'(watch_row) < (SLOTS << watch_level));
  end

  // Injection of the load, taken as the registers give it
  logic                    taken_arm;
  logic [  INJ_WORD_W-1:0] taken_word;
  logic [ENGINE_GROUP-1:0] taken_lanes;

  always_ff @(posedge clk) begin
    if (csr.inject_take) begin
      taken_arm   <= inject_arm;
      taken_word  <= inject_word;
      taken_lanes <= inject_lanes;
    end
  end

  // Image word of the row on the write bus, counted from the header. The bus
  // is not yet reset in the first cycle, so writes are watched from the next.
  int write_word;

  always_comb begin
    write_word = NodeFirst + Groups * SLOTS * ((1 << load.index) - 1) +
        int'(load.group) * SLOTS * (1 << load.index) + int'(load.row);
  end

  logic                                   node_write;
  logic                                   watch_write;
  logic                                   inject_here;
  logic [MODEL_BANKS-1:0]                 written = '0;
  logic [MODEL_BANKS-1:0][NODE_RAM_W-1:0] expect_word;
  logic [MODEL_BANKS-1:0]                 expect_fail;

  assign node_write = load.we && (load.section == SEC_NODE);
  assign inject_here = taken_arm && (write_word == int'(taken_word));
  assign watch_write = !first && node_write && (load.index == watch_level) &&
      (load.group == Group) && (load.row == watch_row);

  always_ff @(posedge clk) begin
    if (watch_write) begin
      written[load.bank]     <= 1'b1;
      expect_word[load.bank] <= load.data[LEAF_W*Lane+:NODE_RAM_W];
      expect_fail[load.bank] <= inject_here && taken_lanes[Lane];
    end
  end

  // Beat on the write bus
  logic [AXI_DATA_W-1:0] beat_data;

  always_ff @(posedge clk) begin
    if (rvalid) beat_data <= rdata;
  end

  // ===========================================================================
  // Reads of the watched row
  // ===========================================================================
  // The row is watched in both banks. A read of it before its first write
  // has an unknown word, so its slot is not checked.
  logic [DEPTH-1:0] watch_read;
  logic [DEPTH-1:0] read_known;
  logic [DEPTH-1:0] read_fail;

  for (genvar l = 0; l < DEPTH; l++) begin : g_read
    logic [SLOT_W+l-1:0] address;

    if (l == 0) begin : g_root
      assign address = u_engine.g_level[l].slot;
    end else begin : g_inner
      assign address = {u_engine.g_level[l].slot, u_engine.g_level[l].path};
    end

    assign watch_read[l] = u_engine.g_level[l].read && (watch_level == 3'(l)) &&
        (ROW_W'(address) == watch_row);
    assign read_known[l] = !watch_read[l] || written[u_engine.g_level[l].read_bank];
    assign read_fail[l] = watch_read[l] && expect_fail[u_engine.g_level[l].read_bank];
  end

  logic [Stages-1:0] slot_known;
  logic [Stages-1:0] slot_fail;

  always_ff @(posedge clk) begin
    slot_known[0] <= read_known[0];
    slot_fail[0]  <= read_fail[0];
    for (int s = 1; s < Stages; s++) begin
      if (s < DEPTH) begin
        slot_known[s] <= slot_known[s-1] && read_known[s];
        slot_fail[s]  <= slot_fail[s-1] || read_fail[s];
      end else begin
        slot_known[s] <= slot_known[s-1];
        slot_fail[s]  <= slot_fail[s-1];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!clk && settled && rst_n) begin
      // injection taken in the write cycle of every LOAD neither ignored nor refused
      f_take : assert (csr.inject_take == (load_req && !csr.load_busy && !swap_pending));
    end
  end

  for (genvar i = 0; i < ENGINE_GROUP; i++) begin : g_lane
    logic [LEAF_W-1:0] field;
    logic              engine_lane;

    assign field = load.data[LEAF_W*i+:LEAF_W];
    assign engine_lane = (int'(load.group) * ENGINE_GROUP + i) < ENGINES;

    always_comb begin
      if (!clk && settled && node_write && engine_lane) begin
        // node fields of the bus carry the image bits and their parity
        f_bus_parity : assert (^field[NODE_RAM_W-1:0] == (inject_here && taken_lanes[i]));
        f_bus_bits :
        assert (field[LEAF_W-1:NODE_RAM_W] == '0 &&
            field[NODE_W-1:0] == beat_data[LEAF_W*i+:NODE_W]);
      end
    end
  end

  always_comb begin
    if (!clk && settled && stage_valid[DEPTH+1] && slot_known[DEPTH+1]) begin
      // failure of a slot exactly when it read the watched row with odd parity
      f_slot_fail : assert (fail == slot_fail[DEPTH+1]);
    end
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // The watched word in its table against the word written, and the
  // injection the loader took against the one the registers gave.
  for (genvar l = 0; l < DEPTH; l++) begin : g_table
    logic [MODEL_BANKS-1:0][NODE_RAM_W-1:0] table_word;

    for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
      if (node_in_regfile(l)) begin : g_shared
        assign table_word[b] = u_engine.g_level[l].u_level.g_regfile.u_nodes.held[b];
      end else if ((SLOTS << l) <= REGFILE_WORDS) begin : g_regfile
        assign table_word[b] = u_engine.g_level[l].u_level.g_banks.g_bank[b].g_regfile.u_nodes.held[0];
      end else begin : g_ram
        assign table_word[b] = u_engine.g_level[l].u_level.g_banks.g_bank[b].g_ram.u_nodes.g_node.held;
      end

      always_comb begin
        if (!clk && settled && written[b] && watch_level == 3'(l)) begin
          h_table : assert (table_word[b] == expect_word[b]);
        end
      end
    end
  end

  // Image word of the loader position
  int position_word;

  always_comb begin
    unique case (u_loader.section)
      SEC_HEADER: position_word = 0;
      SEC_CONST0: position_word = 1;
      SEC_CONST1: position_word = 2;
      SEC_CUT: position_word = 3 + Beats * ((1 << u_loader.index) - 1) + int'(u_loader.row);
      SEC_NODE:
      position_word = NodeFirst + Groups * SLOTS * ((1 << u_loader.index) - 1) +
          int'(u_loader.group) * SLOTS * (1 << u_loader.index) + int'(u_loader.row);
      default: position_word = -1;
    endcase
  end

  always_comb begin
    if (!clk && settled) begin
      h_layout :
      assert ((!(u_loader.section == SEC_HEADER || u_loader.section == SEC_CONST0
          || u_loader.section == SEC_CONST1) || (u_loader.index == '0 && !u_loader.group
          && u_loader.row == '0)) && (u_loader.section != SEC_CUT || (u_loader.index < 3'(CUT_STEPS)
          && !u_loader.group && int'(u_loader.block_last) == Beats * (1 << u_loader.index) - 1
          && u_loader.row <= u_loader.block_last)) && (u_loader.section != SEC_NODE
          || (u_loader.index < 3'(DEPTH) && int'(u_loader.group) < Groups
          && int'(u_loader.block_last) == SLOTS * (1 << u_loader.index) - 1
          && u_loader.row <= u_loader.block_last)));
      h_expect :
      assert ((!written[0] || ^expect_word[0] == expect_fail[0])
          && (!written[1] || ^expect_word[1] == expect_fail[1]));
      h_inject :
      assert (!(u_loader.state == LS_READ || u_loader.state == LS_WAIT || load.we)
          || position_word < 0 || (u_loader.inject_armed == (taken_arm
          && position_word <= int'(taken_word)) && (!u_loader.inject_armed
          || (int'(u_loader.inject_left) == int'(taken_word) - position_word
          && u_loader.inject_lanes == taken_lanes))));
    end
  end

endmodule : etn_formal_parity
