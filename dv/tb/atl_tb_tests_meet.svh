// REQUESTS THAT MEET
localparam int MeetErrorEntries[3] = '{0, 6, 16};  // descriptor reads failed on purpose
localparam int MeetInflightEntry = 2;  // entry over the CCE of the racing packet
localparam int PopGaps[14] = '{0, 12, 16, 18, 19, 20, 21, 22, 23, 24, 25, 26, 28, 60};

longint meet_start_edge;  // last SLOT_START write that requested a start
longint meet_last_edge;  // last stream beat with tlast
longint meet_response_edge;  // last write response
longint meet_address_edge;  // last write address
longint meet_pop_edge;  // last STATUS_POP read
bit meet_q_watch;
bit meet_q_answered;  // qaccept_n or qdeny seen while watched

always @(posedge clk) begin
  if (rst_n) begin
    if (psel && penable && pready && pwrite && paddr == RegSlotStart && pstrb[0] && pwdata[0])
      meet_start_edge = cycle;
    if (s_axis_tvalid && s_axis_tready && s_axis_tlast) meet_last_edge = cycle;
    if (m_axi_bvalid && m_axi_bready) meet_response_edge = cycle;
    if (m_axi_awvalid && m_axi_awready) meet_address_edge = cycle;
    if (psel && penable && pready && !pwrite && paddr == RegStatusPop) meet_pop_edge = cycle;
    if (meet_q_watch && (!qaccept_n || qdeny)) meet_q_answered = 1'b1;
  end
end

function automatic slot_case meet_case(input string id);
  foreach (cases[i]) if (cases[i].id == id) return cases[i];
  note(0, $sformatf("meet: slot %s is not in the case file", id));
  return cases[0];
endfunction

// Every register write of a case slot but its SLOT_START
task automatic program_registers(slot_case slot);
  foreach (slot.regs[i])
    if (slot.regs[i].offset != RegSlotStart) reg_write(slot.regs[i].offset, slot.regs[i].value);
endtask

