// =============================================================================
// etn_m42_crc32_miter.sv : CRC unit against itself on equal inputs
// =============================================================================

// The CRC lemma of the m42 proof. Two etn_crc32 units on the same inputs from
// one power-up state have equal state, clock gate latch and value in every
// cycle. The loader miter takes the value of both units as one free value and
// asserts that their inputs are equal.
module etn_m42_crc32_miter
  import etn_pkg::*;
(
    input logic              rst_n,
    input logic              clear,
    input logic              enable,
    input logic [WORD_W-1:0] data
);

  logic        clk;
  logic [31:0] crc_first;
  logic [31:0] crc_second;

  etn_formal_clock u_clock (.clk(clk));

  etn_crc32 u_first (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(enable),
      .data  (data),
      .crc   (crc_first)
  );

  etn_crc32 u_second (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(enable),
      .data  (data),
      .crc   (crc_second)
  );

  // first is a formal initial value and marks the first cycle of every trace
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      assume (u_first.state == u_second.state);
      assume (u_first.u_state_gate.en_latched == u_second.u_state_gate.en_latched);
    end
    assert (u_first.state == u_second.state);
    assert (u_first.u_state_gate.en_latched == u_second.u_state_gate.en_latched);
    assert (crc_first == crc_second);
  end

endmodule : etn_m42_crc32_miter
