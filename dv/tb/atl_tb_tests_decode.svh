// DECODE TIMING FROM THE PORTS
// The accepted SLOT_START, the last descriptor beat and the first record address of a slot. A
// decode starts at the record address minus the record's cycles field.
longint start_cycle;
longint desc_done_cycle;
longint record_cycle;
bit timing_armed;

always @(posedge clk) begin
  if (rst_n && timing_armed) begin
    if (psel && penable && pready && pwrite && paddr == RegSlotStart && start_cycle < 0)
      start_cycle = cycle;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && desc_done_cycle < 0)
      desc_done_cycle = cycle;
    if (m_axi_awvalid && m_axi_awready && record_cycle < 0) record_cycle = cycle;
  end
end

task automatic arm_timing();
  start_cycle = -1;
  desc_done_cycle = -1;
  record_cycle = -1;
  timing_armed = 1'b1;
endtask

function automatic record_t checked_record(int entry);
  return sb.checked.exists(entry) ? sb.checked[entry] : '0;
endfunction

// EARLY-TERMINATION INVARIANT
// Case slots come in pairs that differ only in SLOT_CFG[1]. Every FOUND record and every
// escalation decision must be the same in both, and each slot must match the model.
function automatic bit same_but_termination(slot_case full, slot_case early);
  if (full.regs.size() != early.regs.size() || full.pkts.size() != early.pkts.size()) return 0;
  foreach (full.regs[i]) begin
    logic [31:0] difference;
    if (full.regs[i].offset != early.regs[i].offset) return 0;
    difference = full.regs[i].value ^ early.regs[i].value;
    if (full.regs[i].offset == RegSlotCfg ? difference != 32'h2 || full.regs[i].value[1]
        : difference != 0)
      return 0;
  end
  foreach (full.pkts[i]) if (full.pkts[i].llrs != early.pkts[i].llrs) return 0;
  return 1;
endfunction

task automatic test_etinv();
  int pairs;
  int found;
  int escalated;
  int differing;
  int uci_pairs;
  int uci_found;
  read_cases(2);
  note(cases.size() % 2 == 0, $sformatf("etinv: %0d slots do not form pairs", cases.size()));
  axis.gap_percent = 20;
  apb.max_gap = 2;
  pairs = 0;
  found = 0;
  escalated = 0;
  differing = 0;
  uci_pairs = 0;
  uci_found = 0;

  for (int i = 0; i + 1 < cases.size(); i += 2) begin
    record_t full[int];
    record_t early[int];
    bit differs;
    note(same_but_termination(cases[i], cases[i+1]), $sformatf(
         "etinv: slots %s and %s differ in more than early termination", cases[i].id,
         cases[i+1].id));
    case ($urandom_range(2, 0))
      0: mem.set_profile(0, 2, 100, 0);
      1: mem.set_profile(0, 40, 60, 30);
      default: mem.set_profile(5, 80, 30, 50);
    endcase
    run_slot(cases[i]);
    full = sb.checked;
    run_slot(cases[i+1]);
    early = sb.checked;

    differs = 1'b0;
    foreach (full[entry]) begin
      record_t mask;
      logic [3:0] status;
      mask = ~(RecCyclesMask | RecSeqMask);
      status = rec_status(full[entry]);
      if (!early.exists(entry)) begin
        note(0, $sformatf("etinv %s: entry %0d has no record with early termination",
                          cases[i].id, entry));
        differs = 1'b1;
        continue;
      end
      if (status == StFound || rec_status(early[entry]) == StFound) begin
        note((full[entry] & mask) == (early[entry] & mask), $sformatf(
             "etinv %s entry %0d: FOUND record differs\n  full  %h\n  early %h", cases[i].id,
             entry, full[entry] & mask, early[entry] & mask));
        differs |= (full[entry] & mask) != (early[entry] & mask);
      end
      note(status == rec_status(early[entry]) &&
           full[entry][RecEscalatedBit] == early[entry][RecEscalatedBit] &&
           full[entry][RecLsizeLsb+:2] == early[entry][RecLsizeLsb+:2], $sformatf(
           "etinv %s entry %0d: status %0d, escalated %0d, L code %0d without early termination, %0d, %0d, %0d with",
           cases[i].id, entry, status, full[entry][RecEscalatedBit], full[entry][RecLsizeLsb+:2],
           rec_status(early[entry]), early[entry][RecEscalatedBit], early[entry][RecLsizeLsb+:2]));
      differs |= status != rec_status(early[entry]) ||
          full[entry][RecEscalatedBit] != early[entry][RecEscalatedBit] ||
          full[entry][RecLsizeLsb+:2] != early[entry][RecLsizeLsb+:2];
      found += int'(status == StFound);
      escalated += int'(full[entry][RecEscalatedBit]);
      uci_pairs += int'(uci_row(entry));
      uci_found += int'(uci_row(entry) && status == StFound);
    end
    differing += int'(differs);
    pairs++;
  end
  $display("etinv: %0d candidate pairs, %0d found, %0d escalated, %0d differing between the modes",
           pairs, found, escalated, differing);
  $display("etinv: %0d UCI pairs, %0d found", uci_pairs, uci_found);
