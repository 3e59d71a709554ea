// STATUS FIFO HEAD
// Every status word read must be the next one in the order of the write responses that pushed
// it, with the fields of the model's record, and STATUS[15:8] must agree with the words pushed
// and read. Pops meet pushes in every order, with wait states, on a full FIFO and at reset.
localparam int FifoSweepLatency = 20;  // write response latency of the sweep slots
localparam int FifoSweepGaps = 36;  // pop gaps from the record's write address, 0 and up
localparam int FifoFullGapMin = 14;
localparam int FifoFullGapMax = 30;
localparam longint FifoStreamCycles = 300_000;  // limit of one run of pops
localparam longint FifoQuiet = 16;  // from the last write response to an empty read that ends a run

logic [39:0] fifo_open_writes[$];  // write addresses awaiting their response
logic [39:0] fifo_responses[$];  // record addresses in write response order
logic [31:0] fifo_word_at[logic [39:0]];  // expected status word by record address
int fifo_next;  // index into fifo_responses of the word expected at the head
int fifo_popped;  // valid words read since the books were cleared
int fifo_skipped;  // words passed over because the FIFO was full
bit fifo_may_drop;  // the FIFO can be full, so a word can be missing
longint fifo_address_edge;  // last write address handshake
longint fifo_response_edge;  // last write response
longint fifo_pop_edge;  // last STATUS_POP read completed
int fifo_mark;  // index of a word whose read is timed
longint fifo_mark_edge;  // edge that completed the read of that word

always @(posedge clk) begin
  if (!rst_n) fifo_open_writes.delete();
  else begin
    if (m_axi_awvalid && m_axi_awready) begin
      fifo_open_writes.push_back(m_axi_awaddr);
      fifo_address_edge = cycle;
    end
    if (m_axi_bvalid && m_axi_bready && fifo_open_writes.size() > 0) begin
      fifo_responses.push_back(fifo_open_writes.pop_front());
      fifo_response_edge = cycle;
    end
    if (psel && penable && pready && !pwrite && paddr == RegStatusPop) fifo_pop_edge = cycle;
  end
end

function automatic logic [31:0] status_word(record_t record, logic [7:0] slot_seq);
  logic [31:0] word;
  word = '0;
  word[5:0] = rec_entry(record);
  word[9:6] = rec_status(record);
  word[12:10] = rec_rnti_idx(record);
  word[13] = rec_pbch(record);
  word[14] = rec_uci(record);
  word[23:16] = slot_seq;
  word[31] = 1'b1;
  return word;
endfunction

function automatic void fifo_books_clear();
  fifo_mark = -1;
  fifo_responses.delete();
  fifo_next = 0;
  fifo_popped = 0;
  fifo_skipped = 0;
  fifo_may_drop = 1'b0;
endfunction

// Record fields that a status word carries
localparam record_t WordFields = (record_t'(4'hF) << RecStatusLsb) | (record_t'(3'h7) <<
    RecRntiIdxLsb) | (record_t'(6'h3F) << RecEntryLsb) | (record_t'(1'b1) << RecPbchBit) |
    (record_t'(1'b1) << RecUciBit);

