// UCI JOBS
// Case slots with UCI jobs, each run alone on an idle block and compared with the model in
// every record, status word, counter and found cause, with the descriptor reads checked
// against the UCI table rules.
localparam int UciLatencyTarget = 1400;

// DESCRIPTOR READS
// Every read burst of the slot, from the memory model's log, must serve exactly one table:
// the UCI table up to its clamped count, read whole before the first candidate descriptor,
// and the candidate table up to its own clamped count. No burst crosses 4 KB or exceeds 16
// beats. Tables that share addresses are left to the records alone.
function automatic bit ranges_overlap(logic [39:0] first_base, int first_beats,
                                      logic [39:0] second_base, int second_beats);
  return first_beats > 0 && second_beats > 0 && first_base < second_base + 40'(16 * second_beats)
      && second_base < first_base + 40'(16 * first_beats);
endfunction

task automatic check_descriptor_reads(input slot_case slot);
  logic [39:0] uci_base;
  logic [39:0] table_base;
  int uci_beats;
  int table_beats;
  int uci_seen[int];
  int table_seen[int];
  longint last_uci;
  longint first_table;
  uci_base = {slot.uci_addr() [39:4], 4'd0};
  table_base = {slot.table_addr() [39:4], 4'd0};
  uci_beats = slot.uci_count() > UciNum ? UciNum : slot.uci_count();
  table_beats = slot.reg_value(RegTableCount, 0) > 64 ? 64 : int'(slot.reg_value(RegTableCount, 0));
  if (ranges_overlap(uci_base, uci_beats, table_base, table_beats)) return;
  last_uci = -1;
  first_table = -1;

  foreach (mem.read_log[r]) begin
    logic [39:0] addr;
    int beats;
    addr  = mem.read_log[r].addr;
    beats = mem.read_log[r].beats;
    note(beats <= 16 && addr[39:12] == 28'((addr + 40'(16 * beats - 1)) >> 12), $sformatf(
         "slot %s: read burst of %0d beats at %h crosses 4 KB or exceeds 16 beats", slot.id,
         beats, addr));
    for (int b = 0; b < beats; b++) begin
      logic [39:0] beat_addr;
      beat_addr = addr + 40'(16 * b);
      if (uci_beats > 0 && beat_addr >= uci_base && beat_addr < uci_base + 40'(16 * uci_beats)) begin
        int u;
        u = int'((beat_addr - uci_base) >> 4);
        uci_seen[u] = uci_seen.exists(u) ? uci_seen[u] + 1 : 1;
        last_uci = mem.read_log[r].cycle;
      end else if (table_beats > 0 && beat_addr >= table_base &&
                   beat_addr < table_base + 40'(16 * table_beats)) begin
        int entry;
        entry = int'((beat_addr - table_base) >> 4);
        table_seen[entry] = table_seen.exists(entry) ? table_seen[entry] + 1 : 1;
        if (first_table < 0) first_table = mem.read_log[r].cycle;
      end else begin
        note(0, $sformatf("slot %s: descriptor read at %h outside both tables (UCI %h x %0d, table %h x %0d)",
                          slot.id, beat_addr, uci_base, uci_beats, table_base, table_beats));
      end
    end
  end

  for (int u = 0; u < uci_beats; u++)
    note(uci_seen.exists(u) && uci_seen[u] == 1, $sformatf(
         "slot %s: UCI descriptor %0d read %0d times", slot.id, u,
         uci_seen.exists(u) ? uci_seen[u] : 0));
  for (int entry = 0; entry < table_beats; entry++)
    note(table_seen.exists(entry) && table_seen[entry] == 1, $sformatf(
         "slot %s: descriptor %0d read %0d times", slot.id, entry,
         table_seen.exists(entry) ? table_seen[entry] : 0));
  if (uci_beats > 0 && table_beats > 0)
    note(last_uci >= 0 && first_table >= 0 && last_uci < first_table, $sformatf(
         "slot %s: last UCI table read at cycle %0d, first candidate table read at %0d", slot.id,
         last_uci, first_table));
endtask

// Every found cause follows the FOUND records of its own kind
function automatic bit found_kind(input slot_case slot, input int kind);
  foreach (slot.expects[e]) begin
    int row;
    int row_kind;
    row = slot.expects[e].entry;
    row_kind = uci_row(row) ? 2 : pbch_row(row) ? 1 : 0;
    if (row_kind == kind && rec_status(slot.expects[e].record) == StFound) return 1;
  end
  return 0;
endfunction

task automatic uci_causes_expect(input slot_case slot);
  logic [31:0] causes;
  reg_read(RegIrqStatus, causes);
  note(causes[IrqDciFound] == found_kind(slot, 0) && causes[IrqPbchFound] == found_kind(slot, 1) &&
       causes[IrqUciFound] == found_kind(slot, 2), $sformatf(
       "slot %s: IRQ_STATUS %h, expected DCI_FOUND %0d, PBCH_FOUND %0d and UCI_FOUND %0d",
       slot.id, causes, found_kind(slot, 0), found_kind(slot, 1), found_kind(slot, 2)));
  note(causes[IrqTableOverrun] == (slot.uci_count() > UciNum ||
                                   slot.reg_value(RegTableCount, 0) > 64), $sformatf(
       "slot %s: IRQ_STATUS %h, TABLE_OVERRUN with UCI count %0d and table count %0d", slot.id,
       causes, slot.uci_count(), slot.reg_value(RegTableCount, 0)));
endtask

// One slot on an idle block against the model
task automatic run_uci(input slot_case slot);
  int baseline[CounterNum];
  reg_write(RegIrqStatus, IrqMask);
  counters_read(baseline);
  mem.clear();
  mem.clear_log();
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  finish_slot(slot, seq, 1'b0, 1'b0);
  uci_causes_expect(slot);
  counts_expect_slot(slot, baseline);
  check_descriptor_reads(slot);
endtask

function automatic void pick_memory_profile();
  case ($urandom_range(2, 0))
    0: mem.set_profile(0, 2, 100, 0);
    1: mem.set_profile(0, 40, 60, 30);
    default: mem.set_profile(5, 80, 30, 50);
  endcase
endfunction

// BIT-EXACT UCI SLOTS
task automatic test_uci();
  int limit;
  int jobs;
  int found;
  read_cases(1);
  if (!$value$plusargs("slots=%d", limit) || limit > cases.size()) limit = cases.size();
  axis.gap_percent = 30;
  apb.max_gap = 2;
  jobs = 0;
  found = 0;
  for (int i = 0; i < limit; i++) begin
    pick_memory_profile();
    foreach (cases[i].expects[e]) begin
      jobs += int'(uci_row(cases[i].expects[e].entry));
      found += int'(uci_row(cases[i].expects[e].entry) &&
                    rec_status(cases[i].expects[e].record) == StFound);
    end
    $display("cycle %0d: slot %s", cycle, cases[i].id);
    run_uci(cases[i]);
  end
  note(jobs > 0 && found > 0 && found < jobs, $sformatf(
       "uci: %0d UCI records of which %0d FOUND, both outcomes are needed", jobs, found));
  $display("uci: %0d slots, %0d UCI jobs, %0d found", limit, jobs, found);
endtask

// DECODE WINDOW OF THE FIRST UCI JOB
// In a slot with UCI jobs alone the first record written is that of UCI job 0
task automatic uci_window(input slot_case slot, output window_t window);
  record_t record;
  note(slot.reg_value(RegTableCount, 0) == 0 && !slot.reg_value(RegPbchJob, 0) [0] &&
       !slot.reg_value(RegPbchJob + 12'h4, 0) [0], $sformatf(
       "slot %s: the window needs a slot of UCI jobs alone", slot.id));
  start_timed(slot);
  finish_slot(slot, seq);
  timing_armed = 1'b0;
  record = checked_record(UciRowBase);
  window.cycles = int'(record[RecCyclesLsb+:16]);
  window.from_start = record_cycle - longint'(window.cycles) - start_cycle;
  window.lead = record_cycle - longint'(window.cycles) - desc_done_cycle;
  note(start_cycle >= 0 && record_cycle >= 0 && window.cycles > 0 && window.from_start > 0,
       $sformatf("slot %s: no UCI decode window (start %0d, record %0d, %0d cycles)", slot.id,
                 start_cycle, record_cycle, window.cycles));
  $display("slot %s: UCI 0 decodes %0d cycles from %0d cycles after SLOT_START", slot.id,
           window.cycles, window.from_start);
endtask

task automatic quiet_profile();
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
endtask

// UCI COUNT ABOVE 16
// Sixteen records, one TABLE_OVERRUN count and no descriptor past the sixteenth, from the
// counters and the read log of run_uci
task automatic uci_count_clamp(input slot_case slot);
  int rows;
  rows = 0;
  foreach (slot.expects[e]) rows += int'(uci_row(slot.expects[e].entry));
  note(slot.uci_count() > UciNum && rows == UciNum, $sformatf(
       "slot %s: UCI count %0d with %0d UCI records expected", slot.id, slot.uci_count(), rows));
  run_uci(slot);
endtask

// 64 CANDIDATES, BOTH PBCH JOBS AND 16 UCI JOBS
// The FIFO holds every status word of the slot until one drain at its end
task automatic uci_full_slot(input slot_case slot);
  int baseline[CounterNum];
  logic [31:0] status;
  word_expect_t words[$];
  note(slot.expects.size() == 82, $sformatf(
       "slot %s: %0d records expected, the full slot has 82", slot.id, slot.expects.size()));
  reg_write(RegIrqStatus, IrqMask);
  counters_read(baseline);
  mem.clear();
  mem.clear_log();
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  slots_done++;
  wait_slots_done(slots_done, slot.id);
  reg_read(RegStatus, status);
  note(status[15:8] == 8'd82, $sformatf(
       "slot %s: status FIFO level %0d at the slot end, expected 82", slot.id, status[15:8]));
  sb.check_slot(slot.id, slot.result_addr(), slot.expects, seq);
  cover_slot(slot);
  sb.check_leftover(slot.id);
  expect_words(slot.expects, seq, words);
  check_status_words(slot.id, words);
  reg_expect(RegStatus, 32'd0, 32'h0000_FF00, {slot.id, ": status FIFO after the drain"});
  uci_causes_expect(slot);
  counts_expect_slot(slot, baseline);
  check_descriptor_reads(slot);
