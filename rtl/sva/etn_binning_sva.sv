// =============================================================================
// etn_binning_sva.sv : binning schedule and cut queue checks
// =============================================================================

module etn_binning_sva
  import etn_pkg::*;
#(
    parameter  int FEATURES = DEF_FEATURES,
    localparam int RowW     = $clog2(beats_of(FEATURES)) + CUT_STEPS - 1,
    localparam int StepW    = $clog2(CUT_STEPS)
) (
    input logic clk,
    input logic rst_n,

    // feature beats
    input logic              feat_valid,
    input logic [BEAT_W-1:0] feat_beat,
    input logic              feat_last,
    input logic [ TAG_W-1:0] feat_tag,
    input logic [BANK_W-1:0] feat_bank,
    input logic              feat_model_bank,
    input logic              feat_scrub,
    input logic [STEP_W-1:0] feat_step,
    input logic              feat_lead,

    // loader rows
    input logic                      load_we,
    input img_section_e              load_section,
    input logic         [       2:0] load_index,
    input logic         [ ROW_W-1:0] load_row,
    input logic         [WORD_W-1:0] load_data,
    input logic                      load_bank,
    input logic                      cut_free,

    // step RAM reads and queued row writes
    input logic [CUT_STEPS-1:0] step_read,
    input logic [CUT_STEPS-1:0] step_model_bank,
    input logic [CUT_STEPS-1:0] cut_write,
    input logic [    StepW-1:0] head_step,
    input logic [     RowW-1:0] head_row,
    input logic                 head_bank,
    input logic [   WORD_W-1:0] head_data,

    // bin writes
    input logic                   bin_valid,
    input logic [     BEAT_W-1:0] bin_beat,
    input logic [LANES*BIN_W-1:0] bin_values,
    input logic [      TAG_W-1:0] bin_tag,
    input logic [     BANK_W-1:0] bin_bank,
    input logic                   bin_model_bank,
    input logic                   bin_scrub,
    input logic [     STEP_W-1:0] bin_step
);

  localparam int Latency = T_BIN - 1 - T_FEAT;
  localparam int BEATS = beats_of(FEATURES);
  localparam int AddrW = $clog2(CUT_QUEUE_ROWS);
  localparam int RowEntryW = StepW + RowW + 1 + WORD_W;

  // ---------------------------------------------------------------------------
  // History of the feature port
  // ---------------------------------------------------------------------------
  logic [ Latency:0]             valid_line;
  logic [ Latency:0][BEAT_W-1:0] beat_line;
  logic [ Latency:0][ TAG_W-1:0] tag_line;
  logic [ Latency:0][BANK_W-1:0] bank_line;
  logic [ Latency:0]             model_bank_line;
  logic [ Latency:0]             scrub_line;
  logic [ Latency:0][STEP_W-1:0] step_line;
  logic                          open_q;
  logic                          lead_q;
  logic [BEAT_W-1:0]             beat_q;

  assign valid_line[0]      = feat_valid;
  assign beat_line[0]       = feat_beat;
  assign tag_line[0]        = feat_tag;
  assign bank_line[0]       = feat_bank;
  assign model_bank_line[0] = feat_model_bank;
  assign scrub_line[0]      = feat_scrub;
  assign step_line[0]       = feat_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line[Latency:1] <= '0;
      open_q                <= 1'b0;
      lead_q                <= 1'b0;
    end else begin
      valid_line[Latency:1] <= valid_line[Latency-1:0];
      open_q                <= feat_valid && !feat_last;
      lead_q                <= feat_lead;
    end
  end

  always_ff @(posedge clk) begin
    beat_line[Latency:1]       <= beat_line[Latency-1:0];
    tag_line[Latency:1]        <= tag_line[Latency-1:0];
    bank_line[Latency:1]       <= bank_line[Latency-1:0];
    model_bank_line[Latency:1] <= model_bank_line[Latency-1:0];
    scrub_line[Latency:1]      <= scrub_line[Latency-1:0];
    step_line[Latency:1]       <= step_line[Latency-1:0];
    beat_q                     <= feat_beat;
  end

  // ---------------------------------------------------------------------------
  // Beat order on the feature port
  // ---------------------------------------------------------------------------
  // Step 0 is read ahead of the feature, which works only when the beats of
  // a crossing follow each other from beat 0 on consecutive cycles, with the
  // lead in the cycle before beat 0.
  a_feat_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q |-> feat_valid && feat_beat == beat_q + 1'b1);

  a_feat_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) feat_valid && !open_q |-> feat_beat == '0);

  a_lead_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lead_q == (feat_valid && !open_q));

  a_lead_alone :
  assert property (@(posedge clk) disable iff (!rst_n) feat_lead |-> !(feat_valid && !feat_last));

  a_model_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q || lead_q |-> feat_model_bank == model_bank_line[1]);

  a_scrub_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q || lead_q |-> feat_scrub == scrub_line[1] && feat_step == step_line[1]);

  // ---------------------------------------------------------------------------
  // Bins follow their beat by a fixed latency
  // ---------------------------------------------------------------------------
  a_bin_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid == valid_line[Latency]);

  a_bin_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid |-> bin_beat == beat_line[Latency] && bin_tag == tag_line[Latency]
        && bin_bank == bank_line[Latency] && bin_model_bank == model_bank_line[Latency]);

  a_bin_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid |-> bin_scrub == scrub_line[Latency] && bin_step == step_line[Latency]);

  a_bin_known :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid |-> !$isunknown(bin_values));

  // ---------------------------------------------------------------------------
  // Rows of the cut queue
  // ---------------------------------------------------------------------------
  // Every pushed row is kept here until it is written, so each write is
  // matched to the oldest row still waiting.
  logic                 push;
  logic                 written;
  logic                 written_q;
  logic [RowEntryW-1:0] rows      [CUT_QUEUE_ROWS];
  logic [    AddrW-1:0] row_in;
  logic [    AddrW-1:0] row_out;
  logic [      AddrW:0] stored;

  assign push    = load_we && load_section == SEC_CUT && load_index < 3'(CUT_STEPS);
  assign written = |cut_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_in    <= '0;
      row_out   <= '0;
      stored    <= '0;
      written_q <= 1'b0;
    end else begin
      if (push) row_in <= row_in + 1'b1;
      if (written) row_out <= row_out + 1'b1;
      stored    <= stored + (AddrW + 1)'(push) - (AddrW + 1)'(written);
      written_q <= written;
    end
  end

  always_ff @(posedge clk) begin
    if (push) rows[row_in] <= {load_index[StepW-1:0], load_row[RowW-1:0], load_bank, load_data};
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> stored < (AddrW + 1)'(CUT_QUEUE_ROWS));

  a_push_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> int'(load_row) < (BEATS << load_index));

  a_write_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cut_write));

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (cut_write & step_read) == '0);

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    written |-> stored != '0 && cut_write[head_step]
        && rows[row_out] == {head_step, head_row, head_bank, head_data});

  a_free_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) cut_free == written_q);

  // The loader writes only a bank that no crossing in binning reads
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_bank
    a_write_idle_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      written && step_read[j] |-> step_model_bank[j] != head_bank);
  end

