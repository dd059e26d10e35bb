// =============================================================================
// etn_m42_ram_1r1w.sv : 1R1W RAM model of the m42 RAM lemma
// =============================================================================

// The 1R1W RAM of the m42 RAM lemma, with the read timing of the macro model:
// read data follows the clock edge of a read, holds between reads, and a read
// of the word written in the same cycle returns the old word. Every address
// has a word, as in the macros, which are never shallower than the buffer.
// The probe port reads one word, so that the lemma can state an invariant
// over it, and the words stay a memory, which the solver keeps as an array.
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
    output logic [WIDTH-1:0] rdata,

    input  logic [AddrW-1:0] probe_addr,
    output logic [WIDTH-1:0] probe_word
);

  logic [WIDTH-1:0] words[1 << AddrW];

  always_ff @(posedge clk) begin
    if (we) words[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= words[raddr];
  end

  assign probe_word = words[probe_addr];

endmodule : etn_ram_1r1w
