// =============================================================================
// etn_m42_ram_sp_pins.sv : one-port RAM stand-in with free read data
// =============================================================================

// Takes the place of etn_ram_sp in the unit miters of the m42 proof. The read
// data is a register loaded on every clock edge from a wire left undriven,
// which the SymbiYosys model makes free in every step. The miter pairs the
// read data of the two copies and compares their pins.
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
    output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] next_rdata;
  logic             unused_inputs;

  assign unused_inputs = ^{ce, we, addr, wdata};

  always_ff @(posedge clk) rdata <= next_rdata;

endmodule : etn_ram_sp
