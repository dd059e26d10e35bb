// =============================================================================
// etn_cut_queue.sv : cut rows waiting for a free step RAM cycle
// =============================================================================

module etn_cut_queue
  import etn_pkg::*;
#(
    parameter  int ROW_BITS = 9,
    localparam int StepW    = $clog2(CUT_STEPS)
) (
    input logic clk,
    input logic rst_n,

    // rows from the loader
    input logic                push,
    input logic [   StepW-1:0] push_step,
    input logic [ROW_BITS-1:0] push_row,
    input logic                push_bank,
    input logic [  WORD_W-1:0] push_data,

    // oldest row, taken by pop
    output logic                head_valid,
    output logic [   StepW-1:0] head_step,
    output logic [ROW_BITS-1:0] head_row,
    output logic                head_bank,
    output logic [  WORD_W-1:0] head_data,
    input  logic                pop
);

  localparam int AddrW = $clog2(CUT_QUEUE_ROWS);
  localparam int Width = StepW + ROW_BITS + 1 + WORD_W;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  // A waiting row is fetched into the head at once, so with the loader's
  // credits at most CUT_QUEUE_ROWS - 1 rows wait behind the head and equal
  // pointers always mean none.
  logic [AddrW-1:0] write_ptr;
  logic [AddrW-1:0] read_ptr;
  logic             fetch;

  // The head is the RAM read data, which holds between reads. The next row is
  // fetched in the cycle its predecessor is taken, so the queue drains one row
  // a cycle.
  assign fetch = (write_ptr != read_ptr) && (!head_valid || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      if (fetch) head_valid <= 1'b1;
      else if (pop) head_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // A fetch reads only rows written in earlier cycles, and the loader's
  // credits keep a push off the word of the head.
  etn_ram_1r1w #(
      .WORDS(CUT_QUEUE_ROWS),
      .WIDTH(Width)
  ) u_rows (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr),
      .wdata({push_step, push_row, push_bank, push_data}),
      .re   (fetch),
      .raddr(read_ptr),
      .rdata({head_step, head_row, head_bank, head_data})
  );

endmodule : etn_cut_queue