endtask

// BUDGET IN A UCI DECODE
// A budget half way through UCI 0 aborts it, and UCI 1 reports BUDGET undecoded. Both records
// follow from the descriptors, with the list size of the stopped decode taken from the whole
// run, which the model gives.
task automatic uci_budget(input slot_case slot);
  window_t window;
  slot_case budgeted;
  record_t record;
  int baseline[CounterNum];
  int changes[int];
  logic [31:0] budget;
  quiet_profile();
  for (int pass = 0; pass < 2; pass++) uci_window(slot, window);
  budget = 32'(window.from_start + longint'(window.cycles) / 2);

  budgeted = new;
  budgeted.pkts = slot.pkts;
  budgeted.mems = slot.mems;
  budgeted.regs = slot.regs;
  budgeted.regs.insert(budgeted.regs.size() - 1, '{RegBudget, budget});
  budgeted.id = $sformatf("%s with a budget of %0d cycles, %0d into UCI 0", slot.id, budget,
                          window.cycles / 2);
  foreach (slot.expects[e]) begin
    case_expect_t expected;
    expected = slot.expects[e];
    expected.record = plain_record(StBudget, row_entry(expected.entry),
                                   slot.expects[e].record[RecALsb+:8], 8'd0);
    expected.record[RecUciBit] = 1'b1;
    if (expected.entry == UciRowBase)
      expected.record[RecLsizeLsb+:2] = slot.expects[e].record[RecLsizeLsb+:2];
    expected.mask = '1;
    budgeted.expects.push_back(expected);
  end

  reg_write(RegIrqStatus, IrqMask);
  counters_read(baseline);
  mem.clear();
  load_tables(budgeted);
  send_packets(budgeted);
  program_slot(budgeted);
  finish_slot(budgeted, seq, 1'b0, 1'b0);
  record = checked_record(UciRowBase);
  note(record[RecCyclesLsb+:16] != 0 && int'(record[RecCyclesLsb+:16]) < window.cycles,
       $sformatf("slot %s: aborted UCI decode reports %0d cycles, the whole decode takes %0d",
                 budgeted.id, record[RecCyclesLsb+:16], window.cycles));
  changes[CNT_BUDGET] = 1;
  changes[CNT_SLOTS_DONE] = 1;
  changes[CNT_DCI_FOUND] = 0;
  changes[CNT_ESCALATED] = 0;
  counters_expect(baseline, changes, budgeted.id);
  irq_expect(IrqBudget, budgeted.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

// Q-CHANNEL REQUEST IN A UCI DECODE
task automatic uci_qchannel(input slot_case slot);
  window_t window;
  q_outcome_e outcome;
  bit ok;
  quiet_profile();
  for (int pass = 0; pass < 2; pass++) uci_window(slot, window);

  // Deny first, then a drain that must finish the job
  reg_write(RegCtrl, 32'd1);
  reg_write(RegIrqStatus, IrqMask);
  start_timed(slot);
  wait_after_start(window.from_start + longint'(window.cycles) / 3);
  note(paths_enabled() != 0, $sformatf("slot %s: no path enabled at the request", slot.id));
  qch.request(4000, outcome);
  note(outcome == Q_DENIED, $sformatf("slot %s: request in mid-UCI decode with CTRL[0] = 1 was %s",
                                      slot.id, outcome.name()));
  qch.release_request(4000, ok);
  note(ok, $sformatf("slot %s: no return to run after a deny", slot.id));
  finish_slot(slot, seq, 1'b0, 1'b0);
  timing_armed = 1'b0;

  reg_write(RegCtrl, 32'd0);
  reg_write(RegIrqStatus, IrqMask);
  start_timed(slot);
  wait_after_start(window.from_start + longint'(window.cycles) / 3);
  note(paths_enabled() != 0, $sformatf("slot %s: no path enabled at the request", slot.id));
  cover_uci_event(UCI_EVENT_QCHANNEL);
  qch.request(100_000, outcome);
  note(outcome == Q_ACCEPTED, $sformatf("slot %s: request in mid-UCI decode was %s", slot.id,
                                        outcome.name()));
  repeat ($urandom_range(100, 10)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, $sformatf("slot %s: no return to run after a drain", slot.id));
  finish_slot(slot, seq, 1'b0, 1'b0);
  timing_armed = 1'b0;
  uci_causes_expect(slot);
  reg_write(RegIrqStatus, IrqMask);
endtask

// RESETS IN A UCI JOB
// In the UCI descriptor burst, ahead of the decode, three times in the tree walk and in the
// record write. After each, an APB read and a stream beat come in the first cycle, every
// register and counter must be at its reset value and the slot runs again in full.
localparam real UciWalkFractions[3] = '{0.30, 0.60, 0.90};

task automatic uci_reset(input slot_case slot);
  window_t window;
  string what;
  quiet_profile();
  for (int pass = 0; pass < 2; pass++) uci_window(slot, window);

  // At the UCI descriptor burst
  what = "reset at the UCI descriptor read";
  mem.clear_log();
  start_timed(slot);
  while (mem.read_log.size() == 0 && cycle < start_cycle + 2000) @(posedge clk);
  note(mem.read_log.size() > 0 && paths_enabled() == 0, $sformatf(
       "%s: %0d read bursts, %0d paths enabled", what, mem.read_log.size(), paths_enabled()));
  cover_reset_at(RESET_DESCRIPTOR_BURST);
  cover_uci_event(UCI_EVENT_RESET_FETCH);
  reset_and_rerun(slot, what);

  // Half way from the last descriptor beat to the decode start
  what = $sformatf("reset %0d cycles after the UCI descriptor, %0d before the decode",
                   window.lead / 2, window.lead - window.lead / 2);
  start_timed(slot);
  wait_decode_offset(window, -window.lead / 2, what);
  note(paths_enabled() == 0, $sformatf("%s: a path is enabled", what));
  cover_uci_event(UCI_EVENT_RESET_PREPARE);
  reset_and_rerun(slot, what);

  // In the tree walk
  foreach (UciWalkFractions[i]) begin
    longint offset;
    offset = longint'(UciWalkFractions[i] * window.cycles) + longint'($urandom_range(4, 0));
    what = $sformatf("reset %0d cycles into a UCI decode", offset);
    start_timed(slot);
    wait_after_start(window.from_start + offset);
    note(paths_enabled() != 0, $sformatf("%s: no path enabled at the reset", what));
    cover_reset_at(RESET_TREE_WALK);
    cover_uci_event(UCI_EVENT_RESET_WALK);
    reset_and_rerun(slot, what);
  end

  // In the record write
  what = "reset at the UCI record write";
  start_timed(slot);
  while (record_cycle < 0 && cycle < start_cycle + window.from_start + window.cycles + 2000)
    @(posedge clk);
  note(record_cycle >= 0, $sformatf("%s: no record address", what));
  cover_reset_at(RESET_RECORD_WRITE);
  cover_uci_event(UCI_EVENT_RESET_RECORD);
  reset_and_rerun(slot, what);
endtask

// E = 8,192 FROM THE PORTS
// The time from SLOT_START to the decode start holds the descriptor read, the rate recovery and
// the construction. It is printed for information, with the construction cache cold and warm.
task automatic uci_largest(input slot_case slot);
  window_t window;
  run_uci(slot);
  quiet_profile();
  apply_reset(4);
  release_reset();
  for (int pass = 0; pass < 2; pass++) begin
    string cache;
    if (pass == 0) cache = "empty";
    else cache = "warm";
    uci_window(slot, window);
    $display("slot %s: %0d cycles from SLOT_START to the decode start of E = 8192, construction cache %s",
             slot.id, window.from_start, cache);
  end
endtask

// Slots that the directed test must find, so a case file that lost one fails
localparam string UciCaseNames[12] = '{
    "u1_edges",
    "u2_k18",
    "u2_k25",
    "u2_k31",
    "u3_n256",
    "u3_n512",
    "u4_count17",
    "u4_count255",
    "u5_full",
    "uci_budget",
    "uci_qchannel",
    "uci_reset"
};

task automatic test_ucicases();
  int ran;
  read_cases(1);
  foreach (UciCaseNames[n]) void'(named_case(UciCaseNames[n]));
  ran = 0;
  foreach (cases[i]) begin
    string id;
    id = cases[i].id;
    axis.gap_percent = 20;
    apb.max_gap = 2;
    mem.set_profile(0, 20, 70, 20);
    $display("cycle %0d: slot %s", cycle, id);
    if (id.len() > 3 && id.substr(0, 2) == "u4_") uci_count_clamp(cases[i]);
    else if (id == "u5_full") uci_full_slot(cases[i]);
    else if (id.len() > 11 && id.substr(0, 10) == "u1_largest_") uci_largest(cases[i]);
    else if (id == "uci_budget") uci_budget(cases[i]);
    else if (id == "uci_qchannel") uci_qchannel(cases[i]);
    else if (id == "uci_reset") uci_reset(cases[i]);
    else if (id == "uci_latency") continue;
    else run_uci(cases[i]);
    ran++;
  end
  reg_write(RegIrqStatus, IrqMask);
  $display("ucicases: %0d slots", ran);
endtask

// UCI LATENCY
// One UCI job with A = 140, E = 576 at L = 8 after a reset, so with an empty construction
// cache, from the edge that completes the SLOT_START write to the write response of its record
task automatic test_ucilatency();
  slot_case slot;
  int fd;
  string path;
  longint figure;
  logic [127:0] beat;
  uci_desc_t desc;
  read_cases(1);
  slot = named_case("uci_latency");
  if (slot == null) return;
  void'(slot.find_mem({slot.uci_addr() [39:4], 4'd0}, beat));
  desc = unpack_uci_desc(beat);
  note(slot.uci_count() == 1 && desc.a == 8'd140 && desc.e == 14'd576 &&
       (desc.lsize == 2'd0 || desc.lsize == 2'd3) && slot.reg_value(RegTableCount, 0) == 0,
       $sformatf("latency: slot %s is not one UCI job with A = 140, E = 576 at L = 8", slot.id));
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
  note(pbch_latency_start >= 0 && pbch_latency_end >= 0, "latency: no UCI record arrived");
  if (pbch_latency_start < 0 || pbch_latency_end < 0) return;
  figure = pbch_latency_end - pbch_latency_start;
  $display("latency: %0d cycles from SLOT_START to the UCI record's write response (target %0d)",
           figure, UciLatencyTarget);
  if (!$value$plusargs("latency_file=%s", path)) path = "latency_uci.txt";
  fd = $fopen(path, "w");
  if (fd == 0) begin
    note(0, $sformatf("latency: cannot write %s", path));
    return;
  end
  $fdisplay(fd, "%0d", figure);
  $fclose(fd);
endtask
