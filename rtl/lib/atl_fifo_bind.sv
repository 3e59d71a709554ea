// Checker binding for the flop FIFO.
bind atl_fifo atl_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .HEAD_REGISTER(HEAD_REGISTER),
    .LevelWidth(LevelWidth)
) u_atl_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .stored_head(mem[read_ptr]),
    .full(full),
    .empty(empty),
    .level(level)
);