endmodule : etn_binning_sva

bind etn_binning etn_binning_sva #(
    .FEATURES(FEATURES)
) u_etn_binning_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .feat_valid     (feat.valid),
    .feat_beat      (feat.beat),
    .feat_last      (feat.last),
    .feat_tag       (feat.tag),
    .feat_bank      (feat.bank),
    .feat_model_bank(feat.model_bank),
    .feat_scrub     (feat.scrub),
    .feat_step      (feat.step),
    .feat_lead      (feat.lead),
    .load_we        (load.we),
    .load_section   (load.section),
    .load_index     (load.index),
    .load_row       (load.row),
    .load_data      (load.data),
    .load_bank      (load.bank),
    .cut_free       (load.cut_free),
    .step_read      (step_read),
    .step_model_bank(step_model_bank),
    .cut_write      (cut_write),
    .head_step      (head_step),
    .head_row       (head_row),
    .head_bank      (head_bank),
    .head_data      (head_data),
    .bin_valid      (bin_wr.valid),
    .bin_beat       (bin_wr.beat),
    .bin_values     (bin_wr.values),
    .bin_tag        (bin_wr.tag),
    .bin_bank       (bin_wr.bank),
    .bin_model_bank (bin_wr.model_bank),
    .bin_scrub      (bin_wr.scrub),
    .bin_step       (bin_wr.step)
);
