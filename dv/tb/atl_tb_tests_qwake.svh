// Q-CHANNEL WAKE AND Q-CHANNEL RESET
localparam realtime QwakeStep = 20ns;  // each stimulus step with clk stopped
localparam realtime QwakeLimit = 2000ns;  // for a controller that never sees qactive
localparam int QwakeExitCycles = 12;  // from a settled qreq_n rise to qaccept_n high

int qwake_answers_stopped;  // APB accesses answered with qaccept_n low
bit qwake_watch;
int qwake_active_low;  // samples with qactive low while watched
int qwake_active_samples;

always @(posedge clk) if (rst_n && psel && penable && pready && !qaccept_n) qwake_answers_stopped++;

// Samples qactive every half nanosecond while watched, with clk running or stopped
initial
  forever begin
    wait (qwake_watch);
    while (qwake_watch) begin
      #0.5ns;
      qwake_active_samples++;
      if (!qactive) begin
        if (qwake_active_low == 0) $display("cycle %0d: qactive low while watched", cycle);
        qwake_active_low++;
      end
    end
  end

task automatic qwake_watch_start();
  qwake_active_low = 0;
  qwake_active_samples = 0;
  qwake_watch = 1'b1;
endtask

// Loads a table of invalid entries and programs every next-slot register but SLOT_START
task automatic qwake_table(input logic [39:0] table_addr, input logic [39:0] result_addr,
                           input int count, output case_expect_t expects[$]);
  expects.delete();
  mem.clear();
  for (int i = 0; i < count; i++) begin
    entry_plan_t plan;
    plan = invalid_entry(i);
    mem.load(table_addr + 40'(16 * i), plan.beat);
    expects.push_back('{i, plain_record(plan.status, i, unpack_desc(plan.beat).a, 8'd0), '1});
  end
  program_table(table_addr, result_addr, count, 1'b0);
endtask

// Idle request accepted, then the controller stops clk five cycles later
task automatic qwake_stop(input string what);
  q_outcome_e outcome;
  reg_write(RegCtrl, 32'd0);
  quiet_qactive(what);
  qch.request(4000, outcome);
  note(outcome == Q_ACCEPTED, $sformatf("%s: idle request was %s", what, outcome.name()));
  repeat (5) @(posedge clk);
  qch.stop_clock();
  #(Period);
endtask

// Samples the ports every nanosecond while clk is stopped
task automatic qwake_hold(input realtime span, input bit stream, input string what);
  longint edge_before;
  int samples;
  int active_low;
  int ready_high;
  int tready_high;
  edge_before = cycle;
  samples = 0;
  active_low = 0;
  ready_high = 0;
  tready_high = 0;
  for (realtime held = 0; held < span; held += 1ns) begin
    #1ns;
    samples++;
    active_low += int'(qactive !== 1'b1);
    ready_high += int'(pready !== 1'b0);
    tready_high += int'(s_axis_tready !== 1'b0);
  end
  note(cycle == edge_before, $sformatf("%s: %0d clock edges while stopped", what,
                                       cycle - edge_before));
  note(active_low == 0, $sformatf("%s: qactive low in %0d of %0d samples with clk stopped", what,
                                  active_low, samples));
  note(ready_high == 0, $sformatf("%s: pready high in %0d of %0d samples with clk stopped", what,
                                  ready_high, samples));
  if (stream)
    note(tready_high == 0, $sformatf(
         "%s: s_axis_tready high in %0d of %0d samples with clk stopped", what, tready_high,
         samples));
endtask

