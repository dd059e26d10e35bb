// =============================================================================
// etn_bin_lane.sv : one feature lane of the cut binary search
// =============================================================================

module etn_bin_lane
  import etn_pkg::*;
#(
    parameter  int FEATURES = DEF_FEATURES,
    localparam int BeatW    = $clog2(beats_of(FEATURES))
) (
    input logic clk,

    // queued cut row written into step j this cycle, with the low row bits
    input logic [CUT_STEPS-1:0] cut_write,
    input logic [CUT_STEPS-2:0] cut_path,
    input logic [    CUT_W-1:0] cut_value,

    // step j RAM enabled by a write or a read this cycle, and the model bank
    // and beat bits of its address
    input logic [CUT_STEPS-1:0]          step_enable,
    input logic [CUT_STEPS-1:0][BeatW:0] step_addr,

    // feature at step 0, bin at step 6
    input  logic [FEAT_W-1:0] feature,
    output logic [ BIN_W-1:0] bin
);

  // Step j compares in the cycle after its read, and the decision goes
  // straight into the address of step j+1.
  for (genvar j = 0; j < CUT_STEPS; j++) begin : g_step
    localparam int AddrW = BeatW + j;
    localparam int Words = MODEL_BANKS << AddrW;

    logic [FEAT_W-1:0] value;
    logic [       j:0] trail;
    logic [   AddrW:0] addr;
    logic [ CUT_W-1:0] cut;
    logic              decision;
    logic              write;

    if (j == 0) begin : g_head
      assign value = feature;
      assign trail = decision;
      assign addr  = step_addr[j];
    end else begin : g_tail
      logic [FEAT_W-1:0] value_q;
      logic [   j-1:0] prefix_q;

      always_ff @(posedge clk) begin
        value_q  <= g_step[j-1].value;
        prefix_q <= g_step[j-1].trail;
      end

      assign value = value_q;
      assign trail = {prefix_q, decision};
      assign addr  = {step_addr[j], write ? cut_path[j-1:0] : g_step[j-1].trail};
    end

    assign decision = $signed(cut) < $signed(value);
    assign write    = cut_write[j];

    etn_ram_sp #(
        .WORDS(Words),
        .WIDTH(CUT_W)
    ) u_cuts (
        .clk  (clk),
        .ce   (step_enable[j]),
        .we   (write),
        .addr (addr),
        .wdata(cut_value),
        .rdata(cut)
    );
  end

  // The last decision is not registered here. The banks register the bins at
  // the end of the cycle, so this path runs from the step 6 RAM to their flops.
  assign bin = g_step[CUT_STEPS-1].trail;

endmodule : etn_bin_lane
