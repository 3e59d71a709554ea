// Checker binding for the register file.
bind atl_regs atl_regs_chk #(
    .CounterNum  (CounterNum),
    .CounterWidth(CounterWidth)
) u_atl_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .decode_none(decode_q.kind == SEL_NONE),
    .error(error_q),
    .start(slot.start),
    .start_ctx(slot.start_ctx),
    .start_half(slot.start_half),
    .ctx(slot.ctx),
    .ctx_busy(slot.ctx_busy),
    .half_sealed(slot.half_sealed),
    .pop(stat.pop),
    .empty(stat.empty),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq(irq),
    .counter(counter_q)
);
