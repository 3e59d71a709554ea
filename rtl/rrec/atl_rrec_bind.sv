// Checker binding for rate recovery.
bind atl_rrec atl_rrec_chk #(
    .N_MAX(N_MAX)
) u_atl_rrec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job(job.job),
    .rrec_valid(job.rrec_valid),
    .rrec_ready(job.rrec_ready),
    .rrec_done(job.rrec_done),
    .rrec_llr_missing(job.rrec_llr_missing),
    .rrec_busy(job.rrec_busy),
    .cancel(job.cancel),
    .duration(geometry.duration),
    .bundle(geometry.bundle),
    .interleaved(geometry.interleaved),
    .r(geometry.r),
    .llr_req(llr.req),
    .llr_half(llr.half),
    .llr_addr(llr.addr),
    .llr_rvalid(llr.rvalid),
    .chan_en(chan.en),
    .chan_half(chan.half),
    .job_half(job_half),
    .job_chan_half(job_chan_half),
    .llr_sum(job.rrec_llr_sum),
    .sum_busy(mag_valid || word_sum_valid),
    .below_floor(job.rrec_below_floor),
    .pbch_floor(job_floor),
    .row_valid(row_valid),
    .row_pos(row_pos),
    .row_count(row_count),
    .stage_busy(tile_busy || fill_busy || mag_valid || word_sum_valid)
);
