// ESCALATION SETTINGS ACROSS SLOTS
// The case file holds one table three times: esc_high escalates every job, esc_low none, and
// esc_off has the high thresholds with escalation disabled. Each slot must decide on its own
// settings whatever the other context holds, so every record and count comes from the model.
localparam int EscBeforeRecord = 16;  // second starts ahead of the first slot's last record
localparam int EscBeforeEnd = 8;  // second starts ahead of the first slot's end
localparam int EscAfterEnd = 4;

longint esc_aw_cycle[logic [39:0]];  // write address handshake of each record
longint esc_start_edge;
bit esc_armed;

always @(posedge clk) begin
  if (rst_n && esc_armed) begin
    if (m_axi_awvalid && m_axi_awready) esc_aw_cycle[m_axi_awaddr] = cycle;
    if (psel && penable && pready && pwrite && paddr == RegSlotStart && pstrb[0] && pwdata[0])
      esc_start_edge = cycle;
  end
end

// A copy, so that relocating it leaves the case file slot as it was
function automatic slot_case esc_case(input string id);
  slot_case copy;
  copy = new;
  foreach (cases[i]) begin
    if (cases[i].id != id) continue;
    copy.id = id;
    copy.pkts = cases[i].pkts;
    copy.mems = cases[i].mems;
    copy.regs = cases[i].regs;
    copy.expects = cases[i].expects;
    copy.counts = cases[i].counts;
    copy.has_counts = cases[i].has_counts;
    return copy;
  end
  note(0, $sformatf("escslots: slot %s is not in the case file", id));
  return esc_case(cases[0].id);
endfunction

function automatic logic [39:0] record_addr(input slot_case slot, input int entry);
  return {slot.result_addr() [39:5], 5'd0} + 40'(32 * entry);
endfunction

// First entry of the last job in decode order, which has the lowest AL
function automatic int last_job_entry(input slot_case slot);
  int pick;
  logic [2:0] pick_al;
  pick = -1;
  foreach (slot.expects[e]) begin
    logic [127:0] beat;
    desc_fields_t desc;
    int entry;
    entry = slot.expects[e].entry;
    void'(slot.find_mem({slot.table_addr() [39:4], 4'd0} + 40'(16 * entry), beat));
    desc = unpack_desc(beat);
    if (pick < 0 || desc.al < pick_al) begin
      pick = entry;
      pick_al = desc.al;
    end
  end
  return pick;
endfunction

