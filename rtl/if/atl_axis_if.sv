// LLR stream bundle between the top ports and the LLR store.
interface atl_axis_if;
  import atl_pkg::*;

  logic tvalid;
  logic tready;
  logic [AxiDataWidth-1:0] tdata;
  logic [AxiStrbWidth-1:0] tkeep;
  logic tlast;
  logic [AxisUserWidth-1:0] tuser;

  modport source(output tvalid, tdata, tkeep, tlast, tuser, input tready);
  modport sink(input tvalid, tdata, tkeep, tlast, tuser, output tready);
endinterface
