// List-size decisions asked of the power unit by the scheduler.
interface atl_esc_if;
  import atl_pkg::*;

  // Starting list size of a job from its search spaces
  lsize_e ss_lsize;  // largest list size over the job's entries
  logic starts_at_2;  // some entry's search space starts at L = 2
  lsize_e job_lsize;

  // Escalation of a job that was not found
  lsize_e dec_lsize;
  al_e dec_al;
  logic esc_enable;
  logic esc_valid;
  metric_t esc_metric;
  metric_t [AlNum-1:0] esc_threshold;  // by AL code, jobs starting at L = 2
  metric_t [AlNum-1:0] esc_threshold_l4;  // by AL code, jobs starting at L = 4
  logic escalate;

  modport sched(
      output ss_lsize, starts_at_2, dec_lsize, dec_al, esc_enable, esc_valid, esc_metric,
      output esc_threshold, esc_threshold_l4,
      input job_lsize, escalate
  );

  modport pwr(
      input ss_lsize, starts_at_2, dec_lsize, dec_al, esc_enable, esc_valid, esc_metric,
      input esc_threshold, esc_threshold_l4,
      output job_lsize, escalate
  );
endinterface