// Next-slot writes that would flip every decision of the slots already started
task automatic stale_settings(input slot_case slot);
  foreach (slot.regs[i])
    if (slot.regs[i].offset == RegSlotCfg ||
        slot.regs[i].offset inside {[RegEscThreshold : RegEscThreshold + 12'h010]})
      reg_write(slot.regs[i].offset, slot.regs[i].value);
endtask

task automatic esc_place(input slot_case first, input slot_case second);
  first.relocate(1'b0, 40'd0);
  second.relocate(1'b1, RelocateStep);
  mem.clear();
  load_tables(first);
  load_tables(second);
  send_packets(first);
  send_packets(second);
endtask

task automatic esc_wait(input string id);
  slots_done += 2;
  wait_slots_done(slots_done, id);
endtask

task automatic esc_check(input string id, input slot_case first, input logic [7:0] first_seq,
                         input slot_case second);
  word_expect_t words[$];
  sb.check_slot({id, ", ", first.id}, first.result_addr(), first.expects, first_seq);
  cover_slot(first);
  sb.check_slot({id, ", ", second.id}, second.result_addr(), second.expects, seq);
  cover_slot(second);
  sb.check_leftover(id);
  expect_words(first.expects, first_seq, words);
  expect_words(second.expects, seq, words);
  check_status_words(id, words);
  reg_write(RegIrqStatus, IrqMask);
  counts_add(first);
  counts_add(second);
  counts_check(id);
endtask

// Response cycle of the first slot's last record, taken before the check removes the writes
function automatic longint last_response(input slot_case slot);
  longint latest;
  latest = -1;
  foreach (sb.writes[w])
    if (sb.writes[w].addr - {slot.result_addr() [39:5], 5'd0} < 40'(64 * 32) &&
        sb.writes[w].responded && sb.writes[w].response_cycle > latest)
      latest = sb.writes[w].response_cycle;
  return latest;
endfunction

// QUEUED AND SEQUENTIAL SLOTS
// The second start follows the first at once, so both contexts are busy for the whole of the
// first slot, and the first slot's settings are written again behind the second start.
task automatic esc_queued(input string first_id, input string second_id);
  slot_case first;
  slot_case second;
  logic [7:0] first_seq;
  first = esc_case(first_id);
  second = esc_case(second_id);
  esc_place(first, second);
  program_slot(first);
  first_seq = seq;
  program_slot(second);
  stale_settings(first);
  esc_wait("queued slots");
  esc_check($sformatf("%s queued behind %s", second_id, first_id), first, first_seq, second);
endtask

task automatic esc_alone(input string id, input bit half);
  slot_case slot;
  slot = esc_case(id);
  slot.relocate(half, half ? RelocateStep : 40'd0);
  slot.id = $sformatf("%s alone on half %0d", id, half);
  run_slot(slot);
  counts_add(slot);
  counts_check(slot.id);
endtask

// SECOND START AGAINST THE FIRST SLOT'S LAST DECISION AND END
// The second slot's registers are written early, and its start moves a cycle at a time across
// the record of the first slot's last job and the write response that ends the first slot.
// The start then lands on a busy context, on the cycle that frees it, or on an idle block.
task automatic esc_timed_run(input string first_id, input string second_id,
                             input longint start_at, output longint started,
                             output longint recorded, output longint ended);
  slot_case first;
  slot_case second;
  logic [7:0] first_seq;
  longint first_start;
  int entry;
  first = esc_case(first_id);
  second = esc_case(second_id);
  esc_place(first, second);
  entry = last_job_entry(first);
  esc_aw_cycle.delete();
  esc_armed = 1'b1;
  program_slot(first);
  first_seq = seq;
  first_start = esc_start_edge;
  program_registers(second);
  if (start_at >= 0) begin
    // The access phase edge comes two cycles after the transfer begins
    require(cycle + 2 < first_start + start_at, $sformatf(
            "escslots: start point %0d cycles after the first start already passed", start_at));
    while (cycle + 2 < first_start + start_at) @(posedge clk);
  end
  start_slot(1'b1, "timed second start");
  stale_settings(first);
  esc_wait("timed second start");
  esc_armed = 1'b0;
  started = esc_start_edge - first_start;
  recorded = esc_aw_cycle.exists(record_addr(first, entry)) ?
      esc_aw_cycle[record_addr(first, entry)] - first_start : -1;
  ended = last_response(first) - first_start;
  esc_check($sformatf("%s started at %0d, %s last record at %0d and end at %0d", second_id,
                      started, first_id, recorded, ended), first, first_seq, second);
endtask

// Starts from a number of cycles ahead of the first slot's last record, or of its end, to a
// number of cycles past its end
task automatic esc_start_sweep(input string first_id, input string second_id, input int lead,
                               input int trail, input bit from_end);
  longint started;
  longint recorded;
  longint ended;
  longint first_at;
  longint last_at;
  int early;
  int between;
  int late;
  mem.set_profile(0, 0, 100, 0);

  // Twice, so the second run finds the codes in the construction cache as the sweep does
  for (int pass = 0; pass < 2; pass++)
    esc_timed_run(first_id, second_id, -1, started, recorded, ended);
  first_at = (from_end ? ended : recorded) - longint'(lead);
  last_at = ended + longint'(trail);
  $display("escslots: %s behind %s, last record at %0d, end at %0d, starts from %0d to %0d",
           second_id, first_id, recorded, ended, first_at, last_at);

  early = 0;
  between = 0;
  late = 0;
  for (longint at = first_at; at <= last_at; at++) begin
    esc_timed_run(first_id, second_id, at, started, recorded, ended);
    $display("escslots: %s started at %0d, %s last record at %0d and end at %0d", second_id,
             started, first_id, recorded, ended);
    if (started <= recorded) early++;
    else if (started <= ended) between++;
    else late++;
  end
  $display("escslots: %0d starts up to the last record, %0d up to the end, %0d after the end",
           early, between, late);
  note(between > 0 && late > 0 && (from_end || early > 0), $sformatf(
       "escslots: %s behind %s, %0d starts up to the last record, %0d up to the end, %0d after",
       second_id, first_id, early, between, late));
endtask

task automatic test_escslots();
  read_cases(3);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  counts_check("counters after reset");

  // Both orders of high and low thresholds, and escalation off right after on
  mem.set_profile(0, 20, 70, 20);
  esc_queued("esc_high", "esc_low");
  esc_queued("esc_low", "esc_high");
  esc_queued("esc_high", "esc_off");
  esc_queued("esc_off", "esc_high");

  // One slot at a time, each on a block left idle by other settings
  esc_alone("esc_high", 1'b0);
  esc_alone("esc_low", 1'b1);
  esc_alone("esc_high", 1'b1);
  esc_alone("esc_off", 1'b0);
  esc_alone("esc_high", 1'b0);

  esc_start_sweep("esc_low", "esc_high", EscBeforeRecord, EscAfterEnd, 1'b0);
  esc_start_sweep("esc_high", "esc_off", EscBeforeEnd, EscAfterEnd, 1'b1);
  counts_check("counters at the end");
endtask
