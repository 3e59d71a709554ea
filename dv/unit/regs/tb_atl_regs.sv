module tb_atl_regs;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] IdValue = 32'h4154_4C01;

  // REGISTER HEADER
  import "DPI-C" function int atl_hdr_reg_num();
  import "DPI-C" function string atl_hdr_reg_name(int row);
  import "DPI-C" function int atl_hdr_reg_index(int row);
  import "DPI-C" function string atl_hdr_reg_macro(int row);
  import "DPI-C" function longint atl_hdr_reg_offset(int row);
  import "DPI-C" function longint atl_spec_reg_offset(int row);
  import "DPI-C" function string atl_spec_reg_access(int row);
  import "DPI-C" function longint atl_spec_reg_reset(int row);
  import "DPI-C" function int atl_spec_reg_count(int row);
  import "DPI-C" function int atl_hdr_find_reg(
    string name,
    int index
  );
  import "DPI-C" function int atl_hdr_field_num();
  import "DPI-C" function string atl_hdr_field_reg(int row);
  import "DPI-C" function string atl_hdr_field_name(int row);
  import "DPI-C" function int atl_hdr_field_index(int row);
  import "DPI-C" function int atl_hdr_field_lsb(int row);
  import "DPI-C" function int atl_hdr_field_width(int row);
  import "DPI-C" function longint atl_hdr_field_mask(int row);
  import "DPI-C" function string atl_hdr_field_macro(int row);
  import "DPI-C" function int atl_spec_field_lsb(int row);
  import "DPI-C" function int atl_spec_field_width(int row);
  import "DPI-C" function int atl_hdr_find_field(
    string reg_name,
    string name,
    int index
  );
  import "DPI-C" function int atl_hdr_value_num();
  import "DPI-C" function string atl_hdr_value_macro(int row);
  import "DPI-C" function longint atl_hdr_value(int row);
  import "DPI-C" function longint atl_spec_value(int row);
  import "DPI-C" function longint atl_hdr_const(string name);

  // The lookups are kept out of line, because inlined they tripled the generated C++ and its
  // build time.
  function automatic logic [11:0] reg_addr(string name, int index = 0);
    /* verilator no_inline_task */
    int row;
    row = atl_hdr_find_reg(name, index);
    if (row < 0) $fatal(1, "register %s[%0d] is not in the header", name, index);
    return 12'(atl_hdr_reg_offset(row));
  endfunction

  function automatic int field_row(string reg_name, string name, int index = 0);
    /* verilator no_inline_task */
    int row;
    row = atl_hdr_find_field(reg_name, name, index);
    if (row < 0) $fatal(1, "field %s %s[%0d] is not in the header", reg_name, name, index);
    return row;
  endfunction

  function automatic logic [31:0] field_ones(int row);
    /* verilator no_inline_task */
    return 32'((64'd1 << atl_hdr_field_width(row)) - 64'd1);
  endfunction

  function automatic logic [31:0] field_put(string reg_name, string name, logic [31:0] value,
                                            int index = 0);
    /* verilator no_inline_task */
    int row;
    row = field_row(reg_name, name, index);
    return (value & field_ones(row)) << atl_hdr_field_lsb(row);
  endfunction

  function automatic logic [31:0] field_get(logic [31:0] word, string reg_name, string name,
                                            int index = 0);
    /* verilator no_inline_task */
    int row;
    row = field_row(reg_name, name, index);
    return (word >> atl_hdr_field_lsb(row)) & field_ones(row);
  endfunction

  function automatic logic [31:0] field_bits(string reg_name, string name, int index = 0);
    /* verilator no_inline_task */
    return field_put(reg_name, name, '1, index);
  endfunction

  function automatic logic [31:0] cause_bit(string name);
    /* verilator no_inline_task */
    return field_bits("IRQ_STATUS", name);
  endfunction

  function automatic logic [3:0] byte_strobe(logic [31:0] mask);
    for (int b = 0; b < 4; b++) byte_strobe[b] = |mask[8*b+:8];
  endfunction

  // REGISTER MAP
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_COUNTER
  } access_e;

  localparam int CounterNum = 15;
  string counter_name[CounterNum] = '{
      "CNT_STREAM_ERR",
      "CNT_START_REFUSED",
      "CNT_HALF_REFUSED",
      "CNT_TABLE_OVERRUN",
      "CNT_DESC_ERR",
      "CNT_INVALID",
      "CNT_LLR_MISSING",
      "CNT_RESULT_ERR",
      "CNT_FIFO_OVERFLOW",
      "CNT_BUDGET",
      "CNT_ESCALATED",
      "CNT_DCI_FOUND",
      "CNT_SLOTS_DONE",
      "CNT_PBCH_FOUND",
      "CNT_UCI_FOUND"
  };

  access_e map_access[string];
  int map_count[string];  // instances of an indexed register
  logic [31:0] map_reset_value[string];
  string map_order[$];

  // Access, count and reset of every register as parsed from the specification's register map
  function automatic void load_map();
    for (int row = 0; row < atl_hdr_reg_num(); row++) begin
      string name;
      string access;
      name = atl_hdr_reg_name(row);
      access = atl_spec_reg_access(row);
      if (map_access.exists(name)) continue;
      case (access)
        "RO": map_access[name] = ACC_RO;
        "RW": map_access[name] = ACC_RW;
        "WO": map_access[name] = ACC_WO;
        "W1C": map_access[name] = ACC_W1C;
        "COUNTER": map_access[name] = ACC_COUNTER;
        default: $fatal(1, "register %s has access %s", name, access);
      endcase
      map_count[name] = atl_spec_reg_count(row);
      map_reset_value[name] = 32'(atl_spec_reg_reset(row));
      map_order.push_back(name);
    end
  endfunction

  function automatic logic [31:0] map_reset(string name);
    return map_reset_value[name];
  endfunction

  // Writable bits of every RW register from its header fields, the whole word when it has none
  logic [31:0] writable[logic [11:0]];
  logic [31:0] reset_at[logic [11:0]];
  logic [11:0] ns_addr[$];  // next-slot registers
  bit mapped_addr[logic [11:0]];

  function automatic void load_header();
    for (int row = 0; row < atl_hdr_reg_num(); row++) begin
      string name;
      logic [31:0] mask;
      name = atl_hdr_reg_name(row);
      mask = '0;
      for (int field = 0; field < atl_hdr_field_num(); field++) begin
        if (atl_hdr_field_reg(field) == name) begin
          mask |= field_ones(field) << atl_hdr_field_lsb(field);
        end
      end
      if (mask == 0) mask = '1;
      if (!map_access.exists(name) || map_access[name] != ACC_RW) mask = '0;
      writable[12'(atl_hdr_reg_offset(row))] = mask;
      mapped_addr[12'(atl_hdr_reg_offset(row))] = 1'b1;
      if (map_access.exists(name)) reset_at[12'(atl_hdr_reg_offset(row))] = map_reset(name);
    end
    foreach (map_order[i]) begin
      if (map_order[i].substr(0, 2) == "NS_") begin
        for (int index = 0; index < map_count[map_order[i]]; index++) begin
          ns_addr.push_back(reg_addr(map_order[i], index));
        end
      end
    end
  endfunction

  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    return writable.exists(addr) ? writable[addr] : 32'h0;
  endfunction

  function automatic logic [31:0] reset_word(logic [11:0] addr);
    return reset_at.exists(addr) ? reset_at[addr] : 32'h0;
  endfunction

  // Counter and cause of each event source, empty for none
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
    EV_FIFO_OVERFLOW,
    EV_PBCH_FOUND,
    EV_UCI_FOUND
  } event_e;
  localparam int EventNum = 12;

  function automatic string event_counter(int ev);
    case (ev)
      EV_STREAM_ERR: return "CNT_STREAM_ERR";
      EV_DESC_ERR: return "CNT_DESC_ERR";
      EV_INVALID: return "CNT_INVALID";
      EV_LLR_MISSING: return "CNT_LLR_MISSING";
      EV_RESULT_ERR: return "CNT_RESULT_ERR";
      EV_FIFO_OVERFLOW: return "CNT_FIFO_OVERFLOW";
      EV_BUDGET: return "CNT_BUDGET";
      EV_ESCALATED: return "CNT_ESCALATED";
      EV_DCI_FOUND: return "CNT_DCI_FOUND";
      EV_SLOT_DONE: return "CNT_SLOTS_DONE";
      EV_PBCH_FOUND: return "CNT_PBCH_FOUND";
      EV_UCI_FOUND: return "CNT_UCI_FOUND";
      default: return "";
    endcase
  endfunction

  function automatic string event_cause(int ev);
    case (ev)
      EV_SLOT_DONE: return "SLOT_DONE";
      EV_DCI_FOUND: return "DCI_FOUND";
      EV_STREAM_ERR: return "STREAM_ERR";
      EV_DESC_ERR: return "DESC_ERR";
      EV_RESULT_ERR: return "RESULT_ERR";
      EV_FIFO_OVERFLOW: return "FIFO_OVERFLOW";
      EV_BUDGET: return "BUDGET";
      EV_PBCH_FOUND: return "PBCH_FOUND";
      EV_UCI_FOUND: return "UCI_FOUND";
      default: return "";
    endcase
  endfunction

  // Register words from header fields
  function automatic logic [31:0] status_value(logic [1:0] busy, logic [1:0] sealed, logic decoding,
                                               int level, logic [7:0] seq);
    /* verilator no_inline_task */
    logic [31:0] word;
    word = field_put("STATUS", "CTX_BUSY", 32'(busy));
    word |= field_put("STATUS", "HALF_SEALED", 32'(sealed));
    word |= field_put("STATUS", "DEC_BUSY", 32'(decoding));
    word |= field_put("STATUS", "FIFO_LEVEL", 32'(level));
    word |= field_put("STATUS", "SEQ", 32'(seq));
    return word;
  endfunction

  function automatic logic [31:0] slot_cfg(logic half, logic et = 1'b0, logic esc = 1'b0);
    /* verilator no_inline_task */
    logic [31:0] word;
    word = field_put("NS_SLOT_CFG", "HALF", 32'(half));
    word |= field_put("NS_SLOT_CFG", "ET", 32'(et));
    word |= field_put("NS_SLOT_CFG", "ESC", 32'(esc));
    return word;
  endfunction

  function automatic logic [31:0] counter_value(string name, int count);
    /* verilator no_inline_task */
    return field_put(name, "COUNT", 32'(count));
  endfunction

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic core_busy;
  logic stopped;
  logic policy_deny;
  logic start_waiting;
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
      .stopped(stopped),
      .policy_deny(policy_deny),
      .start_waiting(start_waiting),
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
  localparam int FifoDepth = 128;

  typedef struct {
    logic [5:0] entry;
    logic [3:0] status;
    logic [2:0] rnti_idx;
    logic pbch;
    logic uci;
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
      if (push_request && fifo.size() < FifoDepth) fifo.push_back(push_word);
    end
    stat.empty <= fifo.size() == 0;
    stat.level <= 8'(fifo.size());
    stat.data  <= '0;
    if (fifo.size() != 0) begin
      stat.data.valid <= 1'b1;
      stat.data.entry <= fifo[0].entry;
      stat.data.status <= status_e'(fifo[0].status);
      stat.data.rnti_idx <= fifo[0].rnti_idx;
      stat.data.pbch <= fifo[0].pbch;
      stat.data.uci <= fifo[0].uci;
      stat.data.seq <= fifo[0].seq;
    end
  end

  function automatic logic [31:0] word_value(word_t w);
    /* verilator no_inline_task */
    logic [31:0] word;
    word = field_put("STATUS_POP", "VALID", 1);
    word |= field_put("STATUS_POP", "SEQ", 32'(w.seq));
    word |= field_put("STATUS_POP", "RNTI_IDX", 32'(w.rnti_idx));
    word |= field_put("STATUS_POP", "PBCH", 32'(w.pbch));
    word |= field_put("STATUS_POP", "UCI", 32'(w.uci));
    word |= field_put("STATUS_POP", "STATUS", 32'(w.status));
    word |= field_put("STATUS_POP", "ENTRY", 32'(w.entry));
    return word;
  endfunction

  // EVENTS
  // EV_BUDGET is the budget of context 0, and budget_second that of context 1.
  logic [EventNum-1:0] event_drive;
  logic budget_second;

  assign evt.stream_err = event_drive[EV_STREAM_ERR];
  assign evt.desc_err = event_drive[EV_DESC_ERR];
  assign evt.invalid = event_drive[EV_INVALID];
  assign evt.llr_missing = event_drive[EV_LLR_MISSING];
  assign evt.budget = {budget_second, event_drive[EV_BUDGET]};
  assign evt.slot_done = event_drive[EV_SLOT_DONE];
  assign evt.escalated = event_drive[EV_ESCALATED];
  assign evt.dci_found = event_drive[EV_DCI_FOUND];
  assign evt.result_err = event_drive[EV_RESULT_ERR];
  assign evt.fifo_overflow = event_drive[EV_FIFO_OVERFLOW];
  assign evt.pbch_found = event_drive[EV_PBCH_FOUND];
  assign evt.uci_found = event_drive[EV_UCI_FOUND];

  task automatic pulse_event(int ev, int count = 1);
    repeat (count) begin
      @(negedge clk);
      event_drive[ev] = 1'b1;
      @(negedge clk);
      event_drive[ev] = 1'b0;
    end
  endtask

  // Budget events of both contexts in each of the given number of cycles
  task automatic both_budgets(int cycles);
    @(negedge clk);
    event_drive[EV_BUDGET] = 1'b1;
    budget_second = 1'b1;
    repeat (cycles) @(negedge clk);
    event_drive[EV_BUDGET] = 1'b0;
    budget_second = 1'b0;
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

  // An event pulse in the cycle in which an APB write takes effect
  task automatic event_meets_write(int ev, logic [11:0] addr, logic [31:0] data,
                                   logic [3:0] strb = 4'hF);
    fork
      apb_write(addr, data, strb);
      begin
        @(negedge clk);
        @(negedge clk);
        event_drive[ev] = 1'b1;
        @(negedge clk);
        event_drive[ev] = 1'b0;
      end
    join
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

  // RESET AND ERROR RESPONSE MONITOR
  // Sampled 1 ns after the falling edge, once the requester has driven the bus
  logic rst_sampled = 1'b0;  // rst_n at the last rising edge
  logic rst_sampled_before = 1'b0;  // rst_n at the edge before that
  logic setup_unmapped = 1'b0;  // the last edge took a setup or waiting phase to an unmapped address

  always @(posedge clk) begin
    rst_sampled <= rst_n;
    rst_sampled_before <= rst_sampled;
    setup_unmapped <= rst_n && apb.psel && !(apb.penable && apb.pready) &&
        !mapped_addr.exists(apb.paddr);
  end

  always @(negedge clk) begin
    #1;
    if (!rst_sampled) begin
      check(!apb.pready && !apb.pslverr && !irq, $sformatf(
            "pready %b, pslverr %b, irq %b after an edge with rst_n low",
            apb.pready, apb.pslverr, irq));
    end else if (!rst_sampled_before) begin
      check(apb.pready == !stopped && !irq, $sformatf(
            "pready %b, irq %b in the cycle after the edge that ends reset, stopped %b",
            apb.pready, irq, stopped));
    end
    if (apb.pslverr) begin
      check(setup_unmapped && apb.psel && apb.penable && apb.pready,
            "pslverr only in the completing access phase to an unmapped address");
    end
  end

  // SHADOW OF THE NEXT-SLOT REGISTERS
  logic [31:0] shadow[logic [11:0]];
  logic [7:0] expected_seq;
  int expected_counter[string];
  logic [31:0] expected_irq;

  task automatic write_shadow(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    apb_write(addr, data, strb);
    shadow[addr] = ((shadow[addr] & ~byte_mask) | (data & byte_mask)) & rw_mask(addr);
  endtask

  function automatic logic [31:0] ns_field(string reg_name, string name, int index = 0,
                                           int field_index = 0);
    /* verilator no_inline_task */
    return field_get(shadow[reg_addr(reg_name, index)], reg_name, name, field_index);
  endfunction

  // Slot context expected from the shadow, with the header's field positions
  function automatic slot_ctx_t expected_ctx(logic [7:0] seq);
    slot_ctx_t ctx;
    logic [31:0] table_lo;
    logic [31:0] result_lo;
    logic [31:0] uci_lo;
    logic [7:0] count;
    table_lo = shadow[reg_addr("NS_TABLE_ADDR_LO")];
    result_lo = shadow[reg_addr("NS_RESULT_ADDR_LO")];
    ctx.table_addr = {8'(ns_field("NS_TABLE_ADDR_HI", "ADDR")), table_lo[31:4], 4'h0};
    count = 8'(ns_field("NS_TABLE_COUNT", "COUNT"));
    ctx.table_count = count > 64 ? 7'd64 : count[6:0];
    ctx.result_addr = {8'(ns_field("NS_RESULT_ADDR_HI", "ADDR")), result_lo[31:5], 5'h0};
    for (int c = 0; c < 4; c++) begin
      ctx.coreset[c].store_base = 7'(ns_field("NS_CORESET_GEOM", "STORE_BASE", c));
      ctx.coreset[c].cce_count = 8'(ns_field("NS_CORESET_GEOM", "CCE_COUNT", c));
      ctx.coreset[c].duration = 2'(ns_field("NS_CORESET_GEOM", "DURATION", c));
      ctx.coreset[c].bundle = 3'(ns_field("NS_CORESET_GEOM", "BUNDLE", c));
      ctx.coreset[c].interleaved = 1'(ns_field("NS_CORESET_GEOM", "INTERLEAVED", c));
      ctx.coreset[c].r = 3'(ns_field("NS_CORESET_GEOM", "R", c));
      ctx.coreset[c].shift = 9'(ns_field("NS_CORESET_SHIFT", "SHIFT", c));
    end
    for (int k = 0; k < 8; k++) begin
      ctx.rnti[k] = 16'(ns_field("NS_RNTI", "VALUE", k));
      ctx.expected[k] = 4'(ns_field("NS_RNTI", "EXPECTED", k));
    end
    for (int s = 0; s < 16; s++) begin
      ctx.ss_lsize[s] = lsize_e'(2'(ns_field("NS_SS_LSIZE", "LSIZE", 0, s)));
    end
    for (int a = 0; a < AlNum; a++) begin
      ctx.esc_threshold[a] = 16'(ns_field("NS_ESC_THRESHOLD", "L2", a));
      ctx.esc_threshold_l4[a] = 16'(ns_field("NS_ESC_THRESHOLD", "L4", a));
    end
    ctx.esc_enable = 1'(ns_field("NS_SLOT_CFG", "ESC"));
    ctx.et_enable = 1'(ns_field("NS_SLOT_CFG", "ET"));
    ctx.budget = 24'(ns_field("NS_BUDGET", "BUDGET"));
    for (int p = 0; p < PbchNum; p++) begin
      ctx.pbch[p].enable = 1'(ns_field("NS_PBCH_JOB", "ENABLE", p));
      ctx.pbch[p].lsize = lsize_e'(2'(ns_field("NS_PBCH_JOB", "LSIZE", p)));
      ctx.pbch[p].lmax64 = 1'(ns_field("NS_PBCH_JOB", "LMAX64", p));
      ctx.pbch[p].phase = 3'(ns_field("NS_PBCH_JOB", "PHASE", p));
      ctx.pbch[p].first_cce = 7'(ns_field("NS_PBCH_JOB", "FIRST_CCE", p));
      ctx.pbch[p].cell_id = 10'(ns_field("NS_PBCH_JOB", "CELL_ID", p));
    end
    ctx.pbch_floor = 16'(ns_field("NS_PBCH_FLOOR", "FLOOR"));
    uci_lo = shadow[reg_addr("NS_UCI_ADDR_LO")];
    ctx.uci_addr = {8'(ns_field("NS_UCI_ADDR_HI", "ADDR")), uci_lo[31:4], 4'h0};
    count = 8'(ns_field("NS_UCI_COUNT", "COUNT"));
    ctx.uci_count = count > 16 ? 5'd16 : count[4:0];
    ctx.half = 1'(ns_field("NS_SLOT_CFG", "HALF"));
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

  function automatic void forget_expected();
    foreach (shadow[a]) shadow[a] = reset_word(a);
    expected_seq = '0;
    foreach (expected_counter[i]) expected_counter[i] = 0;
    expected_irq = '0;
  endfunction

  task automatic do_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    forget_expected();
  endtask

  // Write whose access phase meets the edge that starts a reset of one cycle. With a single
  // edge in reset, no later reset edge can hide a write that wrongly won over the reset.
  task automatic write_at_reset_edge(logic [11:0] addr, logic [31:0] data, logic expect_err);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    rst_n = 1'b0;
    #1
    check(apb.pready && apb.pslverr == expect_err, $sformatf(
          "write 0x%03h: pready %b, pslverr %b before the edge that starts reset, expected 1, %0b",
          addr, apb.pready, apb.pslverr, expect_err));
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    rst_n = 1'b1;
    #1
    check(!apb.pready && !apb.pslverr && !irq, $sformatf(
          "write 0x%03h: pready, pslverr and irq low after one edge in reset", addr));
    forget_expected();
  endtask

  task automatic check_counters(string what);
    foreach (counter_name[i]) begin
      string name;
      name = counter_name[i];
      read_expect(reg_addr(name), counter_value(name, expected_counter[name]), {name, " ", what});
    end
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, what);
  endtask

  task automatic clear_all();
    foreach (counter_name[i]) begin
      apb_write(reg_addr(counter_name[i]), $urandom, 4'($urandom));
      expected_counter[counter_name[i]] = 0;
    end
    apb_write(reg_addr("IRQ_STATUS"), 32'hFFFF_FFFF);
    expected_irq = '0;
  endtask

  // Start request with its expected outcome
  task automatic slot_start(string expect_outcome);
    int starts_before;
    logic [7:0] count;
    logic [7:0] uci_count;
    starts_before = starts_seen;
    count = 8'(ns_field("NS_TABLE_COUNT", "COUNT"));
    uci_count = 8'(ns_field("NS_UCI_COUNT", "COUNT"));
    apb_write(reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"));
    repeat (2) @(posedge clk);
    if (expect_outcome == "accept") begin
      expected_seq++;
      check(starts_seen == starts_before + 1, "accepted start gives one start pulse");
      check(last_start_half == 1'(ns_field("NS_SLOT_CFG", "HALF")), "start half");
      check(last_ctx == expected_ctx(expected_seq), "slot context copied from next-slot registers");
      if (count > 64 || uci_count > 16) begin
        expected_counter["CNT_TABLE_OVERRUN"]++;
        expected_irq |= cause_bit("TABLE_OVERRUN");
      end
    end else begin
      check(starts_seen == starts_before, $sformatf(
            "refused start (%s) gives no pulse", expect_outcome));
      if (expect_outcome == "half") begin
        expected_counter["CNT_HALF_REFUSED"]++;
        expected_irq |= cause_bit("HALF_REFUSED");
      end else begin
        expected_counter["CNT_START_REFUSED"]++;
        expected_irq |= cause_bit("TABLE_OVERRUN");
      end
    end
  endtask

  // A scheduler slow to take starts lets two of them wait, and the older one goes first
  task automatic two_waiting_starts();
    do_reset();
    sched_stall = 1'b1;
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 5));
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
    apb_write(reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"));
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    apb_write(reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"));
    repeat (2) @(posedge clk);
    #1
    check(slot.start && slot.start_ctx == 1'b0 && slot.start_half == 1'b0,
          "older of two waiting starts shown first");
    check(start_waiting, "start_waiting while the scheduler has not taken the starts");
    @(negedge clk);
    sched_stall = 1'b0;
    @(posedge clk);
    #1
    check(slot.start && slot.start_ctx == 1'b1 && slot.start_half == 1'b1,
          "second waiting start shown after the first is taken");
    @(posedge clk);
    #1 check(!slot.start && ctx_busy == 2'b11, "both waiting starts taken");
    @(posedge clk);
    #1 check(!start_waiting, "start_waiting low once the scheduler shows both contexts busy");
  endtask

  // Q-CHANNEL STOP
  // stopped moves 1 ns after an edge, as the power unit's flop does
  task automatic set_stopped(logic value);
    @(posedge clk);
    #1 stopped = value;
  endtask

  // Transfer whose access phase meets the stop. The stop comes at the edge after the setup
  // phase and lasts wait_cycles, and pready, pslverr and irq are sampled in every cycle of it.
  logic [31:0] waited_rdata;
  logic waited_err;
  int waited_cycles;
  logic waited_ready;
  logic waited_irq;

  task automatic transfer_meets_stop(logic write, logic [11:0] addr, logic [31:0] wdata,
                                     int wait_cycles);
    waited_cycles = 0;
    waited_ready = 1'b0;
    waited_irq = 1'b0;
    fork
      apb_transfer(write, addr, wdata, 4'hF, waited_rdata, waited_err);
      begin
        set_stopped(1'b1);
        repeat (wait_cycles) begin
          @(negedge clk);
          #1;
          waited_cycles++;
          waited_ready |= apb.pready || apb.pslverr;
          waited_irq |= irq;
        end
        set_stopped(1'b0);
      end
    join
  endtask

  // Accesses that meet a stopped channel wait with pready low and take effect once, after
  // the return to run
  task automatic stopped_accesses();
    logic [31:0] budget;
    int starts_before;
    int pops_before;
    word_t words[2];

    do_reset();
    budget = field_put("NS_BUDGET", "BUDGET", 32'h0A_BCDE);
    write_shadow(reg_addr("NS_BUDGET"), budget);
    pulse_event(EV_BUDGET);
    expected_counter["CNT_BUDGET"]++;
    expected_irq |= cause_bit("BUDGET");

    // Write: the enable reaches irq only after the return to run
    transfer_meets_stop(1'b1, reg_addr("IRQ_ENABLE"), cause_bit("BUDGET"), 12);
    check(!waited_ready && !waited_irq, $sformatf(
          "IRQ_ENABLE write while stopped: pready %0b, irq %0b in %0d cycles, expected low",
          waited_ready, waited_irq, waited_cycles));
    check(!waited_err, "IRQ_ENABLE write after the stop has no error");
    @(negedge clk);
    check(irq, "IRQ_ENABLE write performed after the return to run");
    read_expect(reg_addr("IRQ_ENABLE"), cause_bit("BUDGET"), "after a write held by the stop");

    // Read: the register as it stands when the access completes
    transfer_meets_stop(1'b0, reg_addr("NS_BUDGET"), 32'h0, 7);
    check(!waited_ready, "NS_BUDGET read waits while stopped");
    check(waited_rdata == budget && !waited_err, $sformatf(
          "NS_BUDGET read held by the stop: 0x%08h, expected 0x%08h", waited_rdata, budget));

    // Unmapped read: the error shows only when the access completes
    transfer_meets_stop(1'b0, 12'h800, 32'h0, 5);
    check(!waited_ready, "unmapped read waits while stopped, pslverr low");
    check(waited_err && waited_rdata == 0, "unmapped read held by the stop answers with pslverr");

    // SLOT_START: exactly one start, after the return to run
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 9));
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    starts_before = starts_seen;
    transfer_meets_stop(1'b1, reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"), 9);
    check(!waited_ready, "SLOT_START write waits while stopped");
    check(starts_seen == starts_before, "no start while stopped");
    repeat (2) @(posedge clk);
    expected_seq++;
    check(starts_seen == starts_before + 1, "one start after the return to run");
    check(last_ctx == expected_ctx(expected_seq), "start held by the stop copies its context");
    read_expect(reg_addr("STATUS"), status_value(2'b01, 2'b10, 1'b0, 0, expected_seq),
                "one slot after a start held by the stop");
    release_slot(last_start_ctx);

    // STATUS_POP: exactly one pop, after the return to run
    for (int i = 0; i < 2; i++) begin
      words[i] = '{
          entry: 6'(i + 3),
          status: 4'(i + 1),
          rnti_idx: 3'(i),
          pbch: 1'b0,
          uci: 1'(i),
          seq: 8'(40 + i)
      };
      @(negedge clk);
      push_request = 1'b1;
      push_word = words[i];
      @(negedge clk);
      push_request = 1'b0;
    end
    @(negedge clk);
    pops_before = pops_seen;
    transfer_meets_stop(1'b0, reg_addr("STATUS_POP"), 32'h0, 10);
    check(!waited_ready, "STATUS_POP read waits while stopped");
    check(waited_rdata == word_value(words[0]), $sformatf(
          "STATUS_POP held by the stop: 0x%08h, expected 0x%08h", waited_rdata,
          word_value(words[0])));
    check(pops_seen == pops_before + 1, "one pop for a read held by the stop");
    read_expect(reg_addr("STATUS_POP"), word_value(words[1]), "second word after a held pop");
    read_expect(reg_addr("STATUS_POP"), 0, "FIFO empty after two pops");

    // A transfer completing at the acceptance edge is performed there, and pready is low from
    // that edge
    fork
      apb_write(reg_addr("NS_BUDGET"), 32'h0000_0777);
      begin
        @(negedge clk);
        @(negedge clk);
        #1 check(apb.pready, "access phase before the acceptance edge completes");
        set_stopped(1'b1);
        #1 check(!apb.pready, "pready low from the acceptance edge");
      end
    join
    repeat (4) begin
      @(negedge clk);
      #1 check(!apb.pready && !apb.pslverr, "pready low while stopped");
    end
    set_stopped(1'b0);
    read_expect(reg_addr("NS_BUDGET"), 32'h0000_0777, "write completing at the acceptance edge");
  endtask

  // A release from reset into Q_STOPPED: an access in the first cycle after reset waits until
  // the channel runs
  task automatic stopped_after_reset();
    @(negedge clk);
    rst_n = 1'b0;
    stopped = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forget_expected();
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = reg_addr("IRQ_ENABLE");
    apb.pwdata = 32'h0A5;
    apb.pstrb = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    repeat (15) begin
      #1 check(!apb.pready, "pready low after a release into Q_STOPPED");
      @(negedge clk);
    end
    set_stopped(1'b0);
    #1 check(apb.pready, "pready high once the channel runs");
    @(posedge clk);
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    read_expect(reg_addr("IRQ_ENABLE"), 32'h0A5 & rw_mask(reg_addr("IRQ_ENABLE")),
                "write presented in the first cycle after a release into Q_STOPPED");
  endtask

  // A reset of the given length, then the setup phase of an access in the first cycle after it
  task automatic reset_into_setup(int cycles, logic write, logic [11:0] addr, logic [31:0] wdata);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    forget_expected();
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = wdata;
    apb.pstrb = write ? 4'hF : 4'h0;
  endtask

  // Both contexts are cleared by a reset of any length, from the edge that ends it. A start
  // presented as the reset ends is copied into a cleared context.
  task automatic contexts_cleared_by_reset(int cycles);
    slot_ctx_t cleared;
    cleared = '0;
    do_reset();
    foreach (ns_addr[i]) write_shadow(ns_addr[i], $urandom);
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0, 1'b1, 1'b1));
    slot_start("accept");
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1, 1'b1, 1'b1));
    slot_start("accept");
    check(slot.ctx[0] != cleared && slot.ctx[1] != cleared && ctx_busy == 2'b11,
          "both contexts loaded before the reset");

    reset_into_setup(cycles, 1'b1, reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"));
    @(posedge clk);
    #1
    check(slot.ctx[0] == cleared && slot.ctx[1] == cleared, $sformatf(
          "both contexts clear from the edge that ends a reset of %0d edges", cycles));
    @(negedge clk);
    apb.penable = 1'b1;
    #1
    check(apb.pready && slot.ctx[0] == cleared && slot.ctx[1] == cleared && !slot.start,
          "contexts still clear in the access phase of the start");
    @(posedge clk);
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    expected_seq++;
    check(slot.start && slot.start_ctx == 1'b0 && slot.ctx[1] == cleared, $sformatf(
          "start after a reset of %0d edges shown for context 0", cycles));
    check(slot.ctx[0] == expected_ctx(expected_seq),
          "start after reset copies the next-slot reset values");
    release_slot(1'b0);
  endtask

  // REGISTERED RESETS
  // A reset of the given length, then an access whose setup phase is the first cycle after it.
  // Events listed in events arrive in that same cycle.
  task automatic access_after_reset(int cycles, logic write, logic [11:0] addr,
                                    logic [31:0] wdata, logic [EventNum-1:0] events,
                                    output logic [31:0] rdata);
    reset_into_setup(cycles, write, addr, wdata);
    event_drive = events;
    @(negedge clk);
    event_drive = '0;
    apb.penable = 1'b1;
    #1
    check(apb.pready && !apb.pslverr, $sformatf(
          "access to 0x%03h completes in the second cycle after a reset of %0d edges",
          addr, cycles));
    rdata = apb.prdata;
    @(posedge clk);
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    for (int ev = 0; ev < EventNum; ev++) begin
      if (!events[ev]) continue;
      if (event_counter(ev) != "") expected_counter[event_counter(ev)]++;
      if (event_cause(ev) != "") expected_irq |= cause_bit(event_cause(ev));
    end
  endtask

  // One of each refused start and one table overrun, from a clean state
  task automatic raise_start_counters();
    do_reset();
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 200));
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
    slot_start("accept");
    slot_start("half");
    ctx_busy[1] = 1'b1;  // scheduler holds context 1
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    slot_start("busy");
    ctx_busy[1] = 1'b0;
    check_counters("before a reset");
    check(expected_counter["CNT_START_REFUSED"] == 1 && expected_counter["CNT_HALF_REFUSED"] == 1 &&
          expected_counter["CNT_TABLE_OVERRUN"] == 1, "refusal and overrun counters raised");
  endtask

  // The next-slot registers and the counters of refused starts and table overruns clear one
  // edge after the rest of the unit. Every one of them reads as its reset value at the
  // earliest access after resets of 1, 2 and 3 edges, and a write at that access is kept.
  // Every event input that arrives in the first cycle after reset is counted.
  task automatic late_reset_registers(int cycles);
    string late_counter[3] = '{"CNT_START_REFUSED", "CNT_HALF_REFUSED", "CNT_TABLE_OVERRUN"};
    logic [31:0] data;

    do_reset();
    foreach (ns_addr[i]) begin
      foreach (ns_addr[j]) write_shadow(ns_addr[j], ~reset_word(ns_addr[j]));
      check(shadow[ns_addr[i]] != reset_word(ns_addr[i]), $sformatf(
            "0x%03h written with a value other than its reset value", ns_addr[i]));
      read_expect(ns_addr[i], shadow[ns_addr[i]], "before a reset");
      access_after_reset(cycles, 1'b0, ns_addr[i], 32'h0, '0, data);
      check(data == reset_word(ns_addr[i]), $sformatf(
            "0x%03h read at the earliest access after a reset of %0d edges: 0x%08h, expected 0x%08h",
            ns_addr[i], cycles, data, reset_word(ns_addr[i])));
    end

    foreach (ns_addr[i]) begin
      write_shadow(ns_addr[i], $urandom);
      access_after_reset(cycles, 1'b1, ns_addr[i], ~reset_word(ns_addr[i]), '0, data);
      shadow[ns_addr[i]] = ~reset_word(ns_addr[i]) & rw_mask(ns_addr[i]);
      foreach (ns_addr[j]) begin
        read_expect(ns_addr[j], shadow[ns_addr[j]], $sformatf(
                    "after a write to 0x%03h at the earliest access after a reset of %0d edges",
                    ns_addr[i], cycles));
      end
    end

    foreach (late_counter[k]) begin
      raise_start_counters();
      access_after_reset(cycles, 1'b0, reg_addr(late_counter[k]), 32'h0, '1, data);
      check(data == 0, $sformatf(
            "%s read at the earliest access after a reset of %0d edges: 0x%08h, expected 0",
            late_counter[k], cycles, data));
      check_counters($sformatf("after events in the first cycle after a reset of %0d edges",
                               cycles));
    end
  endtask

  // PBCH JOB REGISTERS
  function automatic logic [31:0] pbch_word(pbch_cfg_t job);
    /* verilator no_inline_task */
    logic [31:0] word;
    word = field_put("NS_PBCH_JOB", "ENABLE", 32'(job.enable));
    word |= field_put("NS_PBCH_JOB", "LSIZE", 32'(job.lsize));
    word |= field_put("NS_PBCH_JOB", "LMAX64", 32'(job.lmax64));
    word |= field_put("NS_PBCH_JOB", "PHASE", 32'(job.phase));
    word |= field_put("NS_PBCH_JOB", "FIRST_CCE", 32'(job.first_cce));
    word |= field_put("NS_PBCH_JOB", "CELL_ID", 32'(job.cell_id));
    return word;
  endfunction

  function automatic logic [31:0] pbch_floor_word(int floor);
    /* verilator no_inline_task */
    return field_put("NS_PBCH_FLOOR", "FLOOR", 32'(floor));
  endfunction

  // Expected words and context fields are written out from the register map, not the header
  task automatic pbch_registers();
    pbch_cfg_t before_start[PbchNum];
    pbch_cfg_t after_start[PbchNum];
    slot_ctx_t started;
    logic started_ctx;
    int starts_before;

    do_reset();
    sched_stall = 1'b0;

    // Reset values, reserved bits and strobes
    read_expect(reg_addr("NS_PBCH_FLOOR"), 32'd864, "PBCH floor reset");
    read_expect(12'h1A8, 32'h0000_0360, "PBCH floor reset at its address");
    for (int p = 0; p < PbchNum; p++) begin
      read_expect(12'(12'h1A0 + 4 * p), 32'h0, "PBCH job reset");
      apb_write(reg_addr("NS_PBCH_JOB", p), 32'hFFFF_FFFF);
      read_expect(12'(12'h1A0 + 4 * p), 32'h03FF_7F7F, "PBCH job reserved bits read zero");
    end
    apb_write(reg_addr("NS_PBCH_JOB", 0), 32'h0, 4'h2);
    read_expect(reg_addr("NS_PBCH_JOB", 0), 32'h03FF_007F, "PBCH job byte 1 cleared alone");
    apb_write(reg_addr("NS_PBCH_JOB", 1), 32'h0, 4'h8);
    read_expect(reg_addr("NS_PBCH_JOB", 1), 32'h00FF_7F7F, "PBCH job byte 3 cleared alone");
    apb_write(reg_addr("NS_PBCH_FLOOR"), 32'hFFFF_FFFF);
    read_expect(reg_addr("NS_PBCH_FLOOR"), 32'h0000_FFFF, "PBCH floor reserved bits read zero");
    apb_write(reg_addr("NS_PBCH_FLOOR"), 32'h1234_5600, 4'h1);
    read_expect(reg_addr("NS_PBCH_FLOOR"), 32'h0000_FF00, "PBCH floor low byte alone");

    // A start from reset values copies disabled jobs and the reset floor
    do_reset();
    slot_start("accept");
    check(last_ctx.pbch[0] == '0 && last_ctx.pbch[1] == '0 && last_ctx.pbch_floor == 16'd864,
          "start after reset copies disabled PBCH jobs and a floor of 864");
    release_slot(last_start_ctx);
    @(negedge clk);

    // Written right before the start, and rewritten in the transfers right after it
    before_start[0] = '{
        cell_id: 10'd1007,
        first_cce: 7'd120,
        phase: 3'd7,
        lmax64: 1'b1,
        lsize: LSIZE_2,
        enable: 1'b1
    };
    before_start[1] = '{
        cell_id: 10'd1023,
        first_cce: 7'd0,
        phase: 3'd0,
        lmax64: 1'b0,
        lsize: LSIZE_8_RSVD,
        enable: 1'b1
    };
    after_start[0] = '{
        cell_id: 10'd1,
        first_cce: 7'd127,
        phase: 3'd2,
        lmax64: 1'b0,
        lsize: LSIZE_4,
        enable: 1'b0
    };
    after_start[1] = '{
        cell_id: 10'd512,
        first_cce: 7'd64,
        phase: 3'd5,
        lmax64: 1'b1,
        lsize: LSIZE_8,
        enable: 1'b1
    };
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
    write_shadow(reg_addr("NS_PBCH_FLOOR"), pbch_floor_word(1234));
    write_shadow(reg_addr("NS_PBCH_JOB", 1), pbch_word(before_start[1]));
    write_shadow(reg_addr("NS_PBCH_JOB", 0), pbch_word(before_start[0]));
    starts_before = starts_seen;
    apb_write(reg_addr("SLOT_START"), field_bits("SLOT_START", "GO"));
    write_shadow(reg_addr("NS_PBCH_JOB", 0), pbch_word(after_start[0]));
    write_shadow(reg_addr("NS_PBCH_FLOOR"), pbch_floor_word(4321));
    write_shadow(reg_addr("NS_PBCH_JOB", 1), pbch_word(after_start[1]));
    expected_seq++;
    check(starts_seen == starts_before + 1, "PBCH slot started");
    started_ctx = last_start_ctx;
    started = slot.ctx[started_ctx];
    check(started.pbch[0] == before_start[0] && started.pbch[1] == before_start[1],
          "start copies the PBCH jobs written just before it");
    check(started.pbch_floor == 16'd1234, "start copies the PBCH floor written just before it");
    check(started.seq == expected_seq, "PBCH slot sequence");
    read_expect(reg_addr("NS_PBCH_JOB", 0), pbch_word(after_start[0]), "PBCH job 0 rewritten");
    read_expect(12'h1A4, 32'h0200_405F, "PBCH job 1 rewritten, word from the register map");

    // The next slot takes the later values, and the pending slot keeps its own
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    slot_start("accept");
    check(last_start_ctx != started_ctx, "second PBCH slot takes the other context");
    check(last_ctx.pbch[0] == after_start[0] && last_ctx.pbch[1] == after_start[1] &&
          last_ctx.pbch_floor == 16'd4321, "next slot takes the PBCH registers written after");
    check(slot.ctx[started_ctx] == started, "pending slot keeps its PBCH copy");
    release_slot(started_ctx);
    release_slot(last_start_ctx);
    @(negedge clk);

    // PBCH_FOUND has its own cause and counter
    clear_all();
    apb_write(reg_addr("IRQ_ENABLE"), 32'h0000_0400);
    pulse_event(EV_PBCH_FOUND, 3);
    expected_counter["CNT_PBCH_FOUND"] += 3;
    expected_irq |= cause_bit("PBCH_FOUND");
    check_counters("PBCH found");
    read_expect(12'h234, 32'd3, "CNT_PBCH_FOUND at 0x234");
    read_expect(reg_addr("IRQ_STATUS"), 32'h0000_0400, "PBCH_FOUND at bit 10 alone");
    @(negedge clk);
    check(irq == 1'b1, "PBCH_FOUND enabled raises irq");
    apb_write(reg_addr("IRQ_ENABLE"), 32'h0000_03FF);
    @(negedge clk);
    check(irq == 1'b0, "PBCH_FOUND needs its own enable");

    event_meets_write(EV_PBCH_FOUND, reg_addr("IRQ_STATUS"), 32'h0000_0400);
    expected_counter["CNT_PBCH_FOUND"]++;
    check_counters("PBCH_FOUND set wins over W1C");

    event_meets_write(EV_PBCH_FOUND, reg_addr("CNT_PBCH_FOUND"), 32'h0, 4'h0);
    expected_counter["CNT_PBCH_FOUND"] = 0;
    check_counters("PBCH increment meets clear");

    @(negedge clk);
    event_drive[EV_PBCH_FOUND] = 1'b1;
    repeat (65_537) @(negedge clk);
    event_drive[EV_PBCH_FOUND] = 1'b0;
    read_expect(12'h234, 32'h0000_FFFF, "CNT_PBCH_FOUND saturates");
    apb_write(12'h234, 32'h0);
    read_expect(12'h234, 32'h0, "CNT_PBCH_FOUND cleared");

    // Status word PBCH bit
    @(negedge clk);
    push_request = 1'b1;
    push_word = '{entry: 6'd1, status: 4'd1, rnti_idx: 3'd0, pbch: 1'b1, uci: 1'b0, seq: 8'd42};
    @(negedge clk);
    push_word = '{entry: 6'd1, status: 4'd1, rnti_idx: 3'd0, pbch: 1'b0, uci: 1'b0, seq: 8'd42};
    @(negedge clk);
    push_request = 1'b0;
    read_expect(reg_addr("STATUS_POP"), 32'h802A_2041, "status word of a found PBCH");
    read_expect(reg_addr("STATUS_POP"), 32'h802A_0041, "status word of a DCI for RNTI 0");
    read_expect(reg_addr("STATUS_POP"), 0, "status FIFO empty after the PBCH words");
  endtask

  // UCI REGISTERS
  // Addresses, writable bits and expected words are written out from the register map
  typedef struct {
    logic [7:0] table_count;
    logic [7:0] uci_count;
  } count_pair_t;

  task automatic uci_registers();
    count_pair_t pairs[$];
    slot_ctx_t started;
    logic started_ctx;
    int overruns;
    logic [31:0] status_word_read;

    do_reset();
    sched_stall = 1'b0;

    // Reset values, reserved bits and strobes
    read_expect(12'h1AC, 32'h0, "NS_UCI_ADDR_LO reset");
    read_expect(12'h1B0, 32'h0, "NS_UCI_ADDR_HI reset");
    read_expect(12'h1B4, 32'h0, "NS_UCI_COUNT reset");
    apb_write(12'h1AC, 32'hFFFF_FFFF);
    read_expect(12'h1AC, 32'hFFFF_FFFF, "NS_UCI_ADDR_LO keeps every bit");
    apb_write(12'h1B0, 32'hFFFF_FFFF);
    read_expect(12'h1B0, 32'h0000_00FF, "NS_UCI_ADDR_HI reserved bits read zero");
    apb_write(12'h1B4, 32'hFFFF_FFFF);
    read_expect(12'h1B4, 32'h0000_00FF, "NS_UCI_COUNT reserved bits read zero");
    apb_write(12'h1AC, 32'h0, 4'h6);
    read_expect(12'h1AC, 32'hFF00_00FF, "NS_UCI_ADDR_LO middle bytes cleared alone");
    apb_write(12'h1B4, 32'h0, 4'hE);
    read_expect(12'h1B4, 32'h0000_00FF, "NS_UCI_COUNT kept without its byte strobe");
    read_expect(12'h1A8, 32'h0000_0360, "PBCH floor untouched by the UCI writes");

    // A start from reset values copies a UCI count of zero
    do_reset();
    slot_start("accept");
    check(last_ctx.uci_addr == '0 && last_ctx.uci_count == '0,
          "start after reset copies no UCI table");
    release_slot(last_start_ctx);
    @(negedge clk);

    // The context clears the low four address bits and keeps the upper byte
    write_shadow(reg_addr("NS_UCI_ADDR_LO"), 32'hDEAD_BEEF);
    write_shadow(reg_addr("NS_UCI_ADDR_HI"), 32'h0000_00A5);
    write_shadow(reg_addr("NS_UCI_COUNT"), 32'd9);
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
    slot_start("accept");
    started = last_ctx;
    started_ctx = last_start_ctx;
    check(started.uci_addr == 40'hA5_DEAD_BEE0 && started.uci_count == 5'd9,
          "UCI table address and count in the context");

    // Rewritten after the start, the pending slot keeps its copy and the next takes the new one
    write_shadow(reg_addr("NS_UCI_ADDR_LO"), 32'h0000_100F);
    write_shadow(reg_addr("NS_UCI_ADDR_HI"), 32'h0000_0001);
    write_shadow(reg_addr("NS_UCI_COUNT"), 32'd16);
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    slot_start("accept");
    check(last_ctx.uci_addr == 40'h01_0000_1000 && last_ctx.uci_count == 5'd16,
          "next slot takes the UCI registers written after the first start");
    check(slot.ctx[started_ctx] == started, "pending slot keeps its UCI copy");
    release_slot(started_ctx);
    release_slot(last_start_ctx);
    @(negedge clk);

    // Clamp at 16, one overrun per start whichever counts are truncated
    pairs = '{
        '{table_count: 8'd3, uci_count: 8'd0},
        '{table_count: 8'd3, uci_count: 8'd15},
        '{table_count: 8'd3, uci_count: 8'd16},
        '{table_count: 8'd3, uci_count: 8'd17},
        '{table_count: 8'd0, uci_count: 8'd255},
        '{table_count: 8'd64, uci_count: 8'd16},
        '{table_count: 8'd65, uci_count: 8'd16},
        '{table_count: 8'd65, uci_count: 8'd17},
        '{table_count: 8'd255, uci_count: 8'd255},
        '{table_count: 8'd64, uci_count: 8'd128}
    };
    clear_all();
    overruns = 0;
    foreach (pairs[i]) begin
      logic truncated;
      logic [4:0] kept;
      truncated = pairs[i].table_count > 8'd64 || pairs[i].uci_count > 8'd16;
      kept = pairs[i].uci_count > 8'd16 ? 5'd16 : pairs[i].uci_count[4:0];
      write_shadow(reg_addr("NS_TABLE_COUNT"), 32'(pairs[i].table_count));
      write_shadow(reg_addr("NS_UCI_COUNT"), 32'(pairs[i].uci_count));
      apb_write(12'h010, 32'h0000_0010);
      expected_irq &= ~32'h0000_0010;
      slot_start("accept");
      overruns += int'(truncated);
      check(last_ctx.uci_count == kept, $sformatf(
            "UCI count %0d kept as %0d, expected %0d", pairs[i].uci_count, last_ctx.uci_count, kept
            ));
      read_expect(12'h20C, 32'(overruns), $sformatf(
                  "CNT_TABLE_OVERRUN after table count %0d and UCI count %0d",
                  pairs[i].table_count,
                  pairs[i].uci_count
                  ));
      read_expect(12'h010, truncated ? 32'h0000_0010 : 32'h0, $sformatf(
                  "TABLE_OVERRUN after table count %0d and UCI count %0d",
                  pairs[i].table_count,
                  pairs[i].uci_count
                  ));
      release_slot(last_start_ctx);
      @(negedge clk);
    end
    check(overruns == 6, "six of the ten starts truncate a count");
    check_counters("after the UCI count clamps");

    // UCI_FOUND has its own cause and counter
    clear_all();
    apb_write(12'h014, 32'hFFFF_FFFF);
    read_expect(12'h014, 32'h0000_0FFF, "IRQ_ENABLE holds twelve causes");
    apb_write(12'h014, 32'h0000_0800);
    pulse_event(EV_UCI_FOUND, 3);
    expected_counter["CNT_UCI_FOUND"] += 3;
    expected_irq |= cause_bit("UCI_FOUND");
    check_counters("UCI found");
    read_expect(12'h238, 32'd3, "CNT_UCI_FOUND at 0x238");
    read_expect(12'h234, 32'd0, "CNT_PBCH_FOUND does not count UCI records");
    read_expect(12'h22C, 32'd0, "CNT_DCI_FOUND does not count UCI records");
    read_expect(12'h010, 32'h0000_0800, "UCI_FOUND at bit 11 alone");
    @(negedge clk);
    check(irq == 1'b1, "UCI_FOUND enabled raises irq");
    apb_write(12'h014, 32'h0000_07FF);
    @(negedge clk);
    check(irq == 1'b0, "UCI_FOUND needs its own enable");
    apb_write(12'h014, 32'h0000_0800);
    apb_write(12'h010, 32'h0000_0800);
    expected_irq &= ~cause_bit("UCI_FOUND");
    @(negedge clk);
    check(irq == 1'b0, "clearing UCI_FOUND drops irq");

    event_meets_write(EV_UCI_FOUND, 12'h010, 32'h0000_0800);
    expected_counter["CNT_UCI_FOUND"]++;
    expected_irq |= cause_bit("UCI_FOUND");
    check_counters("UCI_FOUND set wins over W1C");

    event_meets_write(EV_UCI_FOUND, 12'h238, 32'h0, 4'h0);
    expected_counter["CNT_UCI_FOUND"] = 0;
    check_counters("UCI increment meets clear");

    @(negedge clk);
    event_drive[EV_UCI_FOUND] = 1'b1;
    repeat (65_537) @(negedge clk);
    event_drive[EV_UCI_FOUND] = 1'b0;
    read_expect(12'h238, 32'h0000_FFFF, "CNT_UCI_FOUND saturates");
    apb_write(12'h238, 32'h0);
    read_expect(12'h238, 32'h0, "CNT_UCI_FOUND cleared");

    // Status word UCI bit, and the FIFO level field at 128. The FIFO model drops the 129th word.
    do_reset();
    @(negedge clk);
    push_request = 1'b1;
    push_word = '{
        entry: 6'd5,
        status: 4'd1,
        rnti_idx: 3'd0,
        pbch: 1'b0,
        uci: 1'b1,
        seq: 8'd42
    };
    @(negedge clk);
    push_request = 1'b0;
    read_expect(12'h018, 32'h802A_4045, "status word of a found UCI job");
    for (int i = 0; i < FifoDepth + 1; i++) begin
      @(negedge clk);
      push_request = 1'b1;
      push_word = '{
          entry: 6'(i),
          status: 4'(i % 7),
          rnti_idx: 3'(i),
          pbch: 1'(i % 3 == 1),
          uci: 1'(i % 3 == 2),
          seq: 8'(i)
      };
      @(negedge clk);
      push_request = 1'b0;
    end
    read_expect(12'h008, 32'h0000_8000, "STATUS level 128");
    apb_read(12'h018, status_word_read);
    check(status_word_read == 32'h8000_0000, $sformatf(
          "oldest word of the full FIFO 0x%08h, expected 0x80000000", status_word_read));
    read_expect(12'h008, 32'h0000_7F00, "STATUS level 127 after one pop");
    for (int i = 1; i < FifoDepth; i++) begin
      logic [31:0] expected;
      expected = 32'h8000_0000 | (32'(i & 8'hFF) << 16) | (32'(i % 3 == 2) << 14) |
          (32'(i % 3 == 1) << 13) | (32'(i & 7) << 10) | (32'(i % 7) << 6) | 32'(i & 63);
      read_expect(12'h018, expected, $sformatf("status word %0d of a full FIFO", i));
    end
    read_expect(12'h018, 32'h0, "empty FIFO reads zero after 128 pops");
    read_expect(12'h008, 32'h0, "STATUS level 0 after draining");
  endtask

  // HEADER CHECKS
  task automatic check_header();
    int reg_num;
    int field_num;
    string owner[longint];
    logic [31:0] all_causes;

    reg_num   = atl_hdr_reg_num();
    field_num = atl_hdr_field_num();
    check(reg_num > 0 && field_num > 0 && atl_hdr_value_num() > 0, "header tables have rows");

    // Offsets
    for (int row = 0; row < reg_num; row++) begin
      string name;
      string what;
      int index;
      longint offset;
      name   = atl_hdr_reg_name(row);
      index  = atl_hdr_reg_index(row);
      offset = atl_hdr_reg_offset(row);
      what   = $sformatf("%s[%0d] at 0x%0h", name, index, offset);
      check(offset >= 0 && offset < 'h1000 && offset % 4 == 0, {what, " is an APB word"});
      if (owner.exists(offset)) check(0, {what, " shares its offset with ", owner[offset]});
      else owner[offset] = what;
      check(map_access.exists(name) && index < map_count[name], {what, " is in the register map"});
    end
    foreach (map_order[i]) begin
      for (int index = 0; index < map_count[map_order[i]]; index++) begin
        check(atl_hdr_find_reg(map_order[i], index) >= 0, $sformatf(
              "%s[%0d] of the register map is in the header", map_order[i], index));
      end
    end

    // Fields
    for (int row = 0; row < field_num; row++) begin
      string reg_name;
      string field_name;
      string what;
      int index;
      int lsb;
      int width;
      longint mask;
      reg_name = atl_hdr_field_reg(row);
      field_name = atl_hdr_field_name(row);
      index = atl_hdr_field_index(row);
      lsb = atl_hdr_field_lsb(row);
      width = atl_hdr_field_width(row);
      mask = atl_hdr_field_mask(row);
      what = $sformatf("%s %s[%0d] at [%0d+:%0d]", reg_name, field_name, index, lsb, width);
      check(width > 0 && lsb >= 0 && lsb + width <= 32, {what, " lies inside 32 bits"});
      check(mask == ((64'd1 << width) - 64'd1) << lsb, $sformatf(
            "%s has a contiguous mask 0x%0h that agrees with its shift", what, mask));
      check(atl_hdr_find_reg(reg_name, 0) >= 0, {what, " belongs to a register"});
      for (int other = row + 1; other < field_num; other++) begin
        if (atl_hdr_field_reg(other) == reg_name) begin
          check((atl_hdr_field_mask(other) & mask) == 0, {
                what, " does not overlap ", atl_hdr_field_name(other)});
        end
      end
    end

    // Header against the specification
    for (int row = 0; row < reg_num; row++) begin
      check(atl_hdr_reg_offset(row) == atl_spec_reg_offset(row), $sformatf(
            "%s is 0x%03h, the specification gives 0x%03h", atl_hdr_reg_macro(row),
            atl_hdr_reg_offset(row), atl_spec_reg_offset(row)));
    end
    for (int row = 0; row < field_num; row++) begin
      check(atl_hdr_field_lsb(row) == atl_spec_field_lsb(row) &&
            atl_hdr_field_width(row) == atl_spec_field_width(row), $sformatf(
            "%s puts %s %s[%0d] at [%0d+:%0d], the specification at [%0d+:%0d]",
            atl_hdr_field_macro(row), atl_hdr_field_reg(row), atl_hdr_field_name(row),
            atl_hdr_field_index(row), atl_hdr_field_lsb(row), atl_hdr_field_width(row),
            atl_spec_field_lsb(row), atl_spec_field_width(row)));
    end
    for (int row = 0; row < atl_hdr_value_num(); row++) begin
      check(atl_hdr_value(row) == atl_spec_value(row), $sformatf(
            "%s is %0d (0x%0h), the specification gives %0d (0x%0h)", atl_hdr_value_macro(row),
            atl_hdr_value(row), atl_hdr_value(row), atl_spec_value(row), atl_spec_value(row)));
    end
    check(map_reset("ID") == IdValue, "ID reset value of the specification");
    begin
      int counters;
      counters = 0;
      foreach (map_access[name]) counters += int'(map_access[name] == ACC_COUNTER);
      check(counters == CounterNum, $sformatf("%0d counters in the specification, %0d expected",
                                              counters, CounterNum));
      foreach (counter_name[i]) begin
        check(map_access.exists(counter_name[i]) && map_access[counter_name[i]] == ACC_COUNTER,
              {counter_name[i], " is a counter of the specification"});
      end
    end

    // Limits
    check(atl_hdr_const("ID_VALUE") == longint'(IdValue), "header ID value");
    check(atl_hdr_const("AL_NUM") == longint'(map_count["NS_ESC_THRESHOLD"]), "header AL count");
    check(atl_hdr_const("RNTI_NUM") == longint'(map_count["NS_RNTI"]), "header RNTI count");
    check(atl_hdr_const("CORESET_NUM") == longint'(map_count["NS_CORESET_GEOM"]),
          "header CORESET count");
    check(atl_hdr_const("SS_NUM") == 16, "header search space count");
    check(atl_hdr_const("PBCH_NUM") == longint'(map_count["NS_PBCH_JOB"]) &&
          map_count["NS_PBCH_JOB"] == PbchNum, "header PBCH job count");
    check(atl_hdr_const("TABLE_MAX") == 64, "header table maximum");
    check(atl_hdr_const("STATUS_FIFO_DEPTH") == 128, "header status FIFO depth");
    check(atl_hdr_const("UCI_MAX") == 16, "header UCI job maximum");
    check(atl_hdr_const("UCI_RECORD_BASE") == 66, "header record row of UCI job 0");
    all_causes = '0;
    for (int row = 0; row < field_num; row++) begin
      if (atl_hdr_field_reg(row) == "IRQ_STATUS") all_causes |= 32'(atl_hdr_field_mask(row));
    end
    check(atl_hdr_const("IRQ_ALL") == longint'(all_causes), "header IRQ_ALL covers every cause");
  endtask

  // Every header register at its header offset, each from reset
  task automatic walk_registers();
    for (int row = 0; row < atl_hdr_reg_num(); row++) begin
      string name;
      string what;
      logic [11:0] addr;
      logic [31:0] data;
      name = atl_hdr_reg_name(row);
      addr = 12'(atl_hdr_reg_offset(row));
      what = $sformatf("walk %s[%0d]", name, atl_hdr_reg_index(row));
      if (!map_access.exists(name)) continue;  // failed in check_header
      do_reset();
      read_expect(addr, map_reset(name), {what, " reset"});
      case (map_access[name])
        ACC_RW: begin
          apb_write(addr, 32'hFFFF_FFFF);
          read_expect(addr, rw_mask(addr), {what, " writable bits"});
          data = $urandom;
          apb_write(addr, data);
          read_expect(addr, data & rw_mask(addr), {what, " random word"});
          apb_write(addr, 32'h0);
          read_expect(addr, 0, {what, " cleared"});
        end
        ACC_RO: begin
          apb_write(addr, 32'hFFFF_FFFF);
          read_expect(addr, map_reset(name), {what, " ignores writes"});
        end
        ACC_WO: walk_slot_start(addr, what);
        ACC_W1C: walk_irq_status(addr, what);
        ACC_COUNTER: walk_counter(name, addr, what);
        default: check(0, {what, " has no access type"});
      endcase
    end
    do_reset();
  endtask

  task automatic walk_slot_start(logic [11:0] addr, string what);
    logic [31:0] go;
    int starts_before;
    go = field_bits("SLOT_START", "GO");
    starts_before = starts_seen;
    apb_write(addr, ~go);
    apb_write(addr, go, ~byte_strobe(go));
    repeat (2) @(posedge clk);
    check(starts_seen == starts_before, {what, " starts nothing without the start bit"});
    read_expect(addr, 0, {what, " reads zero"});
    apb_write(addr, go);
    repeat (2) @(posedge clk);
    check(starts_seen == starts_before + 1, {what, " start bit starts a slot"});
    read_expect(addr, 0, {what, " reads zero after a start"});
  endtask

  task automatic walk_irq_status(logic [11:0] addr, string what);
    logic [31:0] cause;
    apb_write(addr, 32'hFFFF_FFFF);
    read_expect(addr, 0, {what, " is not set by a write"});
    for (int ev = 0; ev < EventNum; ev++) begin
      if (event_cause(ev) == "") continue;
      cause = cause_bit(event_cause(ev));
      pulse_event(ev);
      read_expect(addr, cause, {what, " ", event_cause(ev), " raised"});
      apb_write(addr, ~cause);
      read_expect(addr, cause, {what, " ", event_cause(ev), " kept by other bits"});
      apb_write(addr, cause);
      read_expect(addr, 0, {what, " ", event_cause(ev), " cleared by writing 1"});
    end
    @(negedge clk);
    push_request = 1'b1;
    push_word = '{default: '0};
    @(negedge clk);
    push_request = 1'b0;
    read_expect(addr, cause_bit("STATUS_AVAIL"), {what, " STATUS_AVAIL raised"});
  endtask

  task automatic walk_counter(string name, logic [11:0] addr, string what);
    apb_write(addr, 32'hFFFF_FFFF);
    read_expect(addr, 0, {what, " is not set by a write"});
    for (int ev = 0; ev < EventNum; ev++) begin
      if (event_counter(ev) != name) continue;
      pulse_event(ev, 3);
      read_expect(addr, counter_value(name, 3), {what, " counts its event"});
      apb_write(addr, 32'h0, 4'h0);
      read_expect(addr, 0, {what, " cleared by a write"});
    end
  endtask

  // Every other word address answers with an error, so the header misses no register
  task automatic walk_unmapped();
    logic [31:0] data;
    bit mapped[logic [11:0]];
    for (int row = 0; row < atl_hdr_reg_num(); row++) mapped[12'(atl_hdr_reg_offset(row))] = 1'b1;
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      if (mapped.exists(12'(addr))) continue;
      apb_read(12'(addr), data, 1'b1);
      check(data == 0, $sformatf("unmapped 0x%03h reads zero", addr));
      apb_write(12'(addr), 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    foreach (ns_addr[i]) begin
      read_expect(ns_addr[i], reset_word(ns_addr[i]), "after writes to every unmapped word");
    end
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
    budget_second = 1'b0;
    release_valid = 1'b0;
    release_ctx = 1'b0;
    core_busy = 1'b0;
    stopped = 1'b0;
    push_request = 1'b0;
    push_word = '{default: '0};
    ctx_half = '0;
    load_map();
    load_header();
    check_header();
    foreach (ns_addr[i]) shadow[ns_addr[i]] = reset_word(ns_addr[i]);
    foreach (counter_name[i]) expected_counter[counter_name[i]] = 0;
    do_reset();

    // Reset values
    read_expect(reg_addr("ID"), IdValue, "ID");
    read_expect(reg_addr("CTRL"), 0);
    read_expect(reg_addr("STATUS"), 0);
    read_expect(reg_addr("SLOT_START"), 0);
    read_expect(reg_addr("IRQ_STATUS"), 0);
    read_expect(reg_addr("IRQ_ENABLE"), 0);
    read_expect(reg_addr("STATUS_POP"), 0);
    foreach (ns_addr[i]) read_expect(ns_addr[i], reset_word(ns_addr[i]), "reset");
    foreach (counter_name[i]) read_expect(reg_addr(counter_name[i]), 0, "reset");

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
          12'h1B8,
          12'h1BC,
          12'h1FC,
          12'h23C,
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
    foreach (ns_addr[i]) begin
      read_expect(ns_addr[i], reset_word(ns_addr[i]), "after unmapped writes");
    end

    // Read-only registers ignore writes without error
    apb_write(reg_addr("ID"), 32'h0);
    apb_write(reg_addr("STATUS"), 32'hFFFF_FFFF);
    apb_write(reg_addr("STATUS_POP"), 32'hFFFF_FFFF);
    read_expect(reg_addr("ID"), IdValue, "ID after write");
    read_expect(reg_addr("STATUS"), 0, "STATUS after write");

    // Every RW register with random data and strobes
    for (int round = 0; round < 8; round++) begin
      foreach (ns_addr[i]) write_shadow(ns_addr[i], $urandom, 4'($urandom));
      foreach (ns_addr[i]) read_expect(ns_addr[i], shadow[ns_addr[i]], "RW");
    end
    begin
      logic [31:0] deny;
      deny = field_bits("CTRL", "POLICY_DENY");
      for (int s = 0; s < 4; s++) begin
        apb_write(reg_addr("CTRL"), s[0] ? deny : 32'h0, s[1] ? byte_strobe(deny) : 4'h0);
        read_expect(reg_addr("CTRL"), s == 3 ? deny : 32'h0, "CTRL with strobe");
        check(policy_deny == (s == 3), "policy_deny follows the CTRL policy bit");
      end
    end
    apb_write(reg_addr("CTRL"), 0);
    apb_write(reg_addr("IRQ_ENABLE"), 32'hFFFF_FFFF, 4'h1);
    read_expect(reg_addr("IRQ_ENABLE"), rw_mask(reg_addr("IRQ_ENABLE")) & 32'h0000_00FF,
                "IRQ_ENABLE low byte");
    apb_write(reg_addr("IRQ_ENABLE"), 32'hFFFF_FFFF, 4'h2);
    read_expect(reg_addr("IRQ_ENABLE"), rw_mask(reg_addr("IRQ_ENABLE")) & 32'h0000_FFFF,
                "IRQ_ENABLE both bytes");

    // Events to counters and causes
    for (int ev = 0; ev < EventNum; ev++) begin
      int n;
      n = 1 + ev % 3;
      pulse_event(ev, n);
      if (event_counter(ev) != "") expected_counter[event_counter(ev)] += n;
      if (event_cause(ev) != "") expected_irq |= cause_bit(event_cause(ev));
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
      if (event_counter(ev) != "") expected_counter[event_counter(ev)]++;
    end
    check_counters("after all events at once");

    // W1C with strobes
    apb_write(reg_addr("IRQ_STATUS"), cause_bit("SLOT_DONE") | cause_bit("FIFO_OVERFLOW"),
              byte_strobe(cause_bit("SLOT_DONE")));
    expected_irq &= ~cause_bit("SLOT_DONE");
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, "W1C low byte only");
    apb_write(reg_addr("IRQ_STATUS"), 32'hFFFF_FFFF);
    expected_irq = '0;
    read_expect(reg_addr("IRQ_STATUS"), 0, "W1C all");
    @(negedge clk);
    check(irq == 1'b0, "irq low with no cause");

    // Cause without enable, then enable
    apb_write(reg_addr("IRQ_ENABLE"), 32'h0);
    pulse_event(EV_BUDGET);
    expected_counter["CNT_BUDGET"]++;
    expected_irq |= cause_bit("BUDGET");
    @(negedge clk);
    check(irq == 1'b0, "disabled cause keeps irq low");
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, "disabled cause still sets its bit");
    apb_write(reg_addr("IRQ_ENABLE"), cause_bit("BUDGET"));
    @(negedge clk);
    check(irq == 1'b1, "enabling a set cause raises irq");
    apb_write(reg_addr("IRQ_STATUS"), cause_bit("BUDGET"));
    expected_irq &= ~cause_bit("BUDGET");
    @(negedge clk);
    check(irq == 1'b0, "clearing the cause drops irq");

    // Set wins over a clearing write in the same cycle
    event_meets_write(EV_SLOT_DONE, reg_addr("IRQ_STATUS"), cause_bit("SLOT_DONE"));
    expected_counter["CNT_SLOTS_DONE"]++;
    expected_irq |= cause_bit("SLOT_DONE");
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, "set wins over W1C");

    // Increment and clearing write in the same cycle
    event_meets_write(EV_DCI_FOUND, reg_addr("CNT_DCI_FOUND"), 32'h0);
    expected_counter["CNT_DCI_FOUND"] = 0;
    expected_irq |= cause_bit("DCI_FOUND");
    check_counters("increment meets clear");

    // Saturation
    @(negedge clk);
    event_drive[EV_STREAM_ERR] = 1'b1;
    repeat (65_540) @(negedge clk);
    event_drive[EV_STREAM_ERR] = 1'b0;
    expected_counter["CNT_STREAM_ERR"] = int'(field_get('1, "CNT_STREAM_ERR", "COUNT"));
    expected_irq |= cause_bit("STREAM_ERR");
    check_counters("saturated");
    pulse_event(EV_STREAM_ERR, 2);
    check_counters("still saturated");
    apb_write(reg_addr("CNT_STREAM_ERR"), 32'h0, 4'h0);
    expected_counter["CNT_STREAM_ERR"] = 0;
    check_counters("cleared by a write without strobes");
    clear_all();

    // Budgets of both contexts in one cycle count two slots
    both_budgets(1);
    expected_counter["CNT_BUDGET"] += 2;
    expected_irq |= cause_bit("BUDGET");
    check_counters("after both budgets in one cycle");
    apb_write(reg_addr("IRQ_STATUS"), cause_bit("BUDGET"));
    expected_irq &= ~cause_bit("BUDGET");
    @(negedge clk);
    budget_second = 1'b1;
    @(negedge clk);
    budget_second = 1'b0;
    expected_counter["CNT_BUDGET"]++;
    expected_irq |= cause_bit("BUDGET");
    check_counters("after the budget of context 1 alone");

    // Two budgets one below saturation, and two at it
    both_budgets(32_765);
    pulse_event(EV_BUDGET);
    expected_counter["CNT_BUDGET"] = 65_534;
    check_counters("one below saturation");
    both_budgets(1);
    expected_counter["CNT_BUDGET"] = 65_535;
    check_counters("two budgets saturate");
    both_budgets(1);
    check_counters("two budgets at saturation");

    // Both budgets and a clearing write in one cycle
    fork
      apb_write(reg_addr("CNT_BUDGET"), 32'h0);
      begin
        @(negedge clk);
        both_budgets(1);
      end
    join
    expected_counter["CNT_BUDGET"] = 0;
    check_counters("both budgets meet a clear");
    clear_all();

    // SLOT START
    foreach (ns_addr[i]) write_shadow(ns_addr[i], $urandom);
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 17));
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0, 1'b1, 1'b1));
    slot_start("accept");
    check(last_start_ctx == 1'b0, "first start takes context 0");
    read_expect(reg_addr("STATUS"), status_value(2'b01, 2'b01, 1'b0, 0, expected_seq), "one slot");

    // Start with the sealed half and one context free
    slot_start("half");
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 200));
    slot_start("accept");
    check(last_start_ctx == 1'b1, "second start takes context 1");
    check(last_ctx.table_count == 7'd64, "count over 64 truncated");
    read_expect(reg_addr("STATUS"), status_value(2'b11, 2'b11, 1'b0, 0, expected_seq), "two slots");

    // Both contexts busy and both halves sealed: the half is checked first
    slot_start("half");
    release_slot(1'b0);  // frees context 0 and half 0
    @(negedge clk);
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    slot_start("half");
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 64));
    slot_start("accept");
    check(last_start_ctx == 1'b0, "freed context 0 reused");
    check(last_ctx.table_count == 7'd64, "count of 64 kept");

    // Both contexts busy with the named half open
    release_slot(1'b1);  // frees context 1 and half 1
    @(negedge clk);
    ctx_busy[1] = 1'b1;  // scheduler still holds context 1
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1));
    slot_start("busy");
    check_counters("after start refusals");
    ctx_busy[1] = 1'b0;
    @(negedge clk);

    // Refused starts change nothing
    read_expect(reg_addr("STATUS"), status_value(2'b01, 2'b01, 1'b0, 0, expected_seq),
                "after refusals");

    // Start in the cycle of a release gets the freed context and half
    write_shadow(reg_addr("NS_TABLE_COUNT"), field_put("NS_TABLE_COUNT", "COUNT", 3));
    slot_start("accept");  // context 1, half 1
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b0));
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
    write_shadow(reg_addr("NS_RNTI", 0), 32'hFFFF_FFFF);
    @(negedge clk);
    check(slot.ctx[0] == last_ctx, "context stable after next-slot write");
    check_counters("after slot starts");

    // Write then start in consecutive transfers
    release_slot(1'b0);
    release_slot(1'b1);
    @(negedge clk);
    write_shadow(reg_addr("NS_SLOT_CFG"), slot_cfg(1'b1, 1'b1));
    data = field_put("NS_RNTI", "VALUE", 32'h1234) | field_put("NS_RNTI", "EXPECTED", 32'hA);
    write_shadow(reg_addr("NS_RNTI", 1), data);
    slot_start("accept");
    check(last_ctx.rnti[1] == 16'h1234 && last_ctx.expected[1] == 4'hA,
          "start copies the value written just before");
    release_slot(last_start_ctx);
    @(negedge clk);
    clear_all();

    // STATUS FIFO
    read_expect(reg_addr("STATUS_POP"), 0, "empty FIFO");
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      push_request = 1'b1;
      push_word = '{
          entry: 6'($urandom),
          status: 4'($urandom_range(0, 6)),
          rnti_idx: 3'($urandom),
          pbch: 1'($urandom),
          uci: 1'($urandom),
          seq: 8'($urandom)
      };
      @(negedge clk);
      push_request = 1'b0;
    end
    expected_irq |= cause_bit("STATUS_AVAIL");
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, "STATUS_AVAIL after pushes");
    read_expect(reg_addr("STATUS"), status_value(2'b00, 2'b00, 1'b0, 5, expected_seq),
                "FIFO level in STATUS");
    begin
      word_t expect_words[$];
      expect_words = fifo;
      for (int i = 0; i < 5; i++) begin
        read_expect(reg_addr("STATUS_POP"), word_value(expect_words[i]), "status word");
      end
    end
    read_expect(reg_addr("STATUS_POP"), 0, "drained FIFO");
    check(fifo.size() == 0, "every word popped once");

    // Push and pop in one cycle
    @(negedge clk);
    push_request = 1'b1;
    push_word = '{entry: 6'd9, status: 4'd1, rnti_idx: 3'd2, pbch: 1'b0, uci: 1'b0, seq: 8'd7};
    @(negedge clk);
    push_request = 1'b0;
    apb_write(reg_addr("IRQ_STATUS"), cause_bit("STATUS_AVAIL"));
    expected_irq &= ~cause_bit("STATUS_AVAIL");
    fork
      read_expect(reg_addr("STATUS_POP"), word_value(
                  '{entry: 6'd9, status: 4'd1, rnti_idx: 3'd2, pbch: 1'b0, uci: 1'b0, seq: 8'd7}),
                  "pop meeting a push");
      begin
        @(negedge clk);
        @(negedge clk);
        push_request = 1'b1;
        push_word = '{entry: 6'd10, status: 4'd0, rnti_idx: 3'd0, pbch: 1'b1, uci: 1'b0, seq: 8'd7};
        @(negedge clk);
        push_request = 1'b0;
      end
    join
    expected_irq |= cause_bit("STATUS_AVAIL");
    read_expect(reg_addr("IRQ_STATUS"), expected_irq, "STATUS_AVAIL when push meets pop");
    read_expect(reg_addr("STATUS_POP"), word_value(
                '{entry: 6'd10, status: 4'd0, rnti_idx: 3'd0, pbch: 1'b1, uci: 1'b0, seq: 8'd7}),
                "word pushed during a pop");
    read_expect(reg_addr("STATUS_POP"), 0, "empty again");

    // Decoder busy in STATUS
    core_busy = 1'b1;
    read_expect(reg_addr("STATUS"), status_value(2'b00, 2'b00, 1'b1, 0, expected_seq),
                "decoder busy");
    core_busy = 1'b0;

    // RESET IN MID-ACCESS
    // The access phase meets the edge that starts reset, so the write completes there and is
    // lost. irq is raised first to see it held up to that edge and cleared from it.
    write_shadow(reg_addr("NS_BUDGET"), field_put("NS_BUDGET", "BUDGET", 32'h12_3456));
    apb_write(reg_addr("IRQ_ENABLE"), 32'hFFFF_FFFF);
    pulse_event(EV_SLOT_DONE);
    repeat (2) @(negedge clk);
    check(irq == 1'b1, "irq high before the reset in mid-access");
    fork
      begin
        logic [31:0] rdata;
        logic err;
        apb_transfer(1'b1, reg_addr("NS_ESC_THRESHOLD", 0), field_put(
                     "NS_ESC_THRESHOLD", "L2", 32'hBEEF), 4'hF, rdata, err);
        check(err == 1'b0, "write completing at the edge that starts reset has no error");
      end
      begin
        @(negedge clk);
        @(negedge clk);  // access phase
        rst_n = 1'b0;
        #1
        check(apb.pready && !apb.pslverr && irq,
              "pready, pslverr and irq keep their values until the edge that starts reset");
        repeat (3) begin
          @(negedge clk);
          check(apb.pready == 1'b0, "pready low in reset");
          check(apb.pslverr == 1'b0, "pslverr low in reset");
          check(irq == 1'b0, "irq low in reset");
        end
        rst_n = 1'b1;
        #1
        check(!apb.pready && !apb.pslverr && !irq,
              "pready, pslverr and irq low while rst_n is high but not yet sampled");
        @(negedge clk);
        #1
        check(apb.pready && !apb.pslverr && !irq,
              "pready high, pslverr and irq low in the cycle after the edge that ends reset");
        forget_expected();
      end
    join
    read_expect(reg_addr("NS_ESC_THRESHOLD", 0), 0, "write at the edge that starts reset lost");
    read_expect(reg_addr("NS_BUDGET"), 0, "reset cleared the budget register");
    read_expect(reg_addr("STATUS"), 0, "STATUS after reset");
    read_expect(reg_addr("IRQ_ENABLE"), 0, "IRQ_ENABLE after reset");

    // Writes at the edge that starts a reset of one cycle
    write_shadow(reg_addr("NS_BUDGET"), field_put("NS_BUDGET", "BUDGET", 32'h65_4321));
    write_at_reset_edge(reg_addr("NS_BUDGET"), 32'hFFFF_FFFF, 1'b0);
    read_expect(reg_addr("NS_BUDGET"), 0, "write at the edge that starts a one-cycle reset lost");
    write_at_reset_edge(12'h800, 32'hFFFF_FFFF, 1'b1);
    foreach (ns_addr[i]) begin
      read_expect(ns_addr[i], reset_word(ns_addr[i]), "after an unmapped write at a reset edge");
    end

    // Write presented in the first cycle after reset, as setup (0) or access (1) phase
    for (int phase = 0; phase < 2; phase++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      apb.pwrite = 1'b1;
      apb.paddr  = reg_addr("IRQ_ENABLE");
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
      read_expect(reg_addr("IRQ_ENABLE"), 32'h155 & rw_mask(reg_addr("IRQ_ENABLE")), $sformatf(
                  "write presented at reset exit (%0d)", phase));
    end

    // Read in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr  = reg_addr("ID");
    @(negedge clk);
    rst_n = 1'b1;
    apb.penable = 1'b1;
    #1 check(apb.pready == 1'b0, "read waits in the first cycle after reset");
    @(negedge clk);
    #1
    check(
        apb.pready && apb.prdata == IdValue && !apb.pslverr,
        "read held through reset exit returns ID");
    @(posedge clk);
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;

    // HEADER WALK
    walk_registers();
    walk_unmapped();

    two_waiting_starts();
    stopped_accesses();
    stopped_after_reset();
    for (int cycles = 1; cycles <= 3; cycles++) contexts_cleared_by_reset(cycles);
    for (int cycles = 1; cycles <= 3; cycles++) late_reset_registers(cycles);
    pbch_registers();
    uci_registers();

    repeat (4) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atl_regs unit test failed");
    $finish;
  end

endmodule
