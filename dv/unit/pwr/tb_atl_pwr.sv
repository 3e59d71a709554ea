module tb_atl_pwr;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam int HandshakeLimit = 400;  // cycles for a drain or a wake

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic clock_run = 1'b1;  // the controller may hold clk low in Q_STOPPED
  logic rst_n;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  always #5 clk = clock_run ? ~clk : 1'b0;

  atl_pwr_if pwr ();
  atl_esc_if esc ();

  atl_pwr dut (
      .clk(clk),
      .rst_n(rst_n),
      .pwr(pwr),
      .esc(esc),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  `include "dv/unit/common/atl_tb_check.svh"

  // COVER POINTS
  // Escalation decisions and Q-channel responses. Each decision not taken is binned by the
  // first condition that blocks it.
  typedef enum int {
    ESC_TAKEN,
    ESC_DISABLED,
    ESC_NOT_FROM_2,
    ESC_AT_L8,
    ESC_NO_METRIC,
    ESC_METRIC_HIGH
  } esc_outcome_e;

  typedef enum int {
    Q_ACCEPTED,
    Q_DENIED_AT_REQUEST,
    Q_DENIED_IN_DRAIN
  } q_outcome_e;

  covergroup cg_escalation with function sample (esc_outcome_e outcome, int list_code);
    cp_outcome: coverpoint outcome {
      bins taken = {ESC_TAKEN};
      bins disabled = {ESC_DISABLED};
      bins not_from_2 = {ESC_NOT_FROM_2};
      bins at_l8 = {ESC_AT_L8};
      bins no_metric = {ESC_NO_METRIC};
      bins metric_high = {ESC_METRIC_HIGH};
    }
    cp_taken_from: coverpoint outcome == ESC_TAKEN ? list_code : -1 {
      bins l2 = {1};
      bins l4 = {2};
    }
  endgroup

  covergroup cg_qchannel with function sample (q_outcome_e outcome);
    cp_outcome: coverpoint outcome {
      bins accepted = {Q_ACCEPTED};
      bins denied_at_request = {Q_DENIED_AT_REQUEST};
      bins denied_in_drain = {Q_DENIED_IN_DRAIN};
    }
  endgroup

  cg_escalation escalation_cover = new();
  cg_qchannel qchannel_cover = new();

  function automatic void cover_escalation();
    esc_outcome_e outcome;
    if (esc.escalate) outcome = ESC_TAKEN;
    else if (!esc.esc_enable) outcome = ESC_DISABLED;
    else if (!esc.starts_at_2) outcome = ESC_NOT_FROM_2;
    else if (list_size(esc.dec_lsize) == 8) outcome = ESC_AT_L8;
    else if (!esc.esc_valid) outcome = ESC_NO_METRIC;
    else outcome = ESC_METRIC_HIGH;
    escalation_cover.sample(outcome, int'(esc.dec_lsize));
  endfunction

  logic cover_accept_before;
  logic cover_deny_before;
  logic cover_hold_before;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!qaccept_n && cover_accept_before) qchannel_cover.sample(Q_ACCEPTED);
      if (qdeny && !cover_deny_before)
        qchannel_cover.sample(cover_hold_before ? Q_DENIED_IN_DRAIN : Q_DENIED_AT_REQUEST);
    end
    cover_accept_before <= rst_n && qaccept_n;
    cover_deny_before <= rst_n && qdeny;
    cover_hold_before <= rst_n && pwr.hold;
  end

  // LIST SIZE REFERENCE
  function automatic int list_size(logic [1:0] code);
    return code == 2'd1 ? 2 : code == 2'd2 ? 4 : 8;
  endfunction

  // Thresholds by starting list size (0 for L = 2, 1 for L = 4) and AL code
  typedef int thresholds_t[2][AlNum];

  function automatic int start_index(logic [1:0] dec);
    return list_size(dec) == 4 ? 1 : 0;
  endfunction

  // The threshold of the decoded job's list size and AL applies. AL codes above 16 are never
  // decoded.
  function automatic logic expected_escalate(logic enable, logic starts_at_2, logic [1:0] dec,
                                             logic valid, int metric, int al,
                                             thresholds_t thresholds);
    if (al >= AlNum) return 1'b0;
    return enable && starts_at_2 && list_size(dec) < 8 && valid &&
        metric < thresholds[start_index(dec)][al];
  endfunction

  task automatic drive_thresholds(thresholds_t thresholds);
    for (int a = 0; a < AlNum; a++) begin
      esc.esc_threshold[a] = 16'(thresholds[0][a]);
      esc.esc_threshold_l4[a] = 16'(thresholds[1][a]);
    end
  endtask

  // The pair's threshold on the job's list size and AL, and everywhere else a value that
  // reverses the outcome, so a wrong selection shows
  task automatic drive_pair(int start, int al, int metric, int threshold,
                            output thresholds_t thresholds);
    for (int l = 0; l < 2; l++) begin
      for (int a = 0; a < AlNum; a++) begin
        if (l == start && a == al) thresholds[l][a] = threshold;
        else thresholds[l][a] = metric < threshold ? metric : (metric == 65535 ? 65535 : metric + 1);
      end
    end
    drive_thresholds(thresholds);
  endtask

  task automatic escalation_table();
    int pairs[][2] = '{
        '{100, 101},
        '{101, 101},
        '{102, 101},
        '{0, 0},
        '{0, 1},
        '{65535, 65535},
        '{65534, 65535},
        '{1, 0},
        '{32768, 32767}
    };
    for (int code = 0; code < 4; code++) begin
      esc.ss_lsize = lsize_e'(code);
      #1
      check(
          esc.job_lsize == lsize_e'(code == 0 ? 3 : code),
          $sformatf(
              "job_lsize for search-space code %0d", code
          ));
    end
    for (int al = 0; al < 8; al++) begin
      for (int bits = 0; bits < 32; bits++) begin
        foreach (pairs[i]) begin
          thresholds_t thresholds;
          esc.esc_enable = bits[0];
          esc.starts_at_2 = bits[1];
          esc.esc_valid = bits[2];
          esc.dec_lsize = lsize_e'(bits[4:3]);
          esc.dec_al = al_e'(al);
          esc.esc_metric = 16'(pairs[i][0]);
          drive_pair(start_index(bits[4:3]), al, pairs[i][0], pairs[i][1], thresholds);
          #1;
          cover_escalation();
          check(esc.escalate == expected_escalate(
                bits[0], bits[1], bits[4:3], bits[2], pairs[i][0], al, thresholds), $sformatf(
                "escalate, inputs %b AL code %0d metric %0d threshold %0d", bits[4:0], al,
                pairs[i][0], pairs[i][1]));
        end
      end
    end
    repeat (2000) begin
      int metric;
      thresholds_t thresholds;
      esc.esc_enable = 1'($urandom);
      esc.starts_at_2 = 1'($urandom);
      esc.esc_valid = 1'($urandom);
      esc.dec_lsize = lsize_e'($urandom);
      esc.dec_al = al_e'($urandom_range(0, AlNum - 1));
      metric = $urandom_range(0, 65535);
      for (int l = 0; l < 2; l++)
        for (int a = 0; a < AlNum; a++) thresholds[l][a] = $urandom_range(0, 65535);
      drive_thresholds(thresholds);
      esc.esc_metric = 16'(metric);
      #1;
      cover_escalation();
      check(esc.escalate == expected_escalate(
            esc.esc_enable, esc.starts_at_2, esc.dec_lsize, esc.esc_valid, metric,
            int'(esc.dec_al), thresholds), "escalate, random inputs");
    end
  endtask

  // ACTIVITY AND DRAIN MODEL
  // Work is added only without hold, and drains away under hold.
  int   work;
  int   add_percent;
  logic rand_activity;  // random busy and request inputs
  logic rrec_in_drained;  // drained also waits for rate recovery, as at the top level

  assign pwr.drained = work == 0 && !(rrec_in_drained && pwr.rrec_busy);

  always @(posedge clk) begin
    if (pwr.hold) begin
      if (work > 0 && $urandom_range(99) < 40) work--;
    end else if ($urandom_range(99) < add_percent) begin
      work += $urandom_range(1, 6);
    end else if (work > 0 && $urandom_range(99) < 30) begin
      work--;
    end
  end

  always @(negedge clk) begin
    if (rand_activity) begin
      pwr.llrbuf_busy = $urandom_range(99) < 20;
      // The scheduler leaves idle only by taking a start that waited in the cycle before
      pwr.sched_busy = (pwr.sched_busy || pwr.start_waiting) && $urandom_range(99) < 60;
      pwr.start_waiting = $urandom_range(99) < 15;
      pwr.rrec_busy = $urandom_range(99) < 20;
      pwr.cons_busy = $urandom_range(99) < 20;
      pwr.core_busy = $urandom_range(99) < 30;
      pwr.out_busy = $urandom_range(99) < 20;
      pwr.core_live = LMax'((1 << $urandom_range(LMax, 0)) - 1);
      pwr.stream_valid = $urandom_range(99) < 15;
      pwr.apb_sel = $urandom_range(99) < 15;
    end
  end

  // Every input the random activity drives, idle
  task automatic clear_activity();
    pwr.llrbuf_busy = 1'b0;
    pwr.sched_busy = 1'b0;
    pwr.start_waiting = 1'b0;
    pwr.rrec_busy = 1'b0;
    pwr.cons_busy = 1'b0;
    pwr.core_busy = 1'b0;
    pwr.out_busy = 1'b0;
    pwr.core_live = '0;
    pwr.stream_valid = 1'b0;
    pwr.apb_sel = 1'b0;
  endtask

  // Fixed inputs from the next falling edge, with no random activity
  task automatic quiet_inputs(int work_percent, logic deny, logic pending);
    rand_activity = 1'b0;
    @(negedge clk);
    clear_activity();
    add_percent = 0;
    work = work_percent;
    pwr.policy_deny = deny;
    pwr.slot_pending = pending;
  endtask

  // ENABLE CHECKS
  logic apb_sel_before;
  logic start_waiting_before;
  logic core_busy_before;
  logic qactive_expected;
  logic reset_before;
  int release_edges;  // edges since reset, counting the one that ends it

  // Reset holds the channel in Q_STOPPED, and the synchronizer keeps it there for at least
  // the two edges after the one that ends reset.
  always @(posedge clk) begin
    release_edges = rst_n ? release_edges + 1 : 0;
    #1;
    if (!rst_n) begin
      check(!qaccept_n && !qdeny && pwr.hold && pwr.stopped && !pwr.cache_invalidate,
            "Q-channel stopped in reset");
      check(qactive == (pwr.apb_sel || pwr.stream_valid), "qactive in reset");
    end else if (release_edges <= 2) begin
      check(!qaccept_n && !qdeny && pwr.hold && pwr.stopped, "Q-channel stopped after reset");
    end
    if (!rst_n) begin
      check(
          pwr.llrbuf_en && pwr.sched_en && pwr.rrec_en && pwr.cons_en && pwr.core_en &&
            pwr.out_en && &pwr.path_en,
          "every enable high in reset");
    end
  end

  // A unit may stay clocked for one cycle after its work ends, so the enables are required
  // low only after two idle cycles.
  logic idle_now;
  logic idle_before;

  assign idle_now = !pwr.llrbuf_busy && !pwr.sched_busy && !pwr.start_waiting &&
      !pwr.rrec_busy && !pwr.cons_busy && !pwr.core_busy && !pwr.out_busy &&
      !pwr.stream_valid && !pwr.apb_sel && !apb_sel_before && !pwr.slot_pending &&
      !pwr.cache_invalidate;

  always @(posedge clk) begin
    if (!rst_n) idle_before <= 1'b0;
    else idle_before <= idle_now;
  end

  // A slot start waiting in the registers is scheduler work
  function automatic logic scheduler_work_clocked();
    return pwr.sched_en && pwr.llrbuf_en && pwr.rrec_en && pwr.cons_en && pwr.core_en;
  endfunction

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      // Slot 0 from the first busy cycle, every slot while its member has work
      for (int p = 0; p < LMax; p++) begin
        bit member;
        member = p == 0 && !core_busy_before || core_busy_before && pwr.core_live[p];
        check(pwr.path_en[p] == (pwr.core_busy && member), $sformatf(
              "path_en[%0d] with core_busy %0b, before %0b, live %b", p, pwr.core_busy,
              core_busy_before, pwr.core_live));
      end
      check(!pwr.llrbuf_busy || pwr.llrbuf_en, "busy store is clocked");
      check(!pwr.sched_busy || pwr.sched_en, "busy scheduler is clocked");
      check(!pwr.rrec_busy || pwr.rrec_en, "busy rate recovery is clocked");
      check(!pwr.cons_busy || pwr.cons_en, "busy construction is clocked");
      check(!pwr.core_busy || pwr.core_en, "busy core is clocked");
      check(!pwr.out_busy || pwr.out_en, "busy writer is clocked");
      check(!pwr.stream_valid || pwr.llrbuf_en, "stream beat wakes the store");
      check(!pwr.apb_sel || (pwr.out_en && pwr.sched_en && pwr.llrbuf_en),
            "APB access wakes the units it reaches");
      check(!apb_sel_before || (pwr.out_en && pwr.sched_en && pwr.llrbuf_en),
            "cycle after an APB access wakes the units it reaches");
      check(!pwr.slot_pending || pwr.sched_en, "pending slot keeps the scheduler clocked");
      check(!pwr.sched_busy || (pwr.rrec_en && pwr.cons_en && pwr.core_en && pwr.llrbuf_en),
            "busy scheduler keeps its consumers clocked");
      check(!pwr.start_waiting || scheduler_work_clocked(),
            "waiting start clocks the scheduler and its consumers");
      check(!start_waiting_before || scheduler_work_clocked(),
            "cycle after a waiting start clocks the scheduler and its consumers");
      check(!pwr.rrec_busy || pwr.llrbuf_en, "store clocked while rate recovery reads it");
      check(!pwr.core_busy || (pwr.rrec_en && pwr.cons_en),
            "channel memory and cache clocked while the core reads them");
      check(!pwr.cache_invalidate || pwr.cons_en, "invalidate reaches the cache");
      if (idle_now && idle_before) begin
        check(
            !pwr.llrbuf_en && !pwr.sched_en && !pwr.rrec_en && !pwr.cons_en && !pwr.core_en &&
              !pwr.out_en && pwr.path_en == '0,
            "every enable low with no work");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_before) begin
      check(qactive == (qactive_expected || pwr.stream_valid || pwr.apb_sel),
            "qactive follows pending work, stream and APB");
    end
    apb_sel_before <= rst_n && pwr.apb_sel;
    start_waiting_before <= rst_n && pwr.start_waiting;
    core_busy_before <= rst_n && pwr.core_busy;
    qactive_expected <= pwr.slot_pending || pwr.start_waiting || pwr.stream_valid || pwr.apb_sel;
    reset_before <= rst_n;
  end

  // Q-CHANNEL MONITOR
  int   invalidates;
  int   drained_under_hold;  // consecutive drained cycles with hold high
  logic qaccept_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      drained_under_hold = 0;
    end else begin
      check(!(!qaccept_n && qdeny), "never accept and deny together");
      if (pwr.cache_invalidate) begin
        invalidates++;
        check(!qaccept_n && qaccept_before, "invalidate in the first accepted cycle");
      end
      if (!qaccept_n && qaccept_before) begin
        check(drained_under_hold >= 1, "accept only after a drained cycle under hold");
      end
      if (!qaccept_n) check(pwr.hold, "hold kept while stopped");
      check(pwr.stopped == !qaccept_n, "stopped flag follows qaccept_n");
      if (pwr.hold && pwr.drained) drained_under_hold++;
      else drained_under_hold = 0;
    end
    qaccept_before <= rst_n && qaccept_n;
  end

  // Q-CHANNEL CONTROLLER
  // qreq_n moves at a random point of the clock period, edges included.
  task automatic drive_qreq(logic value);
    @(posedge clk);
    #($urandom_range(0, 99) / 10.0);
    qreq_n = value;
  endtask

  task automatic wait_for(string what, int limit, output int waited);
    waited = 0;
    while (waited < limit) begin
      @(posedge clk);
      #1;
      waited++;
      case (what)
        "response": if (!qaccept_n || qdeny) break;
        "hold": if (pwr.hold || qdeny) break;
        "accept_rise": if (qaccept_n) break;
        "deny_fall": if (!qdeny) break;
        default: ;
      endcase
    end
    check(waited < limit, $sformatf("%s within %0d cycles", what, limit));
  endtask

  task automatic handshake(logic deny_policy, logic pending, int stopped_cycles);
    int   waited;
    int   invalidates_before;
    logic expect_deny;
    invalidates_before = invalidates;
    @(negedge clk);
    pwr.policy_deny = deny_policy;
    pwr.slot_pending = pending;
    expect_deny = deny_policy && pending;
    repeat ($urandom_range(0, 20)) @(posedge clk);

    drive_qreq(1'b0);
    wait_for("hold", 6, waited);
    if (!expect_deny) check(pwr.hold, "hold raised soon after the request");
    wait_for("response", HandshakeLimit, waited);
    if (expect_deny) begin
      check(qdeny && qaccept_n && !pwr.hold, "request denied with a slot pending");
    end else begin
      check(!qaccept_n && !qdeny, "request accepted after the drain");
      check(work == 0, "nothing left in flight at acceptance");
      @(posedge clk);
      #1 check(invalidates == invalidates_before + 1, "one cache invalidate per acceptance");
    end

    repeat (stopped_cycles) begin
      @(posedge clk);
      #1 check(expect_deny ? qdeny : (!qaccept_n && pwr.hold), "response kept while qreq_n low");
    end

    drive_qreq(1'b1);
    if (expect_deny) begin
      wait_for("deny_fall", 6, waited);
      check(!qdeny && qaccept_n, "qdeny falls after qreq_n rises");
    end else begin
      wait_for("accept_rise", 6, waited);
      @(posedge clk);
      #1 check(qaccept_n && !pwr.hold, "work resumes after qreq_n rises");
    end
    check(invalidates == invalidates_before + (expect_deny ? 0 : 1), "no extra invalidate");
  endtask

  // A controller that withdraws its request in the drain breaks the Q-channel protocol. The
  // unit must then drop hold and resume, without an acceptance or a cache invalidate.
  task automatic withdrawn_request();
    int invalidates_before;
    invalidates_before = invalidates;
    rand_activity = 1'b0;
    add_percent = 0;
    work = 60;
    pwr.policy_deny = 1'b0;
    pwr.slot_pending = 1'b0;
    drive_qreq(1'b0);
    repeat (8) @(posedge clk);
    #1 check(pwr.hold && qaccept_n && !qdeny, "draining before the withdrawal");
    drive_qreq(1'b1);
    repeat (5) @(posedge clk);
    #1 check(!pwr.hold && qaccept_n && !qdeny, "withdrawn request resumes work");
    check(invalidates == invalidates_before, "no invalidate after a withdrawn request");
    work = 0;
    handshake(1'b0, 1'b0, 3);
  endtask

  // A UCI job's rate recovery can stay busy for thousands of cycles with nothing else in
  // flight. A request in that time waits for it, with the store and rate recovery clocked.
  task automatic long_preparation(int cycles);
    int waited;
    int invalidates_before;
    quiet_inputs(0, 1'b0, 1'b1);
    rrec_in_drained = 1'b1;
    pwr.rrec_busy = 1'b1;
    invalidates_before = invalidates;
    drive_qreq(1'b0);
    wait_for("hold", 6, waited);
    repeat (cycles) begin
      @(posedge clk);
      #1 check(qaccept_n && !qdeny && pwr.hold, "no acceptance while rate recovery is busy");
      check(pwr.rrec_en && pwr.llrbuf_en && pwr.sched_en,
            "rate recovery, store and scheduler clocked through a long preparation");
    end
    @(negedge clk);
    pwr.rrec_busy = 1'b0;
    wait_for("response", 8, waited);
    check(!qaccept_n && !qdeny, "request accepted once the preparation ends");
    @(posedge clk);
    #1 check(invalidates == invalidates_before + 1, "one cache invalidate after the preparation");
    drive_qreq(1'b1);
    wait_for("accept_rise", 6, waited);
    @(negedge clk);
    pwr.slot_pending = 1'b0;
    rrec_in_drained = 1'b0;
  endtask

  // Waiting start as the only activity
  task automatic waiting_start(int cycles);
    @(negedge clk);
    clear_activity();
    repeat (3) @(negedge clk);
    pwr.start_waiting = 1'b1;
    repeat (cycles) begin
      #2 check(scheduler_work_clocked(), "lone waiting start clocks the scheduler and consumers");
      @(negedge clk);
    end
    pwr.start_waiting = 1'b0;
    #2 check(scheduler_work_clocked(), "cycle after a lone waiting start keeps its enables");
    @(negedge clk);
    #2
    check(
        !pwr.llrbuf_en && !pwr.sched_en && !pwr.rrec_en && !pwr.cons_en && !pwr.core_en &&
          !pwr.out_en,
        "enables fall after the waiting start is taken");
  endtask

  // The controller stops clk in Q_STOPPED. An access or a stream beat raises qactive with no
  // clock edge, and the controller answers with qreq_n high and the clock back.
  task automatic stopped_clock_wake();
    int waited;
    int edges_before;
    quiet_inputs(0, 1'b0, 1'b0);
    drive_qreq(1'b0);
    wait_for("response", HandshakeLimit, waited);
    check(!qaccept_n && !qdeny, "stopped before the clock is removed");
    repeat (5) @(posedge clk);
    @(negedge clk);
    clock_run = 1'b0;
    #20;
    edges_before = cycle;
    check(!qactive, "qactive low with the clock stopped and nothing to do");
    pwr.apb_sel = 1'b1;
    #1 check(qactive, "psel raises qactive with the clock stopped");
    #19 check(qactive, "qactive high while psel is high");
    pwr.apb_sel = 1'b0;
    #1 check(!qactive, "qactive falls with psel while the clock is stopped");
    #9 pwr.stream_valid = 1'b1;
    #1 check(qactive, "s_axis_tvalid raises qactive with the clock stopped");
    pwr.apb_sel = 1'b1;
    #19 check(qactive, "qactive high with psel and s_axis_tvalid");
    pwr.apb_sel = 1'b0;
    #1 check(qactive, "s_axis_tvalid alone keeps qactive high");
    check(cycle == edges_before, "no clock edge while the clock is stopped");
    check(!qaccept_n && pwr.hold && pwr.stopped, "still stopped before qreq_n rises");
    #7 qreq_n = 1'b1;
    #13 clock_run = 1'b1;
    wait_for("accept_rise", 6, waited);
    check(qaccept_n && !pwr.hold && !pwr.stopped, "run after the wake");
    @(negedge clk);
    pwr.stream_valid = 1'b0;
  endtask

  // qactive from the SLOT_START transfer to the slot, in the cycles the register file and
  // the scheduler give: setup and access phase, the start waiting alone, the start waiting
  // with the slot pending, then the slot pending alone
  task automatic slot_start_activity();
    rand_activity = 1'b0;
    @(negedge clk);
    clear_activity();
    pwr.slot_pending = 1'b0;
    repeat (3) @(negedge clk);
    #1 check(!qactive, "qactive low before the start");
    pwr.apb_sel = 1'b1;
    #1 check(qactive, "qactive in the setup phase of SLOT_START");
    @(negedge clk);
    #1 check(qactive, "qactive in the access phase of SLOT_START");
    @(negedge clk);
    pwr.apb_sel = 1'b0;
    pwr.start_waiting = 1'b1;
    #1 check(qactive, "qactive in the cycle after the SLOT_START transfer");
    @(negedge clk);
    pwr.slot_pending = 1'b1;
    #1 check(qactive, "qactive with the start waiting and the slot pending");
    @(negedge clk);
    pwr.start_waiting = 1'b0;
    repeat (5) begin
      #1 check(qactive, "qactive while the slot is pending");
      @(negedge clk);
    end
    pwr.slot_pending = 1'b0;
    #1 check(qactive, "qactive in the cycle the slot ends");
    @(negedge clk);
    #1 check(!qactive, "qactive low after the slot ends");
  endtask

  // Q-channel device reset. qreq_n is given at the edge that starts reset and at its release,
  // and changes inside reset when the two differ. Released with qreq_n high, qaccept_n rises
  // at the second edge after the one that ends reset. Released with it low, the channel stays
  // in Q_STOPPED without a drain until qreq_n rises.
  task automatic qchannel_reset(logic accept_first, logic qreq_at_start, logic qreq_at_release,
                                int edges);
    int waited;
    int invalidates_before;
    string what;
    what = $sformatf("(accepted %0b, qreq_n %0b then %0b, %0d reset edges)", accept_first,
                     qreq_at_start, qreq_at_release, edges);
    quiet_inputs(0, 1'b0, 1'b0);
    if (accept_first) begin
      drive_qreq(1'b0);
      wait_for("response", HandshakeLimit, waited);
      check(!qaccept_n && !qdeny, {"accepted before reset ", what});
    end else begin
      check(qaccept_n && !qdeny, {"running before reset ", what});
    end
    @(negedge clk);
    rst_n  = 1'b0;
    qreq_n = qreq_at_start;
    @(posedge clk);
    #1 check(!qaccept_n && !qdeny, {"qaccept_n and qdeny low from the edge that starts reset ",
                                    what});
    #2 qreq_n = qreq_at_release;
    repeat (edges) @(negedge clk);
    rst_n = 1'b1;
    invalidates_before = invalidates;
    for (int e = 0; e < 2; e++) begin
      @(posedge clk);
      #1 check(!qaccept_n && !qdeny && pwr.hold, $sformatf(
               "qaccept_n low at edge %0d after the one that ends reset %s", e, what));
    end
    if (qreq_at_release) begin
      @(posedge clk);
      #1 check(qaccept_n && !qdeny && !pwr.hold && !pwr.stopped, {
               "qaccept_n rises at the second edge after the one that ends reset ", what});
    end else begin
      work = 20;
      repeat (40) begin
        @(posedge clk);
        #1 check(!qaccept_n && !qdeny && pwr.hold && pwr.stopped, {
                 "Q_STOPPED kept after a release with qreq_n low ", what});
      end
      check(invalidates == invalidates_before, {"no drain after a release into Q_STOPPED ", what});
      work = 0;
      drive_qreq(1'b1);
      wait_for("accept_rise", 4, waited);
      check(qaccept_n && !qdeny, {"run once qreq_n rises ", what});
      @(posedge clk);
      #1 check(!pwr.hold, {"hold released once qreq_n rises ", what});
    end
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  initial begin
    rst_n = 1'b0;
    qreq_n = 1'b1;
    work = 0;
    add_percent = 0;
    rand_activity = 1'b0;
    rrec_in_drained = 1'b0;
    clear_activity();
    pwr.slot_pending = 1'b0;
    pwr.policy_deny = 1'b0;
    esc.ss_lsize = LSIZE_2;
    esc.starts_at_2 = 1'b0;
    esc.dec_lsize = LSIZE_2;
    esc.esc_enable = 1'b0;
    esc.esc_valid = 1'b0;
    esc.esc_metric = '0;
    esc.esc_threshold = '0;
    esc.esc_threshold_l4 = '0;
    esc.dec_al = AL_1;
    do_reset(4);

    escalation_table();

    // Enables under random activity
    rand_activity = 1'b1;
    repeat (3000) @(posedge clk);
    rand_activity = 1'b0;
    @(negedge clk);
    pwr.llrbuf_busy = 1'b0;
    pwr.sched_busy = 1'b0;
    pwr.start_waiting = 1'b0;
    pwr.rrec_busy = 1'b0;
    pwr.cons_busy = 1'b0;
    pwr.core_busy = 1'b0;
    pwr.out_busy = 1'b0;
    pwr.stream_valid = 1'b0;
    pwr.apb_sel = 1'b0;
    repeat (3) @(negedge clk);
    check(
        !pwr.llrbuf_en && !pwr.sched_en && !pwr.rrec_en && !pwr.cons_en && !pwr.core_en &&
          !pwr.out_en,
        "enables fall when the block is idle");

    waiting_start(1);
    waiting_start(5);

    // Handshakes over both policies, with and without a slot pending
    add_percent = 30;
    for (int i = 0; i < 80; i++) begin
      handshake(1'($urandom), 1'($urandom), $urandom_range(0, 30));
    end
    for (int i = 0; i < 4; i++) begin
      handshake(1'(i[0]), 1'(i[1]), 5);
    end

    // Handshakes with random unit activity
    rand_activity = 1'b1;
    for (int i = 0; i < 40; i++) handshake(1'($urandom), 1'($urandom), $urandom_range(0, 10));

    // Slot started during a drain under the deny policy. The random inputs are cleared, because
    // a busy core held through the resets below is no state the block can reach.
    quiet_inputs(50, 1'b1, 1'b0);
    drive_qreq(1'b0);
    repeat (8) @(posedge clk);
    check(pwr.hold && qaccept_n, "draining");
    @(negedge clk);
    pwr.slot_pending = 1'b1;
    repeat (3) @(posedge clk);
    #1 check(qdeny && qaccept_n && !pwr.hold, "slot start during the drain turns into a deny");
    drive_qreq(1'b1);
    repeat (4) @(posedge clk);
    #1 check(!qdeny, "deny released");
    pwr.slot_pending = 1'b0;
    work = 0;

    // Q-channel device reset: from run and from Q_STOPPED, with qreq_n high or low at the
    // release, held or changed inside reset, for three edges and for one
    qchannel_reset(1'b0, 1'b1, 1'b1, 3);
    qchannel_reset(1'b0, 1'b1, 1'b1, 1);
    qchannel_reset(1'b0, 1'b0, 1'b0, 3);
    qchannel_reset(1'b0, 1'b1, 1'b0, 2);
    qchannel_reset(1'b1, 1'b0, 1'b0, 3);
    qchannel_reset(1'b1, 1'b0, 1'b0, 1);
    qchannel_reset(1'b1, 1'b0, 1'b1, 3);
    qchannel_reset(1'b1, 1'b1, 1'b1, 1);

    // Reset while draining and with qreq_n rising inside reset
    work = 40;
    add_percent = 0;
    drive_qreq(1'b0);
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    #3 qreq_n = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    work  = 0;
    repeat (5) @(posedge clk);
    #1 check(qaccept_n && !qdeny && !pwr.hold, "reset during a drain leaves the channel running");
    handshake(1'b0, 1'b1, 3);

    withdrawn_request();
    long_preparation(9000);
    stopped_clock_wake();
    slot_start_activity();

    repeat (5) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atl_pwr unit test failed");
    $finish;
  end

endmodule
