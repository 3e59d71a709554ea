// Checker binding for the channel deinterleaver.
bind atl_rrec_tile atl_rrec_tile_chk u_atl_rrec_tile_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .running(phase == PH_RUN),
    .e(e_q),
    .side(side),
    .last_row(last_row),
    .last_cells(last_cells),
    .read_req(read_req),
    .read_valid(read_valid),
    .step_landed(step_valid[1]),
    .step_read_high(step_pipe[1].read_high),
    .step_write(step_valid[2] && landed.column_end),
    .step_slot(landed.slot),
    .step_offset(landed.offset),
    .full(full),
    .pending(pending),
    .issue_done(issue_done),
    .row_valid(row_valid),
    .row_count(row_count),
    .done(done)
);
