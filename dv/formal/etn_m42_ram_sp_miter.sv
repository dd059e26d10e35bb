// =============================================================================
// etn_m42_ram_sp_miter.sv : one-port RAM against itself on qualified pins
// =============================================================================

// The one-port RAM lemma of the m42 proof. Two RAMs (etn_m42_ram_sp.sv) from
// one power-up state get the same chip enable, and the same write enable and
// address while it is high, and the same write data in a write, and free pins
// otherwise. Their words and read data stay equal, shown for one tracked
// word at a free address. The unit miters take the read data of each RAM pair
// as one free value and assert these pin rules.
module etn_m42_ram_sp_miter #(
    parameter  int WORDS = 64,
    parameter  int WIDTH = 16,
    localparam int AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic             ce,
    input logic             we,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] wdata,

    // pins of the second RAM outside their qualifiers
    input logic             we_free,
    input logic [AddrW-1:0] addr_free,
    input logic [WIDTH-1:0] wdata_free
);

  logic             clk;
  logic             we_second;
  logic [AddrW-1:0] addr_second;
  logic [WIDTH-1:0] wdata_second;
  logic [WIDTH-1:0] rdata_first;
  logic [WIDTH-1:0] rdata_second;
  logic [AddrW-1:0] track;
  logic [WIDTH-1:0] word_first;
  logic [WIDTH-1:0] word_second;

  etn_formal_clock u_clock (.clk(clk));

  assign we_second    = ce ? we : we_free;
  assign addr_second  = ce ? addr : addr_free;
  assign wdata_second = (ce && we) ? wdata : wdata_free;

  etn_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_first (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata_first),

      .probe_addr(track),
      .probe_word(word_first)
  );

  etn_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_second (
      .clk  (clk),
      .ce   (ce),
      .we   (we_second),
      .addr (addr_second),
      .wdata(wdata_second),
      .rdata(rdata_second),

      .probe_addr(track),
      .probe_word(word_second)
  );

  // ---------------------------------------------------------------------------
  // One tracked word
  // ---------------------------------------------------------------------------
  // track is a register that is never written, so its value is free and
  // fixed for the whole trace, and the proof holds for every address. The
  // reads of both RAMs are at the same address, which seen and last record.
  // The tracked word is equal in every cycle, and so is the read data until
  // a read of another word. Since every address is tracked in some trace,
  // two RAMs that start with equal words and read data keep them equal.
  logic             first = 1'b1;
  logic             seen;
  logic [AddrW-1:0] last;
  logic             same_word;
  logic             same_read;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    track <= track;
    if (ce) begin
      seen <= 1'b1;
      last <= addr;
    end
  end

  assign same_word = (word_first == word_second);
  assign same_read = (rdata_first == rdata_second) || (seen && last != track);

  always_comb begin
    if (first) begin
      assume (!seen);
      assume (same_word);
      assume (rdata_first == rdata_second);
    end
    assert (same_word);
    assert (same_read);
  end

endmodule : etn_m42_ram_sp_miter
