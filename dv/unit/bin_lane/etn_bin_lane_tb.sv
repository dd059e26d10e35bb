// =============================================================================
// etn_bin_lane_tb.sv : cut search lanes against a counting model
// =============================================================================

module etn_bin_lane_tb
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int SEED     = 1,
    parameter int TABLES   = 6,
    parameter int EVENTS   = 300
);

  localparam int BEATS = beats_of(FEATURES);
  localparam int CUTS = (1 << CUT_STEPS) - 1;
  localparam int Latency = T_BIN - 1 - T_FEAT;
  localparam int CutPad = 32767;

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
      .load  (load.dst),
      .bin_wr(bin_wr.src)
  );

  // ---------------------------------------------------------------------------
  // Cut tables
  // ---------------------------------------------------------------------------
  int cuts [FEATURES] [CUTS];
  int count[FEATURES];

  // Sorted distinct cuts, padded with the largest value
  task automatic make_table(input int feature, input int range_low, input int range_high,
                            input int size);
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
    count[feature] = size;
    for (int k = 0; k < CUTS; k++) cuts[feature][k] = (k < size) ? picked[k] : CutPad;
  endtask

  task automatic make_tables(input int table_number);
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
      if (table_number == 0 && f == 0) size = 0;
      if (table_number == 0 && f == 1) size = CUTS;

      // Narrow ranges make equal features common, wide ones reach the ends
      if ($urandom_range(1) == 0) begin
        low  = -32768;
        high = 32767;
      end else begin
        low  = int'($urandom_range(65535 - 2 * CUTS)) - 32768;
        high = low + 2 * CUTS;
      end
      if (table_number == 0 && f == 1) begin
        low  = -32768;
        high = -32768 + CUTS - 1;
      end
      if (table_number == 0 && f == 2) begin
        low  = 32767 - CUTS;
        high = 32767;
      end
      make_table(f, low, high, size);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Loader rows, in image order
  // ---------------------------------------------------------------------------
  task automatic idle_load();
    load.we      <= 1'b0;
    load.section <= SEC_HEADER;
    load.index   <= '0;
    load.group   <= 1'b0;
    load.row     <= '0;
    load.data    <= '0;
  endtask

  // A write to another table, which the cut RAMs must ignore
  task automatic foreign_write();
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
    @(posedge clk);
  endtask

  task automatic load_tables();
    int steps_rows;
    int beat;
    int prefix;
    int index;
    logic [WORD_W-1:0] data;

    for (int k = 0; k < CUT_STEPS; k++) begin
      steps_rows = BEATS << k;
      for (int r = 0; r < steps_rows; r++) begin
        beat   = r >> k;
        prefix = r & ((1 << k) - 1);
        index  = prefix * (1 << (CUT_STEPS - k)) + (1 << (CUT_STEPS - 1 - k)) - 1;
        data   = '0;
        for (int i = 0; i < LANES; i++) begin
          data[i*CUT_W+:CUT_W] = CUT_W'(cuts[8*beat+i][index]);
        end
        load.we      <= 1'b1;
        load.section <= SEC_CUT;
        load.index   <= 3'(k);
        load.group   <= 1'b0;
        load.row     <= ROW_W'(r);
        load.data    <= data;
        @(posedge clk);
        if ($urandom_range(3) == 0) foreign_write();
        if ($urandom_range(3) == 0) begin
          idle_load();
          @(posedge clk);
        end
      end
    end
    idle_load();
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Expected bins
  // ---------------------------------------------------------------------------
  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] beat;
    logic [TAG_W-1:0]  tag;
    logic [BANK_W-1:0] bank;
    int                value[LANES];
  } expect_t;

  expect_t pending [$];
  int      checked;
  int      errors;

  // Count of cuts below the value, with no search
  function automatic int count_below(input int feature, input int value);
    int below;
    below = 0;
    for (int k = 0; k < count[feature]; k++) if (cuts[feature][k] < value) below++;
    return below;
  endfunction

  function automatic int pick_feature(input int feature);
    int k;
    int choice;
    choice = int'($urandom_range(11));
    case (choice)
      0, 1, 2, 3: begin
        if (count[feature] == 0) return int'($urandom_range(65535)) - 32768;
        k = int'($urandom_range(count[feature] - 1));
        return cuts[feature][k];
      end
      4: begin
        if (count[feature] == 0) return 0;
        k = int'($urandom_range(count[feature] - 1));
        return (cuts[feature][k] > -32768) ? cuts[feature][k] - 1 : cuts[feature][k];
      end
      5: begin
        if (count[feature] == 0) return 1;
        k = int'($urandom_range(count[feature] - 1));
        return (cuts[feature][k] < 32767) ? cuts[feature][k] + 1 : cuts[feature][k];
      end
      6: return -32768;
      7: return 32767;
      8: return 0;
      default: return int'($urandom_range(65535)) - 32768;
    endcase
  endfunction

  function automatic longint cycle_now();
    return longint'($time / 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  task automatic idle_feat();
    feat.valid <= 1'b0;
    feat.beat  <= '0;
    feat.last  <= 1'b0;
    feat.data  <= {$urandom, $urandom, $urandom, $urandom};
    feat.tag   <= TAG_W'($urandom);
    feat.bank  <= BANK_W'($urandom_range(2));
  endtask

  task automatic send_event();
    logic [TAG_W-1:0] tag;
    logic [BANK_W-1:0] bank;
    logic [WORD_W-1:0] data;
    expect_t item;

    tag  = TAG_W'($urandom);
    bank = BANK_W'($urandom_range(2));
    for (int b = 0; b < BEATS; b++) begin
      data = '0;
      for (int i = 0; i < LANES; i++) begin
        item.value[i] = pick_feature(8 * b + i);
        data[i*FEAT_W+:FEAT_W] = FEAT_W'(item.value[i]);
      end
      feat.valid <= 1'b1;
      feat.beat  <= BEAT_W'(b);
      feat.last  <= (b == BEATS - 1);
      feat.data  <= data;
      feat.tag   <= tag;
      feat.bank  <= bank;
      item.due  = cycle_now() + longint'(Latency);
      item.beat = BEAT_W'(b);
      item.tag  = tag;
      item.bank = bank;
      pending.push_back(item);
      @(posedge clk);
    end
  endtask

  task automatic send_events(input int events);
    int gap;
    int choice;
    for (int e = 0; e < events; e++) begin
      send_event();
      choice = int'($urandom_range(5));
      case (choice)
        0, 1: gap = 0;
        2: gap = 1;
        3: gap = 10 - BEATS;
        default: gap = int'($urandom_range(4));
      endcase
      for (int g = 0; g < gap; g++) begin
        idle_feat();
        @(posedge clk);
      end
    end
    idle_feat();
    repeat (Latency + 2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Values seen at a rising edge are those of the cycle that ends there
  always @(posedge clk) begin
    longint  cycle;
    expect_t item;
    int      got;
    int      feature;

    cycle = cycle_now() - 1;
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].due == cycle) begin
        item = pending.pop_front();
        if (!bin_wr.valid || bin_wr.beat != item.beat || bin_wr.tag != item.tag
            || bin_wr.bank != item.bank) begin
          $display(
              "ERROR cycle %0d: bin write valid %0b beat %0d tag %0d bank %0d, expected beat %0d tag %0d bank %0d",
              cycle, bin_wr.valid, bin_wr.beat, bin_wr.tag, bin_wr.bank, item.beat, item.tag,
              item.bank);
          errors++;
        end
        for (int i = 0; i < LANES; i++) begin
          feature = 8 * int'(item.beat) + i;
          got = int'(bin_wr.values[i*BIN_W+:BIN_W]);
          if (got != count_below(feature, item.value[i])) begin
            $display("ERROR cycle %0d: feature %0d value %0d bin %0d, expected %0d", cycle,
                     feature, item.value[i], got, count_below(feature, item.value[i]));
            errors++;
          end

          // Branch rule of the trees, against every padded cut
          for (int k = 0; k < CUTS; k++) begin
            if ((got <= k) != (item.value[i] <= cuts[feature][k])) begin
              $display(
                  "ERROR cycle %0d: feature %0d value %0d bin %0d breaks the branch rule at cut %0d (%0d)",
                  cycle, feature, item.value[i], got, k, cuts[feature][k]);
              errors++;
              break;
            end
          end
          checked++;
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
  initial begin
    void'($urandom(SEED));
    checked = 0;
    errors  = 0;
    rst_n   = 1'b0;
    idle_feat();
    idle_load();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int t = 0; t < TABLES; t++) begin
      make_tables(t);
      load_tables();
      send_events(EVENTS);
    end

    if (pending.size() != 0) begin
      $display("ERROR: %0d expected bin writes never seen", pending.size());
      errors++;
    end
    if (errors != 0 || checked == 0) begin
      $display("FAIL FEATURES=%0d: %0d errors, %0d bins checked", FEATURES, errors, checked);
      $fatal(1);
    end
    $display("PASS FEATURES=%0d: %0d bins checked", FEATURES, checked);
    $finish;
  end

endmodule : etn_bin_lane_tb
