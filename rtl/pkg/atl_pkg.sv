// Widths, encodings and shared functions of the Antlia-SCL decoder.
package atl_pkg;

  // ARCHITECTURAL LIMITS
  localparam int unsigned NMaxLog2 = 9;  // largest code, N = 512
  localparam int unsigned NMinLog2 = 5;  // smallest code, N = 32
  localparam int unsigned NMax = 1 << NMaxLog2;
  localparam int unsigned LMax = 8;
  localparam int unsigned LMaxLog2 = 3;
  localparam int unsigned PeNum = 16;  // f/g elements per path
  localparam int unsigned PeNumLog2 = 4;

  // LLR AND METRIC FORMATS
  localparam int unsigned LlrWidth = 8;
  localparam int signed LlrMax = 127;
  localparam int unsigned ChLlrWidth = 6;  // LLR store
  localparam int signed ChLlrMax = 31;
  localparam int unsigned PmWidth = 12;  // relative path metric
  localparam int unsigned PmMax = 4095;
  localparam int unsigned MetricWidth = 16;  // offset plus relative metric
  localparam int unsigned MetricMax = 65535;

  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef logic signed [ChLlrWidth-1:0] ch_llr_t;
  typedef logic [PmWidth-1:0] pm_t;
  typedef logic [MetricWidth-1:0] metric_t;

  // FAST NODES
  localparam int unsigned NodeMaxLog2 = 4;  // nodes of 2 to 16 leaves
  localparam int unsigned NodeMax = 1 << NodeMaxLog2;
  localparam int unsigned NodeCountWidth = NodeMaxLog2 + 1;  // 0 to 16 information bits
  localparam int unsigned CostWidth = 12;  // step penalty or fork cost, at most 2,048

  typedef logic [CostWidth-1:0] cost_t;

  typedef enum logic [2:0] {
    NODE_SPLIT = 3'd0,  // not a fast node, the walk descends
    NODE_RATE0 = 3'd1,
    NODE_RATE1 = 3'd2,
    NODE_REP   = 3'd3,
    NODE_SPC   = 3'd4
  } node_e;

  // Classes of the tree nodes over one group of sixteen leaves; entry j of a stage covers
  // leaves j x 2^stage to (j + 1) x 2^stage - 1 of the group
  typedef struct packed {
    node_e stage4;
    node_e [1:0] stage3;
    node_e [3:0] stage2;
    node_e [7:0] stage1;
  } node_word_t;

  // PAYLOAD, CRC AND CODE SIZES
  localparam int unsigned AMin = 12;
  localparam int unsigned AMax = 140;
  localparam int unsigned CrcWidth = 24;
  localparam int unsigned CrcMasked = 16;  // low CRC bits XORed with the RNTI
  localparam int unsigned KMax = AMax + CrcWidth;  // 164
  localparam int unsigned AWidth = 8;
  localparam int unsigned KWidth = 8;
  localparam int unsigned EMax = 1728;  // downlink, AL 16
  localparam int unsigned EWidth = 14;  // up to UciEMax
  localparam int unsigned NLog2Width = 4;

  typedef logic [AWidth-1:0] a_t;
  typedef logic [KWidth-1:0] k_t;
  typedef logic [EWidth-1:0] e_t;
  typedef logic [AMax-1:0] payload_t;  // bit i is payload bit a_i

  // LLR STORE
  localparam int unsigned StoreCces = 128;
  localparam int unsigned CceWidth = 7;
  localparam int unsigned RegsPerCce = 6;
  localparam int unsigned LlrsPerReg = 18;
  localparam int unsigned LlrsPerCce = RegsPerCce * LlrsPerReg;  // 108
  localparam int unsigned RegWordWidth = LlrsPerReg * ChLlrWidth;  // 108
  localparam int unsigned StoreWords = StoreCces * RegsPerCce;  // 768 per half
  localparam int unsigned StoreAddrWidth = 10;
  localparam int unsigned MaxAlLog2 = 4;
  localparam int unsigned MaxRegs = RegsPerCce << MaxAlLog2;  // 96 REGs at AL 16
  localparam int unsigned AlNum = MaxAlLog2 + 1;  // AL 1 to 16

  typedef logic [CceWidth-1:0] cce_t;
  typedef logic [StoreAddrWidth-1:0] store_addr_t;
  typedef logic [RegWordWidth-1:0] reg_word_t;

  // Aggregation level, encoded as log2(AL)
  typedef enum logic [2:0] {
    AL_1  = 3'd0,
    AL_2  = 3'd1,
    AL_4  = 3'd2,
    AL_8  = 3'd3,
    AL_16 = 3'd4
  } al_e;

  // Run-time list size; code 0 is reserved and decodes as L = 8
  typedef enum logic [1:0] {
    LSIZE_8_RSVD = 2'd0,
    LSIZE_2      = 2'd1,
    LSIZE_4      = 2'd2,
    LSIZE_8      = 2'd3
  } lsize_e;

  // CANDIDATES, RNTIS, SEARCH SPACES
  localparam int unsigned CandMax = 64;
  localparam int unsigned EntryWidth = 6;
  localparam int unsigned RntiNum = 8;
  localparam int unsigned RntiIdxWidth = 3;
  localparam int unsigned RntiWidth = 16;
  localparam int unsigned ExpectWidth = 4;
  localparam int unsigned SsNum = 16;
  localparam int unsigned SsWidth = 4;
  localparam int unsigned CoresetNum = 4;
  localparam int unsigned CoresetWidth = 2;
  localparam int unsigned ShiftMax = 274;  // largest n_shift of 3GPP TS 38.211
  localparam int unsigned CinitWidth = 31;
  localparam int unsigned CtxNum = 2;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned BudgetWidth = 24;
  localparam int unsigned CyclesWidth = 16;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RntiNum-1:0] rnti_mask_t;
  typedef logic [RntiIdxWidth-1:0] rnti_idx_t;
  typedef logic [RntiWidth-1:0] rnti_t;
  typedef logic [CinitWidth-1:0] cinit_t;

  // PBCH JOBS
  localparam int unsigned PbchNum = 2;  // PBCH job registers per slot
  localparam int unsigned PbchA = 32;
  localparam int unsigned PbchK = PbchA + CrcWidth;  // 56
  localparam int unsigned PbchE = 864;
  localparam int unsigned PbchCces = PbchE / LlrsPerCce;  // 8 store CCEs
  localparam int unsigned PbchPhases = 8;  // scrambling phase v of 3GPP TS 38.211 section 7.3.3.1
  localparam int unsigned PbchRecordBase = 64;  // record row of PBCH job 0
  localparam int unsigned PbchScrambleBits = 116;  // c(0) to c(115) of the payload scrambling
  localparam int unsigned CellIdWidth = 10;
  localparam int unsigned LlrSumWidth = 18;  // 8,192 x 31 at most
  localparam int unsigned PbchFloorWidth = 16;
  localparam int unsigned PbchFloorReset = 864;

  typedef logic [CellIdWidth-1:0] cell_id_t;
  typedef logic [LlrSumWidth-1:0] llr_sum_t;
  typedef logic [PbchFloorWidth-1:0] pbch_floor_t;

  // One PBCH job register of a slot
  typedef struct packed {
    cell_id_t cell_id;  // N_ID^cell, c_init of both scramblings
    cce_t first_cce;  // store CCE of the first packet
    logic [2:0] phase;  // v
    logic lmax64;  // L_max = 64, else 4 or 8
    lsize_e lsize;
    logic enable;
  } pbch_cfg_t;

  // UCI JOBS
  localparam int unsigned UciNum = 16;  // UCI jobs per slot, larger counts are clamped
  localparam int unsigned UciIdxWidth = 4;
  localparam int unsigned UciCountWidth = 5;  // 0 to 16 in the slot context
  localparam int unsigned UciRecordBase = 66;  // record row of UCI job 0
  localparam int unsigned UciEMax = 8192;
  localparam int unsigned UciNMaxLog2 = 10;  // n_max of the uplink rule, N = 1024 is INVALID
  localparam int unsigned UciCrcShortAMax = 19;  // CRC6 up to A = 19, CRC11 above
  localparam int unsigned UciCrcShort = 6;
  localparam int unsigned UciCrcLong = 11;
  localparam int unsigned UciKMax = AMax + UciCrcLong;  // 151
  localparam int unsigned UciPcKMax = 25;  // three PC bits up to K = 25, none above 30
  localparam int unsigned UciPcNum = 3;
  localparam int unsigned UciWmGap = 192;  // weight-bit PC when E - K + 3 exceeds this
  localparam int unsigned PcRegWidth = 5;  // parity register of 3GPP TS 38.212 section 5.3.1.2
  localparam int unsigned UciCceMax = (UciEMax + LlrsPerCce - 1) / LlrsPerCce;  // 76
  localparam int unsigned TriangleMax = 128;  // rows T of the channel interleaver at E = 8,192
  localparam int unsigned ChSumWidth = 11;  // repetition sum of 32 terms of 31

  typedef logic [UciIdxWidth-1:0] uci_idx_t;
  typedef logic [PcRegWidth-1:0] pc_reg_t;
  typedef logic signed [ChSumWidth-1:0] ch_sum_t;

  // CONSTRUCTION CACHE
  localparam int unsigned CacheEntries = 4;
  localparam int unsigned CacheIdxWidth = 2;

  // BUSES
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxisUserWidth = 8;
  localparam int unsigned AxisBeatLlrs = 16;
  localparam int unsigned AxisBeatsPerCce = 7;
  localparam logic [15:0] AxisLastKeep = 16'h0fff;

  // Records, descriptors and status words
  localparam int unsigned DescBytes = 16;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned StatusFifoDepth = 128;
  localparam int unsigned StatusLevelWidth = 8;  // 0 to 128

  // ENTRY OUTCOMES
  typedef enum logic [3:0] {
    ST_NOT_FOUND   = 4'd0,
    ST_FOUND       = 4'd1,
    ST_SKIPPED     = 4'd2,
    ST_BUDGET      = 4'd3,
    ST_INVALID     = 4'd4,
    ST_LLR_MISSING = 4'd5,
    ST_DESC_ERROR  = 4'd6
  } status_e;

  // RATE MATCHING
  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } rm_mode_e;

  typedef struct packed {
    logic [NLog2Width-1:0] n_log2;
    rm_mode_e mode;
  } rm_param_t;

  // CORESET GEOMETRY
  typedef struct packed {
    cce_t store_base;  // first store CCE of the CORESET
    logic [7:0] cce_count;  // 1 to 128
    logic [1:0] duration;  // symbols, 1 to 3
    logic [2:0] bundle;  // REG bundle size, 2, 3 or 6
    logic interleaved;
    logic [2:0] r;  // interleaver size R, 2, 3 or 6
    logic [8:0] shift;  // n_shift, 0 to 274
  } coreset_t;

  // SLOT CONTEXT, copied from the next-slot registers by SLOT_START
  typedef struct packed {
    logic [AxiAddrWidth-1:0] table_addr;
    logic [6:0] table_count;  // 0 to 64 after truncation
    logic [AxiAddrWidth-1:0] result_addr;
    coreset_t [CoresetNum-1:0] coreset;
    rnti_t [RntiNum-1:0] rnti;
    logic [RntiNum-1:0][ExpectWidth-1:0] expected;
    lsize_e [SsNum-1:0] ss_lsize;
    metric_t [AlNum-1:0] esc_threshold;  // by AL code, jobs starting at L = 2
    metric_t [AlNum-1:0] esc_threshold_l4;  // by AL code, jobs starting at L = 4
    logic esc_enable;
    logic et_enable;
    logic [BudgetWidth-1:0] budget;  // 0 disables the budget
    pbch_cfg_t [PbchNum-1:0] pbch;
    pbch_floor_t pbch_floor;  // smallest LLR magnitude sum decoded
    logic [AxiAddrWidth-1:0] uci_addr;
    logic [UciCountWidth-1:0] uci_count;  // 0 to 16 after clamping
    logic half;
    logic [SeqWidth-1:0] seq;
  } slot_ctx_t;

  // DESCRIPTOR (16 bytes, one AXI beat)
  typedef struct packed {
    logic [47:0] reserved_hi;
    logic [3:0] reserved_ss;
    logic [SsWidth-1:0] ss;
    rnti_mask_t rnti_mask;
    logic reserved_cinit;
    cinit_t c_init;
    a_t a;
    logic [4:0] reserved_al;
    logic [2:0] al;  // al_e code, others invalid
    logic reserved_cce;
    cce_t first_cce;  // inside the CORESET
    logic [5:0] reserved_cs;
    logic [CoresetWidth-1:0] coreset;
  } desc_t;

  // UCI DESCRIPTOR (16 bytes, one AXI beat)
  typedef struct packed {
    logic [93:0] reserved_hi;
    lsize_e lsize;
    a_t a;
    logic [1:0] reserved_e;
    e_t e;
    logic reserved_cce;
    cce_t first_cce;  // store CCE of the slot's half
  } uci_desc_t;

  // JOB, one unique candidate passed down the pipeline
  typedef struct packed {
    logic uci;  // UCI job, entry holds its index
    logic pbch;  // PBCH job, entry holds its index
    logic [2:0] pbch_phase;  // v of a PBCH job
    entry_t entry;  // first table entry of the job, or the PBCH index
    logic ctx;
    logic half;  // LLR store half
    logic chan_half;  // channel memory half for preparation
    logic [CoresetWidth-1:0] coreset;
    cce_t first_cce;
    al_e al;
    a_t a;
    k_t k;
    e_t e;
    rm_param_t rm;
    cinit_t c_init;  // N_ID^cell for a PBCH job, zero for a UCI job
    rnti_mask_t rnti_mask;  // zero for a PBCH or UCI job
    lsize_e lsize;
  } job_t;

  // Decoder outcome for one job
  typedef struct packed {
    logic found;
    rnti_idx_t rnti_idx;
    payload_t payload;
    metric_t metric;  // winner metric, or best metric when not found
    logic esc_valid;  // a CRC check failed on every live path
    metric_t esc_metric;  // best metric growth since the last passing check, or MetricMax
    logic aborted;
    logic [CyclesWidth-1:0] cycles;
  } dec_result_t;

  // Result record fields beyond the payload (second beat, bits 127:12)
  typedef struct packed {
    logic [15:0] llr_sum;  // PBCH and UCI FOUND and NOT_FOUND records, else zero
    rnti_t rnti;
    logic [5:0] reserved_seq;
    logic [1:0] llr_sum_hi;  // bits 17:16 of a UCI job's sum
    logic [SeqWidth-1:0] seq;
    logic [7:0] reserved_a;
    a_t a;
    logic [CyclesWidth-1:0] cycles;
    metric_t metric;
    entry_t entry;
    lsize_e lsize;
    logic escalated;
    rnti_idx_t rnti_idx;
    status_e status;
    logic [1:0] reserved_lo;
    logic uci;
    logic pbch;
  } record_tail_t;

  // Status FIFO word
  typedef struct packed {
    logic valid;  // reads as 0 when the FIFO is empty
    logic [6:0] reserved_hi;
    logic [SeqWidth-1:0] seq;
    logic reserved_lo;
    logic uci;
    logic pbch;
    rnti_idx_t rnti_idx;
    status_e status;
    entry_t entry;
  } status_word_t;

  // INTERRUPT CAUSES
  localparam int unsigned CauseNum = 12;
  localparam int unsigned CAUSE_SLOT_DONE = 0;
  localparam int unsigned CAUSE_DCI_FOUND = 1;
  localparam int unsigned CAUSE_STATUS_AVAIL = 2;
  localparam int unsigned CAUSE_STREAM_ERR = 3;
  localparam int unsigned CAUSE_TABLE_OVERRUN = 4;
  localparam int unsigned CAUSE_HALF_REFUSED = 5;
  localparam int unsigned CAUSE_DESC_ERR = 6;
  localparam int unsigned CAUSE_RESULT_ERR = 7;
  localparam int unsigned CAUSE_FIFO_OVERFLOW = 8;
  localparam int unsigned CAUSE_BUDGET = 9;
  localparam int unsigned CAUSE_PBCH_FOUND = 10;
  localparam int unsigned CAUSE_UCI_FOUND = 11;

  // FUNCTIONS
  function automatic logic [3:0] popcount8(logic [7:0] bits);
    logic [2:0] low;
    logic [2:0] high;
    low  = 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
    high = 3'(bits[4]) + 3'(bits[5]) + 3'(bits[6]) + 3'(bits[7]);
    return 4'(low) + 4'(high);
  endfunction

  function automatic int unsigned al_cces(al_e al);
    return 1 << al;
  endfunction

  function automatic e_t al_to_e(al_e al);
    return e_t'(LlrsPerCce) << al;
  endfunction

  function automatic logic al_valid(logic [2:0] al);
    return al <= 3'(AL_16);
  endfunction

  function automatic int unsigned lsize_value(lsize_e lsize);
    case (lsize)
      LSIZE_2: return 2;
      LSIZE_4: return 4;
      default: return 8;
    endcase
  endfunction

  // ceil(log2(x)) for 1 <= x <= 16,384
  function automatic logic [NLog2Width-1:0] ceil_log2_e(e_t x);
    logic [NLog2Width-1:0] result;
    result = '0;
    for (int unsigned m = EWidth + 1; m > 0; m--) begin
      if ({1'b0, x} <= ((EWidth + 1)'(1) << (m - 1))) result = NLog2Width'(m - 1);
    end
    return result;
  endfunction

  // Mother code size and rate-matching mode (3GPP TS 38.212 sections 5.3.1 and 5.4.1.1) with
  // n_max of 9 for the downlink and 10 for UCI. An uplink result of n = 10 is outside the
  // decoder's range and makes the job INVALID.
  function automatic rm_param_t rm_params_nmax(k_t k, e_t e, logic uplink);
    logic [NLog2Width-1:0] log2_e;
    logic [NLog2Width-1:0] n1;
    logic [NLog2Width-1:0] n2;
    logic [NLog2Width-1:0] n;
    logic [NLog2Width-1:0] n_max;
    logic [19:0] e8;
    logic [19:0] e_half9;
    logic [19:0] k16;
    logic [19:0] k16_limit;
    logic [KWidth+2:0] k8;
    rm_param_t result;

    log2_e = ceil_log2_e(e);
    e8 = 20'(e) << 3;
    e_half9 = 20'(9) * (20'(1) << (log2_e - 1));
    k16 = 20'(k) << 4;
    if (e8 <= e_half9 && k16 < 20'(9) * 20'(e)) n1 = log2_e - 1;
    else n1 = log2_e;

    k8 = (KWidth + 3)'(k) << 3;
    n2 = ceil_log2_e(e_t'(k8));

    n_max = uplink ? NLog2Width'(UciNMaxLog2) : NLog2Width'(NMaxLog2);
    n = n1 < n2 ? n1 : n2;
    if (n > n_max) n = n_max;
    if (n < NLog2Width'(NMinLog2)) n = NLog2Width'(NMinLog2);

    k16_limit = 20'(7) * 20'(e);
    result.n_log2 = n;
    if (20'(e) >= (20'd1 << n)) result.mode = RM_REPEAT;
    else if (k16 <= k16_limit) result.mode = RM_PUNCTURE;
    else result.mode = RM_SHORTEN;
    return result;
  endfunction

  function automatic rm_param_t rm_params(k_t k, e_t e);
    return rm_params_nmax(k, e, 1'b0);
  endfunction

  // UCI code parameters of 3GPP TS 38.212 sections 5.1 and 6.3.1.2
  function automatic int unsigned uci_crc_width(a_t a);
    return a <= a_t'(UciCrcShortAMax) ? UciCrcShort : UciCrcLong;
  endfunction

  function automatic k_t uci_k(a_t a);
    return a + k_t'(uci_crc_width(a));
  endfunction

  function automatic logic [1:0] uci_pc_count(k_t k);
    return k <= k_t'(UciPcKMax) ? 2'(UciPcNum) : 2'd0;
  endfunction

  function automatic logic uci_pc_weight(k_t k, e_t e);
    return k <= k_t'(UciPcKMax) && 15'(e) + 15'd3 > 15'(k) + 15'(UciWmGap);
  endfunction

endpackage