endtask

// RESETS IN MID-DECODE
// Measuring runs give the decode window after the last descriptor beat. Each reset run repeats
// the slot with the same timing and resets at an offset inside that window, then an APB read
// and a stream beat come in the first cycle after reset and the slot runs again in full.
localparam real TreeWalkFractions[5] = '{0.30, 0.45, 0.60, 0.75, 0.90};
localparam real SecondDecodeFractions[4] = '{0.15, 0.40, 0.65, 0.90};
localparam real DrainFractions[3] = '{0.02, 0.25, 0.50};

typedef struct {
  longint lead;  // cycles from the last descriptor beat to the decode start
  longint from_start;  // cycles from the accepted SLOT_START to the decode start
  int cycles;  // record cycles field of the first entry
} window_t;

task automatic start_timed(slot_case slot);
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  arm_timing();
  program_slot(slot);
endtask

task automatic measure_window(slot_case slot, output window_t window);
  record_t record;
  start_timed(slot);
  finish_slot(slot, seq);
  timing_armed = 1'b0;
  record = checked_record(slot.expects[0].entry);
  window.cycles = int'(record[RecCyclesLsb+:16]);
  window.lead = record_cycle - longint'(window.cycles) - desc_done_cycle;
  window.from_start = record_cycle - longint'(window.cycles) - start_cycle;
  note(desc_done_cycle >= 0 && record_cycle >= 0 && window.cycles > 0 && window.lead >= 0,
       $sformatf("slot %s: no decode window (descriptors at %0d, record at %0d, %0d cycles)",
                 slot.id, desc_done_cycle, record_cycle, window.cycles));
  $display("slot %s decodes %0d cycles from %0d cycles after its last descriptor beat",
           slot.id, window.cycles, window.lead);
endtask

