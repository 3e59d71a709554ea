// AXI4 read channels (AR, R) used for descriptor fetch.
interface atl_axi_rd_if;
  import atl_pkg::*;

  logic arvalid;
  logic arready;
  logic [AxiIdWidth-1:0] arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;

  logic rvalid;
  logic rready;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  modport manager(
      output arvalid, arid, araddr, arlen, arsize, arburst, arcache, arprot, rready,
      input arready, rvalid, rid, rdata, rresp, rlast
  );

  modport subordinate(
      input arvalid, arid, araddr, arlen, arsize, arburst, arcache, arprot, rready,
      output arready, rvalid, rid, rdata, rresp, rlast
  );
endinterface