// Waits for the controller to wake the block. Without a wake the clock is restarted here, so
// that the test ends and reports.
task automatic qwake_await(input int wakes_before, input string what);
  realtime waited;
  int cycles;
  bit ok;
  waited = 0;
  while (qch.wakes == wakes_before && waited < QwakeLimit) begin
    #2ns;
    waited += 2ns;
  end
  note(qch.wakes != wakes_before, $sformatf(
       "%s: no wake %0.0f ns after the stimulus, the controller saw no qactive", what,
       waited / 1ns));
  if (qch.wakes == wakes_before) begin
    qch.wake_on_active = 1'b0;
    qch.start_clock();
    qch.release_request(4000, ok);
  end
  cycles = 0;
  while (!qaccept_n && cycles < QwakeExitCycles) begin
    @(posedge clk);
    cycles++;
  end
  note(qaccept_n && !qdeny, $sformatf(
       "%s: qaccept_n %b, qdeny %b %0d cycles after the wake", what, qaccept_n, qdeny, cycles));
  qch.wake_on_active = 1'b0;
endtask

// Read of ID and a stream beat, both presented with clk stopped
task automatic qwake_read_and_beat(input string build);
  string what;
  int wakes_before;
  int answers_before;
  bit read_done;
  bit beat_done;
  logic [31:0] id;
  logic error;
  bit half;
  int cce;
  cce_llrs_t llrs;
  what = {build, ": read of ID and a stream beat with clk stopped"};
  half = 1'b0;
  cce = $urandom_range(15, 0);
  llrs = random_llrs();
  qwake_stop(what);
  wakes_before = qch.wakes;
  answers_before = qwake_answers_stopped;
  read_done = 1'b0;
  beat_done = 1'b0;

  apb.setup(1'b0, RegId, '0, '0);
  fork
    begin
      @(negedge clk);
      apb.access(id, error);
      read_done = 1'b1;
    end
  join_none
  qwake_hold(QwakeStep, 1'b0, {what, ", psel alone"});

  axis.present(half, cce, llrs);
  fork
    begin
      axis.send(half, cce, llrs, PKT_GOOD, 1'b1);
      beat_done = 1'b1;
    end
  join_none
  qwake_hold(QwakeStep, 1'b1, {what, ", psel and s_axis_tvalid"});

  qch.wake_on_active = 1'b1;
  qwake_await(wakes_before, what);
  for (int cycles = 0; cycles < 200 && !(read_done && beat_done); cycles++) @(posedge clk);
  note(read_done && !apb.aborted, $sformatf(
       "%s: held read not answered after the wake (aborted %b)", what, apb.aborted));
  note(id == IdValue && !error, $sformatf(
       "%s: held read gave %h, pslverr %b, expected %h", what, id, error, IdValue));
  note(beat_done && !axis.aborted, $sformatf("%s: packet not taken after the wake", what));
  note(qwake_answers_stopped == answers_before, $sformatf(
       "%s: %0d APB accesses answered with qaccept_n low", what,
       qwake_answers_stopped - answers_before));
endtask

// SLOT_START written with clk stopped must start exactly one slot after the wake. qactive must
// stay high from the setup phase until the slot has ended.
task automatic qwake_held_start(input string build);
  string what;
  int wakes_before;
  int answers_before;
  int refused_before;
  bit write_done;
  logic [31:0] unused;
  logic [31:0] status;
  logic error;
  case_expect_t expects[$];
  what = {build, ": SLOT_START written with clk stopped"};
  program_coresets();
  qwake_table(ScratchTable, ScratchResult, 3, expects);
  counter_read(CNT_START_REFUSED, refused_before);
  mem.hold_reads = 1'b1;
  qwake_stop(what);
  wakes_before = qch.wakes;
  answers_before = qwake_answers_stopped;
  write_done = 1'b0;

  apb.setup(1'b1, RegSlotStart, 32'd1, 4'hF);
  qwake_watch_start();
  fork
    begin
      @(negedge clk);
      apb.access(unused, error);
      write_done = 1'b1;
    end
  join_none
  qwake_hold(QwakeStep, 1'b0, what);
  qch.wake_on_active = 1'b1;
  qwake_await(wakes_before, what);

  // The slot stays pending on its held descriptor read
  for (int cycles = 0; cycles < 200 && !write_done; cycles++) @(posedge clk);
  repeat (20) @(posedge clk);
  qwake_watch = 1'b0;
  note(write_done && !error && !apb.aborted, $sformatf(
       "%s: held write not answered (pslverr %b, aborted %b)", what, error, apb.aborted));
  note(qwake_active_low == 0, $sformatf(
       "%s: qactive low in %0d of %0d samples from the setup phase with the slot pending", what,
       qwake_active_low, qwake_active_samples));
  note(qwake_answers_stopped == answers_before, $sformatf(
       "%s: %0d APB accesses answered with qaccept_n low", what,
       qwake_answers_stopped - answers_before));
  mem.hold_reads = 1'b0;

  seq = seq + 8'd1;
  reg_read(RegStatus, status);
  note(status[23:16] == seq, $sformatf(
       "%s: STATUS sequence %0d, expected %0d (one start)", what, status[23:16], seq));
  begin
    int refused;
    counter_read(CNT_START_REFUSED, refused);
    note(refused == refused_before, $sformatf(
         "%s: CNT_START_REFUSED %0d, expected %0d", what, refused, refused_before));
  end
  finish_plan(what, ScratchResult, expects, seq);
  reg_write(RegIrqStatus, IrqMask);
endtask

// A write from a requester on free_clk, which runs on while clk is stopped. It must see pready
// low until the block is back in run, and the write must land once.
task automatic qwake_running_requester(input string build);
  string what;
  int wakes_before;
  int low_edges;
  logic answer_accept_n;
  logic [31:0] value;
  bit answered;
  what = {build, ": write from a requester on a running clock"};
  value = $urandom & 32'hFFFF_FFF0;
  reg_write(RegUciAddrLo, ~value);
  qwake_stop(what);
  wakes_before = qch.wakes;
  qch.wake_on_active = 1'b1;

  @(negedge free_clk);
  apb.setup(1'b1, RegUciAddrLo, value, 4'hF);
  @(negedge free_clk);
  apb.begin_access();
  low_edges = 0;
  answered = 1'b0;
  answer_accept_n = 1'b0;
  for (int edges = 0; edges < 400; edges++) begin
    @(posedge free_clk);
    if (pready) begin
      answered = 1'b1;
      answer_accept_n = qaccept_n;
      break;
    end
    low_edges++;
  end
  @(negedge free_clk);
  apb.park();
  note(answered && answer_accept_n, $sformatf(
       "%s: answered %b with qaccept_n %b after %0d edges of pready low", what, answered,
       answer_accept_n, low_edges));
  note(low_edges >= int'(qch.wake_delay / Period), $sformatf(
       "%s: %0d edges of pready low, the wake takes %0.0f ns", what, low_edges,
       qch.wake_delay / 1ns));
  qwake_await(wakes_before, what);
  reg_expect(RegUciAddrLo, value, '1, what);
endtask

// QACTIVE AROUND SLOT_START
// A start in run, with the slot held pending by its descriptor read, sampled from the setup
// phase on
task automatic qwake_start_active(input string what);
  bit write_done;
  logic [31:0] unused;
  logic error;
  case_expect_t expects[$];
  program_coresets();
  qwake_table(ScratchTable + 40'h2000, ScratchResult + 40'h2000, 2, expects);
  mem.hold_reads = 1'b1;
  quiet_qactive(what);
  write_done = 1'b0;
  fork
    begin
      apb.transfer(1'b1, RegSlotStart, 32'd1, 4'hF, 0, unused, error);
      write_done = 1'b1;
    end
  join_none
  wait (psel);
  qwake_watch_start();
  for (int cycles = 0; cycles < 200 && !write_done; cycles++) @(posedge clk);
  repeat (20) @(posedge clk);
  qwake_watch = 1'b0;
  seq = seq + 8'd1;
  note(write_done && !error, $sformatf("%s: SLOT_START not answered", what));
  note(qwake_active_low == 0, $sformatf(
       "%s: qactive low in %0d of %0d samples from the setup phase with the slot pending", what,
       qwake_active_low, qwake_active_samples));
  mem.hold_reads = 1'b0;
  finish_plan(what, ScratchResult + 40'h2000, expects, seq);
  reg_write(RegIrqStatus, IrqMask);
endtask

// RESET
// Samples qaccept_n and qdeny after every edge of a reset of edges cycles
task automatic qwake_reset(input int edges, input string what);
  int accept_high;
  int deny_high;
  @(negedge clk);
  axis.idle();
  rst_n = 1'b0;
  accept_high = 0;
  deny_high = 0;
  repeat (edges) begin
    @(negedge clk);
    accept_high += int'(qaccept_n !== 1'b0);
    deny_high += int'(qdeny !== 1'b0);
  end
  sb.flush();
  seq = 0;
  slots_done = 0;
  note(accept_high == 0 && deny_high == 0, $sformatf(
       "%s: in reset qaccept_n high after %0d and qdeny after %0d of %0d edges", what,
       accept_high, deny_high, edges));
endtask

// Waits up to the exit bound for qaccept_n high
task automatic qwake_expect_run(input string what);
  int cycles;
  cycles = 0;
  while (!qaccept_n && cycles < QwakeExitCycles) begin
    @(posedge clk);
    cycles++;
  end
  note(qaccept_n && !qdeny, $sformatf(
       "%s: qaccept_n %b, qdeny %b %0d cycles after qreq_n rose", what, qaccept_n, qdeny, cycles));
endtask

// Released with qreq_n high: Q_EXIT for two cycles, then run from the second edge after reset
task automatic qwake_expect_exit(input string what);
  logic [2:0] accept_n;
  logic [2:0] ready;
  logic [2:0] tready;
  release_reset();
  for (int edges = 0; edges < 3; edges++) begin
    @(negedge clk);
    accept_n[edges] = qaccept_n;
    ready[edges] = pready;
    tready[edges] = s_axis_tready;
  end
  note(accept_n == 3'b100 && ready == 3'b100 && tready == 3'b100, $sformatf(
       "%s: qaccept_n %b, pready %b, s_axis_tready %b in the three cycles after reset, expected 0, 0, 1 each",
       what, {accept_n[0], accept_n[1], accept_n[2]}, {ready[0], ready[1], ready[2]},
       {tready[0], tready[1], tready[2]}));
endtask

// Stays in Q_STOPPED: qaccept_n low, no drain, no stream beat, for cycles cycles
task automatic qwake_expect_stopped(input int cycles, input string what);
  int accept_high;
  int deny_high;
  int tready_high;
  int active_high;
  accept_high = 0;
  deny_high = 0;
  tready_high = 0;
  active_high = 0;
  repeat (cycles) begin
    @(posedge clk);
    accept_high += int'(qaccept_n !== 1'b0);
    deny_high += int'(qdeny !== 1'b0);
    tready_high += int'(s_axis_tready !== 1'b0);
    active_high += int'(qactive !== 1'b0);
  end
  note(accept_high == 0 && deny_high == 0, $sformatf(
       "%s: after reset with qreq_n low, qaccept_n high in %0d and qdeny in %0d of %0d cycles",
       what, accept_high, deny_high, cycles));
  note(tready_high == 0 && active_high == 0, $sformatf(
       "%s: while stopped after reset, s_axis_tready high in %0d and qactive in %0d of %0d cycles",
       what, tready_high, active_high, cycles));
endtask

// Write in the first cycle after reset and a stream beat beside it, then the write read back.
// With the block stopped the write waits for the controller.
task automatic qwake_first_cycle(input bit stopped, input string what);
  logic [31:0] value;
  logic [31:0] unused;
  logic error;
  int wakes_before;
  int answers_before;
  cce_llrs_t llrs;
  value = $urandom & 32'hFFFF_FFF0;
  llrs = random_llrs();
  wakes_before = qch.wakes;
  answers_before = qwake_answers_stopped;
  qch.wake_on_active = stopped;
  release_reset();
  fork
    apb.transfer(1'b1, RegUciAddrLo, value, 4'hF, 0, unused, error);
    axis.send(1'b1, 5, llrs, PKT_GOOD, 1'b1);
  join
  note(!error && !apb.aborted, $sformatf(
       "%s: first-cycle write pslverr %b, aborted %b, %0d wait states", what, error, apb.aborted,
       apb.wait_states));
  note(!axis.aborted, $sformatf("%s: first-cycle stream beat aborted", what));
  if (!stopped) begin
    note(apb.wait_states == 1 && axis.first_wait == 2, $sformatf(
         "%s: first-cycle write had %0d wait states and the beat waited %0d cycles, expected 1 and 2",
         what, apb.wait_states, axis.first_wait));
  end else begin
    note(qch.wakes == wakes_before + 1, $sformatf(
         "%s: %0d wakes for the first-cycle access, expected 1", what, qch.wakes - wakes_before));
    note(apb.wait_states > 0, $sformatf(
         "%s: first-cycle write answered without a wait state while stopped", what));
  end
  qch.wake_on_active = 1'b0;
  note(qwake_answers_stopped == answers_before, $sformatf(
       "%s: %0d APB accesses answered with qaccept_n low", what,
       qwake_answers_stopped - answers_before));
  qwake_expect_run(what);
  reg_expect(RegUciAddrLo, value, '1, what);
  reg_expect(RegStatus, 32'd0, 32'h00FF_FF00, what);
endtask

task automatic qwake_resets(input string build);
  q_outcome_e outcome;
  bit ok;
  string what;
  bit access;

  for (int pass = 0; pass < 2; pass++) begin
    access = pass != 0;

    // qreq_n high through a three-edge reset
    what = $sformatf("%s: reset with qreq_n high%s", build, access ? ", access after it" : "");
    qwake_reset(3, what);
    if (access) qwake_first_cycle(1'b0, what);
    else qwake_expect_exit(what);
    reg_expect(RegId, IdValue, '1, what);

    // qreq_n falls just before reset and stays low through it
    what = $sformatf("%s: reset with qreq_n low%s", build, access ? ", access after it" : "");
    qch.drive(1'b0);
    qwake_reset($urandom_range(6, 1), what);
    if (access) qwake_first_cycle(1'b1, what);
    else begin
      release_reset();
      qwake_expect_stopped(40, what);
      qch.release_request(4000, ok);
      qwake_expect_run(what);
    end
    reg_expect(RegId, IdValue, '1, what);

    // Accepted before reset, qreq_n kept low
    what = $sformatf("%s: reset after an acceptance, qreq_n kept low%s", build,
                     access ? ", access after it" : "");
    quiet_qactive(what);
    qch.request(4000, outcome);
    note(outcome == Q_ACCEPTED, $sformatf("%s: idle request was %s", what, outcome.name()));
    repeat ($urandom_range(20, 1)) @(posedge clk);
    qwake_reset($urandom_range(6, 1), what);
    if (access) qwake_first_cycle(1'b1, what);
    else begin
      release_reset();
      qwake_expect_stopped(40, what);
      qch.release_request(4000, ok);
      qwake_expect_run(what);
    end
    reg_expect(RegId, IdValue, '1, what);

    // Accepted before reset, qreq_n raised in reset
    what = $sformatf("%s: reset after an acceptance, qreq_n raised in it%s", build,
                     access ? ", access after it" : "");
    quiet_qactive(what);
    qch.request(4000, outcome);
    note(outcome == Q_ACCEPTED, $sformatf("%s: idle request was %s", what, outcome.name()));
    fork
      begin
        repeat (2) @(posedge clk);
        qch.drive(1'b1);
      end
    join_none
    qwake_reset(6, what);
    if (access) qwake_first_cycle(1'b0, what);
    else qwake_expect_exit(what);
    reg_expect(RegId, IdValue, '1, what);
  end
endtask

task automatic test_qwake();
  string build;
  build = $sformatf("L_MAX %0d", LMax);
  mem.set_profile(0, 4, 100, 0);
  apb.max_gap = 1;
  qwake_read_and_beat(build);
  qwake_held_start(build);
  qwake_running_requester(build);
  qwake_start_active({build, ": SLOT_START in run"});
  qwake_resets(build);
  qwake_read_and_beat({build, " after the resets"});
endtask
