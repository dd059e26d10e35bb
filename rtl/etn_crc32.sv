// =============================================================================
// etn_crc32.sv : zlib CRC-32, one 128-bit word per cycle
// =============================================================================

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

  // ---------------------------------------------------------------------------
  // Update matrix
  // ---------------------------------------------------------------------------
  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // Bit j of the next state is the parity of data bits under mask j, with the
  // old state folded into the first 32 data bits. The masks come from running
  // the reflected shift register symbolically over the 128 data bits.
  function automatic logic [31:0][WORD_W-1:0] update_masks();
    logic [31:0][WORD_W-1:0] shift;
    logic [WORD_W-1:0] feedback;
    shift = '0;
    for (int i = 0; i < WORD_W; i++) begin
      feedback = shift[0];
      feedback[i] = ~feedback[i];
      for (int j = 0; j < 31; j++) shift[j] = shift[j+1];
      shift[31] = '0;
      for (int j = 0; j < 32; j++) if (Poly[j]) shift[j] = shift[j] ^ feedback;
    end
    return shift;
  endfunction

  localparam logic [31:0][WORD_W-1:0] Masks = update_masks();

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [      31:0] state;
  logic [WORD_W-1:0] folded;
  logic [      31:0] next_state;
  logic              state_clk;

  assign folded = {data[WORD_W-1:32], data[31:0] ^ state};

  always_comb begin
    for (int j = 0; j < 32; j++) next_state[j] = ^(folded & Masks[j]);
  end

  etn_clock_gate u_state_gate (
      .clk (clk),
      .en  (!rst_n || clear || enable),
      .gclk(state_clk)
  );

  always_ff @(posedge state_clk) begin
    if (!rst_n || clear) state <= '1;
    else state <= next_state;
  end

  assign crc = ~state;

endmodule : etn_crc32
