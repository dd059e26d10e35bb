// =============================================================================
// etn_write_pairing.sv : in-order pairing of AW and W bursts
// =============================================================================

module etn_write_pairing
  import etn_pkg::*;
#(
    parameter int PAIRS = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 aw_done,
    input  logic [AXI_LEN_W-1:0] awlen,
    input  logic                 w_done,
    input  logic                 wlast,
    output int                   pair_ahead,
    output int                   pair_fill,
    output int                   write_beat,
    output logic                 w_known,
    output logic [AXI_LEN_W-1:0] w_len,
    output logic [AXI_LEN_W-1:0] head_len,
    output logic                 aw_matches,
    output logic                 w_last_right
);

  localparam int PairsW = $clog2(PAIRS);

  // One queue holds AWLEN of the AWs ahead while pair_ahead is positive and
  // the beat count, less one, of the finished W bursts ahead while it is
  // negative.
  logic [AXI_LEN_W-1:0] pair_len  [PAIRS];
  logic [   PairsW-1:0] pair_head;
  logic                 w_end;
  logic                 aw_push;
  logic                 w_push;
  logic                 pair_pop;

  assign w_end = w_done && wlast;
  assign pair_fill = (pair_ahead < 0) ? -pair_ahead : pair_ahead;
  assign head_len = pair_len[pair_head];

  // AWLEN of the W burst on the pins, when its AW is known
  assign w_known = (pair_ahead > 0) || (pair_ahead == 0 && aw_done);
  assign w_len = (pair_ahead > 0) ? head_len : awlen;

  assign aw_push = aw_done && (pair_ahead > 0 || (pair_ahead == 0 && !w_end));
  assign w_push = w_end && (pair_ahead < 0 || (pair_ahead == 0 && !aw_done));
  assign pair_pop = (aw_done && pair_ahead < 0) || (w_end && pair_ahead > 0);

  // An AW behind its W burst matches the beats sent, or those sent so far
  assign aw_matches = !aw_done || pair_ahead > 0 ||
      (pair_ahead < 0 ? awlen == head_len : write_beat <= int'(awlen));
  assign w_last_right = !w_done || !w_known || (wlast == (write_beat == int'(w_len)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_head  <= '0;
      pair_ahead <= 0;
      write_beat <= 0;
    end else begin
      pair_ahead <= pair_ahead + int'(aw_done) - int'(w_end);
      if (aw_push) pair_len[pair_head+PairsW'(pair_fill)] <= awlen;
      if (w_push) pair_len[pair_head+PairsW'(pair_fill)] <= AXI_LEN_W'(write_beat);
      if (pair_pop) pair_head <= pair_head + 1'b1;
      if (w_done) write_beat <= wlast ? 0 : write_beat + 1;
    end
  end

endmodule : etn_write_pairing
