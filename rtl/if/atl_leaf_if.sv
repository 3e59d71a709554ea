// Leaf decisions from the SC controller to the path manager.
interface atl_leaf_if;
  import atl_pkg::*;

  // New decode: slot 0 live, metrics and offset cleared, list size taken
  logic start;
  lsize_e lsize;

  // One leaf, one cycle. The next leaf comes at least one cycle after the survivor map, and
  // never in the cycle of start.
  logic valid;
  logic frozen;
  llr_t [LMax-1:0] llr;  // leaf LLR of each slot

  modport sc(output start, lsize, valid, frozen, llr);
  modport path(input start, lsize, valid, frozen, llr);
endinterface
