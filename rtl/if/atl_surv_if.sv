// Survivor map broadcast by the path manager after every leaf.
interface atl_surv_if;
  import atl_pkg::*;

  logic valid;  // one cycle per leaf
  logic info;  // a fork; otherwise a frozen leaf with the identity map and zero bits
  logic [LMax-1:0] live;
  logic [LMax-1:0][LMaxLog2-1:0] parent;  // slot whose state each live slot inherits
  logic [LMax-1:0] bits;  // bit decided on each live slot

  modport path(output valid, info, live, parent, bits);
  modport user(input valid, info, live, parent, bits);
endinterface
