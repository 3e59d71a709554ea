// PBCH JOBS
// Case slots with PBCH jobs, each run alone on an idle block and compared with the model in
// every record, status word, counter and in the DCI_FOUND and PBCH_FOUND causes.
localparam int PbchLatencyTarget = 1400;

function automatic slot_case named_case(input string id);
  foreach (cases[i]) if (cases[i].id == id) return cases[i];
  note(0, $sformatf("no slot %s in the case file", id));
  return null;
endfunction

function automatic bit found_row(input slot_case slot, input bit pbch);
  foreach (slot.expects[e])
  if (pbch_row(slot.expects[e].entry) == pbch && rec_status(slot.expects[e].record) == StFound)
    return 1;
  return 0;
endfunction

// Every counter against the model's counts for the slot
task automatic counts_expect_slot(input slot_case slot, input int baseline[CounterNum]);
  int after[CounterNum];
  note(slot.has_counts, $sformatf("slot %s: the case file gives no counter values", slot.id));
  if (!slot.has_counts) return;
  counters_read(after);
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    counter = counter_e'(i);
    note(after[i] == baseline[i] + slot.counts[i], $sformatf(
         "slot %s: %s moved by %0d, the model expects %0d", slot.id, counter.name(),
         after[i] - baseline[i], slot.counts[i]));
  end
endtask

