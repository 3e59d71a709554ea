// RESET VALUES OF EVERY REGISTER
// Every register is set away from its reset value, then reset and read from the first cycle
// after reset on. Reset values and writable bits come from the register map.
localparam int ResetManyEdges = 37;
localparam int ResetRaiseMin = 6;  // cycles from reset to the qreq_n rise, kept well under
localparam int ResetRaiseMax = 40;  // the 64 wait states after which the APB model gives up
localparam longint ResetExitEdges = 3;  // edge after reset at which a first-cycle access completes
localparam longint ResetBudgetLatency = 3000;  // write response latency of the budget slot
localparam logic [31:0] ResetBudget = 32'd1500;

typedef struct {
  logic [11:0] offset;
  logic [31:0] reset_value;
  logic [31:0] mask;  // bits software can set, zero for the others
} reset_reg_t;

reset_reg_t reset_regs[$];
logic [31:0] reset_junk[logic [11:0]];  // value last programmed away from reset
int reset_axi_requests;  // AR and AW handshakes since the last reset
longint reset_end_edge;  // edge that ended the last reset
longint reset_apb_edge;  // edge that completed the last APB transfer
bit reset_low_before;  // the previous edge sampled rst_n low

always @(posedge clk) begin
  if (!rst_n) reset_axi_requests = 0;
  else if (m_axi_arvalid && m_axi_arready || m_axi_awvalid && m_axi_awready)
    reset_axi_requests++;
  if (rst_n && reset_low_before) reset_end_edge = cycle;
  if (rst_n && psel && penable && pready) reset_apb_edge = cycle;
  reset_low_before = !rst_n;
end

task automatic reset_reg_list();
  rw_reg_t list[$];
  rw_registers(list);
  reset_regs.delete();
  reset_regs.push_back('{RegId, IdValue, 32'd0});
  reset_regs.push_back('{RegStatus, 32'd0, 32'd0});
  reset_regs.push_back('{RegSlotStart, 32'd0, 32'd0});
  reset_regs.push_back('{RegIrqStatus, 32'd0, 32'd0});
  reset_regs.push_back('{RegStatusPop, 32'd0, 32'd0});
  foreach (list[i]) reset_regs.push_back('{list[i].offset, 32'd0, list[i].mask});
  reset_regs.push_back('{RegPbchFloor, PbchFloorReset, 32'h0000_FFFF});
  for (int i = 0; i < CounterNum; i++)
    reset_regs.push_back('{counter_addr(counter_e'(i)), 32'd0, 32'd0});
endtask

