// Assertions for the path manager, computed from its own ports.
module atl_path_chk
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic leaf_start,
    input lsize_e leaf_lsize,
    input logic leaf_valid,
    input logic leaf_frozen,
    input cost_t [LMax-1:0] leaf_cost,
    input logic [LMax-1:0] leaf_hard,
    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    input logic [LMax-1:0] surv_bits,
    input logic [LMax-1:0] metric_live,
    input pm_t [LMax-1:0] metric_pm,
    input metric_t metric_offset
);

  localparam int unsigned MetricLatency = 2;
  localparam int unsigned KeyWidth = 1 + PmWidth + LMaxLog2 + 1;

  typedef logic [KeyWidth-1:0] key_t;

  // LEAF IN FLIGHT
  logic busy;
  int unsigned busy_cycles;
  int unsigned list_size;
  logic leaf_frozen_q;
  cost_t [LMax-1:0] leaf_cost_q;
  logic [LMax-1:0] leaf_hard_q;
  logic [LMax-1:0] live_q;
  pm_t [LMax-1:0] pm_q;
  metric_t offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      busy_cycles <= 0;
      list_size <= L_MAX;
    end else if (leaf_start) begin
      busy <= 1'b0;
      busy_cycles <= 0;
      list_size <= lsize_value(leaf_lsize);
    end else if (leaf_valid && !busy) begin
      busy <= 1'b1;
      busy_cycles <= 1;
      leaf_frozen_q <= leaf_frozen;
      leaf_cost_q <= leaf_cost;
      leaf_hard_q <= leaf_hard;
      live_q <= metric_live;
      pm_q <= metric_pm;
      offset_q <= metric_offset;
    end else if (surv_valid) begin
      busy <= 1'b0;
    end else if (busy) begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  // REFERENCE ARITHMETIC FROM THE CAPTURED STEP
  int unsigned child_metric[LMax][2];
  int unsigned live_count;
  int unsigned dmin;

  always_comb begin
    live_count = 0;
    dmin = 1 << CostWidth;
    for (int unsigned s = 0; s < LMax; s++) begin
      child_metric[s][0] = int'(pm_q[s]);
      child_metric[s][1] = int'(pm_q[s]) + int'(leaf_cost_q[s]);
      if (child_metric[s][1] > PmMax) child_metric[s][1] = PmMax;
      if (live_q[s]) begin
        live_count++;
        if (int'(leaf_cost_q[s]) < dmin) dmin = int'(leaf_cost_q[s]);
      end
    end
  end

  // METRIC STEP MAP
  logic metric_map_ok;
  logic metric_step_ok;

  always_comb begin
    int unsigned expected_offset;
    metric_map_ok  = surv_live == live_q && surv_bits == '0;
    metric_step_ok = 1'b1;
    for (int unsigned s = 0; s < LMax; s++) begin
      int unsigned expected;
      if (surv_parent[s] != LMaxLog2'(s)) metric_map_ok = 1'b0;
      expected = int'(pm_q[s]) + int'(leaf_cost_q[s]) - dmin;
      if (expected > PmMax) expected = PmMax;
      if (live_q[s] && metric_pm[s] != pm_t'(expected)) metric_step_ok = 1'b0;
    end
    expected_offset = int'(offset_q) + dmin;
    if (expected_offset > MetricMax) expected_offset = MetricMax;
    if (metric_offset != metric_t'(expected_offset)) metric_step_ok = 1'b0;
  end

  // FORK MAP
  logic [LMax-1:0][1:0] survived;
  logic fork_count_ok;
  logic fork_parent_ok;
  logic fork_own_slot_ok;
  logic fork_order_ok;
  logic fork_clone_ok;
  logic fork_metric_ok;

  function automatic key_t child_key(pm_t metric, logic [LMaxLog2-1:0] p, logic c);
    return {1'b0, metric, p, c};
  endfunction

  always_comb begin
    int unsigned expected_count;
    int unsigned children[LMax];
    int unsigned smallest;
    int unsigned expected_offset;
    int last_clone_parent;
    int unsigned parent;
    logic child;

    parent = 0;
    child = 1'b0;
    survived = '0;
    fork_parent_ok = 1'b1;
    for (int unsigned p = 0; p < LMax; p++) children[p] = 0;
    for (int unsigned s = 0; s < LMax; s++) begin
      if (surv_live[s]) begin
        parent = int'(surv_parent[s]);
        if (!live_q[parent] || s >= list_size) fork_parent_ok = 1'b0;
        children[parent]++;
        survived[parent][surv_bits[s]^leaf_hard_q[parent]] = 1'b1;
      end
    end

    expected_count = 2 * live_count < list_size ? 2 * live_count : list_size;
    fork_count_ok = $countones(surv_live) == expected_count;

    // A parent with survivors holds child 0 in its own slot
    fork_own_slot_ok = 1'b1;
    for (int unsigned p = 0; p < LMax; p++) begin
      if (children[p] > 2) fork_own_slot_ok = 1'b0;
      if (children[p] > 0) begin
        if (!surv_live[p] || surv_parent[p] != LMaxLog2'(p) || surv_bits[p] != leaf_hard_q[p]) begin
          fork_own_slot_ok = 1'b0;
        end
      end
      if (children[p] == 2 && !(survived[p][0] && survived[p][1])) fork_own_slot_ok = 1'b0;
    end

    // Every survivor key sorts below every killed live key
    fork_order_ok = 1'b1;
    for (int unsigned p = 0; p < LMax; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned q = 0; q < LMax; q++) begin
          for (int unsigned d = 0; d < 2; d++) begin
            if (live_q[p] && live_q[q] && survived[p][c] && !survived[q][d] && child_key(
                    pm_t'(child_metric[p][c]), LMaxLog2'(p), c[0]
                ) > child_key(
                    pm_t'(child_metric[q][d]), LMaxLog2'(q), d[0]
                )) begin
              fork_order_ok = 1'b0;
            end
          end
        end
      end
    end

    // Clones fill the lowest free slots in parent order
    fork_clone_ok = 1'b1;
    last_clone_parent = -1;
    for (int unsigned s = 0; s < LMax; s++) begin
      if (surv_live[s] && surv_parent[s] != LMaxLog2'(s)) begin
        if (int'(surv_parent[s]) <= last_clone_parent) fork_clone_ok = 1'b0;
        last_clone_parent = int'(surv_parent[s]);
        for (int unsigned f = 0; f < s; f++) if (!surv_live[f]) fork_clone_ok = 1'b0;
      end
    end

    // Normalized metrics and offset
    smallest = PmMax + 1;
    for (int unsigned p = 0; p < LMax; p++) begin
      if (live_q[p] && child_metric[p][0] < smallest) smallest = child_metric[p][0];
    end
    fork_metric_ok = 1'b1;
    for (int unsigned s = 0; s < LMax; s++) begin
      if (surv_live[s]) begin
        parent = int'(surv_parent[s]);
        child  = surv_bits[s] ^ leaf_hard_q[parent];
        if (metric_pm[s] != pm_t'(child_metric[parent][child] - smallest)) fork_metric_ok = 1'b0;
      end
    end
    expected_offset = int'(offset_q) + smallest;
    if (expected_offset > MetricMax) expected_offset = MetricMax;
    if (metric_offset != metric_t'(expected_offset)) fork_metric_ok = 1'b0;
  end

  // HANDSHAKE
  int unsigned fork_latency;

  assign fork_latency = $clog2(list_size) + 2;

  a_step_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> !busy);

  a_step_not_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> !leaf_start);

  a_surv_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |-> busy);

  a_surv_kind :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |-> surv_info == !leaf_frozen_q);

  a_list_size_supported :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_start |-> lsize_value(
      leaf_lsize
  ) <= L_MAX);

  a_metric_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && leaf_frozen_q |-> busy_cycles <= MetricLatency);

  a_fork_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !leaf_frozen_q |-> busy_cycles <= $clog2(
      list_size
  ) + 2);

  a_map_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      surv_valid |-> busy_cycles == (surv_info ? fork_latency : MetricLatency));

  // MAPS
  a_live_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) (surv_live >> list_size) == '0);

  a_metric_live :
  assert property (@(posedge clk) disable iff (!rst_n) metric_live == surv_live);

  a_metric_map :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && !surv_info |-> metric_map_ok);

  a_metric_step :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && !surv_info |-> metric_step_ok);

  a_fork_count :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> fork_count_ok);

  a_fork_parent_live :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> fork_parent_ok);

  a_fork_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      surv_valid && surv_info |-> fork_own_slot_ok);

  a_fork_survivors_below_killed :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> fork_order_ok);

  a_fork_clone_slots :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> fork_clone_ok);

  a_fork_metric :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> fork_metric_ok);

  // FORMAL TWINS
  // The core proofs replace the path manager by a free map source. The assertions above state
  // most of its rules, and these state the rest: maps at least three cycles apart and after
  // a start, and slots that are not live showing their own index and bit 0.
  localparam int unsigned MapGap = 3;

  logic [2:0] since_map;
  logic idle_slots_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || leaf_start) since_map <= '0;
    else if (surv_valid && !leaf_valid) since_map <= '0;
    else if (since_map != '1) since_map <= since_map + 1'b1;
  end

  always_comb begin
    idle_slots_ok = 1'b1;
    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (!surv_live[s] && (surv_parent[s] != LMaxLog2'(s) || surv_bits[s])) idle_slots_ok = 1'b0;
    end
  end

  a_map_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      surv_valid |-> since_map >= 3'(MapGap - 1) && !leaf_start);

  a_idle_slots :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |-> idle_slots_ok);

endmodule