// The found causes follow the FOUND records of each kind, and neither stands in for the other
task automatic found_causes_expect(input slot_case slot);
  logic [31:0] causes;
  reg_read(RegIrqStatus, causes);
  note(causes[IrqDciFound] == found_row(slot, 1'b0) &&
       causes[IrqPbchFound] == found_row(slot, 1'b1), $sformatf(
       "slot %s: IRQ_STATUS %h, expected DCI_FOUND %0d and PBCH_FOUND %0d", slot.id, causes,
       found_row(slot, 1'b0), found_row(slot, 1'b1)));
endtask

task automatic run_counted(input slot_case slot);
  int baseline[CounterNum];
  reg_write(RegIrqStatus, IrqMask);
  counters_read(baseline);
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  finish_slot(slot, seq, 1'b0, 1'b0);
  found_causes_expect(slot);
  counts_expect_slot(slot, baseline);
endtask

// BIT-EXACT PBCH SLOTS
task automatic test_pbch();
  int limit;
  int jobs;
  read_cases(1);
  if (!$value$plusargs("slots=%d", limit) || limit > cases.size()) limit = cases.size();
  axis.gap_percent = 30;
  apb.max_gap = 2;
  jobs = 0;
  for (int i = 0; i < limit; i++) begin
    case ($urandom_range(2, 0))
      0: mem.set_profile(0, 2, 100, 0);
      1: mem.set_profile(0, 40, 60, 30);
      default: mem.set_profile(5, 80, 30, 50);
    endcase
    foreach (cases[i].expects[e]) jobs += int'(pbch_row(cases[i].expects[e].entry));
    $display("cycle %0d: slot %s", cycle, cases[i].id);
    run_counted(cases[i]);
  end
  note(jobs > 0, "pbch: no PBCH record in the case file");
  $display("pbch: %0d slots, %0d PBCH jobs", limit, jobs);
endtask

// DECODE WINDOW OF THE FIRST PBCH JOB
// From the accepted SLOT_START to the decode start, from the record's cycles field and the
// first record address, which is that of the first PBCH job in a slot without table entries.
task automatic pbch_window(input slot_case slot, output window_t window);
  record_t record;
  int row;
  row = RecordRows;
  foreach (slot.expects[e]) if (slot.expects[e].entry < row) row = slot.expects[e].entry;
  note(pbch_row(row), $sformatf("slot %s: the first record is not a PBCH job's", slot.id));
  start_timed(slot);
  finish_slot(slot, seq);
  timing_armed = 1'b0;
  record = checked_record(row);
  window.cycles = int'(record[RecCyclesLsb+:16]);
  window.from_start = record_cycle - longint'(window.cycles) - start_cycle;
  window.lead = 0;
  note(start_cycle >= 0 && record_cycle >= 0 && window.cycles > 0 && window.from_start > 0,
       $sformatf("slot %s: no PBCH decode window (start %0d, record %0d, %0d cycles)", slot.id,
                 start_cycle, record_cycle, window.cycles));
  $display("slot %s: PBCH %0d decodes %0d cycles from %0d cycles after SLOT_START", slot.id,
           row - PbchRowBase, window.cycles, window.from_start);
endtask

task automatic wait_after_start(input longint offset);
  while (start_cycle < 0) @(posedge clk);
  while (cycle < start_cycle + offset) @(posedge clk);
endtask

// The floor at its reset value: the slot leaves NS_PBCH_FLOOR unwritten, after a reset
task automatic pbch_reset_floor(input slot_case slot);
  foreach (slot.regs[i])
  note(slot.regs[i].offset != RegPbchFloor, $sformatf(
       "slot %s: writes NS_PBCH_FLOOR, but must run at its reset value", slot.id));
  apply_reset(4);
  release_reset();
  reg_expect(RegPbchFloor, PbchFloorReset, '1, $sformatf("slot %s: floor after reset", slot.id));
  run_counted(slot);
endtask

// Table count 0: the PBCH records alone, with no descriptor read
int pbch_reads;
bit pbch_reads_armed;

always @(posedge clk)
  if (rst_n && pbch_reads_armed && m_axi_arvalid && m_axi_arready) pbch_reads++;

task automatic pbch_count0(input slot_case slot);
  note(slot.reg_value(RegTableCount, 32'hFF) == 0, $sformatf(
       "slot %s: table count %0d, the test needs 0", slot.id, slot.reg_value(RegTableCount, 0)));
  pbch_reads = 0;
  pbch_reads_armed = 1'b1;
  run_counted(slot);
  pbch_reads_armed = 1'b0;
  note(pbch_reads == 0, $sformatf("slot %s: %0d descriptor reads in a slot of table count 0",
                                  slot.id, pbch_reads));
endtask

// A budget that runs out half way through PBCH 0 aborts it, and PBCH 1 reports BUDGET undecoded
task automatic pbch_budget(input slot_case whole, input slot_case stopped);
  window_t window;
  record_t record;
  logic [31:0] budget;
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) pbch_window(whole, window);
  budget = 32'(window.from_start + longint'(window.cycles) / 2);
  stopped.regs.insert(stopped.regs.size() - 1, '{RegBudget, budget});
  stopped.id = $sformatf("%s with a budget of %0d cycles, %0d into PBCH 0", stopped.id, budget,
                         window.cycles / 2);
  run_counted(stopped);
  record = checked_record(PbchRowBase);
  note(record[RecCyclesLsb+:16] != 0 && int'(record[RecCyclesLsb+:16]) < window.cycles,
       $sformatf("slot %s: aborted PBCH decode reports %0d cycles, the whole decode takes %0d",
                 stopped.id, record[RecCyclesLsb+:16], window.cycles));
  irq_expect(IrqBudget, stopped.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

// A Q-channel drain requested in mid-PBCH decode, then the return to run
task automatic pbch_qchannel(input slot_case slot);
  window_t window;
  q_outcome_e outcome;
  bit ok;
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) pbch_window(slot, window);
  reg_write(RegCtrl, 32'd0);
  reg_write(RegIrqStatus, IrqMask);
  start_timed(slot);
  wait_after_start(window.from_start + longint'(window.cycles) / 3);
  note(paths_enabled() != 0, $sformatf("slot %s: no path enabled at the request", slot.id));
  qch.request(100_000, outcome);
  note(outcome == Q_ACCEPTED, $sformatf("slot %s: request in mid-PBCH decode was %s", slot.id,
                                        outcome.name()));
  repeat ($urandom_range(100, 10)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, $sformatf("slot %s: no return to run after a drain", slot.id));
  finish_slot(slot, seq, 1'b0, 1'b0);
  timing_armed = 1'b0;
  found_causes_expect(slot);
  reg_write(RegIrqStatus, IrqMask);
endtask

// A reset in mid-PBCH decode, an APB access and a stream beat in the first cycle after it,
// and the slot again in full
task automatic pbch_reset(input slot_case slot);
  window_t window;
  string what;
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) pbch_window(slot, window);
  what = $sformatf("reset %0d cycles into a PBCH decode", window.cycles / 2);
  start_timed(slot);
  wait_after_start(window.from_start + longint'(window.cycles) / 2);
  note(paths_enabled() != 0, $sformatf("%s: no path enabled at the reset", what));
  cover_reset_at(RESET_TREE_WALK);
  reset_and_rerun(slot, what);
endtask

// PBCH registers written while the slot decodes reach only the next slot. The writes disable
// PBCH 0, enable PBCH 1 past CCE 120 and raise the floor above every sum, so any of them
// reaching the slot changes its records. The next slot, started with nothing else written,
// then gets the INVALID record of PBCH 1 alone.
task automatic pbch_meet_write(input slot_case slot);
  window_t window;
  case_expect_t expects[$];
  case_expect_t expected;
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) pbch_window(slot, window);
  start_timed(slot);
  wait_after_start(window.from_start + longint'(window.cycles) / 3);
  note(paths_enabled() != 0, $sformatf("slot %s: no path enabled at the writes", slot.id));
  reg_write(RegPbchJob, 32'd0);
  reg_write(RegPbchJob + 12'h4, pbch_job(1'b1, 3, 1'b0, 0, 124, 1));
  reg_write(RegPbchFloor, 32'h0000_FFFF);
  finish_slot(slot, seq);
  timing_armed = 1'b0;

  expected.entry = PbchRowBase + 1;
  expected.record = plain_record(StInvalid, 1, PbchA, 8'd0);
  expected.record[RecPbchBit] = 1'b1;
  expected.mask = '1;
  expects.push_back(expected);
  start_slot(1'b1, "slot after the PBCH writes");
  finish_plan("slot after the PBCH writes", slot.result_addr(), expects, seq);
  reg_write(RegIrqStatus, IrqMask);
endtask

// Slots that the directed test must find, so a case file that lost one fails
localparam string PbchCaseNames[15] = '{
    "pb1_reserved_0",
    "pb3_zero_resetfloor",
    "pb3_near_zero_resetfloor",
    "pb3_saturated_resetfloor",
    "pb5_pbch_dci",
    "pbch_budget_whole",
    "pbch_budget_stopped",
    "pbch_qchannel",
    "pbch_reset",
    "pbch_meet_write",
    "pbch_invalid",
    "pbch_llr_missing",
    "pbch_one_alone",
    "pbch_count0",
    "pbch_same_cces"
};

task automatic test_pbchcases();
  int ran;
  read_cases(1);
  foreach (PbchCaseNames[n]) void'(named_case(PbchCaseNames[n]));
  ran = 0;
  foreach (cases[i]) begin
    string id;
    id = cases[i].id;
    axis.gap_percent = 20;
    apb.max_gap = 2;
    mem.set_profile(0, 20, 70, 20);
    $display("cycle %0d: slot %s", cycle, id);
    if (id.len() > 11 && id.substr(id.len() - 11, id.len() - 1) == "_resetfloor")
      pbch_reset_floor(cases[i]);
    else if (id == "pbch_count0") pbch_count0(cases[i]);
    else if (id == "pbch_budget_whole") begin
      slot_case stopped;
      stopped = named_case("pbch_budget_stopped");
      if (stopped != null) pbch_budget(cases[i], stopped);
    end
    else if (id == "pbch_budget_stopped") continue;
    else if (id == "pbch_qchannel") pbch_qchannel(cases[i]);
    else if (id == "pbch_reset") pbch_reset(cases[i]);
    else if (id == "pbch_meet_write") pbch_meet_write(cases[i]);
    else run_counted(cases[i]);
    ran++;
  end
  reg_write(RegIrqStatus, IrqMask);
  $display("pbchcases: %0d slots", ran);
endtask

// PBCH LATENCY
// One PBCH job at L = 8 after a reset, so with an empty construction cache, from the edge that
// completes the SLOT_START write to the write response of its record
longint pbch_latency_start;
longint pbch_latency_end;
bit pbch_latency_armed;

always @(posedge clk) begin
  if (rst_n && pbch_latency_armed) begin
    if (psel && penable && pready && pwrite && paddr == RegSlotStart && pbch_latency_start < 0)
      pbch_latency_start = cycle;
    if (m_axi_bvalid && m_axi_bready) pbch_latency_end = cycle;
  end
end

task automatic test_latencypbch();
  slot_case slot;
  int fd;
  string path;
  longint figure;
  logic [31:0] job;
  read_cases(1);
  slot = named_case("pbch_count0");
  if (slot == null) return;
  job = slot.reg_value(RegPbchJob, 0);
  note(job[0] && (job[2:1] == 2'd0 || job[2:1] == 2'd3) && !slot.reg_value(RegPbchJob + 12'h4, 0) [0],
       $sformatf("latency: slot %s is not one PBCH job at L = 8 (%h)", slot.id, job));
  apply_reset(4);
  release_reset();
  mem.set_profile(20, 20, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  repeat (4) @(posedge clk);
  pbch_latency_start = -1;
  pbch_latency_end = -1;
  pbch_latency_armed = 1'b1;
  program_slot(slot);
  finish_slot(slot, seq);
  pbch_latency_armed = 1'b0;
  note(pbch_latency_start >= 0 && pbch_latency_end >= 0, "latency: no PBCH record arrived");
  if (pbch_latency_start < 0 || pbch_latency_end < 0) return;
  figure = pbch_latency_end - pbch_latency_start;
  $display("latency: %0d cycles from SLOT_START to the PBCH record's write response (target %0d)",
           figure, PbchLatencyTarget);
  if (!$value$plusargs("latency_file=%s", path)) path = "latency_pbch.txt";
  fd = $fopen(path, "w");
  if (fd == 0) begin
    note(0, $sformatf("latency: cannot write %s", path));
    return;
  end
  $fdisplay(fd, "%0d", figure);
  $fclose(fd);
endtask
