package atl_tb_pkg;

  // REGISTER MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegSlotStart = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegStatusPop = 12'h018;
  localparam logic [11:0] RegTableAddrLo = 12'h100;
  localparam logic [11:0] RegTableAddrHi = 12'h104;
  localparam logic [11:0] RegTableCount = 12'h108;
  localparam logic [11:0] RegResultAddrLo = 12'h10C;
  localparam logic [11:0] RegResultAddrHi = 12'h110;
  localparam logic [11:0] RegSlotCfg = 12'h114;
  localparam logic [11:0] RegEscThreshold = 12'h124;  // AL 1, then one word per AL
  localparam logic [11:0] RegBudget = 12'h11C;
  localparam logic [11:0] RegSsLsize = 12'h120;
  localparam logic [11:0] RegRnti = 12'h140;  // plus 4k
  localparam logic [11:0] RegCoresetGeom = 12'h180;  // plus 8c
  localparam logic [11:0] RegCoresetShift = 12'h184;  // plus 8c
  localparam logic [11:0] RegPbchJob = 12'h1A0;  // plus 4p
  localparam logic [11:0] RegPbchFloor = 12'h1A8;
  localparam logic [11:0] RegUciAddrLo = 12'h1AC;
  localparam logic [11:0] RegUciAddrHi = 12'h1B0;
  localparam logic [11:0] RegUciCount = 12'h1B4;
  localparam logic [11:0] RegCounters = 12'h200;

  localparam logic [31:0] IdValue = 32'h4154_4C01;
  localparam int StatusFifoDepth = 128;

  // Counters in address order
  typedef enum int {
    CNT_STREAM_ERR,
    CNT_START_REFUSED,
    CNT_HALF_REFUSED,
    CNT_TABLE_OVERRUN,
    CNT_DESC_ERR,
    CNT_INVALID,
    CNT_LLR_MISSING,
    CNT_RESULT_ERR,
    CNT_FIFO_OVERFLOW,
    CNT_BUDGET,
    CNT_ESCALATED,
    CNT_DCI_FOUND,
    CNT_SLOTS_DONE,
    CNT_PBCH_FOUND,
    CNT_UCI_FOUND
  } counter_e;
  localparam int CounterNum = 15;

  function automatic logic [11:0] counter_addr(counter_e counter);
    return RegCounters + 12'(4 * int'(counter));
  endfunction

  // Interrupt causes
  localparam int IrqSlotDone = 0;
  localparam int IrqDciFound = 1;
  localparam int IrqStatusAvail = 2;
  localparam int IrqStreamErr = 3;
  localparam int IrqTableOverrun = 4;
  localparam int IrqHalfRefused = 5;
  localparam int IrqDescErr = 6;
  localparam int IrqResultErr = 7;
  localparam int IrqFifoOverflow = 8;
  localparam int IrqBudget = 9;
  localparam int IrqPbchFound = 10;
  localparam int IrqUciFound = 11;
  localparam int IrqLast = IrqUciFound;
  localparam logic [31:0] IrqMask = 32'h0000_0FFF;

  // PBCH JOBS
  localparam int PbchNum = 2;
  localparam int PbchRowBase = 64;  // record row of PBCH job 0
  localparam int UciNum = 16;
  localparam int UciRowBase = PbchRowBase + PbchNum;  // record row of UCI job 0
  localparam int RecordRows = UciRowBase + UciNum;
  localparam logic [31:0] PbchFloorReset = 32'h0000_0360;
  localparam logic [31:0] PbchJobMask = 32'h03FF_7F7F;
  localparam logic [7:0] PbchA = 8'd32;

  function automatic bit pbch_row(int row);
    return row >= PbchRowBase && row < UciRowBase;
  endfunction

  function automatic bit uci_row(int row);
    return row >= UciRowBase && row < RecordRows;
  endfunction

  // Entry field of the record and the status word at a record row
  function automatic int row_entry(int row);
    return uci_row(row) ? row - UciRowBase : pbch_row(row) ? row - PbchRowBase : row;
  endfunction

  function automatic logic [31:0] pbch_job(bit enable, int lsize_code, bit lmax64, int phase,
                                           int first_cce, int cell_id);
    logic [31:0] value;
    value = '0;
    value[0] = enable;
    value[2:1] = 2'(lsize_code);
    value[3] = lmax64;
    value[6:4] = 3'(phase);
    value[14:8] = 7'(first_cce);
    value[25:16] = 10'(cell_id);
    return value;
  endfunction

  // Entry outcomes
  localparam logic [3:0] StNotFound = 4'd0;
  localparam logic [3:0] StFound = 4'd1;
  localparam logic [3:0] StSkipped = 4'd2;
  localparam logic [3:0] StBudget = 4'd3;
  localparam logic [3:0] StInvalid = 4'd4;
  localparam logic [3:0] StLlrMissing = 4'd5;
  localparam logic [3:0] StDescError = 4'd6;

  // RECORD FIELDS
  typedef logic [255:0] record_t;

  localparam int RecStatusLsb = 144;
  localparam int RecRntiIdxLsb = 148;
  localparam int RecEscalatedBit = 151;
  localparam int RecLsizeLsb = 152;
  localparam int RecEntryLsb = 154;
  localparam int RecMetricLsb = 160;
  localparam int RecCyclesLsb = 176;
  localparam int RecALsb = 192;
  localparam int RecSeqLsb = 208;
  localparam int RecRntiLsb = 224;
  localparam int RecPbchBit = 140;
  localparam int RecUciBit = 141;
  localparam int RecLlrSumHiLsb = 216;
  localparam int RecLlrSumLsb = 240;

  localparam record_t RecCyclesMask = record_t'(16'hFFFF) << RecCyclesLsb;
  localparam record_t RecSeqMask = record_t'(8'hFF) << RecSeqLsb;
  localparam record_t RecAMask = record_t'(8'hFF) << RecALsb;
  localparam record_t RecLsizeMask = record_t'(2'b11) << RecLsizeLsb;
  localparam record_t RecEscalatedMask = record_t'(1'b1) << RecEscalatedBit;

  function automatic logic [3:0] rec_status(record_t record);
    return record[RecStatusLsb+:4];
  endfunction

  function automatic logic [2:0] rec_rnti_idx(record_t record);
    return record[RecRntiIdxLsb+:3];
  endfunction

  function automatic logic [5:0] rec_entry(record_t record);
    return record[RecEntryLsb+:6];
  endfunction

  function automatic bit rec_pbch(record_t record);
    return record[RecPbchBit];
  endfunction

  function automatic bit rec_uci(record_t record);
    return record[RecUciBit];
  endfunction

  function automatic logic [15:0] rec_llr_sum(record_t record);
    return record[RecLlrSumLsb+:16];
  endfunction

  function automatic logic [17:0] rec_uci_llr_sum(record_t record);
    return {record[RecLlrSumHiLsb+:2], record[RecLlrSumLsb+:16]};
  endfunction

  function automatic logic [7:0] rec_seq(record_t record);
    return record[RecSeqLsb+:8];
  endfunction

  // Record of an entry that was never decoded, every other field zero
  function automatic record_t plain_record(logic [3:0] status, int entry, logic [7:0] a,
                                           logic [7:0] seq);
    record_t record;
    record = '0;
    record[RecStatusLsb+:4] = status;
    record[RecEntryLsb+:6] = 6'(entry);
    record[RecALsb+:8] = a;
    record[RecSeqLsb+:8] = seq;
    return record;
  endfunction

  // DESCRIPTORS
  typedef struct packed {
    logic [1:0]  coreset;
    logic [6:0]  first_cce;
    logic [2:0]  al;
    logic [7:0]  a;
    logic [30:0] c_init;
    logic [7:0]  rnti_mask;
    logic [3:0]  ss;
  } desc_fields_t;

  function automatic logic [127:0] pack_desc(desc_fields_t desc);
    logic [127:0] beat;
    beat = '0;
    beat[1:0] = desc.coreset;
    beat[14:8] = desc.first_cce;
    beat[18:16] = desc.al;
    beat[31:24] = desc.a;
    beat[62:32] = desc.c_init;
    beat[71:64] = desc.rnti_mask;
    beat[75:72] = desc.ss;
    return beat;
  endfunction

  function automatic desc_fields_t unpack_desc(logic [127:0] beat);
    desc_fields_t desc;
    desc.coreset = beat[1:0];
    desc.first_cce = beat[14:8];
    desc.al = beat[18:16];
    desc.a = beat[31:24];
    desc.c_init = beat[62:32];
    desc.rnti_mask = beat[71:64];
    desc.ss = beat[75:72];
    return desc;
  endfunction

  // UCI descriptors
  typedef struct packed {
    logic [6:0]  first_cce;
    logic [13:0] e;
    logic [7:0]  a;
    logic [1:0]  lsize;
  } uci_desc_t;

  function automatic logic [127:0] pack_uci_desc(uci_desc_t desc);
    logic [127:0] beat;
    beat = '0;
    beat[6:0] = desc.first_cce;
    beat[21:8] = desc.e;
    beat[31:24] = desc.a;
    beat[33:32] = desc.lsize;
    return beat;
  endfunction

  function automatic uci_desc_t unpack_uci_desc(logic [127:0] beat);
    uci_desc_t desc;
    desc.first_cce = beat[6:0];
    desc.e = beat[21:8];
    desc.a = beat[31:24];
    desc.lsize = beat[33:32];
    return desc;
  endfunction

  function automatic logic [31:0] coreset_geom(int base, int count, int duration, int bundle,
                                               bit interleaved, int r);
    logic [31:0] value;
    value = '0;
    value[6:0] = 7'(base);
    value[15:8] = 8'(count);
    value[17:16] = 2'(duration);
    value[22:20] = 3'(bundle);
    value[24] = interleaved;
    value[30:28] = 3'(r);
    return value;
  endfunction

  // STREAM PACKETS
  typedef enum int {
    PKT_GOOD,
    PKT_EARLY_LAST,
    PKT_NO_LAST,
    PKT_BAD_KEEP,
    PKT_USER_CHANGE
  } pkt_kind_e;

  localparam int LlrsPerCce = 108;
  typedef logic [LlrsPerCce*8-1:0] cce_llrs_t;  // LLR i in bits 8i+7:8i

  // Q-CHANNEL
  typedef enum int {
    Q_NONE,
    Q_ACCEPTED,
    Q_DENIED
  } q_outcome_e;

  // CASE FILES
  typedef struct {
    bit half;
    int cce;
    cce_llrs_t llrs;
  } case_pkt_t;

  typedef struct {
    logic [39:0]  addr;
    logic [127:0] data;
  } case_mem_t;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] value;
  } case_reg_t;

  typedef struct {
    int entry;
    record_t record;
    record_t mask;
  } case_expect_t;

  class slot_case;
    string id;
    case_pkt_t pkts[$];
    case_mem_t mems[$];
    case_reg_t regs[$];
    case_expect_t expects[$];
    logic [39:0] read_errors[$];  // descriptor beats answered with SLVERR
    string energy_set;  // measurement set of an energy slot, empty otherwise
    int energy_candidate;
    int energy_escalate;  // escalation predicted by the model
    int counts[CounterNum];  // counter increments predicted by the model for the slot alone
    bit has_counts;
    logic [31:0] irq_status;  // IRQ_STATUS predicted by the model after the slot alone
    bit has_irq;

    // Last value written to a register offset, or the default
    function automatic logic [31:0] reg_value(logic [11:0] offset, logic [31:0] default_value);
      logic [31:0] value;
      value = default_value;
      foreach (regs[i]) if (regs[i].offset == offset) value = regs[i].value;
      return value;
    endfunction

    function automatic logic [39:0] table_addr();
      return {reg_value(RegTableAddrHi, 0) [7:0], reg_value(RegTableAddrLo, 0)};
    endfunction

    function automatic logic [39:0] uci_addr();
      return {reg_value(RegUciAddrHi, 0) [7:0], reg_value(RegUciAddrLo, 0)};
    endfunction

    function automatic int uci_count();
      return int'(reg_value(RegUciCount, 0) [7:0]);
    endfunction

    function automatic logic [39:0] result_addr();
      return {reg_value(RegResultAddrHi, 0) [7:0], reg_value(RegResultAddrLo, 0)};
    endfunction

    function automatic bit half();
      return reg_value(RegSlotCfg, 0) [0];
    endfunction

    function automatic bit find_mem(logic [39:0] addr, output logic [127:0] data);
      foreach (mems[i]) begin
        if (mems[i].addr == addr) begin
          data = mems[i].data;
          return 1;
        end
      end
      data = '0;
      return 0;
    endfunction

    // Move the slot to another LLR half and another memory window. Neither changes a result.
    function automatic void relocate(bit new_half, logic [39:0] offset);
      logic [39:0] table_base;
      logic [39:0] result_base;
      logic [39:0] uci_base;
      table_base  = table_addr() + offset;
      result_base = result_addr() + offset;
      uci_base = uci_addr() + offset;
      foreach (pkts[i]) pkts[i].half = new_half;
      foreach (mems[i]) mems[i].addr = mems[i].addr + offset;
      foreach (read_errors[i]) read_errors[i] = read_errors[i] + offset;
      foreach (regs[i]) begin
        case (regs[i].offset)
          RegTableAddrLo: regs[i].value = table_base[31:0];
          RegTableAddrHi: regs[i].value = {24'd0, table_base[39:32]};
          RegResultAddrLo: regs[i].value = result_base[31:0];
          RegResultAddrHi: regs[i].value = {24'd0, result_base[39:32]};
          RegUciAddrLo: regs[i].value = uci_base[31:0];
          RegUciAddrHi: regs[i].value = {24'd0, uci_base[39:32]};
          RegSlotCfg: regs[i].value[0] = new_half;
          default: ;
        endcase
      end
    endfunction
  endclass

  // Reads every block of a top-level case file. Returns -1 when the file cannot be read.
  function automatic int read_case_file(string path, ref slot_case cases[$]);
    int fd;
    int code;
    int value;
    string token;
    string line;
    slot_case current;
    case_pkt_t pkt;
    case_mem_t mem;
    case_reg_t register;
    case_expect_t expected;

    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    current = null;
    forever begin
      code = $fscanf(fd, "%s", token);
      if (code != 1) break;
      if (token.len() > 0 && token[0] == "#") begin
        code = $fgets(line, fd);
        continue;
      end
      case (token)
        "slot": begin
          current = new;
          code = $fscanf(fd, "%s", current.id);
        end
        "pkt": begin
          code = $fscanf(fd, "%d %d", value, pkt.cce);
          pkt.half = value[0];
          for (int i = 0; i < LlrsPerCce; i++) begin
            code = $fscanf(fd, "%d", value);
            pkt.llrs[8*i+:8] = value[7:0];
          end
          if (current != null) current.pkts.push_back(pkt);
        end
        "mem": begin
          code = $fscanf(fd, "%h %h", mem.addr, mem.data);
          if (current != null) current.mems.push_back(mem);
        end
        "reg": begin
          code = $fscanf(fd, "%h %h", register.offset, register.value);
          if (current != null) current.regs.push_back(register);
        end
        "rderr": begin
          logic [39:0] addr;
          code = $fscanf(fd, "%h", addr);
          if (current != null) current.read_errors.push_back(addr);
        end
        "expect": begin
          code = $fscanf(fd, "%d %h %h", expected.entry, expected.record, expected.mask);
          if (current != null) current.expects.push_back(expected);
        end
        "counters": begin
          int parsed;
          int counts[CounterNum];
          parsed = 0;
          for (int i = 0; i < CounterNum; i++) parsed += $fscanf(fd, "%d", counts[i]);
          if (parsed != CounterNum) begin
            $display("case file %s: counters line with %0d values", path, parsed);
            $fclose(fd);
            return -1;
          end
          if (current != null) begin
            current.counts = counts;
            current.has_counts = 1'b1;
          end
        end
        "irq": begin
          logic [31:0] causes;
          code = $fscanf(fd, "%h", causes);
          if (current != null) begin
            current.irq_status = causes;
            current.has_irq = 1'b1;
          end
        end
        "energy": begin
          if (current != null) begin
            code = $fscanf(fd, "%s %d %d", current.energy_set, current.energy_candidate,
                           current.energy_escalate);
          end
        end
        "end": begin
          if (current != null) cases.push_back(current);
          current = null;
        end
        default: begin
          $display("case file %s: unknown token '%s'", path, token);
          $fclose(fd);
          return -1;
        end
      endcase
    end
    $fclose(fd);
    return cases.size();
  endfunction

endpackage
