// =============================================================================
// etn_m42_ram_1r1w_pins.sv : 1R1W RAM stand-in with free read data
// =============================================================================

// Takes the place of etn_ram_1r1w in the unit miters of the m42 proof. The
// read data is a register loaded on every clock edge from a wire left
// undriven, which the SymbiYosys model makes free in every step. The miter
// pairs the read data of the two copies and compares their pins.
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

  logic [WIDTH-1:0] next_rdata;
  logic             unused_inputs;

  assign unused_inputs = ^{we, waddr, wdata, re, raddr};

  always_ff @(posedge clk) rdata <= next_rdata;

endmodule : etn_ram_1r1w