// The words that the slot's records will push, by record address
function automatic void fifo_expect_records(input logic [39:0] result_addr,
                                            input case_expect_t expects[$],
                                            input logic [7:0] slot_seq);
  foreach (expects[e]) begin
    logic [39:0] addr;
    addr = {result_addr[39:5], 5'd0} + 40'(32 * expects[e].entry);
    require((expects[e].mask & WordFields) == WordFields, $sformatf(
            "row %0d: the expected record leaves status word fields open", expects[e].entry));
    fifo_word_at[addr] = status_word(expects[e].record, slot_seq);
  end
endfunction

// One word read from STATUS_POP, against the head of the response order
function automatic void fifo_take(input logic [31:0] word, input string what);
  if (!word[31]) begin
    note(word == 0, $sformatf("%s: empty STATUS_POP reads %h", what, word));
    return;
  end
  while (fifo_may_drop && fifo_next < fifo_responses.size() &&
         fifo_word_at.exists(fifo_responses[fifo_next]) &&
         fifo_word_at[fifo_responses[fifo_next]] != word) begin
    fifo_next++;
    fifo_skipped++;
  end
  if (fifo_next >= fifo_responses.size()) begin
    note(0, $sformatf("%s: status word %h read, %0d words expected and %0d read", what, word,
                      fifo_responses.size(), fifo_popped));
    return;
  end
  if (!fifo_word_at.exists(fifo_responses[fifo_next])) begin
    note(0, $sformatf("%s: write response for %h, which is no expected record", what,
                      fifo_responses[fifo_next]));
    fifo_next++;
    return;
  end
  note(word === fifo_word_at[fifo_responses[fifo_next]], $sformatf(
       "%s: status word %0d reads %h, expected %h (record at %h)", what, fifo_next, word,
       fifo_word_at[fifo_responses[fifo_next]], fifo_responses[fifo_next]));
  if (fifo_next == fifo_mark) fifo_mark_edge = fifo_pop_edge;
  fifo_next++;
  fifo_popped++;
endfunction

task automatic fifo_pop(input string what, output logic [31:0] word);
  reg_read(RegStatusPop, word);
  fifo_take(word, what);
endtask

// Pops until the FIFO reads empty. Every word pushed must have been read by then, apart from
// words dropped on a full FIFO.
task automatic fifo_drain(input string what);
  logic [31:0] word;
  for (int pops = 0; pops <= StatusFifoDepth + 2; pops++) begin
    fifo_pop(what, word);
    if (!word[31]) break;
  end
  if (fifo_may_drop) begin
    fifo_skipped += fifo_responses.size() - fifo_next;
    fifo_next = fifo_responses.size();
  end
  note(fifo_next == fifo_responses.size(), $sformatf(
       "%s: FIFO read empty with %0d of %0d words read", what, fifo_next, fifo_responses.size()));
endtask

// STATUS[15:8] once the block is quiet: words pushed less words read and dropped
task automatic fifo_level_expect(input string what, input int dropped = 0);
  logic [31:0] status;
  int expected;
  repeat (16) @(posedge clk);
  expected = fifo_responses.size() - fifo_popped - dropped;
  reg_read(RegStatus, status);
  note(int'(status[15:8]) == expected, $sformatf(
       "%s: status FIFO level %0d, expected %0d (%0d pushed, %0d read, %0d dropped)", what,
       status[15:8], expected, fifo_responses.size(), fifo_popped, dropped));
endtask

// A run of pops ends with an empty read once every expected write response is in and quiet
function automatic bit fifo_run_over(input logic [31:0] word, input int words_expected);
  return !word[31] && fifo_responses.size() >= words_expected &&
      fifo_pop_edge > fifo_response_edge + FifoQuiet;
endfunction

// STATUS and STATUS_POP in turns, back to back. A STATUS read that shows a word makes the next
// pop valid. The level plus the words read can only grow, and never past the write responses
// seen, because no word is dropped here.
task automatic fifo_paired_pops(input int words_expected, input string what);
  int last_total;
  longint started;
  logic [31:0] word;
  last_total = fifo_popped;
  started = cycle;
  do begin
    logic [31:0] status;
    int total;
    reg_read(RegStatus, status);
    total = int'(status[15:8]) + fifo_popped;
    note(total >= last_total && total <= fifo_responses.size(), $sformatf(
         "%s: level %0d with %0d words read, %0d before, %0d write responses", what,
         status[15:8], fifo_popped, last_total, fifo_responses.size()));
    last_total = total;
    fifo_pop(what, word);
    if (status[15:8] != 0)
      note(word[31], $sformatf("%s: STATUS showed %0d words, the pop right after read empty", what,
                               status[15:8]));
  end while (!fifo_run_over(word, words_expected) && cycle - started < FifoStreamCycles);
  note(fifo_run_over(word, words_expected), $sformatf(
       "%s: %0d write responses and %0d words read after %0d cycles, expected %0d", what,
       fifo_responses.size(), fifo_popped, cycle - started, words_expected));
endtask

