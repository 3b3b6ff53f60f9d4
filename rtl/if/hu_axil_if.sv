// AXI4-Lite register port of the host interface adapter
interface hu_axil_if;
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  modport master(
      output awvalid,
      input awready,
      output awaddr,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      input bvalid,
      output bready,
      input bresp,
      output arvalid,
      input arready,
      output araddr,
      input rvalid,
      output rready,
      input rdata,
      input rresp
  );
  modport slave(
      input awvalid,
      output awready,
      input awaddr,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      output bvalid,
      input bready,
      output bresp,
      input arvalid,
      output arready,
      input araddr,
      output rvalid,
      input rready,
      output rdata,
      output rresp
  );
endinterface
