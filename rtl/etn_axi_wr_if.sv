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

  modport mgr(
      output awvalid,
      input awready,
      output awaddr,
      output awlen,
      output wvalid,
      input wready,
      output wdata,
      output wlast,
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
      output bvalid,
      output bresp
  );
endinterface : etn_axi_wr_if
