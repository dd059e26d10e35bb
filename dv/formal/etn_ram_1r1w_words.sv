// =============================================================================
// etn_ram_1r1w_words.sv : 1R1W RAM stand-in with visible words
// =============================================================================

// Takes the place of etn_ram_1r1w in the bank proof, with the read timing of
// the macro model: read data follows the clock edge of a read, holds between
// reads, and a read of the word written in the same cycle returns the old
// word. The words are flops, so a proof can state invariants over them.
module etn_ram_1r1w #(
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

  logic [WORDS-1:0][WIDTH-1:0] words;

  always_ff @(posedge clk) begin
    if (we) words[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= words[raddr];
  end

endmodule : etn_ram_1r1w
