// =============================================================================
// etn_leaf_if.sv : registered leaves of all engines, one slot a cycle
// =============================================================================

interface etn_leaf_if #(
    parameter int ENGINES = etn_pkg::DEF_ENGINES
);
  import etn_pkg::*;

  logic                      valid;
  logic [        SLOT_W-1:0] slot;
  logic [         TAG_W-1:0] tag;
  logic [ENGINES*LEAF_W-1:0] leaves;
  logic                      model_bank;

  // parity failure of each engine's path, with its leaf
  logic [       ENGINES-1:0] fails;

  modport src(
      output valid,
      output slot,
      output tag,
      output leaves,
      output model_bank,
      output fails
  );
  modport dst(input valid, input slot, input tag, input leaves, input model_bank, input fails);
endinterface : etn_leaf_if
