// Activity from the units and clock enables, list-size and drain control from the power unit.
interface atl_pwr_if;
  import atl_pkg::*;

  // Activity
  logic llrbuf_busy;
  logic sched_busy;
  logic rrec_busy;
  logic cons_busy;
  logic core_busy;
  logic out_busy;
  logic [LMax-1:0] core_live;  // slots whose list member still has SC work

  // Clock enables, high in reset
  logic llrbuf_en;
  logic sched_en;
  logic rrec_en;
  logic cons_en;
  logic core_en;
  logic out_en;
  logic [LMax-1:0] path_en;  // SC datapath and partial-sum path of each slot

  // Q-channel inputs
  logic stream_valid;  // s_axis_tvalid
  logic apb_sel;  // psel
  logic slot_pending;  // a slot context is busy
  logic start_waiting;  // a slot start waits in the registers
  logic drained;  // no job in flight, no AXI transaction outstanding
  logic policy_deny;  // CTRL[0]

  // Q-channel drain: take no new job, fetch or stream beat
  logic hold;
  logic cache_invalidate;  // one cycle, on acceptance
  logic stopped;  // Q_STOPPED and reset, APB accesses wait

  modport pwr(
      input llrbuf_busy, sched_busy, rrec_busy, cons_busy, core_busy, out_busy, core_live,
      input stream_valid, apb_sel, slot_pending, start_waiting, drained, policy_deny,
      output llrbuf_en, sched_en, rrec_en, cons_en, core_en, out_en, path_en, hold, cache_invalidate,
      output stopped
  );

  modport llrbuf(output llrbuf_busy, input hold);
  modport sched(output sched_busy, input hold);
  modport core(output core_busy, core_live, input path_en);
  modport out(output out_busy);
  modport top(
      input llrbuf_en, sched_en, rrec_en, cons_en, core_en, out_en, cache_invalidate, stopped,
      output rrec_busy, cons_busy, stream_valid, apb_sel, slot_pending, start_waiting, drained,
      output policy_deny
  );
endinterface
