// Assertions for the CRC unit.
module atl_crc_chk
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned SlotWidth = 3
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input a_t a,
    input k_t k,
    input logic pbch,
    input logic commit,
    input logic [NodeCountWidth-1:0] commit_count,
    input logic [LMax-1:0][NodeMax-1:0] commit_bits,
    input logic ready,
    input logic final_req,
    input logic final_valid,
    input logic found,
    input rnti_idx_t rnti_idx,
    input payload_t payload,
    input logic fail_all,
    input logic esc_valid,
    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    input logic pi_en,
    input k_t pi_addr,
    input k_t pi_data,
    input logic read_valid,
    input k_t fetch_index,
    input k_t fill_index,
    input logic [NodeCountWidth-1:0] window_count,
    input logic [L_MAX-1:0] live_q,
    input logic [L_MAX-1:0] slot_pass,
    input logic [SlotWidth-1:0] winner_slot,
    input payload_t [L_MAX-1:0] payload_q,
    input logic [L_MAX-1:0][CrcWidth-1:0] rem_q,
    input logic [L_MAX-1:0] flag_q,
    input rnti_mask_t [L_MAX-1:0] mask_q
);

  typedef logic [NodeCountWidth-1:0] count_t;

  // COMMITTED BITS
  k_t commit_base;

  always_ff @(posedge clk) begin
    if (!rst_n || start) commit_base <= '0;
    else if (commit) commit_base <= commit_base + k_t'(commit_count);
  end

  // OPEN FINAL REQUEST
  logic request_open;

  always_ff @(posedge clk) begin
    if (!rst_n || start) request_open <= 1'b0;
    else if (final_req) request_open <= 1'b1;
    else if (final_valid) request_open <= 1'b0;
  end

  // RESULT
  a_final_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid |-> request_open);

  a_final_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid |=> !final_valid);

  a_winner_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid && found |-> slot_pass[winner_slot]);

  a_payload_zero_not_found :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid && !found |-> payload == '0);

  // EARLY TERMINATION
  a_fail_all_held :
  assert property (@(posedge clk) disable iff (!rst_n) fail_all && !start |=> fail_all);

  a_esc_with_fail :
  assert property (@(posedge clk) disable iff (!rst_n) esc_valid |-> fail_all);

  // MAPS
  a_map_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |=> !surv_valid ##1 !surv_valid);

  // COMMITS
  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ready);

  a_commit_not_map :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !surv_valid);

  // The check metric pipeline needs two cycles between commits
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !commit);

  a_commit_not_start :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !start);

  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> commit_count != '0 && commit_count <= count_t'(NodeMax));

  a_commit_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> commit_count <= window_count && 9'(commit_base) + 9'(commit_count) <= 9'(k));

  // INTERLEAVER WINDOW
  // Every entry read since the base is either in pi_data or in the window.
  a_window_accounting :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_index - commit_base == k_t'(window_count) + k_t'(read_valid));

  a_window_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_index == commit_base + k_t'(window_count));

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_index - commit_base <= k_t'(NodeMax) && fetch_index <= k);

  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> window_count < count_t'(NodeMax));

  a_commit_no_append :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !read_valid && !pi_en);

  a_read_within_block :
  assert property (@(posedge clk) disable iff (!rst_n) pi_en |-> pi_addr < k);

  a_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready |-> window_count == count_t'(NodeMax) || commit_base + k_t'(window_count) == k);

  a_ready_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start && !commit && window_count == count_t'(NodeMax) |=> ready);

  // PER-SLOT STATE
  logic copy_check;
  logic [L_MAX-1:0] copy_live;
  payload_t [L_MAX-1:0] copy_payload;
  logic [L_MAX-1:0][CrcWidth-1:0] copy_rem;
  logic [L_MAX-1:0] copy_flag;
  rnti_mask_t [L_MAX-1:0] copy_mask;

  logic commit_check;
  payload_t [L_MAX-1:0] prior_payload;
  logic [L_MAX-1:0] prior_flag;
  rnti_mask_t [L_MAX-1:0] prior_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_check   <= 1'b0;
      commit_check <= 1'b0;
    end else begin
      copy_check   <= surv_valid && surv_info && !start;
      commit_check <= commit && !start;
    end
    prior_payload <= payload_q;
    prior_flag <= flag_q;
    prior_mask <= mask_q;
    for (int unsigned s = 0; s < L_MAX; s++) begin
      copy_live[s] <= surv_live[s];
      copy_payload[s] <= payload_q[surv_parent[s][SlotWidth-1:0]];
      copy_rem[s] <= rem_q[surv_parent[s][SlotWidth-1:0]];
      copy_flag[s] <= flag_q[surv_parent[s][SlotWidth-1:0]];
      copy_mask[s] <= mask_q[surv_parent[s][SlotWidth-1:0]];
    end
  end

  for (genvar s = 0; s < L_MAX; s++) begin : g_slot
    a_live_parent :
    assert property (@(posedge clk) disable iff (!rst_n)
        surv_valid && surv_info && surv_live[s] |-> 32'(surv_parent[s]) < L_MAX
        && live_q[surv_parent[s][SlotWidth-1:0]]);

    a_state_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_check && copy_live[s] |-> payload_q[s] == copy_payload[s] && rem_q[s] == copy_rem[s]
        && flag_q[s] == copy_flag[s] && mask_q[s] == copy_mask[s]);

    a_state_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(surv_valid && surv_info) && !(commit && live_q[s]) && !start |=> $stable(
        {payload_q[s], rem_q[s], flag_q[s], mask_q[s]}
    ));

    // A commit only adds payload bits and only takes away the flag and RNTIs
    a_commit_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_check |-> (prior_payload[s] & ~payload_q[s]) == '0
        && (mask_q[s] & ~prior_mask[s]) == '0 && flag_q[s] <= prior_flag[s]);
  end

  // PBCH RULE
  // A shadow of the CRC bits each slot has taken, copied on maps like the slot state, so that
  // a found PBCH can be checked against the remainder of its own payload.
  k_t pi_seen[1 << KWidth];  // interleaver entry of every information bit read
  logic [L_MAX-1:0][CrcWidth-1:0] crc_taken;  // bit r set once CRC bit r is committed
  logic [L_MAX-1:0][CrcWidth-1:0] crc_value;

  always_ff @(posedge clk) begin
    if (read_valid) pi_seen[fill_index] <= pi_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      crc_taken <= '0;
      crc_value <= '0;
    end else if (surv_valid && surv_info) begin
      for (int unsigned s = 0; s < L_MAX; s++) begin
        if (surv_live[s]) begin
          crc_taken[s] <= crc_taken[surv_parent[s][SlotWidth-1:0]];
          crc_value[s] <= crc_value[surv_parent[s][SlotWidth-1:0]];
        end
      end
    end else if (commit) begin
      for (int unsigned s = 0; s < L_MAX; s++) begin
        for (int unsigned w = 0; w < NodeMax; w++) begin
          int unsigned place;
          place = 32'(pi_seen[commit_base+k_t'(w)]);
          if (live_q[s] && count_t'(w) < commit_count && place >= 32'(a)
              && place < 32'(a) + CrcWidth) begin
            crc_taken[s][place-32'(a)] <= 1'b1;
            crc_value[s][place-32'(a)] <= commit_bits[s][w];
          end
        end
      end
    end
  end

  // CRC bits 0 to 23 of a payload with no leading ones, bit r at index r
  function automatic logic [CrcWidth-1:0] payload_crc(payload_t bits, a_t size);
    logic [CrcWidth-1:0] remainder;
    logic [CrcWidth-1:0] result;
    remainder = '0;
    for (int unsigned i = 0; i < AMax; i++) begin
      if (i < 32'(size) && bits[i]) remainder ^= atl_tables_pkg::CRC_COL[32'(size)-1-i];
    end
    for (int unsigned r = 0; r < CrcWidth; r++) result[r] = remainder[CrcWidth-1-r];
    return result;
  endfunction

  logic [CrcWidth-1:0] winner_taken;
  logic [CrcWidth-1:0] winner_mismatch;

  assign winner_taken = crc_taken[winner_slot];
  assign winner_mismatch = (crc_value[winner_slot] ^ payload_crc(payload, a)) & winner_taken;

  a_pbch_no_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pbch |-> mask_q == '0);

  a_pbch_pass_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pbch |-> slot_pass == (live_q & flag_q));

  a_pbch_rnti_zero :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid && pbch |-> rnti_idx == '0);

  // Every CRC bit the winner took matches, and all 24 once the whole block is committed
  a_pbch_found_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid && found && pbch |-> winner_mismatch == '0
      && (commit_base != k || winner_taken == '1));

endmodule
