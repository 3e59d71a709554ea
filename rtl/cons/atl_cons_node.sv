// Fast-node classes of the tree nodes over one group of sixteen leaves.
module atl_cons_node
  import atl_pkg::*;
(
    input  logic       [NodeMax-1:0] frozen,  // bit i is leaf i of the group
    output node_word_t               node
);

  // Class of the node over leaves first to first + size - 1
  function automatic node_e classify(logic [NodeMax-1:0] leaves, int unsigned first,
                                     int unsigned size);
    logic all_frozen;
    logic none_frozen;
    logic head_frozen;  // every leaf but the last
    logic tail_free;  // every leaf but the first
    all_frozen  = 1'b1;
    none_frozen = 1'b1;
    head_frozen = 1'b1;
    tail_free   = 1'b1;
    for (int unsigned i = 0; i < size; i++) begin
      all_frozen  = all_frozen && leaves[first+i];
      none_frozen = none_frozen && !leaves[first+i];
      if (i + 1 < size) head_frozen = head_frozen && leaves[first+i];
      if (i > 0) tail_free = tail_free && !leaves[first+i];
    end

    if (all_frozen) return NODE_RATE0;
    if (none_frozen) return NODE_RATE1;
    if (head_frozen && !leaves[first+size-1]) return NODE_REP;
    if (size >= 4 && leaves[first] && tail_free) return NODE_SPC;
    return NODE_SPLIT;
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < 8; j++) node.stage1[j] = classify(frozen, 2 * j, 2);
    for (int unsigned j = 0; j < 4; j++) node.stage2[j] = classify(frozen, 4 * j, 4);
    for (int unsigned j = 0; j < 2; j++) node.stage3[j] = classify(frozen, 8 * j, 8);
    node.stage4 = classify(frozen, 0, NodeMax);
  end

endmodule