function automatic string reg_name(logic [11:0] offset);
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    counter = counter_e'(i);
    if (offset == counter_addr(counter)) return counter.name();
  end
  for (int a = 0; a < 5; a++)
    if (offset == RegEscThreshold + 12'(4 * a)) return $sformatf("NS_ESC_THRESHOLD[%0d]", a);
  for (int k = 0; k < 8; k++)
    if (offset == RegRnti + 12'(4 * k)) return $sformatf("NS_RNTI[%0d]", k);
  for (int c = 0; c < 4; c++) begin
    if (offset == RegCoresetGeom + 12'(8 * c)) return $sformatf("NS_CORESET_GEOM[%0d]", c);
    if (offset == RegCoresetShift + 12'(8 * c)) return $sformatf("NS_CORESET_SHIFT[%0d]", c);
  end
  for (int p = 0; p < PbchNum; p++)
    if (offset == RegPbchJob + 12'(4 * p)) return $sformatf("NS_PBCH_JOB[%0d]", p);
  case (offset)
    RegId: return "ID";
    RegCtrl: return "CTRL";
    RegStatus: return "STATUS";
    RegSlotStart: return "SLOT_START";
    RegIrqStatus: return "IRQ_STATUS";
    RegIrqEnable: return "IRQ_ENABLE";
    RegStatusPop: return "STATUS_POP";
    RegTableAddrLo: return "NS_TABLE_ADDR_LO";
    RegTableAddrHi: return "NS_TABLE_ADDR_HI";
    RegTableCount: return "NS_TABLE_COUNT";
    RegResultAddrLo: return "NS_RESULT_ADDR_LO";
    RegResultAddrHi: return "NS_RESULT_ADDR_HI";
    RegSlotCfg: return "NS_SLOT_CFG";
    RegBudget: return "NS_BUDGET";
    RegSsLsize: return "NS_SS_LSIZE";
    RegPbchFloor: return "NS_PBCH_FLOOR";
    RegUciAddrLo: return "NS_UCI_ADDR_LO";
    RegUciAddrHi: return "NS_UCI_ADDR_HI";
    RegUciCount: return "NS_UCI_COUNT";
    default: return $sformatf("register %h", offset);
  endcase
endfunction

// A value away from reset under the mask. A few registers take values that a slot would show
// if they were left over: a short budget, the other half with early termination and
// escalation, enabled PBCH jobs, a UCI count, a floor that no PBCH job reaches.
function automatic logic [31:0] junk_value(reset_reg_t register);
  logic [31:0] value;
  value = $urandom & register.mask;
  case (register.offset)
    RegCtrl: value = 32'd1;
    RegIrqEnable: value = IrqMask;
    RegBudget: value = 32'($urandom_range(400, 64));
    RegSlotCfg: value = 32'd7;
    RegTableCount: value = 32'($urandom_range(255, 1));
    RegPbchJob, RegPbchJob + 12'd4: value[0] = 1'b1;
    RegPbchFloor: value = 32'h0000_FFFF;
    RegUciCount: value = 32'($urandom_range(255, 1));
    default: ;
  endcase
  if (value == register.reset_value) value ^= register.mask & -register.mask;
  return value;
endfunction

// Every writable register away from its reset value, read back
task automatic reset_program_junk(input string what);
  foreach (reset_regs[i]) begin
    if (reset_regs[i].mask == 0) continue;
    reset_junk[reset_regs[i].offset] = junk_value(reset_regs[i]);
    reg_write(reset_regs[i].offset, reset_junk[reset_regs[i].offset]);
  end
  foreach (reset_regs[i]) begin
    if (reset_regs[i].mask == 0) continue;
    reg_expect(reset_regs[i].offset, reset_junk[reset_regs[i].offset], '1,
               {what, ": programmed away from reset"});
  end
endtask

// Reset of edges edges. With qreq_low, qreq_n falls in the cycle before reset and stays low.
// Returns just after the edge that ends reset.
task automatic reset_apply(input int edges, input bit qreq_low);
  if (qreq_low) qch.drive(1'b0);
  apply_reset(edges);
  mem.hold_reads = 1'b0;
  mem.clear_stalls();
  mem.set_profile(0, 0, 100, 0);
  release_reset();
endtask

// Raises qreq_n raise cycles after the edge that ends reset
task automatic reset_raise_later(input int raise);
  repeat (raise) @(posedge clk);
  qch.drive(1'b1);
endtask

function automatic string reset_kind(input int edges, input bit qreq_low, input int raise);
  string length;
  if (edges == 1) length = "reset of one edge";
  else length = $sformatf("reset of %0d edges", edges);
  if (qreq_low)
    return $sformatf("%s, qreq_n low and raised %0d cycles after it", length, raise);
  return {length, " with qreq_n high"};
endfunction

// The first access after reset, its setup phase in the first cycle. With qreq_n high it has one
// wait state. With qreq_n low it waits until the block runs again.
task automatic reset_first_access(input bit write, input logic [11:0] offset,
                                  input logic [31:0] value, input bit qreq_low, input int raise,
                                  input string what, output logic [31:0] rdata);
  logic error;
  fork
    apb.transfer(write, offset, value, 4'hF, 0, rdata, error);
    if (qreq_low) reset_raise_later(raise);
  join
  note(!error && !apb.aborted, $sformatf(
       "%s: first access to %s after reset gave pslverr %b, aborted %b", what, reg_name(offset),
       error, apb.aborted));
  if (qreq_low)
    note(apb.wait_states >= raise && qaccept_n && !qdeny, $sformatf(
         "%s: first access to %s had %0d wait states with qreq_n raised %0d cycles after reset, qaccept_n %b",
         what, reg_name(offset), apb.wait_states, raise, qaccept_n));
  else
    note(apb.wait_states == 1 && reset_apb_edge - reset_end_edge == ResetExitEdges, $sformatf(
         "%s: first access to %s had %0d wait states and completed %0d edges after reset, expected 1 and %0d",
         what, reg_name(offset), apb.wait_states, reset_apb_edge - reset_end_edge,
         ResetExitEdges));
endtask

// Every register read back to back, starting with register first, in the first cycle after
// reset unless a write came before. written holds the offset of that write, or 0.
task automatic reset_read_all(input int first, input bit qreq_low, input int raise,
                              input string what, input logic [11:0] written = 12'd0,
                              input logic [31:0] written_value = 32'd0);
  logic [31:0] value;
  int count;
  count = reset_regs.size();
  apb.max_gap = 0;
  for (int step = 0; step < count; step++) begin
    reset_reg_t register;
    logic [31:0] expected;
    register = reset_regs[(first + step) % count];
    expected = register.offset == written && written != 0 ? written_value : register.reset_value;
    if (step == 0 && written == 0)
      reset_first_access(1'b0, register.offset, '0, qreq_low, raise, what, value);
    else reg_read(register.offset, value);
    note(value === expected, $sformatf("%s: %s reads %h, expected %h%s", what,
                                        reg_name(register.offset), value, expected,
                                        step == 0 ? " (first read after reset)" : ""));
  end
  note(!irq && qaccept_n && !qdeny, $sformatf(
       "%s: irq %b, qaccept_n %b, qdeny %b after reset", what, irq, qaccept_n, qdeny));
endtask

// SLOTS THAT LEAVE STATE BEHIND
task automatic reset_finish(input string id, input logic [39:0] result_addr,
                            input case_expect_t expects[$], input bit error_response = 1'b0);
  slots_done++;
  wait_slots_done(slots_done, id);
  sb.check_slot(id, result_addr, expects, seq, error_response);
  sb.check_leftover(id);
endtask

// CORESETs for invalid_entry and no budget, PBCH or UCI job, whatever a case slot left behind
task automatic plan_registers();
  program_coresets();
  reg_write(RegBudget, 32'd0);
  for (int p = 0; p < PbchNum; p++) reg_write(RegPbchJob + 12'(4 * p), 32'd0);
  reg_write(RegUciCount, 32'd0);
endtask

// Sets every counter that the registers can reach, fills the status FIFO past its depth, raises
// causes, keeps both contexts busy with both halves sealed and programs every register away
// from reset. CNT_START_REFUSED cannot be reached through the registers and CNT_ESCALATED
// needs an escalating slot, so those two stay at zero.
task automatic reset_dirty(input slot_case mixed, input string what);
  entry_plan_t plan[$];
  case_expect_t expects[$];
  logic [31:0] status;
  int values[CounterNum];

  // Found records of every kind, their status words left in the FIFO
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 4, 100, 0);
  mem.clear();
  load_tables(mixed);
  send_packets(mixed);
  program_slot(mixed);
  reset_finish({what, ": ", mixed.id}, mixed.result_addr(), mixed.expects);

  // 65 entries: invalid, missing, a descriptor error and a record write error
  plan_registers();
  for (int i = 0; i < 65; i++) begin
    entry_plan_t entry;
    entry = i inside {[60 : 61]} ? missing_entry(i - 58) : invalid_entry(i);
    if (i == 62) begin
      entry.error_beat = 1'b1;
      entry.status = StDescError;
    end
    plan.push_back(entry);
  end
  mem.set_write_error(ScratchResult + 40'(32 * 63));
  program_plan(plan, ScratchTable, ScratchResult, 65, 1'b1, 1'b1, expects);
  reset_finish({what, ": errors"}, ScratchResult, expects, 1'b1);

  // 64 more words overflow the FIFO
  plan.delete();
  for (int i = 0; i < 64; i++) plan.push_back(invalid_entry(i + 3));
  program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 64, 1'b0, 1'b1, expects);
  reset_finish({what, ": overflow"}, ScratchResult + 40'h1000, expects);
  axis.send(1'b1, 5, random_llrs(), PKT_BAD_KEEP);

  // A budget that runs out while the record's response is outstanding keeps context 0 and
  // half 0 busy
  plan.delete();
  plan.push_back(invalid_entry(1));
  mem.write_latency_min = int'(ResetBudgetLatency);
  mem.write_latency_max = int'(ResetBudgetLatency);
  reg_write(RegBudget, ResetBudget);
  program_plan(plan, ScratchTable + 40'h2000, ScratchResult + 40'h2000, 1, 1'b0, 1'b1, expects);
  repeat (int'(ResetBudget) + 100) @(posedge clk);

  // Every register away from reset, then a start that copies them into context 1 and seals
  // half 1 and a start that names the sealed half
  mem.hold_reads = 1'b1;
  reset_program_junk(what);
  start_slot(1'b1, {what, ": start on the programmed registers"});
  start_slot(1'b0, {what, ": start on a sealed half"});
  repeat (20) @(posedge clk);

  counters_read(values);
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    counter = counter_e'(i);
    if (counter inside {CNT_START_REFUSED, CNT_ESCALATED}) continue;
    note(values[i] != 0, $sformatf("%s: %s still zero before reset", what, counter.name()));
  end
  reg_read(RegStatus, status);
  note(status[3:0] == 4'hF && status[15:8] == 8'(StatusFifoDepth) && status[23:16] == seq,
       $sformatf("%s: STATUS %h before reset, expected both contexts busy, both halves sealed and a full FIFO",
                 what, status));
  reg_expect(RegIrqStatus, IrqMask, '1, {what, ": causes before reset"});
  note(irq, $sformatf("%s: irq low before reset", what));
endtask

// RESET WITH A WRITE AT ITS END
// The write's setup phase is sampled by the edge that ends reset (setup_edge 0) or by the last
// edge of reset (setup_edge -1). Either way its access phase completes once the block runs.
task automatic reset_with_write(input int edges, input int setup_edge, input bit qreq_low,
                                input int raise, input logic [11:0] offset,
                                input logic [31:0] value, input string what);
  int waits;
  logic completed;
  logic error;
  if (qreq_low) qch.drive(1'b0);
  @(negedge clk);
  axis.idle();
  rst_n = 1'b0;
  for (int edge_index = 1; edge_index <= edges + 1; edge_index++) begin
    if (edge_index == edges + 1) rst_n = 1'b1;
    if (edge_index == edges + 1 + setup_edge) apb.setup(1'b1, offset, value, 4'hF);
    if (edge_index == edges + 2 + setup_edge) apb.begin_access();
    @(posedge clk);
    if (edge_index == edges) begin
      sb.flush();
      seq = 0;
      slots_done = 0;
      mem.hold_reads = 1'b0;
      mem.clear_stalls();
      mem.set_profile(0, 0, 100, 0);
    end
    if (edge_index <= edges) @(negedge clk);
  end
  waits = setup_edge < 0 ? 1 : 0;  // the edge that ends reset, already in the access phase
  @(negedge clk);
  if (setup_edge == 0) apb.begin_access();
  if (qreq_low)
    fork
      reset_raise_later(raise - 1);
    join_none
  forever begin
    @(posedge clk);
    if (pready || waits >= 64) break;
    waits++;
  end
  completed = pready;
  error = pslverr;
  @(negedge clk);
  apb.park();
  note(completed && !error, $sformatf("%s: write to %s not completed (pslverr %b)", what,
                                      reg_name(offset), error));
  if (!qreq_low)
    note(reset_apb_edge - reset_end_edge == ResetExitEdges && waits == 2 - setup_edge, $sformatf(
         "%s: write completed %0d edges after reset with %0d wait states, expected %0d and %0d",
         what, reset_apb_edge - reset_end_edge, waits, ResetExitEdges, 2 - setup_edge));
  else
    note(waits >= raise, $sformatf(
         "%s: write had %0d wait states with qreq_n raised %0d cycles after reset", what, waits,
         raise));
endtask

// A SLOT RIGHT AFTER THE WAKE
// SLOT_START alone after reset gives a slot of reset values: no table, PBCH or UCI job, so it
// ends without AXI traffic and raises only SLOT_DONE
task automatic reset_empty_start(input string what);
  logic [31:0] status;
  int done;
  repeat (200) @(posedge clk);
  reg_read(RegStatus, status);
  note(status == 32'h0001_0000, $sformatf(
       "%s: STATUS %h after the start, expected sequence 1 and nothing busy", what, status));
  note(reset_axi_requests == 0, $sformatf(
       "%s: %0d AXI requests from a slot of reset values", what, reset_axi_requests));
  counter_read(CNT_SLOTS_DONE, done);
  note(done == 1, $sformatf("%s: CNT_SLOTS_DONE %0d, expected 1", what, done));
  reg_expect(RegIrqStatus, 32'h0000_0001, '1, {what, ": causes of a slot of reset values"});
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    counter = counter_e'(i);
    if (counter != CNT_SLOTS_DONE)
      reg_expect(counter_addr(counter), 32'd0, '1, {what, ": counters of a slot of reset values"});
  end
  reg_expect(RegStatusPop, 32'd0, '1, {what, ": no status word"});
  note(!irq, $sformatf("%s: irq high with IRQ_ENABLE at reset", what));
  seq = 8'd1;
  slots_done = 1;
  reg_write(RegIrqStatus, IrqMask);
  reg_write(counter_addr(CNT_SLOTS_DONE), 32'd0);
  slots_done = 0;
endtask

// The case slot with only the registers that differ from reset written, the first of them in
// the first cycle after reset and the packets sent beside them. The rest must hold their reset
// values, or the records, counters and causes move away from the model's.
task automatic reset_case_start(input slot_case slot, input bit qreq_low, input int raise,
                                input string what);
  case_reg_t writes[$];
  int skipped;
  int baseline[CounterNum];
  logic [31:0] causes;
  logic [31:0] unused;
  slot_case run;
  run = new;
  run.id = $sformatf("%s after a %s", slot.id, what);
  run.pkts = slot.pkts;
  run.mems = slot.mems;
  run.expects = slot.expects;
  run.counts = slot.counts;
  run.has_counts = slot.has_counts;
  run.irq_status = slot.irq_status;
  run.has_irq = slot.has_irq;
  skipped = 0;
  foreach (slot.regs[i]) begin
    logic [31:0] reset_value;
    reset_value = slot.regs[i].offset == RegPbchFloor ? PbchFloorReset : 32'd0;
    if (slot.regs[i].offset != RegSlotStart && slot.regs[i].value == reset_value) skipped++;
    else run.regs.push_back(slot.regs[i]);
  end
  note(skipped >= 10 && run.regs.size() >= 2, $sformatf(
       "%s: %0d registers left at reset, %0d written", run.id, skipped, run.regs.size()));
  mem.clear();
  load_tables(run);
  fork
    begin
      reset_first_access(1'b1, run.regs[0].offset, run.regs[0].value, qreq_low, raise, run.id,
                         unused);
      for (int i = 1; i < run.regs.size() - 1; i++)
        reg_write(run.regs[i].offset, run.regs[i].value);
    end
    send_packets(run);
  join
  start_slot(1'b1, run.id);
  finish_slot(run, seq, 1'b0, 1'b0);
  baseline = '{default: 0};
  counts_expect_slot(run, baseline);
  reg_read(RegIrqStatus, causes);
  note(run.has_irq && (causes & IrqMask) == run.irq_status, $sformatf(
       "slot %s: IRQ_STATUS %h, the model expects %h", run.id, causes & IrqMask, run.irq_status));
  reg_write(RegIrqStatus, IrqMask);
endtask

task automatic test_resetregs();
  slot_case single;
  slot_case mixed;
  slot_case wide;
  read_cases(6);
  single = named_case("slow_al2");
  mixed = named_case("slow_mixed");
  wide = named_case("slow_al16");
  if (single != null && mixed != null && wide != null) resetregs_run(single, mixed, wide);
endtask

task automatic resetregs_run(input slot_case single, input slot_case mixed,
                             input slot_case wide);
  int count;
  int raise;
  string what;
  reset_reg_list();
  count = reset_regs.size();
  apb.max_gap = 0;
  axis.gap_percent = 0;
  mem.set_profile(0, 0, 100, 0);

  // Each register first after resets of one, two and many edges, with qreq_n high and low
  $display("cycle %0d, %0d passed: %0d registers, each read first after reset",
           cycle, passed + sb.passed, count);
  for (int variant = 0; variant < 6; variant++) begin
    for (int first = 0; first < count; first++) begin
      int edges;
      bit qreq_low;
      edges = variant % 3 == 0 ? 1 : variant % 3 == 1 ? 2 : ResetManyEdges;
      qreq_low = variant >= 3;
      raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
      what = $sformatf("%s, %s first", reset_kind(edges, qreq_low, raise),
                       reg_name(reset_regs[first].offset));
      reset_program_junk(what);
      reset_apply(edges, qreq_low);
      reset_read_all(first, qreq_low, raise, what);
    end
  end

  // Every counter, cause, context and the FIFO away from reset, then resets of one, two and
  // many edges with qreq_n high and low. A case slot follows with most registers at reset.
  for (int variant = 0; variant < 6; variant++) begin
    int edges;
    bit qreq_low;
    edges = variant % 3 == 0 ? 1 : variant % 3 == 1 ? 2 : ResetManyEdges;
    qreq_low = variant >= 3;
    raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
    what = reset_kind(edges, qreq_low, raise);
    $display("cycle %0d, %0d passed: %s from a block away from reset",
             cycle, passed + sb.passed, what);
    reset_dirty(mixed, what);
    reset_apply(edges, qreq_low);
    reset_read_all($urandom_range(count - 1, 0), qreq_low, raise, {what, ", after traffic"});
    reset_program_junk(what);
    reset_apply(edges, qreq_low);
    reset_case_start(variant % 2 == 0 ? single : wide, qreq_low, raise, what);
  end

  // SLOT_START alone right after reset, and the case slots with most registers at reset
  for (int variant = 0; variant < 6; variant++) begin
    int edges;
    bit qreq_low;
    logic [31:0] unused;
    edges = variant % 3 == 0 ? 1 : variant % 3 == 1 ? 2 : ResetManyEdges;
    qreq_low = variant >= 3;
    raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
    what = reset_kind(edges, qreq_low, raise);
    $display("cycle %0d, %0d passed: SLOT_START first after a %s", cycle, passed + sb.passed, what);
    reset_program_junk(what);
    reset_apply(edges, qreq_low);
    reset_first_access(1'b1, RegSlotStart, 32'd1, qreq_low, raise, what, unused);
    reset_empty_start({"SLOT_START first after a ", what});
    reset_program_junk(what);
    reset_apply(edges, qreq_low);
    reset_case_start(mixed, qreq_low, raise, what);
  end

  // A write whose setup phase meets the end of reset
  for (int variant = 0; variant < 8; variant++) begin
    int edges;
    int setup_edge;
    bit qreq_low;
    reset_reg_t target;
    logic [31:0] value;
    string where;
    edges = variant % 2 == 0 ? 1 : ResetManyEdges;
    setup_edge = variant / 2 % 2 == 0 ? 0 : -1;
    qreq_low = variant >= 4;
    raise = $urandom_range(ResetRaiseMax, ResetRaiseMin);
    do target = reset_regs[$urandom_range(count - 1, 0)]; while (target.mask == 0);
    if (setup_edge == 0) where = "the edge that ends it";
    else where = "its last edge";
    what = $sformatf("%s, a write to %s set up at %s", reset_kind(edges, qreq_low, raise),
                     reg_name(target.offset), where);
    $display("cycle %0d, %0d passed: %s", cycle, passed + sb.passed, what);
    reset_program_junk(what);
    value = junk_value(target);
    reset_with_write(edges, setup_edge, qreq_low, raise, target.offset, value, what);
    reset_read_all($urandom_range(count - 1, 0), 1'b0, 0, what, target.offset, value);
    reset_program_junk(what);
    reset_with_write(edges, setup_edge, qreq_low, raise, RegSlotStart, 32'd1,
                     {what, ", SLOT_START"});
    reset_empty_start({what, ", SLOT_START"});
  end
endtask
