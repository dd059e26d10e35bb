// =============================================================================
// etn_ram_1r1w_free.sv : node register file returning free words
// =============================================================================

// Takes the place of etn_ram_1r1w in the scrub path proof, which looks only
// at read addresses. Every read returns the free word of its level from
// etn_formal_scrub_path, with the read timing of the macro model.
module etn_ram_1r1w
  import etn_pkg::*;
#(
    parameter  int WORDS = 16,
    parameter  int WIDTH = 128,
    localparam int AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam bit Shared = (WORDS & (WORDS - 1)) == 0;
  localparam int Level = Shared ? AddrW - SLOT_W - 1 : AddrW - SLOT_W;

  logic unused_inputs;

  assign unused_inputs = ^{we, waddr, wdata, raddr};

  always_ff @(posedge clk) begin
    if (re) rdata <= WIDTH'(etn_formal_scrub_path.free_node[Level]);
  end

endmodule : etn_ram_1r1w
