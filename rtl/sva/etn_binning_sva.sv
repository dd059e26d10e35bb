// =============================================================================
// etn_binning_sva.sv : binning schedule checks
// =============================================================================

module etn_binning_sva
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // feature beats
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic              feat_last,
    input logic [ TAG_W-1:0] feat_tag,
    input logic [BANK_W-1:0] feat_bank,

    // bin writes
    input logic                   bin_valid,
    input logic [     BEAT_W-1:0] bin_beat,
    input logic [LANES*BIN_W-1:0] bin_values,
    input logic [      TAG_W-1:0] bin_tag,
    input logic [     BANK_W-1:0] bin_bank
);

  localparam int Latency = T_BIN - 1 - T_FEAT;

  // ---------------------------------------------------------------------------
  // History of the feature port
  // ---------------------------------------------------------------------------
  logic [ Latency:0]             valid_line;
  logic [ Latency:0][BEAT_W-1:0] beat_line;
  logic [ Latency:0][ TAG_W-1:0] tag_line;
  logic [ Latency:0][BANK_W-1:0] bank_line;
  logic                          open_q;
  logic [BEAT_W-1:0]             beat_q;

  assign valid_line[0] = feat_valid;
  assign beat_line[0]  = feat_beat;
  assign tag_line[0]   = feat_tag;
  assign bank_line[0]  = feat_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line[Latency:1] <= '0;
      open_q                <= 1'b0;
    end else begin
      valid_line[Latency:1] <= valid_line[Latency-1:0];
      open_q                <= feat_valid && !feat_last;
    end
  end

  always_ff @(posedge clk) begin
    beat_line[Latency:1] <= beat_line[Latency-1:0];
    tag_line[Latency:1]  <= tag_line[Latency-1:0];
    bank_line[Latency:1] <= bank_line[Latency-1:0];
    beat_q               <= feat_beat;
  end

  // ---------------------------------------------------------------------------
  // Beat order on the feature port
  // ---------------------------------------------------------------------------
  // Step 0 is read ahead of the feature, which works only when the beats of
  // an event follow each other from beat 0 on consecutive cycles.
  a_feat_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q |-> feat_valid && feat_beat == beat_q + 1'b1);

  a_feat_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) feat_valid && !open_q |-> feat_beat == '0);

  // ---------------------------------------------------------------------------
  // Bins follow their beat by a fixed latency
  // ---------------------------------------------------------------------------
  a_bin_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid == valid_line[Latency]);

  a_bin_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid |-> bin_beat == beat_line[Latency] && bin_tag == tag_line[Latency]
        && bin_bank == bank_line[Latency]);

  a_bin_known :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid |-> !$isunknown(bin_values));

endmodule : etn_binning_sva

bind etn_binning etn_binning_sva u_etn_binning_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .feat_valid(feat.valid),
    .feat_beat (feat.beat),
    .feat_last (feat.last),
    .feat_tag  (feat.tag),
    .feat_bank (feat.bank),
    .bin_valid (bin_wr.valid),
    .bin_beat  (bin_wr.beat),
    .bin_values(bin_wr.values),
    .bin_tag   (bin_wr.tag),
    .bin_bank  (bin_wr.bank)
);
