// =============================================================================
// etn_bin_bank_sva.sv : bank hazard and level sequence checks
// =============================================================================

module etn_bin_bank_sva
  import etn_pkg::*;
#(
    parameter  int FEATURES = DEF_FEATURES,
    parameter  int DEPTH    = DEF_DEPTH,
    localparam int Banks    = 3,
    localparam int Beats    = FEATURES / LANES
) (
    input logic clk,
    input logic rst_n,

    // bin writes
    input logic                         bin_valid,
    input logic [BEAT_W-1:0]            bin_beat,
    input logic [BANK_W-1:0]            bin_bank,
    input logic [ TAG_W-1:0]            bin_tag,
    input logic                         bin_model_bank,
    input logic                         bin_scrub,
    input logic [ DEPTH-1:0]            bin_step,
    input logic [ Banks-1:0][Beats-1:0] beat_we,
    input logic [ Banks-1:0]            bank_last,

    // bank state and slot sequence
    input logic [ Banks-1:0] bank_valid,
    input logic              start_valid,
    input logic [SLOT_W-1:0] start_slot,
    input logic [ Banks-1:0] start_bank,
    input logic              start_model,

    // level stages
    input logic [DEPTH+1:0]             stage_valid,
    input logic [DEPTH+1:0][SLOT_W-1:0] stage_slot,
    input logic [  DEPTH:0][ Banks-1:0] stage_bank,
    input logic [DEPTH-1:0]             level_model,
    input logic [DEPTH-1:0]             level_force,
    input logic [DEPTH-1:0]             level_branch,

    // leaf port
    input logic              leaf_valid,
    input logic [SLOT_W-1:0] leaf_slot,
    input logic [ TAG_W-1:0] leaf_tag,
    input logic              leaf_model
);

  localparam int StartDelay = T_E0 - T_BIN - Beats + 1;
  localparam int LeafDelay = t_leaf(DEPTH) - (T_BIN - 1 + Beats - 1);
  localparam int LeafStages = DEPTH + 2;
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS - 1);
  localparam logic [BEAT_W-1:0] LastBeat = BEAT_W'(Beats - 1);

  logic              last_write;
  logic [BEAT_W-1:0] prev_beat;
  logic [BANK_W-1:0] prev_bank;
  logic [ TAG_W-1:0] prev_tag;
  logic              prev_model_bank;

  assign last_write = bin_valid && (bin_beat == LastBeat);

  logic [SLOT_W-1:0]            prev_slot;
  logic [ Banks-1:0]            prev_start_bank;
  logic [ DEPTH-1:0][Banks-1:0] prev_stage_bank;
  logic [ DEPTH-1:0]            prev_stage_model;

  always_ff @(posedge clk) begin
    prev_slot        <= start_slot;
    prev_start_bank  <= start_bank;
    prev_stage_bank  <= stage_bank[DEPTH-1:0];
    prev_beat        <= bin_beat;
    prev_bank        <= bin_bank;
    prev_tag         <= bin_tag;
    prev_model_bank  <= bin_model_bank;
    prev_stage_model <= {level_model[DEPTH-2:0], start_model};
  end

  // Single-cycle history checks start one cycle after reset
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // Slot starts and last-beat writes, delayed to the leaf port
  logic [LeafStages-1:0]             start_pipe;
  logic [LeafStages-1:0][SLOT_W-1:0] slot_pipe;
  logic [ LeafDelay-1:0]             write_pipe;
  logic [ LeafDelay-1:0][ TAG_W-1:0] tag_pipe;
  logic [ LeafDelay-1:0]             model_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pipe <= '0;
      write_pipe <= '0;
    end else begin
      start_pipe <= {start_pipe[LeafStages-2:0], start_valid};
      write_pipe <= {write_pipe[LeafDelay-2:0], last_write};
    end
  end

  always_ff @(posedge clk) begin
    slot_pipe[0] <= start_slot;
    tag_pipe[0]  <= bin_tag;
    model_pipe   <= {model_pipe[LeafDelay-2:0], bin_model_bank};
    for (int s = 1; s < LeafStages; s++) slot_pipe[s] <= slot_pipe[s-1];
    for (int s = 1; s < LeafDelay; s++) tag_pipe[s] <= tag_pipe[s-1];
  end

  // Scrub flag and step of the last-beat writes, delayed to the level
  // compares of slot 0, which follow the write by StartDelay + 1 + l cycles
  localparam int ScrubDelay = StartDelay + DEPTH;

  logic [ScrubDelay-1:0]            scrub_pipe;
  logic [ScrubDelay-1:0][DEPTH-1:0] step_pipe;

  always_ff @(posedge clk) begin
    scrub_pipe   <= {scrub_pipe[ScrubDelay-2:0], bin_scrub};
    step_pipe[0] <= bin_step;
    for (int s = 1; s < ScrubDelay; s++) step_pipe[s] <= step_pipe[s-1];
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Bin writes
  // ---------------------------------------------------------------------------
  a_beat_range :
  assert property (bin_valid |-> int'(bin_beat) < Beats && int'(bin_bank) < Banks);

  a_beat_order :
  assert property (bin_valid && !last_write |=> bin_valid && bin_beat == prev_beat + 1'b1
      && bin_bank == prev_bank && bin_tag == prev_tag && bin_model_bank == prev_model_bank);

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------
  a_bank_valid_onehot :
  assert property ($onehot0(bank_valid));

  a_start_bank_onehot :
  assert property ($onehot0(start_bank));

  a_start_bank_idle :
  assert property (!start_valid |-> start_bank == '0);

  // A write lands at the end of its cycle, so no level may read that bank in
  // the next cycle. Every such reader belongs to an older crossing.
  for (genvar b = 0; b < Banks; b++) begin : g_hazard
    for (genvar l = 0; l < DEPTH; l++) begin : g_level
      a_write_hazard :
      assert property (|beat_we[b] |=> !(stage_valid[l] && stage_bank[l][b]));
    end

    a_tag_hazard :
    assert property (bank_last[b] |=> !(stage_valid[DEPTH] && stage_bank[DEPTH][b]));

    a_start :
    assert property (bank_last[b] |-> ##StartDelay start_valid && start_slot == '0 && start_bank[b]);
  end

  // ---------------------------------------------------------------------------
  // Slot sequence
  // ---------------------------------------------------------------------------
  a_slot_range :
  assert property (start_valid |-> start_slot <= LastSlot);

  a_slot_first :
  assert property (settled && $rose(start_valid) |-> start_slot == '0);

  a_slot_next :
  assert property (start_valid && start_slot != LastSlot |=> start_valid
      && start_slot == prev_slot + 1'b1 && start_bank == prev_start_bank);

  a_slot_wrap :
  assert property (start_valid && start_slot == LastSlot |=> !start_valid || start_slot == '0);

  // ---------------------------------------------------------------------------
  // Level stages
  // ---------------------------------------------------------------------------
  a_stage_first :
  assert property (settled |-> stage_valid[0] == start_pipe[0]
      && (!stage_valid[0] || (stage_slot[0] == slot_pipe[0] && stage_bank[0] == prev_start_bank)));

  for (genvar l = 1; l <= DEPTH + 1; l++) begin : g_stage
    a_stage_valid :
    assert property (settled |-> stage_valid[l] == start_pipe[l]
        && (!stage_valid[l] || stage_slot[l] == slot_pipe[l]));
  end

  for (genvar l = 1; l <= DEPTH; l++) begin : g_stage_bank
    a_stage_bank :
    assert property (settled |-> stage_bank[l] == prev_stage_bank[l-1]);
  end

  // ---------------------------------------------------------------------------
  // Model bank of each stage
  // ---------------------------------------------------------------------------
  // The bit comes from the last beat write of the crossing and stays with its
  // ten slots through every stage.
  a_model_start :
  assert property (start_valid && start_slot == '0 |-> write_pipe[StartDelay-1]
      && start_model == model_pipe[StartDelay-1]);

  a_model_start_held :
  assert property (settled && start_valid && start_slot != '0 |-> $stable(start_model));

  for (genvar l = 0; l < DEPTH; l++) begin : g_stage_model
    a_model_stage :
    assert property (settled && stage_valid[l] |-> level_model[l] == prev_stage_model[l]);

    a_model_stage_held :
    assert property (settled && stage_valid[l] && stage_slot[l] != '0 |-> $stable(level_model[l]));
  end

  // ---------------------------------------------------------------------------
  // Forced branches
  // ---------------------------------------------------------------------------
  // Level l of a scrub crossing takes bit l of its step in every slot, and an
  // idle level is never forced.
  for (genvar l = 0; l < DEPTH; l++) begin : g_force
    a_force_idle :
    assert property (!stage_valid[l] |-> !level_force[l]);

    a_force_first :
    assert property (stage_valid[l] && stage_slot[l] == '0 |-> write_pipe[StartDelay+l]
        && level_force[l] == scrub_pipe[StartDelay+l]
        && (!level_force[l] || level_branch[l] == step_pipe[StartDelay+l][l]));

    a_force_held :
    assert property (settled && stage_valid[l] && stage_slot[l] != '0 |-> $stable(
        level_force[l]
    ) && $stable(
        level_branch[l]
    ));
  end

  a_model_leaf_held :
  assert property (settled && leaf_valid && leaf_slot != '0 |-> $stable(leaf_model));

  // ---------------------------------------------------------------------------
  // Leaf port
  // ---------------------------------------------------------------------------
  a_leaf_follows_start :
  assert property (leaf_valid == start_pipe[LeafStages-1]
      && (!leaf_valid || leaf_slot == slot_pipe[LeafStages-1]));

  a_leaf_after_write :
  assert property (leaf_valid && leaf_slot == '0 |-> write_pipe[LeafDelay-1]
      && leaf_tag == tag_pipe[LeafDelay-1] && leaf_model == model_pipe[LeafDelay-1]);

  a_leaf_tag_held :
  assert property (settled && leaf_valid && leaf_slot != '0 |-> $stable(leaf_tag));

endmodule : etn_bin_bank_sva

bind etn_bin_bank etn_bin_bank_sva #(
    .FEATURES(FEATURES),
    .DEPTH   (DEPTH)
) u_etn_bin_bank_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .bin_valid     (bin_wr.valid),
    .bin_beat      (bin_wr.beat),
    .bin_bank      (bin_wr.bank),
    .bin_tag       (bin_wr.tag),
    .bin_model_bank(bin_wr.model_bank),
    .bin_scrub     (bin_wr.scrub),
    .bin_step      (bin_wr.step[DEPTH-1:0]),
    .beat_we       (beat_we),
    .bank_last     (bank_last),
    .bank_valid    (bank_valid),
    .start_valid   (start_valid),
    .start_slot    (start_slot),
    .start_bank    (start_bank),
    .start_model   (bank.start_model_bank),
    .stage_valid   (stage_valid),
    .stage_slot    (stage_slot),
    .stage_bank    (stage_bank),
    .level_model   (bank.level_model_bank),
    .level_force   (bank.level_force),
    .level_branch  (bank.level_branch),
    .leaf_valid    (bank.leaf_valid),
    .leaf_slot     (bank.leaf_slot),
    .leaf_tag      (bank.leaf_tag),
    .leaf_model    (bank.leaf_model_bank)
);
