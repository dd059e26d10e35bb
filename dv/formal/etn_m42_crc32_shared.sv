// =============================================================================
// etn_m42_crc32_shared.sv : CRC stand-in of the m42 loader miter
// =============================================================================

// Takes the place of etn_crc32 in the loader task of the m42 proof. Its value
// is the free input crc_shared of etn_m42_loader_miter, one value in each step
// for the CRC units of both copies. The miter asserts that the two units get
// equal inputs, and the crc task shows that two etn_crc32 units on equal
// inputs from one power-up state keep equal values.
module etn_crc32
  import etn_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              enable,
    input  logic [WORD_W-1:0] data,
    output logic [      31:0] crc
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, clear, enable, data};
  assign crc           = etn_m42_loader_miter.crc_shared;

endmodule : etn_crc32
