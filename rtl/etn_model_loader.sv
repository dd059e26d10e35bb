// =============================================================================
// etn_model_loader.sv : model image reader, checker and row writer
// =============================================================================

module etn_model_loader
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int CLASSES  = DEF_CLASSES
) (
    input logic             clk,
    input logic             rst_n,
          etn_csr_if.loader csr,
          etn_axi_rd_if.mgr axi,
          etn_load_if.src   load,

    etn_model_bank_if.loader model_bank
);

  // ---------------------------------------------------------------------------
  // Build constants
  // ---------------------------------------------------------------------------
  localparam int AddrBeatW = AXI_ADDR_W - 4;
  localparam int Beats = beats_of(FEATURES);
  localparam int Groups = groups_of(ENGINES);
  localparam logic [31:0] ImageBytes = 32'(image_words(FEATURES, ENGINES, DEPTH) * AXI_BEAT_B);
  localparam logic [15:0] MaxTrees = 16'(SLOTS * ENGINES);
  localparam int HdrSlots = 112;
  localparam logic [ROW_W-1:0] CutFirstLast = ROW_W'(Beats - 1);
  localparam logic [ROW_W-1:0] NodeFirstLast = ROW_W'(SLOTS - 1);
  localparam logic [ROW_W-1:0] LeafLast = ROW_W'(SLOTS * (1 << DEPTH) - 1);
  localparam logic [2:0] CutLastStep = 3'(CUT_STEPS - 1);
  localparam logic [2:0] NodeLastLevel = 3'(DEPTH - 1);
  localparam logic LastGroup = 1'(Groups - 1);
  localparam int OutstW = $clog2(AXI_MAX_OUTST + 1);
  localparam int CutEnd = 3 + cut_words(FEATURES);
  localparam int CutWalkW = $clog2(CutEnd + 1);
  localparam int RoomW = $clog2(CUT_QUEUE_ROWS + 1);

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  load_state_e                  state;
  logic                         finish;
  logic                         finish_ok;
  load_cause_e                  first_cause;
  logic                         length_match;
  logic                         params_ok;
  logic                         start;
  logic                         refused;
  logic                         target;
  logic                         target_busy;
  logic                         load_bank;
  logic                         abort_take;
  logic                         done_ok;
  logic                         opening;

  // beat checks
  logic                         beat;
  logic                         live;
  logic                         at_header;
  logic                         at_trailer;
  logic                         header_bad;
  logic                         length_bad;
  logic                         crc_bad;
  logic                         beat_fail;
  logic                         beat_write;
  logic                         trailer_good;
  load_cause_e                  beat_cause;

  // address generator
  logic         [AddrBeatW-1:0] next_addr;
  logic         [AddrBeatW-1:0] line_left;
  logic         [AddrBeatW-1:0] total_left;
  logic         [AddrBeatW-1:0] line_beats;
  logic         [AddrBeatW-1:0] line_next;
  logic         [AddrBeatW-1:0] stride_beats;
  logic         [          4:0] page_cap;
  logic         [          4:0] line_cap;
  logic         [          4:0] total_cap;
  logic         [          4:0] burst_beats;
  logic                         line_end;
  logic                         fresh;
  logic         [AddrBeatW-1:0] walk_addr;
  logic         [AddrBeatW-1:0] walk_next;
  logic         [AddrBeatW-1:0] walk_line;
  logic         [AddrBeatW-1:0] walk_total;
  logic         [AddrBeatW-1:0] walk_line_beats;
  logic         [AddrBeatW-1:0] walk_stride;
  logic         [ CutWalkW-1:0] walk_cut;
  logic                         issue;
  logic         [   OutstW-1:0] issued;
  logic         [AddrBeatW-1:0] ar_addr;
  logic         [          3:0] ar_len;
  logic                         ar_valid;
  logic                         ar_drop;
  logic                         walk_clk;
  logic                         request_clk;

  // cut queue credits
  logic         [ CutWalkW-1:0] cut_walk;
  logic                         cut_reserve;
  logic                         room_ok;
  logic         [    RoomW-1:0] cut_room;
  logic         [    RoomW-1:0] cut_pending;
  logic         [    RoomW-1:0] room_step;
  logic                         beat_reserved;
  logic                         cut_row;
  logic                         ar_reserved;

  // word position
  img_section_e                 section;
  logic         [          2:0] index;
  logic                         group;
  logic         [    ROW_W-1:0] row;
  logic         [    ROW_W-1:0] block_last;
  logic                         position_clk;

  // CRC
  logic         [         31:0] crc_value;
  logic                         result_clk;

  // row data
  logic                         data_clk;

  // ---------------------------------------------------------------------------
  // Start and parameter check
  // ---------------------------------------------------------------------------
  assign start = csr.load_req && (state == LS_IDLE);
  assign refused = model_bank.swap_pending;

  // While a commit waits for its activation the active bank is the target,
  // because the activation makes it the shadow
  assign target = model_bank.activating ? model_bank.active : !model_bank.active;
  assign target_busy = model_bank.reading[target];

  assign params_ok = (csr.model_base[3:0] == 4'd0) && (csr.model_len[3:0] == 4'd0) &&
      (csr.model_line[3:0] == 4'd0) && (csr.model_stride[3:0] == 4'd0) &&
      (csr.model_len != '0) && (csr.model_line != '0) && (csr.model_stride >= csr.model_line);

  // The first read is issued in the cycle before the load enters LS_READ, in
  // its start cycle or in the last cycle of its wait, so that it reaches the
  // pins in the cycle after the start
  assign opening = (start && !refused && params_ok && !target_busy) ||
      ((state == LS_WAIT) && !model_bank.reading[load_bank]);

  // ---------------------------------------------------------------------------
  // Beat checks
  // ---------------------------------------------------------------------------
  assign beat = axi.rvalid;
  assign live = (state == LS_READ) && !finish;
  assign at_header = (section == SEC_HEADER);
  assign at_trailer = (section == SEC_TRAIL);

  // Images packed before the SLOTS field hold 0 there, and are still accepted
  assign header_bad = (axi.rdata[HDR_MAGIC+:32] != IMG_MAGIC) ||
      (axi.rdata[HDR_VERSION+:8] != IMG_VERSION) ||
      (axi.rdata[HDR_FEATURES+:8] != 8'(FEATURES)) ||
      (axi.rdata[HDR_ENGINES+:8] != 8'(ENGINES)) ||
      (axi.rdata[HDR_DEPTH+:4] != 4'(DEPTH)) ||
      (axi.rdata[HDR_CLASSES+:4] != 4'(CLASSES)) ||
      (axi.rdata[HDR_TREES+:16] > MaxTrees) ||
      ((axi.rdata[HdrSlots+:8] != 8'(SLOTS)) && (axi.rdata[HdrSlots+:8] != 8'd0));

  assign length_bad = (axi.rdata[HDR_LENGTH+:32] != ImageBytes) || !length_match;

  assign crc_bad = (axi.rdata[31:0] != crc_value);

  always_comb begin
    if (axi.rresp == AXI_RESP_SLVERR) beat_cause = LC_SLVERR;
    else if (axi.rresp == AXI_RESP_DECERR) beat_cause = LC_DECERR;
    else if (at_header && header_bad) beat_cause = LC_HEADER;
    else if (at_header && length_bad) beat_cause = LC_LENGTH;
    else if (at_trailer && crc_bad) beat_cause = LC_CRC;
    else beat_cause = LC_NONE;
  end

  assign beat_fail    = live && beat && (beat_cause != LC_NONE);
  assign beat_write   = live && beat && !beat_fail;
  assign trailer_good = beat_write && at_trailer;

  // A beat checked in the same cycle as an ABORT is taken as the earlier event
  assign abort_take   = csr.abort_req && (live || (state == LS_WAIT)) && !beat_fail;

  // An ABORT in the last cycle of a good load still turns it into a failed one
  assign done_ok      = finish_ok && !csr.abort_req;

  // ---------------------------------------------------------------------------
  // Load state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= LS_IDLE;
      finish         <= 1'b0;
      finish_ok      <= 1'b0;
      first_cause    <= LC_NONE;
      length_match   <= 1'b0;
      csr.model_ok   <= 1'b0;
      csr.load_cause <= LC_NONE;
    end else begin
      if (start) begin
        csr.model_ok <= 1'b0;
        length_match <= (csr.model_len == ImageBytes);
        if (refused) begin
          state       <= LS_DRAIN;
          first_cause <= LC_SWAP;
        end else if (!params_ok) begin
          state       <= LS_DRAIN;
          first_cause <= LC_PARAM;
        end else if (target_busy) begin
          state <= LS_WAIT;
        end else begin
          state <= LS_READ;
        end
      end

      // Every crossing takes an active target up to its activation, so its
      // reader bit stays set past the activation and alone ends the wait
      if ((state == LS_WAIT) && !model_bank.reading[load_bank]) begin
        state <= LS_READ;
      end

      if (beat_fail || abort_take) begin
        state       <= LS_DRAIN;
        first_cause <= beat_fail ? beat_cause : LC_ABORT;
      end

      if (trailer_good && !csr.abort_req) begin
        finish    <= 1'b1;
        finish_ok <= 1'b1;
      end

      if ((state == LS_DRAIN) && (issued == '0) && !finish) begin
        finish    <= 1'b1;
        finish_ok <= 1'b0;
      end

      if (finish) begin
        state          <= LS_IDLE;
        finish         <= 1'b0;
        finish_ok      <= 1'b0;
        csr.model_ok   <= done_ok;
        csr.load_cause <= done_ok ? LC_OK : (finish_ok ? LC_ABORT : first_cause);
      end
    end
  end

  etn_clock_gate u_result_gate (
      .clk (clk),
      .en  (!rst_n || finish),
      .gclk(result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (!rst_n) csr.model_crc <= '0;
    else csr.model_crc <= crc_value;
  end

  assign csr.load_busy = (state != LS_IDLE);
  assign csr.load_drain = (state == LS_DRAIN);
  assign csr.load_done = finish && done_ok;
  assign csr.load_err = finish && !done_ok;

  // ---------------------------------------------------------------------------
  // Burst size
  // ---------------------------------------------------------------------------
  // Walk values, from the load registers while idle, because a read can be
  // issued in the start cycle before the walk registers are loaded
  assign fresh = (state == LS_IDLE);
  assign walk_addr = fresh ? csr.model_base[AXI_ADDR_W-1:4] : next_addr;
  assign walk_next = fresh ? csr.model_base[AXI_ADDR_W-1:4] + csr.model_stride[AXI_ADDR_W-1:4] :
      line_next;
  assign walk_line = fresh ? csr.model_line[AXI_ADDR_W-1:4] : line_left;
  assign walk_total = fresh ? csr.model_len[AXI_ADDR_W-1:4] : total_left;
  assign walk_line_beats = fresh ? csr.model_line[AXI_ADDR_W-1:4] : line_beats;
  assign walk_stride = fresh ? csr.model_stride[AXI_ADDR_W-1:4] : stride_beats;
  assign walk_cut = fresh ? CutWalkW'(CutEnd) : cut_walk;

  assign page_cap = (walk_addr[7:4] == 4'hF) ? 5'd16 - 5'(walk_addr[3:0]) : 5'd16;
  assign line_cap = (walk_line[AddrBeatW-1:4] != '0) ? 5'd16 : 5'(walk_line[3:0]);
  assign total_cap = (walk_total[AddrBeatW-1:4] != '0) ? 5'd16 : 5'(walk_total[3:0]);

  always_comb begin
    burst_beats = page_cap;
    if (line_cap < burst_beats) burst_beats = line_cap;
    if (total_cap < burst_beats) burst_beats = total_cap;
  end

  // A burst can only end the line when the rest of the line fits in it
  assign line_end = (walk_line[AddrBeatW-1:4] == '0 || walk_line == AddrBeatW'(16)) &&
      (burst_beats == line_cap);

  // No new read goes out in the cycle an error is found
  assign issue = (live || opening) && (walk_total != '0) && (issued != OutstW'(AXI_MAX_OUTST)) &&
      (!ar_valid || axi.arready) && room_ok && !beat_fail && !csr.abort_req;

  // A request that the port has not yet put on the pins is withdrawn once the
  // load ends, so a read waiting behind playback is never issued after an
  // error. A request already on the pins stays until it is accepted.
  assign ar_drop = ar_valid && !axi.arready && !axi.arshown &&
      ((state == LS_DRAIN) || beat_fail || abort_take);

  // ---------------------------------------------------------------------------
  // Address generator
  // ---------------------------------------------------------------------------
  // These registers are loaded at start, so they carry no reset. Their clock
  // runs only at start and on a read issue, and a start that issues its first
  // read loads them past that read.
  etn_clock_gate u_walk_gate (
      .clk (clk),
      .en  (start || issue),
      .gclk(walk_clk)
  );

  always_ff @(posedge walk_clk) begin
    line_beats   <= walk_line_beats;
    stride_beats <= walk_stride;
    if (!issue) begin
      next_addr  <= walk_addr;
      line_next  <= walk_next;
      line_left  <= walk_line;
      total_left <= walk_total;
      cut_walk   <= walk_cut;
    end else begin
      total_left <= walk_total - AddrBeatW'(burst_beats);
      cut_walk   <= (CutWalkW'(burst_beats) >= walk_cut) ? '0 : walk_cut - CutWalkW'(burst_beats);
      if (line_end) begin
        line_left <= walk_line_beats;
        next_addr <= walk_next;
        line_next <= walk_next + walk_stride;
      end else begin
        line_left <= walk_line - AddrBeatW'(burst_beats);
        next_addr <= walk_addr + AddrBeatW'(burst_beats);
        line_next <= walk_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read request and reads in flight
  // ---------------------------------------------------------------------------
  etn_clock_gate u_request_gate (
      .clk (clk),
      .en  (issue),
      .gclk(request_clk)
  );

  always_ff @(posedge request_clk) begin
    ar_addr     <= walk_addr;
    ar_len      <= 4'(burst_beats - 5'd1);
    ar_reserved <= cut_reserve;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      issued   <= '0;
    end else begin
      if (issue) begin
        ar_valid <= 1'b1;
      end else if (axi.arready || ar_drop) begin
        ar_valid <= 1'b0;
      end
      issued <= issued + OutstW'(issue) - OutstW'(beat && axi.rlast) - OutstW'(ar_drop);
    end
  end

  // ---------------------------------------------------------------------------
  // Cut queue credits
  // ---------------------------------------------------------------------------
  // Until the walk passes the last cut row, every beat of a read is reserved
  // in the queue at issue. A reserved beat that is not written as a cut row
  // gives its place back on arrival, and a cut row holds it until binning
  // frees it. The count runs across loads, because rows of an ended load may
  // still wait in the queue.
  assign cut_reserve   = (walk_cut != '0);
  assign room_ok       = !cut_reserve || (RoomW'(burst_beats) <= cut_room);
  assign beat_reserved = beat && (cut_pending != '0);
  assign cut_row       = beat_write && (section == SEC_CUT);

  // A read issue and a withdrawn request never meet, so one term moves beats
  // between the room and the reservation
  always_comb begin
    if (issue && cut_reserve) room_step = -RoomW'(burst_beats);
    else if (ar_drop && ar_reserved) room_step = RoomW'(ar_len) + 1'b1;
    else room_step = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_room    <= RoomW'(CUT_QUEUE_ROWS);
      cut_pending <= '0;
    end else begin
      cut_room <= cut_room + room_step + RoomW'(beat_reserved && !cut_row) + RoomW'(load.cut_free);
      cut_pending <= cut_pending - room_step - RoomW'(beat_reserved);
    end
  end

  assign axi.enabled = 1'b0;
  assign axi.arvalid = ar_valid;
  assign axi.araddr  = {ar_addr, 4'd0};
  assign axi.arlen   = AXI_LEN_W'(ar_len);

  // ---------------------------------------------------------------------------
  // Word position
  // ---------------------------------------------------------------------------
  etn_clock_gate u_position_gate (
      .clk (clk),
      .en  (!rst_n || start || beat_write),
      .gclk(position_clk)
  );

  always_ff @(posedge position_clk) begin
    if (!rst_n || start) begin
      section    <= SEC_HEADER;
      index      <= '0;
      group      <= 1'b0;
      row        <= '0;
      block_last <= '0;
    end else begin
      unique case (section)
        SEC_HEADER: section <= SEC_CONST0;
        SEC_CONST0: section <= SEC_CONST1;
        SEC_CONST1: begin
          section    <= SEC_CUT;
          block_last <= CutFirstLast;
        end
        SEC_CUT: begin
          row <= row + 1'b1;
          if (row == block_last) begin
            row <= '0;
            if (index == CutLastStep) begin
              section    <= SEC_NODE;
              index      <= '0;
              block_last <= NodeFirstLast;
            end else begin
              index      <= index + 1'b1;
              block_last <= {block_last[ROW_W-2:0], 1'b1};
            end
          end
        end
        SEC_NODE: begin
          row <= row + 1'b1;
          if (row == block_last) begin
            row <= '0;
            if (group != LastGroup) begin
              group <= 1'b1;
            end else if (index == NodeLastLevel) begin
              section    <= SEC_LEAF;
              index      <= '0;
              group      <= 1'b0;
              block_last <= LeafLast;
            end else begin
              index      <= index + 1'b1;
              group      <= 1'b0;
              block_last <= {block_last[ROW_W-2:0], 1'b1};
            end
          end
        end
        SEC_LEAF: begin
          row <= row + 1'b1;
          if (row == block_last) begin
            row <= '0;
            if (group != LastGroup) begin
              group <= 1'b1;
            end else begin
              section <= SEC_TRAIL;
              group   <= 1'b0;
            end
          end
        end
        default:    ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CRC over every word before the trailer
  // ---------------------------------------------------------------------------
  etn_crc32 u_crc32 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (start),
      .enable(beat_write && !at_trailer),
      .data  (axi.rdata),
      .crc   (crc_value)
  );

  // ---------------------------------------------------------------------------
  // Row-write bus
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) load.we <= 1'b0;
    else load.we <= beat_write;
  end

  // The tables read these only with load.we, so no reset
  always_ff @(posedge clk) begin
    load.section <= section;
    load.index   <= index;
    load.group   <= group;
    load.row     <= row;
  end

  etn_clock_gate u_data_gate (
      .clk (clk),
      .en  (beat),
      .gclk(data_clk)
  );

  // Node fields carry even parity over bits 12:0 in bit 13, inverted in the
  // lanes of an armed injection at its image word. Only the write bus gets the
  // bit, so the CRC still runs over the image as read.
  localparam int FieldW = WORD_W / ENGINE_GROUP;

  logic [      WORD_W-1:0] row_data;
  logic                    inject_armed;
  logic [  INJ_WORD_W-1:0] inject_left;
  logic [ENGINE_GROUP-1:0] inject_lanes;
  logic                    inject_hit;

  always_comb begin
    row_data = axi.rdata;
    if (section == SEC_NODE) begin
      for (int lane = 0; lane < ENGINE_GROUP; lane++) begin
        row_data[lane*FieldW+NODE_PARITY] = (^axi.rdata[lane*FieldW+:NODE_W]) ^
            (inject_hit && inject_lanes[lane]);
        row_data[lane*FieldW+NODE_RAM_W+:FieldW-NODE_RAM_W] = '0;
      end
    end
  end

  always_ff @(posedge data_clk) begin
    load.data <= row_data;
  end

  // ---------------------------------------------------------------------------
  // Parity injection
  // ---------------------------------------------------------------------------
  // Taken in the write cycle of every LOAD that is not ignored or refused. The
  // count of words to the injected one runs down with the written beats, and
  // the injection disarms at that word, whatever its section.
  assign csr.inject_take = start && !refused;
  assign inject_hit = inject_armed && (inject_left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) inject_armed <= 1'b0;
    else if (csr.inject_take) inject_armed <= csr.inject_arm;
    else if (beat_write && inject_hit) inject_armed <= 1'b0;
  end

  // Read only while armed, so no reset
  always_ff @(posedge clk) begin
    if (csr.inject_take) begin
      inject_left  <= csr.inject_word;
      inject_lanes <= csr.inject_lanes;
    end else if (beat_write) begin
      inject_left <= inject_left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Target bank and valid bits
  // ---------------------------------------------------------------------------
  logic [MODEL_BANKS-1:0] bank_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_bank  <= 1'b0;
      bank_valid <= '0;
    end else begin
      if (start && !refused) begin
        load_bank          <= target;
        bank_valid[target] <= 1'b0;
      end
      if (csr.load_done) bank_valid[load_bank] <= 1'b1;
    end
  end

  assign load.bank              = load_bank;
  assign model_bank.valid       = bank_valid;
  assign model_bank.commit      = csr.load_done;
  assign model_bank.commit_bank = load_bank;
  assign model_bank.load_wait   = (state == LS_WAIT);

endmodule : etn_model_loader
