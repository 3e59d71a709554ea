// BOTH BUDGETS AT ONCE
// Two slots on both contexts, the second started while the first decodes. Their budgets run
// out in the same cycle, or up to three cycles apart, while the first slot still has jobs to
// decode, so CNT_BUDGET must count both slots. The case file gives each slot whole and under
// every budget stop the specification allows, and the records seen pick the stop.
localparam longint PairSpread = 3;  // largest distance between the two expiries, either way
localparam longint PairGap = 300;  // cycles from the first accepted start to the second

longint pair_start_edge;  // last accepted SLOT_START

always @(posedge clk) begin
  if (rst_n && psel && penable && pready && pwrite && paddr == RegSlotStart && pstrb[0] &&
      pwdata[0])
    pair_start_edge = cycle;
end

// A copy, so that relocating it leaves the case file slot as it was
function automatic slot_case pair_copy(input slot_case slot);
  slot_case copy;
  copy = new;
  copy.id = slot.id;
  copy.pkts = slot.pkts;
  copy.mems = slot.mems;
  copy.regs = slot.regs;
  copy.expects = slot.expects;
  copy.counts = slot.counts;
  copy.has_counts = slot.has_counts;
  copy.irq_status = slot.irq_status;
  copy.has_irq = slot.has_irq;
  return copy;
endfunction

function automatic void pair_stops(input string name, ref slot_case outcomes[$]);
  string prefix;
  prefix = {name, "_stop_"};
  foreach (cases[i])
    if (cases[i].id.len() > prefix.len() && cases[i].id.substr(0, prefix.len() - 1) == prefix)
      outcomes.push_back(cases[i]);
endfunction

