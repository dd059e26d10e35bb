// =============================================================================
// etn_bin_bank.sv : three bin banks and the shared level control
// =============================================================================

module etn_bin_bank
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int DEPTH    = DEF_DEPTH
) (
    input logic           clk,
    input logic           rst_n,
          etn_time_if.dst timebase,
          etn_bin_if.dst  bin_wr,
          etn_bank_if.src bank
);

  localparam int Banks = 3;
  localparam int Beats = beats_of(FEATURES);
  localparam int BeatBinW = LANES * BIN_W;
  localparam int WaitW = 4;

  // The start register is loaded in the cycle before the level 0 address of
  // slot 0, counted from the end of the cycle that writes the last beat.
  localparam logic [WaitW-1:0] StartWait = WaitW'(T_E0 - T_BIN - Beats);
  localparam logic [WaitW-1:0] WaitLast = 1;
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS - 1);

  typedef logic [Banks-1:0] bank_hot_t;

  // ---------------------------------------------------------------------------
  // Bin storage
  // ---------------------------------------------------------------------------
  logic [Banks-1:0][         Beats-1:0] beat_we;
  logic [Banks-1:0][         Beats-1:0] beat_clk;
  logic [Banks-1:0]                     bank_last;
  logic [Banks-1:0][FEATURES*BIN_W-1:0] bank_bins;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar k = 0; k < Beats; k++) begin : g_beat
      localparam logic [BANK_W-1:0] Bank = BANK_W'(b);
      localparam logic [BEAT_W-1:0] Beat = BEAT_W'(k);

      logic [BeatBinW-1:0] beat_bins;

      assign beat_we[b][k] = bin_wr.valid && (bin_wr.bank == Bank) && (bin_wr.beat == Beat);

      etn_clock_gate u_gate (
          .clk (clk),
          .en  (beat_we[b][k]),
          .gclk(beat_clk[b][k])
      );

      always_ff @(posedge beat_clk[b][k]) begin
        beat_bins <= bin_wr.values;
      end

      assign bank_bins[b][k*BeatBinW+:BeatBinW] = beat_bins;
    end

    assign bank_last[b] = beat_we[b][Beats-1];
  end

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------
  logic                  wr_last;
  bank_hot_t             bank_valid;
  logic      [TAG_W-1:0] bank_tag   [Banks];
  bank_hot_t             bank_model;
  bank_hot_t             bank_scrub;
  logic      [DEPTH-1:0] bank_step  [Banks];
  logic      [WaitW-1:0] start_wait;
  logic                  start_now;

  assign wr_last   = |bank_last;
  assign start_now = (start_wait == WaitLast);

  // A bank turns valid when its last beat is written and is consumed when its
  // evaluation starts, so a bank that was not written again is never rerun.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= '0;
      start_wait <= '0;
    end else begin
      bank_valid <= (start_now ? '0 : bank_valid) | bank_last;
      if (wr_last) start_wait <= StartWait;
      else if (start_wait != '0) start_wait <= start_wait - 1'b1;
    end
  end

  // The step on the bus is zero-extended from DEPTH bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_W-1:0] wr_step;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_step = bin_wr.step;

  // Tag, model bank and scrub step of the crossing held in each bank
  for (genvar b = 0; b < Banks; b++) begin : g_tag
    always_ff @(posedge clk) begin
      if (bank_last[b]) begin
        bank_tag[b]   <= bin_wr.tag;
        bank_model[b] <= bin_wr.model_bank;
        bank_scrub[b] <= bin_wr.scrub;
        bank_step[b]  <= wr_step[DEPTH-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot sequence
  // ---------------------------------------------------------------------------
  logic                   start_valid;
  logic      [SLOT_W-1:0] start_slot;
  bank_hot_t              start_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      start_slot  <= '0;
      start_bank  <= '0;
    end else if (start_now) begin
      start_valid <= 1'b1;
      start_slot  <= '0;
      start_bank  <= bank_valid;
    end else if (start_valid && start_slot != LastSlot) begin
      start_slot <= start_slot + 1'b1;
    end else begin
      start_valid <= 1'b0;
      start_slot  <= '0;
      start_bank  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Level stages
  // ---------------------------------------------------------------------------
  // Stage DEPTH is the leaf table read and stage DEPTH+1 the leaf register.
  logic      [DEPTH+1:0]             stage_valid;
  logic      [DEPTH+1:0][SLOT_W-1:0] stage_slot;
  bank_hot_t [  DEPTH:0]             stage_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_slot  <= '0;
      stage_bank  <= '0;
    end else begin
      stage_valid   <= {stage_valid[DEPTH:0], start_valid};
      stage_slot[0] <= start_slot;
      stage_bank[0] <= start_bank;
      for (int s = 1; s <= DEPTH + 1; s++) stage_slot[s] <= stage_slot[s-1];
      for (int s = 1; s <= DEPTH; s++) stage_bank[s] <= stage_bank[s-1];
    end
  end

  // Bank select of each level, zero while the level is idle
  always_comb begin
    for (int l = 0; l < DEPTH; l++) begin
      bank.level_bins[l] = '0;
      for (int b = 0; b < Banks; b++) begin
        bank.level_bins[l] = bank.level_bins[l] | (bank_bins[b] & {(FEATURES * BIN_W) {stage_bank[l][b]}});
      end
    end
  end

  // Model bank of each stage, by the same bank select
  logic           start_model;
  logic [DEPTH:0] stage_model;

  always_comb begin
    start_model = |(start_bank & bank_model);
    for (int s = 0; s <= DEPTH; s++) stage_model[s] = |(stage_bank[s] & bank_model);
  end

  // Forced branches of a scrub crossing, by the bank select of each level.
  // This one control path drives the compare of every engine.
  logic [DEPTH-1:0] level_force;
  logic [DEPTH-1:0] level_branch;

  always_comb begin
    for (int l = 0; l < DEPTH; l++) begin
      level_force[l]  = 1'b0;
      level_branch[l] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        level_force[l]  = level_force[l] | (stage_bank[l][b] & bank_scrub[b]);
        level_branch[l] = level_branch[l] | (stage_bank[l][b] & bank_step[b][l]);
      end
    end
  end

  // Leaf tag and model bank, read one cycle ahead of the leaf port
  logic [TAG_W-1:0] leaf_tag;
  logic [TAG_W-1:0] leaf_tag_read;
  logic             leaf_model;

  always_comb begin
    leaf_tag_read = '0;
    for (int b = 0; b < Banks; b++) begin
      leaf_tag_read = leaf_tag_read | (bank_tag[b] & {TAG_W{stage_bank[DEPTH][b]}});
    end
  end

  always_ff @(posedge clk) begin
    leaf_tag   <= leaf_tag_read;
    leaf_model <= stage_model[DEPTH];
  end

  assign bank.start_valid = start_valid;
  assign bank.start_slot  = start_slot;
  assign bank.level_valid = stage_valid[DEPTH-1:0];
  assign bank.level_slot  = stage_slot[DEPTH-1:0];
  assign bank.leaf_valid  = stage_valid[DEPTH+1];
  assign bank.leaf_slot   = stage_slot[DEPTH+1];
  assign bank.leaf_tag    = leaf_tag;

  assign bank.start_model_bank = start_model;
  assign bank.level_model_bank = stage_model[DEPTH-1:0];
  assign bank.leaf_model_bank  = leaf_model;

  assign bank.level_force  = level_force;
  assign bank.level_branch = level_branch;

endmodule : etn_bin_bank
