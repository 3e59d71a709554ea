// Checker binding for the register file.
bind atl_regs atl_regs_chk #(
    .CounterNum  (CounterNum),
    .CounterWidth(CounterWidth),
    .CntPbchFound(CntPbchFound)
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
    .start_accept(start_accept),
    .start_new_ctx(start_ctx),
    .pbch_job({ns_q[NsPbchJob+1], ns_q[NsPbchJob]}),
    .pbch_floor(ns_q[NsPbchFloor]),
    .pop(stat.pop),
    .empty(stat.empty),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq(irq),
    .pbch_found(evt.pbch_found),
    .counter_write(write && decode_q.kind == SEL_COUNTER),
    .counter_idx(decode_q.cnt_idx),
    .counter(counter_q)
);
