// Decoding steps from the SC controller to the path manager.
interface atl_leaf_if;
  import atl_pkg::*;

  // New decode: slot 0 live, metrics and offset cleared, list size taken
  logic start;
  lsize_e lsize;

  // One step, one cycle. The next step comes at least one cycle after the survivor map, and
  // never in the cycle of start. A metric step (frozen leaf, rate-0 node, the first step of a
  // repetition or parity-check node) adds cost less the smallest live cost. A fork step offers
  // child 0 with bit hard at the parent metric and child 1 with the other bit at metric + cost.
  logic valid;
  logic frozen;  // metric step
  cost_t [LMax-1:0] cost;  // per slot
  logic [LMax-1:0] hard;  // bit of child 0, per slot

  modport sc(output start, lsize, valid, frozen, cost, hard);
  modport path(input start, lsize, valid, frozen, cost, hard);
endinterface
