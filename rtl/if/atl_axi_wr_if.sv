// AXI4 write channels (AW, W, B) used for result records.
interface atl_axi_wr_if;
  import atl_pkg::*;

  logic awvalid;
  logic awready;
  logic [AxiIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;

  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic wlast;

  logic bvalid;
  logic bready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;

  modport manager(
      output awvalid, awid, awaddr, awlen, awsize, awburst, awcache, awprot,
      output wvalid, wdata, wstrb, wlast, bready,
      input awready, wready, bvalid, bid, bresp
  );

  modport subordinate(
      input awvalid, awid, awaddr, awlen, awsize, awburst, awcache, awprot,
      input wvalid, wdata, wstrb, wlast, bready,
      output awready, wready, bvalid, bid, bresp
  );
endinterface
