// =============================================================================
// etn_tree_level.sv : node table and compare of one tree level
// =============================================================================

module etn_tree_level
  import etn_pkg::*;
#(
    parameter  int FEATURES = DEF_FEATURES,
    parameter  int LEVEL    = 0,
    localparam int PathW    = (LEVEL > 0) ? LEVEL : 1,
    localparam int AddrW    = SLOT_W + LEVEL
) (
    input logic clk,

    // address cycle
    input logic              read,
    input logic [SLOT_W-1:0] slot,
    // The root level has no path bits and leaves this input unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ PathW-1:0] path,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              read_bank,

    // compare cycle
    input  logic [FEATURES*BIN_W-1:0] bin_values,
    input  logic                      scrub,
    input  logic                      scrub_branch,
    output logic [           LEVEL:0] path_next,

    // parity failure of the slot, earlier levels in and this level out
    input  logic fail_in,
    output logic fail_out,

    // table writes
    // A level whose banks sit in one-port RAMs takes the bank strobes below
    // instead of load_we and load_bank, and the other levels the reverse.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  load_we,
    input logic                  load_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     AddrW-1:0] load_row,
    input logic [NODE_RAM_W-1:0] load_data,

    // one-port RAM strobes, one-hot by bank
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MODEL_BANKS-1:0] ram_write,
    input logic [MODEL_BANKS-1:0] ram_read
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [     AddrW-1:0] read_addr;
  logic [NODE_RAM_W-1:0] node;
  logic [     BIN_W-1:0] bin;
  logic [NODE_RAM_W-1:0] check;
  logic                  odd;
  logic                  compare;
  logic                  branch;

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  if (LEVEL > 0) begin : g_path
    logic [LEVEL-1:0] path_q;

    always_ff @(posedge clk) begin
      path_q <= path;
    end

    assign read_addr = {slot, path};
    assign path_next = {path_q, branch};
  end else begin : g_root
    assign read_addr = slot;
    assign path_next = branch;
  end

  // ---------------------------------------------------------------------------
  // Node table
  // ---------------------------------------------------------------------------
  // Synthesis hands the compare the cut bits of a bank select inverted, so
  // the parity check takes them inverted as well, which saves an inverter on
  // each.
  localparam bit Banked = !node_in_regfile(LEVEL);
  localparam logic [NODE_RAM_W-1:0] CutBits = NODE_RAM_W'((1 << BIN_W) - 1);
  localparam logic [NODE_RAM_W-1:0] CheckInverted = Banked ? CutBits : '0;

  assign check = node ^ CheckInverted;

  if (node_in_regfile(LEVEL)) begin : g_regfile
    // Both banks in one macro, the bank as the top address bit
    etn_ram_1r1w #(
        .WORDS(MODEL_BANKS << AddrW),
        .WIDTH(NODE_RAM_W)
    ) u_nodes (
        .clk  (clk),
        .we   (load_we),
        .waddr({load_bank, load_row}),
        .wdata(load_data),
        .re   (read),
        .raddr({read_bank, read_addr}),
        .rdata(node)
    );
  end else begin : g_banks
    logic [MODEL_BANKS-1:0][NODE_RAM_W-1:0] bank_node;
    logic [MODEL_BANKS-1:0]                 compare_bank;

    for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_bank
      localparam logic Bank = 1'(b);

      // A bank that fits one register-file macro has its own write port and
      // needs no address select
      if ((SLOTS << LEVEL) <= REGFILE_WORDS) begin : g_regfile
        etn_ram_1r1w #(
            .WORDS(SLOTS << LEVEL),
            .WIDTH(NODE_RAM_W)
        ) u_nodes (
            .clk  (clk),
            .we   (load_we && (load_bank == Bank)),
            .waddr(load_row),
            .wdata(load_data),
            .re   (read && (read_bank == Bank)),
            .raddr(read_addr),
            .rdata(bank_node[b])
        );
      end else begin : g_ram
        logic [AddrW-1:0] ram_addr;

        assign ram_addr = ({AddrW{ram_write[b]}} & load_row) | ({AddrW{ram_read[b]}} & read_addr);

        etn_ram_sp #(
            .WORDS(SLOTS << LEVEL),
            .WIDTH(NODE_RAM_W)
        ) u_nodes (
            .clk  (clk),
            .ce   (ram_read[b] || ram_write[b]),
            .we   (ram_write[b]),
            .addr (ram_addr),
            .wdata(load_data),
            .rdata(bank_node[b])
        );
      end
    end

    // The one-hot select comes from local flops rather than from the level
    // stage, so that it settles before the RAM data, and each bit is one
    // AND-OR cell rather than a mux.
    always_ff @(posedge clk) begin
      compare_bank <= MODEL_BANKS'(1) << read_bank;
    end

    always_comb begin
      node = '0;
      for (int b = 0; b < MODEL_BANKS; b++) begin
        node = node | ({NODE_RAM_W{compare_bank[b]}} & bank_node[b]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  etn_bin_select #(
      .FEATURES(FEATURES),
      .INVERTED(CheckInverted)
  ) u_select (
      .index     (node[NODE_W-1:BIN_W]),
      .bin_values(bin_values),
      .bin       (bin),
      .check     (check),
      .odd       (odd)
  );

  // Ties go left. The compare is a chain from the least significant bit,
  // which takes fewer cells than the flow's prefix comparator.
  always_comb begin
    compare = 1'b0;
    for (int i = 0; i < BIN_W; i++) begin
      compare = (bin[i] && !node[i]) || ((bin[i] == node[i]) && compare);
    end
  end

  // The forced branch of a scrub crossing is one AND-OR after the chain
  assign branch = (scrub && scrub_branch) || (!scrub && compare);

  // ---------------------------------------------------------------------------
  // Parity check
  // ---------------------------------------------------------------------------
  // Only the result of the check is registered, with the failures of the
  // slot's earlier levels
  always_ff @(posedge clk) begin
    fail_out <= fail_in || odd;
  end

endmodule : etn_tree_level