function automatic logic [39:0] pair_base(input slot_case slot);
  return {slot.result_addr() [39:5], 5'd0};
endfunction

// Last write response in the slot's record window, taken before the check removes the writes
function automatic longint pair_last_response(input slot_case slot);
  longint latest;
  latest = -1;
  foreach (sb.writes[w])
    if (sb.writes[w].addr - pair_base(slot) < 40'(RecordRows * 32) && sb.writes[w].responded &&
        sb.writes[w].response_cycle > latest)
      latest = sb.writes[w].response_cycle;
  return latest;
endfunction

// Expected rows that some write of the slot's window carries
function automatic int pair_rows_matched(input slot_case slot, input slot_case outcome,
                                         input logic [7:0] slot_seq);
  int matched;
  matched = 0;
  foreach (outcome.expects[e]) begin
    record_t expected;
    record_t mask;
    bit hit;
    expected = outcome.expects[e].record;
    expected[RecSeqLsb+:8] = slot_seq;
    mask = outcome.expects[e].mask & ~RecCyclesMask | RecSeqMask;
    hit = 1'b0;
    foreach (sb.writes[w])
      if (sb.writes[w].addr == pair_base(slot) + 40'(32 * outcome.expects[e].entry) &&
          (sb.writes[w].record & mask) === (expected & mask))
        hit = 1'b1;
    matched += int'(hit);
  end
  return matched;
endfunction

// The outcome whose records were all written. With none, the nearest one, so that the
// record check names the rows that differ.
function automatic slot_case pair_pick(input slot_case slot, input slot_case outcomes[$],
                                       input logic [7:0] slot_seq, input string id);
  int best;
  int best_rows;
  best = 0;
  best_rows = -1;
  foreach (outcomes[o]) begin
    int rows;
    rows = pair_rows_matched(slot, outcomes[o], slot_seq);
    if (rows > best_rows) begin
      best = o;
      best_rows = rows;
    end
  end
  note(best_rows == outcomes[best].expects.size(), $sformatf(
       "%s: the records of %s match no outcome of the model, the nearest is %s with %0d of %0d rows",
       id, slot.id, outcomes[best].id, best_rows, outcomes[best].expects.size()));
  return outcomes[best];
endfunction

// One pair from cleared counters and causes. A zero budget runs both slots without one.
// The second budget is chosen from the accepted starts, so that its expiry lies spread cycles
// after the first one.
task automatic pair_run(input longint first_budget, input longint gap, input longint spread,
                        input bit swap, output longint first_length);
  slot_case first;
  slot_case second;
  slot_case first_outcomes[$];
  slot_case second_outcomes[$];
  slot_case first_pick;
  slot_case second_pick;
  logic [7:0] first_seq;
  longint second_budget;
  longint first_start;
  longint second_start;
  longint first_expiry;
  longint second_expiry;
  longint first_response;
  longint second_response;
  int counted;
  int after[CounterNum];
  logic [31:0] causes;
  logic [31:0] expected_causes;
  word_expect_t words[$];
  string id;

  first = pair_copy(named_case("pair_a"));
  second = pair_copy(named_case("pair_b"));
  if (swap) begin
    first.relocate(1'b1, 40'd0);
    second.relocate(1'b0, 40'd0);
  end
  if (first_budget == 0) begin
    first_outcomes.push_back(named_case("pair_a"));
    second_outcomes.push_back(named_case("pair_b"));
    second_budget = 0;
  end else begin
    pair_stops("pair_a", first_outcomes);
    pair_stops("pair_b", second_outcomes);
    second_budget = first_budget + spread - gap;
  end
  id = $sformatf("pair on halves %0d and %0d, budgets %0d and %0d, second start %0d cycles after the first",
                 first.half(), second.half(), first_budget, second_budget, gap);
  require(first_outcomes.size() > 0 && second_outcomes.size() > 0 && second_budget >= 0 &&
          second_budget < 64'h0100_0000, $sformatf("%s: no outcomes or no budget to place", id));

  // Counters and causes from zero
  for (int i = 0; i < CounterNum; i++) reg_write(counter_addr(counter_e'(i)), 32'd0);
  slots_done = 0;
  reg_expect(counter_addr(CNT_BUDGET), 32'd0, 32'hFFFF_FFFF, {id, ", CNT_BUDGET after its clear"});
  reg_write(RegIrqStatus, IrqMask);

  mem.clear();
  load_tables(first);
  load_tables(second);
  send_packets(first);
  send_packets(second);

  program_registers(first);
  reg_write(RegBudget, 32'(first_budget));
  pair_start_edge = -1;
  start_slot(1'b1, {id, ", first start"});
  first_seq = seq;
  first_start = pair_start_edge;

  // A write called at a falling edge completes at the third rising edge after it, which the
  // edge monitor records as the cycle count at the call plus two
  program_registers(second);
  reg_write(RegBudget, 32'(second_budget));
  @(negedge clk);
  require(first_start >= 0 && cycle + 2 <= first_start + gap, $sformatf(
          "%s: the second slot is programmed %0d cycles after the first start", id,
          cycle - first_start));
  while (cycle + 2 < first_start + gap) @(negedge clk);
  start_slot(1'b1, {id, ", second start"});
  second_start = pair_start_edge;
  note(second_start == first_start + gap, $sformatf(
       "%s: the second start was accepted %0d cycles after the first", id,
       second_start - first_start));

  slots_done = 2;
  wait_slots_done(slots_done, id);
  first_response = pair_last_response(first);
  second_response = pair_last_response(second);
  first_length = first_response - first_start;

  // A budget counts its slot when it runs out before the release decision, two cycles after
  // the edge of the slot's last write response
  first_expiry = first_start + first_budget;
  second_expiry = second_start + second_budget;
  counted = 0;
  if (first_budget != 0) counted += int'(first_expiry <= first_response + 1);
  if (second_budget != 0) counted += int'(second_expiry <= second_response + 1);
  if (first_budget != 0)
    note(first_expiry < first_response && second_expiry < first_response, $sformatf(
         "%s: the budgets run out %0d and %0d cycles after the first start, the first slot ends at %0d",
         id, first_budget, second_expiry - first_start, first_length));

  first_pick = pair_pick(first, first_outcomes, first_seq, id);
  second_pick = pair_pick(second, second_outcomes, seq, id);
  $display("budgetpair: budgets %0d and %0d, expiries %0d cycles apart, first slot as %s, second as %s",
           first_budget, second_budget, second_expiry - first_expiry, first_pick.id,
           second_pick.id);
  sb.check_slot({id, ", first slot"}, first.result_addr(), first_pick.expects, first_seq);
  cover_outcomes();
  sb.check_slot({id, ", second slot"}, second.result_addr(), second_pick.expects, seq);
  cover_outcomes();
  sb.check_leftover(id);
  expect_words(first_pick.expects, first_seq, words);
  expect_words(second_pick.expects, seq, words);
  check_status_words(id, words);

  // Causes and counters of both slots, CNT_BUDGET and BUDGET by the rule above
  note(first_pick.has_irq && second_pick.has_irq && first_pick.has_counts &&
       second_pick.has_counts, $sformatf("%s: the case file gives no counts or causes", id));
  expected_causes = first_pick.irq_status | second_pick.irq_status;
  expected_causes[IrqBudget] = counted > 0;
  reg_read(RegIrqStatus, causes);
  note((causes & IrqMask) == expected_causes, $sformatf(
       "%s, expiries %0d cycles apart: IRQ_STATUS %h, expected %h", id,
       second_expiry - first_expiry, causes & IrqMask, expected_causes));
  counters_read(after);
  note(after[CNT_BUDGET] == counted, $sformatf(
       "%s, expiries %0d cycles apart: CNT_BUDGET %0d, expected %0d", id,
       second_expiry - first_expiry, after[CNT_BUDGET], counted));
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    counter = counter_e'(i);
    if (counter == CNT_BUDGET) continue;
    note(after[i] == first_pick.counts[i] + second_pick.counts[i], $sformatf(
         "%s: %s %0d, the model expects %0d", id, counter.name(), after[i],
         first_pick.counts[i] + second_pick.counts[i]));
  end
  reg_write(RegIrqStatus, IrqMask);
endtask

task automatic test_budgetpair();
  longint length;
  longint unused;
  longint budgets[$];
  read_cases(2);
  if (named_case("pair_a") == null || named_case("pair_b") == null) return;
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 0, 100, 0);
  mem.clear_stalls();

  // Twice without budgets, so the second run finds the codes in the construction cache as
  // every later pair does
  for (int pass = 0; pass < 2; pass++) pair_run(0, PairGap, 0, 1'b0, length);
  $display("budgetpair: the first slot gets its last write response %0d cycles after its start",
           length);

  // From 700 cycles, early in the first slot, to three quarters of its length
  budgets = '{700, 850, 1000, length / 2, length * 3 / 4};
  foreach (budgets[b])
  for (longint spread = -PairSpread; spread <= PairSpread; spread++)
  pair_run(budgets[b], PairGap, spread, 1'b0, unused);

  // The first slot on half 1, and the second start later
  for (longint spread = -PairSpread; spread <= PairSpread; spread++)
  pair_run(length / 3, length / 6, spread, 1'b1, unused);
endtask
