// =============================================================================
// etn_spy_capture_cover.sv : spy frame cover points
// =============================================================================

module etn_spy_capture_cover
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     open_now,
    input logic                     truncate,
    input logic                     park_mode,
    input logic                     parked,
    input logic [FRAME_COUNT_W-1:0] frames,
    input logic [FRAME_COUNT_W-1:0] ring_step
);

  spy_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) truncate);

  // A parked frame opens in the last store of a ring of two or more, after a
  // parked frame, so the ring wraps while parked
  spy_park_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_now && park_mode && parked && ring_step == frames && frames > FRAME_COUNT_W'(1));

endmodule : etn_spy_capture_cover

bind etn_spy_capture etn_spy_capture_cover u_etn_spy_capture_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .open_now (open_now),
    .truncate (truncate),
    .park_mode(park_mode),
    .parked   (parked_q),
    .frames   (frames),
    .ring_step(ring_step)
);