task automatic wait_decode_offset(input window_t window, input longint offset, input string what);
  int waited;
  waited = 0;
  while (desc_done_cycle < 0 && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  require(desc_done_cycle >= 0, $sformatf("%s: no descriptor beat", what));
  while (cycle < desc_done_cycle + window.lead + offset) @(posedge clk);
endtask

// Reset, then the first-cycle accesses and the whole slot against the model
task automatic reset_and_rerun(slot_case slot, input string what);
  apply_reset($urandom_range(6, 2));
  timing_armed = 1'b0;
  if (!qreq_n) begin
    qch.drive(1'b1);
    repeat (4) @(posedge clk);
  end
  first_cycle_access(slot.pkts[0], what);
  repeat (3) @(posedge clk);
  note(qaccept_n && !qdeny && !qactive, $sformatf(
       "%s: Q-channel outputs qaccept_n %b, qdeny %b, qactive %b after reset", what, qaccept_n,
       qdeny, qactive));
  expect_reset_state({"after ", what});
  mem.clear();
  load_tables(slot);
  for (int i = 1; i < slot.pkts.size(); i++)
    axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
  program_slot(slot);
  finish_slot(slot, seq);
endtask

task automatic test_midreset();
  window_t fork_window;
  window_t first_window;
  window_t both_window;
  window_t drain_window;
  slot_case fork_slot;
  slot_case escalation_slot;
  slot_case drain_slot;
  q_outcome_e outcome;
  bit ok;
  read_cases(4);
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  fork_slot = cases[0];
  escalation_slot = cases[2];
  drain_slot = cases[3];

  // Each slot twice, so the second run finds its code in the construction cache as every
  // reset run does
  for (int pass = 0; pass < 2; pass++) begin
    measure_window(fork_slot, fork_window);
    measure_window(cases[1], first_window);
    measure_window(escalation_slot, both_window);
    measure_window(drain_slot, drain_window);
  end
  note(both_window.cycles > first_window.cycles, $sformatf(
       "midreset: escalated job takes %0d cycles, its first decode alone %0d",
       both_window.cycles, first_window.cycles));

  // In the tree walk of an L = 8 decode
  foreach (TreeWalkFractions[i]) begin
    longint offset;
    string what;
    offset = longint'(TreeWalkFractions[i] * fork_window.cycles) + longint'($urandom_range(4, 0));
    what = $sformatf("reset %0d cycles into an L = 8 decode", offset);
    start_timed(fork_slot);
    wait_decode_offset(fork_window, offset, what);
    note(paths_enabled() != 0, $sformatf("%s: no path enabled at the reset", what));
    cover_reset_at(RESET_TREE_WALK);
    reset_and_rerun(fork_slot, what);
  end

  // In the escalated second decode
  foreach (SecondDecodeFractions[i]) begin
    longint offset;
    string what;
    offset = longint'(first_window.cycles) + longint'(SecondDecodeFractions[i] *
                                                      (both_window.cycles - first_window.cycles));
    offset += longint'($urandom_range(4, 0));
    what = $sformatf("reset %0d cycles into an escalated job", offset);
    start_timed(escalation_slot);
    wait_decode_offset(both_window, offset, what);
    note(paths_enabled() != 0, $sformatf("%s: no path enabled at the reset", what));
    cover_reset_at(RESET_ESCALATED_DECODE);
    reset_and_rerun(escalation_slot, what);
  end

  // A deny in mid-decode, then an accepted request after a drain, without reset
  reg_write(RegCtrl, 32'd1);
  start_timed(drain_slot);
  wait_decode_offset(drain_window, longint'(drain_window.cycles) / 3, "deny in mid-decode");
  note(paths_enabled() != 0, "deny in mid-decode: no path enabled at the request");
  qch.request(4000, outcome);
  note(outcome == Q_DENIED, $sformatf("request in mid-decode with CTRL[0] = 1 was %s",
                                      outcome.name()));
  qch.release_request(4000, ok);
  note(ok, "no return to run after a denied request in mid-decode");
  finish_slot(drain_slot, seq);
  reg_write(RegCtrl, 32'd0);
  start_timed(drain_slot);
  wait_decode_offset(drain_window, longint'(drain_window.cycles) / 3, "drain in mid-decode");
  qch.request(100_000, outcome);
  note(outcome == Q_ACCEPTED, $sformatf("request in mid-decode with CTRL[0] = 0 was %s",
                                        outcome.name()));
  repeat ($urandom_range(100, 10)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, "no return to run after a drain in mid-decode");
  finish_slot(drain_slot, seq);

  // In a Q-channel drain. The request comes a third into the first job, and the reset before
  // that job can end, so the drain must still be running.
  foreach (DrainFractions[i]) begin
    longint request_at;
    longint offset;
    string what;
    request_at = longint'(drain_window.cycles) / 3;
    offset = longint'(DrainFractions[i] * drain_window.cycles) + longint'($urandom_range(4, 0));
    what = $sformatf("reset %0d cycles into a drain", offset);
    start_timed(drain_slot);
    wait_decode_offset(drain_window, request_at, what);
    qch.drive(1'b0);
    repeat (int'(offset)) @(posedge clk);
    note(qaccept_n && !qdeny, $sformatf(
         "%s: qaccept_n %b, qdeny %b while the first job is still decoding", what, qaccept_n,
         qdeny));
    cover_reset_at(RESET_QCHANNEL_DRAIN);
    reset_and_rerun(drain_slot, what);
  end
endtask

// MERGES AT FULL DESCRIPTOR RATE
// Jobs of three and more entries back to back, read from a memory without wait states
task automatic test_mergerate();
  read_cases(1);
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  foreach (cases[i]) begin
    slot_case slot;
    desc_fields_t descs[int];
    int jobs[string][$];
    int merged;
    slot = cases[i];
    mem.clear();
    load_tables(slot);
    send_packets(slot);
    program_slot(slot);
    slots_done++;
    wait_slots_done(slots_done, slot.id);

    // Jobs by the specification's key, from the descriptors
    foreach (slot.expects[e]) begin
      logic [127:0] beat;
      int entry;
      string key;
      entry = slot.expects[e].entry;
      if (!(rec_status(slot.expects[e].record) inside {StFound, StNotFound})) continue;
      void'(slot.find_mem({slot.table_addr() [39:4], 4'd0} + 40'(16 * entry), beat));
      descs[entry] = unpack_desc(beat);
      key = $sformatf("%0d %0d %0d %0d %0d", descs[entry].coreset, descs[entry].first_cce,
                      descs[entry].al, descs[entry].a, descs[entry].c_init);
      jobs[key].push_back(entry);
    end
    merged = 0;
    foreach (jobs[key]) begin
      if (jobs[key].size() < 3) continue;
      check_decoded_once(slot, jobs[key]);
      merged++;
    end
    note(merged > 0, $sformatf("slot %s: no job of three or more entries", slot.id));
    $display("mergerate: slot %s, %0d jobs of three or more entries", slot.id, merged);

    sb.check_slot(slot.id, slot.result_addr(), slot.expects, seq);
    cover_slot(slot);
    sb.check_leftover(slot.id);
    begin
      word_expect_t words[$];
      expect_words(slot.expects, seq, words);
      check_status_words(slot.id, words);
    end
    reg_write(RegIrqStatus, IrqMask);
  end
endtask

// BUDGET IN MID-DECODE
// A budget that runs out half way through an L = 8 decode aborts it. The record then carries
// the list size of that decode and the cycles it ran.
function automatic bit long_decode_slot(slot_case slot);
  logic [127:0] beat;
  desc_fields_t desc;
  logic [1:0] lsize;
  if (slot.reg_value(RegTableCount, 0) != 1 || slot.expects.size() != 1) return 0;
  if (!(rec_status(slot.expects[0].record) inside {StFound, StNotFound})) return 0;
  if (!slot.find_mem({slot.table_addr() [39:4], 4'd0}, beat)) return 0;
  desc  = unpack_desc(beat);
  lsize = slot.reg_value(RegSsLsize, 0) [2*desc.ss+:2];
  return desc.al >= 3'd3 && (lsize == 2'd0 || lsize == 2'd3);
endfunction

task automatic budget_in_decode(slot_case slot);
  localparam record_t RecMetricMask = record_t'(16'hFFFF) << RecMetricLsb;
  window_t window;
  slot_case budgeted;
  case_expect_t expected;
  case_expect_t expects[$];
  record_t record;
  int baseline[CounterNum];
  int changes[int];
  logic [31:0] budget;
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) measure_window(slot, window);
  budget = 32'(window.from_start + longint'(window.cycles / 2));

  budgeted = new;
  budgeted.pkts = slot.pkts;
  budgeted.mems = slot.mems;
  budgeted.regs = slot.regs;
  budgeted.regs.insert(budgeted.regs.size() - 1, '{RegBudget, budget});
  budgeted.id = $sformatf("%s with a budget of %0d cycles, %0d into its decode", slot.id, budget,
                          window.cycles / 2);
  expected.entry = slot.expects[0].entry;
  expected.record = plain_record(StBudget, expected.entry, slot.expects[0].record[RecALsb+:8],
                                 8'd0);
  expected.record[RecLsizeLsb+:2] = slot.expects[0].record[RecLsizeLsb+:2];
  expected.mask = ~RecMetricMask;
  expects.push_back(expected);
  budgeted.expects = expects;

  counters_read(baseline);
  mem.clear();
  load_tables(budgeted);
  send_packets(budgeted);
  program_slot(budgeted);
  slots_done++;
  wait_slots_done(slots_done, budgeted.id);
  sb.check_slot(budgeted.id, budgeted.result_addr(), budgeted.expects, seq);
  cover_slot(budgeted);
  record = checked_record(expected.entry);
  note(record[RecCyclesLsb+:16] != 0 && int'(record[RecCyclesLsb+:16]) < window.cycles,
       $sformatf("slot %s: aborted decode reports %0d cycles, the whole decode takes %0d",
                 budgeted.id, record[RecCyclesLsb+:16], window.cycles));
  sb.check_leftover(budgeted.id);
  begin
    word_expect_t words[$];
    expect_words(budgeted.expects, seq, words);
    check_status_words(budgeted.id, words);
  end
  changes[CNT_BUDGET] = 1;
  counters_expect(baseline, changes, budgeted.id);
  irq_expect(IrqBudget, budgeted.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

// BUDGET IN AN ESCALATED JOB
// The first slot times the first decode alone, the second both decodes. Budgets that run out
// early, half way and late in the second decode must give the model's record of a stop in that
// decode. A sweep of budgets around the end of the first decode stops the job in its first
// decode, between its decodes or early in the second, and must reach the gap between them.
localparam real EscalatedStopFractions[3] = '{0.02, 0.50, 0.95};
localparam int EscalationGapSweep = 16;

// The stopped job's record, taken from the writes before they are checked
function automatic record_t escalation_record(slot_case slot);
  logic [39:0] base;
  base = {slot.result_addr() [39:5], 5'd0};
  foreach (sb.writes[w])
    if (sb.writes[w].addr == base + 40'(32 * slot.expects[0].entry)) return sb.writes[w].record;
  return '0;
endfunction

task automatic escalation_budget_run(input slot_case stopped_second, input slot_case stopped_first,
                                     input logic [31:0] budget, input string what,
                                     output int decodes, output record_t record);
  slot_case budgeted;
  int baseline[CounterNum];
  int changes[int];
  budgeted = new;
  budgeted.pkts = stopped_second.pkts;
  budgeted.mems = stopped_second.mems;
  budgeted.regs = stopped_second.regs;
  budgeted.regs.insert(budgeted.regs.size() - 1, '{RegBudget, budget});
  budgeted.id = $sformatf("%s with a budget of %0d cycles, %s", stopped_second.id, budget, what);

  counters_read(baseline);
  mem.clear();
  load_tables(budgeted);
  send_packets(budgeted);
  energy_decodes = 0;
  program_slot(budgeted);
  slots_done++;
  wait_slots_done(slots_done, budgeted.id);
  decodes = energy_decodes;
  record = escalation_record(budgeted);

  // A job stopped in its first decode shows that decode's list size
  budgeted.expects = record[RecLsizeLsb+:2] == stopped_first.expects[0].record[RecLsizeLsb+:2] ?
      stopped_first.expects : stopped_second.expects;
  sb.check_slot(budgeted.id, budgeted.result_addr(), budgeted.expects, seq);
  cover_slot(budgeted);
  sb.check_leftover(budgeted.id);
  begin
    word_expect_t words[$];
    expect_words(budgeted.expects, seq, words);
    check_status_words(budgeted.id, words);
  end
  changes[CNT_BUDGET] = 1;
  changes[CNT_ESCALATED] = int'(budgeted.expects[0].record[RecEscalatedBit]);
  counters_expect(baseline, changes, budgeted.id);
  irq_expect(IrqBudget, budgeted.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

task automatic budget_in_escalation();
  slot_case budget_cases[$];
  window_t first_window;
  window_t both_window;
  string path;
  int decodes;
  int between;
  int in_first;
  record_t record;
  if (!$value$plusargs("budget_cases=%s", path)) begin
    note(0, "budget: no escalation case file given (+budget_cases=FILE)");
    return;
  end
  if (read_case_file(path, budget_cases) < 4) begin
    note(0, $sformatf("budget: case file %s cannot be read or holds fewer than four slots", path));
    return;
  end
  mem.set_profile(0, 0, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  for (int pass = 0; pass < 2; pass++) begin
    measure_window(budget_cases[0], first_window);
    measure_window(budget_cases[1], both_window);
  end
  note(both_window.from_start == first_window.from_start &&
       both_window.cycles > first_window.cycles, $sformatf(
       "budget: escalated job starts at %0d and takes %0d cycles, its first decode %0d and %0d",
       both_window.from_start, both_window.cycles, first_window.from_start, first_window.cycles));

  foreach (EscalatedStopFractions[i]) begin
    longint into;
    into = longint'(first_window.cycles) + longint'(EscalatedStopFractions[i] *
                                                    (both_window.cycles - first_window.cycles));
    escalation_budget_run(budget_cases[2], budget_cases[3], 32'(both_window.from_start + into),
                          $sformatf("%0d cycles into the escalated job", into), decodes, record);
    note(decodes == 2 && record[RecEscalatedBit] &&
         int'(record[RecCyclesLsb+:16]) > first_window.cycles &&
         int'(record[RecCyclesLsb+:16]) < both_window.cycles, $sformatf(
         "budget %0d cycles into the escalated job: %0d decodes, escalated %b, %0d cycles, the first decode takes %0d and both %0d",
         into, decodes, record[RecEscalatedBit], record[RecCyclesLsb+:16], first_window.cycles,
         both_window.cycles));
  end

  between = 0;
  in_first = 0;
  for (int offset = -EscalationGapSweep; offset <= EscalationGapSweep; offset++) begin
    longint into;
    into = longint'(first_window.cycles) + longint'(offset);
    escalation_budget_run(budget_cases[2], budget_cases[3], 32'(both_window.from_start + into),
                          $sformatf("%0d cycles into the escalated job", into), decodes, record);
    if (record[RecEscalatedBit] && decodes == 1) between++;
    if (!record[RecEscalatedBit]) in_first++;
  end
  $display("budget: of %0d budgets around the end of the first decode, %0d stopped it and %0d stopped the job between its decodes",
           2 * EscalationGapSweep + 1, in_first, between);
  note(between > 0 && in_first > 0, $sformatf(
       "budget: the sweep stopped %0d jobs in the first decode and %0d between the decodes",
       in_first, between));
endtask
