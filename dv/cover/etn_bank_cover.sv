// =============================================================================
// etn_bank_cover.sv : model bank refusal, cancellation and meeting points
// =============================================================================

module etn_bank_cover
  import etn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic orbit,

    // timebase
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [   BX_W-1:0] bx,
    input logic [ORBIT_W-1:0] orbit_count,
    input logic [   BX_W-1:0] orbit_len,

    // register commands and load status
    input logic        run,
    input logic        load_req,
    input logic        abort_req,
    input logic        load_busy,
    input load_cause_e load_cause,

    // bank state
    input logic                      swap_req,
    input logic        [ORBIT_W-1:0] swap_orbit,
    input logic                      activating,
    input logic                      pending,
    input swap_cause_e               swap_cause,
    input logic                      swapped,
    input logic                      refused,
    input logic                      commit,
    input logic                      waiting,

    // AXI4-Lite write handshakes, CTRL.ABORT and CTRL.SWAP in lane 0
    input logic                  axil_aw,
    input logic [CSR_ADDR_W-1:2] axil_word,
    input logic                  axil_w,
    input logic                  axil_abort,
    input logic                  axil_swap
);

  localparam logic [PHASE_W-1:0] LastPhase = PHASE_W'(XING_CYCLES - 1);
  localparam logic [CSR_ADDR_W-1:0] CtrlOffset = CSR_ADDR_W'('h010);

  // ===========================================================================
  // Boundaries and activations
  // ===========================================================================
  logic               cycle0;
  logic               activation;
  logic               orbit_boundary;
  logic               marker_q;
  logic               marker_reload;
  logic               marker_reload_q;
  logic               waiting_q;
  logic               pending_q;
  logic [   BX_W-1:0] bx_q;
  logic [ORBIT_W-1:0] orbit_count_q;
  logic [ORBIT_W-1:0] swap_orbit_q;
  logic [ORBIT_W-1:0] taken_orbit;
  logic [ORBIT_W-1:0] distance;
  logic               swap_due_next;

  // Before the lock every cycle counts as a crossing boundary
  assign cycle0 = locked ? phase == '0 : 1'b1;
  assign activation = activating && cycle0;
  assign orbit_boundary = locked && phase == '0 && orbit_count != orbit_count_q;

  // A marker whose marker cycle, the cycle after the pin, is phase 0 of a
  // crossing that does not wrap reloads BX
  assign marker_reload = locked && marker_q && phase == '0 && int'(bx_q) + 1 < int'(orbit_len);

  // The next cycle opens an orbit in which the pending swap is due
  assign distance = orbit_count + 1'b1 - taken_orbit;
  assign swap_due_next  = locked && pending && phase == LastPhase && int'(bx) + 1 >= int'(orbit_len)
      && !distance[ORBIT_W-1];

  // The orbit of a swap is SWAP_ORBIT in the cycle the swap became pending
  always_ff @(posedge clk) begin
    marker_q        <= rst_n && orbit;
    bx_q            <= bx;
    orbit_count_q   <= orbit_count;
    swap_orbit_q    <= swap_orbit;
    waiting_q       <= waiting;
    pending_q       <= pending;
    marker_reload_q <= marker_reload;
    if (pending && !pending_q) taken_orbit <= swap_orbit_q;
  end

  // ===========================================================================
  // CTRL commands at the port
  // ===========================================================================
  // The handshake cycle of a write is the cycle its later half is accepted,
  // so the half accepted first is held until then
  logic                  aw_held_q;
  logic                  w_held_q;
  logic [CSR_ADDR_W-1:2] word_q;
  logic                  abort_q;
  logic                  swap_q;
  logic                  write_accepted;
  logic [CSR_ADDR_W-1:2] write_word;
  logic                  abort_with_swap;

  assign write_accepted = (axil_aw || aw_held_q) && (axil_w || w_held_q);
  assign write_word = axil_aw ? axil_word : word_q;
  assign abort_with_swap = write_accepted && write_word == CtrlOffset[CSR_ADDR_W-1:2]
      && (axil_w ? axil_abort && axil_swap : abort_q && swap_q);

  always_ff @(posedge clk) begin
    if (!rst_n || write_accepted) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (axil_aw) begin
        aw_held_q <= 1'b1;
        word_q    <= axil_word;
      end
      if (axil_w) begin
        w_held_q <= 1'b1;
        abort_q  <= axil_abort;
        swap_q   <= axil_swap;
      end
    end
  end

  // ===========================================================================
  // Swaps, refusals and cancellations
  // ===========================================================================
  swap_done :
  cover property (@(posedge clk) disable iff (!rst_n) swapped);
  swap_marker :
  cover property (@(posedge clk) disable iff (!rst_n) swapped && marker_reload_q);
  swap_with_load :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_WITH_LOAD);
  swap_unlocked :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_UNLOCKED);
  swap_pending :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_PENDING);
  swap_load_busy :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_LOAD_BUSY);
  swap_load_wait :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_LOAD_BUSY && waiting_q);
  swap_activating :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_ACTIVATING);
  swap_no_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_NO_SHADOW);
  swap_abort :
  cover property (@(posedge clk) disable iff (!rst_n) refused && swap_cause == SC_ABORT);

  // ===========================================================================
  // Loads and activations
  // ===========================================================================
  load_swap :
  cover property (@(posedge clk) disable iff (!rst_n) !load_busy && load_cause == LC_SWAP);
  load_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !waiting_q);
  load_wait_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && waiting);
  activation_locked :
  cover property (@(posedge clk) disable iff (!rst_n) activation && locked);

  // ===========================================================================
  // Meeting points
  // ===========================================================================
  meet_swap_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req ##1 swapped);
  meet_abort_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req ##1 swapped);
  meet_load_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) load_req ##1 swapped);
  meet_activation_orbit :
  cover property (@(posedge clk) disable iff (!rst_n) activation && orbit_boundary);
  meet_swap_commit :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && commit);
  meet_swap_activation :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && activation);
  meet_load_activating :
  cover property (@(posedge clk) disable iff (!rst_n) load_req && activating && !load_busy);
  meet_run_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit ##1 run != $past(run));
  meet_reset_boundary :
  cover property (@(posedge clk) (rst_n && swap_due_next) ##1 !rst_n);
  meet_reset_access :
  cover property (@(posedge clk) (rst_n && swap_due_next) ##1 !rst_n [* 1: 16] ##1 (rst_n && write_accepted));
  meet_abort_swap :
  cover property (@(posedge clk) disable iff (!rst_n) abort_with_swap && pending);

endmodule : etn_bank_cover

bind etn_top etn_bank_cover u_etn_bank_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .orbit      (orbit),
    .locked     (csr.locked),
    .phase      (timebase.phase),
    .bx         (csr.bx),
    .orbit_count(csr.orbit),
    .orbit_len  (csr.orbit_len),
    .run        (csr.run),
    .load_req   (csr.load_req),
    .abort_req  (csr.abort_req),
    .load_busy  (csr.load_busy),
    .load_cause (csr.load_cause),
    .swap_req   (model_bank.swap_req),
    .swap_orbit (model_bank.swap_orbit),
    .activating (model_bank.activating),
    .pending    (model_bank.swap_pending),
    .swap_cause (model_bank.swap_cause),
    .swapped    (model_bank.swap_done),
    .refused    (model_bank.swap_err),
    .commit     (model_bank.commit),
    .waiting    (model_bank.load_wait),
    .axil_aw    (s_axil_awvalid && s_axil_awready),
    .axil_word  (s_axil_awaddr[CSR_ADDR_W-1:2]),
    .axil_w     (s_axil_wvalid && s_axil_wready),
    .axil_abort (s_axil_wstrb[0] && s_axil_wdata[2]),
    .axil_swap  (s_axil_wstrb[0] && s_axil_wdata[3])
);
