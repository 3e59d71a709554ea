// Checker binding for the path manager.
bind atl_path atl_path_chk #(
    .L_MAX(L_MAX)
) u_atl_path_chk (
    .clk(clk),
    .rst_n(rst_n),
    .leaf_start(leaf.start),
    .leaf_lsize(leaf.lsize),
    .leaf_valid(leaf.valid),
    .leaf_frozen(leaf.frozen),
    .leaf_cost(leaf.cost),
    .leaf_hard(leaf.hard),
    .surv_valid(surv.valid),
    .surv_info(surv.info),
    .surv_live(surv.live),
    .surv_parent(surv.parent),
    .surv_bits(surv.bits),
    .metric_live(metric.live),
    .metric_pm(metric.pm),
    .metric_offset(metric.offset)
);
