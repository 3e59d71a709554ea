// Checker binding for code construction.
bind atl_cons atl_cons_chk #(
    .ChunkLanes(ChunkLanes)
) u_atl_cons_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cons_valid(job.cons_valid),
    .cons_ready(job.cons_ready),
    .cons_done(job.cons_done),
    .cons_entry(job.cons_entry),
    .cons_busy(job.cons_busy),
    .cons_lock(job.cons_lock),
    .cancel(job.cancel),
    .invalidate(invalidate),
    .tag_valid(tag_valid),
    .tag_k(tag_k),
    .tag_e(tag_e),
    .key_k(key_k),
    .key_e(key_e),
    .building(state == ST_BUILD),
    .build_finish(build_finish),
    .build_entry(build_entry),
    .frozen_we(frozen_we),
    .frozen_wdata(frozen_wdata),
    .pi_we(pi_we),
    .rd_frozen_en(rd.frozen_en),
    .rd_pi_en(rd.pi_en),
    .rd_entry(rd.entry),
    .rd_frozen_data(rd.frozen_data),
    .rd_node_data(rd.node_data)
);
