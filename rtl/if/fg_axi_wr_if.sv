// AXI4 write channels of the record master.
interface fg_axi_wr_if
  import fg_pkg::*;
();
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;

  modport master(
    output awvalid,
    input  awready,
    output awaddr,
    output awlen,
    output awsize,
    output awburst,
    output awcache,
    output awprot,
    output wvalid,
    input  wready,
    output wdata,
    output wstrb,
    output wlast,
    input  bvalid,
    output bready,
    input  bresp
  );

  modport slave(
    input  awvalid,
    output awready,
    input  awaddr,
    input  awlen,
    input  awsize,
    input  awburst,
    input  awcache,
    input  awprot,
    input  wvalid,
    output wready,
    input  wdata,
    input  wstrb,
    input  wlast,
    output bvalid,
    input  bready,
    output bresp
  );

  modport monitor(
    input awvalid,
    input awready,
    input awaddr,
    input awlen,
    input awsize,
    input awburst,
    input awcache,
    input awprot,
    input wvalid,
    input wready,
    input wdata,
    input wstrb,
    input wlast,
    input bvalid,
    input bready,
    input bresp
  );
endinterface
