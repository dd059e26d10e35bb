// =============================================================================
// etn_bank_owner_sva.sv : cut table writes stay off banks in use
// =============================================================================

module etn_bank_owner_sva
  import etn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cut_write,
    input logic                   cut_bank,
    input logic                   load_bank,
    input logic                   active,
    input logic [MODEL_BANKS-1:0] reading
);

  a_cut_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_write |-> !reading[cut_bank] && active != cut_bank && cut_bank == load_bank);

endmodule : etn_bank_owner_sva

bind etn_top etn_bank_owner_sva u_etn_bank_owner_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .cut_write(|u_binning.cut_write),
    .cut_bank (u_binning.head_bank),
    .load_bank(load.bank),
    .active   (model_bank.active),
    .reading  (model_bank.reading)
);
