// =============================================================================
// etn_axi_wr_if.sv : write source to the AXI4 port
// =============================================================================

interface etn_axi_wr_if;
  import etn_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic                  wlast;
  logic                  bvalid;
  logic [           1:0] bresp;

  // Beat comes from the source buffer, carried with wdata
  logic                  wline;

  // One cycle high in the cycle after a beat with wline set is accepted at
  // the pins (WVALID and WREADY high), once for every such beat
  logic                  wline_done;

  modport mgr(
      output awvalid,
      input awready,
      output awaddr,
      output awlen,
      output wvalid,
      input wready,
      output wdata,
      output wlast,
      output wline,
      input wline_done,
      input bvalid,
      input bresp
  );
  modport sub(
      input awvalid,
      output awready,
      input awaddr,
      input awlen,
      input wvalid,
      output wready,
      input wdata,
      input wlast,
      input wline,
      output wline_done,
      output bvalid,
      output bresp
  );
endinterface : etn_axi_wr_if
