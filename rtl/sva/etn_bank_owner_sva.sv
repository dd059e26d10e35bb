// =============================================================================
// etn_bank_owner_sva.sv : table writes stay off banks in use
// =============================================================================

module etn_bank_owner_sva
  import etn_pkg::*;
#(
    parameter int ENGINES = DEF_ENGINES,
    parameter int DEPTH   = DEF_DEPTH
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cut_write,
    input logic                           cut_bank,
    input logic                           load_we,
    input img_section_e                   load_section,
    input logic                           load_bank,
    input logic                           active,
    input logic         [MODEL_BANKS-1:0] reading,

    // crossing labels, at cycle T_META of each crossing
    input logic meta_valid,
    input logic meta_model_bank,
    input logic meta_scrub
);

  localparam int ScoreCycle = t_score(DEPTH, ENGINES);

  a_cut_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_write |-> !reading[cut_bank] && active != cut_bank && cut_bank == load_bank);

  // ---------------------------------------------------------------------------
  // Writes against the crossings that took each bank
  // ---------------------------------------------------------------------------
  // A crossing's bank is seen at its label, T_META cycles after its cycle 0,
  // so the writes since its cycle 0 are checked there and the later ones up
  // to its cycle T_SCORE as they come. This does not use the reading bits, so
  // it also holds the drain rule to scrub crossings of the shadow.
  logic                              table_write;
  logic            [MODEL_BANKS-1:0] bank_write;
  longint unsigned                   cycle_q;
  longint unsigned                   last_write_q [MODEL_BANKS];
  logic            [MODEL_BANKS-1:0] written_q;
  longint unsigned                   read_until_q [MODEL_BANKS];
  logic            [MODEL_BANKS-1:0] read_once_q;
  longint unsigned                   scrub_until_q[MODEL_BANKS];
  logic            [MODEL_BANKS-1:0] scrub_once_q;
  longint unsigned                   label_cycle0;

  assign table_write = load_we && (load_section inside {SEC_CONST0, SEC_CONST1, SEC_NODE, SEC_LEAF});
  assign label_cycle0 = cycle_q - longint'(T_META);

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_write
    assign bank_write[b] = (table_write && load_bank == 1'(b)) || (cut_write && cut_bank == 1'(b));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q      <= 0;
      written_q    <= '0;
      read_once_q  <= '0;
      scrub_once_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int b = 0; b < MODEL_BANKS; b++) begin
        if (bank_write[b]) begin
          last_write_q[b] <= cycle_q;
          written_q[b]    <= 1'b1;
        end
      end
      if (meta_valid) begin
        read_until_q[meta_model_bank] <= label_cycle0 + longint'(ScoreCycle);
        read_once_q[meta_model_bank]  <= 1'b1;
      end
      if (meta_valid && meta_scrub) begin
        scrub_until_q[meta_model_bank] <= label_cycle0 + longint'(ScoreCycle);
        scrub_once_q[meta_model_bank]  <= 1'b1;
      end
    end
  end

  // No write of the bank from cycle 0 of the labelled crossing until now
  a_label_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid && written_q[meta_model_bank] && cycle_q >= longint'(T_META) |->
      last_write_q[meta_model_bank] < label_cycle0);

  for (genvar b = 0; b < MODEL_BANKS; b++) begin : g_owner
    a_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[b] && read_once_q[b] |-> cycle_q > read_until_q[b]);

    // The same for the last scrub crossing of the bank alone
    a_scrub_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[b] && scrub_once_q[b] |-> cycle_q > scrub_until_q[b]);
  end

  a_label_write :
  assert property (@(posedge clk) disable iff (!rst_n) meta_valid |-> !bank_write[meta_model_bank]);

endmodule : etn_bank_owner_sva

bind etn_top etn_bank_owner_sva #(
    .ENGINES(ENGINES),
    .DEPTH  (DEPTH)
) u_etn_bank_owner_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cut_write      (|u_binning.cut_write),
    .cut_bank       (u_binning.head_bank),
    .load_we        (load.we),
    .load_section   (load.section),
    .load_bank      (load.bank),
    .active         (model_bank.active),
    .reading        (model_bank.reading),
    .meta_valid     (xing_meta.valid),
    .meta_model_bank(xing_meta.meta.model_bank),
    .meta_scrub     (xing_meta.meta.scrub)
);
