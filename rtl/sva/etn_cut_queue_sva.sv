// =============================================================================
// etn_cut_queue_sva.sv : cut row queue checks
// =============================================================================

module etn_cut_queue_sva
  import etn_pkg::*;
#(
    parameter  int ROW_BITS = 9,
    localparam int StepW    = $clog2(CUT_STEPS),
    localparam int AddrW    = $clog2(CUT_QUEUE_ROWS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                push,
    input logic                pop,
    input logic                fetch,
    input logic [   AddrW-1:0] write_ptr,
    input logic [   AddrW-1:0] read_ptr,
    input logic                head_valid,
    input logic [   StepW-1:0] head_step,
    input logic [ROW_BITS-1:0] head_row,
    input logic                head_bank
);

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [AddrW:0] unread;
  logic [AddrW:0] stored;

  assign unread = {1'b0, write_ptr - read_ptr};

  always_ff @(posedge clk) begin
    if (!rst_n) stored <= '0;
    else stored <= stored + (AddrW + 1)'(push) - (AddrW + 1)'(pop);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> stored < (AddrW + 1)'(CUT_QUEUE_ROWS));

  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= (AddrW + 1)'(CUT_QUEUE_ROWS));

  // The pointers need no wrap bit only while the head is fetched at once
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    stored == unread + (AddrW + 1)'(head_valid) && (head_valid || unread <= 1));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // The macro returns the old word on a read of the word written in the cycle
  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) fetch && push |-> write_ptr != read_ptr);

  a_head_known :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> !$isunknown(
      {head_step, head_row, head_bank}
  ) && head_step < StepW'(CUT_STEPS));

endmodule : etn_cut_queue_sva

bind etn_cut_queue etn_cut_queue_sva #(
    .ROW_BITS(ROW_BITS)
) u_etn_cut_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .fetch     (fetch),
    .write_ptr (write_ptr),
    .read_ptr  (read_ptr),
    .head_valid(head_valid),
    .head_step (head_step),
    .head_row  (head_row),
    .head_bank (head_bank)
);
