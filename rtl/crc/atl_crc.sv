// Per-path CRC state, distributed CRC checks and the final RNTI check.
module atl_crc
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    atl_crc_ctl_if.crc ctl,
    atl_surv_if.user surv,
    atl_metric_if.user metric,
    atl_cons_rd_if.pi_rd pi
);

  localparam int unsigned SlotWidth = L_MAX > 2 ? $clog2(L_MAX) : 1;
  localparam int unsigned SelectWidth = $clog2(CrcWidth);
  localparam int unsigned OffsetSumWidth = MetricWidth + 1;

  typedef logic [CrcWidth-1:0] rem_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SelectWidth-1:0] select_t;

  typedef struct packed {
    logic fail;
    pm_t  pm;
  } rank_t;

  function automatic pm_t min_pm(pm_t left, pm_t right);
    return right < left ? right : left;
  endfunction

  function automatic metric_t absolute_metric(metric_t offset, pm_t pm);
    logic [OffsetSumWidth-1:0] sum;
    sum = OffsetSumWidth'(offset) + OffsetSumWidth'(pm);
    return sum[MetricWidth] ? metric_t'(MetricMax) : sum[MetricWidth-1:0];
  endfunction

  // PER-SLOT STATE
  payload_t [L_MAX-1:0] payload_q;
  rem_t [L_MAX-1:0] rem_q;
  logic [L_MAX-1:0] flag_q;
  rnti_mask_t [L_MAX-1:0] mask_q;
  logic [L_MAX-1:0] live_q;

  // INTERLEAVER PREFETCH
  // Pi(j) for the next information bit is read right after the previous bit's map and
  // decoded into masks, so a map finds it ready three cycles later.
  k_t info_count;
  logic fetch_req;
  logic fetch_wait;
  logic bit_ready;
  logic bit_payload;  // payload bit, else CRC bit
  logic bit_flag;  // CRC bit 0 to 7
  payload_t bit_place;  // payload position, one-hot
  rem_t bit_column;  // remainder of the payload bit
  rem_t bit_select;  // remainder bit compared by a CRC bit, one-hot
  rnti_mask_t bit_rnti;  // that bit of every RNTI

  assign pi.pi_en   = fetch_req && info_count < ctl.k;
  assign pi.pi_addr = info_count;

  logic signed [KWidth:0] column_index;  // A - 1 - Pi(j)
  select_t select_index;

  always_comb begin
    column_index = $signed({1'b0, ctl.a}) - $signed(KWidth'(1)) - $signed({1'b0, pi.pi_data});
    select_index = select_t'(column_index + (KWidth + 1)'(CrcWidth));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      fetch_req  <= ctl.start;
      fetch_wait <= 1'b0;
      bit_ready  <= 1'b0;
    end else begin
      fetch_req  <= surv.valid && surv.info;
      fetch_wait <= pi.pi_en;
      if (surv.valid && surv.info) bit_ready <= 1'b0;
      else if (fetch_wait) bit_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_wait) begin
      bit_payload <= !column_index[KWidth];
      bit_flag <= select_index >= select_t'(CrcMasked);
      bit_place <= column_index[KWidth] ? '0 : payload_t'(1) << pi.pi_data;
      bit_column <= column_index[KWidth] ? '0 : atl_tables_pkg::CRC_COL[column_index[KWidth-1:0]];
      bit_select <= rem_t'(1) << select_index;
      for (int unsigned k = 0; k < RntiNum; k++) begin
        bit_rnti[k] <= ctl.rnti[k][select_index[SelectWidth-2:0]];
      end
    end
  end

  // MAP UPDATE
  payload_t [L_MAX-1:0] next_payload;
  rem_t [L_MAX-1:0] next_rem;
  logic [L_MAX-1:0] next_flag;
  rnti_mask_t [L_MAX-1:0] next_mask;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      slot_t parent;
      logic  bit_value;
      logic  rem_bit;
      parent = surv.parent[s][SlotWidth-1:0];
      bit_value = surv.bits[s];
      next_payload[s] = payload_q[parent];
      next_rem[s] = rem_q[parent];
      next_flag[s] = flag_q[parent];
      next_mask[s] = mask_q[parent];
      rem_bit = |(rem_q[parent] & bit_select);

      if (surv.info && bit_payload && bit_value) begin
        next_payload[s] = next_payload[s] | bit_place;
        next_rem[s] = next_rem[s] ^ bit_column;
      end
      if (surv.info && !bit_payload && bit_flag && bit_value != rem_bit) next_flag[s] = 1'b0;
      if (surv.info && !bit_payload && !bit_flag) begin
        next_mask[s] = next_mask[s] & ~({RntiNum{bit_value ^ rem_bit}} ^ bit_rnti);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (ctl.start) begin
        payload_q[s] <= '0;
        rem_q[s] <= atl_tables_pkg::CRC_INIT[ctl.a];
        flag_q[s] <= 1'b1;
        mask_q[s] <= ctl.rnti_mask;
      end else if (surv.valid && surv.live[s]) begin
        payload_q[s] <= next_payload[s];
        rem_q[s] <= next_rem[s];
        flag_q[s] <= next_flag[s];
        mask_q[s] <= next_mask[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      live_q <= L_MAX'(1);
      info_count <= '0;
    end else if (surv.valid) begin
      live_q <= surv.live[L_MAX-1:0];
      if (surv.info) info_count <= info_count + 1'b1;
    end
  end

  // PASS STATE
  logic [L_MAX-1:0] slot_pass;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) slot_pass[s] = live_q[s] && flag_q[s] && |mask_q[s];
  end

  // FIRST FAILING CHECK
  // The live metrics are taken with the map. Maps come at least three cycles apart, so the
  // copy holds until the minimum is known even when the next map changes the metrics.
  logic check_q;
  logic take_one_q;
  logic take_two_q;
  logic fail_all;
  pm_t [LMax-1:0] check_pm_q;
  pm_t [3:0] check_pair_q;
  pm_t [1:0] check_quad_q;
  metric_t check_offset_q;
  logic esc_valid;
  metric_t esc_metric;
  logic first_fail;

  assign first_fail = check_q && !(|slot_pass) && !fail_all;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      check_q <= 1'b0;
      take_one_q <= 1'b0;
      take_two_q <= 1'b0;
      fail_all <= 1'b0;
      esc_valid <= 1'b0;
      esc_metric <= '0;
    end else begin
      check_q <= surv.valid && surv.info && !bit_payload;
      take_one_q <= first_fail;
      take_two_q <= take_one_q;
      if (first_fail) fail_all <= 1'b1;
      if (take_two_q) begin
        esc_metric <= absolute_metric(check_offset_q, min_pm(check_quad_q[0], check_quad_q[1]));
        esc_valid  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (surv.valid) begin
      for (int unsigned s = 0; s < LMax; s++) begin
        check_pm_q[s] <= s < L_MAX && metric.live[s] ? metric.pm[s] : pm_t'(PmMax);
      end
      check_offset_q <= metric.offset;
    end
    for (int unsigned k = 0; k < 4; k++)
    check_pair_q[k] <= min_pm(check_pm_q[2*k], check_pm_q[2*k+1]);
    for (int unsigned k = 0; k < 2; k++) begin
      check_quad_q[k] <= min_pm(check_pair_q[2*k], check_pair_q[2*k+1]);
    end
  end

  assign ctl.fail_all   = fail_all;
  assign ctl.esc_valid  = esc_valid;
  assign ctl.esc_metric = esc_metric;

  // IDLE
  logic map_busy;

  assign map_busy = surv.valid || check_q || take_one_q || take_two_q;
  assign ctl.idle = !map_busy;

  // WINNER
  // Lower slots win ties at every node of the tree, which gives the lowest slot overall.
  logic final_pending;
  logic final_go;
  logic [3:0] winner_stage;  // one bit per tree level and the output
  rank_t [LMax-1:0] rank_q;
  rank_t [3:0] pair_rank_q;
  slot_t [3:0] pair_slot_q;
  rank_t [1:0] quad_rank_q;
  slot_t [1:0] quad_slot_q;
  rank_t best_rank_q;
  slot_t best_slot_q;
  metric_t final_offset_q;

  assign final_go = final_pending && !map_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      final_pending <= 1'b0;
      winner_stage  <= '0;
    end else begin
      if (ctl.final_req) final_pending <= 1'b1;
      else if (final_go) final_pending <= 1'b0;
      winner_stage <= {winner_stage[2:0], final_go};
    end
  end

  logic [3:0] pair_upper;
  logic [1:0] quad_upper;
  logic best_upper;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) pair_upper[k] = rank_q[2*k+1] < rank_q[2*k];
    for (int unsigned k = 0; k < 2; k++) quad_upper[k] = pair_rank_q[2*k+1] < pair_rank_q[2*k];
    best_upper = quad_rank_q[1] < quad_rank_q[0];
  end

  always_ff @(posedge clk) begin
    if (final_go) begin
      for (int unsigned s = 0; s < LMax; s++) begin
        rank_q[s].fail <= s >= L_MAX || !slot_pass[s];
        rank_q[s].pm   <= metric.pm[s];
      end
      final_offset_q <= metric.offset;
    end

    for (int unsigned k = 0; k < 4; k++) begin
      pair_rank_q[k] <= pair_upper[k] ? rank_q[2*k+1] : rank_q[2*k];
      pair_slot_q[k] <= pair_upper[k] ? slot_t'(2 * k + 1) : slot_t'(2 * k);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      quad_rank_q[k] <= quad_upper[k] ? pair_rank_q[2*k+1] : pair_rank_q[2*k];
      quad_slot_q[k] <= quad_upper[k] ? pair_slot_q[2*k+1] : pair_slot_q[2*k];
    end
    best_rank_q <= best_upper ? quad_rank_q[1] : quad_rank_q[0];
    best_slot_q <= best_upper ? quad_slot_q[1] : quad_slot_q[0];
  end

  // RESULT
  logic final_valid;
  logic found;
  rnti_idx_t rnti_idx;
  payload_t payload;
  metric_t final_metric;
  slot_t winner_slot;

  rnti_idx_t winner_rnti;

  assign winner_slot = best_slot_q;

  always_comb begin
    winner_rnti = '0;
    for (int k = RntiNum - 1; k >= 0; k--) begin
      if (mask_q[winner_slot][k]) winner_rnti = rnti_idx_t'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      final_valid <= 1'b0;
      found <= 1'b0;
      rnti_idx <= '0;
      payload <= '0;
      final_metric <= '0;
    end else begin
      final_valid <= winner_stage[3];
      if (winner_stage[3]) begin
        found <= !best_rank_q.fail;
        payload <= best_rank_q.fail ? '0 : payload_q[best_slot_q];
        rnti_idx <= best_rank_q.fail ? '0 : winner_rnti;
        final_metric <= best_rank_q.fail ? esc_metric : absolute_metric(
            final_offset_q, best_rank_q.pm
        );
      end
    end
  end

  assign ctl.final_valid = final_valid;
  assign ctl.found = found;
  assign ctl.rnti_idx = rnti_idx;
  assign ctl.payload = payload;
  assign ctl.metric = final_metric;

endmodule
