// =============================================================================
// etn_model_bank_if.sv : model bank state, swap and load control
// =============================================================================

interface etn_model_bank_if;
  import etn_pkg::*;

  // commands from the registers
  logic                          swap_req;
  logic                          swap_with_load;
  logic        [    ORBIT_W-1:0] swap_orbit;

  // bank state of the timebase
  logic                          active;
  logic                          activating;
  logic                          swap_pending;
  swap_cause_e                   swap_cause;
  logic                          swap_done;
  logic                          swap_err;
  logic        [MODEL_BANKS-1:0] reading;

  // bank state of the loader
  logic        [MODEL_BANKS-1:0] valid;
  logic                          commit;
  logic                          commit_bank;
  logic                          load_wait;

  modport regs(
      output swap_req,
      output swap_with_load,
      output swap_orbit,
      input active,
      input swap_pending,
      input swap_cause,
      input swap_done,
      input swap_err,
      input valid,
      input load_wait,
      input commit,
      input commit_bank
  );

  modport timebase(
      input swap_req,
      input swap_with_load,
      input swap_orbit,
      output active,
      output activating,
      output swap_pending,
      output swap_cause,
      output swap_done,
      output swap_err,
      output reading,
      input valid,
      input commit,
      input commit_bank
  );

  modport loader(
      input active,
      input activating,
      input swap_pending,
      input reading,
      output valid,
      output commit,
      output commit_bank,
      output load_wait
  );
endinterface : etn_model_bank_if
