// =============================================================================
// etn_fifo.sv : small synchronous FIFO in flops
// =============================================================================

module etn_fifo #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] push_data,
    input  logic              pop,
    output logic [ WIDTH-1:0] pop_data,
    output logic              empty,
    output logic              full,
    output logic [CountW-1:0] count
);

  localparam int PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] store  [DEPTH];
  logic [ PtrW-1:0] wr_ptr;
  logic [ PtrW-1:0] rd_ptr;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign empty    = (count == '0);
  assign full     = (count == CountW'(DEPTH));
  assign pop_data = store[rd_ptr];

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (push) store[wr_ptr] <= push_data;
  end

endmodule : etn_fifo