// Back-to-back pops until every expected word is in and the FIFO reads empty
task automatic fifo_pop_stream(input int words_expected, input string what);
  longint started;
  logic [31:0] word;
  started = cycle;
  do fifo_pop(what, word);
  while (!fifo_run_over(word, words_expected) && cycle - started < FifoStreamCycles);
  note(fifo_run_over(word, words_expected), $sformatf(
       "%s: %0d write responses and %0d words read after %0d cycles, expected %0d", what,
       fifo_responses.size(), fifo_popped, cycle - started, words_expected));
endtask

// SLOTS
typedef struct {
  string id;
  logic [39:0] result_addr;
  case_expect_t expects[$];
  logic [7:0] seq;
} fifo_slot_t;

// A self-made slot of invalid entries, started at once
task automatic fifo_plan_start(input int entries, input int first_rule, input int window,
                               input bit half, output fifo_slot_t started);
  entry_plan_t plan[$];
  plan_registers();
  for (int i = 0; i < entries; i++) plan.push_back(invalid_entry(first_rule + i));
  started.id = $sformatf("%0d invalid entries at window %0d", entries, window);
  started.result_addr = ScratchResult + 40'(window * 'h1000);
  program_plan(plan, ScratchTable + 40'(window * 'h1000), started.result_addr, entries, half,
               1'b1, started.expects);
  started.seq = seq;
  fifo_expect_records(started.result_addr, started.expects, seq);
endtask

// A case slot, started at once
task automatic fifo_case_start(input slot_case slot, output fifo_slot_t started);
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  started.id = slot.id;
  started.result_addr = slot.result_addr();
  started.expects = slot.expects;
  started.seq = seq;
  fifo_expect_records(started.result_addr, started.expects, seq);
endtask

// Slots pending together, checked once all have ended
task automatic fifo_slots_done(input fifo_slot_t started[$]);
  slots_done += started.size();
  wait_slots_done(slots_done, started[0].id);
  foreach (started[i]) begin
    sb.check_slot(started[i].id, started[i].result_addr, started[i].expects, started[i].seq);
    cover_outcomes();
  end
  sb.check_leftover(started[0].id);
endtask

task automatic fifo_slot_done(input fifo_slot_t started);
  fifo_slot_t list[$];
  list.push_back(started);
  fifo_slots_done(list);
endtask

