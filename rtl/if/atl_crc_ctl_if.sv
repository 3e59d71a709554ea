// Control between the SC controller and the CRC unit.
interface atl_crc_ctl_if;
  import atl_pkg::*;

  // New decode, parameters held until final_valid
  logic start;
  a_t a;
  k_t k;
  rnti_t [RntiNum-1:0] rnti;
  rnti_mask_t rnti_mask;

  // A CRC check has failed on every live path; held until the next start
  logic fail_all;

  // CRC state has absorbed every survivor map so far
  logic idle;

  // Last leaf done; final_valid follows with the result
  logic final_req;
  logic final_valid;
  logic found;
  rnti_idx_t rnti_idx;
  payload_t payload;
  metric_t metric;
  logic esc_valid;
  metric_t esc_metric;

  modport sc(
      output start, a, k, rnti, rnti_mask, final_req,
      input fail_all, idle, final_valid, found, rnti_idx, payload, metric, esc_valid, esc_metric
  );

  modport crc(
      input start, a, k, rnti, rnti_mask, final_req,
      output fail_all, idle, final_valid, found, rnti_idx, payload, metric, esc_valid, esc_metric
  );
endinterface
