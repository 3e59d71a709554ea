// Path manager test environment for one L_MAX, with its own behavioural reference.
module atl_path_env
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned SEED = 1,
    parameter int unsigned STEPS_PER_SIZE = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned SurvTimeout = 50;
  localparam int unsigned MetricLatency = 2;

  localparam int unsigned CostTop = (1 << CostWidth) - 1;
  localparam int unsigned NodeCostMax = 2048;  // sixteen LLRs of magnitude 128

  typedef enum int {
    MODE_RANDOM,
    MODE_ZERO,
    MODE_TOP,
    MODE_NODE,
    MODE_SMALL,
    MODE_TIED,
    MODE_DIVERGE,
    MODE_COUNT
  } mode_e;

  logic rst_n;

  atl_leaf_if leaf ();
  atl_surv_if surv ();
  atl_metric_if metric ();

  atl_path #(
      .L_MAX(L_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .leaf(leaf.path),
      .surv(surv.path),
      .metric(metric.path)
  );

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned steps[9];
  int unsigned forks[9];
  int unsigned fork_latency_min[9];
  int unsigned fork_latency_max[9];
  int unsigned metric_latency_min;
  int unsigned metric_latency_max;
  int unsigned saturated_pm_seen;
  int unsigned saturated_offset_seen;
  int unsigned node_cost_seen;
  int unsigned top_cost_seen;
  int unsigned tied_keys_seen;

  // REFERENCE STATE
  int unsigned ref_size;
  bit ref_live[LMax];
  int unsigned ref_pm[LMax];
  int unsigned ref_offset;

  // Expected map
  bit exp_live[LMax];
  int unsigned exp_parent[LMax];
  bit exp_bit[LMax];
  int unsigned exp_pm[LMax];
  int unsigned exp_offset;

  task automatic ref_start(int unsigned size);
    ref_size = size;
    for (int s = 0; s < LMax; s++) begin
      ref_live[s] = s == 0;
      ref_pm[s]   = 0;
    end
    ref_offset = 0;
  endtask

  task automatic ref_metric(int unsigned cost[LMax]);
    int unsigned dmin;
    dmin = 1 << 20;
    for (int s = 0; s < LMax; s++) begin
      if (ref_live[s] && cost[s] < dmin) dmin = cost[s];
    end
    for (int s = 0; s < LMax; s++) begin
      exp_live[s] = ref_live[s];
      exp_parent[s] = s;
      exp_bit[s] = 1'b0;
      exp_pm[s] = ref_pm[s] + cost[s] - dmin;
      if (exp_pm[s] > PmMax) exp_pm[s] = PmMax;
    end
    exp_offset = ref_offset + dmin;
    if (exp_offset > MetricMax) exp_offset = MetricMax;
  endtask

  // Plain insertion sort of the 2L keys, then the slot rule
  task automatic ref_fork(int unsigned cost[LMax], bit hard[LMax]);
    longint unsigned key[2*LMax];
    int unsigned count;
    bit keep[LMax];
    bit clone[LMax];
    int unsigned clone_metric[LMax];
    int unsigned smallest;
    int unsigned next_free;

    count = 2 * ref_size;
    for (int p = 0; p < ref_size; p++) begin
      int unsigned m1;
      m1 = ref_pm[p] + cost[p];
      if (m1 > PmMax) m1 = PmMax;
      key[2*p]   = {!ref_live[p], 12'(ref_pm[p]), 3'(p), 1'b0};
      key[2*p+1] = {!ref_live[p], 12'(m1), 3'(p), 1'b1};
    end
    for (int i = 0; i < count; i++) begin
      for (int j = i + 1; j < count; j++) begin
        if (!key[i][16] && !key[j][16] && key[i][15:4] == key[j][15:4]) tied_keys_seen++;
      end
    end
    for (int i = 1; i < count; i++) begin
      longint unsigned held;
      int j;
      held = key[i];
      j = i - 1;
      while (j >= 0 && key[j] > held) begin
        key[j+1] = key[j];
        j--;
      end
      key[j+1] = held;
    end

    for (int s = 0; s < LMax; s++) begin
      keep[s]  = 1'b0;
      clone[s] = 1'b0;
    end
    smallest = PmMax + 1;
    for (int i = 0; i < ref_size; i++) begin
      int unsigned p;
      int unsigned m;
      if (key[i][16]) continue;
      p = key[i][3:1];
      m = key[i][15:4];
      if (m < smallest) smallest = m;
      if (key[i][0]) begin
        clone[p] = 1'b1;
        clone_metric[p] = m;
      end else begin
        keep[p] = 1'b1;
      end
    end

    for (int s = 0; s < LMax; s++) begin
      exp_live[s] = keep[s];
      exp_parent[s] = s;
      exp_bit[s] = hard[s];
      exp_pm[s] = ref_pm[s] - smallest;
    end
    next_free = 0;
    for (int p = 0; p < ref_size; p++) begin
      if (!clone[p]) continue;
      while (keep[next_free]) next_free++;
      exp_live[next_free] = 1'b1;
      exp_parent[next_free] = p;
      exp_bit[next_free] = !hard[p];
      exp_pm[next_free] = clone_metric[p] - smallest;
      next_free++;
    end
    if (next_free > ref_size) $fatal(1, "reference: clone outside the list");
    exp_offset = ref_offset + smallest;
    if (exp_offset > MetricMax) exp_offset = MetricMax;
  endtask

  task automatic ref_commit();
    for (int s = 0; s < LMax; s++) begin
      ref_live[s] = exp_live[s];
      ref_pm[s]   = exp_live[s] ? exp_pm[s] : 0;
    end
    ref_offset = exp_offset;
  endtask

  // STIMULUS
  function automatic int unsigned draw_cost(mode_e mode, int unsigned slot,
                                            logic [LMax-1:0] pattern, int unsigned tied);
    case (mode)
      MODE_ZERO: return 0;
      MODE_TOP: return $urandom_range(3) == 0 ? $urandom_range(CostTop) : CostTop;
      MODE_NODE: return $urandom_range(1) ? NodeCostMax : $urandom_range(NodeCostMax);
      MODE_SMALL: return $urandom_range(3);
      MODE_TIED: return tied;
      MODE_DIVERGE: return pattern[slot] ? CostTop - $urandom_range(3) : $urandom_range(3);
      default: return $urandom_range(CostTop);
    endcase
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic do_start(int unsigned size);
    @(negedge clk);
    leaf.start <= 1'b1;
    leaf.lsize <= size == 2 ? LSIZE_2 : size == 4 ? LSIZE_4 : LSIZE_8;
    @(negedge clk);
    leaf.start <= 1'b0;
    ref_start(size);
  endtask

  task automatic check_map(bit frozen, int unsigned latency);
    int unsigned expected_latency;
    bit ok;
    ok = surv.info == !frozen && metric.offset == metric_t'(exp_offset);
    for (int s = 0; s < LMax; s++) begin
      if (surv.live[s] != exp_live[s]) ok = 1'b0;
      if (exp_live[s]) begin
        if (surv.parent[s] != LMaxLog2'(exp_parent[s])) ok = 1'b0;
        if (surv.bits[s] != exp_bit[s]) ok = 1'b0;
        if (metric.pm[s] != pm_t'(exp_pm[s])) ok = 1'b0;
        if (exp_pm[s] == PmMax) saturated_pm_seen++;
      end
    end
    if (exp_offset == MetricMax) saturated_offset_seen++;
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 10) begin
        $display("L_MAX %0d L %0d %s step: live %b parent %h bits %b offset %0d", L_MAX, ref_size,
                 frozen ? "metric" : "fork", surv.live, surv.parent, surv.bits, metric.offset);
        for (int s = 0; s < LMax; s++) begin
          $display("  slot %0d: expected live %0d parent %0d bit %0d pm %0d, seen pm %0d", s,
                   exp_live[s], exp_parent[s], exp_bit[s], exp_pm[s], metric.pm[s]);
        end
        $display("  expected offset %0d", exp_offset);
      end
    end
    expected_latency = frozen ? MetricLatency : $clog2(ref_size) + 2;
    if (latency != expected_latency) begin
      failed++;
      if (failed <= 10) begin
        $display("L_MAX %0d L %0d %s step: map after %0d cycles, expected %0d", L_MAX, ref_size,
                 frozen ? "metric" : "fork", latency, expected_latency);
      end
    end
    if (frozen) begin
      if (latency < metric_latency_min) metric_latency_min = latency;
      if (latency > metric_latency_max) metric_latency_max = latency;
    end else begin
      forks[ref_size]++;
      if (latency < fork_latency_min[ref_size]) fork_latency_min[ref_size] = latency;
      if (latency > fork_latency_max[ref_size]) fork_latency_max[ref_size] = latency;
    end
  endtask

  // One step: drive it, wait for the map, compare with the reference
  task automatic do_step(bit frozen, int unsigned cost[LMax], bit hard[LMax], bit abort);
    int unsigned latency;
    @(negedge clk);
    leaf.valid  <= 1'b1;
    leaf.frozen <= frozen;
    for (int s = 0; s < LMax; s++) begin
      leaf.cost[s] <= cost_t'(cost[s]);
      leaf.hard[s] <= hard[s];
      if (ref_live[s] && cost[s] == NodeCostMax) node_cost_seen++;
      if (ref_live[s] && cost[s] == CostTop) top_cost_seen++;
    end
    @(negedge clk);
    leaf.valid <= 1'b0;
    for (int s = 0; s < LMax; s++) leaf.cost[s] <= cost_t'($urandom);
    leaf.hard <= LMax'($urandom);

    if (abort) begin
      leaf.start <= 1'b1;
      @(negedge clk);
      leaf.start <= 1'b0;
      ref_start(ref_size);
      repeat (8) begin
        @(negedge clk);
        if (surv.valid) begin
          failed++;
          $display("L_MAX %0d: map after an aborting start", L_MAX);
        end
      end
      passed++;
      return;
    end

    if (frozen) ref_metric(cost);
    else ref_fork(cost, hard);

    latency = 1;
    while (!surv.valid) begin
      @(negedge clk);
      latency++;
      if (latency > SurvTimeout) $fatal(1, "L_MAX %0d: no survivor map after a step", L_MAX);
    end
    check_map(frozen, latency);
    ref_commit();
    steps[ref_size]++;
  endtask

  task automatic run_decode(int unsigned size, int unsigned length);
    mode_e mode;
    logic [LMax-1:0] pattern;
    int unsigned info_weight;
    bit hard_fixed;
    mode = mode_e'($urandom_range(MODE_COUNT - 1));
    pattern = LMax'($urandom);
    hard_fixed = $urandom_range(3) == 0;
    case (mode)
      MODE_TOP: info_weight = $urandom_range(1) ? 0 : $urandom_range(10, 60);
      MODE_DIVERGE: info_weight = $urandom_range(5);
      default: info_weight = $urandom_range(10, 60);
    endcase
    do_start(size);
    idle_cycles($urandom_range(2));
    for (int unsigned n = 0; n < length; n++) begin
      int unsigned cost[LMax];
      bit hard[LMax];
      bit frozen;
      int unsigned tied;
      frozen = $urandom_range(99) >= info_weight;
      tied   = $urandom_range(2) == 0 ? NodeCostMax : $urandom_range(CostTop);
      for (int s = 0; s < LMax; s++) begin
        cost[s] = draw_cost(mode, s, pattern, tied);
        hard[s] = hard_fixed ? pattern[0] : 1'($urandom);
      end
      do_step(frozen, cost, hard, $urandom_range(999) == 0);
      idle_cycles($urandom_range(2));
    end
  endtask

  // MAIN
  initial begin
    int unsigned sizes[3];
    int unsigned size_count;
    bit reset_done;
    int unsigned step_target;
    bit reset_clean;
    process::self().srandom(SEED);
    done = 1'b0;
    passed = 0;
    failed = 0;
    metric_latency_min = 1000;
    metric_latency_max = 0;
    saturated_pm_seen = 0;
    saturated_offset_seen = 0;
    node_cost_seen = 0;
    top_cost_seen = 0;
    tied_keys_seen = 0;
    for (int n = 0; n < 9; n++) begin
      steps[n] = 0;
      forks[n] = 0;
      fork_latency_min[n] = 1000;
      fork_latency_max[n] = 0;
    end
    size_count  = 0;
    step_target = STEPS_PER_SIZE;
    void'($value$plusargs("steps=%d", step_target));
    reset_done  = 1'b0;
    reset_clean = 1'b1;
    for (int unsigned size = 2; size <= L_MAX; size *= 2) sizes[size_count++] = size;

    leaf.start = 1'b0;
    leaf.lsize = LSIZE_8;
    leaf.valid = 1'b0;
    leaf.frozen = 1'b0;
    leaf.cost = '0;
    leaf.hard = '0;
    rst_n = 1'b0;
    idle_cycles(4);
    rst_n = 1'b1;

    for (int unsigned k = 0; k < size_count; k++) begin
      while (steps[sizes[k]] < step_target) begin
        run_decode(sizes[k], $urandom_range(40, 700));

        // Reset once with a fork in flight
        if (k == 0 && !reset_done && steps[sizes[k]] > step_target / 2) begin
          reset_done = 1'b1;
          do_start(sizes[k]);
          @(negedge clk);
          leaf.valid  <= 1'b1;
          leaf.frozen <= 1'b0;
          @(negedge clk);
          leaf.valid <= 1'b0;
          rst_n <= 1'b0;
          idle_cycles(3);
          rst_n <= 1'b1;
          repeat (8) begin
            @(negedge clk);
            if (surv.valid || metric.live != '0) reset_clean = 1'b0;
          end
          if (reset_clean) passed++;
          else begin
            failed++;
            $display("L_MAX %0d: map or live path after reset", L_MAX);
          end
        end
      end
    end

    for (int unsigned k = 0; k < size_count; k++) begin
      $display("L_MAX %0d L %0d: %0d steps, %0d forks, fork latency %0d to %0d cycles", L_MAX,
               sizes[k], steps[sizes[k]], forks[sizes[k]], fork_latency_min[sizes[k]],
               fork_latency_max[sizes[k]]);
    end
    $display(
        "L_MAX %0d: metric latency %0d to %0d cycles, %0d saturated metrics, %0d saturated offsets",
        L_MAX, metric_latency_min, metric_latency_max, saturated_pm_seen, saturated_offset_seen);
    $display("L_MAX %0d: %0d live costs of %0d, %0d of %0d, %0d tied child metrics", L_MAX,
             node_cost_seen, NodeCostMax, top_cost_seen, CostTop, tied_keys_seen);
    if (saturated_pm_seen == 0 || saturated_offset_seen == 0) begin
      failed++;
      $display("L_MAX %0d: saturation never reached", L_MAX);
    end
    if (node_cost_seen == 0 || top_cost_seen == 0 || tied_keys_seen == 0) begin
      failed++;
      $display("L_MAX %0d: a cost corner was never driven", L_MAX);
    end
    done = 1'b1;
  end

endmodule
