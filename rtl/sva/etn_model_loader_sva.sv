// =============================================================================
// etn_model_loader_sva.sv : model loader protocol and order checks
// =============================================================================

module etn_model_loader_sva
  import etn_pkg::*;
#(
    parameter int FEATURES = DEF_FEATURES,
    parameter int ENGINES  = DEF_ENGINES,
    parameter int DEPTH    = DEF_DEPTH,
    parameter int ROOM_W   = $clog2(CUT_QUEUE_ROWS + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic         [ AXI_ADDR_W-1:0] model_base,
    input logic         [           31:0] model_len,
    input logic         [           31:0] model_line,
    input logic         [           31:0] model_stride,
    input logic                           load_req,
    input logic                           abort_req,
    input logic                           model_ok,
    input logic                           load_busy,
    input logic                           load_drain,
    input load_cause_e                    load_cause,
    input logic                           load_done,
    input logic                           load_err,
    input logic                           arvalid,
    input logic                           arready,
    input logic                           arshown,
    input logic         [ AXI_ADDR_W-1:0] araddr,
    input logic         [  AXI_LEN_W-1:0] arlen,
    input logic                           rvalid,
    input logic                           rlast,
    input logic                           we,
    input img_section_e                   section,
    input logic         [            2:0] index,
    input logic                           group,
    input logic         [      ROW_W-1:0] row,
    input logic                           load_bank,
    input logic                           cut_free,
    input logic         [     ROOM_W-1:0] cut_room,
    input logic         [     ROOM_W-1:0] cut_pending,
    input logic                           active,
    input logic                           activating,
    input logic                           swap_pending,
    input logic         [MODEL_BANKS-1:0] reading,
    input logic         [MODEL_BANKS-1:0] valid,
    input logic                           commit,
    input logic                           commit_bank,
    input logic                           load_wait,

    // beat data, row data and parity injection
    input logic [      WORD_W-1:0] rdata,
    input logic [      WORD_W-1:0] load_data,
    input logic                    inject_arm,
    input logic [  INJ_WORD_W-1:0] inject_word,
    input logic [ENGINE_GROUP-1:0] inject_lanes,
    input logic                    inject_take
);

  localparam int Beats = beats_of(FEATURES);
  localparam int Groups = groups_of(ENGINES);
  localparam int Words = image_words(FEATURES, ENGINES, DEPTH);

  // ---------------------------------------------------------------------------
  // Expected word position
  // ---------------------------------------------------------------------------
  typedef struct packed {
    img_section_e     section;
    logic [2:0]       index;
    logic             group;
    logic [ROW_W-1:0] row;
  } position_t;

  // Walks the image layout block by block, independent of the loader counters
  function automatic position_t position_of(input int word);
    position_t p;
    int        first;
    int        rows;
    p     = '{section: SEC_TRAIL, index: '0, group: 1'b0, row: '0};
    first = 3;
    if (word == 0) p.section = SEC_HEADER;
    else if (word == 1) p.section = SEC_CONST0;
    else if (word == 2) p.section = SEC_CONST1;
    else begin
      for (int k = 0; k < CUT_STEPS; k++) begin
        rows = Beats * (1 << k);
        if (word >= first && word < first + rows) begin
          p = '{section: SEC_CUT, index: 3'(k), group: 1'b0, row: ROW_W'(word - first)};
        end
        first += rows;
      end
      for (int l = 0; l < DEPTH; l++) begin
        for (int g = 0; g < Groups; g++) begin
          rows = SLOTS * (1 << l);
          if (word >= first && word < first + rows) begin
            p = '{section: SEC_NODE, index: 3'(l), group: 1'(g), row: ROW_W'(word - first)};
          end
          first += rows;
        end
      end
      for (int g = 0; g < Groups; g++) begin
        rows = SLOTS * (1 << DEPTH);
        if (word >= first && word < first + rows) begin
          p = '{section: SEC_LEAF, index: 3'd0, group: 1'(g), row: ROW_W'(word - first)};
        end
        first += rows;
      end
    end
    return p;
  endfunction

  logic      start;
  int        writes;
  position_t expected;

  assign start    = load_req && !load_busy;
  assign expected = position_of(writes);

  always_ff @(posedge clk) begin
    if (!rst_n || start) writes <= 0;
    else if (we) writes <= writes + 1;
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      we |-> {section, index, group, row} == expected);

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> writes < Words);

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> load_busy);

  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) load_drain |=> !we);

  // ---------------------------------------------------------------------------
  // Node parity and injection
  // ---------------------------------------------------------------------------
  // Each written word is the image word of the beat before it. Node fields
  // get even parity in bit 13 and zero above it, inverted in the injected
  // lanes of the injected word, and every other word is written as read.
  localparam int FieldW = WORD_W / ENGINE_GROUP;

  logic [      WORD_W-1:0] beat_data_q;
  logic                    armed_q;
  logic [  INJ_WORD_W-1:0] word_q;
  logic [ENGINE_GROUP-1:0] lanes_q;
  logic [ENGINE_GROUP-1:0] flipped;

  always_ff @(posedge clk) begin
    if (rvalid) beat_data_q <= rdata;
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (start && !swap_pending) begin
      armed_q <= inject_arm;
      word_q  <= inject_word;
      lanes_q <= inject_lanes;
    end
  end

  assign flipped = (armed_q && writes == int'(word_q)) ? lanes_q : '0;

  a_inject_take :
  assert property (@(posedge clk) disable iff (!rst_n) inject_take == (start && !swap_pending));

  a_row_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      we && section != SEC_NODE |-> load_data == beat_data_q);

  for (genvar lane = 0; lane < ENGINE_GROUP; lane++) begin : g_parity
    a_node_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        we && section == SEC_NODE |->
        load_data[lane*FieldW+:NODE_W] == beat_data_q[lane*FieldW+:NODE_W] &&
        load_data[lane*FieldW+NODE_RAM_W+:FieldW-NODE_RAM_W] == '0);

    a_node_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        we && section == SEC_NODE |-> (^load_data[lane*FieldW+:NODE_RAM_W]) == flipped[lane]);
  end

  // ---------------------------------------------------------------------------
  // Status and result
  // ---------------------------------------------------------------------------
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> load_busy && !model_ok);

  a_model_ok_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !model_ok && !load_done |=> !model_ok);

  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |=> model_ok && !load_busy && load_cause == LC_OK);

  a_error_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_err |=> !model_ok && !load_busy && load_cause != LC_OK && load_cause != LC_NONE);

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_done && load_err));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !load_done);

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_err |=> !load_err);

  a_busy_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_busy && !load_done && !load_err |=> load_busy);

  a_result_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (load_done || load_err) |-> load_busy);

  a_drain_busy :
  assert property (@(posedge clk) disable iff (!rst_n) load_drain |-> load_busy);

  // ---------------------------------------------------------------------------
  // ABORT
  // ---------------------------------------------------------------------------
  logic abort_taken;
  logic abort_clean;
  logic abort_seen;

  // An ABORT acts while BUSY is set and DRAIN is clear. Without a read beat in
  // its cycle nothing can be recorded before it.
  assign abort_taken = abort_req && load_busy && !load_drain;
  assign abort_clean = abort_taken && !rvalid;

  always_ff @(posedge clk) begin
    if (!rst_n || load_done || load_err) abort_seen <= 1'b0;
    else if (abort_clean) abort_seen <= 1'b1;
  end

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) abort_taken |-> load_err or ##1 load_drain);

  a_abort_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> !abort_taken && !abort_seen);

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_err && (abort_clean || abort_seen) |=> load_cause == LC_ABORT);

  a_abort_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_req && !load_busy |=> !load_busy && $stable(
      model_ok
  ) && $stable(
      load_cause
  ));

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic                  ar_waiting;
  logic                  new_request;
  logic                  ar_done;
  int                    in_flight;
  logic [AXI_ADDR_W-1:0] line_start;
  logic [AXI_ADDR_W-1:0] next_addr;
  logic [          32:0] line_rest;
  logic [          32:0] total_rest;
  logic [          31:0] line_bytes;
  logic [          31:0] stride_bytes;
  logic [          32:0] burst_bytes;

  assign new_request = arvalid && !ar_waiting;
  assign ar_done     = arvalid && arready;
  assign burst_bytes = (33'(arlen) + 33'd1) * 33'(AXI_BEAT_B);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight  <= 0;
      ar_waiting <= 1'b0;
    end else begin
      in_flight  <= in_flight + int'(ar_done) - int'(rvalid && rlast);
      ar_waiting <= arvalid && !arready;
    end
  end

  // Expected address sequence
  always_ff @(posedge clk) begin
    if (start) begin
      line_start   <= model_base;
      next_addr    <= model_base;
      line_rest    <= 33'(model_line);
      total_rest   <= 33'(model_len);
      line_bytes   <= model_line;
      stride_bytes <= model_stride;
    end else if (ar_done) begin
      total_rest <= total_rest - burst_bytes;
      if (burst_bytes == line_rest) begin
        line_start <= line_start + stride_bytes;
        next_addr  <= line_start + stride_bytes;
        line_rest  <= 33'(line_bytes);
      end else begin
        next_addr <= next_addr + AXI_ADDR_W'(burst_bytes);
        line_rest <= line_rest - burst_bytes;
      end
    end
  end

  // A request may be withdrawn only before the port has put it on the pins,
  // and only once the load has ended
  a_ar_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid || (load_drain && !$past(
      arshown
  )));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready && arshown |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 9'(araddr[11:4]) + 9'(arlen) < 9'(AXI_PAGE_B / AXI_BEAT_B));

  a_ar_address :
  assert property (@(posedge clk) disable iff (!rst_n) ar_done |-> araddr == next_addr);

  a_ar_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_done |-> burst_bytes <= line_rest && burst_bytes <= total_rest);

  a_ar_when_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_request |-> load_busy && !load_drain && !load_wait);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= AXI_MAX_OUTST);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !load_busy |-> !arvalid && in_flight == 0);

  // ---------------------------------------------------------------------------
  // Target bank, valid bits and commit
  // ---------------------------------------------------------------------------
  logic                   accepted;
  logic                   target;
  logic                   target_read;
  logic                   params_ok;
  logic                   reads_on;
  logic                   accepted_q;
  logic                   target_q;
  logic                   target_read_q;
  logic                   commit_q;
  logic                   commit_bank_q;
  logic [MODEL_BANKS-1:0] valid_q;
  logic [MODEL_BANKS-1:0] valid_start;

  assign accepted = start && !swap_pending;
  assign target = activating ? active : !active;
  assign target_read = reading[target];
  assign params_ok = (model_base[3:0] == 4'd0) && (model_len[3:0] == 4'd0) &&
      (model_line[3:0] == 4'd0) && (model_stride[3:0] == 4'd0) && (model_len != '0) &&
      (model_line != '0) && (model_stride >= model_line);
  assign reads_on = load_busy && !load_drain && !load_wait;

  // Copies compared in the cycle after a reset are reset with the design,
  // because after a reset of one cycle they would still hold the state from
  // before it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q    <= 1'b0;
      commit_q      <= 1'b0;
      commit_bank_q <= 1'b0;
      valid_q       <= '0;
    end else begin
      accepted_q    <= accepted;
      commit_q      <= commit;
      commit_bank_q <= commit_bank;
      valid_q       <= valid;
    end
  end

  always_ff @(posedge clk) begin
    target_q      <= target;
    target_read_q <= target_read;
    if (start) valid_start <= valid;
  end

  a_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted |=> load_bank == target_q && !valid[load_bank]);

  a_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) load_busy |=> $stable(load_bank));

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit == load_done && commit_bank == load_bank);

  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> valid[commit_bank]);

  a_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid & ~valid_q) != '0 |-> commit_q && valid == (valid_q | MODEL_BANKS'(1 << commit_bank_q)));

  a_valid_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_q & ~valid) != '0 |-> accepted_q);

  // The target bank is written by every accepted start, and it is read, on
  // the row-write bus, in the commit and in the wait for the bank, only after
  // one since reset. Its reset value is therefore never read, which the
  // equivalence proof of planted fault m42 (dv/formal/m42.rst) shows.
  logic bank_set;

  always_ff @(posedge clk) begin
    if (!rst_n) bank_set <= 1'b0;
    else if (accepted) bank_set <= 1'b1;
  end

  a_bank_set :
  assert property (@(posedge clk) disable iff (!rst_n) we || commit || load_wait |-> bank_set);

  // The loader writes only a shadow bank that no crossing reads. While reads
  // run no activation is pending, because a commit ends the load.
  a_shadow_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_on |-> active != load_bank && !activating && !reading[load_bank]);

  a_shadow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      we |-> !reading[load_bank] && active != load_bank);

  // ---------------------------------------------------------------------------
  // Wait for the target bank
  // ---------------------------------------------------------------------------
  a_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) load_wait |-> load_busy && !load_drain);

  a_wait_enter :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && params_ok |=> load_wait == target_read_q && load_busy && !load_drain);

  a_wait_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_wait && reading[load_bank] && !abort_req |=> load_wait);

  a_wait_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_wait && !reading[load_bank] && !abort_req |=> reads_on);

  // The first read is asked for in the cycle after the start cycle, in which
  // the load no longer waits, when the cut queue has room for a whole burst
  logic opens;

  assign opens = (accepted && params_ok && !target_read) ||
      (load_wait && !reading[load_bank] && !abort_req);

  a_first_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      opens && int'(cut_room) >= AXI_MAX_BEATS |=> new_request);

  a_wait_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) !load_wait && !accepted |=> !load_wait);

  a_wait_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_wait && abort_req |=> load_drain && !load_wait ##1 load_drain && load_err
      ##1 !load_busy && load_cause == LC_ABORT);

  // ---------------------------------------------------------------------------
  // LOAD refused while a swap is pending, and invalid parameters
  // ---------------------------------------------------------------------------
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && swap_pending |=> load_drain && !model_ok && valid == valid_start
      ##1 load_drain && load_err && valid == valid_start
      ##1 !load_busy && load_cause == LC_SWAP && valid == valid_start);

  a_refused_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) start && swap_pending |=> !arvalid [* 3]);

  a_param :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && !params_ok |=> load_drain ##1 load_drain && load_err
      ##1 !load_busy && load_cause == LC_PARAM);

  // ---------------------------------------------------------------------------
  // Cut queue credits
  // ---------------------------------------------------------------------------
  // Rows sent and not yet freed must fit the queue, and the loader's room and
  // reserved beats must account for every other place of it
  logic cut_sent;
  int   queued;
  int   beats_out;

  assign cut_sent = we && (section == SEC_CUT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued    <= 0;
      beats_out <= 0;
    end else begin
      queued    <= queued + int'(cut_sent) - int'(cut_free);
      beats_out <= beats_out + (ar_done ? int'(arlen) + 1 : 0) - int'(rvalid);
    end
  end

  a_cut_free_sent :
  assert property (@(posedge clk) disable iff (!rst_n) cut_free |-> queued > 0);

  a_cut_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued + int'(cut_sent) <= CUT_QUEUE_ROWS);

  a_cut_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(cut_room) + int'(cut_pending) + queued + int'(cut_sent) == CUT_QUEUE_ROWS);

  a_cut_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(cut_pending) <= beats_out + (arvalid ? int'(arlen) + 1 : 0));

  a_cut_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load_busy && beats_out == 0 && !arvalid |-> cut_pending == '0);

endmodule : etn_model_loader_sva

bind etn_model_loader etn_model_loader_sva #(
    .FEATURES(FEATURES),
    .ENGINES (ENGINES),
    .DEPTH   (DEPTH),
    .ROOM_W  (RoomW)
) u_etn_model_loader_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .model_base  (csr.model_base),
    .model_len   (csr.model_len),
    .model_line  (csr.model_line),
    .model_stride(csr.model_stride),
    .load_req    (csr.load_req),
    .abort_req   (csr.abort_req),
    .model_ok    (csr.model_ok),
    .load_busy   (csr.load_busy),
    .load_drain  (csr.load_drain),
    .load_cause  (csr.load_cause),
    .load_done   (csr.load_done),
    .load_err    (csr.load_err),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .arshown     (axi.arshown),
    .araddr      (axi.araddr),
    .arlen       (axi.arlen),
    .rvalid      (axi.rvalid),
    .rlast       (axi.rlast),
    .rdata       (axi.rdata),
    .we          (load.we),
    .load_data   (load.data),
    .inject_arm  (csr.inject_arm),
    .inject_word (csr.inject_word),
    .inject_lanes(csr.inject_lanes),
    .inject_take (csr.inject_take),
    .section     (load.section),
    .index       (load.index),
    .group       (load.group),
    .row         (load.row),
    .load_bank   (load.bank),
    .cut_free    (load.cut_free),
    .cut_room    (cut_room),
    .cut_pending (cut_pending),
    .active      (model_bank.active),
    .activating  (model_bank.activating),
    .swap_pending(model_bank.swap_pending),
    .reading     (model_bank.reading),
    .valid       (model_bank.valid),
    .commit      (model_bank.commit),
    .commit_bank (model_bank.commit_bank),
    .load_wait   (model_bank.load_wait)
);
