// Path metrics, survivor selection and slot assignment of the list decoder.
module atl_path
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    atl_leaf_if.path leaf,
    atl_surv_if.path surv,
    atl_metric_if.path metric
);

  localparam int unsigned KeyWidth = 1 + PmWidth + LMaxLog2 + 1;
  localparam int unsigned KeyNum = 2 * L_MAX;
  localparam int unsigned SumWidth = PmWidth + 1;
  localparam int unsigned OffsetSumWidth = MetricWidth + 1;

  typedef logic [LMaxLog2-1:0] slot_t;
  typedef logic [LMaxLog2:0] count_t;
  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic  dead;
    pm_t   metric;
    slot_t parent;
    logic  child;
  } key_t;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_METRIC,
    PH_SORT_ONE,
    PH_SORT_TWO,
    PH_SORT_THREE,
    PH_MAP
  } phase_e;

  phase_e phase;
  count_t list_size;
  logic [LMax-1:0] list_mask;  // slots below L
  logic [LMax-1:0] live;
  pm_t [LMax-1:0] pm;
  metric_t offset;

  // LIST SIZE AT START
  count_t start_size;

  always_comb begin
    start_size = count_t'(lsize_value(leaf.lsize));
    if (start_size > count_t'(L_MAX)) start_size = count_t'(L_MAX);
  end

  // STEP SUMS
  sum_t  [LMax-1:0] cost_sum;  // pm + cost
  cost_t [LMax-1:0] live_cost;

  always_comb begin
    for (int unsigned s = 0; s < LMax; s++) begin
      cost_sum[s]  = sum_t'(pm[s]) + sum_t'(leaf.cost[s]);
      live_cost[s] = live[s] ? leaf.cost[s] : '1;
    end
  end

  // METRIC STEP, SMALLEST LIVE COST
  // Two levels of the min tree go in the step cycle, the last one in the next.
  cost_t [3:0] cost_pair_min;
  cost_t [1:0] cost_quad_min;

  function automatic cost_t min_cost(cost_t left, cost_t right);
    return right < left ? right : left;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      cost_pair_min[k] = min_cost(live_cost[2*k], live_cost[2*k+1]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      cost_quad_min[k] = min_cost(cost_pair_min[2*k], cost_pair_min[2*k+1]);
    end
  end

  sum_t [LMax-1:0] step_sum_q;
  cost_t [1:0] step_min_q;

  always_ff @(posedge clk) begin
    if (leaf.valid && phase == PH_IDLE && leaf.frozen) begin
      step_sum_q <= cost_sum;
      step_min_q <= cost_quad_min;
    end
  end

  cost_t step_dmin;
  pm_t [LMax-1:0] step_pm;
  metric_t step_offset;

  always_comb begin
    logic [OffsetSumWidth-1:0] offset_sum;
    step_dmin = min_cost(step_min_q[0], step_min_q[1]);

    // A live slot's cost is never below the minimum, so the difference stays positive
    for (int unsigned s = 0; s < LMax; s++) begin
      sum_t reduced;
      reduced = step_sum_q[s] - sum_t'(step_dmin);
      if (!live[s]) step_pm[s] = '0;
      else if (reduced[SumWidth-1]) step_pm[s] = pm_t'(PmMax);
      else step_pm[s] = reduced[PmWidth-1:0];
    end

    offset_sum  = OffsetSumWidth'(offset) + OffsetSumWidth'(step_dmin);
    step_offset = offset_sum[MetricWidth] ? metric_t'(MetricMax) : offset_sum[MetricWidth-1:0];
  end

  // SMALLEST LIVE METRIC
  // The tree runs freely on the held metrics. A leaf comes at least one cycle after its map,
  // so every level has settled when the fork reads it. The minimum is the first survivor metric.
  pm_t [LMax-1:0] live_pm;
  pm_t [3:0] pm_pair_min_q;
  pm_t [1:0] pm_quad_min_q;
  pm_t pm_min_q;

  function automatic pm_t min_pm(pm_t left, pm_t right);
    return right < left ? right : left;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < LMax; s++) live_pm[s] = live[s] ? pm[s] : pm_t'(PmMax);
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 4; k++) pm_pair_min_q[k] <= min_pm(live_pm[2*k], live_pm[2*k+1]);
    for (int unsigned k = 0; k < 2; k++) begin
      pm_quad_min_q[k] <= min_pm(pm_pair_min_q[2*k], pm_pair_min_q[2*k+1]);
    end
    pm_min_q <= min_pm(pm_quad_min_q[0], pm_quad_min_q[1]);
  end

  // CHILD KEYS
  logic fork_load;
  logic sort_load;
  key_t [KeyNum-1:0] child_key;

  // The keys load in every idle cycle ahead of an information leaf, not only on the step valid,
  // so the late valid does not reach the enable of every key register. Only the sort phases
  // after a fork read the keys.
  assign fork_load = leaf.valid && phase == PH_IDLE && !leaf.frozen;
  assign sort_load = phase == PH_IDLE && !leaf.frozen;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      child_key[2*p].dead = !live[p];
      child_key[2*p].metric = pm[p];
      child_key[2*p].parent = slot_t'(p);
      child_key[2*p].child = 1'b0;

      child_key[2*p+1].dead = !live[p];
      child_key[2*p+1].metric = cost_sum[p][PmWidth] ? pm_t'(PmMax) : cost_sum[p][PmWidth-1:0];
      child_key[2*p+1].parent = slot_t'(p);
      child_key[2*p+1].child = 1'b1;
    end
  end

  // SELECTION NETWORK
  logic last_sort;
  key_t [KeyNum-1:0] sort_next;

  assign last_sort = (phase == PH_SORT_ONE && list_size == count_t'(2)) ||
      (phase == PH_SORT_TWO && list_size == count_t'(4)) || phase == PH_SORT_THREE;

  atl_path_sort #(
      .L_MAX(L_MAX),
      .KEY_WIDTH(KeyWidth)
  ) u_sort (
      .clk(clk),
      .load(sort_load),
      .step_one(phase == PH_SORT_ONE),
      .step_two(phase == PH_SORT_TWO),
      .step_three(phase == PH_SORT_THREE),
      .load_key(child_key),
      .key_next(sort_next)
  );

  // CHILD METRICS, NORMALIZED IN THE LAST SORT STEP
  logic [L_MAX-1:0] hard_q;
  pm_t [L_MAX-1:0][1:0] child_pm_q;
  pm_t fork_min;
  pm_t fork_min_q;

  always_comb begin
    if (list_size == count_t'(2)) fork_min = pm_pair_min_q[0];
    else if (list_size == count_t'(4)) fork_min = pm_quad_min_q[0];
    else fork_min = pm_min_q;
  end

  always_ff @(posedge clk) begin
    if (fork_load) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        hard_q[p] <= leaf.hard[p];
        child_pm_q[p][0] <= child_key[2*p].metric;
        child_pm_q[p][1] <= child_key[2*p+1].metric;
      end
    end else if (last_sort) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        child_pm_q[p][0] <= child_pm_q[p][0] - fork_min;
        child_pm_q[p][1] <= child_pm_q[p][1] - fork_min;
      end
      fork_min_q <= fork_min;
    end
  end

  // SURVIVORS PER PARENT
  // The survivors are decoded from the register input of the last sort step, which takes
  // this decode off the slot assignment cycle. A parent with survivors always keeps child 0,
  // because child 1 never sorts below it.
  logic [L_MAX-1:0] keep;
  logic [L_MAX-1:0] clone;
  logic [L_MAX-1:0] keep_q;
  logic [L_MAX-1:0] clone_q;

  always_comb begin
    keep  = '0;
    clone = '0;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      for (int unsigned j = 0; j < L_MAX; j++) begin
        if (list_mask[j] && !sort_next[j].dead && sort_next[j].parent == slot_t'(p)) begin
          if (sort_next[j].child) clone[p] = 1'b1;
          else keep[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (last_sort) begin
      keep_q  <= keep;
      clone_q <= clone;
    end
  end

  // SLOT ASSIGNMENT
  logic [L_MAX-1:0] free;
  count_t [L_MAX-1:0] clone_rank;
  count_t [L_MAX-1:0] free_rank;
  logic [L_MAX-1:0][L_MAX-1:0] take;  // take[s][p]: slot s receives the clone of p

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      free[s] = list_mask[s] && !keep_q[s];
    end

    for (int unsigned s = 0; s < L_MAX; s++) begin
      clone_rank[s] = '0;
      free_rank[s]  = '0;
      for (int unsigned q = 0; q < s; q++) begin
        clone_rank[s] = clone_rank[s] + count_t'(clone_q[q]);
        free_rank[s]  = free_rank[s] + count_t'(free[q]);
      end
    end

    for (int unsigned s = 0; s < L_MAX; s++) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        take[s][p] = free[s] && clone_q[p] && clone_rank[p] == free_rank[s];
      end
    end
  end

  logic [LMax-1:0] map_live;
  slot_t [LMax-1:0] map_parent;
  logic [LMax-1:0] map_bits;
  pm_t [LMax-1:0] map_pm;
  metric_t map_offset;

  always_comb begin
    logic [OffsetSumWidth-1:0] offset_sum;
    map_live = '0;
    map_bits = '0;
    map_pm   = '0;
    for (int unsigned s = 0; s < LMax; s++) map_parent[s] = slot_t'(s);

    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (keep_q[s]) begin
        map_live[s] = 1'b1;
        map_bits[s] = hard_q[s];
        map_pm[s]   = child_pm_q[s][0];
      end else begin
        map_live[s]   = |take[s];
        map_parent[s] = '0;
        for (int unsigned p = 0; p < L_MAX; p++) begin
          if (take[s][p]) begin
            map_parent[s] = map_parent[s] | slot_t'(p);
            map_bits[s]   = map_bits[s] | !hard_q[p];
            map_pm[s]     = map_pm[s] | child_pm_q[p][1];
          end
        end
        if (!map_live[s]) map_parent[s] = slot_t'(s);
      end
    end

    offset_sum = OffsetSumWidth'(offset) + OffsetSumWidth'(fork_min_q);
    map_offset = offset_sum[MetricWidth] ? metric_t'(MetricMax) : offset_sum[MetricWidth-1:0];
  end

  // PHASE
  always_ff @(posedge clk) begin
    if (!rst_n || leaf.start) phase <= PH_IDLE;
    else begin
      unique case (phase)
        PH_IDLE: begin
          if (leaf.valid) phase <= leaf.frozen ? PH_METRIC : PH_SORT_ONE;
        end
        PH_SORT_ONE: phase <= list_size == count_t'(2) ? PH_MAP : PH_SORT_TWO;
        PH_SORT_TWO: phase <= list_size == count_t'(4) ? PH_MAP : PH_SORT_THREE;
        PH_SORT_THREE: phase <= PH_MAP;
        default: phase <= PH_IDLE;
      endcase
    end
  end

  // SURVIVOR MAP AND METRICS
  logic surv_valid;
  logic surv_info;
  slot_t [LMax-1:0] surv_parent;
  logic [LMax-1:0] surv_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_size <= count_t'(L_MAX);
      list_mask <= '0;
      surv_valid <= 1'b0;
      surv_info <= 1'b0;
      live <= '0;
      pm <= '0;
      offset <= '0;
      surv_bits <= '0;
      for (int unsigned s = 0; s < LMax; s++) surv_parent[s] <= slot_t'(s);
    end else if (leaf.start) begin
      list_size <= start_size;
      list_mask <= LMax'((1 << start_size) - 1);
      surv_valid <= 1'b0;
      surv_info <= 1'b0;
      live <= LMax'(1);
      pm <= '0;
      offset <= '0;
      surv_bits <= '0;
      for (int unsigned s = 0; s < LMax; s++) surv_parent[s] <= slot_t'(s);
    end else if (phase == PH_METRIC) begin
      surv_valid <= 1'b1;
      surv_info <= 1'b0;
      pm <= step_pm;
      offset <= step_offset;
      surv_bits <= '0;
      for (int unsigned s = 0; s < LMax; s++) surv_parent[s] <= slot_t'(s);
    end else if (phase == PH_MAP) begin
      surv_valid <= 1'b1;
      surv_info <= 1'b1;
      live <= map_live;
      pm <= map_pm;
      offset <= map_offset;
      surv_bits <= map_bits;
      surv_parent <= map_parent;
    end else begin
      surv_valid <= 1'b0;
    end
  end

  assign surv.valid = surv_valid;
  assign surv.info = surv_info;
  assign surv.live = live;
  assign surv.parent = surv_parent;
  assign surv.bits = surv_bits;

  assign metric.live = live;
  assign metric.pm = pm;
  assign metric.offset = offset;

endmodule
