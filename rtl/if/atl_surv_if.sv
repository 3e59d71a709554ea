// Survivor map broadcast by the path manager after every leaf.
interface atl_surv_if;
  import atl_pkg::*;

  // One cycle per step. Slots that are not live show their own index as parent, bit 0 and
  // metric 0.
  logic valid;
  logic info;  // a fork; otherwise a frozen leaf with the identity map and zero bits
  logic [LMax-1:0] live;
  logic [LMax-1:0][LMaxLog2-1:0] parent;  // slot whose state each live slot inherits
  logic [LMax-1:0] bits;  // bit decided on each live slot

  modport path(output valid, info, live, parent, bits);
  modport user(input valid, info, live, parent, bits);
endinterface
