// =============================================================================
// etn_m42_ram_sp.sv : one-port RAM model of the m42 RAM lemma
// =============================================================================

// The one-port RAM of the m42 RAM lemma, with the port timing of the macro
// model: a cycle with ce high reads the addressed word onto rdata after the
// clock edge, a write cycle returns the old word, and rdata holds while ce is
// low. Every address has a word, as in the macros, which are never shallower
// than the table. The probe port reads one word, so that the lemma can state
// an invariant over it, and the words stay a memory, which the solver keeps
// as an array.
module etn_ram_sp #(
    parameter  int WORDS = 64,
    parameter  int WIDTH = 16,
    localparam int AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata,

    input  logic [AddrW-1:0] probe_addr,
    output logic [WIDTH-1:0] probe_word
);

  logic [WIDTH-1:0] words[1 << AddrW];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) words[addr] <= wdata;
      rdata <= words[addr];
    end
  end

  assign probe_word = words[probe_addr];

endmodule : etn_ram_sp
