// =============================================================================
// etn_axil_sub.sv : AXI4-Lite subordinate handshake
// =============================================================================

module etn_axil_sub
  import etn_pkg::*;
#(
    localparam int IndexW = CSR_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte offset within the word is ignored, strobes select the bytes
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte offset within the word is ignored
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // register write, the cycle after the handshake
    output logic              wr_en,
    output logic [IndexW-1:0] wr_index,
    output logic [      31:0] wr_data,
    output logic [       3:0] wr_strb,
    input  logic              wr_err,

    // register read, in the AR acceptance cycle
    output logic [IndexW-1:0] rd_index,
    input  logic [      31:0] rd_data,
    input  logic              rd_err
);

  logic              aw_held;
  logic [IndexW-1:0] aw_index;
  logic              w_held;
  logic [      31:0] w_data;
  logic [       3:0] w_strb;
  logic              b_pending;
  logic              b_err;
  logic              r_pending;
  logic              r_err;
  logic [      31:0] r_data;
  logic              aw_fire;
  logic              w_fire;
  logic              accept;
  logic              rd_en;
  logic              aw_clk;
  logic              w_clk;
  logic              r_clk;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  // The readies and valids are gated with rst_n so that nothing is offered or
  // accepted in the cycle reset is first sampled low. This leaves a path from
  // rst_n to the port outputs.
  assign s_axil_awready = rst_n && !aw_held && !b_pending;
  assign s_axil_wready  = rst_n && !w_held && !b_pending;
  assign s_axil_bvalid  = rst_n && b_pending && !wr_en;
  assign s_axil_bresp   = b_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_arready = rst_n && !r_pending;
  assign s_axil_rvalid  = rst_n && r_pending;
  assign s_axil_rresp   = r_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rdata   = r_data;

  assign aw_fire        = s_axil_awvalid && s_axil_awready;
  assign w_fire         = s_axil_wvalid && s_axil_wready;

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // The write is issued from the held address and data in the cycle after
  // the handshake, so no register command is decoded from the pins. B is held
  // back for that cycle, so it is offered once the write has taken effect.
  assign accept         = (aw_fire || aw_held) && (w_fire || w_held);
  assign wr_index       = aw_index;
  assign wr_data        = w_data;
  assign wr_strb        = w_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      if (accept) begin
        aw_held   <= 1'b0;
        w_held    <= 1'b0;
        b_pending <= 1'b1;
      end else begin
        if (aw_fire) aw_held <= 1'b1;
        if (w_fire) w_held <= 1'b1;
        if (s_axil_bvalid && s_axil_bready) b_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) wr_en <= 1'b0;
    else wr_en <= accept;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) b_err <= 1'b0;
    else if (wr_en) b_err <= wr_err;
  end

  // Held address and data
  etn_clock_gate u_aw_gate (
      .clk (clk),
      .en  (aw_fire),
      .gclk(aw_clk)
  );

  etn_clock_gate u_w_gate (
      .clk (clk),
      .en  (w_fire),
      .gclk(w_clk)
  );

  always_ff @(posedge aw_clk) aw_index <= s_axil_awaddr[CSR_ADDR_W-1:2];

  always_ff @(posedge w_clk) begin
    w_data <= s_axil_wdata;
    w_strb <= s_axil_wstrb;
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  assign rd_en    = s_axil_arvalid && s_axil_arready;
  assign rd_index = s_axil_araddr[CSR_ADDR_W-1:2];

  always_ff @(posedge clk) begin
    if (!rst_n) r_pending <= 1'b0;
    else if (rd_en) r_pending <= 1'b1;
    else if (s_axil_rready) r_pending <= 1'b0;
  end

  // The read data and response are reset through an open gate, so the
  // AXI4-Lite outputs are known from reset on, before the first read.
  etn_clock_gate u_r_gate (
      .clk (clk),
      .en  (rd_en || !rst_n),
      .gclk(r_clk)
  );

  always_ff @(posedge r_clk) begin
    r_err  <= rst_n && rd_err;
    r_data <= rst_n ? rd_data : '0;
  end

endmodule : etn_axil_sub
