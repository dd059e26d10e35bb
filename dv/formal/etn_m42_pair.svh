// =============================================================================
// etn_m42_pair.svh : RAM pairs of the m42 unit miters
// =============================================================================

// The unit miters of the m42 proof take every RAM as a stand-in with free
// read data (etn_m42_ram_sp_pins.sv, etn_m42_ram_1r1w_pins.sv). Each macro
// takes the RAM of the first copy (A) and the RAM at the same place in the
// second copy (B), gives both one read data, and asserts the pin rules of the
// RAM lemma (etn_m42_ram_sp_miter.sv, etn_m42_ram_1r1w_miter.sv), under which
// two RAMs that start equal keep equal words and read data. The read data is
// a register of the RAM, so no path runs from the pins to it in one cycle.

// One-port RAM: equal chip enable, equal write enable and address with it,
// and equal write data in a write
`define M42_PAIR_SP(A, B) \
  always_comb begin \
    assume (A.rdata == B.rdata); \
    assert (A.ce == B.ce); \
    assert (!A.ce || (A.we == B.we && A.addr == B.addr)); \
    assert (!(A.ce && A.we) || A.wdata == B.wdata); \
  end

// 1R1W RAM: equal write enable, equal write address and data with it, equal
// read enable, and equal read address with it
`define M42_PAIR_1R1W(A, B) \
  always_comb begin \
    assume (A.rdata == B.rdata); \
    assert (A.we == B.we); \
    assert (!A.we || (A.waddr == B.waddr && A.wdata == B.wdata)); \
    assert (A.re == B.re); \
    assert (!A.re || A.raddr == B.raddr); \
  end
