// Assertions for the power unit.
module atl_pwr_chk
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic llrbuf_en,
    input logic sched_en,
    input logic rrec_en,
    input logic cons_en,
    input logic core_en,
    input logic out_en,
    input logic [LMax-1:0] path_en,
    input logic llrbuf_busy,
    input logic sched_busy,
    input logic rrec_busy,
    input logic cons_busy,
    input logic core_busy,
    input logic out_busy,
    input logic [LMax-1:0] core_live,

    input logic request,
    input logic drained,
    input logic policy_deny,
    input logic slot_pending,
    input logic start_waiting,
    input logic hold,
    input logic cache_invalidate,
    input logic stopped,
    input logic stream_valid,
    input logic apb_sel,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive,

    input logic escalate,
    input logic esc_enable,
    input logic starts_at_2,
    input logic esc_valid,
    input lsize_e dec_lsize,
    input metric_t esc_metric,
    input al_e dec_al,
    input metric_t [AlNum-1:0] esc_threshold,
    input metric_t [AlNum-1:0] esc_threshold_l4,
    input lsize_e job_lsize
);

  // ENABLES
  a_enables_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> llrbuf_en && sched_en && rrec_en && cons_en && core_en && out_en && &path_en);

  a_busy_units_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!llrbuf_busy || llrbuf_en) && (!sched_busy || sched_en) && (!rrec_busy || rrec_en)
          && (!cons_busy || cons_en) && (!core_busy || core_en) && (!out_busy || out_en));

  a_waiting_start_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_waiting |-> sched_en && llrbuf_en && rrec_en && cons_en && core_en);

  // The power unit joins the scheduler's busy flag into the enables one cycle late, which
  // holds only while the scheduler leaves idle by taking a start that waited in the cycle before
  a_sched_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && sched_busy && !$past(sched_busy) |-> $past(start_waiting));

  a_paths_need_core :
  assert property (@(posedge clk) disable iff (!rst_n) path_en != '0 |-> core_busy && core_en);

  a_first_slot_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && core_busy && !$past(core_busy) |-> path_en[0]);

  a_first_slot_with_work :
  assert property (@(posedge clk) disable iff (!rst_n) core_busy && core_live[0] |-> path_en[0]);

  a_members_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && core_busy && $past(core_busy) |-> (core_live & ~path_en) == '0);

  a_no_path_without_member :
  assert property (@(posedge clk) disable iff (!rst_n) (path_en & ~core_live & ~LMax'(1)) == '0);

  a_first_slot_without_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(core_busy) && !core_live[0] |-> !path_en[0]);

  a_invalidate_reaches_cache :
  assert property (@(posedge clk) disable iff (!rst_n) cache_invalidate |-> cons_en);

  // Q-CHANNEL
  // Reset holds the channel in Q_STOPPED, and it leaves only through a request seen high.
  a_stopped_in_reset :
  assert property (@(posedge clk) !rst_n |=> !qaccept_n && !qdeny && hold && stopped);

  a_stopped_flag :
  assert property (@(posedge clk) disable iff (!rst_n) stopped == !qaccept_n);

  a_accept_or_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qaccept_n && qdeny));

  a_accept_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qaccept_n
  ) |-> $past(
      hold && drained && request
  ));

  a_hold_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !qaccept_n |-> hold);

  a_invalidate_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && cache_invalidate |-> !qaccept_n && $past(qaccept_n));

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qaccept_n
  ) |-> !$past(
      request
  ));

  a_deny_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qdeny
  ) |-> $past(
      policy_deny && slot_pending && request
  ));

  a_deny_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qdeny
  ) |-> !$past(
      request
  ));

  // An access or a stream beat shows at once, and a started slot from its waiting start on
  a_active_wake :
  assert property (@(posedge clk) disable iff (!rst_n) apb_sel || stream_valid |-> qactive);

  a_active_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(slot_pending || start_waiting || apb_sel || stream_valid) |-> qactive);

  // LIST SIZE
  a_escalate_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      escalate |-> esc_enable && starts_at_2 && esc_valid && dec_al <= AL_16 && (dec_lsize == LSIZE_2
          && esc_metric < esc_threshold[dec_al] || dec_lsize == LSIZE_4
          && esc_metric < esc_threshold_l4[dec_al]));

  a_job_lsize_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_lsize != LSIZE_8_RSVD);

endmodule
