// Checker binding for the LLR store.
bind atl_llrbuf atl_llrbuf_chk u_atl_llrbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(axis.tvalid),
    .tready(axis.tready),
    .tdata(axis.tdata),
    .tkeep(axis.tkeep),
    .tlast(axis.tlast),
    .tuser(axis.tuser),
    .half_sealed(sealed),
    .release_valid(slot.release_valid),
    .release_half(slot.release_half),
    .rd_req(rd.req),
    .rd_half(rd.half),
    .rd_rvalid(rd.rvalid),
    .written(written),
    .ram_cs(ram_cs),
    .ram_we(ram_we)
);
