// BIT-EXACT SLOTS
task automatic test_bitexact();
  int limit;
  int profile;
  read_cases(1);
  if (!$value$plusargs("slots=%d", limit) || limit > cases.size()) limit = cases.size();
  axis.gap_percent = 30;
  apb.max_gap = 2;

  for (int i = 0; i < limit; i++) begin
    profile = $urandom_range(2, 0);
    case (profile)
      0: mem.set_profile(0, 2, 100, 0);
      1: mem.set_profile(0, 40, 60, 30);
      default: mem.set_profile(5, 80, 30, 50);
    endcase
    $display("cycle %0d: slot %s", cycle, cases[i].id);
    run_slot(cases[i]);
  end
  $display("bitexact: %0d slots", limit);
endtask

// SINGLE-CANDIDATE LATENCY
longint latency_start;
longint latency_end;
bit latency_armed;

always @(posedge clk) begin
  if (latency_armed && m_axi_arvalid && latency_start < 0) latency_start = cycle;
  if (latency_armed && m_axi_bvalid && m_axi_bready) latency_end = cycle;
end

function automatic bit latency_slot(slot_case slot);
  logic [127:0] beat;
  desc_fields_t desc;
  logic [1:0] lsize;
  if (slot.reg_value(RegTableCount, 0) != 1) return 0;
  if (!slot.find_mem({slot.table_addr() [39:4], 4'd0}, beat)) return 0;
  desc  = unpack_desc(beat);
  lsize = slot.reg_value(RegSsLsize, 0) [2*desc.ss+:2];
  return desc.al == 3'd3 && desc.a == 8'd140 && (lsize == 2'd0 || lsize == 2'd3);
endfunction

task automatic test_latency();
  int pick;
  int fd;
  string path;
  slot_case slot;
  read_cases(1);
  pick = -1;
  foreach (cases[i]) if (pick < 0 && latency_slot(cases[i])) pick = i;
  if (pick < 0) begin
    note(0, "no single-candidate slot with AL 8, A = 140 and L = 8 in the case file");
    return;
  end
  slot = cases[pick];
  mem.set_profile(20, 20, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;

  mem.clear();
  load_tables(slot);
  send_packets(slot);
  latency_start = -1;
  latency_end   = -1;
  latency_armed = 1'b1;
  program_slot(slot);
  finish_slot(slot, seq);
  latency_armed = 1'b0;

  note(latency_start >= 0 && latency_end >= 0, "latency: no result arrived");
  if (latency_start < 0 || latency_end < 0) return;
  $display(
      "latency: %0d cycles from the first descriptor read request to the write response (slot %s, target 1400)",
      latency_end - latency_start, slot.id);
  if (!$value$plusargs("latency_file=%s", path)) path = "latency.txt";
  fd = $fopen(path, "w");
  if (fd == 0) begin
    note(0, $sformatf("latency: cannot write %s", path));
    return;
  end
  $fdisplay(fd, "%0d", latency_end - latency_start);
  $fclose(fd);
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset();
  entry_plan_t plan[$];
  case_expect_t expects[$];
  int target;
  int waited;
  bit sender_done;
  slot_case slot;
  read_cases(3);
  mem.set_profile(2, 12, 80, 10);

  // During a stream packet
  slot = cases[0];
  target = axis.beats_sent + $urandom_range(5, 1) + 7 * $urandom_range(slot.pkts.size() - 1, 0);
  sender_done = 1'b0;
  fork
    begin
      send_packets(slot);
      sender_done = 1'b1;
    end
  join_none
  waited = 0;
  while (axis.beats_sent < target && !sender_done && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  note(!sender_done, "reset test: stream packets ended before the reset point");
  axis.halt = 1'b1;
  cover_reset_at(RESET_STREAM_PACKET);
  apply_reset($urandom_range(6, 1));
  while (!sender_done) @(posedge clk);
  axis.halt = 1'b0;
  first_cycle_access(slot.pkts[0], "reset in a stream packet");
  expect_reset_state("after reset in a stream packet");
  mem.clear();
  load_tables(slot);
  for (int i = 1; i < slot.pkts.size(); i++)
    axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
  program_slot(slot);
  finish_slot(slot, seq);

  // During a descriptor burst
  slot = cases[1];
  plan.delete();
  for (int i = 0; i < 48; i++) plan.push_back(invalid_entry(i));
  mem.clear();
  mem.set_profile(4, 10, 60, 30);
  program_coresets();
  program_plan(plan, ScratchTable, ScratchResult, 48, 1'b0, 1'b1, expects);
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(m_axi_rvalid && m_axi_rready && !m_axi_rlast && mem.read_beats > 1) &&
             waited < 20_000);
  note(waited < 20_000, "reset test: no descriptor burst seen");
  cover_reset_at(RESET_DESCRIPTOR_BURST);
  apply_reset($urandom_range(6, 1));
  first_cycle_access(slot.pkts[0], "reset in a descriptor burst");
  expect_reset_state("after reset in a descriptor burst");
  mem.clear();
  load_tables(slot);
  for (int i = 1; i < slot.pkts.size(); i++)
    axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
  program_slot(slot);
  finish_slot(slot, seq);

  // During a record write
  slot = cases[2];
  plan.delete();
  for (int i = 0; i < 64; i++) plan.push_back(invalid_entry(i));
  mem.clear();
  mem.set_profile(2, 12, 50, 30);
  program_coresets();
  program_plan(plan, ScratchTable, ScratchResult, 64, 1'b1, 1'b1, expects);
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(m_axi_wvalid && m_axi_wready && !m_axi_wlast && sb.writes_seen() > 2) &&
             waited < 40_000);
  note(waited < 40_000, "reset test: no record write seen");
  cover_reset_at(RESET_RECORD_WRITE);
  apply_reset($urandom_range(6, 1));
  first_cycle_access(slot.pkts[0], "reset in a record write");
  expect_reset_state("after reset in a record write");
  mem.clear();
  load_tables(slot);
  for (int i = 1; i < slot.pkts.size(); i++)
    axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
  program_slot(slot);
  finish_slot(slot, seq);
endtask

// ERROR HANDLING
function automatic cce_llrs_t negate_llrs(cce_llrs_t llrs);
  cce_llrs_t result;
  for (int i = 0; i < LlrsPerCce; i++) begin
    logic signed [7:0] value;
    value = llrs[8*i+:8];
    result[8*i+:8] = value == -128 ? 8'sd127 : -value;
  end
  return result;
endfunction

task automatic test_errors();
  int baseline[CounterNum];
  int changes[int];
  entry_plan_t plan[$];
  case_expect_t expects[$];
  case_expect_t expects_more[$];
  word_expect_t words[$];
  logic [7:0] seq_first;
  logic [7:0] seq_second;
  logic [31:0] status;
  slot_case slot;
  int malformed;
  read_cases(4);
  mem.set_profile(0, 20, 70, 20);

  // Malformed packets of every kind, each after a good copy of its CCE
  slot = cases[0];
  counters_read(baseline);
  mem.clear();
  load_tables(slot);
  malformed = 0;
  foreach (slot.pkts[i]) begin
    axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
    for (int k = 0; k < 4; k++) begin
      pkt_kind_e kind;
      int count;
      kind = pkt_kind_e'(1 + (i + k) % 4);
      axis.send(slot.pkts[i].half, slot.pkts[i].cce, negate_llrs(slot.pkts[i].llrs), kind);
      malformed++;
      repeat (8) @(posedge clk);
      counter_read(CNT_STREAM_ERR, count);
      note(count == baseline[CNT_STREAM_ERR] + malformed, $sformatf(
           "malformed packet %0d (%s): CNT_STREAM_ERR %0d, expected %0d",
           malformed,
           kind.name(),
           count,
           baseline[CNT_STREAM_ERR] + malformed
           ));
      baseline[CNT_STREAM_ERR] = count - malformed;
    end
  end
  irq_expect(IrqStreamErr, "malformed packets");
  program_slot(slot);
  finish_slot(slot, seq);

  // Descriptor read errors on a decodable slot
  slot = cases[1];
  counters_read(baseline);
  mem.clear();
  load_tables(slot);
  expects.delete();
  foreach (slot.expects[e]) begin
    case_expect_t expected;
    mem.set_read_error(slot.table_addr() + 40'(16 * slot.expects[e].entry));
    expected.entry  = slot.expects[e].entry;
    expected.record = plain_record(StDescError, expected.entry, 8'd0, 8'd0);
    expected.mask   = ~RecAMask;
    expects.push_back(expected);
  end
  send_packets(slot);
  program_slot(slot);
  finish_plan({"descriptor error ", slot.id}, slot.result_addr(), expects, seq);
  changes.delete();
  changes[CNT_DESC_ERR] = expects.size();
  counters_expect(baseline, changes, "descriptor error");
  irq_expect(IrqDescErr, "descriptor error");

  // Descriptor read errors inside a two-burst table
  counters_read(baseline);
  mem.clear();
  program_coresets();
  plan.delete();
  for (int i = 0; i < 20; i++) begin
    entry_plan_t entry;
    entry = invalid_entry(i);
    if (i == 3 || i == 17) begin
      entry.status = StDescError;
      entry.error_beat = 1'b1;
    end
    plan.push_back(entry);
  end
  program_plan(plan, ScratchTable + 40'h0F80, ScratchResult, 20, 1'b0, 1'b1, expects);
  finish_plan("descriptor errors in a table", ScratchResult, expects, seq);
  changes.delete();
  changes[CNT_DESC_ERR] = 2;
  changes[CNT_INVALID]  = 18;
  counters_expect(baseline, changes, "descriptor errors in a table");

  // Result write error, never retried
  slot = cases[2];
  counters_read(baseline);
  mem.clear();
  load_tables(slot);
  mem.set_write_error({slot.result_addr() [39:5], 5'd0} + 40'(32 * slot.expects[0].entry));
  send_packets(slot);
  program_slot(slot);
  finish_slot(slot, seq, 1'b1, 1'b0);
  changes.delete();
  changes[CNT_RESULT_ERR] = 1;
  counters_expect(baseline, changes, "result write error");
  irq_expect(IrqResultErr, "result write error");
  reg_write(RegIrqStatus, IrqMask);
  mem.clear();

  // Status FIFO overflow
  counters_read(baseline);
  program_coresets();
  words.delete();
  fill_status_fifo(words);
  plan.delete();
  for (int i = 0; i < 3; i++) plan.push_back(invalid_entry(i));
  program_plan(plan, ScratchTable + 40'h2000, ScratchResult + 40'h2000, 3, 1'b1, 1'b1,
               expects_more);
  finish_plan("status FIFO overflow", ScratchResult + 40'h2000, expects_more, seq, 1'b0);
  changes.delete();
  changes[CNT_FIFO_OVERFLOW] = 3;
  changes[CNT_INVALID] = StatusFifoDepth + 3;
  counters_expect(baseline, changes, "status FIFO overflow");
  irq_expect(IrqFifoOverflow, "status FIFO overflow");
  check_status_words("status FIFO after overflow", words);
  reg_write(RegIrqStatus, IrqMask);

  // SLOT_START refused for a sealed half and with both contexts busy
  counters_read(baseline);
  mem.clear();
  mem.hold_reads = 1'b1;
  plan.delete();
  plan.push_back(invalid_entry(1));
  program_plan(plan, ScratchTable, ScratchResult, 1, 1'b0, 1'b1, expects);
  seq_first = seq;
  start_slot(1'b0, "start on a sealed half");
  reg_read(RegStatus, status);
  note(status[1:0] != 2'b00 && status[1:0] != 2'b11 && status[3:2] == 2'b01, $sformatf(
       "STATUS %h with one slot held, expected one context busy and half 0 sealed", status));
  program_plan(plan, ScratchTable + 40'h1000, ScratchResult + 40'h1000, 1, 1'b1, 1'b1,
               expects_more);
  seq_second = seq;
  reg_read(RegStatus, status);
  note(status[3:0] == 4'hF, $sformatf("STATUS %h with two slots held, expected 0xF in [3:0]", status
       ));
  reg_write(RegSlotCfg, 32'd0);
  start_slot(1'b0, "start with both contexts busy");
  changes.delete();
  changes[CNT_HALF_REFUSED] = 2;
  counters_expect(baseline, changes, "refused starts");
  irq_expect(IrqHalfRefused, "refused starts");
  reg_read(RegIrqStatus, status);
  note(!status[IrqTableOverrun], "TABLE_OVERRUN raised, but a sealed half is checked first");
  mem.hold_reads = 1'b0;
  slots_done += 2;
  wait_slots_done(slots_done, "held slots");
  sb.check_slot("held slot 0", ScratchResult, expects, seq_first);
  cover_outcomes();
  sb.check_slot("held slot 1", ScratchResult + 40'h1000, expects_more, seq_second);
  cover_outcomes();
  sb.check_leftover("held slots");
  words.delete();
  expect_words(expects, seq_first, words);
  expect_words(expects_more, seq_second, words);
  check_status_words("held slots", words);
  reg_write(RegIrqStatus, IrqMask);

  // Table count over 64, then a count of zero on each half
  counters_read(baseline);
  mem.clear();
  plan.delete();
  for (int i = 0; i < 64; i++) plan.push_back(invalid_entry(i));
  program_plan(plan, ScratchTable, ScratchResult, 80, 1'b0, 1'b1, expects);
  finish_plan("table count 80", ScratchResult, expects, seq);
  changes.delete();
  changes[CNT_TABLE_OVERRUN] = 1;
  changes[CNT_INVALID] = 64;
  counters_expect(baseline, changes, "table count 80");
  irq_expect(IrqTableOverrun, "table count 80");
  for (int half = 0; half < 2; half++) begin
    int bursts;
    plan.delete();
    bursts = mem.read_bursts;
    program_plan(plan, ScratchTable, ScratchResult, 0, half[0], 1'b1, expects);
    finish_plan("table count 0", ScratchResult, expects, seq);
    note(mem.read_bursts == bursts, "table count 0: descriptors were read");
  end
  reg_write(RegIrqStatus, IrqMask);

  // Every invalid-descriptor rule, and CCEs that were never written
  counters_read(baseline);
  mem.clear();
  for (int cce = 0; cce < 8; cce++) axis.send(1'b1, cce, random_llrs());
  plan.delete();
  for (int i = 0; i < 10; i++) plan.push_back(invalid_entry(i));
  for (int i = 0; i < 3; i++) begin
    entry_plan_t  entry;
    desc_fields_t desc;
    desc = '{
        coreset: 0,
        first_cce: 8,
        al: 0,
        a: 8'd40,
        c_init: 31'($urandom),
        rnti_mask: 8'h03,
        ss: 0
    };
    if (i == 1) begin
      desc.first_cce = 0;
      desc.al = 3'd4;
    end
    if (i == 2) begin
      desc.first_cce = 7;
      desc.al = 3'd1;
    end
    entry.beat = pack_desc(desc);
    entry.status = StLlrMissing;
    entry.error_beat = 1'b0;
    plan.push_back(entry);
  end
  program_plan(plan, ScratchTable, ScratchResult, plan.size(), 1'b1, 1'b1, expects);
  finish_plan("invalid descriptors", ScratchResult, expects, seq);
  changes.delete();
  changes[CNT_INVALID] = 10;
  changes[CNT_LLR_MISSING] = 3;
  counters_expect(baseline, changes, "invalid descriptors");

  // Reserved descriptor bits are ignored
  slot = cases[3];
  foreach (slot.mems[i]) begin
    logic [39:0] offset;
    offset = slot.mems[i].addr - {slot.table_addr() [39:4], 4'd0};
    if (offset < 40'(16 * slot.reg_value(RegTableCount, 0))) begin
      slot.mems[i].data[127:76] = '1;
      slot.mems[i].data[63] = 1'b1;
      slot.mems[i].data[23:19] = '1;
      slot.mems[i].data[15] = 1'b1;
      slot.mems[i].data[7:2] = '1;
    end
  end
  slot.id = {slot.id, " with reserved bits set"};
  run_slot(slot);
endtask

// REGISTERS
typedef struct {
  logic [11:0] offset;
  logic [31:0] mask;
} rw_reg_t;

task automatic rw_registers(ref rw_reg_t list[$]);
  list.delete();
  list.push_back('{RegCtrl, 32'h0000_0001});
  list.push_back('{RegIrqEnable, IrqMask});
  list.push_back('{RegTableAddrLo, 32'hFFFF_FFFF});
  list.push_back('{RegTableAddrHi, 32'h0000_00FF});
  list.push_back('{RegTableCount, 32'h0000_00FF});
  list.push_back('{RegResultAddrLo, 32'hFFFF_FFFF});
  list.push_back('{RegResultAddrHi, 32'h0000_00FF});
  list.push_back('{RegSlotCfg, 32'h0000_0007});
  for (int a = 0; a < 5; a++) list.push_back('{RegEscThreshold + 12'(4 * a), 32'hFFFF_FFFF});
  list.push_back('{RegBudget, 32'h00FF_FFFF});
  list.push_back('{RegSsLsize, 32'hFFFF_FFFF});
  for (int k = 0; k < 8; k++) list.push_back('{RegRnti + 12'(4 * k), 32'h0F00_FFFF});
  for (int c = 0; c < 4; c++) begin
    list.push_back('{RegCoresetGeom + 12'(8 * c), 32'h7173_FF7F});
    list.push_back('{RegCoresetShift + 12'(8 * c), 32'h0000_01FF});
  end
  for (int p = 0; p < PbchNum; p++) list.push_back('{RegPbchJob + 12'(4 * p), PbchJobMask});
  list.push_back('{RegUciAddrLo, 32'hFFFF_FFFF});
  list.push_back('{RegUciAddrHi, 32'h0000_00FF});
  list.push_back('{RegUciCount, 32'h0000_00FF});
endtask

function automatic logic [31:0] strobe_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

task automatic irq_level_expect(input bit expected, input string what);
  repeat (2) @(posedge clk);
  note(irq == expected, $sformatf("%s: irq %b, expected %b", what, irq, expected));
endtask

task automatic test_registers();
  rw_reg_t list[$];
  logic [31:0] shadow[logic [11:0]];
  logic [31:0] value;
  logic error;
  entry_plan_t plan[$];
  case_expect_t expects[$];
  int baseline[CounterNum];
  logic [11:0] unmapped[$];
  rw_registers(list);

  // Reset values
  reg_expect(RegId, IdValue, '1, "reset value");
  reg_expect(RegCtrl, 32'd0, '1, "reset value");
  reg_expect(RegIrqEnable, 32'd0, '1, "reset value");
  expect_reset_state("reset value");
  foreach (list[i]) reg_expect(list[i].offset, 32'd0, '1, "reset value");
  reg_expect(RegPbchFloor, PbchFloorReset, '1, "reset value");

  // The floor is the only next-slot register with a nonzero reset value
  list.push_back('{RegPbchFloor, 32'h0000_FFFF});

  // Read and write, full and partial strobes
  foreach (list[i]) begin
    logic [31:0] pattern;
    pattern = $urandom;
    reg_write(list[i].offset, pattern);
    reg_expect(list[i].offset, pattern & list[i].mask, '1, "full write");
    reg_write(list[i].offset, ~pattern);
    reg_expect(list[i].offset, ~pattern & list[i].mask, '1, "full write");
    shadow[list[i].offset] = ~pattern & list[i].mask;
  end
  for (int round = 0; round < 3; round++) begin
    foreach (list[i]) begin
      logic [31:0] pattern;
      logic [ 3:0] strb;
      pattern = $urandom;
      strb = 4'($urandom_range(15, 0));
      reg_write(list[i].offset, pattern, strb);
      shadow[list[i].offset] = (shadow[list[i].offset] & ~strobe_mask(strb) |
                                pattern & strobe_mask(strb)) & list[i].mask;
    end
    foreach (list[i]) reg_expect(list[i].offset, shadow[list[i].offset], '1, "pstrb write");
  end

  // Read-only and write-only registers
  apb.write(RegId, 32'h1234_5678, 4'hF, error);
  note(!error, "write to ID raised pslverr");
  reg_expect(RegId, IdValue, '1, "ID after a write");
  apb.write(RegStatus, 32'hFFFF_FFFF, 4'hF, error);
  note(!error, "write to STATUS raised pslverr");
  reg_expect(RegStatus, 32'd0, '1, "STATUS after a write");
  apb.write(RegStatusPop, 32'hFFFF_FFFF, 4'hF, error);
  note(!error, "write to STATUS_POP raised pslverr");
  apb.write(RegSlotStart, 32'hFFFF_FFFE, 4'hF, error);
  note(!error, "write of 0 to SLOT_START[0] raised pslverr");
  apb.read(RegSlotStart, value, error);
  note(!error, "read of SLOT_START raised pslverr");
  reg_expect(RegStatus, 32'd0, '1, "STATUS after SLOT_START[0] = 0");

  // Unmapped addresses
  unmapped = '{
      12'h01C,
      12'h020,
      12'h0FC,
      12'h118,
      12'h138,
      12'h13C,
      12'h160,
      12'h17C,
      12'h1B8,
      12'h1FC,
      12'h23C,
      12'h300,
      12'hFFC
  };
  foreach (unmapped[i]) begin
    apb.read(unmapped[i], value, error);
    note(error && value == 0, $sformatf(
         "read of unmapped %h: pslverr %b, data %h", unmapped[i], error, value));
    apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, error);
    note(error, $sformatf("write to unmapped %h: pslverr %b", unmapped[i], error));
  end
  foreach (list[i]) reg_expect(list[i].offset, shadow[list[i].offset], '1, "after unmapped writes");

  // The slots below have no PBCH or UCI job
  for (int p = 0; p < PbchNum; p++) reg_write(RegPbchJob + 12'(4 * p), 32'd0);
  reg_write(RegUciCount, 32'd0);

  // Counters clear on any write
  reg_write(RegIrqStatus, IrqMask);
  axis.send(1'b0, 0, random_llrs(), PKT_BAD_KEEP);
  repeat (8) @(posedge clk);
  reg_expect(counter_addr(CNT_STREAM_ERR), 32'd1, '1, "stream error counter");
  reg_write(counter_addr(CNT_STREAM_ERR), 32'h0000_0100, 4'b0010);
  reg_expect(counter_addr(CNT_STREAM_ERR), 32'd0, '1, "counter after a write");

  // Causes, W1C and the irq level
  reg_write(RegIrqEnable, 32'd0);
  reg_write(RegCtrl, 32'd0);
  mem.clear();
  program_plan(plan, ScratchTable, ScratchResult, 0, 1'b0, 1'b1, expects);
  finish_plan("empty slot", ScratchResult, expects, seq);
  reg_expect(RegIrqStatus, 32'h0000_0009, '1, "IRQ_STATUS after a stream error and a slot end");
  reg_expect(RegStatus, {8'd0, seq, 16'd0}, '1, "STATUS after one slot");
  irq_level_expect(1'b0, "no cause enabled");
  reg_write(RegIrqEnable, 32'h0000_0008);
  irq_level_expect(1'b1, "STREAM_ERR enabled");
  reg_write(RegIrqEnable, 32'h0000_0002);
  irq_level_expect(1'b0, "only DCI_FOUND enabled");
  reg_write(RegIrqStatus, 32'h0000_0000);
  reg_expect(RegIrqStatus, 32'h0000_0009, '1, "IRQ_STATUS after writing zeros");
  reg_write(RegIrqStatus, 32'hFFFF_FFFF, 4'b0010);
  reg_expect(RegIrqStatus, 32'h0000_0009, '1, "IRQ_STATUS after W1C of byte 1 only");
  reg_write(RegIrqEnable, 32'h0000_0008);
  reg_write(RegIrqStatus, 32'h0000_0008);
  reg_expect(RegIrqStatus, 32'h0000_0001, '1, "IRQ_STATUS after clearing STREAM_ERR");
  irq_level_expect(1'b0, "STREAM_ERR cleared");
  reg_write(RegIrqEnable, IrqMask);
  irq_level_expect(1'b1, "every cause enabled");
  reg_write(RegIrqStatus, 32'h0000_0001);
  irq_level_expect(1'b0, "every cause cleared");
  reg_expect(RegIrqStatus, 32'd0, '1, "IRQ_STATUS after clearing SLOT_DONE");

  // STATUS_AVAIL with a one-entry slot, enabled alone
  reg_write(RegIrqEnable, 32'h0000_0004);
  program_coresets();
  plan.push_back(invalid_entry(0));
  program_plan(plan, ScratchTable, ScratchResult, 1, 1'b1, 1'b1, expects);
  finish_plan("one-entry slot", ScratchResult, expects, seq, 1'b0);
  irq_level_expect(1'b1, "STATUS_AVAIL enabled");
  reg_expect(RegStatus, {8'd0, seq, 1'b0, 7'd1, 8'd0}, '1, "STATUS with one status word");
  reg_write(RegIrqStatus, IrqMask);
  irq_level_expect(1'b0, "STATUS_AVAIL cleared");
  begin
    word_expect_t words[$];
    expect_words(expects, seq, words);
    check_status_words("one-entry slot", words);
  end
  reg_write(RegIrqEnable, 32'd0);
endtask

// Q-CHANNEL
task automatic quiet_qactive(input string what);
  repeat (6) @(posedge clk);
  note(!qactive, $sformatf("%s: qactive high with nothing pending", what));
endtask

task automatic test_qchannel();
  q_outcome_e outcome;
  bit ok;
  bit sent;
  slot_case first;
  slot_case second;
  word_expect_t words[$];
  logic [7:0] seq_first;
  read_cases(4);
  mem.set_profile(0, 20, 70, 20);

  // Idle request, drain policy
  reg_write(RegCtrl, 32'd0);
  quiet_qactive("idle before a request");
  qch.request(4000, outcome);
  note(outcome != Q_NONE, "idle request with CTRL[0] = 0: no response");
  $display("qchannel: idle request with CTRL[0] = 0 was %s", outcome.name());
  if (outcome == Q_ACCEPTED) begin
    // A stream beat while stopped must wait and raise qactive
    sent = 1'b0;
    fork
      begin
        axis.send(cases[0].pkts[0].half, cases[0].pkts[0].cce, cases[0].pkts[0].llrs, PKT_GOOD,
                  1'b1);
        sent = 1'b1;
      end
    join_none
    repeat ($urandom_range(200, 50)) @(posedge clk);
    note(qactive, "stream beat waiting while stopped, qactive low");
    note(!sent, "stream packet taken while stopped");
    qch.release_request(4000, ok);
    note(ok, "no return to run after the request was withdrawn");
    while (!sent) @(posedge clk);
  end else begin
    qch.release_request(4000, ok);
    note(ok, "qdeny stayed high after the request was withdrawn");
    axis.send(cases[0].pkts[0].half, cases[0].pkts[0].cce, cases[0].pkts[0].llrs);
  end
  mem.clear();
  load_tables(cases[0]);
  for (int i = 1; i < cases[0].pkts.size(); i++)
    axis.send(cases[0].pkts[i].half, cases[0].pkts[i].cce, cases[0].pkts[i].llrs);
  program_slot(cases[0]);
  finish_slot(cases[0], seq);

  // Request in mid-decode, with a second slot behind the first
  first  = cases[1];
  second = cases[2];
  first.relocate(1'b0, 40'd0);
  second.relocate(1'b1, RelocateStep);
  mem.clear();
  load_tables(first);
  load_tables(second);
  send_packets(first);
  send_packets(second);
  program_slot(first);
  seq_first = seq;
  program_slot(second);
  note(qactive, "qactive low with two slots pending");
  repeat ($urandom_range(400, 50)) @(posedge clk);
  qch.request(100_000, outcome);
  note(outcome != Q_NONE, "request in mid-decode: no response");
  $display("qchannel: request in mid-decode with CTRL[0] = 0 was %s", outcome.name());
  repeat ($urandom_range(300, 20)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, "no return to run after a request in mid-decode");
  slots_done += 2;
  wait_slots_done(slots_done, "slots around a request");
  sb.check_slot(first.id, first.result_addr(), first.expects, seq_first);
  cover_slot(first);
  sb.check_slot(second.id, second.result_addr(), second.expects, seq);
  cover_slot(second);
  sb.check_leftover("slots around a request");
  expect_words(first.expects, seq_first, words);
  expect_words(second.expects, seq, words);
  check_status_words("slots around a request", words);

  // Deny policy with a slot pending
  reg_write(RegCtrl, 32'd1);
  mem.clear();
  load_tables(cases[3]);
  send_packets(cases[3]);
  program_slot(cases[3]);
  qch.request(4000, outcome);
  note(outcome == Q_DENIED, $sformatf(
       "request with CTRL[0] = 1 and a slot pending was %s, expected Q_DENIED", outcome.name()));
  repeat ($urandom_range(50, 5)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, "no return to run after a denied request");
  finish_slot(cases[3], seq);

  // Deny policy while idle
  quiet_qactive("idle after the slots");
  qch.request(4000, outcome);
  note(outcome != Q_NONE, "idle request with CTRL[0] = 1: no response");
  $display("qchannel: idle request with CTRL[0] = 1 was %s", outcome.name());
  repeat ($urandom_range(50, 5)) @(posedge clk);
  qch.release_request(4000, ok);
  note(ok, "no return to run after an idle request with CTRL[0] = 1");
  reg_write(RegCtrl, 32'd0);
  quiet_qactive("idle at the end");
endtask

// FEATURES BEYOND THE SINGLE CANDIDATE
// Copies of one candidate form one job, and every copy reports the same result
task automatic test_merge();
  slot_case slot;
  logic [127:0] beat;
  case_expect_t copies[$];
  int entries[$];
  read_cases(1);
  mem.set_profile(0, 20, 70, 20);
  slot = cases[0];
  note(slot.reg_value(RegTableCount, 0) == 1 && slot.expects.size() == 1,
       "merge test needs a single-candidate slot first");
  void'(slot.find_mem({slot.table_addr() [39:4], 4'd0}, beat));
  entries = '{0, 5, 9, 33};
  // Only the rules that hold under any CORESET setup
  for (int i = 1; i < 40; i++) begin
    entry_plan_t entry;
    entry = invalid_entry(i % 6);
    slot.mems.push_back('{slot.table_addr() + 40'(16 * i), i inside {entries} ? beat : entry.beat});
  end
  foreach (slot.regs[i]) if (slot.regs[i].offset == RegTableCount) slot.regs[i].value = 40;
  for (int i = 0; i < 40; i++) begin
    case_expect_t expected;
    if (i inside {entries}) begin
      expected = slot.expects[0];
      expected.record[RecEntryLsb+:6] = 6'(i);
    end else begin
      expected.record = plain_record(StInvalid, i, unpack_desc(invalid_entry(i % 6).beat).a, 8'd0);
      expected.mask   = '1;
    end
    expected.entry = i;
    copies.push_back(expected);
  end
  slot.expects = copies;
  slot.id = {slot.id, " copied to entries 0, 5, 9 and 33"};
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  slots_done++;
  wait_slots_done(slots_done, slot.id);
  check_decoded_once(slot, entries);
  sb.check_slot(slot.id, slot.result_addr(), slot.expects, seq);
  cover_slot(slot);
  sb.check_leftover(slot.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

// Copies decoded as one job report the same decode cycles, and their write responses lie
// closer together than one decode. Copies decoded one by one would be a decode apart.
task automatic check_decoded_once(input slot_case slot, input int entries[$]);
  longint first;
  longint last;
  logic [15:0] cycles;
  int seen;
  logic [39:0] base;
  base  = {slot.result_addr() [39:5], 5'd0};
  first = -1;
  last  = -1;
  seen  = 0;
  foreach (sb.writes[w]) begin
    if (!(int'((sb.writes[w].addr - base) >> 5) inside {entries}) ||
        sb.writes[w].addr[4:0] != 0 || sb.writes[w].addr - base >= 40'(64 * 32))
      continue;
    if (seen == 0) cycles = sb.writes[w].record[RecCyclesLsb+:16];
    note(sb.writes[w].record[RecCyclesLsb+:16] == cycles, $sformatf(
         "merge: entry %0d reports %0d decode cycles, another copy %0d",
         (sb.writes[w].addr - base) >> 5,
         sb.writes[w].record[RecCyclesLsb+:16],
         cycles
         ));
    if (first < 0 || sb.writes[w].response_cycle < first) first = sb.writes[w].response_cycle;
    if (sb.writes[w].response_cycle > last) last = sb.writes[w].response_cycle;
    seen++;
  end
  note(seen == entries.size() && cycles != 0, $sformatf(
       "merge: %0d copy records, decode cycles %0d", seen, cycles));
  note(last - first < longint'(cycles), $sformatf(
       "merge: copy records answered over %0d cycles, one decode takes %0d", last - first, cycles));
endtask

// MODEL COUNTS
int counts_due[CounterNum];  // model counts since the counters were last cleared

function automatic void counts_add(input slot_case slot);
  note(slot.has_counts, $sformatf("slot %s: the case file gives no counter values", slot.id));
  for (int i = 0; i < CounterNum; i++) counts_due[i] += slot.counts[i];
endfunction

// Reads every counter and compares the whole word with the model's count. The counters
// saturate at 16 bits and reads leave them as they are. A counter that disagrees is taken
// at the value read, so one lost or extra event fails one check and not every later one.
task automatic counts_check(input string what);
  for (int i = 0; i < CounterNum; i++) begin
    counter_e counter;
    logic [31:0] value;
    logic [31:0] expected;
    counter = counter_e'(i);
    expected = counts_due[i] > 'hFFFF ? 32'hFFFF : 32'(counts_due[i]);
    reg_read(counter_addr(counter), value);
    note(value === expected, $sformatf(
         "%s: %s reads %0d, the model expects %0d", what, counter.name(), value, expected));
    if (value !== expected) counts_due[i] = int'(value[15:0]);
  end
endtask

// Any write clears a counter, whatever its data and strobes
task automatic counts_clear(input string what);
  for (int i = 0; i < CounterNum; i++)
    reg_write(counter_addr(counter_e'(i)), $urandom, 4'($urandom_range(15, 0)));
  foreach (counts_due[i]) counts_due[i] = 0;
  slots_done = 0;
  counts_check(what);
endtask

// MULTI-CANDIDATE SLOTS
// Every slot alone, then pairs on both contexts, then the busiest slot stopped by its budget
// half way. Expected records and counts come from the model, except where the budget cuts
// the slot.
task automatic test_multi();
  longint slot_cycles[$];
  longint started;
  int busiest;
  read_cases(4);
  axis.gap_percent = 30;
  apb.max_gap = 2;
  counts_check("counters after reset");
  foreach (cases[i]) begin
    mem.set_profile(0, 20, 70, 20);
    $display("cycle %0d: slot %s", cycle, cases[i].id);
    mem.clear();
    load_tables(cases[i]);
    send_packets(cases[i]);
    program_slot(cases[i]);
    started = cycle;
    finish_slot(cases[i], seq);
    slot_cycles.push_back(cycle - started);
    counts_add(cases[i]);
    counts_check($sformatf("slot %s", cases[i].id));
  end

  // The pairs start from cleared counters
  counts_clear("counters cleared before the pairs");

  // Pairs whose status words fit the FIFO together
  for (int i = 0; i + 1 < cases.size(); i += 2) begin
    slot_case first;
    slot_case second;
    logic [7:0] seq_first;
    word_expect_t words[$];
    first  = cases[i];
    second = cases[i+1];
    if (first.expects.size() + second.expects.size() > StatusFifoDepth) continue;
    first.relocate(1'b0, 40'd0);
    second.relocate(1'b1, RelocateStep);
    mem.clear();
    load_tables(first);
    load_tables(second);
    send_packets(first);
    send_packets(second);
    program_slot(first);
    seq_first = seq;
    program_slot(second);
    slots_done += 2;
    wait_slots_done(slots_done, "slots on both contexts");
    sb.check_slot(first.id, first.result_addr(), first.expects, seq_first);
    cover_slot(first);
    sb.check_slot(second.id, second.result_addr(), second.expects, seq);
    cover_slot(second);
    sb.check_leftover("slots on both contexts");
    expect_words(first.expects, seq_first, words);
    expect_words(second.expects, seq, words);
    check_status_words("slots on both contexts", words);
    reg_write(RegIrqStatus, IrqMask);
    counts_add(first);
    counts_add(second);
    counts_check($sformatf("slots %s and %s on both contexts", first.id, second.id));
  end

  busiest = 0;
  foreach (slot_cycles[i]) if (slot_cycles[i] > slot_cycles[busiest]) busiest = i;
  budget_cut(cases[busiest], 32'(slot_cycles[busiest] / 2));
  counts_check("counters read again at the end");
endtask

function automatic bit fixed_status(logic [3:0] status);
  return status inside {StInvalid, StLlrMissing, StDescError};
endfunction

// The budget ends the slot at one point of the decode order: every job before it reports as
// the model says, and every entry of the jobs from there on reports BUDGET.
task automatic budget_cut(input slot_case slot, input logic [31:0] budget);
  int job_of[int];
  bit model_escalated[int];
  bit seen_escalated[int];
  int order[$];
  desc_fields_t descs[int];
  bit cut[int];
  case_expect_t expects[$];
  logic [39:0] base;
  int cut_seen;
  slot.regs.insert(slot.regs.size() - 1, '{RegBudget, budget});
  slot.id = $sformatf("%s with a budget of %0d cycles", slot.id, budget);
  mem.clear();
  load_tables(slot);
  send_packets(slot);
  program_slot(slot);
  slots_done++;
  wait_slots_done(slots_done, slot.id);

  // Jobs of the slot in decode order, by the specification's key
  foreach (slot.expects[e]) begin
    logic [127:0] beat;
    int entry;
    entry = slot.expects[e].entry;
    void'(slot.find_mem({slot.table_addr() [39:4], 4'd0} + 40'(16 * entry), beat));
    descs[entry] = unpack_desc(beat);
    model_escalated[entry] = slot.expects[e].record[RecEscalatedBit];
    if (fixed_status(rec_status(slot.expects[e].record))) continue;
    job_of[entry] = entry;
    foreach (order[j]) begin
      desc_fields_t other;
      other = descs[order[j]];
      if (other.coreset == descs[entry].coreset && other.first_cce == descs[entry].first_cce &&
          other.al == descs[entry].al && other.a == descs[entry].a &&
          other.c_init == descs[entry].c_init)
        job_of[entry] = order[j];
    end
    if (job_of[entry] == entry) begin
      int at;
      at = order.size();
      for (int j = order.size() - 1; j >= 0; j--) if (descs[order[j]].al < descs[entry].al) at = j;
      order.insert(at, entry);
    end
  end

  // Which jobs the budget cut, from the records seen
  base = {slot.result_addr() [39:5], 5'd0};
  foreach (sb.writes[w]) begin
    int entry;
    if (sb.writes[w].addr - base >= 40'(64 * 32)) continue;
    entry = int'((sb.writes[w].addr - base) >> 5);
    seen_escalated[entry] = sb.writes[w].record[RecEscalatedBit];
    if (job_of.exists(entry) && rec_status(sb.writes[w].record) == StBudget) cut[job_of[entry]] = 1;
  end
  cut_seen = -1;
  foreach (order[j]) begin
    if (cut.exists(order[j]) && cut_seen < 0) cut_seen = j;
    if (cut_seen >= 0) cut[order[j]] = 1;
  end
  note(cut_seen >= 0, $sformatf("slot %s: no job was cut by the budget", slot.id));

  foreach (slot.expects[e]) begin
    case_expect_t expected;
    int entry;
    expected = slot.expects[e];
    entry = expected.entry;
    if (job_of.exists(entry) && cut.exists(job_of[entry])) begin
      expected.record = plain_record(StBudget, entry, descs[entry].a, 8'd0);
      expected.mask = ~(RecLsizeMask | RecEscalatedMask);
    end
    expects.push_back(expected);
  end
  sb.check_slot(slot.id, slot.result_addr(), expects, seq);
  cover_slot(slot);
  sb.check_leftover(slot.id);
  begin
    word_expect_t words[$];
    expect_words(expects, seq, words);
    check_status_words(slot.id, words);
  end

  // Counts of the cut slot. A job that escalates counts once the budget lets its first decode
  // end, and only the escalated flag of its BUDGET records shows whether that happened.
  slot.counts[CNT_BUDGET] = 1;
  slot.counts[CNT_DCI_FOUND] = 0;
  foreach (expects[e]) if (rec_status(expects[e].record) == StFound) slot.counts[CNT_DCI_FOUND]++;
  slot.counts[CNT_ESCALATED] = 0;
  foreach (order[j]) begin
    int entry;
    entry = order[j];
    if (cut_seen < 0 || j < cut_seen) begin
      slot.counts[CNT_ESCALATED] += int'(model_escalated[entry]);
    end else if (j == cut_seen && seen_escalated.exists(entry) && seen_escalated[entry]) begin
      note(model_escalated[entry], $sformatf(
           "slot %s: job of entry %0d stopped in a second decode the model does not predict",
           slot.id,
           entry
           ));
      slot.counts[CNT_ESCALATED] += int'(model_escalated[entry]);
    end
  end
  counts_add(slot);
  counts_check(slot.id);
  reg_write(RegIrqStatus, IrqMask);
endtask

// 64 CANDIDATES AT N = 512
longint slot64_start;
longint slot64_end;
bit slot64_armed;

always @(posedge clk) begin
  if (slot64_armed && m_axi_arvalid && slot64_start < 0) slot64_start = cycle;
  if (slot64_armed && m_axi_bvalid && m_axi_bready) slot64_end = cycle;
end

task automatic test_slot64();
  int fd;
  string path;
  int dropped;
  int overflows;
  read_cases(1);
  note(cases[0].reg_value(RegTableCount, 0) == 64, "slot64: the first slot is not a 64-entry table");
  mem.set_profile(20, 20, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  mem.clear();
  load_tables(cases[0]);
  send_packets(cases[0]);
  slot64_start = -1;
  slot64_end   = -1;
  slot64_armed = 1'b1;
  program_slot(cases[0]);
  dropped = cases[0].expects.size() > StatusFifoDepth ? cases[0].expects.size() - StatusFifoDepth
      : 0;
  finish_slot(cases[0], seq, 1'b0, 1'b1, dropped);
  slot64_armed = 1'b0;
  counter_read(CNT_FIFO_OVERFLOW, overflows);
  note(overflows == dropped, $sformatf("slot64: CNT_FIFO_OVERFLOW %0d, expected %0d", overflows,
                                       dropped));
  note(slot64_start >= 0 && slot64_end >= 0, "slot64: no record arrived");
  if (slot64_start < 0 || slot64_end < 0) return;
  $display("slot64: %0d cycles from the first descriptor read request to the last write response (target 95000)",
           slot64_end - slot64_start);
  if (!$value$plusargs("slot64_file=%s", path)) path = "slot64.txt";
  fd = $fopen(path, "w");
  if (fd == 0) begin
    note(0, $sformatf("slot64: cannot write %s", path));
    return;
  end
  $fdisplay(fd, "%0d", slot64_end - slot64_start);
  $fclose(fd);
endtask

// A budget of one cycle ends the slot before any decode
task automatic test_budget();
  slot_case slot;
  case_expect_t expects[$];
  int baseline[CounterNum];
  int changes[int];
  read_cases(1);
  mem.set_profile(0, 20, 70, 20);
  slot = cases[0];
  slot.regs.insert(slot.regs.size() - 1, '{RegBudget, 32'd1});
  foreach (slot.expects[e]) begin
    case_expect_t expected;
    expected.entry = slot.expects[e].entry;
    expected.record =
        plain_record(StBudget, expected.entry, slot.expects[e].record[RecALsb+:8], 8'd0);
    expected.mask = ~(RecLsizeMask | RecEscalatedMask);
    expects.push_back(expected);
  end
  slot.expects = expects;
  slot.id = {slot.id, " with a one-cycle budget"};
  counters_read(baseline);
  run_slot(slot);
  changes[CNT_BUDGET] = 1;
  counters_expect(baseline, changes, "budget");

  begin
    int pick;
    pick = -1;
    for (int i = 1; i < cases.size(); i++) if (pick < 0 && long_decode_slot(cases[i])) pick = i;
    if (pick < 0) note(0, "budget: no single-candidate slot at AL 8 or 16 and L = 8");
    else budget_in_decode(cases[pick]);
  end
  budget_in_escalation();
endtask
