module atl_tb #(
    parameter int LMax = 8
);
  import atl_tb_pkg::*;

  localparam realtime Period = 1.74ns;
  localparam int PollInterval = 16;
  localparam int SlotTimeout = 400_000;  // cycles for one slot at the slowest memory setting
  localparam logic [39:0] RelocateStep = 40'h00_0010_0000;
  localparam logic [39:0] ScratchTable = 40'h12_3450_0000;
  localparam logic [39:0] ScratchResult = 40'h12_3460_0000;

  // PORTS OF THE BLOCK
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic [15:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [7:0] s_axis_tuser;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic irq;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  bit resp_low_set;  // turns OKAY into EXOKAY and SLVERR into DECERR at the block's inputs

  // DESIGN UNDER TEST
  atl_top #(
      .L_MAX(LMax),
      .N_MAX(512)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp | {1'b0, resp_low_set}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp | {1'b0, resp_low_set}),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  // BUS MODELS
  atl_tb_apb apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  atl_tb_axis axis (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tkeep(s_axis_tkeep),
      .tlast(s_axis_tlast),
      .tuser(s_axis_tuser)
  );

  atl_tb_mem mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  int axi_pending;
  always_comb axi_pending = mem.reads_pending() + mem.writes_pending();

  atl_tb_qch #(
      .Period(Period)
  ) qch (
      .clk(clk),
      .rst_n(rst_n),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive),
      .arvalid(m_axi_arvalid),
      .awvalid(m_axi_awvalid),
      .wvalid(m_axi_wvalid),
      .s_axis_tready(s_axis_tready),
      .axi_pending(axi_pending)
  );

  // SCOREBOARD AND CHECKERS
  atl_tb_sb sb (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr(m_axi_awaddr),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bresp(m_axi_bresp)
  );

  atl_tb_axi_chk axi_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rlast(m_axi_rlast)
  );

  atl_tb_port_chk port_chk (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .arvalid(m_axi_arvalid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .awvalid(m_axi_awvalid),
      .wvalid(m_axi_wvalid),
      .wlast(m_axi_wlast),
      .bready(m_axi_bready),
      .rready(m_axi_rready),
      .irq(irq),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  // CLOCK AND WATCHDOG
  longint cycle;
  longint max_cycles = 20_000_000;
  string  test_name;

  // The Q-channel controller gates clk. free_clk keeps running, for partners on their own clock.
  bit free_clk = 1'b0;

  initial
    forever begin
      #(Period / 2);
      free_clk = ~free_clk;
      clk = free_clk && !qch.clock_off;
    end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      note(0, $sformatf("watchdog: test %s still running after %0d cycles", test_name, cycle));
      finish();
    end
  end

  // RESULTS
  int passed;
  int failed;

  function automatic void note(bit ok, string message);
    if (ok) passed++;
    else begin
      failed++;
      $display("cycle %0d: FAIL %s", cycle, message);
    end
  endfunction

  // A failure counts, a pass does not, for steps that are not checks of their own
  function automatic void require(bit ok, string message);
    if (!ok) note(0, message);
  endfunction

  function automatic void finish();
    int total_passed;
    int total_failed;
    total_passed = passed + sb.passed;
    total_failed = failed + sb.failed + axi_chk.errors + port_chk.errors + qch.errors;
    if (axi_chk.errors > 0) $display("axi_chk: %0d protocol errors", axi_chk.errors);
    if (port_chk.errors > 0) $display("port_chk: %0d port errors", port_chk.errors);
    if (qch.errors > 0) $display("qch: %0d Q-channel errors", qch.errors);
    if (mem.unloaded_reads > 0)
      $display("mem: %0d reads of unloaded addresses", mem.unloaded_reads);
    total_failed += mem.unloaded_reads;
    $display("test %s: %0d cycles", test_name, cycle);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(input logic [11:0] offset, input logic [31:0] value,
                           input logic [3:0] strb = 4'hF);
    logic error;
    apb.write(offset, value, strb, error);
    require(!error && !apb.aborted, $sformatf("write to %h: pslverr %b", offset, error));
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] value);
    logic error;
    apb.read(offset, value, error);
    if (offset == RegIrqStatus && !error) cover_irq_status(value);
    require(!error && !apb.aborted, $sformatf(
            "read of %h: pslverr %b, aborted %b, %0d wait states",
            offset,
            error,
            apb.aborted,
            apb.wait_states
            ));
  endtask

  task automatic reg_expect(input logic [11:0] offset, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] value;
    reg_read(offset, value);
    note((value & mask) === (expected & mask), $sformatf(
         "%s: register %h reads %h, expected %h under mask %h", what, offset, value, expected, mask
         ));
  endtask

  task automatic counter_read(input counter_e counter, output int value);
    logic [31:0] raw;
    reg_read(counter_addr(counter), raw);
    value = int'(raw[15:0]);
  endtask

  task automatic counters_read(output int values[CounterNum]);
    for (int i = 0; i < CounterNum; i++) counter_read(counter_e'(i), values[i]);
  endtask

  // Every counter named in changes must have moved by its increment and every other one must
  // not have moved. Slot, DCI and escalation counts are checked only when named.
  task automatic counters_expect(input int baseline[CounterNum], input int changes[int],
                                 input string what);
    int after[CounterNum];
    counters_read(after);
    for (int i = 0; i < CounterNum; i++) begin
      int expected;
      counter_e counter;
      counter = counter_e'(i);
      if (counter inside {CNT_SLOTS_DONE, CNT_DCI_FOUND, CNT_ESCALATED} && !changes.exists(i))
        continue;
      expected = baseline[i] + (changes.exists(i) ? changes[i] : 0);
      note(after[i] == expected, $sformatf(
           "%s: %s is %0d, expected %0d", what, counter.name(), after[i], expected));
    end
  endtask

  // SLOT BOOKKEEPING
  logic [7:0] seq;  // sequence number of the last accepted start
  int slots_done;  // slot ends expected since the counters were last cleared

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    axis.idle();
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    sb.flush();
    seq = 0;
    slots_done = 0;
  endtask

  // Releases reset so that the block first sees rst_n high at the next edge
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic start_slot(input bit expect_accept, input string what);
    logic [31:0] status;
    reg_write(RegSlotStart, 32'h1);
    reg_read(RegStatus, status);
    if (expect_accept) seq = seq + 8'd1;
    note(status[23:16] == seq, $sformatf(
         "%s: STATUS sequence %0d after SLOT_START, expected %0d", what, status[23:16], seq));
  endtask

  task automatic wait_slots_done(input int target, input string what);
    int done;
    int waited;
    waited = 0;
    forever begin
      counter_read(CNT_SLOTS_DONE, done);
      if (done >= target) break;
      repeat (PollInterval) @(posedge clk);
      waited += PollInterval;
      if (waited > SlotTimeout) begin
        note(0, $sformatf(
             "%s: %0d slots done after %0d cycles, expected %0d", what, done, waited, target));
        return;
      end
    end
    note(done == target, $sformatf("%s: CNT_SLOTS_DONE %0d, expected %0d", what, done, target));
  endtask

  // Pops the status FIFO until it reads empty and matches the words with the records
  typedef struct {
    int entry;
    logic [7:0] seq;
    record_t record;
    record_t mask;
  } word_expect_t;

  function automatic void expect_words(input case_expect_t expects[$], input logic [7:0] slot_seq,
                                       ref word_expect_t words[$]);
    foreach (expects[e])
    words.push_back('{expects[e].entry, slot_seq, expects[e].record, expects[e].mask});
  endfunction

  // A full FIFO drops words, so exactly dropped records may go without one
  task automatic check_status_words(input string id, input word_expect_t expected[$],
                                    input int dropped = 0);
    int seen[int];
    int missing;
    logic [31:0] word;
    for (int pops = 0; pops <= 130; pops++) begin
      int match;
      reg_read(RegStatusPop, word);
      if (!word[31]) begin
        note(word == 0, $sformatf("%s: empty status pop reads %h", id, word));
        break;
      end
      match = -1;
      foreach (expected[e])
      if (row_entry(expected[e].entry) == int'(word[5:0]) &&
          pbch_row(expected[e].entry) == word[13] && uci_row(expected[e].entry) == word[14] &&
          expected[e].seq == word[23:16])
        match = e;
      if (match < 0) begin
        note(0, $sformatf("%s: status word %h matches no record", id, word));
        continue;
      end
      seen[match] = seen.exists(match) ? seen[match] + 1 : 1;
      note(seen[match] == 1, $sformatf("%s: second status word %h", id, word));
      if (&expected[match].mask[RecStatusLsb+:4])
        note(word[9:6] == rec_status(expected[match].record), $sformatf(
             "%s: status word %h, expected status %0d", id, word, rec_status(expected[match].record)
             ));
      if (&expected[match].mask[RecRntiIdxLsb+:3])
        note(word[12:10] == rec_rnti_idx(expected[match].record), $sformatf(
             "%s: status word %h, expected RNTI index %0d",
             id,
             word,
             rec_rnti_idx(
                 expected[match].record
             )
             ));
      note((word & 32'h7F00_8000) == 0, $sformatf(
           "%s: status word %h has reserved bits set", id, word));
    end
    missing = 0;
    foreach (expected[e]) begin
      if (dropped == 0)
        note(seen.exists(e), $sformatf(
             "%s: no status word for row %0d of slot %0d", id, expected[e].entry, expected[e].seq));
      missing += int'(!seen.exists(e));
    end
    if (dropped > 0)
      note(missing == dropped, $sformatf(
           "%s: %0d records without a status word, expected %0d dropped", id, missing, dropped));
  endtask

  task automatic irq_expect(input int cause, input string what);
    logic [31:0] value;
    reg_read(RegIrqStatus, value);
    note(value[cause], $sformatf("%s: IRQ_STATUS %h lacks cause %0d", what, value, cause));
  endtask

  // CASE FILE SLOTS
  slot_case cases[$];

  function automatic void load_tables(slot_case slot);
    foreach (slot.mems[i]) mem.load(slot.mems[i].addr, slot.mems[i].data);
    foreach (slot.read_errors[i]) mem.set_read_error(slot.read_errors[i]);
  endfunction

  task automatic send_packets(slot_case slot);
    foreach (slot.pkts[i]) axis.send(slot.pkts[i].half, slot.pkts[i].cce, slot.pkts[i].llrs);
  endtask

  // Register writes of the block, SLOT_START last
  task automatic program_slot(slot_case slot, input bit expect_accept = 1'b1);
    foreach (slot.regs[i]) begin
      if (slot.regs[i].offset == RegSlotStart) begin
        note(i == slot.regs.size() - 1, $sformatf(
             "slot %s: SLOT_START is not the last write", slot.id));
        start_slot(expect_accept, $sformatf("slot %s", slot.id));
      end else begin
        reg_write(slot.regs[i].offset, slot.regs[i].value);
      end
    end
  endtask

  task automatic finish_slot(slot_case slot, input logic [7:0] slot_seq,
                             input bit allow_error_response = 1'b0, input bit clear_irq = 1'b1,
                             input int dropped = 0);
    word_expect_t words[$];
    slots_done++;
    wait_slots_done(slots_done, $sformatf("slot %s", slot.id));
    sb.check_slot(slot.id, slot.result_addr(), slot.expects, slot_seq, allow_error_response);
    cover_slot(slot);
    sb.check_leftover($sformatf("slot %s", slot.id));
    expect_words(slot.expects, slot_seq, words);
    check_status_words($sformatf("slot %s", slot.id), words, dropped);
    if (clear_irq) reg_write(RegIrqStatus, IrqMask);
  endtask

  task automatic run_slot(slot_case slot);
    mem.clear();
    load_tables(slot);
    send_packets(slot);
    program_slot(slot);
    finish_slot(slot, seq);
  endtask

  task automatic read_cases(input int needed);
    string path;
    int count;
    if (!$value$plusargs("cases=%s", path)) begin
      note(0, "no case file given (+cases=FILE)");
      finish();
    end
    count = read_case_file(path, cases);
    if (count < 0) begin
      note(0, $sformatf("case file %s cannot be read", path));
      finish();
    end
    if (count < needed) begin
      note(0, $sformatf("case file %s holds %0d slots, the test needs %0d", path, count, needed));
      finish();
    end
    $display("case file %s: %0d slots", path, count);
  endtask

  // SELF-MADE SLOTS
  // Slots built here hold only entries whose records follow from the register map and the
  // descriptor rules alone, so they need no decoder results.
  typedef struct {
    logic [127:0] beat;
    logic [3:0] status;
    bit error_beat;
  } entry_plan_t;

  function automatic entry_plan_t invalid_entry(int rule);
    desc_fields_t desc;
    entry_plan_t  plan;
    desc = '{
        coreset: 0,
        first_cce: 0,
        al: 3,
        a: 8'd40,
        c_init: 31'($urandom),
        rnti_mask: 8'h01,
        ss: 0
    };
    case (rule % 10)
      0: desc.al = 3'd5;
      1: desc.al = 3'd7;
      2: desc.a = 8'd11;
      3: desc.a = 8'd141;
      4: begin
        desc.al = 3'd0;
        desc.a  = 8'd85;  // K = 109 over E = 108
      end
      5: desc.rnti_mask = 8'h00;
      6: begin
        desc.first_cce = 7'd12;  // 12 + 8 over 16 CCEs
      end
      7: desc.coreset = 2'd1;  // no CCEs
      8: desc.coreset = 2'd2;  // store range past CCE 128
      default: begin
        desc.coreset = 2'd3;  // 6 x 1 CCE not a multiple of B x R
        desc.al = 3'd0;
      end
    endcase
    plan.beat = pack_desc(desc);
    plan.status = StInvalid;
    plan.error_beat = 1'b0;
    return plan;
  endfunction

  // CORESETs matching invalid_entry: 0 valid with 16 CCEs, 1 empty, 2 past the store,
  // 3 interleaved with a bad size
  task automatic program_coresets();
    reg_write(RegCoresetGeom + 12'h000, coreset_geom(0, 16, 1, 6, 0, 2));
    reg_write(RegCoresetShift + 12'h000, 32'd0);
    reg_write(RegCoresetGeom + 12'h008, coreset_geom(16, 0, 1, 6, 0, 2));
    reg_write(RegCoresetGeom + 12'h010, coreset_geom(120, 16, 1, 6, 0, 2));
    reg_write(RegCoresetGeom + 12'h018, coreset_geom(16, 1, 1, 6, 1, 2));
    reg_write(RegCoresetShift + 12'h018, 32'd5);
  endtask

  // Loads a table, programs the slot and returns the expectations
  task automatic program_plan(input entry_plan_t plan[$], input logic [39:0] table_addr,
                              input logic [39:0] result_addr, input int count, input bit half,
                              input bit expect_accept, output case_expect_t expects[$]);
    expects.delete();
    foreach (plan[i]) begin
      case_expect_t expected;
      desc_fields_t desc;
      mem.load(table_addr + 40'(16 * i), plan[i].beat);
      if (plan[i].error_beat) mem.set_read_error(table_addr + 40'(16 * i));
      if (i >= 64) continue;
      desc = unpack_desc(plan[i].beat);
      expected.entry = i;
      expected.record = plain_record(plan[i].status, i, desc.a, 8'd0);
      expected.mask = '1;
      if (plan[i].error_beat) expected.mask &= ~RecAMask;
      expects.push_back(expected);
    end
    reg_write(RegTableAddrLo, table_addr[31:0]);
    reg_write(RegTableAddrHi, {24'd0, table_addr[39:32]});
    reg_write(RegTableCount, 32'(count));
    reg_write(RegResultAddrLo, result_addr[31:0]);
    reg_write(RegResultAddrHi, {24'd0, result_addr[39:32]});
    reg_write(RegSlotCfg, {31'd0, half});
    start_slot(expect_accept, "self-made slot");
  endtask

  task automatic finish_plan(input string id, input logic [39:0] result_addr,
                             input case_expect_t expects[$], input logic [7:0] slot_seq,
                             input bit check_words = 1'b1);
    word_expect_t words[$];
    slots_done++;
    wait_slots_done(slots_done, id);
    sb.check_slot(id, result_addr, expects, slot_seq);
    cover_outcomes();
    sb.check_leftover(id);
    expect_words(expects, slot_seq, words);
    if (check_words) check_status_words(id, words);
  endtask

  // Two slots of 64 invalid entries fill the status FIFO. Their words are added to words.
  task automatic fill_status_fifo(ref word_expect_t words[$]);
    entry_plan_t plan[$];
    case_expect_t expects[$];
    logic [31:0] status;
    for (int i = 0; i < 64; i++) plan.push_back(invalid_entry(i));
    for (int fill = 0; fill < StatusFifoDepth / 64; fill++) begin
      program_plan(plan, ScratchTable + 40'(fill * 'h1000), ScratchResult + 40'(fill * 'h1000), 64,
                   1'(fill), 1'b1, expects);
      finish_plan("status FIFO fill", ScratchResult + 40'(fill * 'h1000), expects, seq, 1'b0);
      expect_words(expects, seq, words);
    end
    reg_read(RegStatus, status);
    note(status[15:8] == 8'(StatusFifoDepth), $sformatf(
         "status FIFO level %0d, expected %0d", status[15:8], StatusFifoDepth));
  endtask

  function automatic cce_llrs_t random_llrs();
    cce_llrs_t llrs;
    for (int i = 0; i < LlrsPerCce; i++) llrs[8*i+:8] = 8'($urandom_range(255, 0));
    return llrs;
  endfunction

  // Presents an APB read of ID and a stream beat in the first cycle after reset. With qreq_n
  // high the block passes Q_EXIT, so qaccept_n, pready and s_axis_tready rise at the second
  // edge after reset ends. The read then has one wait state and the beat waits two cycles.
  task automatic first_cycle_access(input case_pkt_t pkt, input string what);
    logic [31:0] id;
    logic error;
    logic [2:0] accept_n;
    release_reset();
    fork
      apb.transfer(1'b0, RegId, '0, '0, 0, id, error);
      axis.send(pkt.half, pkt.cce, pkt.llrs, PKT_GOOD, 1'b1);
      for (int edges = 0; edges < 3; edges++) begin
        @(negedge clk);
        accept_n[edges] = qaccept_n;
      end
    join
    note(id == IdValue && !error && apb.wait_states == 1, $sformatf(
         "%s: first APB read after reset gave %h, pslverr %b, %0d wait states, expected 1",
         what,
         id,
         error,
         apb.wait_states
         ));
    note(axis.first_wait == 2, $sformatf(
         "%s: first stream beat after reset waited %0d cycles, expected 2", what, axis.first_wait));
    note(accept_n == 3'b100, $sformatf(
         "%s: qaccept_n %b in the three cycles after reset, expected 0, 0, 1", what,
         {accept_n[0], accept_n[1], accept_n[2]}));
  endtask

  task automatic expect_reset_state(input string what);
    reg_expect(RegStatus, 32'd0, 32'hFFFF_FFFF, what);
    reg_expect(RegIrqStatus, 32'd0, 32'hFFFF_FFFF, what);
    reg_expect(RegStatusPop, 32'd0, 32'hFFFF_FFFF, what);
    for (int i = 0; i < CounterNum; i++)
      reg_expect(counter_addr(counter_e'(i)), 32'd0, 32'hFFFF_FFFF, what);
    reg_expect(RegUciAddrLo, 32'd0, 32'hFFFF_FFFF, what);
    reg_expect(RegUciAddrHi, 32'd0, 32'hFFFF_FFFF, what);
    reg_expect(RegUciCount, 32'd0, 32'hFFFF_FFFF, what);
  endtask

  // TESTS
  `include "atl_tb_cover.svh"
  `include "atl_tb_energy.svh"
  `include "atl_tb_tests.svh"
  `include "atl_tb_tests_decode.svh"
  `include "atl_tb_tests_meet.svh"
  `include "atl_tb_tests_escslots.svh"
  `include "atl_tb_tests_pbch.svh"
  `include "atl_tb_tests_uci.svh"
  `include "atl_tb_tests_slow.svh"
  `include "atl_tb_tests_qwake.svh"
  `include "atl_tb_tests_resetregs.svh"
  `include "atl_tb_tests_statusfifo.svh"
  `include "atl_tb_tests_budgetpair.svh"

  bit test_go = 1'b0;
  bit test_done = 1'b0;

  initial begin
    int seed;
    int wait_limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bitexact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("max_cycles=%d", wait_limit)) max_cycles = longint'(wait_limit);
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    apply_reset(8);
    release_reset();
    repeat (2) @(posedge clk);

    test_go = 1'b1;
    wait (test_done);
    repeat (10) @(posedge clk);
    finish();
  end

  // Each test runs in its own process. Verilator inlines the tasks of a process into one C++
  // function that --output-split cannot cut, and one process for all tests compiled as a single
  // 10 MB file.
  initial begin
    wait (test_go);
    if (!(test_name inside {"bitexact", "latency", "reset", "errors", "registers", "qchannel",
                            "merge", "budget", "multi", "slot64", "energy", "etinv", "midreset",
                            "mergerate", "meet", "escslots", "pbch", "pbchcases",
                            "latencypbch", "uci", "ucicases", "ucilatency", "slowaxi",
                            "slowbudget", "qwake", "resetregs", "statusfifo", "budgetpair"})) begin
      note(0, $sformatf("unknown test %s", test_name));
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "bitexact") begin
      test_bitexact();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "latency") begin
      test_latency();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset") begin
      test_reset();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "errors") begin
      test_errors();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "registers") begin
      test_registers();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "qchannel") begin
      test_qchannel();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "merge") begin
      test_merge();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "budget") begin
      test_budget();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "multi") begin
      test_multi();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "slot64") begin
      test_slot64();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "energy") begin
      test_energy();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "etinv") begin
      test_etinv();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "midreset") begin
      test_midreset();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "mergerate") begin
      test_mergerate();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "meet") begin
      test_meet();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "escslots") begin
      test_escslots();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "pbch") begin
      test_pbch();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "pbchcases") begin
      test_pbchcases();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "latencypbch") begin
      test_latencypbch();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "uci") begin
      test_uci();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ucicases") begin
      test_ucicases();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ucilatency") begin
      test_ucilatency();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "slowaxi") begin
      test_slowaxi();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "slowbudget") begin
      test_slowbudget();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "qwake") begin
      test_qwake();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "resetregs") begin
      test_resetregs();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "statusfifo") begin
      test_statusfifo();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "budgetpair") begin
      test_budgetpair();
      test_done = 1'b1;
    end
  end

endmodule
