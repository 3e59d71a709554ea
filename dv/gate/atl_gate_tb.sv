`timescale 1ns / 1ps

module atl_gate_tb;

  localparam real Period = 1.74;
  localparam int MaxPackets = 64;
  localparam int MaxMems = 64;
  localparam int MaxRegs = 64;
  localparam int MaxExpects = 8;
  localparam int MaxRecords = 8;
  localparam int CounterCount = 15;
  localparam int LlrsPerCce = 108;
  localparam int ResetCycles = 8;
  localparam int ResetWatchCycles = 256;  // cycles of the X check after reset
  localparam int UnknownStopCycles = 256;  // unknown control outputs that end the record wait

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegSlotStart = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegStatusPop = 12'h018;
  localparam logic [11:0] RegResultAddrLo = 12'h10C;
  localparam logic [11:0] RegResultAddrHi = 12'h110;
  localparam logic [11:0] RegPbchJob = 12'h1A0;
  localparam logic [11:0] RegUciAddrLo = 12'h1AC;
  localparam logic [11:0] RegUciAddrHi = 12'h1B0;
  localparam logic [11:0] RegUciCount = 12'h1B4;
  localparam logic [11:0] RegCounters = 12'h200;
  localparam logic [11:0] RegSlotsDone = 12'h230;
  localparam logic [31:0] IdValue = 32'h4154_4C01;
  localparam logic [31:0] IrqCauses = 32'h0000_0FFF;
  localparam int IrqSlotDone = 0;
  localparam int IrqDciFound = 1;
  localparam int IrqStatusAvail = 2;
  localparam int IrqPbchFound = 10;
  localparam int IrqUciFound = 11;
  localparam logic [3:0] StFound = 4'd1;
  localparam int PbchRowBase = 64;
  localparam int UciRowBase = 66;
  localparam int RecPbchBit = 140;
  localparam int RecUciBit = 141;
  localparam int RecStatusLsb = 144;
  localparam int RecRntiIdxLsb = 148;
  localparam int RecEntryLsb = 154;
  localparam int RecCyclesLsb = 176;
  localparam int RecSeqLsb = 208;

  // PORTS OF THE BLOCK
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  logic [127:0] s_axis_tdata = '0;
  logic [15:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [7:0] s_axis_tuser = '0;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  wire [3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  wire irq;
  logic qreq_n = 1'b1;
  wire qaccept_n;
  wire qdeny;
  wire qactive;

  // DESIGN UNDER TEST
  // The netlist carries its own L_MAX and N_MAX, so no parameter is passed.
  atl_top dut (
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
      .m_axi_bresp(m_axi_bresp),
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
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  // RESULTS
  int passed;
  int failed;
  longint cycle;
  longint max_cycles = 200_000;
  longint progress_cycles = 1000;
  string test_name;

  task automatic note(input bit ok, input string message);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("cycle %0d: FAIL %s", cycle, message);
      $fflush;
    end
  endtask

  task automatic finish();
    $display("gate %s: %0d cycles", test_name, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $fflush;
    if (failed > 0 || passed == 0) $fatal(1, "gate %s: FAIL", test_name);
    $display("gate %s: PASS", test_name);
    $finish;
  endtask

  // CLOCK AND WATCHDOG
  initial forever #(Period / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      note(0, $sformatf("watchdog: still running after %0d cycles", cycle));
      finish();
    end
  end

  // CONTROL OUTPUTS KNOWN
  // Sampled a quarter period after each edge, once the zero-delay netlist has settled, so
  // both the state after the rising edge and the inputs changed at the falling edge count.
  bit watch_controls;
  int samples;
  int unknown_samples;
  int unknown_run;  // samples since the outputs were last all known
  longint unknown_since;

  wire [11:0] controls = {
    pready,
    pslverr,
    s_axis_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq,
    qaccept_n,
    qdeny,
    qactive
  };

  always @(clk) begin
    #(Period / 4);
    if (watch_controls) samples++;
    if (watch_controls && ^controls === 1'bx) begin
      unknown_samples++;
      if (unknown_run == 0) unknown_since = cycle;
      unknown_run++;
      if (unknown_samples <= 10)
        $display("cycle %0d: control outputs %b (in the order of controls)", cycle, controls);
    end else unknown_run = 0;
  end

  // RESET
  task automatic reset_block();
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    watch_controls = 1'b1;
  endtask

  // APB REQUESTER
  // Signals change on the falling edge and are sampled on the rising edge.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output logic error);
    int wait_states;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    wait_states = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      if (wait_states > 64) break;
    end
    rdata = prdata;
    error = pslverr;
    if (wait_states > 64) error = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, addr, value, unused, error);
    if (error !== 1'b0) note(0, $sformatf("write to %h: pslverr %b", addr, error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] value);
    logic error;
    apb_transfer(1'b0, addr, '0, value, error);
    if (error !== 1'b0) note(0, $sformatf("read of %h: pslverr %b", addr, error));
  endtask

  // CASE FILE
  // One slot is kept: the first with a single table entry at the given AL code and the given
  // numbers of PBCH and UCI jobs, whose records the model all expects as found. The table
  // descriptor comes first among the memory lines and the UCI descriptors follow it.
  int pkt_count;
  bit pkt_half[MaxPackets];
  int pkt_cce[MaxPackets];
  logic [LlrsPerCce*8-1:0] pkt_llrs[MaxPackets];
  int mem_count;
  logic [39:0] mem_addr[MaxMems];
  logic [127:0] mem_data[MaxMems];
  int reg_count;
  logic [11:0] reg_offset[MaxRegs];
  logic [31:0] reg_value[MaxRegs];
  int expect_count;
  int expect_entry[MaxExpects];
  logic [255:0] expect_record[MaxExpects];
  logic [255:0] expect_mask[MaxExpects];
  bit has_counts;
  int expect_counts[CounterCount];
  bit slot_overflow;
  string slot_id;

  function automatic bit slot_fits(input int al_code, input int pbch_jobs, input int uci_jobs);
    int table_rows;
    int pbch_rows;
    int uci_rows;
    if (slot_overflow || mem_count != 1 + uci_jobs || expect_count > MaxExpects) return 0;
    if (int'(mem_data[0][18:16]) != al_code) return 0;
    table_rows = 0;
    pbch_rows  = 0;
    uci_rows   = 0;
    for (int e = 0; e < expect_count; e++) begin
      if (expect_record[e][RecStatusLsb+:4] != StFound) return 0;
      if (expect_entry[e] >= UciRowBase) uci_rows++;
      else if (expect_entry[e] >= PbchRowBase) pbch_rows++;
      else table_rows++;
    end
    return table_rows == 1 && pbch_rows == pbch_jobs && uci_rows == uci_jobs;
  endfunction

  function automatic bit array_full(input string token);
    if (token == "pkt") return pkt_count == MaxPackets;
    if (token == "mem") return mem_count == MaxMems;
    if (token == "reg") return reg_count == MaxRegs;
    if (token == "expect") return expect_count == MaxExpects;
    return 0;
  endfunction

  task automatic read_case_file(input string path, input int al_code, input int pbch_jobs,
                                input int uci_jobs, output bit found);
    int fd;
    int code;
    int value;
    string token;
    string rest;
    found = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      note(0, $sformatf("case file %s cannot be read", path));
      return;
    end
    while (!found && $fscanf(
        fd, "%s", token
    ) == 1) begin
      // A slot with more lines than the arrays hold is read to its end and never kept
      if (array_full(token)) begin
        slot_overflow = 1;
        code = $fgets(rest, fd);
      end else if (token.substr(0, 0) == "#") code = $fgets(rest, fd);
      else if (token == "slot") begin
        code = $fscanf(fd, "%s", slot_id);
        pkt_count = 0;
        mem_count = 0;
        reg_count = 0;
        expect_count = 0;
        has_counts = 0;
        slot_overflow = 0;
      end else if (token == "pkt") begin
        code = $fscanf(fd, "%d %d", value, pkt_cce[pkt_count]);
        pkt_half[pkt_count] = value[0];
        for (int i = 0; i < LlrsPerCce; i++) begin
          code = $fscanf(fd, "%d", value);
          pkt_llrs[pkt_count][8*i+:8] = value[7:0];
        end
        pkt_count++;
      end else if (token == "mem") begin
        code = $fscanf(fd, "%h %h", mem_addr[mem_count], mem_data[mem_count]);
        mem_count++;
      end else if (token == "reg") begin
        code = $fscanf(fd, "%h %h", reg_offset[reg_count], reg_value[reg_count]);
        reg_count++;
      end else if (token == "expect") begin
        code = $fscanf(fd, "%d %h %h", expect_entry[expect_count], expect_record[expect_count],
                       expect_mask[expect_count]);
        expect_count++;
      end else if (token == "counters") begin
        has_counts = 1;
        for (int i = 0; i < CounterCount; i++) begin
          code = $fscanf(fd, "%d", expect_counts[i]);
          if (code != 1) has_counts = 0;
        end
        if (!has_counts) note(0, $sformatf("case file %s: short counters line", path));
      end else if (token == "end") found = slot_fits(al_code, pbch_jobs, uci_jobs);
      else begin
        note(0, $sformatf("case file %s: unexpected token '%s'", path, token));
        break;
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [39:0] reg_address(input logic [11:0] low, input logic [11:0] high);
    logic [39:0] address;
    address = '0;
    for (int i = 0; i < reg_count; i++) begin
      if (reg_offset[i] == low) address[31:0] = reg_value[i];
      if (reg_offset[i] == high) address[39:32] = reg_value[i][7:0];
    end
    return address;
  endfunction

  // LLR STREAM
  task automatic send_packet(input bit half, input int cce, input logic [LlrsPerCce*8-1:0] llrs);
    for (int beat = 0; beat < 7; beat++) begin
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beat < 6 ? llrs[128*beat+:128] : {32'd0, llrs[768+:96]};
      s_axis_tkeep  = beat < 6 ? 16'hFFFF : 16'h0FFF;
      s_axis_tlast  = beat == 6;
      s_axis_tuser  = {half, 7'(cce)};
      do @(posedge clk); while (s_axis_tready !== 1'b1);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  // AXI MEMORY
  // Reads return the case file's table beats, one beat a cycle. Writes are taken one burst at
  // a time and answered OKAY in order, the first response one cycle after the last beat.
  logic [39:0] read_addr;
  int read_left;
  int unloaded_reads;
  logic [39:0] write_addr_seen;
  logic [7:0] write_len_seen;
  bit write_attr_ok;
  bit write_strobes_ok;
  bit write_addr_valid;
  bit write_data_valid;
  logic [127:0] write_beats[2];
  int write_beat_count;
  int responses_due;
  int records_seen;
  logic [39:0] record_addr[MaxRecords];
  logic [255:0] record_data[MaxRecords];
  int record_beats[MaxRecords];
  logic [7:0] record_len[MaxRecords];
  bit record_attr_ok[MaxRecords];

  // Index of the table beat at an address, -1 when the case file does not load it
  function automatic int table_index(input logic [39:0] addr);
    for (int i = 0; i < mem_count; i++) if (mem_addr[i][39:4] == addr[39:4]) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      read_left = 0;
      write_addr_valid = 1'b0;
      write_data_valid = 1'b0;
      write_beat_count = 0;
      write_strobes_ok = 1'b1;
      responses_due = 0;
    end else begin
      // Read channels
      if (m_axi_rvalid && m_axi_rready) begin
        read_addr = read_addr + 40'd16;
        read_left--;
      end
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        read_addr = m_axi_araddr;
        read_left = int'(m_axi_arlen) + 1;
      end
      m_axi_arready <= read_left == 0;
      if (read_left > 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rlast  <= read_left == 1;
        index = table_index(read_addr);
        m_axi_rdata <= index < 0 ? '0 : mem_data[index];
        if (index < 0 && !(m_axi_rvalid && !m_axi_rready)) begin
          unloaded_reads++;
          note(0, $sformatf("read of unloaded address %h", read_addr));
        end
      end else begin
        m_axi_rvalid <= 1'b0;
        m_axi_rlast  <= 1'b0;
      end

      // Write channels
      if (m_axi_bvalid && m_axi_bready === 1'b1) responses_due--;
      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        write_addr_seen = m_axi_awaddr;
        write_len_seen = m_axi_awlen;
        write_attr_ok = m_axi_awid === 4'd0 && m_axi_awsize === 3'd4 && m_axi_awburst === 2'd1 &&
            m_axi_awcache === 4'b0011 && m_axi_awprot === 3'b000;
        write_addr_valid = 1'b1;
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
        if (write_beat_count < 2) write_beats[write_beat_count] = m_axi_wdata;
        if (m_axi_wstrb !== 16'hFFFF) write_strobes_ok = 1'b0;
        write_beat_count++;
        if (m_axi_wlast === 1'b1) write_data_valid = 1'b1;
      end
      if (write_addr_valid && write_data_valid) begin
        if (records_seen < MaxRecords) begin
          record_addr[records_seen] = write_addr_seen;
          record_data[records_seen] = {write_beats[1], write_beats[0]};
          record_beats[records_seen] = write_beat_count;
          record_len[records_seen] = write_len_seen;
          record_attr_ok[records_seen] = write_attr_ok && write_strobes_ok;
        end
        records_seen++;
        responses_due++;
        write_beat_count = 0;
        write_strobes_ok = 1'b1;
        write_addr_valid = 1'b0;
        write_data_valid = 1'b0;
      end
      m_axi_bvalid  <= responses_due > 0;
      m_axi_awready <= !write_addr_valid;
      m_axi_wready  <= !write_data_valid;
    end
  end

  // PROGRESS
  // Icarus buffers its output, so each line is flushed and a slow netlist run shows how far
  // it got when the wall-clock limit stops it.
  always @(posedge clk) begin
    if (progress_cycles > 0 && cycle > 0 && cycle % progress_cycles == 0) begin
      $display("cycle %0d: %0d records written, control outputs %b", cycle, records_seen,
               controls);
      $fflush;
    end
  end

  // TESTS
  int reset_reads;

  function automatic logic [31:0] unknown_bits(input logic [31:0] value);
    logic [31:0] unknown;
    for (int i = 0; i < 32; i++) unknown[i] = value[i] !== 1'b0 && value[i] !== 1'b1;
    return unknown;
  endfunction

  function automatic string counter_name(input int index);
    if (index == 0) return "CNT_STREAM_ERR";
    if (index == 1) return "CNT_START_REFUSED";
    if (index == 2) return "CNT_HALF_REFUSED";
    if (index == 3) return "CNT_TABLE_OVERRUN";
    if (index == 4) return "CNT_DESC_ERR";
    if (index == 5) return "CNT_INVALID";
    if (index == 6) return "CNT_LLR_MISSING";
    if (index == 7) return "CNT_RESULT_ERR";
    if (index == 8) return "CNT_FIFO_OVERFLOW";
    if (index == 9) return "CNT_BUDGET";
    if (index == 10) return "CNT_ESCALATED";
    if (index == 11) return "CNT_DCI_FOUND";
    if (index == 12) return "CNT_SLOTS_DONE";
    if (index == 13) return "CNT_PBCH_FOUND";
    return "CNT_UCI_FOUND";
  endfunction

  task automatic check_reset_value(input string name, input logic [11:0] addr,
                                   input logic [31:0] expected);
    logic [31:0] value;
    logic [31:0] unknown;
    string detail;
    reg_read(addr, value);
    reset_reads++;
    unknown = unknown_bits(value);
    detail  = "";
    if (unknown != '0) detail = $sformatf(", X or Z in bits %h", unknown);
    note(unknown == '0 && value === expected, $sformatf(
         "%s at 0x%h reads %h after reset, expected %h%s", name, addr, value, expected, detail));
  endtask

  task automatic test_reset();
    logic [31:0] value;
    reset_block();

    // Reset values of the register map
    check_reset_value("ID", RegId, IdValue);
    check_reset_value("CTRL", 12'h004, '0);
    check_reset_value("STATUS", RegStatus, '0);
    check_reset_value("SLOT_START", RegSlotStart, '0);  // write-only, reads return zero
    check_reset_value("IRQ_STATUS", 12'h010, '0);
    check_reset_value("IRQ_ENABLE", RegIrqEnable, '0);
    check_reset_value("NS_TABLE_ADDR_LO", 12'h100, '0);
    check_reset_value("NS_TABLE_ADDR_HI", 12'h104, '0);
    check_reset_value("NS_TABLE_COUNT", 12'h108, '0);
    check_reset_value("NS_RESULT_ADDR_LO", RegResultAddrLo, '0);
    check_reset_value("NS_RESULT_ADDR_HI", RegResultAddrHi, '0);
    check_reset_value("NS_SLOT_CFG", 12'h114, '0);
    check_reset_value("NS_BUDGET", 12'h11C, '0);
    check_reset_value("NS_SS_LSIZE", 12'h120, '0);
    for (int a = 0; a < 5; a++)
    check_reset_value($sformatf("NS_ESC_THRESHOLD[%0d]", a), 12'h124 + 12'(4 * a), '0);
    for (int k = 0; k < 8; k++)
    check_reset_value($sformatf("NS_RNTI[%0d]", k), 12'h140 + 12'(4 * k), '0);
    for (int c = 0; c < 4; c++) begin
      check_reset_value($sformatf("NS_CORESET_GEOM[%0d]", c), 12'h180 + 12'(8 * c), '0);
      check_reset_value($sformatf("NS_CORESET_SHIFT[%0d]", c), 12'h184 + 12'(8 * c), '0);
    end
    for (int p = 0; p < 2; p++)
    check_reset_value($sformatf("NS_PBCH_JOB[%0d]", p), RegPbchJob + 12'(4 * p), '0);
    check_reset_value("NS_PBCH_FLOOR", 12'h1A8, 32'h0000_0360);
    check_reset_value("NS_UCI_ADDR_LO", RegUciAddrLo, '0);
    check_reset_value("NS_UCI_ADDR_HI", RegUciAddrHi, '0);
    check_reset_value("NS_UCI_COUNT", RegUciCount, '0);
    for (int i = 0; i < CounterCount; i++)
    check_reset_value(counter_name(i), RegCounters + 12'(4 * i), '0);

    // A pop of the empty FIFO reads zero and must leave STATUS as it was, so STATUS_POP is
    // read last and STATUS once more after it.
    check_reset_value("STATUS_POP", RegStatusPop, '0);
    check_reset_value("STATUS after STATUS_POP", RegStatus, '0);
    $display("%0d register reads after reset", reset_reads);

    // Controls after reset
    // All ones are written, so the enable of every cause, UCI_FOUND included, must read back
    // and the reserved bits must read zero.
    reg_write(RegIrqEnable, '1);
    reg_read(RegIrqEnable, value);
    note(value === IrqCauses, $sformatf("IRQ_ENABLE reads %h, expected %h", value, IrqCauses));
    repeat (ResetWatchCycles) @(posedge clk);
    note(irq === 1'b0, $sformatf("irq %b with every cause enabled and none raised", irq));
    note(unknown_samples == 0, $sformatf(
         "control outputs unknown in %0d of %0d samples after reset", unknown_samples, samples));
    $display("control outputs sampled %0d times after reset", samples);
  endtask

  // Index of the record written to an address, -1 when none was and -2 when several were
  function automatic int record_at(input logic [39:0] address);
    int index;
    index = -1;
    for (int i = 0; i < records_seen && i < MaxRecords; i++)
    if (record_addr[i] === address) index = index == -1 ? i : -2;
    return index;
  endfunction

  // Status word of an expected record, in the slot of sequence number 1
  function automatic logic [31:0] status_word(input logic [255:0] record);
    logic [31:0] word;
    word = '0;
    word[5:0] = record[RecEntryLsb+:6];
    word[9:6] = record[RecStatusLsb+:4];
    word[12:10] = record[RecRntiIdxLsb+:3];
    word[13] = record[RecPbchBit];
    word[14] = record[RecUciBit];
    word[23:16] = 8'd1;
    word[31] = 1'b1;
    return word;
  endfunction

  task automatic check_status_words();
    logic [31:0] value;
    logic [31:0] expected_words[MaxExpects];
    bit seen[MaxExpects];
    int match;

    reg_read(RegStatus, value);
    note(value === {8'd0, 8'd1, 8'(expect_count), 8'd0}, $sformatf(
         "STATUS reads %h after the slot, expected sequence 1, FIFO level %0d and no busy bit",
         value, expect_count));
    for (int e = 0; e < expect_count; e++) begin
      expected_words[e] = status_word(expect_record[e]);
      seen[e] = 1'b0;
    end

    // The order of the words is free, so each must match one expected word not yet seen
    for (int pop = 0; pop < expect_count; pop++) begin
      reg_read(RegStatusPop, value);
      match = -1;
      for (int e = 0; e < expect_count; e++)
      if (!seen[e] && value === expected_words[e] && match < 0) match = e;
      note(match >= 0, $sformatf("status word %h matches no expected word", value));
      if (match >= 0) begin
        seen[match] = 1'b1;
        $display("row %0d: status word %h", expect_entry[match], value);
      end
    end
    for (int e = 0; e < expect_count; e++)
    note(seen[e], $sformatf("row %0d: no status word %h", expect_entry[e], expected_words[e]));
    reg_read(RegStatusPop, value);
    note(value === '0, $sformatf("STATUS_POP reads %h after the last word, expected 0", value));
    reg_read(RegStatus, value);
    note(value === {8'd0, 8'd1, 16'd0}, $sformatf(
         "STATUS reads %h after the FIFO was drained, expected 00010000", value));
  endtask

  task automatic check_irq_status();
    logic [31:0] value;
    logic [31:0] expected;
    expected = '0;
    expected[IrqSlotDone] = 1'b1;
    expected[IrqStatusAvail] = expect_count > 0;
    for (int e = 0; e < expect_count; e++)
    if (expect_record[e][RecStatusLsb+:4] == StFound) begin
      if (expect_record[e][RecUciBit]) expected[IrqUciFound] = 1'b1;
      else if (expect_record[e][RecPbchBit]) expected[IrqPbchFound] = 1'b1;
      else expected[IrqDciFound] = 1'b1;
    end
    reg_read(RegIrqStatus, value);
    note(value === expected, $sformatf("IRQ_STATUS reads %h, expected %h", value, expected));
  endtask

  task automatic test_record();
    string path;
    int al_code;
    int pbch_jobs;
    int uci_jobs;
    bit found;
    logic [39:0] result_base;
    logic [39:0] address;
    logic [255:0] expected;
    logic [255:0] mask;
    logic [31:0] value;
    int waited;
    int index;

    if (!$value$plusargs("cases=%s", path)) begin
      note(0, "no case file given (+cases=FILE)");
      return;
    end
    if (!$value$plusargs("al=%d", al_code)) al_code = 2;
    if (!$value$plusargs("pbch=%d", pbch_jobs)) pbch_jobs = 1;
    if (!$value$plusargs("uci=%d", uci_jobs)) uci_jobs = 1;
    read_case_file(path, al_code, pbch_jobs, uci_jobs, found);
    if (!found) begin
      note(0, $sformatf("%s holds no slot of found jobs: a DCI at AL code %0d, %0d PBCH, %0d UCI",
                        path, al_code, pbch_jobs, uci_jobs));
      return;
    end
    $display("case file %s: slot %s, AL code %0d, A %0d, %0d PBCH jobs, %0d UCI jobs", path,
             slot_id, mem_data[0][18:16], mem_data[0][31:24], pbch_jobs, uci_jobs);
    for (int i = 0; i < reg_count; i++)
    if ((reg_offset[i] == RegPbchJob || reg_offset[i] == RegPbchJob + 12'd4) && reg_value[i][0])
      $display("PBCH job %0d: v %0d, N_ID^cell %0d, first CCE %0d, L_max class %0d, L code %0d",
               reg_offset[i][2], reg_value[i][6:4], reg_value[i][25:16], reg_value[i][14:8],
               reg_value[i][3], reg_value[i][2:1]);
    for (int u = 0; u < uci_jobs; u++)
    $display("UCI job %0d: A %0d, E %0d, first CCE %0d, L code %0d", u, mem_data[1+u][31:24],
             mem_data[1+u][21:8], mem_data[1+u][6:0], mem_data[1+u][33:32]);

    reset_block();
    for (int i = 0; i < pkt_count; i++) send_packet(pkt_half[i], pkt_cce[i], pkt_llrs[i]);
    for (int i = 0; i < reg_count; i++) reg_write(reg_offset[i], reg_value[i]);
    note(reg_count > 0 && reg_offset[reg_count-1] == RegSlotStart,
         "SLOT_START is not the last register write of the slot");
    $display("cycle %0d: slot started", cycle);
    $fflush;

    // Records and slot end
    // A write channel at X never completes a burst, so the wait ends once the control outputs
    // have stayed unknown for UnknownStopCycles instead of running into the watchdog.
    waited = 0;
    while (records_seen < expect_count && waited < max_cycles &&
           unknown_run < 2 * UnknownStopCycles) begin
      @(posedge clk);
      waited++;
    end
    if (unknown_run >= 2 * UnknownStopCycles) begin
      note(0, $sformatf("control outputs unknown since cycle %0d (%b), %0d of %0d records written",
                        unknown_since, controls, records_seen, expect_count));
      finish();
    end
    waited = 0;
    forever begin
      reg_read(RegSlotsDone, value);
      if (value[15:0] != 0 || waited > 4096) break;
      repeat (16) @(posedge clk);
      waited += 16;
    end
    $display("cycle %0d: slot done", cycle);
    note(value[15:0] == 1, $sformatf("CNT_SLOTS_DONE reads %0d, expected 1", value[15:0]));
    repeat (64) @(posedge clk);

    // Counters
    if (has_counts) begin
      for (int i = 0; i < CounterCount; i++) begin
        reg_read(RegCounters + 12'(4 * i), value);
        note(value === 32'(expect_counts[i]), $sformatf(
             "%s at %h reads %0d, the model expects %0d", counter_name(i),
             RegCounters + 12'(4 * i), value, expect_counts[i]));
      end
    end else note(pbch_jobs == 0 && uci_jobs == 0,
                  "the case file gives no counter values for the slot");

    // Records
    // The slot is the first started after reset, so its sequence number is 1 whatever number
    // the model gave it in the case file.
    result_base = reg_address(RegResultAddrLo, RegResultAddrHi);
    result_base[4:0] = '0;
    note(records_seen == expect_count, $sformatf("%0d records written, expected %0d",
                                                 records_seen, expect_count));
    for (int e = 0; e < expect_count; e++) begin
      address = result_base + 40'(32 * expect_entry[e]);
      index = record_at(address);
      if (index < 0) begin
        note(0, $sformatf("row %0d: %s record written to %h", expect_entry[e],
                          index == -1 ? "no" : "more than one", address));
        continue;
      end
      expected = expect_record[e];
      expected[RecSeqLsb+:8] = 8'd1;
      mask = expect_mask[e];
      mask[RecCyclesLsb+:16] = '0;
      mask[RecSeqLsb+:8] = '1;
      note(record_len[index] === 8'd1 && record_beats[index] == 2, $sformatf(
           "row %0d: burst of awlen %h and %0d beats, expected one burst of two beats",
           expect_entry[e], record_len[index], record_beats[index]));
      note(record_attr_ok[index], $sformatf(
           "row %0d: write ID, size, burst type, cache, prot or strobes off the specification",
           expect_entry[e]));
      note((record_data[index] & mask) === (expected & mask), $sformatf(
           "row %0d: record\n  seen     %h\n  expected %h\n  mask     %h", expect_entry[e],
           record_data[index], expected, mask));
      $display("row %0d: record %h, write %0d of %0d", expect_entry[e], record_data[index],
               index + 1, records_seen);
    end
    check_status_words();
    check_irq_status();
    note(unloaded_reads == 0, $sformatf("%0d reads of unloaded addresses", unloaded_reads));
    note(unknown_samples == 0, $sformatf(
         "control outputs unknown in %0d of %0d samples after reset", unknown_samples, samples));
  endtask

  initial begin
    int limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = longint'(limit);
    if ($value$plusargs("progress=%d", limit)) progress_cycles = longint'(limit);
    $display("gate test %s", test_name);
    if (test_name == "reset") test_reset();
    else if (test_name == "record") test_record();
    else note(0, $sformatf("unknown test %s", test_name));
    finish();
  end

endmodule
