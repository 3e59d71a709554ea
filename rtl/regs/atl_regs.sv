// APB register file, slot contexts, counters and interrupt causes.
module atl_regs
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_apb_if.completer apb,
    atl_slot_if.regs     slot,
    atl_evt_if.regs      evt,
    atl_stat_if.regs     stat,

    input  logic core_busy,
    input  logic stopped,  // Q-channel stopped, accesses wait
    output logic policy_deny,
    output logic start_waiting,  // a slot start waits for the scheduler
    output logic irq
);

  // REGISTER MAP
  localparam logic [31:0] IdValue = 32'h41544C01;

  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrSlotStart = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrStatusPop = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrNsFirst = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrNsLast = 12'h134;
  localparam logic [ApbAddrWidth-1:0] AddrNsGap = 12'h118;  // not mapped
  localparam logic [ApbAddrWidth-1:0] AddrRntiBase = 12'h140;  // 0x140 to 0x15C
  localparam logic [ApbAddrWidth-1:0] AddrCoresetBase = 12'h180;  // 0x180 to 0x19C
  localparam logic [ApbAddrWidth-1:0] AddrPbchFirst = 12'h1A0;
  localparam logic [ApbAddrWidth-1:0] AddrUciLast = 12'h1B4;  // NS_UCI_COUNT
  localparam logic [ApbAddrWidth-1:0] AddrCounterFirst = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrCounterLast = 12'h238;

  // Next-slot words in address order, then the RNTI, CORESET, PBCH and UCI words
  localparam int unsigned NsTableLo = 0;
  localparam int unsigned NsTableHi = 1;
  localparam int unsigned NsTableCount = 2;
  localparam int unsigned NsResultLo = 3;
  localparam int unsigned NsResultHi = 4;
  localparam int unsigned NsSlotCfg = 5;
  localparam int unsigned NsGap = 6;
  localparam int unsigned NsBudget = 7;
  localparam int unsigned NsSsLsize = 8;
  localparam int unsigned NsEscThreshold = 9;  // one word per AL
  localparam int unsigned NsRnti = NsEscThreshold + AlNum;
  localparam int unsigned NsCoreset = NsRnti + RntiNum;
  localparam int unsigned NsPbchJob = NsCoreset + 2 * CoresetNum;  // one word per PBCH job
  localparam int unsigned NsPbchFloor = NsPbchJob + PbchNum;
  localparam int unsigned NsUciAddrLo = NsPbchFloor + 1;
  localparam int unsigned NsUciAddrHi = NsUciAddrLo + 1;
  localparam int unsigned NsUciCount = NsUciAddrHi + 1;
  localparam int unsigned NsWords = NsUciCount + 1;
  localparam int unsigned NsIdxWidth = $clog2(NsWords);

  localparam int unsigned CounterNum = 15;
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned CntIdxWidth = 4;
  localparam int unsigned CntStreamErr = 0;
  localparam int unsigned CntStartRefused = 1;
  localparam int unsigned CntHalfRefused = 2;
  localparam int unsigned CntTableOverrun = 3;
  localparam int unsigned CntDescErr = 4;
  localparam int unsigned CntInvalid = 5;
  localparam int unsigned CntLlrMissing = 6;
  localparam int unsigned CntResultErr = 7;
  localparam int unsigned CntFifoOverflow = 8;
  localparam int unsigned CntBudget = 9;
  localparam int unsigned CntEscalated = 10;
  localparam int unsigned CntDciFound = 11;
  localparam int unsigned CntSlotsDone = 12;
  localparam int unsigned CntPbchFound = 13;
  localparam int unsigned CntUciFound = 14;

  // Counters moved only by APB accesses, which take a registered reset
  localparam logic [CounterNum-1:0] CounterLateReset =
      CounterNum'((1 << CntStartRefused) | (1 << CntHalfRefused) | (1 << CntTableOverrun));

  localparam logic [7:0] TableCountMax = 8'(CandMax);
  localparam logic [7:0] UciCountMax = 8'(UciNum);

  // PBCH job word fields
  localparam int unsigned PbchEnableBit = 0;
  localparam int unsigned PbchLsizeLsb = 1;
  localparam int unsigned PbchLmaxBit = 3;
  localparam int unsigned PbchPhaseLsb = 4;
  localparam int unsigned PbchCceLsb = 8;
  localparam int unsigned PbchCellLsb = 16;
  localparam logic [31:0] PbchJobMask = 32'h03FF_7F7F;
  localparam logic [31:0] PbchFloorMask = 32'h0000_FFFF;
  localparam logic [31:0] PbchFloorInit = 32'(PbchFloorReset);

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_SLOT_START,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_STATUS_POP,
    SEL_NS,
    SEL_COUNTER
  } sel_e;

  typedef struct packed {
    sel_e kind;
    logic [NsIdxWidth-1:0] ns_idx;
    logic [CntIdxWidth-1:0] cnt_idx;
  } decode_t;

  // Writable bits of each next-slot word
  function automatic logic [31:0] ns_mask(int unsigned idx);
    logic [31:0] mask;

    // One return at the end, because Verilator does not count a branch that only returns
    if (idx == NsTableLo || idx == NsResultLo || idx == NsSsLsize) mask = 32'hFFFF_FFFF;
    else if (idx == NsTableHi || idx == NsResultHi || idx == NsTableCount) mask = 32'h0000_00FF;
    else if (idx == NsUciAddrLo) mask = 32'hFFFF_FFFF;
    else if (idx == NsUciAddrHi || idx == NsUciCount) mask = 32'h0000_00FF;
    else if (idx == NsSlotCfg) mask = 32'h0000_0007;
    else if (idx == NsGap) mask = 32'h0000_0000;
    else if (idx == NsBudget) mask = 32'h00FF_FFFF;
    else if (idx < NsRnti) mask = 32'hFFFF_FFFF;
    else if (idx < NsCoreset) mask = 32'h0F00_FFFF;
    else if (idx >= NsPbchFloor) mask = PbchFloorMask;
    else if (idx >= NsPbchJob) mask = PbchJobMask;
    else if (((idx - NsCoreset) & 1) == 0) mask = 32'h7173_FF7F;
    else mask = 32'h0000_01FF;
    return mask;
  endfunction

  function automatic logic [31:0] ns_init(int unsigned idx);
    return idx == NsPbchFloor ? PbchFloorInit : '0;
  endfunction

  // Reset copy of each next-slot word
  localparam int unsigned NsResetNum = 4;

  function automatic int unsigned ns_group(int unsigned idx);
    return idx * NsResetNum / NsWords;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [ApbDataWidth/8-1:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < ApbDataWidth / 8; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic decode_t decode(logic [ApbAddrWidth-1:0] addr);
    decode_t result;

    result = '{kind: SEL_NONE, ns_idx: '0, cnt_idx: '0};

    case (addr)
      AddrId: result.kind = SEL_ID;
      AddrCtrl: result.kind = SEL_CTRL;
      AddrStatus: result.kind = SEL_STATUS;
      AddrSlotStart: result.kind = SEL_SLOT_START;
      AddrIrqStatus: result.kind = SEL_IRQ_STATUS;
      AddrIrqEnable: result.kind = SEL_IRQ_ENABLE;
      AddrStatusPop: result.kind = SEL_STATUS_POP;
      default: ;
    endcase

    // Both ranges start on a 64-byte boundary, so the word index is addr[5:2].
    if (addr >= AddrNsFirst && addr <= AddrNsLast && addr != AddrNsGap) begin
      result.kind   = SEL_NS;
      result.ns_idx = NsIdxWidth'(addr[5:2]);
    end
    if (addr[ApbAddrWidth-1:5] == AddrRntiBase[ApbAddrWidth-1:5]) begin
      result.kind   = SEL_NS;
      result.ns_idx = NsIdxWidth'(NsRnti) + NsIdxWidth'(addr[4:2]);
    end
    if (addr[ApbAddrWidth-1:5] == AddrCoresetBase[ApbAddrWidth-1:5]) begin
      result.kind   = SEL_NS;
      result.ns_idx = NsIdxWidth'(NsCoreset) + NsIdxWidth'(addr[4:2]);
    end
    // The PBCH and UCI words run on from a 32-byte boundary, so the word index is addr[4:2].
    if (addr >= AddrPbchFirst && addr <= AddrUciLast) begin
      result.kind   = SEL_NS;
      result.ns_idx = NsIdxWidth'(NsPbchJob) + NsIdxWidth'(addr[4:2]);
    end
    if (addr >= AddrCounterFirst && addr <= AddrCounterLast) begin
      result.kind = SEL_COUNTER;
      result.cnt_idx = CntIdxWidth'(addr[5:2]);
    end
    if (addr[1:0] != 2'b00) result = '{kind: SEL_NONE, ns_idx: '0, cnt_idx: '0};
    return result;
  endfunction

  // Word addresses of the next-slot words and counters
  function automatic logic [ApbAddrWidth-1:0] ns_addr(int unsigned idx);
    logic [ApbAddrWidth-1:0] addr;

    if (idx >= NsPbchJob) addr = AddrPbchFirst + ApbAddrWidth'(4 * (idx - NsPbchJob));
    else if (idx >= NsCoreset) addr = AddrCoresetBase + ApbAddrWidth'(4 * (idx - NsCoreset));
    else if (idx >= NsRnti) addr = AddrRntiBase + ApbAddrWidth'(4 * (idx - NsRnti));
    else addr = AddrNsFirst + ApbAddrWidth'(4 * idx);
    return addr;
  endfunction

  function automatic logic [ApbAddrWidth-1:0] counter_addr(int unsigned idx);
    return AddrCounterFirst + ApbAddrWidth'(4 * idx);
  endfunction

  // STATE
  logic alive;  // low in reset and in the first cycle after it
  logic ready;
  decode_t decode_q;
  logic error_q;  // the coming access phase answers with pslverr
  logic [ApbDataWidth-1:0] rdata_q;
  logic pop_valid_q;
  logic ctrl_q;
  logic [CauseNum-1:0] irq_status_q;
  logic [CauseNum-1:0] irq_enable_q;
  logic irq_q;
  logic [31:0] ns_q[NsWords];
  logic [CounterWidth-1:0] counter_q[CounterNum];
  slot_ctx_t [CtxNum-1:0] ctx_q;
  logic [CtxNum-1:0] start_pending_q;
  logic [CtxNum-1:0] start_shown;
  logic start_older_q;  // context of the first of two waiting starts
  logic [SeqWidth-1:0] seq_q;
  logic [StatusLevelWidth-1:0] level_q;
  logic pop_q;
  logic [NsResetNum-1:0] ns_rst_n;
  logic counter_rst_n;

  // APB ADDRESS PHASE
  decode_t decode_now;
  logic [ApbDataWidth-1:0] rdata_now;
  logic [ApbDataWidth-1:0] pop_word;
  logic [ApbDataWidth-1:0] status_reg;

  assign decode_now = decode(apb.paddr);

  always_comb begin
    pop_word = '0;
    if (!stat.empty) begin
      pop_word[31] = 1'b1;
      pop_word[23:16] = stat.data.seq;
      pop_word[14] = stat.data.uci;
      pop_word[13] = stat.data.pbch;
      pop_word[12:10] = stat.data.rnti_idx;
      pop_word[9:6] = stat.data.status;
      pop_word[5:0] = stat.data.entry;
    end
  end

  always_comb begin
    status_reg = '0;
    status_reg[1:0] = slot.ctx_busy;
    status_reg[3:2] = slot.half_sealed;
    status_reg[4] = core_busy;
    status_reg[15:8] = stat.level;
    status_reg[23:16] = seq_q;
  end

  // The read data takes a flat compare of paddr with every word address and one AND-OR of
  // the registers, because the decoded word index and its adder left the setup phase short
  // after layout. decode() still names the register for the access phase and the error.
  logic hit_id;
  logic hit_ctrl;
  logic hit_status;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_status_pop;
  logic [NsWords-1:0] hit_ns;
  logic [CounterNum-1:0] hit_counter;

  assign hit_id = apb.paddr == AddrId;
  assign hit_ctrl = apb.paddr == AddrCtrl;
  assign hit_status = apb.paddr == AddrStatus;
  assign hit_irq_status = apb.paddr == AddrIrqStatus;
  assign hit_irq_enable = apb.paddr == AddrIrqEnable;
  assign hit_status_pop = apb.paddr == AddrStatusPop;

  always_comb begin
    for (int i = 0; i < NsWords; i++) hit_ns[i] = i != NsGap && apb.paddr == ns_addr(i);
    for (int i = 0; i < CounterNum; i++) hit_counter[i] = apb.paddr == counter_addr(i);
  end

  // A word on a registered reset reads as its reset value while its reset copy is low, because
  // after a reset of one edge it still holds its old value in the first cycle after reset, and
  // an access may take its read data in that cycle.
  always_comb begin
    rdata_now = {ApbDataWidth{hit_id}} & IdValue;
    rdata_now |= {ApbDataWidth{hit_ctrl}} & 32'(ctrl_q);
    rdata_now |= {ApbDataWidth{hit_status}} & status_reg;
    rdata_now |= {ApbDataWidth{hit_irq_status}} & 32'(irq_status_q);
    rdata_now |= {ApbDataWidth{hit_irq_enable}} & 32'(irq_enable_q);
    rdata_now |= {ApbDataWidth{hit_status_pop}} & pop_word;
    for (int i = 0; i < NsWords; i++) begin
      rdata_now |= {ApbDataWidth{hit_ns[i] && ns_rst_n[ns_group(i)]}} & ns_q[i];
      rdata_now |= {ApbDataWidth{hit_ns[i] && !ns_rst_n[ns_group(i)]}} & ns_init(i);
    end
    for (int i = 0; i < CounterNum; i++) begin
      rdata_now |= {ApbDataWidth{hit_counter[i] && (counter_rst_n || !CounterLateReset[i])}} &
          32'(counter_q[i]);
    end
  end

  // An access waits while the Q-channel is stopped, because the controller may stop the clock
  // there before the access is performed.
  assign ready = alive && !stopped;

  // alive is a register of rst_n like the reset copies below. The keep stops synthesis from
  // merging them, so pready and the access enables do not wait for their reset trees.
  (* keep *)
  always_ff @(posedge clk) alive <= rst_n;

  // Read data and decode are taken in every selected cycle, so the access phase answers
  // from flops even when it follows reset or a held pready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q <= '{kind: SEL_NONE, ns_idx: '0, cnt_idx: '0};
      error_q <= 1'b0;
      rdata_q <= '0;
      pop_valid_q <= 1'b0;
    end else begin
      error_q <= apb.psel && !(apb.penable && ready) && decode_now.kind == SEL_NONE;
      if (apb.psel) begin
        decode_q <= decode_now;
        rdata_q <= rdata_now;
        pop_valid_q <= !stat.empty;
      end
    end
  end

  // APB ACCESS PHASE
  logic access;
  logic write;
  logic read;
  logic [31:0] write_mask;

  // Gate with the reset input too, so a transfer that meets the edge that starts reset has no
  // effect.
  assign access = apb.psel && apb.penable && ready && rst_n;
  assign write = access && apb.pwrite;
  assign read = access && !apb.pwrite;
  assign write_mask = strobe_mask(apb.pstrb);

  // The ready and the error response come from flops with no path from rst_n or an APB
  // input. A path from a block input to a block output would leave too little time for both
  // its setup and its hold at the block boundary. The error flop is loaded in the setup phase
  // and in every access phase that waits, and it is shown only with pready, so it is high in
  // the access phase that completes and low while the access waits.
  assign apb.pready = ready;
  assign apb.prdata = rdata_q;
  assign apb.pslverr = error_q && ready;

  // pprot is ignored, and the FIFO word is read field by field.
  logic inputs_unused;
  assign inputs_unused = ^{apb.pprot, stat.data};

  assign stat.pop = read && decode_q.kind == SEL_STATUS_POP && pop_valid_q;

  // SLOT START
  logic start_request;
  logic [CtxNum-1:0] ctx_released;
  logic [CtxNum-1:0] ctx_taken;
  logic [1:0] half_released;
  logic [1:0] half_taken;
  logic start_half;
  logic half_refused;
  logic ctx_refused;
  logic start_accept;
  logic start_ctx;
  logic count_truncated;
  logic [7:0] table_count;
  logic [7:0] uci_count;
  slot_ctx_t ctx_next;

  assign start_request = write && decode_q.kind == SEL_SLOT_START && apb.pstrb[0] && apb.pwdata[0];
  assign start_half = ns_q[NsSlotCfg][0];
  assign table_count = ns_q[NsTableCount][7:0];
  assign uci_count = ns_q[NsUciCount][7:0];

  // A release in this cycle frees its context and half for the start. A start still waiting
  // for the scheduler holds its context and half.
  always_comb begin
    ctx_released = '0;
    half_released = '0;
    ctx_taken = slot.ctx_busy;
    half_taken = slot.half_sealed;
    if (slot.release_valid) begin
      ctx_released[slot.release_ctx] = 1'b1;
      half_released[ctx_q[slot.release_ctx].half] = 1'b1;
    end
    ctx_taken  = ctx_taken & ~ctx_released;
    half_taken = half_taken & ~half_released;
    for (int c = 0; c < CtxNum; c++) begin
      if (start_pending_q[c]) begin
        ctx_taken[c] = 1'b1;
        half_taken[ctx_q[c].half] = 1'b1;
      end
    end
  end

  assign half_refused = start_request && half_taken[start_half];
  assign ctx_refused = start_request && !half_taken[start_half] && (&ctx_taken);
  assign start_accept = start_request && !half_taken[start_half] && !(&ctx_taken);
  assign start_ctx = ctx_taken[0];

  // One overrun per start, also when both counts are truncated
  assign count_truncated = start_accept && (table_count > TableCountMax || uci_count > UciCountMax);

  always_comb begin
    ctx_next.table_addr  = {ns_q[NsTableHi][7:0], ns_q[NsTableLo][31:4], 4'b0000};
    ctx_next.table_count = (table_count > TableCountMax) ? 7'(CandMax) : table_count[6:0];
    ctx_next.result_addr = {ns_q[NsResultHi][7:0], ns_q[NsResultLo][31:5], 5'b00000};
    for (int c = 0; c < CoresetNum; c++) begin
      ctx_next.coreset[c].store_base = ns_q[NsCoreset+2*c][6:0];
      ctx_next.coreset[c].cce_count = ns_q[NsCoreset+2*c][15:8];
      ctx_next.coreset[c].duration = ns_q[NsCoreset+2*c][17:16];
      ctx_next.coreset[c].bundle = ns_q[NsCoreset+2*c][22:20];
      ctx_next.coreset[c].interleaved = ns_q[NsCoreset+2*c][24];
      ctx_next.coreset[c].r = ns_q[NsCoreset+2*c][30:28];
      ctx_next.coreset[c].shift = ns_q[NsCoreset+2*c+1][8:0];
    end
    for (int k = 0; k < RntiNum; k++) begin
      ctx_next.rnti[k] = ns_q[NsRnti+k][15:0];
      ctx_next.expected[k] = ns_q[NsRnti+k][27:24];
    end
    for (int s = 0; s < SsNum; s++) begin
      ctx_next.ss_lsize[s] = lsize_e'(ns_q[NsSsLsize][2*s+:2]);
    end
    for (int a = 0; a < AlNum; a++) begin
      ctx_next.esc_threshold[a] = ns_q[NsEscThreshold+a][15:0];
      ctx_next.esc_threshold_l4[a] = ns_q[NsEscThreshold+a][31:16];
    end
    ctx_next.esc_enable = ns_q[NsSlotCfg][2];
    ctx_next.et_enable = ns_q[NsSlotCfg][1];
    ctx_next.budget = ns_q[NsBudget][BudgetWidth-1:0];
    for (int p = 0; p < PbchNum; p++) begin
      ctx_next.pbch[p].enable = ns_q[NsPbchJob+p][PbchEnableBit];
      ctx_next.pbch[p].lsize = lsize_e'(ns_q[NsPbchJob+p][PbchLsizeLsb+:2]);
      ctx_next.pbch[p].lmax64 = ns_q[NsPbchJob+p][PbchLmaxBit];
      ctx_next.pbch[p].phase = ns_q[NsPbchJob+p][PbchPhaseLsb+:3];
      ctx_next.pbch[p].first_cce = ns_q[NsPbchJob+p][PbchCceLsb+:CceWidth];
      ctx_next.pbch[p].cell_id = ns_q[NsPbchJob+p][PbchCellLsb+:CellIdWidth];
    end
    ctx_next.pbch_floor = ns_q[NsPbchFloor][PbchFloorWidth-1:0];
    ctx_next.uci_addr = {ns_q[NsUciAddrHi][7:0], ns_q[NsUciAddrLo][31:4], 4'b0000};
    ctx_next.uci_count = (uci_count > UciCountMax) ? UciCountWidth'(UciNum) :
        uci_count[UciCountWidth-1:0];
    ctx_next.half = start_half;
    ctx_next.seq = seq_q + 1'b1;
  end

  // The start is held until the scheduler shows its context busy, so it never depends on the
  // scheduler clock running in any given cycle. The older of two waiting starts goes first.
  logic [CtxNum-1:0] start_taken;
  logic [CtxNum-1:0] start_pending_next;

  always_comb begin
    start_taken = '0;
    for (int c = 0; c < CtxNum; c++) begin
      start_taken[c] = slot.ctx_busy[c] && !(slot.release_valid && slot.release_ctx == 1'(c));
    end
    start_pending_next = start_pending_q & ~start_taken;
    if (start_accept) start_pending_next[start_ctx] = 1'b1;
  end

  // The power unit joins the waiting flag into clock enables whose hold and setup leave it a
  // narrow window, so the flag leaves from a flop of its own, loaded from the next pending set.
  logic start_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending_q <= '0;
      start_waiting_q <= 1'b0;
      start_older_q <= 1'b0;
      seq_q <= '0;
    end else begin
      start_pending_q <= start_pending_next;
      start_waiting_q <= start_pending_next != '0;
      if (start_pending_next != '1) start_older_q <= start_pending_next[1];
      if (start_accept) seq_q <= seq_q + 1'b1;
    end
  end

  // The contexts take their reset from one registered copy of rst_n each, because rst_n comes
  // late in the period and has no time left for a buffer tree to some 1,400 flops. They clear
  // one edge later than the rest of the unit, before any start can be accepted. The keep holds
  // the copies apart.
  logic [CtxNum-1:0] ctx_rst_n;

  for (genvar c = 0; c < CtxNum; c++) begin : g_ctx_reset
    (* keep *)
    always_ff @(posedge clk) ctx_rst_n[c] <= rst_n;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CtxNum; c++) begin
      if (!ctx_rst_n[c]) ctx_q[c] <= '0;
      else if (start_accept && start_ctx == 1'(c)) ctx_q[c] <= ctx_next;
    end
  end

  assign start_shown = start_pending_q & ~slot.ctx_busy;
  assign slot.start = start_shown != '0;
  assign slot.start_ctx = start_shown == '1 ? start_older_q : start_shown[1];
  assign slot.start_half = ctx_q[slot.start_ctx].half;
  assign slot.ctx = ctx_q;

  // NEXT-SLOT REGISTERS
  // The next-slot words take their reset from four registered copies of rst_n for the same
  // reason as the contexts, and clear at the same edge. They are written without rst_n. A write
  // at the edge that starts reset is cleared at the next edge and is never read in between,
  // because the read select shows the reset value and no start is accepted there.
  logic ns_write;

  assign ns_write = apb.psel && apb.penable && ready && apb.pwrite && decode_q.kind == SEL_NS;

  for (genvar g = 0; g < NsResetNum; g++) begin : g_ns_reset
    (* keep *)
    always_ff @(posedge clk) ns_rst_n[g] <= rst_n;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NsWords; i++) begin
      if (!ns_rst_n[ns_group(i)]) ns_q[i] <= ns_init(i);
      else if (ns_write && decode_q.ns_idx == NsIdxWidth'(i)) begin
        ns_q[i] <= ((ns_q[i] & ~write_mask) | (apb.pwdata & write_mask)) & ns_mask(i);
      end
    end
  end

  // CONTROL AND INTERRUPTS
  logic [CauseNum-1:0] cause_set;
  logic [CauseNum-1:0] irq_clear;
  logic [CauseNum-1:0] irq_status_next;
  logic [CauseNum-1:0] irq_enable_next;
  logic status_pushed;

  // The FIFO level gives the pushes of the last cycle once our own pop is taken out.
  assign status_pushed = stat.level != level_q - StatusLevelWidth'(pop_q);

  always_comb begin
    cause_set = '0;
    cause_set[CAUSE_SLOT_DONE] = evt.slot_done;
    cause_set[CAUSE_DCI_FOUND] = evt.dci_found;
    cause_set[CAUSE_STATUS_AVAIL] = status_pushed;
    cause_set[CAUSE_STREAM_ERR] = evt.stream_err;
    cause_set[CAUSE_TABLE_OVERRUN] = ctx_refused || count_truncated;
    cause_set[CAUSE_HALF_REFUSED] = half_refused;
    cause_set[CAUSE_DESC_ERR] = evt.desc_err;
    cause_set[CAUSE_RESULT_ERR] = evt.result_err;
    cause_set[CAUSE_FIFO_OVERFLOW] = evt.fifo_overflow;
    cause_set[CAUSE_BUDGET] = |evt.budget;
    cause_set[CAUSE_PBCH_FOUND] = evt.pbch_found;
    cause_set[CAUSE_UCI_FOUND] = evt.uci_found;
  end

  assign irq_clear = (write && decode_q.kind == SEL_IRQ_STATUS) ?
      CauseNum'(apb.pwdata & write_mask) : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | cause_set;
  assign irq_enable_next = (write && decode_q.kind == SEL_IRQ_ENABLE) ?
      CauseNum'((32'(irq_enable_q) & ~write_mask) | (apb.pwdata & write_mask)) : irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      level_q <= '0;
      pop_q <= 1'b0;
    end else begin
      if (write && decode_q.kind == SEL_CTRL && apb.pstrb[0]) ctrl_q <= apb.pwdata[0];
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_next & irq_enable_next);
      level_q <= stat.level;
      pop_q <= stat.pop;
    end
  end

  assign policy_deny = ctrl_q;
  assign start_waiting = start_waiting_q;
  assign irq = irq_q;

  // COUNTERS
  // The budgets of both contexts can run out in one cycle, so the budget counter adds one per
  // context. Every other event input counts one.
  localparam int unsigned StepWidth = $clog2(CtxNum + 1);

  logic [CounterNum-1:0][StepWidth-1:0] count_step;

  always_comb begin
    count_step = '0;
    count_step[CntStreamErr] = StepWidth'(evt.stream_err);
    count_step[CntStartRefused] = StepWidth'(ctx_refused);
    count_step[CntHalfRefused] = StepWidth'(half_refused);
    count_step[CntTableOverrun] = StepWidth'(count_truncated);
    count_step[CntDescErr] = StepWidth'(evt.desc_err);
    count_step[CntInvalid] = StepWidth'(evt.invalid);
    count_step[CntLlrMissing] = StepWidth'(evt.llr_missing);
    count_step[CntResultErr] = StepWidth'(evt.result_err);
    count_step[CntFifoOverflow] = StepWidth'(evt.fifo_overflow);
    for (int c = 0; c < CtxNum; c++) count_step[CntBudget] += StepWidth'(evt.budget[c]);
    count_step[CntEscalated] = StepWidth'(evt.escalated);
    count_step[CntDciFound] = StepWidth'(evt.dci_found);
    count_step[CntSlotsDone] = StepWidth'(evt.slot_done);
    count_step[CntPbchFound] = StepWidth'(evt.pbch_found);
    count_step[CntUciFound] = StepWidth'(evt.uci_found);
  end

  // A clearing write wins over an increment in the same cycle, and a carry out of the sum
  // saturates. The next value is a kept net, so synthesis ends each counter's flop input in
  // its reset gate. Folded into the increment, the reset read the counter's own bits in both
  // polarities, and a gate-level simulation from X never left X.
  logic [CounterNum-1:0][CounterWidth:0] counter_sum;
  (* keep *) logic [CounterNum-1:0][CounterWidth-1:0] counter_next;

  always_comb begin
    for (int i = 0; i < CounterNum; i++) begin
      counter_sum[i] = {1'b0, counter_q[i]} + (CounterWidth + 1)'(count_step[i]);
      if (write && decode_q.kind == SEL_COUNTER && decode_q.cnt_idx == CntIdxWidth'(i)) begin
        counter_next[i] = '0;
      end else if (counter_sum[i][CounterWidth]) begin
        counter_next[i] = '1;
      end else begin
        counter_next[i] = counter_sum[i][CounterWidth-1:0];
      end
    end
  end

  // The counters of refused starts and table overruns count only on an APB access, which no
  // cycle with a reset copy low can take, so they clear from a registered copy as well. Every
  // counter of an event input stays on rst_n, because an event in the first cycle after reset
  // must be counted at the edge where a registered reset would still clear the counter.
  (* keep *)
  always_ff @(posedge clk) counter_rst_n <= rst_n;

  always_ff @(posedge clk) begin
    for (int i = 0; i < CounterNum; i++) begin
      if (CounterLateReset[i] ? !counter_rst_n : !rst_n) counter_q[i] <= '0;
      else counter_q[i] <= counter_next[i];
    end
  end

endmodule
