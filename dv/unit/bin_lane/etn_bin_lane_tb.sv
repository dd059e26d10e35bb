// =============================================================================
// etn_bin_lane_tb.sv : cut search lanes and cut queue against a counting model
// =============================================================================

module etn_bin_lane_tb
  import etn_pkg::*;
#(
    parameter int FEATURES  = DEF_FEATURES,
    parameter int SEED      = 1,
    parameter int LOADS     = 6,
    parameter int CROSSINGS = 150
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int CUTS = (1 << CUT_STEPS) - 1;
  localparam int Latency = T_BIN - 1 - T_FEAT;
  localparam int CutPad = 32767;
  localparam int RowsPerBank = BEATS * CUTS;
  localparam int BeatW = $clog2(BEATS);

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  etn_feat_if feat ();
  etn_load_if load ();
  etn_bin_if bin_wr ();

  etn_binning #(
      .FEATURES(FEATURES)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .feat  (feat.dst),
      .load  (load.cut),
      .bin_wr(bin_wr.src)
  );

  function automatic longint cycle_now();
    return longint'($time / 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Cut tables of both banks
  // ---------------------------------------------------------------------------
  int cuts [MODEL_BANKS][FEATURES] [CUTS];
  int count[MODEL_BANKS][FEATURES];

  // Sorted distinct cuts, padded with the largest value
  task automatic make_table(input int bank, input int feature, input int range_low,
                            input int range_high, input int size);
    bit taken [int];
    int picked[$];
    int value;
    int place;

    // Sorted by insertion because the queue sort() of Verilator 5.052 orders
    // int elements as unsigned
    while (picked.size() < size) begin
      value = range_low + int'($urandom_range(range_high - range_low));
      if (!taken.exists(value)) begin
        taken[value] = 1'b1;
        place = picked.size();
        while (place > 0 && picked[place-1] > value) place--;
        picked.insert(place, value);
      end
    end
    count[bank][feature] = size;
    for (int k = 0; k < CUTS; k++) cuts[bank][feature][k] = (k < size) ? picked[k] : CutPad;
  endtask

  task automatic make_tables(input int bank, input int table_number);
    int size;
    int low;
    int high;
    int choice;

    for (int f = 0; f < FEATURES; f++) begin
      choice = int'($urandom_range(7));
      case (choice)
        0: size = 0;
        1: size = CUTS;
        2: size = 1;
        default: size = int'($urandom_range(CUTS));
      endcase
      if (table_number < 2 && f == 0) size = 0;
      if (table_number < 2 && f == 1) size = CUTS;

      // Narrow ranges make equal features common, wide ones reach the ends
      if ($urandom_range(1) == 0) begin
        low  = -32768;
        high = 32767;
      end else begin
        low  = int'($urandom_range(65535 - 2 * CUTS)) - 32768;
        high = low + 2 * CUTS;
      end
      if (table_number < 2 && f == 1) begin
        low  = -32768;
        high = -32768 + CUTS - 1;
      end
      if (table_number < 2 && f == 2) begin
        low  = 32767 - CUTS;
        high = 32767;
      end
      make_table(bank, f, low, high, size);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------
  // Rows wait in to_send and go out at most one a cycle while the loader holds
  // a credit. A credit comes back with each cut_free pulse. Foreign writes to
  // other tables take no credit and must be ignored by binning.
  typedef struct {
    bit                foreign;
    int                step;
    int                row;
    bit                bank;
    logic [WORD_W-1:0] data;
    longint            bus;
  } row_t;

  row_t   to_send     [$];
  row_t   queued      [$];
  int     credits;
  bit     load_gaps;
  bit     load_bank;
  bit     load_queued;
  longint first_send;

  function automatic row_t cut_row(input int bank, input int step, input int row);
    row_t item;
    int   beat;
    int   prefix;
    int   index;

    beat         = row >> step;
    prefix       = row & ((1 << step) - 1);
    index        = prefix * (1 << (CUT_STEPS - step)) + (1 << (CUT_STEPS - 1 - step)) - 1;
    item.foreign = 1'b0;
    item.step    = step;
    item.row     = row;
    item.bank    = bank[0];
    item.data    = '0;
    for (int i = 0; i < LANES; i++) begin
      item.data[i*CUT_W+:CUT_W] = CUT_W'(cuts[bank][8*beat+i][index]);
    end
    return item;
  endfunction

  function automatic row_t foreign_row();
    row_t item;
    item.foreign = 1'b1;
    item.step    = 0;
    item.row     = 0;
    item.bank    = 1'b0;
    item.data    = '0;
    return item;
  endfunction

  // Rows of one bank in image order
  task automatic queue_bank(input int bank);
    for (int k = 0; k < CUT_STEPS; k++) begin
      for (int r = 0; r < (BEATS << k); r++) begin
        to_send.push_back(cut_row(bank, k, r));
        if (load_gaps && $urandom_range(7) == 0) to_send.push_back(foreign_row());
      end
    end
  endtask

  task automatic idle_load();
    load.we      <= 1'b0;
    load.section <= SEC_HEADER;
    load.index   <= '0;
    load.group   <= 1'b0;
    load.row     <= '0;
    load.data    <= '0;
    load.bank    <= load_bank;
  endtask

  // A write to another table, or to a step that does not exist
  task automatic drive_foreign();
    img_section_e section;
    section = img_section_e'($urandom_range(6));
    if (section == SEC_CUT) begin
      load.index <= 3'd7;
    end else begin
      load.index <= 3'($urandom_range(7));
    end
    load.we      <= 1'b1;
    load.section <= section;
    load.group   <= 1'($urandom_range(1));
    load.row     <= ROW_W'($urandom_range(BEATS * 64 - 1));
    load.data    <= {$urandom, $urandom, $urandom, $urandom};
    load.bank    <= load_bank;
  endtask

  task automatic drive_row(input row_t item);
    load.we      <= 1'b1;
    load.section <= SEC_CUT;
    load.index   <= 3'(item.step);
    load.group   <= 1'b0;
    load.row     <= ROW_W'(item.row);
    load.data    <= item.data;
    load.bank    <= item.bank;
  endtask

  initial begin
    credits    = CUT_QUEUE_ROWS;
    first_send = -1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        idle_load();
      end else begin
        if (load.cut_free) credits++;
        if (to_send.size() != 0 && (to_send[0].foreign || credits > 0)
            && !(load_gaps && $urandom_range(
                5
            ) == 0)) begin
          row_t item;
          item = to_send.pop_front();
          if (item.foreign) begin
            drive_foreign();
          end else begin
            drive_row(item);
            credits--;
            if (first_send < 0) first_send = cycle_now();
          end
        end else begin
          idle_load();
        end
      end
    end
  end

  function automatic bit loaded();
    return to_send.size() == 0 && queued.size() == 0 && credits == CUT_QUEUE_ROWS;
  endfunction

  // ---------------------------------------------------------------------------
  // Step RAM ports of every lane
  // ---------------------------------------------------------------------------
  logic [CUT_STEPS-1:0][LANES-1:0]                    ram_ce;
  logic [CUT_STEPS-1:0][LANES-1:0]                    ram_we;
  logic [CUT_STEPS-1:0][LANES-1:0][BeatW+CUT_STEPS:0] ram_addr;
  logic [CUT_STEPS-1:0][LANES-1:0][        CUT_W-1:0] ram_wdata;

  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_step
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign ram_ce[j][i] = u_dut.g_lane[i].u_lane.g_step[j].u_cuts.ce;
      assign ram_we[j][i] = u_dut.g_lane[i].u_lane.g_step[j].u_cuts.we;
      assign ram_addr[j][i]  = (BeatW + CUT_STEPS + 1)'(u_dut.g_lane[i].u_lane.g_step[j].u_cuts.addr);
      assign ram_wdata[j][i] = u_dut.g_lane[i].u_lane.g_step[j].u_cuts.wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Row writes and the read schedule
  // ---------------------------------------------------------------------------
  // Step 0 is due for a read in the lead cycle and in every feed cycle but the
  // last, and step j follows step 0 by j cycles. A row write may use only the
  // other cycles of its step. The oldest row must be written in the first
  // free cycle of its step once it can be: two cycles after it was on the
  // load bus, and one cycle after the row before it.
  bit     [CUT_STEPS-1:0] due_read;
  bit     [CUT_STEPS-1:0] due_line;
  bit                     wrote_q;
  int                     writes;
  int                     write_clashes;
  int                     write_misses;
  int                     most_waiting;
  longint                 last_write;
  int                     busy_cycles;
  int                     reads         [CUT_STEPS];
  int                     errors;

  assign due_read = {due_line[CUT_STEPS-2:0], feat.lead || (feat.valid && !feat.last)};

  always @(posedge clk) begin
    longint cycle;
    int     written_step;
    row_t   item;

    cycle = cycle_now() - 1;
    if (!rst_n) begin
      due_line <= '0;
      wrote_q  <= 1'b0;
    end else begin
      written_step = -1;
      if (queued.size() != 0) busy_cycles++;

      for (int j = 0; j < CUT_STEPS; j++) begin
        if (ram_we[j] != '0 && ram_we[j] != '1) begin
          $display("ERROR cycle %0d: step %0d written in lanes %b only", cycle, j, ram_we[j]);
          errors++;
        end
        if ((ram_ce[j] & ~ram_we[j]) != (due_read[j] ? '1 : '0)) begin
          $display("ERROR cycle %0d: step %0d reads %b, due %0b", cycle, j, ram_ce[j] & ~ram_we[j],
                   due_read[j]);
          errors++;
        end
        if (due_read[j]) reads[j]++;
        if (ram_we[j][0]) begin
          if (due_read[j]) begin
            $display("ERROR cycle %0d: step %0d written in a read cycle", cycle, j);
            write_clashes++;
            errors++;
          end
          if (written_step >= 0) begin
            $display("ERROR cycle %0d: steps %0d and %0d written together", cycle, written_step, j);
            errors++;
          end
          written_step = j;
        end
      end

      // The row must be the oldest one queued
      if (written_step < 0 && queued.size() != 0 && !due_read[queued[0].step]
          && queued[0].bus + 2 <= cycle && last_write + 1 <= cycle) begin
        $display("ERROR cycle %0d: row %0d of step %0d not written in a free cycle", cycle,
                 queued[0].row, queued[0].step);
        write_misses++;
        errors++;
      end
      if (written_step >= 0) begin
        writes++;
        last_write = cycle;
        if (queued.size() == 0) begin
          $display("ERROR cycle %0d: step %0d written with no row queued", cycle, written_step);
          errors++;
        end else begin
          item = queued.pop_front();
          if (item.step != written_step) begin
            $display("ERROR cycle %0d: step %0d written, oldest row is of step %0d", cycle,
                     written_step, item.step);
            errors++;
          end
          for (int i = 0; i < LANES; i++) begin
            if (ram_addr[written_step][i] != (BeatW + CUT_STEPS + 1)'((int'(item.bank) << (BeatW + written_step)) + item.row)
                || ram_wdata[written_step][i] != item.data[i*CUT_W+:CUT_W]) begin
              $display(
                  "ERROR cycle %0d: lane %0d step %0d wrote %0h at %0h, expected %0h at row %0d of bank %0d",
                  cycle, i, written_step, ram_wdata[written_step][i], ram_addr[written_step][i],
                  item.data[i*CUT_W+:CUT_W], item.row, item.bank);
              errors++;
            end
          end
        end
      end

      // One credit per row, in the next cycle
      if (load.cut_free != wrote_q) begin
        $display("ERROR cycle %0d: cut_free %0b after a write %0b", cycle, load.cut_free, wrote_q);
        errors++;
      end
      // Rows on the load bus join the queue at the end of the cycle
      if (load.we && load.section == SEC_CUT && load.index < 3'(CUT_STEPS)) begin
        if (queued.size() + (written_step >= 0 ? 1 : 0) >= CUT_QUEUE_ROWS) begin
          $display("ERROR cycle %0d: row sent with %0d rows waiting", cycle,
                   queued.size() + (written_step >= 0 ? 1 : 0));
          errors++;
        end
        item.foreign = 1'b0;
        item.step    = int'(load.index);
        item.row     = int'(load.row);
        item.bank    = load.bank;
        item.data    = load.data;
        item.bus     = cycle;
        queued.push_back(item);
      end
      if (queued.size() > most_waiting) most_waiting = queued.size();

      due_line <= due_read;
      wrote_q  <= (written_step >= 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Expected bins
  // ---------------------------------------------------------------------------
  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] beat;
    logic [TAG_W-1:0]  tag;
    logic [BANK_W-1:0] bank;
    bit                model_bank;
    int                value[LANES];
  } expect_t;

  expect_t pending        [          $];
  int      crossings_sent;
  int      checked;
  int      checked_bank   [MODEL_BANKS];

  // Count of cuts below the value, with no search
  function automatic int count_below(input int bank, input int feature, input int value);
    int below;
    below = 0;
    for (int k = 0; k < count[bank][feature]; k++) if (cuts[bank][feature][k] < value) below++;
    return below;
  endfunction

  function automatic int pick_feature(input int bank, input int feature);
    int k;
    int size;
    int choice;
    size   = count[bank][feature];
    choice = int'($urandom_range(11));
    case (choice)
      0, 1, 2, 3: begin
        if (size == 0) return int'($urandom_range(65535)) - 32768;
        k = int'($urandom_range(size - 1));
        return cuts[bank][feature][k];
      end
      4: begin
        if (size == 0) return 0;
        k = int'($urandom_range(size - 1));
        return (cuts[bank][feature][k] > -32768) ? cuts[bank][feature][k] - 1 :
            cuts[bank][feature][k];
      end
      5: begin
        if (size == 0) return 1;
        k = int'($urandom_range(size - 1));
        return (cuts[bank][feature][k] < 32767) ? cuts[bank][feature][k] + 1 :
            cuts[bank][feature][k];
      end
      6: return -32768;
      7: return 32767;
      8: return 0;
      default: return int'($urandom_range(65535)) - 32768;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  // One crossing every XING_CYCLES cycles: the lead, then BEATS feed cycles.
  task automatic idle_feat();
    feat.valid      <= 1'b0;
    feat.beat       <= BEAT_W'($urandom);
    feat.last       <= 1'($urandom);
    feat.data       <= {$urandom, $urandom, $urandom, $urandom};
    feat.tag        <= TAG_W'($urandom);
    feat.bank       <= BANK_W'($urandom_range(2));
    feat.model_bank <= 1'($urandom);
    feat.lead       <= 1'b0;
  endtask

  task automatic send_crossing(input int bank);
    logic [TAG_W-1:0] tag;
    logic [BANK_W-1:0] bank_slot;
    logic [WORD_W-1:0] data;
    expect_t item;

    tag       = TAG_W'($urandom);
    bank_slot = BANK_W'($urandom_range(2));
    crossings_sent++;

    idle_feat();
    feat.lead       <= 1'b1;
    feat.model_bank <= bank[0];
    @(posedge clk);

    for (int b = 0; b < BEATS; b++) begin
      data = '0;
      for (int i = 0; i < LANES; i++) begin
        item.value[i] = pick_feature(bank, 8 * b + i);
        data[i*FEAT_W+:FEAT_W] = FEAT_W'(item.value[i]);
      end
      feat.valid      <= 1'b1;
      feat.beat       <= BEAT_W'(b);
      feat.last       <= (b == BEATS - 1);
      feat.data       <= data;
      feat.tag        <= tag;
      feat.bank       <= bank_slot;
      feat.model_bank <= bank[0];
      feat.lead       <= 1'b0;
      item.due        = cycle_now() + longint'(Latency);
      item.beat       = BEAT_W'(b);
      item.tag        = tag;
      item.bank       = bank_slot;
      item.model_bank = bank[0];
      pending.push_back(item);
      @(posedge clk);
    end

    for (int c = BEATS + 1; c < XING_CYCLES; c++) begin
      idle_feat();
      @(posedge clk);
    end
  endtask

  task automatic skip_crossing();
    for (int c = 0; c < XING_CYCLES; c++) begin
      idle_feat();
      @(posedge clk);
    end
  endtask

  // Bank 'bank' only, until the load of the other bank has been written
  task automatic crossings_during_load(input int bank, input bit skips);
    while (!load_queued || !loaded()) begin
      if (skips && $urandom_range(7) == 0) skip_crossing();
      else send_crossing(bank);
    end
  endtask

  task automatic alternating_crossings(input int crossings, input bit skips);
    int bank;
    bank = int'($urandom_range(1));
    for (int x = 0; x < crossings; x++) begin
      if (skips && $urandom_range(7) == 0) begin
        skip_crossing();
      end else begin
        send_crossing(bank);
        bank = 1 - bank;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor of the bins
  // ---------------------------------------------------------------------------
  // Values seen at a rising edge are those of the cycle that ends there
  always @(posedge clk) begin
    longint  cycle;
    expect_t item;
    int      got;
    int      feature;
    int      bank;

    cycle = cycle_now() - 1;
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].due == cycle) begin
        item = pending.pop_front();
        bank = int'(item.model_bank);
        if (!bin_wr.valid || bin_wr.beat != item.beat || bin_wr.tag != item.tag
            || bin_wr.bank != item.bank || bin_wr.model_bank != item.model_bank) begin
          $display(
              "ERROR cycle %0d: bin write valid %0b beat %0d tag %0d bank %0d model bank %0d, expected beat %0d tag %0d bank %0d model bank %0d",
              cycle, bin_wr.valid, bin_wr.beat, bin_wr.tag, bin_wr.bank, bin_wr.model_bank,
              item.beat, item.tag, item.bank, item.model_bank);
          errors++;
        end
        for (int i = 0; i < LANES; i++) begin
          feature = 8 * int'(item.beat) + i;
          got = int'(bin_wr.values[i*BIN_W+:BIN_W]);
          if (got != count_below(bank, feature, item.value[i])) begin
            $display("ERROR cycle %0d: bank %0d feature %0d value %0d bin %0d, expected %0d", cycle,
                     bank, feature, item.value[i], got, count_below(bank, feature, item.value[i]));
            errors++;
          end

          // Branch rule of the trees, against every padded cut
          for (int k = 0; k < CUTS; k++) begin
            if ((got <= k) != (item.value[i] <= cuts[bank][feature][k])) begin
              $display(
                  "ERROR cycle %0d: bank %0d feature %0d value %0d bin %0d breaks the branch rule at cut %0d (%0d)",
                  cycle, bank, feature, item.value[i], got, k, cuts[bank][feature][k]);
              errors++;
              break;
            end
          end
          checked++;
          checked_bank[bank]++;
        end
      end else if (bin_wr.valid) begin
        $display("ERROR cycle %0d: unexpected bin write", cycle);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  // Load 0 fills bank 0 before any crossing. Every later load fills the other
  // bank while crossings of the active bank run at full rate, and is followed
  // by crossings that alternate between the banks. Loads from the fourth on
  // add foreign writes, gaps in the rows and skipped crossings.
  task automatic run_load(input int number);
    int    target;
    int    written_before;
    int    busy_before;
    real   span_rate;
    real   busy_rate;
    string setting;

    // Bins still due are checked against the tables they were read from
    while (pending.size() != 0) begin
      idle_feat();
      @(posedge clk);
    end

    target         = number % MODEL_BANKS;
    load_gaps      = (number >= 3);
    load_bank      = target[0];
    first_send     = -1;
    load_queued    = 1'b0;
    written_before = writes;
    busy_before    = busy_cycles;
    make_tables(target, number);

    if (number == 0) begin
      queue_bank(target);
      load_queued = 1'b1;
      while (!loaded()) begin
        idle_feat();
        @(posedge clk);
      end
    end else begin
      fork
        crossings_during_load(1 - target, load_gaps);
        begin
          // The crossings of the target bank leave binning first
          repeat (2 * XING_CYCLES) @(posedge clk);
          queue_bank(target);
          load_queued = 1'b1;
        end
      join
    end

    span_rate = 10.0 * real'(writes - written_before) / real'(last_write - first_send + 1);
    busy_rate = 10.0 * real'(writes - written_before) / real'(busy_cycles - busy_before);
    if (number == 0) setting = "before any crossing";
    else if (load_gaps) setting = "beside crossings with skips and gaps in the rows";
    else setting = "beside full-rate crossings";
    $display(
        "DRAIN FEATURES=%0d load %0d bank %0d %s: %0d rows in %0d cycles, %.2f rows per 10 cycles (%.2f over cycles with rows waiting)",
        FEATURES, number, target, setting, writes - written_before, last_write - first_send + 1,
        span_rate, busy_rate);

    if (number > 0) alternating_crossings(CROSSINGS, load_gaps);
  endtask

  initial begin
    void'($urandom(SEED));
    checked        = 0;
    checked_bank   = '{default: 0};
    errors         = 0;
    writes         = 0;
    write_clashes  = 0;
    write_misses   = 0;
    most_waiting   = 0;
    last_write     = 0;
    crossings_sent = 0;
    busy_cycles    = 0;
    reads          = '{default: 0};
    load_gaps      = 1'b0;
    load_bank      = 1'b0;
    rst_n          = 1'b0;
    idle_feat();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int t = 0; t < LOADS; t++) run_load(t);

    idle_feat();
    repeat (Latency + 4) @(posedge clk);

    if (pending.size() != 0) begin
      $display("ERROR: %0d expected bin writes never seen", pending.size());
      errors++;
    end
    if (!loaded()) begin
      $display("ERROR: %0d rows never written, %0d credits", queued.size() + to_send.size(),
               credits);
      errors++;
    end
    if (writes != LOADS * RowsPerBank) begin
      $display("ERROR: %0d row writes, expected %0d", writes, LOADS * RowsPerBank);
      errors++;
    end
    $display(
        "WRITES FEATURES=%0d: %0d rows written, %0d in a read cycle of their step, %0d free cycles missed, at most %0d rows waiting",
        FEATURES, writes, write_clashes, write_misses, most_waiting);
    for (int j = 0; j < CUT_STEPS; j++) begin
      if (reads[j] != crossings_sent * BEATS) begin
        $display("ERROR: step %0d read in %0d cycles, expected %0d for %0d crossings", j, reads[j],
                 crossings_sent * BEATS, crossings_sent);
        errors++;
      end
    end
    $display("READS FEATURES=%0d: every step read in %0d cycles for %0d crossings", FEATURES,
             reads[0], crossings_sent);
    if (errors != 0 || checked_bank[0] == 0 || checked_bank[1] == 0) begin
      $display("FAIL FEATURES=%0d: %0d errors, %0d bins checked (bank 0 %0d, bank 1 %0d)",
               FEATURES, errors, checked, checked_bank[0], checked_bank[1]);
      $fatal(1);
    end
    $display("PASS FEATURES=%0d: %0d bins checked (bank 0 %0d, bank 1 %0d), %0d rows written",
             FEATURES, checked, checked_bank[0], checked_bank[1], writes);
    $finish;
  end

endmodule : etn_bin_lane_tb
