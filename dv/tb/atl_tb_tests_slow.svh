// SLOW SUBORDINATES AND THE BUDGET AGAINST THE SLOT END
// Every slot of these tests is compared with the model in its records, status words,
// counters and IRQ_STATUS. The case file holds each slot twice, the copy named *_budget with
// the counts of a budget that ran out after the last job but before the last write response.
localparam longint SlowMargin = 30;  // cycles between a budget and the port event it is placed by
localparam longint SlowResponseLatency = 200;

longint slow_start_edge;  // accepted SLOT_START
longint slow_record_edge;  // last W beat of a record
longint slow_response_edge;  // last write response

always @(posedge clk) begin
  if (rst_n) begin
    if (psel && penable && pready && pwrite && paddr == RegSlotStart && pstrb[0] && pwdata[0])
      slow_start_edge = cycle;
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) slow_record_edge = cycle;
    if (m_axi_bvalid && m_axi_bready) slow_response_edge = cycle;
  end
end

function automatic slot_case slow_copy(input slot_case slot, input string id,
                                       input logic [31:0] budget);
  slot_case copy;
  copy = new;
  copy.id = id;
  copy.pkts = slot.pkts;
  copy.mems = slot.mems;
  copy.regs = slot.regs;
  copy.expects = slot.expects;
  copy.counts = slot.counts;
  copy.has_counts = slot.has_counts;
  copy.irq_status = slot.irq_status;
  copy.has_irq = slot.has_irq;
  copy.regs.insert(copy.regs.size() - 1, '{RegBudget, budget});
  return copy;
endfunction

task automatic slow_irq_expect(input slot_case slot);
  logic [31:0] causes;
  note(slot.has_irq, $sformatf("slot %s: the case file gives no IRQ_STATUS", slot.id));
  reg_read(RegIrqStatus, causes);
  note((causes & IrqMask) == slot.irq_status, $sformatf(
       "slot %s: IRQ_STATUS %h, the model expects %h", slot.id, causes & IrqMask, slot.irq_status
       ));
endtask

task automatic slow_begin(input slot_case slot, output int baseline[CounterNum]);
  reg_write(RegIrqStatus, IrqMask);
  counters_read(baseline);
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  slow_start_edge = -1;
  slow_record_edge = -1;
  slow_response_edge = -1;
  program_slot(slot);
endtask

// Counters and causes are read only once a budget placed after the slot end has run out
task automatic slow_end(input slot_case slot, input int baseline[CounterNum],
                        input logic [31:0] budget);
  finish_slot(slot, seq, 1'b0, 1'b0);
  while (budget != 0 && cycle < slow_start_edge + longint'(budget) + SlowMargin) @(posedge clk);
  counts_expect_slot(slot, baseline);
  slow_irq_expect(slot);
endtask

task automatic slow_run(input slot_case slot, input string what);
  slot_case run;
  int baseline[CounterNum];
  run = slow_copy(slot, $sformatf("%s %s", slot.id, what), 32'd0);
  slow_begin(run, baseline);
  slow_end(run, baseline, 32'd0);
endtask

// BUDGET AGAINST THE SLOT END
// The slot is timed without a budget at a fixed write response latency, twice so that the
// construction cache holds its codes as in every later run. The runs after it place the
// budget by that timing, and each checks that the timing repeated.
typedef struct {
  longint record;  // last W beat of a record, from the start
  longint response;  // last write response, from the start
} slot_timing_t;

task automatic budget_time(input slot_case slot, output slot_timing_t timing);
  for (int pass = 0; pass < 2; pass++) slow_run(slot, "without a budget");
  timing.record = slow_record_edge - slow_start_edge;
  timing.response = slow_response_edge - slow_start_edge;
  $display("slow: slot %s writes its last record %0d cycles and gets its last response %0d cycles after the start",
           slot.id, timing.record, timing.response);
  note(slow_record_edge > 0 && timing.response - timing.record >= SlowResponseLatency,
       $sformatf("slot %s: last record at %0d, last response at %0d, expected %0d cycles apart",
                 slot.id, timing.record, timing.response, SlowResponseLatency));
endtask

// The records never change, whether the slot is counted or not
task automatic budget_run(input slot_case plain, input slot_case counted,
                          input slot_timing_t timing, input longint budget,
                          input bit expect_counted);
  slot_case run;
  int baseline[CounterNum];
  int moved;
  string id;
  id = $sformatf("%s with a budget of %0d cycles (last record at %0d, last response at %0d)",
                 plain.id, budget, timing.record, timing.response);
  run = slow_copy(plain, id, 32'(budget));
  slow_begin(run, baseline);
  finish_slot(run, seq, 1'b0, 1'b0);
  while (cycle < slow_start_edge + budget + SlowMargin) @(posedge clk);
  note(slow_record_edge - slow_start_edge == timing.record &&
       slow_response_edge - slow_start_edge == timing.response, $sformatf(
       "slot %s: the timing moved to record %0d, response %0d", id,
       slow_record_edge - slow_start_edge, slow_response_edge - slow_start_edge));
  counter_read(CNT_BUDGET, moved);
  moved -= baseline[CNT_BUDGET];
  note(moved == int'(expect_counted), $sformatf(
       "slot %s: CNT_BUDGET moved by %0d, expected %0d", id, moved, expect_counted));
  $display("slow: slot %s with a budget of %0d cycles, %0d after its last response, %s",
           plain.id, budget, budget - timing.response, moved == 1 ? "counted" : "not counted");
  if (expect_counted) begin
    run.counts = counted.counts;
    run.irq_status = counted.irq_status;
  end
  counts_expect_slot(run, baseline);
  slow_irq_expect(run);
endtask

task automatic budget_end_slot(input string name);
  slot_case plain;
  slot_case counted;
  slot_timing_t timing;
  plain = named_case(name);
  counted = named_case({name, "_budget"});
  if (plain == null || counted == null) return;
  budget_time(plain, timing);

  // Far from either port event
  budget_run(plain, counted, timing, timing.record + SlowMargin, 1);
  budget_run(plain, counted, timing, (timing.record + timing.response) / 2, 1);
  budget_run(plain, counted, timing, timing.response - SlowMargin, 1);
  budget_run(plain, counted, timing, timing.response + SlowMargin, 0);

  // The slot ends at its release decision, two cycles after the edge of the last response,
  // so a budget that runs out one cycle after that edge is still counted
  for (longint offset = -4; offset <= 4; offset++)
    budget_run(plain, counted, timing, timing.response + offset, offset <= 1);
endtask

task automatic test_slowbudget();
  read_cases(6);
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 0, 100, 0);
  mem.clear_stalls();
  mem.write_latency_min = int'(SlowResponseLatency);
  mem.write_latency_max = int'(SlowResponseLatency);
  $display("cycle %0d: one AL 2 candidate", cycle);
  budget_end_slot("slow_al2");
  $display("cycle %0d: candidates, PBCH and UCI jobs", cycle);
  budget_end_slot("slow_mixed");
  $display("cycle %0d: four AL 16 candidates", cycle);
  budget_end_slot("slow_al16");
endtask

// SLOW SUBORDINATES
task automatic slow_stall_run(input slot_case slot, input string what);
  slow_run(slot, what);
  mem.set_profile(0, 0, 100, 0);
  mem.clear_stalls();
endtask

// A one-edge reset at a chosen cycle, then the first-cycle accesses and the slot again
task automatic slow_reset_rerun(input slot_case slot, input string what);
  apply_reset(1);
  first_cycle_access(slot.pkts[0], what);
  mem.set_profile(0, 0, 100, 0);
  mem.clear_stalls();
  repeat (3) @(posedge clk);
  expect_reset_state({"after ", what});
  begin
    slot_case run;
    int baseline[CounterNum];
    run = slow_copy(slot, $sformatf("%s after %s", slot.id, what), 32'd0);
    reg_write(RegIrqStatus, IrqMask);
    counters_read(baseline);
    mem.clear();
    load_tables(run);
    for (int i = 1; i < run.pkts.size(); i++)
      axis.send(run.pkts[i].half, run.pkts[i].cce, run.pkts[i].llrs);
    slow_start_edge = -1;
    program_slot(run);
    slow_end(run, baseline, 32'd0);
  end
endtask

task automatic slow_wait_start(input string what);
  int waited;
  waited = 0;
  while (slow_start_edge < 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  require(slow_start_edge >= 0, $sformatf("%s: no start seen", what));
endtask

task automatic test_slowaxi();
  slot_case single;
  slot_case mixed;
  slot_case wide;
  read_cases(6);
  single = named_case("slow_al2");
  mixed = named_case("slow_mixed");
  wide = named_case("slow_al16");
  if (single == null || mixed == null || wide == null) return;
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 0, 100, 0);
  mem.clear_stalls();
  slow_run(single, "on a fast memory");

  $display("cycle %0d: write responses 4,500 cycles late", cycle);
  mem.write_latency_min = 4500;
  mem.write_latency_max = 4500;
  slow_stall_run(single, "with write responses 4,500 cycles late");

  $display("cycle %0d: awready low for 6,000 cycles", cycle);
  mem.awready_low = 6000;
  slow_stall_run(single, "with awready low for 6,000 cycles");

  $display("cycle %0d: wready low for 6,000 cycles", cycle);
  mem.wready_low = 6000;
  slow_stall_run(single, "with wready low for 6,000 cycles");

  $display("cycle %0d: arready low for 20,000 cycles", cycle);
  mem.arready_low = 20_000;
  slow_stall_run(single, "with arready low for 20,000 cycles");

  $display("cycle %0d: read data 20,000 cycles late", cycle);
  mem.read_latency_min = 20_000;
  mem.read_latency_max = 20_000;
  slow_stall_run(single, "with read data 20,000 cycles late");

  // Every channel slow at once on a slot of every job kind, each stretch past 4,096 cycles
  $display("cycle %0d: candidates, PBCH and UCI jobs on a slow memory", cycle);
  mem.set_profile(0, 30, 70, 20);
  mem.write_latency_min = 4100;
  mem.write_latency_max = 4500;
  mem.arready_low = 4200;
  mem.rvalid_low = 4200;
  slow_stall_run(mixed, "on a memory with every channel slow");
  mem.awready_low = 4200;
  mem.wready_low = 4200;
  slow_stall_run(mixed, "with awready and wready low for 4,200 cycles");

  // One-edge resets while the first job is gathered, and while partners stall
  slow_run(wide, "on a fast memory");
  for (int point = 0; point < 6; point++) begin
    int offset;
    string what;
    offset = $urandom_range(160, 20);
    what = $sformatf("a one-edge reset %0d cycles after the start", offset);
    $display("cycle %0d: %s", cycle, what);
    reg_write(RegIrqStatus, IrqMask);
    mem.clear();
    load_tables(wide);
    send_packets(wide);
    slow_start_edge = -1;
    program_slot(wide);
    slow_wait_start(what);
    while (cycle < slow_start_edge + longint'(offset)) @(posedge clk);
    slow_reset_rerun(wide, what);
  end

  begin
    string what;
    what = "a one-edge reset while a write response is 4,500 cycles late";
    $display("cycle %0d: %s", cycle, what);
    mem.write_latency_min = 4500;
    mem.write_latency_max = 4500;
    reg_write(RegIrqStatus, IrqMask);
    mem.clear();
    load_tables(single);
    send_packets(single);
    slow_start_edge = -1;
    slow_record_edge = -1;
    program_slot(single);
    while (slow_record_edge < 0) @(posedge clk);
    repeat (4200) @(posedge clk);
    slow_reset_rerun(single, what);
  end

  begin
    string what;
    what = "a one-edge reset while arready is low for 20,000 cycles";
    $display("cycle %0d: %s", cycle, what);
    mem.arready_low = 20_000;
    reg_write(RegIrqStatus, IrqMask);
    mem.clear();
    load_tables(single);
    send_packets(single);
    slow_start_edge = -1;
    program_slot(single);
    slow_wait_start(what);
    repeat (19_000) @(posedge clk);
    slow_reset_rerun(single, what);
  end
endtask
