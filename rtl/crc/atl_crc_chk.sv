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
    input k_t k,
    input logic final_req,
    input logic final_valid,
    input logic found,
    input payload_t payload,
    input logic fail_all,
    input logic esc_valid,
    input logic surv_valid,
    input logic surv_info,
    input logic bit_ready,
    input k_t info_count,
    input logic [L_MAX-1:0] slot_pass,
    input logic [SlotWidth-1:0] winner_slot,
    input payload_t [L_MAX-1:0] payload_q,
    input logic [L_MAX-1:0][CrcWidth-1:0] rem_q,
    input logic [L_MAX-1:0] flag_q,
    input rnti_mask_t [L_MAX-1:0] mask_q
);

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

  a_interleaver_ready :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> bit_ready);

  a_info_within_block :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> info_count < k);

  for (genvar s = 0; s < L_MAX; s++) begin : g_slot
    a_state_held :
    assert property (@(posedge clk) disable iff (!rst_n) !surv_valid && !start |=> $stable(
        {payload_q[s], rem_q[s], flag_q[s], mask_q[s]}
    ));
  end

endmodule
