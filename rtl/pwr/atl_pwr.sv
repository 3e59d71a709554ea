// Clock enables, list-size decisions and the Q-channel handshake.
module atl_pwr
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_pwr_if.pwr pwr,
    atl_esc_if.pwr esc,

    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  localparam int unsigned SettleCycles = 2;  // drained cycles needed under hold

  typedef enum logic [1:0] {
    Q_RUN,
    Q_DRAIN,
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  // LIST SIZE AND ESCALATION
  logic dec_below_8;
  metric_t esc_limit;

  assign esc.job_lsize = (esc.ss_lsize == LSIZE_8_RSVD) ? LSIZE_8 : esc.ss_lsize;
  assign dec_below_8   = esc.dec_lsize == LSIZE_2 || esc.dec_lsize == LSIZE_4;

  // A job that starts at L = 4 escalates for its L = 2 entries against its own threshold
  always_comb begin
    esc_limit = '0;
    if (al_valid(esc.dec_al)) begin
      esc_limit = esc.dec_lsize == LSIZE_4 ? esc.esc_threshold_l4[esc.dec_al] :
          esc.esc_threshold[esc.dec_al];
    end
  end

  assign esc.escalate = esc.esc_enable && esc.starts_at_2 && dec_below_8 && esc.esc_valid
      && esc.esc_metric < esc_limit;

  // CLOCK ENABLES
  // An APB access wakes the units it can reach in its own cycle and in the next, where the
  // registered slot start appears. A unit also runs while a producer that can send it work
  // is busy, and while a reader of its memories is busy, so no pulse or read meets a
  // stopped clock.
  logic apb_sel_q;
  logic apb_wake;

  always_ff @(posedge clk) begin
    if (!rst_n) apb_sel_q <= 1'b0;
    else apb_sel_q <= pwr.apb_sel;
  end

  assign apb_wake = pwr.apb_sel || apb_sel_q;

  // A start that waits in the registers counts as scheduler work, so the scheduler and the
  // LLR store get the edge that takes it. The scheduler's busy flag wakes the same units, but
  // only through wake_q. The scheduler leaves idle only by taking a start that waited in the
  // cycle before (a_sched_busy_after_start in the checker), and that start is in wake_now, so
  // wake_q already holds those enables in its first busy cycle and the enables are the same as
  // with the flag in wake_now. The flag comes late in the period, and the enables keep the skew
  // allowance in their minimum delay, so the path from it to the clock gates had no room for
  // its hold buffers.
  logic sched_wake;

  assign sched_wake = pwr.start_waiting;

  typedef enum int unsigned {
    UNIT_LLRBUF,
    UNIT_SCHED,
    UNIT_RREC,
    UNIT_CONS,
    UNIT_CORE,
    UNIT_OUT,
    UNIT_COUNT
  } unit_e;

  logic [UNIT_COUNT-1:0] wake_now;
  logic [UNIT_COUNT-1:0] wake_q;
  logic [UNIT_COUNT-1:0] wake;

  assign wake_now[UNIT_LLRBUF] = !rst_n || pwr.llrbuf_busy || pwr.stream_valid || apb_wake
      || sched_wake || pwr.rrec_busy;
  assign wake_now[UNIT_SCHED] = !rst_n || sched_wake || pwr.slot_pending || apb_wake;
  assign wake_now[UNIT_RREC] = !rst_n || pwr.rrec_busy || sched_wake || pwr.core_busy;
  assign wake_now[UNIT_CONS] = !rst_n || pwr.cons_busy || sched_wake || pwr.core_busy
      || pwr.cache_invalidate;
  assign wake_now[UNIT_CORE] = !rst_n || pwr.core_busy || sched_wake;
  assign wake_now[UNIT_OUT] = !rst_n || pwr.out_busy || apb_wake;

  localparam logic [UNIT_COUNT-1:0] SchedWoken = (1 << UNIT_LLRBUF) | (1 << UNIT_SCHED) |
      (1 << UNIT_RREC) | (1 << UNIT_CONS) | (1 << UNIT_CORE);

  // A unit keeps its clock for one cycle after its work ends. Its last event pulse is then
  // cleared before the clock stops, because the registers count pulses on the free clock.
  // The same cycle gives every unit the edge at which reset is released.
  always_ff @(posedge clk) begin
    if (!rst_n) wake_q <= '1;
    else wake_q <= wake_now | (pwr.sched_busy ? SchedWoken : '0);
  end

  assign wake = wake_now | wake_q;
  assign pwr.llrbuf_en = wake[UNIT_LLRBUF];
  assign pwr.sched_en = wake[UNIT_SCHED];
  assign pwr.rrec_en = wake[UNIT_RREC];
  assign pwr.cons_en = wake[UNIT_CONS];
  assign pwr.core_en = wake[UNIT_CORE];
  assign pwr.out_en = wake[UNIT_OUT];

  // PATH ENABLES
  // A path is clocked while its slot holds a list member with SC work left. The enable is
  // combinational from the core's live set, because a new clone's partial sums are written in
  // the survivor-map cycle in which the set first shows it. The core shows slot 0 live for the
  // whole walk and no slot once the last leaf or an early stop has drained, so the paths stop
  // during the final CRC check. In the first busy cycle the set still shows the previous
  // decode, so only slot 0 is enabled there.
  logic core_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) core_busy_q <= 1'b0;
    else core_busy_q <= pwr.core_busy;
  end

  always_comb begin
    pwr.path_en[0] = !rst_n || (pwr.core_busy && (!core_busy_q || pwr.core_live[0]));
    for (int p = 1; p < LMax; p++) begin
      pwr.path_en[p] = !rst_n || (pwr.core_busy && core_busy_q && pwr.core_live[p]);
    end
  end

  // Q-CHANNEL
  // Reset is the device reset of the Q-channel, so the channel is held in Q_STOPPED with
  // qaccept_n and qdeny low. The synchronizer resets to a request to match, and the state
  // leaves Q_STOPPED only once it shows qreq_n high, whatever the level was before reset.
  logic qreq_sync_n;
  logic request;
  q_state_e state;
  logic [1:0] settle;
  logic qaccept_n_q;
  logic stopped_q;  // inverse of qaccept_n_q, its own flop for the register file's budget
  logic qdeny_q;
  logic qactive_q;
  logic hold_q;
  logic invalidate_q;
  logic deny_now;

  atl_sync2 #(
      .ResetValue(1'b0)
  ) u_qreq_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(qreq_n),
      .q(qreq_sync_n)
  );

  assign request  = !qreq_sync_n;
  assign deny_now = pwr.policy_deny && pwr.slot_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Q_STOPPED;
      settle <= '0;
      qaccept_n_q <= 1'b0;
      stopped_q <= 1'b1;
      qdeny_q <= 1'b0;
      hold_q <= 1'b1;
      invalidate_q <= 1'b0;
    end else begin
      invalidate_q <= 1'b0;
      case (state)
        Q_RUN: begin
          settle <= '0;
          if (request && deny_now) begin
            state   <= Q_DENIED;
            qdeny_q <= 1'b1;
          end else if (request) begin
            state  <= Q_DRAIN;
            hold_q <= 1'b1;
          end
        end

        // A withdrawn request breaks the protocol, and we go back to work.
        Q_DRAIN: begin
          if (!request) begin
            state  <= Q_RUN;
            hold_q <= 1'b0;
          end else if (deny_now) begin
            state   <= Q_DENIED;
            hold_q  <= 1'b0;
            qdeny_q <= 1'b1;
          end else if (!pwr.drained) begin
            settle <= '0;
          end else if (settle == 2'(SettleCycles - 1)) begin
            state <= Q_STOPPED;
            qaccept_n_q <= 1'b0;
            stopped_q <= 1'b1;
            invalidate_q <= 1'b1;
          end else begin
            settle <= settle + 1'b1;
          end
        end

        Q_STOPPED: begin
          if (!request) begin
            state <= Q_RUN;
            qaccept_n_q <= 1'b1;
            stopped_q <= 1'b0;
            hold_q <= 1'b0;
          end
        end

        Q_DENIED: begin
          if (!request) begin
            state   <= Q_RUN;
            qdeny_q <= 1'b0;
          end
        end

        default: state <= Q_RUN;
      endcase
    end
  end

  // A waiting start keeps the flop high between the SLOT_START transfer and the slot.
  always_ff @(posedge clk) begin
    if (!rst_n) qactive_q <= 1'b0;
    else qactive_q <= pwr.slot_pending || pwr.start_waiting || pwr.stream_valid || pwr.apb_sel;
  end

  // psel and s_axis_tvalid reach qactive without a flop, because the controller may have
  // stopped the clock in Q_STOPPED and only qactive can ask for it back. The controller
  // synchronizes qactive, and the SDC and the elaboration check name these two paths.
  assign qactive = qactive_q || pwr.apb_sel || pwr.stream_valid;
  assign qaccept_n = qaccept_n_q;
  assign qdeny = qdeny_q;
  assign pwr.hold = hold_q;
  assign pwr.stopped = stopped_q;
  assign pwr.cache_invalidate = invalidate_q;

endmodule