task automatic wait_read_request(input string what);
  int waited;
  waited = 0;
  while (!m_axi_arvalid && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  require(m_axi_arvalid, $sformatf("%s: no descriptor read request", what));
endtask

function automatic bit error_entry(int entry);
  foreach (MeetErrorEntries[i]) if (MeetErrorEntries[i] == entry) return 1;
  return 0;
endfunction

// Table, count, result and half of a self-made slot, without the start
task automatic program_table(input logic [39:0] table_addr, input logic [39:0] result_addr,
                             input int count, input bit half);
  reg_write(RegTableAddrLo, table_addr[31:0]);
  reg_write(RegTableAddrHi, {24'd0, table_addr[39:32]});
  reg_write(RegTableCount, 32'(count));
  reg_write(RegResultAddrLo, result_addr[31:0]);
  reg_write(RegResultAddrHi, {24'd0, result_addr[39:32]});
  reg_write(RegSlotCfg, {31'd0, half});
endtask

function automatic desc_fields_t plain_desc(int first_cce, int al, int a);
  return
  '{
      coreset: 0,
      first_cce: 7'(first_cce),
      al: 3'(al),
      a: 8'(a),
      c_init: 31'($urandom),
      rnti_mask: 8'h01,
      ss: 0
  }
  ;
endfunction

function automatic entry_plan_t missing_entry(int first_cce);
  entry_plan_t plan;
  plan.beat = pack_desc(plain_desc(first_cce, 0, 40));
  plan.status = StLlrMissing;
  plan.error_beat = 1'b0;
  return plan;
endfunction

task automatic check_both(input string id, input logic [39:0] first_result,
                          input case_expect_t first_expects[$], input logic [7:0] first_seq,
                          input logic [39:0] second_result, input case_expect_t second_expects[$]);
  word_expect_t words[$];
  slots_done += 2;
  wait_slots_done(slots_done, id);
  sb.check_slot({id, ", first slot"}, first_result, first_expects, first_seq);
  cover_outcomes();
  sb.check_slot({id, ", second slot"}, second_result, second_expects, seq);
  cover_outcomes();
  sb.check_leftover(id);
  expect_words(first_expects, first_seq, words);
  expect_words(second_expects, seq, words);
  check_status_words(id, words);
  reg_write(RegIrqStatus, IrqMask);
endtask

// TWO STARTS BACK TO BACK
task automatic meet_starts();
  entry_plan_t plan[$];
  case_expect_t first_expects[$];
  case_expect_t second_expects[$];
  int baseline[CounterNum];
  int changes[int];
  logic [31:0] status;
  logic [31:0] unused;
  logic [7:0] first_seq;
  logic error;
  apb.max_gap = 0;
  program_coresets();
  mem.clear();
  reg_write(RegIrqStatus, IrqMask);

  // A start request without byte 0 in pstrb starts nothing
  counters_read(baseline);
  apb.write(RegSlotStart, 32'h1, 4'b1110, error);
  reg_expect(RegStatus, {8'd0, seq, 16'd0}, '1, "SLOT_START written without pstrb[0]");
  counters_expect(baseline, changes, "SLOT_START written without pstrb[0]");

  // Two starts in consecutive transfers: the second names the half the first sealed
  plan.push_back(invalid_entry(0));
  plan.push_back(invalid_entry(5));
  foreach (plan[i]) begin
    mem.load(ScratchTable + 40'(16 * i), plan[i].beat);
    first_expects.push_back('{i, plain_record(StInvalid, i, unpack_desc(plan[i].beat).a, 8'd0), '1
                            });
  end
  mem.hold_reads = 1'b1;
  program_table(ScratchTable, ScratchResult, 2, 1'b0);
  counters_read(baseline);
  apb.write(RegSlotStart, 32'h1, 4'hF, error);
  apb.write(RegSlotStart, 32'h1, 4'hF, error);
  seq = seq + 8'd1;
  first_seq = seq;
  reg_read(RegStatus, status);
  note(status[23:16] == seq && status[3:2] == 2'b01 && ^status[1:0], $sformatf(
       "two starts back to back: STATUS %h, expected sequence %0d, one context and half 0 taken",
       status,
       seq
       ));
  changes[CNT_HALF_REFUSED] = 1;
  counters_expect(baseline, changes, "starts on a sealed half");
  reg_read(RegIrqStatus, status);
  note(status[IrqHalfRefused] && !status[IrqTableOverrun], $sformatf(
       "starts on a sealed half: IRQ_STATUS %h, expected HALF_REFUSED without TABLE_OVERRUN", status
       ));
  reg_write(RegIrqStatus, IrqMask);

  // A change of half and a start back to back, then a start on each half with both busy
  plan.delete();
  plan.push_back(invalid_entry(2));
  for (int i = 0; i < 2; i++) mem.load(ScratchTable + 40'h1000 + 40'(16 * i), plan[0].beat);
  second_expects.delete();
  second_expects.push_back('{0, plain_record(StInvalid, 0, unpack_desc(plan[0].beat).a, 8'd0), '1});
  program_table(ScratchTable + 40'h1000, ScratchResult + 40'h1000, 1, 1'b0);
  counters_read(baseline);
  reg_write(RegSlotCfg, 32'd1);
  reg_write(RegSlotStart, 32'd1);
  reg_write(RegSlotCfg, 32'd0);
  reg_write(RegSlotStart, 32'd1);
  reg_write(RegSlotCfg, 32'd1);
  reg_write(RegSlotStart, 32'd1);
  seq = seq + 8'd1;
  reg_read(RegStatus, status);
  note(status[23:16] == seq && status[3:0] == 4'hF, $sformatf(
       "start on half 1, then on each half with both busy: STATUS %h, expected sequence %0d and 0xF in [3:0]",
       status,
       seq
       ));
  changes.delete();
  changes[CNT_HALF_REFUSED] = 2;
  counters_expect(baseline, changes, "starts with both contexts busy");
  reg_read(RegIrqStatus, status);
  note(status[IrqHalfRefused] && !status[IrqTableOverrun], $sformatf(
       "starts with both contexts busy: IRQ_STATUS %h, expected HALF_REFUSED alone", status));
  mem.hold_reads = 1'b0;
  check_both("back-to-back starts", ScratchResult, first_expects, first_seq,
             ScratchResult + 40'h1000, second_expects);

  // A start that meets the end of an empty slot on its half is taken or refused, never both
  begin
    bit accepted_at [int];
    int first_taken;
    first_taken = -1;
    for (int gap = 0; gap <= 24; gap += (gap < 8 ? 1 : 4)) begin
      logic [7:0] before_seq;
      bit accepted;
      counters_read(baseline);
      reg_write(RegTableCount, 32'd0);
      reg_write(RegSlotCfg, 32'd0);
      reg_write(RegSlotStart, 32'd1);
      apb.transfer(1'b1, RegSlotStart, 32'd1, 4'hF, gap, unused, error);
      before_seq = seq + 8'd1;
      reg_read(RegStatus, status);
      accepted = status[23:16] == before_seq + 8'd1;
      note(status[23:16] == before_seq || accepted, $sformatf(
           "start %0d cycles after an empty slot's start: sequence %0d, expected %0d or %0d",
           gap,
           status[23:16],
           before_seq,
           before_seq + 8'd1
           ));
      seq = status[23:16];
      slots_done += accepted ? 2 : 1;
      wait_slots_done(slots_done, "empty slots");
      changes.delete();
      changes[CNT_SLOTS_DONE] = accepted ? 2 : 1;
      if (!accepted) changes[CNT_HALF_REFUSED] = 1;
      counters_expect(baseline, changes, $sformatf("start %0d cycles after an empty slot", gap));
      accepted_at[gap] = accepted;
      if (accepted && first_taken < 0) first_taken = gap;
      if (first_taken >= 0)
        note(accepted, $sformatf(
             "start %0d cycles after an empty slot refused, one %0d cycles after was accepted",
             gap,
             first_taken
             ));
    end
    note(accepted_at[24], "start 24 cycles after an empty slot's start was refused");
    $display("meet: a second start on the half of an empty slot is first taken %0d cycles after",
             first_taken);
  end
  reg_write(RegIrqStatus, IrqMask);
endtask

// NEXT-SLOT WRITES WHILE A SLOT DECODES
// The second slot's registers are written while the first decodes, its RNTIs last and its
// SLOT_START right behind them, and junk follows in the next transfers. Neither slot may see
// a value that was not in force at its own start.
task automatic meet_rnti_update();
  slot_case first;
  slot_case second;
  logic [31:0] status;
  logic [7:0] first_seq;
  first = meet_case("meet_rnti_first");
  second = meet_case("meet_rnti_second");
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.clear();
  load_tables(first);
  load_tables(second);
  send_packets(first);
  send_packets(second);
  arm_timing();
  program_slot(first);
  first_seq = seq;
  while (desc_done_cycle < 0) @(posedge clk);
  timing_armed = 1'b0;
  for (int polls = 0; polls < 200; polls++) begin
    reg_read(RegStatus, status);
    if (status[4]) break;
  end
  require(status[4], $sformatf("RNTI update: decoder idle (STATUS %h) before the update", status));

  foreach (second.regs[i])
    if (second.regs[i].offset != RegSlotStart &&
      !(second.regs[i].offset inside {[RegRnti : RegRnti + 12'h01C]}))
      reg_write(second.regs[i].offset, second.regs[i].value);
  foreach (second.regs[i])
    if (second.regs[i].offset inside {[RegRnti : RegRnti + 12'h01C]})
      reg_write(second.regs[i].offset, second.regs[i].value);
  reg_write(RegSlotStart, 32'd1);
  seq = seq + 8'd1;
  for (int k = 0; k < 8; k++) reg_write(RegRnti + 12'(4 * k), $urandom);
  reg_write(RegSsLsize, $urandom);
  reg_write(RegSlotCfg, 32'h6 | 32'(second.half()));
  reg_write(RegTableCount, 32'd64);
  reg_write(RegTableAddrLo, $urandom);
  reg_write(RegResultAddrLo, $urandom);
  reg_write(RegCoresetGeom, 32'd0);
  reg_read(RegStatus, status);
  require(status[1:0] == 2'b11 && status[23:16] == seq, $sformatf(
          "RNTI update: STATUS %h after the second start, expected both contexts busy", status));
  check_both("RNTI update during a decode", first.result_addr(), first.expects, first_seq,
             second.result_addr(), second.expects);
endtask

// STREAM BEATS FOR A SEALED HALF
// The first slot holds half 0 while its descriptor read waits. The next slot's packets for
// half 0 stop after two beats, land after the release and find a cleared written map.
task automatic meet_sealed_half();
  slot_case first;
  slot_case second;
  logic [7:0] first_seq;
  int base;
  bit sender_done;
  first = meet_case("meet_sealed_first");
  second = meet_case("meet_sealed_second");
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.clear();
  load_tables(first);
  load_tables(second);
  send_packets(first);
  mem.hold_reads = 1'b1;
  program_slot(first);
  first_seq = seq;
  base = axis.beats_sent;
  sender_done = 1'b0;
  fork
    begin
      send_packets(second);
      sender_done = 1'b1;
    end
  join_none
  repeat (300) @(posedge clk);
  note(axis.beats_sent - base == 2 && !s_axis_tready && s_axis_tvalid && qactive, $sformatf(
       "stream to a sealed half: %0d beats taken, tready %b, qactive %b, expected 2 beats, tready low and qactive high",
       axis.beats_sent - base,
       s_axis_tready,
       qactive
       ));
  mem.hold_reads = 1'b0;
  wait (sender_done);
  program_slot(second);
  check_both("stream beats for a sealed half", first.result_addr(), first.expects, first_seq,
             second.result_addr(), second.expects);
endtask

// A PACKET THAT MEETS THE START SEALING ITS HALF
// The packet for CCE 12 and SLOT_START race with the start moved a cycle at a time. A packet
// whose last beat is taken at or before the start's edge belongs to the slot, one taken two
// or more cycles later to the next fill of the half. One cycle later it may go to either,
// whole, so the record of the entry over CCE 12 tells which and the next slot must agree.
function automatic bit record_as_expected(input slot_case slot, input case_expect_t expected);
  record_t mask;
  mask = expected.mask & ~(RecCyclesMask | RecSeqMask);
  foreach (sb.writes[w])
  if (sb.writes[w].addr == {slot.result_addr() [39:5], 5'd0} + 40'(32 * expected.entry))
    return (sb.writes[w].record & mask) === (expected.record & mask);
  return 0;
endfunction

task automatic meet_inflight();
  slot_case first;
  slot_case first_with;
  slot_case later;
  slot_case later_empty;
  case_pkt_t packet;
  int inside_slot;
  int after_slot;
  first = meet_case("meet_sealed_first");
  first_with = meet_case("meet_inflight_first");
  later = meet_case("meet_inflight_later");
  later_empty = meet_case("meet_inflight_later_empty");
  packet = later.pkts[0];
  inside_slot = 0;
  after_slot = 0;
  apb.max_gap = 0;
  axis.gap_percent = 0;
  for (int gap = 0; gap <= 9; gap++) begin
    logic [31:0] unused;
    logic error;
    bit in_first;
    logic [7:0] first_seq;
    word_expect_t words[$];
    mem.clear();
    load_tables(first);
    load_tables(later);
    send_packets(first);
    program_registers(first);
    @(negedge clk);
    meet_last_edge  = -1;
    meet_start_edge = -1;
    fork
      axis.send(packet.half, packet.cce, packet.llrs, PKT_GOOD, 1'b1);
      apb.transfer(1'b1, RegSlotStart, 32'd1, 4'hF, gap, unused, error);
    join
    seq = seq + 8'd1;
    first_seq = seq;
    require(meet_last_edge >= 0 && meet_start_edge >= 0, "packet and start: an edge was missed");
    slots_done++;
    wait_slots_done(slots_done, "slot meeting a packet");
    if (meet_last_edge == meet_start_edge + 1)
      in_first = record_as_expected(first, first_with.expects[MeetInflightEntry]);
    else in_first = meet_last_edge <= meet_start_edge;
    inside_slot += int'(in_first);
    after_slot += int'(!in_first);
    $display("meet: packet end at cycle %0d, start at %0d, packet %s the slot", meet_last_edge,
             meet_start_edge, in_first ? "in" : "after");
    sb.check_slot(
        $sformatf(
        "%s, packet end %0d cycles from the start", first.id, meet_last_edge - meet_start_edge),
        first.result_addr(), in_first ? first_with.expects : first.expects, first_seq);
    cover_outcomes();
    sb.check_leftover("slot meeting a packet");
    expect_words(first.expects, first_seq, words);
    check_status_words("slot meeting a packet", words);
    program_slot(later);
    finish_slot(in_first ? later_empty : later, seq);
  end
  note(inside_slot > 0 && after_slot > 0, $sformatf(
       "packet and start: %0d runs with the packet in the slot, %0d after, expected both",
       inside_slot,
       after_slot
       ));
endtask

// A DESCRIPTOR ERROR INSIDE A JOB OF COPIES
// Every response carries resp[0] set, so the errors are DECERR and the good beats EXOKAY.
// One record write fails as well.
task automatic meet_merge_error();
  slot_case slot;
  case_expect_t expects[$];
  int baseline[CounterNum];
  int changes[int];
  logic [39:0] base;
  slot = meet_case("meet_merge_error");
  base = {slot.table_addr() [39:4], 4'd0};
  mem.set_profile(0, 20, 70, 20);
  mem.clear();
  load_tables(slot);
  foreach (MeetErrorEntries[i]) mem.set_read_error(base + 40'(16 * MeetErrorEntries[i]));
  foreach (slot.expects[e]) begin
    case_expect_t expected;
    expected = slot.expects[e];
    if (error_entry(expected.entry)) begin
      expected.record = plain_record(StDescError, expected.entry, 8'd0, 8'd0);
      expected.mask   = '1;
    end
    expects.push_back(expected);
  end
  slot.expects = expects;
  mem.set_write_error({slot.result_addr() [39:5], 5'd0} + 40'(32 * 3));
  counters_read(baseline);
  send_packets(slot);
  resp_low_set = 1'b1;
  program_slot(slot);
  finish_slot(slot, seq, 1'b1, 1'b0);
  resp_low_set = 1'b0;
  changes[CNT_DESC_ERR] = 3;
  changes[CNT_RESULT_ERR] = 1;
  counters_expect(baseline, changes, "descriptor errors inside jobs");
  irq_expect(IrqDescErr, "descriptor errors inside jobs");
  irq_expect(IrqResultErr, "descriptor errors inside jobs");
  reg_write(RegIrqStatus, IrqMask);
  mem.set_profile(0, 0, 100, 0);
endtask

// Q-CHANNEL REQUESTS AND SLOT STARTS
task automatic meet_qchannel();
  q_outcome_e outcome;
  bit ok;
  slot_case slot;
  slot_case budgeted;
  entry_plan_t plan[$];
  case_expect_t expects[$];
  case_expect_t budget_expects[$];
  int baseline[CounterNum];
  int changes[int];
  int bursts;
  logic [7:0] first_seq;
  apb.max_gap = 0;
  program_coresets();
  plan.push_back(invalid_entry(3));
  plan.push_back(invalid_entry(8));

  // An idle request is accepted under either policy. Register writes that meet Q_STOPPED wait,
  // and their psel wakes the block through the controller.
  for (int policy = 0; policy < 2; policy++) begin
    int wakes;
    reg_write(RegCtrl, 32'(policy));
    quiet_qactive("idle before a request");
    qch.request(4000, outcome);
    note(outcome == Q_ACCEPTED, $sformatf(
         "idle request with CTRL[0] = %0d was %s", policy, outcome.name()));
    mem.clear();
    bursts = mem.read_bursts;
    wakes = qch.wakes;
    repeat (20) @(posedge clk);
    qch.wake_on_active = 1'b1;
    program_plan(plan, ScratchTable, ScratchResult, 2, 1'(policy), 1'b1, expects);
    qch.wake_on_active = 1'b0;
    note(qch.wakes == wakes + 1 && qaccept_n && !qdeny, $sformatf(
         "writes while stopped, CTRL[0] = %0d: %0d wakes, expected 1, qaccept_n %b, qdeny %b",
         policy,
         qch.wakes - wakes,
         qaccept_n,
         qdeny
         ));
    qch.release_request(4000, ok);
    note(ok, "no return to run after writes while stopped");
    finish_plan("writes while stopped", ScratchResult, expects, seq);
    reg_write(RegIrqStatus, IrqMask);
  end

  // A start whose descriptor read waits. CTRL[0] = 1 denies the request.
  reg_write(RegCtrl, 32'd1);
  mem.clear();
  mem.hold_reads = 1'b1;
  program_plan(plan, ScratchTable, ScratchResult, 2, 1'b0, 1'b1, expects);
  wait_read_request("start pending");
  qch.request(4000, outcome);
  note(outcome == Q_DENIED, $sformatf(
       "request with CTRL[0] = 1 and a start pending was %s, expected Q_DENIED", outcome.name()));
  repeat (20) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, "no return to run after a denied request");
  mem.hold_reads = 1'b0;
  finish_plan("start pending with CTRL[0] = 1", ScratchResult, expects, seq);

  // With CTRL[0] = 0 the drain waits for the read, a start in the drain is accepted and the
  // budget runs on while stopped
  reg_write(RegCtrl, 32'd0);
  slot = meet_case("meet_sealed_first");
  budgeted = new;
  budgeted.id = "meet_sealed_first with a budget that ends while stopped";
  budgeted.pkts = slot.pkts;
  budgeted.mems = slot.mems;
  budgeted.regs = slot.regs;
  budgeted.regs.insert(budgeted.regs.size() - 1, '{RegBudget, 32'd2500});
  foreach (slot.expects[e]) begin
    case_expect_t expected;
    expected.entry = slot.expects[e].entry;
    expected.record =
        plain_record(StBudget, expected.entry, slot.expects[e].record[RecALsb+:8], 8'd0);
    expected.mask = ~(RecLsizeMask | RecEscalatedMask);
    budget_expects.push_back(expected);
  end
  counters_read(baseline);
  mem.clear();
  load_tables(budgeted);
  send_packets(budgeted);
  mem.hold_reads = 1'b1;
  program_slot(budgeted);
  first_seq = seq;
  wait_read_request("start pending");
  // The second slot starts in the drain, so that two slots are pending while stopped
  fork
    qch.request(20_000, outcome);
    begin
      repeat (400) @(posedge clk);
      note(qaccept_n && !qdeny, $sformatf(
           "request with a descriptor read waiting: qaccept_n %b, qdeny %b before the read ends",
           qaccept_n,
           qdeny
           ));
      reg_write(RegBudget, 32'd0);
      program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 2, 1'b1, 1'b1,
                   expects);
      note(qaccept_n && !qdeny, $sformatf(
           "request with a descriptor read waiting: qaccept_n %b, qdeny %b after the second start",
           qaccept_n,
           qdeny
           ));
      mem.hold_reads = 1'b0;
    end
  join
  note(outcome == Q_ACCEPTED, $sformatf(
       "request with CTRL[0] = 0 and a start pending was %s, expected Q_ACCEPTED", outcome.name()));
  repeat (3000) @(posedge clk);
  note(qactive && !qaccept_n, $sformatf(
       "two slots pending while stopped: qactive %b, qaccept_n %b", qactive, qaccept_n));
  qch.release_request(4000, ok);
  note(ok, "no return to run after a drain with a start pending");
  check_both("budget while stopped", budgeted.result_addr(), budget_expects, first_seq,
             ScratchResult + 40'h1000, expects);
  changes[CNT_BUDGET]  = 1;
  changes[CNT_INVALID] = 2;
  counters_expect(baseline, changes, "budget while stopped");

  // A start during a drain is accepted, and its slot reads nothing until the return to run.
  // The first slot's descriptor read is held, which keeps the drain open for the start.
  slot = meet_case("meet_sealed_first");
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  mem.hold_reads = 1'b1;
  program_slot(slot);
  first_seq = seq;
  wait_read_request("start during a drain");
  fork
    qch.request(100_000, outcome);
    begin
      repeat (20) @(posedge clk);
      program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 2, 1'b1, 1'b1, expects);
      note(qaccept_n && !qdeny, $sformatf(
           "start during a drain: qaccept_n %b, qdeny %b after the start", qaccept_n, qdeny));
      mem.hold_reads = 1'b0;
    end
  join
  note(outcome == Q_ACCEPTED, $sformatf(
       "request with a descriptor read waiting and CTRL[0] = 0 was %s", outcome.name()));
  bursts = mem.read_bursts;
  repeat (100) @(posedge clk);
  note(mem.read_bursts == bursts, $sformatf(
       "start during a drain: %0d descriptor bursts read before the return to run",
       mem.read_bursts - bursts
       ));
  qch.release_request(4000, ok);
  note(ok, "no return to run after a drain with a start in it");
  check_both("start during a drain", slot.result_addr(), slot.expects, first_seq,
             ScratchResult + 40'h1000, expects);

  // A request withdrawn during a drain, held open by a descriptor read, ends it unanswered
  slot = meet_case("meet_sealed_first");
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  mem.hold_reads = 1'b1;
  program_slot(slot);
  first_seq = seq;
  wait_read_request("withdrawn request");
  meet_q_answered = 1'b0;
  meet_q_watch = 1'b1;
  qch.drive(1'b0);
  repeat (20) @(posedge clk);
  program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 2, 1'b1, 1'b1, expects);
  repeat (100) @(posedge clk);
  qch.drive(1'b1);
  repeat (100) @(posedge clk);
  mem.hold_reads = 1'b0;
  check_both("slots after a withdrawn request", slot.result_addr(), slot.expects, first_seq,
             ScratchResult + 40'h1000, expects);
  meet_q_watch = 1'b0;
  note(!meet_q_answered, "request withdrawn in a drain was answered");

  // Request and start close together under CTRL[0] = 1: denied, or accepted with the slot
  // pending or the write waiting, each woken by the controller on qactive
  reg_write(RegCtrl, 32'd1);
  qch.wake_on_active = 1'b1;
  for (int gap = 0; gap < 6; gap++) begin
    logic [31:0] unused;
    logic error;
    mem.clear();
    foreach (plan[i]) mem.load(ScratchTable + 40'(16 * i), plan[i].beat);
    program_table(ScratchTable, ScratchResult, 2, 1'(gap % 2));
    expects.delete();
    foreach (plan[i])
    expects.push_back('{i, plain_record(StInvalid, i, unpack_desc(plan[i].beat).a, 8'd0), '1});
    fork
      qch.request(4000, outcome);
      begin
        repeat (gap) @(posedge clk);
        apb.transfer(1'b1, RegSlotStart, 32'd1, 4'hF, 0, unused, error);
      end
    join
    seq = seq + 8'd1;
    note(outcome != Q_NONE, "request meeting a start: no response");
    $display("meet: request %0d cycles before a start with CTRL[0] = 1 was %s", gap,
             outcome.name());
    repeat (50) @(posedge clk);
    qch.release_request(4000, ok);
    note(ok, "no return to run after a request meeting a start");
    finish_plan("request meeting a start", ScratchResult, expects, seq);
  end
  qch.wake_on_active = 1'b0;
  reg_write(RegCtrl, 32'd0);
  reg_write(RegIrqStatus, IrqMask);
endtask

// CAUSE EVENTS AND COUNTER INCREMENTS AGAINST CLEARING WRITES
// A packet without tlast raises STREAM_ERR and counts once. A W1C of the cause, or a clear of
// the counter, moves a cycle at a time across that event. Before the event the cause stays set
// and the counter reads 1. After it both read 0. There is one crossing point.
task automatic meet_clear_races();
  bit cause_set[$];
  bit counted[$];
  int crossings;
  apb.max_gap = 0;
  axis.gap_percent = 0;
  reg_write(RegIrqEnable, 32'd0);
  for (int target = 0; target < 2; target++) begin
    for (int gap = 0; gap <= 20; gap++) begin
      logic [31:0] unused;
      logic [31:0] value;
      logic error;
      reg_write(RegIrqStatus, IrqMask);
      reg_write(counter_addr(CNT_STREAM_ERR), 32'd0);
      @(negedge clk);
      fork
        axis.send(1'b0, 100, random_llrs(), PKT_NO_LAST, 1'b1);
        if (target == 0)
          apb.transfer(1'b1, RegIrqStatus, 32'(1 << IrqStreamErr), 4'hF, gap, unused, error);
        else apb.transfer(1'b1, counter_addr(CNT_STREAM_ERR), 32'd0, 4'h0, gap, unused, error);
      join
      // The packet without tlast ends with beat 6, and a good packet follows so nothing hangs
      axis.send(1'b0, 100, random_llrs(), PKT_GOOD, 1'b1);
      repeat (8) @(posedge clk);
      if (target == 0) begin
        reg_read(RegIrqStatus, value);
        cause_set.push_back(value[IrqStreamErr]);
        note((value & ~(32'(1) << IrqStreamErr)) == 0, $sformatf(
             "W1C race: IRQ_STATUS %h has causes other than STREAM_ERR", value));
      end else begin
        reg_read(counter_addr(CNT_STREAM_ERR), value);
        counted.push_back(value == 1);
        note(value <= 1, $sformatf("counter race: CNT_STREAM_ERR %0d after one packet", value));
      end
    end
  end
  $display("meet: STREAM_ERR after a W1C at 0 to 20 cycles %p, CNT_STREAM_ERR counted %p",
           cause_set, counted);
  crossings = 0;
  for (int i = 1; i < cause_set.size(); i++) crossings += int'(cause_set[i] != cause_set[i-1]);
  note(
      cause_set[0] && !cause_set[cause_set.size()-1] && crossings == 1, $sformatf(
      "W1C moved across a cause event: bit %p, expected set then clear with one crossing", cause_set
      ));
  crossings = 0;
  for (int i = 1; i < counted.size(); i++) crossings += int'(counted[i] != counted[i-1]);
  note(counted[0] && !counted[counted.size()-1] && crossings == 1, $sformatf(
       "counter clear moved across an increment: counted %p, expected 1 then 0 with one crossing",
       counted
       ));
  reg_write(RegIrqStatus, IrqMask);
endtask

// A POP OF A FULL STATUS FIFO AGAINST A PUSH
// The FIFO is full and one more record is written, answered 20 cycles after its data.
// A pop moves a cycle at a time from the record's write address across the push that follows
// the write response. Every word is either read once or dropped and counted, never both, and
// a pop at or before the response edge leaves room for the push.
task automatic meet_full_fifo();
  entry_plan_t plan[$];
  entry_plan_t single[$];
  case_expect_t expects[$];
  case_expect_t single_expects[$];
  int overflow_at[$];
  int crossings;
  logic [31:0] value;
  logic [31:0] status;
  apb.max_gap = 0;
  program_coresets();
  single.push_back(invalid_entry(4));
  foreach (PopGaps[g]) begin
    int gap;
    longint pop_edge;
    longint response_edge;
    logic [7:0] full_seqs[$];
    word_expect_t fill_words[$];
    int overflow;
    int valid_words;
    bit seen[int];
    logic error;
    gap = PopGaps[g];
    mem.clear();
    reg_write(counter_addr(CNT_FIFO_OVERFLOW), 32'd0);
    fill_status_fifo(fill_words);
    foreach (fill_words[w]) full_seqs.push_back(fill_words[w].seq);
    apb.write(RegStatusPop, 32'hFFFF_FFFF, 4'hF, error);
    reg_expect(RegStatus, 32'(StatusFifoDepth) << 8, 32'h0000_FF00,
               "status FIFO after a write to STATUS_POP");

    meet_address_edge  = -1;
    meet_response_edge = -1;
    mem.set_profile(20, 20, 100, 0);
    program_plan(single, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 1, 1'b1, 1'b1,
                 single_expects);
    while (meet_address_edge < 0) @(posedge clk);
    apb.transfer(1'b0, RegStatusPop, '0, '0, gap, value, error);
    pop_edge = meet_pop_edge;
    while (meet_response_edge < 0) @(posedge clk);
    response_edge = meet_response_edge;
    mem.set_profile(0, 0, 100, 0);
    valid_words = 0;
    if (value[31]) begin
      valid_words++;
      seen[int'({value[23:16], value[5:0]})] = 1'b1;
    end
    finish_plan("record meeting a pop", ScratchResult + 40'h1000, single_expects, seq, 1'b0);
    for (int pops = 0; pops < StatusFifoDepth + 6; pops++) begin
      reg_read(RegStatusPop, value);
      if (!value[31]) break;
      note(!seen.exists(int'({value[23:16], value[5:0]})), $sformatf(
           "pop meeting a push: status word %h read twice", value));
      note(
          value[23:16] inside {full_seqs} && value[9:6] == StInvalid ||
           value[23:16] == seq && value[5:0] == 6'd0,
          $sformatf("pop meeting a push: status word %h belongs to no slot", value));
      seen[int'({value[23:16], value[5:0]})] = 1'b1;
      valid_words++;
    end
    counter_read(CNT_FIFO_OVERFLOW, overflow);
    $display("meet: pop %0d cycles after the write response, %0d words dropped",
             pop_edge - response_edge, overflow);
    note(pop_edge > response_edge || overflow == 0, $sformatf(
         "pop %0d cycles before the write response of a record, its status word was dropped",
         response_edge - pop_edge
         ));
    note(valid_words + overflow == StatusFifoDepth + 1 && overflow <= 1, $sformatf(
         "pop %0d cycles after a push to a full FIFO: %0d words read, %0d dropped, expected %0d in all",
         gap,
         valid_words,
         overflow,
         StatusFifoDepth + 1
         ));
    overflow_at.push_back(overflow);
    reg_write(RegIrqStatus, IrqMask);
  end
  crossings = 0;
  for (int i = 1; i < overflow_at.size(); i++)
    crossings += int'(overflow_at[i] != overflow_at[i-1]);
  note(crossings == 1 && overflow_at[overflow_at.size()-1] == 1, $sformatf(
       "pop moved across a push to a full FIFO: overflow %p, expected 0 then 1 with one crossing",
       overflow_at
       ));
endtask

// RESET WITH BOTH CONTEXTS BUSY AND BEATS HELD
task automatic meet_reset();
  rw_reg_t list[$];
  entry_plan_t plan[$];
  case_expect_t expects[$];
  case_pkt_t packet;
  bit sender_done;
  apb.max_gap = 0;
  axis.gap_percent = 0;
  rw_registers(list);
  program_coresets();
  mem.clear();
  axis.send(1'b0, 4, random_llrs());
  plan.push_back(invalid_entry(0));
  mem.hold_reads = 1'b1;
  program_plan(plan, ScratchTable, ScratchResult, 1, 1'b0, 1'b1, expects);
  program_plan(plan, ScratchTable, ScratchResult + 40'h1000, 1, 1'b1, 1'b1, expects);
  sender_done = 1'b0;
  fork
    begin
      axis.send(1'b0, 3, random_llrs());
      sender_done = 1'b1;
    end
  join_none
  foreach (list[i]) reg_write(list[i].offset, $urandom | 32'h0000_0001);
  reg_write(RegPbchFloor, 32'h0000_1234);
  reg_write(RegIrqEnable, IrqMask);
  repeat (20) @(posedge clk);
  require(!sender_done, "reset with beats held: the packet for the sealed half went through");
  apply_reset($urandom_range(6, 1));
  mem.hold_reads = 1'b0;
  wait (sender_done);
  packet.half = 1'b1;
  packet.cce  = 9;
  packet.llrs = random_llrs();
  first_cycle_access(packet, "reset with both contexts busy");
  expect_reset_state("after reset with both contexts busy");
  reg_expect(RegCtrl, 32'd0, '1, "after reset with both contexts busy");
  reg_expect(RegIrqEnable, 32'd0, '1, "after reset with both contexts busy");
  foreach (list[i]) reg_expect(list[i].offset, 32'd0, '1, "after reset with both contexts busy");
  reg_expect(RegPbchFloor, PbchFloorReset, '1, "after reset with both contexts busy");
  note(!irq, "irq high after reset");

  // Both halves are free, and neither the held beats nor the earlier packet count as written
  program_coresets();
  mem.clear();
  plan.delete();
  plan.push_back(missing_entry(3));
  plan.push_back(missing_entry(4));
  program_plan(plan, ScratchTable, ScratchResult, 2, 1'b0, 1'b1, expects);
  finish_plan("half 0 after reset", ScratchResult, expects, seq);
  plan.delete();
  plan.push_back(missing_entry(3));
  program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 1, 1'b1, 1'b1, expects);
  finish_plan("half 1 after reset", ScratchResult + 40'h1000, expects, seq);
  reg_write(RegIrqStatus, IrqMask);
endtask

// THE BUDGET AGAINST THE END OF THE SLOT
// The budget moves in steps of 20 cycles, then of one over the last 60, across the end of a
// three-job slot. The jobs decode in entry order, so the BUDGET records must form a tail of
// that order. The counter and the cause move together, with every cut and with every budget
// that runs out before the release decision, two cycles after the edge of the last write
// response, and with no later one.
task automatic meet_budget_end();
  localparam record_t KeptFields = (record_t'(4'hF) << RecStatusLsb) | (record_t'(6'h3F) <<
      RecEntryLsb) | RecAMask;
  slot_case slot;
  longint length;
  int cut_runs;
  int whole_runs;
  longint last_counted;
  slot = meet_case("meet_sealed_first");
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 0, 100, 0);
  reg_write(RegIrqStatus, IrqMask);
  meet_response_edge = -1;
  start_timed(slot);
  finish_slot(slot, seq);
  timing_armed = 1'b0;
  length = meet_response_edge - start_cycle;
  $display("meet: slot %s takes %0d cycles from its start to the last write response", slot.id,
           length);
  cut_runs = 0;
  whole_runs = 0;
  last_counted = -1;
  for (
      longint budget = length - 400; budget <= length + 5; budget += budget < length - 60 ? 20 : 1
  ) begin
    slot_case budgeted;
    case_expect_t expects[$];
    int baseline[CounterNum];
    int changes[int];
    logic [31:0] causes;
    bit cut;
    bit tail;
    budgeted = new;
    budgeted.id = $sformatf("%s with a budget of %0d cycles", slot.id, budget);
    budgeted.pkts = slot.pkts;
    budgeted.mems = slot.mems;
    budgeted.regs = slot.regs;
    budgeted.regs.insert(budgeted.regs.size() - 1, '{RegBudget, 32'(budget)});
    counters_read(baseline);
    mem.clear();
    load_tables(budgeted);
    send_packets(budgeted);
    program_slot(budgeted);
    slots_done++;
    wait_slots_done(slots_done, budgeted.id);
    cut  = 1'b0;
    tail = 1'b1;
    foreach (slot.expects[e]) begin
      case_expect_t expected;
      bit budget_record;
      expected = slot.expects[e];
      budget_record = 1'b0;
      foreach (sb.writes[w])
      if (sb.writes[w].addr == {slot.result_addr() [39:5], 5'd0} + 40'(32 * expected.entry))
        budget_record = rec_status(sb.writes[w].record) == StBudget;
      if (budget_record) begin
        expected.record = plain_record(StBudget, expected.entry, expected.record[RecALsb+:8], 8'd0);
        expected.mask = KeptFields;
      end
      tail &= budget_record || !cut;
      cut |= budget_record;
      expects.push_back(expected);
    end
    note(tail, $sformatf("%s: BUDGET records are not a tail of the decode order", budgeted.id));
    sb.check_slot(budgeted.id, budgeted.result_addr(), expects, seq);
    cover_outcomes();
    sb.check_leftover(budgeted.id);
    begin
      word_expect_t words[$];
      expect_words(expects, seq, words);
      check_status_words(budgeted.id, words);
    end
    begin
      int counted;
      counter_read(CNT_BUDGET, counted);
      counted -= baseline[CNT_BUDGET];
      reg_read(RegIrqStatus, causes);
      note(
          counted == int'(causes[IrqBudget]) && counted <= 1 && (counted == 1 || !cut) &&
           counted == int'(budget <= length + 1),
          $sformatf(
          "%s: CNT_BUDGET moved by %0d, BUDGET cause %b, a record reports BUDGET %b, the last write response %0d cycles after the start",
          budgeted.id,
          counted,
          causes[IrqBudget],
          cut,
          length
          ));
      if (counted == 1) begin
        note(last_counted == budget - (budget <= length - 60 ? 20 : 1) || budget == length - 400,
             $sformatf("%s: the slot is counted again after a budget that was not", budgeted.id));
        last_counted = budget;
      end
      changes[CNT_BUDGET] = counted;
      $display("meet: budget %0d cycles, BUDGET records %s, slot %s", budget,
               cut ? "seen" : "none", counted == 1 ? "counted" : "not counted");
    end
    counters_expect(baseline, changes, budgeted.id);
    reg_write(RegIrqStatus, IrqMask);
    cut_runs += int'(cut);
    whole_runs += int'(!cut);
  end
  note(cut_runs > 0 && whole_runs > 0, $sformatf(
       "budget against the slot end: %0d runs cut, %0d whole, expected both", cut_runs, whole_runs
       ));
endtask

task automatic test_meet();
  read_cases(8);
  mem.set_profile(0, 0, 100, 0);
  apb.max_gap = 0;
  axis.gap_percent = 0;
  $display("cycle %0d: back-to-back starts", cycle);
  meet_starts();
  $display("cycle %0d: RNTI update during a decode", cycle);
  meet_rnti_update();
  $display("cycle %0d: stream beats for a sealed half", cycle);
  meet_sealed_half();
  $display("cycle %0d: packet meeting a start", cycle);
  meet_inflight();
  $display("cycle %0d: descriptor errors inside jobs", cycle);
  meet_merge_error();
  $display("cycle %0d: Q-channel requests and starts", cycle);
  meet_qchannel();
  $display("cycle %0d: clearing writes against events", cycle);
  meet_clear_races();
  $display("cycle %0d: pop of a full status FIFO", cycle);
  meet_full_fifo();
  $display("cycle %0d: budget against the end of the slot", cycle);
  meet_budget_end();
  $display("cycle %0d: reset with both contexts busy", cycle);
  meet_reset();
endtask
