// =============================================================================
// etn_playback_cover.sv : playback line cover points
// =============================================================================

module etn_playback_cover
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic take,
    input logic buffered,
    input logic error_line,
    input logic withdraw,
    input logic trim
);

  playmiss_late :
  cover property (@(posedge clk) disable iff (!rst_n) take && !buffered);
  playmiss_error :
  cover property (@(posedge clk) disable iff (!rst_n) take && buffered && error_line);
  play_withdraw_one :
  cover property (@(posedge clk) disable iff (!rst_n) withdraw && !trim);
  play_withdraw_trim :
  cover property (@(posedge clk) disable iff (!rst_n) trim);

endmodule : etn_playback_cover

bind etn_playback etn_playback_cover u_etn_playback_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (play.take),
    .buffered  (buffered_q != '0),
    .error_line(line_err_q[tslot_q]),
    .withdraw  (take_withdraw),
    .trim      (ar_trim)
);
