// AXI4 master port of the host interface adapter, 256-bit data
interface hu_axi_if #(
    parameter int unsigned AddrBits = 64,
    parameter int unsigned IdBits   = 4
);
  logic                arvalid;
  logic                arready;
  logic [  IdBits-1:0] arid;
  logic [AddrBits-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;

  logic                rvalid;
  logic                rready;
  logic [  IdBits-1:0] rid;
  logic [       255:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;

  logic                awvalid;
  logic                awready;
  logic [  IdBits-1:0] awid;
  logic [AddrBits-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;

  logic                wvalid;
  logic                wready;
  logic [       255:0] wdata;
  logic [        31:0] wstrb;
  logic                wlast;

  logic                bvalid;
  logic                bready;
  logic [  IdBits-1:0] bid;
  logic [         1:0] bresp;

  modport master(
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bid,
      input bresp
  );
  modport slave(
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp
  );
endinterface
