// Path metrics after the latest survivor map, from the path manager.
interface atl_metric_if;
  import atl_pkg::*;

  // Valid from the cycle of surv.valid until the next map
  logic [LMax-1:0] live;
  pm_t [LMax-1:0] pm;  // relative, the best live path holds 0 after a fork
  metric_t offset;  // amount taken out by normalization, saturating

  modport path(output live, pm, offset);
  modport user(input live, pm, offset);
endinterface
