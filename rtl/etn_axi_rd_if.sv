// =============================================================================
// etn_axi_rd_if.sv : read source to the AXI4 port
// =============================================================================

interface etn_axi_rd_if;
  import etn_pkg::*;

  logic                  enabled;
  logic                  arvalid;
  logic                  arready;
  logic                  arshown;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic                  rvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  modport mgr(
      output enabled,
      output arvalid,
      input arready,
      input arshown,
      output araddr,
      output arlen,
      input rvalid,
      input rdata,
      input rresp,
      input rlast
  );
  modport sub(
      input enabled,
      input arvalid,
      output arready,
      output arshown,
      input araddr,
      input arlen,
      output rvalid,
      output rdata,
      output rresp,
      output rlast
  );
endinterface : etn_axi_rd_if
