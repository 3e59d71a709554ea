// Checker binding for the result writer.
bind atl_out atl_out_chk #(
    .Outstanding  (Outstanding),
    .OutLevelWidth(OutLevelWidth)
) u_atl_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res.valid),
    .res_ready(res.ready),
    .res_idle(res.idle),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awcache(axi.awcache),
    .awprot(axi.awprot),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .pop(stat.pop),
    .empty(stat.empty),
    .outstanding(outstanding)
);
