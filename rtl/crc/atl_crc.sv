// Per-path CRC state, node commits with distributed CRC checks, and the final RNTI check.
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
  localparam int unsigned WindowIndexWidth = NodeMaxLog2;
  localparam int unsigned PhaseWidth = $clog2(PcRegWidth);

  typedef logic [CrcWidth-1:0] rem_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SelectWidth-1:0] select_t;
  typedef logic [NodeCountWidth-1:0] count_t;
  typedef logic [PhaseWidth-1:0] phase_t;

  typedef struct packed {
    logic fail;
    pm_t  pm;
  } rank_t;

  // Interleaver entry of one information bit, decoded for the commit
  typedef struct packed {
    logic payload;  // payload bit, else CRC bit
    a_t place;  // payload position
    rem_t column;  // remainder of the payload bit, zero for a CRC bit
    select_t select;  // remainder bit compared by a CRC bit
    logic flag;  // CRC bit 0 to 7, or any CRC bit of a PBCH or UCI decode
    rnti_mask_t rnti;  // that bit of every RNTI
  } info_entry_t;

  // Live path at a check, ordered by pm with ties to the lower slot
  typedef struct packed {
    logic dead;
    pm_t  pm;
    logic flag;
  } check_rank_t;

  function automatic check_rank_t better_rank(check_rank_t left, check_rank_t right);
    return {right.dead, right.pm} < {left.dead, left.pm} ? right : left;
  endfunction

  // Parity registers toggled by the leaf bits of a node whose first leaf n has
  // phase = (n + 1) mod 5: bit i of the node toggles register bit (phase + i) mod 5
  function automatic pc_reg_t pc_toggle(logic [NodeMax-1:0] bits, phase_t phase);
    pc_reg_t group;
    pc_reg_t toggle;
    group = '0;
    for (int unsigned i = 0; i < NodeMax; i++) group[i%PcRegWidth] = group[i%PcRegWidth] ^ bits[i];
    toggle = '0;
    for (int unsigned c = 0; c < PcRegWidth; c++) begin
      if (phase == phase_t'(c)) begin
        for (int unsigned t = 0; t < PcRegWidth; t++) begin
          toggle[t] = group[(t+PcRegWidth-c)%PcRegWidth];
        end
      end
    end
    return toggle;
  endfunction

  function automatic metric_t absolute_metric(metric_t offset, pm_t pm);
    logic [OffsetSumWidth-1:0] sum;
    sum = OffsetSumWidth'(offset) + OffsetSumWidth'(pm);
    return sum[MetricWidth] ? metric_t'(MetricMax) : sum[MetricWidth-1:0];
  endfunction

  // INTERLEAVER FETCH
  // Entries in flight count against the sixteen window places, so a commit always finds the
  // window full or holding the rest of K, and never meets an entry being appended.
  k_t k_q;
  logic pbch_q;  // PBCH rule for this decode
  logic uci_q;  // UCI rule and parity registers
  logic long_q;  // CRC11 rather than CRC6
  k_t fetch_index;  // next entry to read
  k_t fetch_next;
  logic fetch_en;
  logic read_valid;  // pi_data holds an entry of this decode
  count_t window_count;
  count_t take;  // entries leaving the window with a commit
  count_t ahead_next;  // entries held or in flight after this cycle

  assign take = ctl.commit ? ctl.commit_count : '0;
  assign fetch_next = fetch_index + k_t'(fetch_en);
  assign ahead_next = window_count + count_t'(read_valid) + count_t'(fetch_en) - take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_q <= '0;
      pbch_q <= 1'b0;
      uci_q <= 1'b0;
      long_q <= 1'b0;
      fetch_index <= '0;
      fetch_en <= 1'b0;
      read_valid <= 1'b0;
    end else if (ctl.start) begin
      k_q <= ctl.k;
      pbch_q <= ctl.pbch;
      uci_q <= ctl.uci;
      long_q <= ctl.a > a_t'(UciCrcShortAMax);
      fetch_index <= '0;
      fetch_en <= ctl.k != '0;
      read_valid <= 1'b0;
    end else begin
      fetch_index <= fetch_next;
      fetch_en <= fetch_next < k_q && ahead_next < count_t'(NodeMax);
      read_valid <= fetch_en;
    end
  end

  assign pi.pi_en   = fetch_en;
  assign pi.pi_addr = fetch_index;

  // PREDECODE
  // A UCI remainder sits in the low 6 or 11 bits, so its CRC bit r compares bit L - 1 - r.
  logic signed [KWidth:0] column_index;  // A - 1 - Pi(j)
  logic [KWidth:0] crc_length;
  select_t select_index;
  rem_t payload_column;
  info_entry_t read_entry;

  assign crc_length = !uci_q ? (KWidth + 1)'(CrcWidth) :
      long_q ? (KWidth + 1)'(UciCrcLong) : (KWidth + 1)'(UciCrcShort);

  always_comb begin
    column_index = $signed({1'b0, ctl.a}) - $signed(KWidth'(1)) - $signed({1'b0, pi.pi_data});
    select_index = select_t'(column_index + crc_length);

    if (!uci_q) payload_column = atl_tables_pkg::CRC_COL[column_index[KWidth-1:0]];
    else if (long_q) payload_column = rem_t'(atl_tables_pkg::CRC11_COL[column_index[KWidth-1:0]]);
    else payload_column = rem_t'(atl_tables_pkg::CRC6_COL[column_index[KWidth-1:0]]);

    read_entry.payload = !column_index[KWidth];
    read_entry.place = a_t'(pi.pi_data);
    read_entry.column = read_entry.payload ? payload_column : '0;
    read_entry.select = select_index;
    read_entry.flag = select_index >= select_t'(CrcMasked) || pbch_q || uci_q;
    for (int unsigned k = 0; k < RntiNum; k++) begin
      read_entry.rnti[k] = ctl.rnti[k][select_index[SelectWidth-2:0]];
    end
  end

  // WINDOW
  // Entry 0 holds the next information bit to commit. A commit shifts its entries out, and a
  // read is appended behind the entries held.
  info_entry_t [NodeMax-1:0] window_q;
  info_entry_t [NodeMax-1:0] window_next;
  count_t count_next;
  k_t fill_index;  // entries appended since the start
  k_t fill_next;
  logic ready_q;

  assign count_next = window_count - take + count_t'(read_valid);
  assign fill_next  = fill_index + k_t'(read_valid);

  always_comb begin
    window_next = window_q;
    for (int unsigned b = 0; b < NodeCountWidth; b++) begin
      if (take[b]) window_next = window_next >> ((1 << b) * $bits(info_entry_t));
    end
    if (read_valid) window_next[window_count[WindowIndexWidth-1:0]] = read_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      window_count <= '0;
      fill_index <= '0;
      ready_q <= 1'b0;
    end else begin
      window_count <= count_next;
      fill_index <= fill_next;
      ready_q <= count_next == count_t'(NodeMax) || fill_next == k_q;
    end
  end

  // Loaded in every cycle, because a cycle without a commit or a read leaves window_next equal
  // to window_q. The commit then reaches the entries only through the shift selects.
  always_ff @(posedge clk) window_q <= window_next;

  assign ctl.ready = ready_q;

  // PER-SLOT STATE
  payload_t [L_MAX-1:0] payload_q;
  rem_t [L_MAX-1:0] rem_q;
  logic [L_MAX-1:0] flag_q;
  rnti_mask_t [L_MAX-1:0] mask_q;
  pc_reg_t [L_MAX-1:0] pc_q;
  logic [L_MAX-1:0] live_q;

  // state after a commit
  payload_t [L_MAX-1:0] commit_payload;
  rem_t [L_MAX-1:0] commit_rem;
  logic [L_MAX-1:0] commit_flag;
  rnti_mask_t [L_MAX-1:0] commit_mask;
  pc_reg_t [L_MAX-1:0] commit_pc;

  // STATE UPDATE
  // An information map copies each live slot from its parent. A frozen map keeps every slot.
  logic info_map;
  slot_t [L_MAX-1:0] parent;

  assign info_map = surv.valid && surv.info;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) parent[s] = surv.parent[s][SlotWidth-1:0];
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      if (ctl.start) begin
        payload_q[s] <= '0;
        rem_q[s] <= ctl.pbch || ctl.uci ? '0 : atl_tables_pkg::CRC_INIT[ctl.a];
        flag_q[s] <= 1'b1;
        mask_q[s] <= ctl.pbch || ctl.uci ? '0 : ctl.rnti_mask;
        pc_q[s] <= '0;
      end else if (info_map && surv.live[s]) begin
        payload_q[s] <= payload_q[parent[s]];
        rem_q[s] <= rem_q[parent[s]];
        flag_q[s] <= flag_q[parent[s]];
        mask_q[s] <= mask_q[parent[s]];
        pc_q[s] <= pc_q[parent[s]];
      end else if (ctl.commit && live_q[s]) begin
        payload_q[s] <= commit_payload[s];
        rem_q[s] <= commit_rem[s];
        flag_q[s] <= commit_flag[s];
        mask_q[s] <= commit_mask[s];
        pc_q[s] <= commit_pc[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) live_q <= L_MAX'(1);
    else if (surv.valid) live_q <= surv.live[L_MAX-1:0];
  end

  // COMMIT UPDATE
  // Payload bits go first, then every CRC bit of the commit is compared with the updated
  // remainder. The interleaver places each CRC bit behind every payload bit it depends on,
  // so this equals the bit-serial update.
  //
  // The compared remainder takes every payload bit held in the window, not only those of the
  // commit, because a payload bit placed behind a CRC bit never flips that CRC bit's remainder
  // bit. This keeps the commit count, which arrives late from the SC controller, off the
  // path through the remainder into the flag and RNTI mask. The stored remainder takes only
  // the bits of the commit.
  logic [NodeMax-1:0] commit_valid;
  logic [NodeMax-1:0] commit_crc;
  logic [NodeMax-1:0] held;  // window entries of this decode
  payload_t [NodeMax-1:0] place_bits;

  always_comb begin
    for (int unsigned w = 0; w < NodeMax; w++) begin
      commit_valid[w] = count_t'(w) < ctl.commit_count;
      commit_crc[w]   = commit_valid[w] && !window_q[w].payload;
      held[w]         = count_t'(w) < window_count;
      place_bits[w]   = window_q[w].payload ? payload_t'(1) << window_q[w].place : '0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      payload_t   set_bits;
      rem_t       flip;
      rem_t       flip_held;
      rem_t       rem_after;
      rem_t       rem_compared;
      logic       flag_clear;
      rnti_mask_t keep;

      set_bits = '0;
      flip = '0;
      flip_held = '0;
      for (int unsigned w = 0; w < NodeMax; w++) begin
        if (window_q[w].payload && ctl.commit_bits[s][w]) begin
          if (commit_valid[w]) begin
            set_bits = set_bits | place_bits[w];
            flip = flip ^ window_q[w].column;
          end
          if (held[w]) flip_held = flip_held ^ window_q[w].column;
        end
      end
      rem_after = rem_q[s] ^ flip;
      rem_compared = rem_q[s] ^ flip_held;

      flag_clear = 1'b0;
      keep = '1;
      for (int unsigned w = 0; w < NodeMax; w++) begin
        logic mismatch;
        mismatch = ctl.commit_bits[s][w] ^ rem_compared[window_q[w].select];
        if (commit_crc[w] && window_q[w].flag) flag_clear = flag_clear | mismatch;
        if (commit_crc[w] && !window_q[w].flag) begin
          keep = keep & (mismatch ? window_q[w].rnti : ~window_q[w].rnti);
        end
      end

      commit_payload[s] = payload_q[s] | set_bits;
      commit_rem[s] = rem_after;
      commit_flag[s] = flag_q[s] && !flag_clear;
      commit_mask[s] = mask_q[s] & keep;
    end
  end

  // PARITY REGISTERS
  // Held at zero outside UCI decodes, so a DCI or PBCH decode never toggles them.
  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      commit_pc[s] = pc_q[s];
      if (uci_q) commit_pc[s] = pc_q[s] ^ pc_toggle(ctl.commit_leaf_bits[s], ctl.commit_phase);
    end
  end

  always_comb begin
    ctl.pc_reg = '0;
    for (int unsigned s = 0; s < L_MAX; s++) ctl.pc_reg[s] = pc_q[s];
  end

  // PASS STATE
  // A PBCH or UCI decode clears every mask at the start, so its winner reports RNTI index 0.
  logic [L_MAX-1:0] slot_pass;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      slot_pass[s] = live_q[s] && flag_q[s] && (|mask_q[s] || pbch_q || uci_q);
    end
  end

  // CHECK METRICS
  // The metrics are stable at a commit because no map is pending, so they are taken there and
  // reduced while later maps change them. The offset travels with the reduction because a
  // later commit can replace the captured one. Two commits are at least two cycles apart, so
  // a passing check has updated the check metric before a later check reads it.
  logic commit_checks;
  logic check_q;
  logic pass_one_q;
  logic pass_two_q;
  logic pass_three_q;
  logic take_one_q;
  logic take_two_q;
  logic take_three_q;
  logic fail_all;
  check_rank_t [LMax-1:0] check_rank_q;
  check_rank_t [3:0] check_pair_q;
  check_rank_t [1:0] check_quad_q;
  metric_t check_offset_q;
  metric_t pair_offset_q;
  metric_t quad_offset_q;
  logic check_upper;
  pm_t best_pm_q;
  logic best_flag_q;
  metric_t best_offset_q;
  logic signed [MetricWidth+1:0] best_lead_q;  // offset minus the check metric
  metric_t best_metric;
  logic signed [MetricWidth+1:0] growth_wide;
  metric_t check_metric_q;  // best metric at the last passing check
  logic esc_refused;
  metric_t esc_growth;
  logic esc_valid;
  metric_t esc_metric;
  logic first_fail;
  logic any_pass;
  logic [LMax-1:0] check_flag;

  assign check_flag = LMax'(commit_flag);
  assign commit_checks = ctl.commit && |commit_crc;
  assign any_pass = |slot_pass;
  assign first_fail = check_q && !any_pass && !fail_all;
  assign check_upper = {check_quad_q[1].dead, check_quad_q[1].pm}
      < {check_quad_q[0].dead, check_quad_q[0].pm};

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      check_q <= 1'b0;
      pass_one_q <= 1'b0;
      pass_two_q <= 1'b0;
      pass_three_q <= 1'b0;
      take_one_q <= 1'b0;
      take_two_q <= 1'b0;
      take_three_q <= 1'b0;
      fail_all <= 1'b0;
    end else begin
      check_q <= commit_checks;
      pass_one_q <= check_q && any_pass && !fail_all;
      pass_two_q <= pass_one_q;
      pass_three_q <= pass_two_q;
      take_one_q <= first_fail;
      take_two_q <= take_one_q;
      take_three_q <= take_two_q;
      if (first_fail) fail_all <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_checks) begin
      for (int unsigned s = 0; s < LMax; s++) begin
        check_rank_q[s].dead <= s >= L_MAX || !metric.live[s];
        check_rank_q[s].pm   <= metric.pm[s];
        check_rank_q[s].flag <= check_flag[s];
      end
      check_offset_q <= metric.offset;
    end
    for (int unsigned k = 0; k < 4; k++) begin
      check_pair_q[k] <= better_rank(check_rank_q[2*k], check_rank_q[2*k+1]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      check_quad_q[k] <= better_rank(check_pair_q[2*k], check_pair_q[2*k+1]);
    end
    pair_offset_q <= check_offset_q;
    quad_offset_q <= pair_offset_q;

    // Best path, and its offset against the check metric
    best_pm_q <= check_upper ? check_quad_q[1].pm : check_quad_q[0].pm;
    best_flag_q <= check_upper ? check_quad_q[1].flag : check_quad_q[0].flag;
    best_offset_q <= quad_offset_q;
    best_lead_q <= $signed({2'b00, quad_offset_q}) - $signed({2'b00, check_metric_q});
  end

  // ESCALATION METRIC
  // The decoder's metrics never shrink, but the unit floors the growth at zero all the same.
  assign best_metric = absolute_metric(best_offset_q, best_pm_q);
  assign growth_wide = best_lead_q + $signed({{(MetricWidth + 2 - PmWidth) {1'b0}}, best_pm_q});
  assign esc_growth  = growth_wide < 0 ? '0 : growth_wide[MetricWidth-1:0];

  // Refused when the best path failed only on RNTI bits, or its metric saturated
  assign esc_refused = best_flag_q || best_metric == metric_t'(MetricMax);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      check_metric_q <= '0;
      esc_valid <= 1'b0;
      esc_metric <= '0;
    end else begin
      if (pass_three_q) check_metric_q <= best_metric;
      if (take_three_q) begin
        esc_metric <= esc_refused ? metric_t'(MetricMax) : esc_growth;
        esc_valid  <= 1'b1;
      end
    end
  end

  assign ctl.fail_all   = fail_all;
  assign ctl.esc_valid  = esc_valid;
  assign ctl.esc_metric = esc_metric;

  // IDLE
  logic check_busy;
  logic busy;

  assign check_busy = check_q || take_one_q || take_two_q || take_three_q;
  assign busy = surv.valid || ctl.commit || check_busy;
  assign ctl.check_idle = !check_busy;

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

  assign final_go = final_pending && !busy;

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

  // The ranks follow the paths while the final request waits and hold from the cycle of
  // final_go, so the late commit input never reaches their enables.
  always_ff @(posedge clk) begin
    if (final_pending) begin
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
