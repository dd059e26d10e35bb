// =============================================================================
// etn_fifo_sva.sv : FIFO handshake checks
// =============================================================================

module etn_fifo_sva #(
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic              empty,
    input logic              full,
    input logic [CountW-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(DEPTH));

endmodule : etn_fifo_sva

bind etn_fifo etn_fifo_sva #(
    .DEPTH(DEPTH)
) u_etn_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
