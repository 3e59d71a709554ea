module tb_atl_regs;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;

  // REGISTER MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegSlotStart = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegStatusPop = 12'h018;
  localparam logic [11:0] RegTableLo = 12'h100;
  localparam logic [11:0] RegTableHi = 12'h104;
  localparam logic [11:0] RegTableCount = 12'h108;
  localparam logic [11:0] RegResultLo = 12'h10C;
  localparam logic [11:0] RegResultHi = 12'h110;
  localparam logic [11:0] RegSlotCfg = 12'h114;
  localparam logic [11:0] RegBudget = 12'h11C;
  localparam logic [11:0] RegSsLsize = 12'h120;
  localparam logic [11:0] RegEscThreshold = 12'h124;  // AL 1, then one word per AL
  localparam logic [11:0] RegRnti = 12'h140;
  localparam logic [11:0] RegCoresetGeom = 12'h180;
  localparam logic [11:0] RegCoresetShift = 12'h184;
  localparam logic [11:0] RegCounter = 12'h200;

  // Counter order and the causes of each event source
  typedef enum int {
    EV_STREAM_ERR,
    EV_DESC_ERR,
    EV_INVALID,
    EV_LLR_MISSING,
    EV_BUDGET,
    EV_SLOT_DONE,
    EV_ESCALATED,
    EV_DCI_FOUND,
    EV_RESULT_ERR,
    EV_FIFO_OVERFLOW
  } event_e;
  localparam int EventNum = 10;

  // Counter address index and cause bit of each event, -1 for none
  function automatic int event_counter(int ev);
    case (ev)
      EV_STREAM_ERR: return 0;
      EV_DESC_ERR: return 4;
      EV_INVALID: return 5;
      EV_LLR_MISSING: return 6;
      EV_RESULT_ERR: return 7;
      EV_FIFO_OVERFLOW: return 8;
      EV_BUDGET: return 9;
      EV_ESCALATED: return 10;
      EV_DCI_FOUND: return 11;
      EV_SLOT_DONE: return 12;
      default: return -1;
    endcase
  endfunction

  function automatic int event_cause(int ev);
    case (ev)
      EV_SLOT_DONE: return 0;
      EV_DCI_FOUND: return 1;
      EV_STREAM_ERR: return 3;
      EV_DESC_ERR: return 6;
      EV_RESULT_ERR: return 7;
      EV_FIFO_OVERFLOW: return 8;
      EV_BUDGET: return 9;
      default: return -1;
    endcase
  endfunction

  localparam int CntStartRefused = 1;
  localparam int CntHalfRefused = 2;
  localparam int CntTableOverrun = 3;
  localparam int CauseStatusAvail = 2;
  localparam int CauseTableOverrun = 4;
  localparam int CauseHalfRefused = 5;

  // Writable bits of each register from the register table
  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    case (addr)
      RegCtrl: return 32'h0000_0001;
      RegIrqEnable: return 32'h0000_03FF;
      RegTableLo, RegResultLo, RegSsLsize: return 32'hFFFF_FFFF;
      RegTableHi, RegResultHi, RegTableCount: return 32'h0000_00FF;
      RegSlotCfg: return 32'h0000_0007;
      RegBudget: return 32'h00FF_FFFF;
      default: ;
    endcase
    if (addr >= RegEscThreshold && addr < RegEscThreshold + 20) return 32'hFFFF_FFFF;
    if (addr >= RegRnti && addr < RegRnti + 32) return 32'h0F00_FFFF;
    if (addr >= RegCoresetGeom && addr < RegCoresetGeom + 32) begin
      if (addr[2] == 1'b0) return 32'h7173_FF7F;
      return 32'h0000_01FF;
    end
    return 32'h0;
  endfunction

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic core_busy;
  logic policy_deny;
  logic irq;

  always #5 clk = ~clk;

  atl_apb_if apb ();
  atl_slot_if slot ();
  atl_evt_if evt ();
  atl_stat_if stat ();

  atl_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .slot(slot),
      .evt(evt),
      .stat(stat),
      .core_busy(core_busy),
      .policy_deny(policy_deny),
      .irq(irq)
  );

  `include "dv/unit/common/atl_tb_check.svh"

  // SCHEDULER AND STORE MODEL
  logic [1:0] ctx_busy;
  logic [1:0] half_sealed;
  logic [1:0] ctx_half;
  logic release_valid;
  logic release_ctx;
  logic sched_stall = 1'b0;  // starts are shown but not taken

  assign slot.ctx_busy = ctx_busy;
  assign slot.half_sealed = half_sealed;
  assign slot.release_valid = release_valid;
  assign slot.release_ctx = release_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_busy <= '0;
      half_sealed <= '0;
    end else begin
      if (release_valid) begin
        ctx_busy[release_ctx] <= 1'b0;
        half_sealed[ctx_half[release_ctx]] <= 1'b0;
      end
      if (slot.start && !sched_stall) begin
        ctx_busy[slot.start_ctx] <= 1'b1;
        half_sealed[slot.start_half] <= 1'b1;
        ctx_half[slot.start_ctx] <= slot.start_half;
      end
    end
  end

  // STATUS FIFO MODEL
  typedef struct {
    logic [5:0] entry;
    logic [3:0] status;
    logic [2:0] rnti_idx;
    logic [7:0] seq;
  } word_t;

  word_t fifo[$];
  word_t push_word;
  logic push_request;
  int pops_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo.delete();
    end else begin
      if (stat.pop) begin
        if (fifo.size() == 0) check(0, "pop of an empty status FIFO");
        else void'(fifo.pop_front());
        pops_seen++;
      end
      if (push_request && fifo.size() < 64) fifo.push_back(push_word);
    end
    stat.empty <= fifo.size() == 0;
    stat.level <= 7'(fifo.size());
    stat.data  <= '0;
    if (fifo.size() != 0) begin
      stat.data.valid <= 1'b1;
      stat.data.entry <= fifo[0].entry;
      stat.data.status <= status_e'(fifo[0].status);
      stat.data.rnti_idx <= fifo[0].rnti_idx;
      stat.data.seq <= fifo[0].seq;
    end
  end

  function automatic logic [31:0] word_value(word_t w);
    return {1'b1, 7'd0, w.seq, 3'd0, w.rnti_idx, w.status, w.entry};
  endfunction

  // EVENTS
  logic [EventNum-1:0] event_drive;

  assign evt.stream_err = event_drive[EV_STREAM_ERR];
  assign evt.desc_err = event_drive[EV_DESC_ERR];
  assign evt.invalid = event_drive[EV_INVALID];
  assign evt.llr_missing = event_drive[EV_LLR_MISSING];
  assign evt.budget = event_drive[EV_BUDGET];
  assign evt.slot_done = event_drive[EV_SLOT_DONE];
  assign evt.escalated = event_drive[EV_ESCALATED];
  assign evt.dci_found = event_drive[EV_DCI_FOUND];
  assign evt.result_err = event_drive[EV_RESULT_ERR];
  assign evt.fifo_overflow = event_drive[EV_FIFO_OVERFLOW];

  task automatic pulse_event(int ev, int count = 1);
    repeat (count) begin
      @(negedge clk);
      event_drive[ev] = 1'b1;
      @(negedge clk);
      event_drive[ev] = 1'b0;
    end
  endtask

  // APB REQUESTER
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    logic done;
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = wdata;
    apb.pstrb = write ? strb : 4'h0;
    apb.pprot = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    done = 1'b0;
    while (!done) begin
      #1;
      done  = apb.pready;
      rdata = apb.prdata;
      err   = apb.pslverr;
      @(posedge clk);
      if (!done) @(negedge clk);
    end
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_transfer(1'b1, addr, data, strb, rdata, err);
    check(err == expect_err, $sformatf(
          "write 0x%03h pslverr %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic err;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    check(err == expect_err, $sformatf(
          "read 0x%03h pslverr %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    check(data == expected, $sformatf(
          "read 0x%03h %s: 0x%08h, expected 0x%08h", addr, what, data, expected));
  endtask

  // SHADOW OF THE NEXT-SLOT REGISTERS
  logic [31:0] shadow[logic [11:0]];
  logic [7:0] expected_seq;
  int expected_counter[13];
  logic [9:0] expected_irq;

  function automatic logic [11:0] rw_addr(int i);
    if (i < 6) return RegTableLo + 12'(4 * i);
    if (i < 13) return RegBudget + 12'(4 * (i - 6));
    if (i < 21) return RegRnti + 12'(4 * (i - 13));
    return RegCoresetGeom + 12'(4 * (i - 21));
  endfunction
  localparam int RwNum = 29;

  task automatic write_shadow(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    apb_write(addr, data, strb);
    shadow[addr] = ((shadow[addr] & ~byte_mask) | (data & byte_mask)) & rw_mask(addr);
  endtask

  // Slot context expected from the shadow, with field positions of the register table
  function automatic slot_ctx_t expected_ctx(logic [7:0] seq);
    slot_ctx_t ctx;
    logic [7:0] count;
    ctx.table_addr = {shadow[RegTableHi][7:0], shadow[RegTableLo][31:4], 4'h0};
    count = shadow[RegTableCount][7:0];
    ctx.table_count = count > 64 ? 7'd64 : count[6:0];
    ctx.result_addr = {shadow[RegResultHi][7:0], shadow[RegResultLo][31:5], 5'h0};
    for (int c = 0; c < 4; c++) begin
      logic [31:0] geom;
      geom = shadow[RegCoresetGeom+12'(8*c)];
      ctx.coreset[c].store_base = geom[6:0];
      ctx.coreset[c].cce_count = geom[15:8];
      ctx.coreset[c].duration = geom[17:16];
      ctx.coreset[c].bundle = geom[22:20];
      ctx.coreset[c].interleaved = geom[24];
      ctx.coreset[c].r = geom[30:28];
      ctx.coreset[c].shift = shadow[RegCoresetShift+12'(8*c)][8:0];
    end
    for (int k = 0; k < 8; k++) begin
      ctx.rnti[k] = shadow[RegRnti+12'(4*k)][15:0];
      ctx.expected[k] = shadow[RegRnti+12'(4*k)][27:24];
    end
    for (int s = 0; s < 16; s++) ctx.ss_lsize[s] = lsize_e'(shadow[RegSsLsize][2*s+:2]);
    for (int a = 0; a < AlNum; a++) begin
      ctx.esc_threshold[a] = shadow[RegEscThreshold+12'(4*a)][15:0];
      ctx.esc_threshold_l4[a] = shadow[RegEscThreshold+12'(4*a)][31:16];
    end
    ctx.esc_enable = shadow[RegSlotCfg][2];
    ctx.et_enable = shadow[RegSlotCfg][1];
    ctx.budget = shadow[RegBudget][23:0];
    ctx.half = shadow[RegSlotCfg][0];
    ctx.seq = seq;
    return ctx;
  endfunction

  // START MONITOR
  int starts_seen;
  logic last_start_ctx;
  logic last_start_half;
  slot_ctx_t last_ctx;

  always @(posedge clk) begin
    if (rst_n && slot.start) begin
      starts_seen++;
      last_start_ctx = slot.start_ctx;
      last_start_half = slot.start_half;
      last_ctx = slot.ctx[slot.start_ctx];
    end
  end

  task automatic release_slot(logic ctx);
    @(negedge clk);
    release_valid = 1'b1;
    release_ctx   = ctx;
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  task automatic do_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    foreach (shadow[a]) shadow[a] = '0;
    expected_seq = '0;
    foreach (expected_counter[i]) expected_counter[i] = 0;
    expected_irq = '0;
  endtask

  task automatic check_counters(string what);
    for (int i = 0; i < 13; i++) begin
      read_expect(RegCounter + 12'(4 * i), 32'(expected_counter[i]), $sformatf(
                  "counter %0d %s", i, what));
    end
    read_expect(RegIrqStatus, 32'(expected_irq), what);
  endtask

  task automatic clear_all();
    for (int i = 0; i < 13; i++) begin
      apb_write(RegCounter + 12'(4 * i), $urandom, 4'($urandom));
      expected_counter[i] = 0;
    end
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // Start request with its expected outcome
  task automatic slot_start(string expect_outcome);
    int starts_before;
    logic [7:0] count;
    starts_before = starts_seen;
    count = shadow[RegTableCount][7:0];
    apb_write(RegSlotStart, 32'h1);
    repeat (2) @(posedge clk);
    if (expect_outcome == "accept") begin
      expected_seq++;
      check(starts_seen == starts_before + 1, "accepted start gives one start pulse");
      check(last_start_half == shadow[RegSlotCfg][0], "start half");
      check(last_ctx == expected_ctx(expected_seq), "slot context copied from next-slot registers");
      if (count > 64) begin
        expected_counter[CntTableOverrun]++;
        expected_irq[CauseTableOverrun] = 1'b1;
      end
    end else begin
      check(starts_seen == starts_before, $sformatf(
            "refused start (%s) gives no pulse", expect_outcome));
      if (expect_outcome == "half") begin
        expected_counter[CntHalfRefused]++;
        expected_irq[CauseHalfRefused] = 1'b1;
      end else begin
        expected_counter[CntStartRefused]++;
        expected_irq[CauseTableOverrun] = 1'b1;
      end
    end
  endtask

  // A scheduler slow to take starts lets two of them wait, and the older one goes first
  task automatic two_waiting_starts();
    do_reset();
    sched_stall = 1'b1;
    write_shadow(RegTableCount, 32'd5);
    write_shadow(RegSlotCfg, 32'h0);
    apb_write(RegSlotStart, 32'h1);
    write_shadow(RegSlotCfg, 32'h1);
    apb_write(RegSlotStart, 32'h1);
    repeat (2) @(posedge clk);
    #1
    check(slot.start && slot.start_ctx == 1'b0 && slot.start_half == 1'b0,
          "older of two waiting starts shown first");
    @(negedge clk);
    sched_stall = 1'b0;
    @(posedge clk);
    #1
    check(slot.start && slot.start_ctx == 1'b1 && slot.start_half == 1'b1,
          "second waiting start shown after the first is taken");
    @(posedge clk);
    #1 check(!slot.start && ctx_busy == 2'b11, "both waiting starts taken");
  endtask

  // TESTS
  logic [31:0] data;

  initial begin
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    event_drive = '0;
    release_valid = 1'b0;
    release_ctx = 1'b0;
    core_busy = 1'b0;
    push_request = 1'b0;
    push_word = '{default: '0};
    ctx_half = '0;
    for (int i = 0; i < RwNum; i++) shadow[rw_addr(i)] = '0;
    do_reset();

    // Reset values
    read_expect(RegId, 32'h4154_4C01, "ID");
    read_expect(RegCtrl, 0);
    read_expect(RegStatus, 0);
    read_expect(RegSlotStart, 0);
    read_expect(RegIrqStatus, 0);
    read_expect(RegIrqEnable, 0);
    read_expect(RegStatusPop, 0);
    for (int i = 0; i < RwNum; i++) read_expect(rw_addr(i), 0, "reset");
    for (int i = 0; i < 13; i++) read_expect(RegCounter + 12'(4 * i), 0, "reset");

    // Unmapped and unaligned addresses
    begin
      automatic
      logic [11:0]
      unmapped[] = '{
          12'h01C,
          12'h020,
          12'h0FC,
          12'h118,
          12'h138,
          12'h13C,
          12'h160,
          12'h17C,
          12'h1A0,
          12'h1FC,
          12'h234,
          12'h800,
          12'hFFC,
          12'h001,
          12'h102,
          12'h203
      };
      foreach (unmapped[i]) begin
        apb_read(unmapped[i], data, 1'b1);
        check(data == 0, $sformatf("unmapped 0x%03h reads zero", unmapped[i]));
        apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
    end
    for (int i = 0; i < RwNum; i++) read_expect(rw_addr(i), 0, "after unmapped writes");

    // Read-only registers ignore writes without error
    apb_write(RegId, 32'h0);
    apb_write(RegStatus, 32'hFFFF_FFFF);
    apb_write(RegStatusPop, 32'hFFFF_FFFF);
    read_expect(RegId, 32'h4154_4C01, "ID after write");
    read_expect(RegStatus, 0, "STATUS after write");

    // Every RW register with random data and strobes
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < RwNum; i++) write_shadow(rw_addr(i), $urandom, 4'($urandom));
      for (int i = 0; i < RwNum; i++) read_expect(rw_addr(i), shadow[rw_addr(i)], "RW");
    end
    for (int s = 0; s < 4; s++) begin
      apb_write(RegCtrl, 32'(s & 1), {3'b0, s[1]});
      read_expect(RegCtrl, 32'(s == 3), "CTRL with strobe");
      check(policy_deny == (s == 3), "policy_deny follows CTRL[0]");
    end
    apb_write(RegCtrl, 0);
    apb_write(RegIrqEnable, 32'hFFFF_FFFF, 4'h1);
    read_expect(RegIrqEnable, 32'h0000_00FF, "IRQ_ENABLE low byte");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF, 4'h2);
    read_expect(RegIrqEnable, 32'h0000_03FF, "IRQ_ENABLE both bytes");

    // Events to counters and causes
    for (int ev = 0; ev < EventNum; ev++) begin
      int n;
      n = 1 + ev % 3;
      pulse_event(ev, n);
      if (event_counter(ev) >= 0) expected_counter[event_counter(ev)] += n;
      if (event_cause(ev) >= 0) expected_irq[event_cause(ev)] = 1'b1;
    end
    check_counters("after events");
    @(negedge clk);
    check(irq == 1'b1, "irq with causes and enables set");

    // Two simultaneous events
    @(negedge clk);
    event_drive = '1;
    @(negedge clk);
    event_drive = '0;
    for (int ev = 0; ev < EventNum; ev++) begin
      if (event_counter(ev) >= 0) expected_counter[event_counter(ev)]++;
    end
    check_counters("after all events at once");

    // W1C with strobes
    apb_write(RegIrqStatus, 32'h0000_0101, 4'h1);
    expected_irq[0] = 1'b0;
    read_expect(RegIrqStatus, 32'(expected_irq), "W1C low byte only");
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    expected_irq = '0;
    read_expect(RegIrqStatus, 0, "W1C all");
    @(negedge clk);
    check(irq == 1'b0, "irq low with no cause");

    // Cause without enable, then enable
    apb_write(RegIrqEnable, 32'h0);
    pulse_event(EV_BUDGET);
    expected_counter[9]++;
    expected_irq[9] = 1'b1;
    @(negedge clk);
    check(irq == 1'b0, "disabled cause keeps irq low");
    read_expect(RegIrqStatus, 32'(expected_irq), "disabled cause still sets its bit");
    apb_write(RegIrqEnable, 32'h200);
    @(negedge clk);
    check(irq == 1'b1, "enabling a set cause raises irq");
    apb_write(RegIrqStatus, 32'h200);
    expected_irq[9] = 1'b0;
    @(negedge clk);
    check(irq == 1'b0, "clearing the cause drops irq");

    // Set wins over a clearing write in the same cycle
    fork
      apb_write(RegIrqStatus, 32'h0000_0001);
      begin
        @(negedge clk);
        @(negedge clk);
        event_drive[EV_SLOT_DONE] = 1'b1;
        @(negedge clk);
        event_drive[EV_SLOT_DONE] = 1'b0;
      end
    join
    expected_counter[12]++;
    expected_irq[0] = 1'b1;
    read_expect(RegIrqStatus, 32'(expected_irq), "set wins over W1C");

    // Increment and clearing write in the same cycle
    fork
      apb_write(RegCounter + 12'(4 * 11), 32'h0);
      begin
        @(negedge clk);
        @(negedge clk);
        event_drive[EV_DCI_FOUND] = 1'b1;
        @(negedge clk);
        event_drive[EV_DCI_FOUND] = 1'b0;
      end
    join
    expected_counter[11] = 0;
    expected_irq[1] = 1'b1;
    check_counters("increment meets clear");

    // Saturation
    @(negedge clk);
    event_drive[EV_STREAM_ERR] = 1'b1;
    repeat (65_540) @(negedge clk);
    event_drive[EV_STREAM_ERR] = 1'b0;
    expected_counter[0] = 65535;
    expected_irq[3] = 1'b1;
    check_counters("saturated");
    pulse_event(EV_STREAM_ERR, 2);
    check_counters("still saturated");
    apb_write(RegCounter, 32'h0, 4'h0);
    expected_counter[0] = 0;
    check_counters("cleared by a write without strobes");
    clear_all();

    // SLOT START
    for (int i = 0; i < RwNum; i++) write_shadow(rw_addr(i), $urandom);
    write_shadow(RegTableCount, 32'd17);
    write_shadow(RegSlotCfg, 32'h6);  // half 0
    slot_start("accept");
    check(last_start_ctx == 1'b0, "first start takes context 0");
    read_expect(RegStatus, {8'h0, expected_seq, 8'h0, 4'h0, 4'b0101}, "one slot");

    // Start with the sealed half and one context free
    slot_start("half");
    write_shadow(RegSlotCfg, 32'h1);  // half 1
    write_shadow(RegTableCount, 32'd200);
    slot_start("accept");
    check(last_start_ctx == 1'b1, "second start takes context 1");
    check(last_ctx.table_count == 7'd64, "count over 64 truncated");
    read_expect(RegStatus, {8'h0, expected_seq, 8'h0, 4'h0, 4'b1111}, "two slots");

    // Both contexts busy and both halves sealed: the half is checked first
    slot_start("half");
    release_slot(1'b0);  // frees context 0 and half 0
    @(negedge clk);
    write_shadow(RegSlotCfg, 32'h1);
    slot_start("half");
    write_shadow(RegSlotCfg, 32'h0);
    write_shadow(RegTableCount, 32'd64);
    slot_start("accept");
    check(last_start_ctx == 1'b0, "freed context 0 reused");
    check(last_ctx.table_count == 7'd64, "count of 64 kept");

    // Both contexts busy with the named half open
    release_slot(1'b1);  // frees context 1 and half 1
    @(negedge clk);
    ctx_busy[1] = 1'b1;  // scheduler still holds context 1
    write_shadow(RegSlotCfg, 32'h1);
    slot_start("busy");
    check_counters("after start refusals");
    ctx_busy[1] = 1'b0;
    @(negedge clk);

    // Refused starts change nothing
    read_expect(RegStatus, {8'h0, expected_seq, 8'h0, 4'h0, 4'b0101}, "after refusals");

    // Start in the cycle of a release gets the freed context and half
    write_shadow(RegTableCount, 32'd3);
    slot_start("accept");  // context 1, half 1
    write_shadow(RegSlotCfg, 32'h0);
    fork
      slot_start("accept");
      begin
        @(negedge clk);
        @(negedge clk);
        release_valid = 1'b1;
        release_ctx   = 1'b0;
        @(negedge clk);
        release_valid = 1'b0;
      end
    join
    check(last_start_ctx == 1'b0, "start meeting a release takes the released context");

    // Next-slot writes after a start leave the context alone
    write_shadow(RegRnti, 32'hFFFF_FFFF);
    @(negedge clk);
    check(slot.ctx[0] == last_ctx, "context stable after next-slot write");
    check_counters("after slot starts");

    // Write then start in consecutive transfers
    release_slot(1'b0);
    release_slot(1'b1);
    @(negedge clk);
    write_shadow(RegSlotCfg, 32'h3);
    write_shadow(RegRnti + 12'd4, 32'h0A00_1234);
    slot_start("accept");
    check(last_ctx.rnti[1] == 16'h1234 && last_ctx.expected[1] == 4'hA,
          "start copies the value written just before");
    release_slot(last_start_ctx);
    @(negedge clk);
    clear_all();

    // STATUS FIFO
    read_expect(RegStatusPop, 0, "empty FIFO");
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      push_request = 1'b1;
      push_word = '{
          entry: 6'($urandom),
          status: 4'($urandom_range(0, 6)),
          rnti_idx: 3'($urandom),
          seq: 8'($urandom)
      };
      @(negedge clk);
      push_request = 1'b0;
    end
    expected_irq[CauseStatusAvail] = 1'b1;
    read_expect(RegIrqStatus, 32'(expected_irq), "STATUS_AVAIL after pushes");
    read_expect(RegStatus, {8'h0, expected_seq, 1'b0, 7'd5, 8'h0}, "FIFO level in STATUS");
    begin
      word_t expect_words[$];
      expect_words = fifo;
      for (int i = 0; i < 5; i++) begin
        read_expect(RegStatusPop, word_value(expect_words[i]), "status word");
      end
    end
    read_expect(RegStatusPop, 0, "drained FIFO");
    check(fifo.size() == 0, "every word popped once");

    // Push and pop in one cycle
    @(negedge clk);
    push_request = 1'b1;
    push_word = '{entry: 6'd9, status: 4'd1, rnti_idx: 3'd2, seq: 8'd7};
    @(negedge clk);
    push_request = 1'b0;
    apb_write(RegIrqStatus, 32'h4);
    expected_irq[CauseStatusAvail] = 1'b0;
    fork
      read_expect(RegStatusPop, word_value(
                  '{entry: 6'd9, status: 4'd1, rnti_idx: 3'd2, seq: 8'd7}),
                  "pop meeting a push");
      begin
        @(negedge clk);
        @(negedge clk);
        push_request = 1'b1;
        push_word = '{entry: 6'd10, status: 4'd0, rnti_idx: 3'd0, seq: 8'd7};
        @(negedge clk);
        push_request = 1'b0;
      end
    join
    expected_irq[CauseStatusAvail] = 1'b1;
    read_expect(RegIrqStatus, 32'(expected_irq), "STATUS_AVAIL when push meets pop");
    read_expect(RegStatusPop, word_value(
                '{entry: 6'd10, status: 4'd0, rnti_idx: 3'd0, seq: 8'd7}),
                "word pushed during a pop");
    read_expect(RegStatusPop, 0, "empty again");

    // Decoder busy in STATUS
    core_busy = 1'b1;
    read_expect(RegStatus, {8'h0, expected_seq, 8'h0, 4'h1, 4'h0}, "decoder busy");
    core_busy = 1'b0;

    // RESET IN MID-ACCESS
    write_shadow(RegBudget, 32'h0012_3456);
    fork
      begin
        logic [31:0] rdata;
        logic err;
        apb_transfer(1'b1, RegEscThreshold, 32'h0000_BEEF, 4'hF, rdata, err);
        check(err == 1'b0, "write held across reset completes without error");
      end
      begin
        @(negedge clk);
        @(negedge clk);  // access phase
        rst_n = 1'b0;
        #1 check(apb.pready == 1'b0, "pready low as soon as rst_n is low");
        repeat (3) begin
          @(negedge clk);
          check(apb.pready == 1'b0, "pready low in reset");
          check(irq == 1'b0, "irq low in reset");
        end
        rst_n = 1'b1;
        #1 check(apb.pready == 1'b0, "pready low in the first cycle after reset");
        foreach (shadow[a]) shadow[a] = '0;
        expected_seq = '0;
        foreach (expected_counter[i]) expected_counter[i] = 0;
        expected_irq = '0;
      end
    join
    shadow[RegEscThreshold] = 32'h0000_BEEF;
    read_expect(RegEscThreshold, 32'h0000_BEEF, "write completed after reset");
    read_expect(RegBudget, 0, "reset cleared the budget register");
    read_expect(RegStatus, 0, "STATUS after reset");

    // Reset in mid-access with the requester abandoning the transfer
    @(negedge clk);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b1;
    apb.paddr  = RegBudget;
    apb.pwdata = 32'hFFFF_FFFF;
    apb.pstrb  = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    read_expect(RegBudget, 0, "abandoned write not applied");

    // Write presented in the first cycle after reset, as setup (0) or access (1) phase
    for (int phase = 0; phase < 2; phase++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      apb.pwrite = 1'b1;
      apb.paddr  = RegIrqEnable;
      apb.pwdata = 32'h155;
      apb.pstrb  = 4'hF;
      if (phase == 1) apb.psel = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      apb.psel = 1'b1;
      apb.penable = phase == 1;
      #1 check(apb.pready == 1'b0, "no transfer taken in the first cycle after reset");
      @(negedge clk);
      apb.penable = 1'b1;
      #1 check(apb.pready == 1'b1, "pready high from the second cycle after reset");
      @(posedge clk);
      #1;
      apb.psel = 1'b0;
      apb.penable = 1'b0;
      read_expect(RegIrqEnable, 32'h155, $sformatf("write presented at reset exit (%0d)", phase));
    end

    // Read in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr  = RegId;
    @(negedge clk);
    rst_n = 1'b1;
    apb.penable = 1'b1;
    #1 check(apb.pready == 1'b0, "read waits in the first cycle after reset");
    @(negedge clk);
    #1
    check(
        apb.pready && apb.prdata == 32'h4154_4C01 && !apb.pslverr,
        "read held through reset exit returns ID");
    @(posedge clk);
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;

    two_waiting_starts();

    repeat (4) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atl_regs unit test failed");
    $finish;
  end

endmodule