task automatic fifo_clear_causes();
  reg_write(RegIrqStatus, IrqMask);
  reg_write(counter_addr(CNT_FIFO_OVERFLOW), 32'd0);
endtask

// Two slots of 64 invalid entries, 128 words. Returns with the FIFO full and nothing read.
task automatic fifo_fill(input string what);
  fifo_slot_t started;
  for (int fill = 0; fill < 2; fill++) begin
    fifo_plan_start(64, 64 * fill, fill, 1'(fill), started);
    fifo_slot_done(started);
  end
  fifo_level_expect({what, ": FIFO filled"});
endtask

// PUSH INTO AN EMPTY FIFO, AND THE LAST WORD POPPED AS ONE IS PUSHED
// The pop moves a cycle at a time from the record's write address across its push, and pops
// follow back to back, or with a STATUS read before each. held words are in the FIFO first.
task automatic fifo_sweep(input int held, input bit paired, input string what);
  bit first_valid[$];
  longint meet_offsets[$];  // completion of the read of the last held word, from the response
  int crossings;
  int first_word_gap;
  for (int gap = 0; gap < FifoSweepGaps; gap++) begin
    fifo_slot_t started;
    fifo_slot_t earlier;
    logic [31:0] word;
    logic error;
    string id;
    id = $sformatf("%s, pop %0d cycles after the write address", what, gap);
    fifo_books_clear();
    mem.set_profile(0, 0, 100, 0);
    if (held > 0) begin
      fifo_plan_start(held, gap, 2, 1'b0, earlier);
      fifo_slot_done(earlier);
    end
    fifo_mark = held - 1;
    mem.set_profile(FifoSweepLatency, FifoSweepLatency, 100, 0);
    fifo_address_edge = -1;
    fifo_plan_start(1, gap + 5, 3, 1'b1, started);
    while (fifo_address_edge < 0) @(posedge clk);
    apb.transfer(1'b0, RegStatusPop, '0, '0, gap, word, error);
    require(!error, $sformatf("%s: STATUS_POP pslverr", id));
    fifo_take(word, id);
    first_valid.push_back(word[31]);
    if (held == 0 && word[31])
      note(fifo_pop_edge > fifo_response_edge, $sformatf(
           "%s: the word was read %0d cycles before its write response", id,
           fifo_response_edge - fifo_pop_edge));
    if (paired) fifo_paired_pops(held + 1, id);
    else fifo_pop_stream(held + 1, id);
    if (held > 0) meet_offsets.push_back(fifo_mark_edge - fifo_response_edge);
    fifo_slot_done(started);
    fifo_drain(id);
    fifo_level_expect(id);
    note(fifo_popped == held + 1, $sformatf("%s: %0d words read, expected %0d", id, fifo_popped,
                                            held + 1));
  end
  mem.set_profile(0, 0, 100, 0);
  if (held == 0) begin
    crossings = 0;
    first_word_gap = -1;
    for (int i = 1; i < first_valid.size(); i++) begin
      crossings += int'(first_valid[i] != first_valid[i-1]);
      if (first_valid[i] && !first_valid[i-1]) first_word_gap = i;
    end
    note(!first_valid[0] && first_valid[first_valid.size()-1] && crossings == 1, $sformatf(
         "%s: first pop valid %p, expected empty then the word with one crossing", what,
         first_valid));
    $display("statusfifo: %s: the first pop reads the word from a gap of %0d cycles on", what,
             first_word_gap);
  end else begin
    longint earliest;
    longint latest;
    earliest = meet_offsets[0];
    latest = meet_offsets[0];
    foreach (meet_offsets[i]) begin
      if (meet_offsets[i] < earliest) earliest = meet_offsets[i];
      if (meet_offsets[i] > latest) latest = meet_offsets[i];
    end
    $display("statusfifo: %s: the last held word is read from %0d to %0d cycles after the new word's write response",
             what, earliest, latest);
  end
  reg_write(RegIrqStatus, IrqMask);
endtask

// BACK-TO-BACK POPS WITH PUSHES BETWEEN
task automatic fifo_streams(input slot_case mixed, input slot_case wide);
  fifo_slot_t started;
  fifo_slot_t both[$];
  string what;

  // Case slots on a memory with random latency, popped back to back from the start
  for (int pick = 0; pick < 2; pick++) begin
    slot_case slot;
    slot = pick == 0 ? mixed : wide;
    what = $sformatf("back-to-back pops during slot %s", slot.id);
    $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
    fifo_books_clear();
    mem.clear();
    mem.set_profile(0, 40, 70, 30);
    fifo_case_start(slot, started);
    fifo_pop_stream(slot.expects.size(), what);
    fifo_slot_done(started);
    fifo_drain(what);
    fifo_level_expect(what);
  end

  // 64 invalid entries and a case slot pending together, STATUS and STATUS_POP in turns
  what = "STATUS and STATUS_POP in turns during two slots";
  $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
  fifo_books_clear();
  mem.clear();
  mem.set_profile(0, 30, 80, 20);
  fifo_plan_start(64, 7, 4, 1'b1, started);
  both.push_back(started);
  fifo_case_start(mixed, started);
  both.push_back(started);
  fifo_paired_pops(64 + mixed.expects.size(), what);
  fifo_slots_done(both);
  fifo_drain(what);
  fifo_level_expect(what);
  mem.set_profile(0, 0, 100, 0);
  reg_write(RegIrqStatus, IrqMask);
endtask

// POPS WITH WAIT STATES
// A pop that waits out Q_STOPPED is performed once, when the block runs again, and returns the
// head as it stood in the cycle before its completing access phase
task automatic fifo_wait_states(input slot_case wide);
  q_outcome_e outcome;
  fifo_slot_t started;
  logic [31:0] word;
  logic error;
  bit ok;
  bit drain_over;
  int waited_runs;
  int waited_gaps[$];
  int stop_cycles;
  string what;
  reg_write(RegCtrl, 32'd0);

  // Accepted while idle with words held, the pop presented while stopped
  for (int stopped_clock = 0; stopped_clock < 2; stopped_clock++) begin
    int raise;
    int wakes_before;
    what = stopped_clock != 0 ? "pop presented with clk stopped" : "pop presented while stopped";
    $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
    fifo_books_clear();
    fifo_plan_start(5, 11, 5, 1'b0, started);
    fifo_slot_done(started);
    fifo_level_expect(what);
    raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
    if (stopped_clock != 0) begin
      qwake_stop(what);
      wakes_before = qch.wakes;
      apb.setup(1'b0, RegStatusPop, '0, '0);
      fork
        begin
          @(negedge clk);
          apb.access(word, error);
        end
      join_none
      qwake_hold(QwakeStep, 1'b0, what);
      qch.wake_on_active = 1'b1;
      qwake_await(wakes_before, what);
      while (psel) @(posedge clk);
      @(negedge clk);
    end else begin
      quiet_qactive(what);
      qch.request(4000, outcome);
      note(outcome == Q_ACCEPTED, $sformatf("%s: idle request was %s", what, outcome.name()));
      fork
        apb.transfer(1'b0, RegStatusPop, '0, '0, 0, word, error);
        begin
          repeat (raise) @(posedge clk);
          qch.release_request(4000, ok);
        end
      join
      note(apb.wait_states >= raise, $sformatf("%s: %0d wait states, qreq_n raised after %0d",
                                               what, apb.wait_states, raise));
    end
    note(!error && !apb.aborted && qaccept_n, $sformatf(
         "%s: pslverr %b, aborted %b, qaccept_n %b", what, error, apb.aborted, qaccept_n));
    fifo_take(word, what);
    note(word[31], $sformatf("%s: the pop read %h with five words held", what, word));
    fifo_level_expect({what, ", one word read"});
    fifo_drain(what);
    fifo_level_expect(what);
  end

  // A drain that waits for the write response of one record, with the FIFO empty before it.
  // A pop moves a cycle at a time across the acceptance. One that meets Q_STOPPED waits until
  // the return to run and must then read the word, which the drain pushed before it accepted.
  $display("cycle %0d, %0d passed: pops swept across the acceptance of a drain", cycle,
           passed + sb.passed);
  waited_runs = 0;
  stop_cycles = $urandom_range(ResetRaiseMax, ResetRaiseMin);
  for (int gap = 0; gap < FifoSweepGaps; gap++) begin
    what = $sformatf("pop %0d cycles after the write address of a record that a drain waits for",
                     gap);
    fifo_books_clear();
    mem.set_profile(FifoSweepLatency, FifoSweepLatency, 100, 0);
    fifo_address_edge = -1;
    fifo_plan_start(1, gap, 14, 1'(gap), started);
    while (fifo_address_edge < 0) @(posedge clk);
    drain_over = 1'b0;
    fork
      begin
        qch.request(4000, outcome);
        note(outcome == Q_ACCEPTED, $sformatf("%s: request was %s", what, outcome.name()));
        repeat (stop_cycles) @(posedge clk);
        qch.release_request(4000, ok);
        drain_over = 1'b1;
      end
    join_none
    apb.transfer(1'b0, RegStatusPop, '0, '0, gap, word, error);
    note(!error && !apb.aborted, $sformatf("%s: pslverr %b, aborted %b", what, error,
                                           apb.aborted));
    fifo_take(word, what);
    if (apb.wait_states > 0) begin
      waited_runs++;
      waited_gaps.push_back(gap);
      note(word[31], $sformatf("%s: waited %0d cycles in Q_STOPPED and read %h", what,
                               apb.wait_states, word));
    end
    wait (drain_over);
    fifo_pop_stream(1, what);
    fifo_slot_done(started);
    fifo_drain(what);
    fifo_level_expect(what);
  end
  note(waited_runs > 0 && waited_runs < FifoSweepGaps, $sformatf(
       "pops across the acceptance of a drain: %0d of %0d waited, expected some", waited_runs,
       FifoSweepGaps));
  $display("statusfifo: pops across the acceptance of a drain: pops at gaps %p waited in Q_STOPPED",
           waited_gaps);
  mem.set_profile(0, 0, 100, 0);

  // A drain during a slot while pops run back to back: pops in the drain meet the pushes of
  // the records it finishes, and the pop that meets the acceptance waits
  what = "pops back to back through a drain";
  $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
  fifo_books_clear();
  mem.clear();
  mem.set_profile(0, 10, 90, 10);
  fifo_case_start(wide, started);
  drain_over = 1'b0;
  fork
    begin
      repeat ($urandom_range(1000, 300)) @(posedge clk);
      qch.request(40_000, outcome);
      note(outcome == Q_ACCEPTED, $sformatf("%s: request in the slot was %s", what,
                                            outcome.name()));
      $display("statusfifo: %s: accepted at cycle %0d after %0d of %0d write responses", what,
               cycle, fifo_responses.size(), wide.expects.size());
      repeat ($urandom_range(ResetRaiseMax, ResetRaiseMin)) @(posedge clk);
      qch.release_request(4000, ok);
      note(ok, $sformatf("%s: no return to run", what));
      drain_over = 1'b1;
    end
  join_none
  fifo_pop_stream(wide.expects.size(), what);
  wait (drain_over);
  fifo_slot_done(started);
  fifo_drain(what);
  fifo_level_expect(what);
  mem.set_profile(0, 0, 100, 0);
  reg_write(RegIrqStatus, IrqMask);
endtask

// FULL AND OVERFLOWING
task automatic fifo_full(input slot_case mixed);
  fifo_slot_t started;
  logic [31:0] word;
  logic [31:0] causes;
  int overflow;
  int overflow_at[$];
  int crossings;
  string what;
  mem.set_profile(0, 0, 100, 0);

  // Full, then every word of a slot dropped
  what = "full FIFO, a slot's words dropped";
  $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
  fifo_books_clear();
  fifo_clear_causes();
  fifo_fill(what);
  fifo_may_drop = 1'b1;
  mem.clear();
  fifo_case_start(mixed, started);
  fifo_slot_done(started);
  counter_read(CNT_FIFO_OVERFLOW, overflow);
  note(overflow == mixed.expects.size(), $sformatf(
       "%s: CNT_FIFO_OVERFLOW %0d, expected %0d", what, overflow, mixed.expects.size()));
  reg_read(RegIrqStatus, causes);
  note(causes[IrqFifoOverflow], $sformatf("%s: IRQ_STATUS %h lacks FIFO_OVERFLOW", what, causes));
  fifo_level_expect(what, overflow);
  for (int i = 0; i < StatusFifoDepth; i++) fifo_pop(what, word);
  note(fifo_next == StatusFifoDepth && fifo_skipped == 0, $sformatf(
       "%s: %0d fill words read with %0d passed over, expected %0d and 0", what, fifo_next,
       fifo_skipped, StatusFifoDepth));
  fifo_drain(what);
  note(fifo_skipped == overflow, $sformatf("%s: %0d words missing, %0d counted", what,
                                           fifo_skipped, overflow));
  fifo_level_expect(what, overflow);

  // 127 words and two records: the first fills the FIFO and the second is dropped
  what = "127 words and two records";
  $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
  fifo_books_clear();
  fifo_clear_causes();
  fifo_fill(what);
  fifo_pop(what, word);
  fifo_level_expect({what, ", one read"});
  fifo_plan_start(2, 21, 6, 1'b0, started);
  fifo_slot_done(started);
  counter_read(CNT_FIFO_OVERFLOW, overflow);
  note(overflow == 1, $sformatf("%s: CNT_FIFO_OVERFLOW %0d, expected 1", what, overflow));
  fifo_level_expect(what, 1);
  fifo_responses.delete(fifo_responses.size() - 1);
  fifo_drain(what);
  fifo_level_expect(what);

  // Full, with pops back to back while 64 records push
  what = "full FIFO popped back to back during a slot";
  $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
  fifo_books_clear();
  fifo_clear_causes();
  fifo_fill(what);
  fifo_may_drop = 1'b1;
  mem.set_profile(0, 6, 100, 0);
  fifo_plan_start(64, 30, 7, 1'b0, started);
  fifo_pop_stream(StatusFifoDepth + 64, what);
  fifo_slot_done(started);
  fifo_drain(what);
  counter_read(CNT_FIFO_OVERFLOW, overflow);
  note(fifo_skipped == overflow && fifo_popped + overflow == StatusFifoDepth + 64, $sformatf(
       "%s: %0d read, %0d missing, %0d counted, expected %0d in all", what, fifo_popped,
       fifo_skipped, overflow, StatusFifoDepth + 64));
  fifo_level_expect(what, overflow);
  mem.set_profile(0, 0, 100, 0);

  // Full, one pop moved a cycle at a time across the push of one more word. A pop that
  // completes by the response edge leaves room for the word.
  $display("cycle %0d, %0d passed: full FIFO, a pop swept across a push", cycle,
           passed + sb.passed);
  overflow_at.delete();
  for (int gap = FifoFullGapMin; gap <= FifoFullGapMax; gap++) begin
    logic error;
    what = $sformatf("full FIFO, pop %0d cycles after the write address of one more record", gap);
    fifo_books_clear();
    fifo_clear_causes();
    fifo_fill(what);
    fifo_may_drop = 1'b1;
    mem.set_profile(FifoSweepLatency, FifoSweepLatency, 100, 0);
    fifo_address_edge = -1;
    fifo_plan_start(1, gap, 8, 1'b1, started);
    while (fifo_address_edge < 0) @(posedge clk);
    apb.transfer(1'b0, RegStatusPop, '0, '0, gap, word, error);
    fifo_take(word, what);
    fifo_slot_done(started);
    mem.set_profile(0, 0, 100, 0);
    counter_read(CNT_FIFO_OVERFLOW, overflow);
    note(overflow <= int'(fifo_pop_edge > fifo_response_edge), $sformatf(
         "%s: pop %0d cycles after the write response, %0d dropped", what,
         fifo_pop_edge - fifo_response_edge, overflow));
    overflow_at.push_back(overflow);
    fifo_level_expect(what, overflow);
    fifo_drain(what);
    note(fifo_skipped == overflow && fifo_popped + overflow == StatusFifoDepth + 1, $sformatf(
         "%s: %0d read, %0d missing, %0d counted", what, fifo_popped, fifo_skipped, overflow));
  end
  crossings = 0;
  for (int i = 1; i < overflow_at.size(); i++)
    crossings += int'(overflow_at[i] != overflow_at[i-1]);
  note(overflow_at[0] == 0 && overflow_at[overflow_at.size()-1] == 1 && crossings == 1,
       $sformatf("pop moved across a push to a full FIFO: overflow %p, expected 0 then 1 with one crossing",
                 overflow_at));
  $display("statusfifo: full FIFO, words dropped with the pop at gaps %0d to %0d: %p",
           FifoFullGapMin, FifoFullGapMax, overflow_at);
  fifo_clear_causes();
endtask

// RESET WITH WORDS IN THE FIFO
task automatic fifo_reset(input slot_case single);
  fifo_slot_t started;
  fifo_slot_t both[$];
  logic [31:0] word;
  for (int variant = 0; variant < 6; variant++) begin
    int edges;
    bit qreq_low;
    int raise;
    int held;
    string what;
    edges = variant % 3 == 0 ? 1 : variant % 3 == 1 ? 2 : ResetManyEdges;
    qreq_low = variant >= 3;
    raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
    held = variant == 2 ? StatusFifoDepth : variant % 2 == 0 ? 1 : 70;
    if (held == 1) what = {"one word, then a ", reset_kind(edges, qreq_low, raise)};
    else what = $sformatf("%0d words, then a %s", held, reset_kind(edges, qreq_low, raise));
    $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
    fifo_books_clear();
    mem.set_profile(0, 0, 100, 0);
    if (held == StatusFifoDepth) fifo_fill(what);
    else begin
      fifo_plan_start(held > 64 ? 64 : held, 3, 9, 1'b0, started);
      fifo_slot_done(started);
      if (held > 64) begin
        fifo_plan_start(held - 64, 9, 10, 1'b1, started);
        fifo_slot_done(started);
      end
      fifo_level_expect(what);
    end
    reset_apply(edges, qreq_low);
    reset_first_access(1'b0, RegStatusPop, '0, qreq_low, raise, what, word);
    note(word == 0, $sformatf("%s: first STATUS_POP after reset reads %h", what, word));
    reg_expect(RegStatus, 32'd0, '1, {what, ", STATUS after reset"});
    reg_expect(RegStatusPop, 32'd0, '1, {what, ", second STATUS_POP after reset"});

    // Only the words of slots after reset come out
    fifo_books_clear();
    mem.clear();
    both.delete();
    fifo_case_start(single, started);
    both.push_back(started);
    fifo_plan_start(3, 40, 11, 1'b0, started);
    both.push_back(started);
    fifo_pop_stream(single.expects.size() + 3, what);
    fifo_slots_done(both);
    fifo_drain(what);
    fifo_level_expect(what);
    reg_write(RegIrqStatus, IrqMask);
  end

  // A one-edge reset moved a cycle at a time across the push of a word, three words held
  $display("cycle %0d, %0d passed: one-edge reset swept across a push", cycle,
           passed + sb.passed);
  for (int gap = FifoFullGapMin; gap <= FifoFullGapMax; gap++) begin
    string what;
    what = $sformatf("three words, a one-edge reset %0d cycles after a write address", gap);
    fifo_books_clear();
    mem.set_profile(0, 0, 100, 0);
    fifo_plan_start(3, gap, 12, 1'b0, started);
    fifo_slot_done(started);
    mem.set_profile(FifoSweepLatency, FifoSweepLatency, 100, 0);
    fifo_address_edge = -1;
    fifo_plan_start(1, gap + 1, 13, 1'b1, started);
    while (fifo_address_edge < 0) @(posedge clk);
    repeat (gap) @(posedge clk);
    reset_apply(1, 1'b0);
    reset_first_access(1'b0, RegStatus, '0, 1'b0, 0, what, word);
    note(word == 0, $sformatf("%s: STATUS %h after reset", what, word));
    fifo_books_clear();
    reg_expect(RegStatusPop, 32'd0, '1, {what, ", STATUS_POP after reset"});
  end
endtask

// The body runs inside the check, because an early return here makes the generated C++ jump
// over the scope that the Q-channel forks set up, which the compiler refuses
task automatic test_statusfifo();
  slot_case single;
  slot_case mixed;
  slot_case wide;
  read_cases(6);
  single = named_case("slow_al2");
  mixed = named_case("slow_mixed");
  wide = named_case("slow_al16");
  if (single != null && mixed != null && wide != null) begin
    apb.max_gap = 0;
    axis.gap_percent = 0;
    mem.set_profile(0, 0, 100, 0);
    $display("cycle %0d, %0d passed: push into an empty FIFO", cycle, passed + sb.passed);
    fifo_sweep(0, 1'b0, "push into an empty FIFO");
    $display("cycle %0d, %0d passed: push into an empty FIFO, STATUS before each pop", cycle,
             passed + sb.passed);
    fifo_sweep(0, 1'b1, "push into an empty FIFO, STATUS before each pop");
    $display("cycle %0d, %0d passed: last word popped as one is pushed", cycle, passed + sb.passed);
    fifo_sweep(1, 1'b0, "one word held");
    $display("cycle %0d, %0d passed: one word held, STATUS before each pop", cycle,
             passed + sb.passed);
    fifo_sweep(1, 1'b1, "one word held, STATUS before each pop");
    $display("cycle %0d, %0d passed: two words held", cycle, passed + sb.passed);
    fifo_sweep(2, 1'b0, "two words held");
    fifo_streams(mixed, wide);
    fifo_wait_states(wide);
    fifo_full(mixed);
    fifo_reset(single);
  end
endtask
