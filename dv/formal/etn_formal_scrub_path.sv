// =============================================================================
// etn_formal_scrub_path.sv : forced reads of scrub crossings in the engine
// =============================================================================

module etn_formal_scrub_path
  import etn_pkg::*;
#(
    parameter int FEATURES = 16,
    parameter int DEPTH    = 4
) (
    input logic rst_n,

    // one crossing of bins a slot, free
    input logic                   write_crossing,
    input logic [      TAG_W-1:0] tag,
    input logic                   model_bank,
    input logic                   scrub,
    input logic [     STEP_W-1:0] step,
    input logic [LANES*BIN_W-1:0] values,

    // table words
    input logic [ DEPTH-1:0][NODE_RAM_W-1:0] free_node,
    input logic [LEAF_W-1:0]                 free_leaf
);

  localparam int Beats = beats_of(FEATURES);
  localparam int Banks = 3;
  localparam int WritePhase = (T_BIN - 1) % XING_CYCLES;
  localparam int StartDelay = T_E0 - T_BIN - Beats + 1;
  localparam int History = StartDelay + SLOTS + DEPTH;
  localparam logic [PHASE_W-1:0] LastPhase = PHASE_W'(XING_CYCLES - 1);

  // ===========================================================================
  // Units
  // ===========================================================================
  logic clk;

  etn_formal_clock u_clock (.clk(clk));

  etn_time_if timebase ();
  etn_bin_if bin_wr ();
  etn_load_if load ();
  etn_bank_if #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) bank ();

  logic [LEAF_W-1:0] leaf;
  logic              fail;

  etn_bin_bank #(
      .FEATURES(FEATURES),
      .DEPTH   (DEPTH)
  ) u_bin_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .timebase(timebase.dst),
      .bin_wr  (bin_wr.dst),
      .bank    (bank.src)
  );

  etn_engine #(
      .FEATURES (FEATURES),
      .DEPTH    (DEPTH),
      .ENGINE_ID(0)
  ) u_engine (
      .clk (clk),
      .bank(bank.dst),
      .load(load.dst),
      .leaf(leaf),
      .fail(fail)
  );

  // No table write, because a load never writes a bank that a crossing reads
  assign load.we      = 1'b0;
  assign load.section = SEC_HEADER;
  assign load.index   = '0;
  assign load.group   = 1'b0;
  assign load.row     = '0;
  assign load.data    = '0;
  assign load.bank    = 1'b0;

  // ===========================================================================
  // Crossings
  // ===========================================================================
  // The beats of a crossing are written on consecutive cycles from the phase
  // that binning gives them, into the bin banks in turn. Which crossings are
  // written and what they carry is free.
  logic [PHASE_W-1:0] phase;
  logic [  TAG_W-1:0] xseq;
  logic [ BANK_W-1:0] write_bank;
  logic [ BEAT_W-1:0] beat;
  logic               beating;
  logic               first_beat;
  logic [  TAG_W-1:0] held_tag;
  logic               held_model_bank;
  logic               held_scrub;
  logic [ STEP_W-1:0] held_step;

  assign first_beat = (phase == PHASE_W'(WritePhase)) && write_crossing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase      <= '0;
      xseq       <= '0;
      write_bank <= '0;
      beating    <= 1'b0;
      beat       <= '0;
    end else begin
      phase <= (phase == LastPhase) ? '0 : phase + 1'b1;
      if (phase == LastPhase) xseq <= xseq + 1'b1;
      if (phase == PHASE_W'(WritePhase)) begin
        write_bank <= (write_bank == BANK_W'(Banks - 1)) ? '0 : write_bank + 1'b1;
      end
      if (first_beat && Beats > 1) begin
        beating <= 1'b1;
        beat    <= BEAT_W'(1);
      end else if (beating) begin
        beating <= (int'(beat) < Beats - 1);
        beat    <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      held_tag        <= tag;
      held_model_bank <= model_bank;
      held_scrub      <= scrub;
      held_step       <= step;
    end
  end

  // The bank of a later beat is the one advanced past at its first beat
  logic [BANK_W-1:0] beat_bank;

  assign beat_bank         = (write_bank == '0) ? BANK_W'(Banks - 1) : write_bank - 1'b1;

  assign bin_wr.valid      = first_beat || beating;
  assign bin_wr.beat       = first_beat ? '0 : beat;
  assign bin_wr.values     = values;
  assign bin_wr.tag        = first_beat ? tag : held_tag;
  assign bin_wr.bank       = first_beat ? write_bank : beat_bank;
  assign bin_wr.model_bank = first_beat ? model_bank : held_model_bank;
  assign bin_wr.scrub      = first_beat ? scrub : held_scrub;
  assign bin_wr.step       = first_beat ? step : held_step;

  assign timebase.locked   = 1'b1;
  assign timebase.phase    = phase;
  assign timebase.xseq     = xseq;
  assign timebase.bank     = write_bank;
  assign timebase.age      = '0;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // first and settled are formal initial values, and reset is free after the
  // first cycle. The inputs are bound in the steps with the clock low.
  logic first = 1'b1;
  logic settled = 1'b0;

  always_ff @(posedge clk) begin
    first   <= 1'b0;
    settled <= !first;
  end

  always_comb begin
    if (!clk && first) assume (!rst_n);
  end

  // ===========================================================================
  // Expected reads
  // ===========================================================================
  // Last-beat writes of the recent cycles, entry k written k cycles ago. Slot
  // s of the crossing reads level l at StartDelay + s + l cycles after its
  // last beat and its leaf one cycle after its last level.
  logic [History:1]             past_valid;
  logic [History:1]             past_scrub;
  logic [History:1]             past_model_bank;
  logic [History:1][ DEPTH-1:0] past_step;
  logic [History:1][BANK_W-1:0] past_bank;
  logic                         last_beat;

  assign last_beat = bin_wr.valid && (int'(bin_wr.beat) == Beats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[History-1:1], last_beat};
    end
    past_scrub      <= {past_scrub[History-1:1], bin_wr.scrub};
    past_model_bank <= {past_model_bank[History-1:1], bin_wr.model_bank};
    past_step       <= {past_step[History-1:1], bin_wr.step[DEPTH-1:0]};
    past_bank       <= {past_bank[History-1:1], bin_wr.bank};
  end

  // Level DEPTH stands for the leaf read
  logic [DEPTH:0]             expect_read;
  logic [DEPTH:0][SLOT_W-1:0] expect_slot;
  logic [DEPTH:0]             expect_bank;
  logic [DEPTH:0][ DEPTH-1:0] expect_step;

  always_comb begin
    for (int l = 0; l <= DEPTH; l++) begin
      expect_read[l] = 1'b0;
      expect_slot[l] = '0;
      expect_bank[l] = 1'b0;
      expect_step[l] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (past_valid[StartDelay+s+l] && past_scrub[StartDelay+s+l]) begin
          expect_read[l] = 1'b1;
          expect_slot[l] = SLOT_W'(s);
          expect_bank[l] = past_model_bank[StartDelay+s+l];
          expect_step[l] = past_step[StartDelay+s+l];
        end
      end
    end
  end

  // Node j of level l, spelled by step bits 0 to l - 1 with bit 0 first.
  // SCRUB_BREAK spells it with bit 0 last, which the proof must refute.
  function automatic logic [DEPTH-1:0] spelled(input logic [DEPTH-1:0] bits, input int length);
    logic [DEPTH-1:0] node;
    node = '0;
    for (int i = 0; i < length; i++) begin
`ifdef SCRUB_BREAK
      node[i] = bits[i];
`else
      node[length-1-i] = bits[i];
`endif
    end
    return node;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    logic [SLOT_W+l-1:0] address;
    logic [SLOT_W+l-1:0] expect_address;

    if (l == 0) begin : g_root
      assign address = u_engine.g_level[l].slot;
      assign expect_address = expect_slot[l];
    end else begin : g_inner
      logic [DEPTH-1:0] node;

      assign node = spelled(expect_step[l], l);
      assign address = {u_engine.g_level[l].slot, u_engine.g_level[l].path};
      assign expect_address = {expect_slot[l], node[l-1:0]};
    end

    always_comb begin
      if (!clk && settled && expect_read[l]) begin
        f_scrub_node :
        assert (u_engine.g_level[l].read && u_engine.g_level[l].read_bank == expect_bank[l]
            && address == expect_address);
      end
    end
  end

  logic [DEPTH-1:0] leaf_node;

  assign leaf_node = spelled(expect_step[DEPTH], DEPTH);

  always_comb begin
    if (!clk && settled && expect_read[DEPTH]) begin
      f_scrub_leaf :
      assert (u_engine.leaf_read && u_engine.leaf_read_bank == expect_bank[DEPTH]
          && u_engine.leaf_read_addr == {expect_slot[DEPTH], leaf_node});
    end
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================
  // The bin bank state against the recorded last-beat writes: the crossing
  // held in each bank, the start count, the slot sequence and the stages.
  localparam int StartWait = StartDelay - 1;
  localparam int Stages = DEPTH;

  typedef logic [Banks-1:0] bank_hot_t;

  // Own schedule first: the beat phases, and the phase and bin bank of every
  // recorded write. A crossing written k cycles ago has seen one bank step
  // for every first-beat phase since.
  localparam int LastWritePhase = (WritePhase + Beats - 1) % XING_CYCLES;
  localparam int StepAfter = (WritePhase - LastWritePhase + XING_CYCLES - 1) % XING_CYCLES + 1;

  always_comb begin
    if (!clk && settled) begin
      h_schedule :
      assert (int'(phase) < XING_CYCLES && int'(write_bank) < Banks && (!beating
          || (int'(beat) >= 1 && int'(beat) < Beats
          && int'(phase) == (WritePhase + int'(beat)) % XING_CYCLES)));
    end
  end

  for (genvar k = 1; k <= History; k++) begin : g_past
    localparam int Steps = (k - 1 >= StepAfter) ? (k - 1 - StepAfter) / XING_CYCLES + 1 : 0;

    always_comb begin
      if (!clk && settled && past_valid[k]) begin
        h_past :
        assert (int'(phase) == (LastWritePhase + k) % XING_CYCLES
            && int'(past_bank[k]) == (int'(write_bank) + 3 * Banks - 1 - Steps) % Banks);
      end
    end
  end

  for (genvar k = 1; k <= History; k++) begin : g_held
    always_comb begin
      if (!clk && settled && past_valid[k]) begin
        h_bank_held :
        assert (u_bin_bank.bank_scrub[past_bank[k]] == past_scrub[k]
            && u_bin_bank.bank_step[past_bank[k]] == past_step[k]
            && u_bin_bank.bank_model[past_bank[k]] == past_model_bank[k]
            && int'(past_bank[k]) < Banks);
      end
    end
  end

  logic                             waiting;
  int                               wait_left;
  bank_hot_t                        wait_bank;
  logic      [Stages:0]             stage_expect;
  logic      [Stages:0][SLOT_W-1:0] stage_expect_slot;
  bank_hot_t [Stages:0]             stage_expect_bank;

  // Stage index 0 stands for the slot start and index st + 1 for stage st
  always_comb begin
    waiting   = 1'b0;
    wait_left = 0;
    wait_bank = '0;
    for (int k = StartWait; k >= 1; k--) begin
      if (past_valid[k]) begin
        waiting   = 1'b1;
        wait_left = StartWait - k + 1;
        wait_bank = bank_hot_t'(1) << past_bank[k];
      end
    end
    for (int st = 0; st <= Stages; st++) begin
      stage_expect[st]      = 1'b0;
      stage_expect_slot[st] = '0;
      stage_expect_bank[st] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (past_valid[StartDelay+s+st]) begin
          stage_expect[st]      = 1'b1;
          stage_expect_slot[st] = SLOT_W'(s);
          stage_expect_bank[st] = bank_hot_t'(1) << past_bank[StartDelay+s+st];
        end
      end
    end
  end

  always_comb begin
    if (!clk && settled) begin
      h_wait :
      assert (int'(u_bin_bank.start_wait) == wait_left && u_bin_bank.bank_valid == wait_bank);
      h_start :
      assert (u_bin_bank.start_valid == stage_expect[0] && (!stage_expect[0]
          || (u_bin_bank.start_slot == stage_expect_slot[0]
          && u_bin_bank.start_bank == stage_expect_bank[0])));
    end
  end

  for (genvar st = 0; st < Stages; st++) begin : g_stage
    always_comb begin
      if (!clk && settled) begin
        h_stage :
        assert (u_bin_bank.stage_valid[st] == stage_expect[st+1] && (!stage_expect[st+1]
            || (u_bin_bank.stage_slot[st] == stage_expect_slot[st+1]
            && u_bin_bank.stage_bank[st] == stage_expect_bank[st+1])));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always_comb begin
    if (!clk && settled && rst_n) begin
      r_scrub_leaf :
      cover (expect_read[DEPTH] && expect_slot[DEPTH] == SLOT_W'(SLOTS - 1)
          && leaf_node == {DEPTH{1'b1}});
    end
  end

endmodule : etn_formal_scrub_path
