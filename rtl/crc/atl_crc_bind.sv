// Checker binding for the CRC unit.
bind atl_crc atl_crc_chk #(
    .L_MAX(L_MAX),
    .SlotWidth(SlotWidth)
) u_atl_crc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .k(ctl.k),
    .final_req(ctl.final_req),
    .final_valid(ctl.final_valid),
    .found(ctl.found),
    .payload(ctl.payload),
    .fail_all(ctl.fail_all),
    .esc_valid(ctl.esc_valid),
    .surv_valid(surv.valid),
    .surv_info(surv.info),
    .bit_ready(bit_ready),
    .info_count(info_count),
    .slot_pass(slot_pass),
    .winner_slot(winner_slot),
    .payload_q(payload_q),
    .rem_q(rem_q),
    .flag_q(flag_q),
    .mask_q(mask_q)
);
