// Checker binding for the partial sums.
bind atl_psum atl_psum_chk #(
    .L_MAX(L_MAX),
    .N_MAX(N_MAX)
) u_atl_psum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(ps.start),
    .surv_valid(surv.valid),
    .surv_info(surv.info),
    .surv_live(surv.live[L_MAX-1:0]),
    .parent(parent),
    .commit(ps.commit),
    .commit_write(ps.commit_write),
    .commit_size(ps.commit_size),
    .commit_stage(ps.commit_stage),
    .rd_en(ps.rd_en),
    .rd_stage(ps.rd_stage),
    .live(ps.live[L_MAX-1:0]),
    .path_en(ps.path_en[L_MAX-1:0]),
    .ptr_row(ptr_row),
    .commit_live(commit_live)
);
