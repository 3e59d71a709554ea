// Checker binding for the flop FIFO.
bind atl_fifo atl_fifo_chk #(
    .DEPTH(DEPTH),
    .LevelWidth(LevelWidth)
) u_atl_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .full(full),
    .empty(empty),
    .level(level)
);
