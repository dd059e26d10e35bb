// =============================================================================
// etn_and_or3.sv : three-term AND-OR cell wrapper
// =============================================================================

module etn_and_or3 (
    input  logic [2:0] term_a,
    input  logic [2:0] term_b,
    input  logic [2:0] term_c,
    output logic       out
);

`ifdef SYNTHESIS
  // Placed by hand because the generic mapping of the bin select costs about
  // twice the cells of one AO333 per three features.
  AO333x1_ASAP7_75t_R u_cell (
      .A1(term_a[0]),
      .A2(term_a[1]),
      .A3(term_a[2]),
      .B1(term_b[0]),
      .B2(term_b[1]),
      .B3(term_b[2]),
      .C1(term_c[0]),
      .C2(term_c[1]),
      .C3(term_c[2]),
      .Y (out)
  );
`else
  assign out = (&term_a) | (&term_b) | (&term_c);
`endif

endmodule : etn_and_or3
