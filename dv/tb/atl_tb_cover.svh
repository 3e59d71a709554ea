// COVER POINTS
// The counts are read from the coverage data file of a --coverage-user build, where each is
// named by covergroup, coverpoint and bin.
covergroup cg_outcome with function sample (logic [3:0] status);
  cp_status: coverpoint status {
    bins not_found = {StNotFound};
    bins found = {StFound};
    bins skipped = {StSkipped};
    bins budget = {StBudget};
    bins invalid = {StInvalid};
    bins llr_missing = {StLlrMissing};
    bins desc_error = {StDescError};
  }
endgroup

covergroup cg_decode with function sample (int al_code, int lsize_code, bit early, bit found);
  cp_al: coverpoint al_code {
    bins al1 = {0};
    bins al2 = {1};
    bins al4 = {2};
    bins al8 = {3};
    bins al16 = {4};
  }
  cp_lsize: coverpoint lsize_code {
    bins l2 = {1};
    bins l4 = {2};
    bins l8 = {3};
  }
  cp_termination: coverpoint early {
    bins full_decode = {0};
    bins early_stop = {1};
  }
  cp_result: coverpoint found {
    bins not_found = {0};
    bins found = {1};
  }
  x_al_lsize: cross cp_al, cp_lsize;
  x_termination_result: cross cp_termination, cp_result;
endgroup

covergroup cg_escalation with function sample (int outcome);
  cp_outcome: coverpoint outcome {
    bins taken = {0};
    bins not_taken_found = {1};
    bins not_taken_failed = {2};
  }
endgroup

covergroup cg_job with function sample (int entries, bit split);
  cp_entries: coverpoint entries {
    bins single = {1};
    bins two = {2};
    bins three_to_eight = {[3 : 8]};
    bins over_eight = {[9 : 64]};
  }
  cp_split: coverpoint split {
    bins one_outcome = {0};
    bins found_and_not_found = {1};
  }
endgroup

covergroup cg_skip with function sample (int reason);
  cp_reason: coverpoint reason {
    bins found_map = {0};
    bins early_stop = {1};
  }
endgroup

covergroup cg_slot_stop with function sample (int kind);
  cp_kind: coverpoint kind {
    bins counts_met = {0};
    bins counts_open = {1};
    bins budget_abort = {2};
    bins budget_before_decode = {3};
  }
endgroup

covergroup cg_irq_cause with function sample (int cause);
  cp_cause: coverpoint cause {
    bins slot_done = {IrqSlotDone};
    bins dci_found = {IrqDciFound};
    bins status_avail = {IrqStatusAvail};
    bins stream_err = {IrqStreamErr};
    bins table_overrun = {IrqTableOverrun};
    bins half_refused = {IrqHalfRefused};
    bins desc_err = {IrqDescErr};
    bins result_err = {IrqResultErr};
    bins fifo_overflow = {IrqFifoOverflow};
    bins budget = {IrqBudget};
    bins pbch_found = {IrqPbchFound};
    bins uci_found = {IrqUciFound};
  }
endgroup

covergroup cg_qchannel with function sample (bit accepted, bit decoding);
  cp_response: coverpoint accepted {
    bins denied = {0};
    bins accepted = {1};
  }
  cp_phase: coverpoint decoding {
    bins idle = {0};
    bins mid_decode = {1};
  }
  x_response_phase: cross cp_response, cp_phase;
endgroup

typedef enum int {
  RESET_STREAM_PACKET,
  RESET_DESCRIPTOR_BURST,
  RESET_RECORD_WRITE,
  RESET_TREE_WALK,
  RESET_ESCALATED_DECODE,
  RESET_QCHANNEL_DRAIN
} reset_phase_e;

covergroup cg_reset with function sample (int phase);
  cp_phase: coverpoint phase {
    bins stream_packet = {RESET_STREAM_PACKET};
    bins descriptor_burst = {RESET_DESCRIPTOR_BURST};
    bins record_write = {RESET_RECORD_WRITE};
    bins tree_walk = {RESET_TREE_WALK};
    bins escalated_decode = {RESET_ESCALATED_DECODE};
    bins qchannel_drain = {RESET_QCHANNEL_DRAIN};
  }
endgroup

typedef enum int {
  PBCH_FOUND,
  PBCH_NOT_FOUND,
  PBCH_BELOW_FLOOR,
  PBCH_BUDGET,
  PBCH_OTHER
} pbch_result_e;

covergroup cg_pbch with function sample (int phase, bit lmax64, int result, bit escalated);
  cp_phase: coverpoint phase {bins v[] = {[0 : 7]};}
  cp_lmax: coverpoint lmax64 {
    bins lmax_4_or_8 = {0};
    bins lmax_64 = {1};
  }
  cp_result: coverpoint result {
    bins found = {PBCH_FOUND};
    bins not_found = {PBCH_NOT_FOUND};
    bins below_floor = {PBCH_BELOW_FLOOR};
    bins budget = {PBCH_BUDGET};
  }
  cp_escalated: coverpoint escalated {bins escalated = {1};}
endgroup

// UCI JOBS
// Rate-matching mode per N as 4 n + mode, with mode 0 repetition, 1 puncturing and
// 2 shortening. N = 32 has no puncturing, because 16K <= 7E needs E above 32 there.
typedef enum int {
  UCI_REPETITION,
  UCI_PUNCTURING,
  UCI_SHORTENING
} uci_mode_e;

covergroup cg_uci_code with function sample (int rm_class, int pc_class, int crc_width,
                                             int lsize_code, bit found);
  cp_rm: coverpoint rm_class {
    bins n32_repetition = {4 * 5 + UCI_REPETITION};
    bins n32_shortening = {4 * 5 + UCI_SHORTENING};
    bins n64_repetition = {4 * 6 + UCI_REPETITION};
    bins n64_puncturing = {4 * 6 + UCI_PUNCTURING};
    bins n64_shortening = {4 * 6 + UCI_SHORTENING};
    bins n128_repetition = {4 * 7 + UCI_REPETITION};
    bins n128_puncturing = {4 * 7 + UCI_PUNCTURING};
    bins n128_shortening = {4 * 7 + UCI_SHORTENING};
    bins n256_repetition = {4 * 8 + UCI_REPETITION};
    bins n256_puncturing = {4 * 8 + UCI_PUNCTURING};
    bins n256_shortening = {4 * 8 + UCI_SHORTENING};
    bins n512_repetition = {4 * 9 + UCI_REPETITION};
    bins n512_puncturing = {4 * 9 + UCI_PUNCTURING};
    bins n512_shortening = {4 * 9 + UCI_SHORTENING};
  }
  cp_pc: coverpoint pc_class {
    bins no_pc = {0};
    bins pc_without_weight = {1};
    bins pc_with_weight = {2};
  }
  cp_crc: coverpoint crc_width {
    bins crc6 = {6};
    bins crc11 = {11};
  }
  cp_lsize: coverpoint lsize_code {
    bins l2 = {1};
    bins l4 = {2};
    bins l8 = {3};
  }
  cp_result: coverpoint found {
    bins not_found = {0};
    bins found = {1};
  }
  x_pc_result: cross cp_pc, cp_result;
  x_crc_result: cross cp_crc, cp_result;
endgroup

covergroup cg_uci_outcome with function sample (logic [3:0] status);
  cp_status: coverpoint status {
    bins not_found = {StNotFound};
    bins found = {StFound};
    bins budget = {StBudget};
    bins invalid = {StInvalid};
    bins llr_missing = {StLlrMissing};
    bins desc_error = {StDescError};
  }
endgroup

typedef enum int {
  UCI_SLOT_COUNT_CLAMPED,
  UCI_SLOT_WITH_PBCH,
  UCI_SLOT_WITH_TABLE,
  UCI_SLOT_FULL_COUNT
} uci_slot_e;

typedef enum int {
  UCI_EVENT_QCHANNEL,
  UCI_EVENT_RESET_FETCH,
  UCI_EVENT_RESET_PREPARE,
  UCI_EVENT_RESET_WALK,
  UCI_EVENT_RESET_RECORD
} uci_event_e;

covergroup cg_uci_slot with function sample (int kind);
  cp_kind: coverpoint kind {
    bins count_clamped = {UCI_SLOT_COUNT_CLAMPED};
    bins with_pbch = {UCI_SLOT_WITH_PBCH};
    bins with_table = {UCI_SLOT_WITH_TABLE};
    bins sixteen_jobs = {UCI_SLOT_FULL_COUNT};
  }
endgroup

covergroup cg_uci_event with function sample (int kind);
  cp_kind: coverpoint kind {
    bins qchannel_drain = {UCI_EVENT_QCHANNEL};
    bins reset_descriptor_read = {UCI_EVENT_RESET_FETCH};
    bins reset_before_decode = {UCI_EVENT_RESET_PREPARE};
    bins reset_tree_walk = {UCI_EVENT_RESET_WALK};
    bins reset_record_write = {UCI_EVENT_RESET_RECORD};
  }
endgroup

cg_outcome cover_outcome = new;
cg_decode cover_decode = new;
cg_escalation cover_escalation = new;
cg_job cover_job = new;
cg_skip cover_skip = new;
cg_slot_stop cover_slot_stop = new;
cg_irq_cause cover_irq_cause = new;
cg_qchannel cover_qchannel = new;
cg_reset cover_reset = new;
cg_pbch cover_pbch = new;
cg_uci_code cover_uci_code = new;
cg_uci_outcome cover_uci_outcome = new;
cg_uci_slot cover_uci_slot = new;
cg_uci_event cover_uci_event_group = new;

// ENABLES AND Q-CHANNEL
function automatic int paths_enabled();
  return $countones(dut.pwr_bus.path_en);
endfunction

logic cover_qreq_before = 1'b1;
logic cover_accept_n_before = 1'b1;
logic cover_deny_before = 1'b0;
bit cover_decoding_at_request;

always @(posedge clk) begin
  if (rst_n) begin
    if (!qreq_n && cover_qreq_before) cover_decoding_at_request = paths_enabled() != 0;
    if (cover_accept_n_before && !qaccept_n) cover_qchannel.sample(1'b1, cover_decoding_at_request);
    if (!cover_deny_before && qdeny) cover_qchannel.sample(1'b0, cover_decoding_at_request);
  end
  cover_qreq_before <= qreq_n;
  cover_accept_n_before <= qaccept_n;
  cover_deny_before <= qdeny;
end

function automatic void cover_irq_status(logic [31:0] value);
  for (int cause = 0; cause <= IrqLast; cause++) if (value[cause]) cover_irq_cause.sample(cause);
endfunction

// RECORDS OF A CHECKED SLOT
// Samples the records that the scoreboard matched last. Without case data only the outcome is
// known.
function automatic void cover_outcomes();
  foreach (sb.checked[entry]) cover_outcome.sample(rec_status(sb.checked[entry]));
endfunction

// A PBCH job that reports NOT_FOUND without a list size was below the floor
function automatic void cover_pbch_rows(slot_case slot);
  foreach (sb.checked[row]) begin
    logic [31:0] job;
    record_t record;
    pbch_result_e result;
    if (!pbch_row(row)) continue;
    record = sb.checked[row];
    job = slot.reg_value(RegPbchJob + 12'(4 * (row - PbchRowBase)), 0);
    case (rec_status(record))
      StFound: result = PBCH_FOUND;
      StNotFound: result = record[RecLsizeLsb+:2] == 0 ? PBCH_BELOW_FLOOR : PBCH_NOT_FOUND;
      StBudget: result = PBCH_BUDGET;
      default: result = PBCH_OTHER;
    endcase
    cover_pbch.sample(int'(job[6:4]), job[3], int'(result), record[RecEscalatedBit]);
  end
endfunction

// Rate matching of a UCI code, from the uplink rule with n_max = 10
function automatic void uci_code_class(input int a, input int e, output int n_log2,
                                       output int mode, output int pc_class,
                                       output int crc_width);
  int k;
  int n1;
  int n2;
  crc_width = a <= 19 ? 6 : 11;
  k = a + crc_width;
  pc_class = k > 25 ? 0 : e - k + 3 > 192 ? 2 : 1;
  n1 = $clog2(e);
  if (8 * e <= 9 * (1 << (n1 - 1)) && 16 * k < 9 * e) n1 = n1 - 1;
  n2 = $clog2(8 * k);
  n_log2 = n1 < n2 ? n1 : n2;
  if (n_log2 > 10) n_log2 = 10;
  if (n_log2 < 5) n_log2 = 5;
  if (e >= (1 << n_log2)) mode = UCI_REPETITION;
  else if (16 * k <= 7 * e) mode = UCI_PUNCTURING;
  else mode = UCI_SHORTENING;
endfunction

function automatic void cover_uci_rows(slot_case slot);
  int jobs;
  jobs = 0;
  foreach (sb.checked[row]) begin
    logic [127:0] beat;
    uci_desc_t desc;
    record_t record;
    int n_log2;
    int mode;
    int pc_class;
    int crc_width;
    if (!uci_row(row)) continue;
    jobs++;
    record = sb.checked[row];
    cover_uci_outcome.sample(rec_status(record));
    if (!(rec_status(record) inside {StFound, StNotFound})) continue;
    if (!slot.find_mem({slot.uci_addr() [39:4], 4'd0} + 40'(16 * (row - UciRowBase)), beat))
      continue;
    desc = unpack_uci_desc(beat);
    uci_code_class(int'(desc.a), int'(desc.e), n_log2, mode, pc_class, crc_width);
    cover_uci_code.sample(4 * n_log2 + mode, pc_class, crc_width, int'(record[RecLsizeLsb+:2]),
                          rec_status(record) == StFound);
  end
  if (jobs == 0) return;
  if (slot.uci_count() > UciNum) cover_uci_slot.sample(UCI_SLOT_COUNT_CLAMPED);
  if (jobs == UciNum) cover_uci_slot.sample(UCI_SLOT_FULL_COUNT);
  foreach (sb.checked[row]) begin
    if (pbch_row(row)) begin
      cover_uci_slot.sample(UCI_SLOT_WITH_PBCH);
      break;
    end
  end
  foreach (sb.checked[row]) begin
    if (row < PbchRowBase) begin
      cover_uci_slot.sample(UCI_SLOT_WITH_TABLE);
      break;
    end
  end
endfunction

function automatic void cover_uci_event(uci_event_e kind);
  cover_uci_event_group.sample(int'(kind));
endfunction

function automatic void cover_slot(slot_case slot);
  desc_fields_t descs[int];
  int store_first[int];
  logic [31:0] slot_cfg;
  bit counts_set;
  bit early_stopped;
  int budget_aborts;
  int budget_records;
  int job_entries[string];
  int job_found[string];
  int job_not_found[string];

  cover_outcomes();
  cover_pbch_rows(slot);
  cover_uci_rows(slot);
  slot_cfg = slot.reg_value(RegSlotCfg, 0);
  counts_set = 1'b0;
  for (int k = 0; k < 8; k++) if (slot.reg_value(RegRnti + 12'(4 * k), 0) [27:24] != 0) counts_set = 1'b1;

  foreach (sb.checked[entry]) begin
    logic [127:0] beat;
    logic [31:0] geom;
    if (entry >= PbchRowBase) continue;
    if (!slot.find_mem({slot.table_addr() [39:4], 4'd0} + 40'(16 * entry), beat)) continue;
    descs[entry] = unpack_desc(beat);
    geom = slot.reg_value(RegCoresetGeom + 12'(8 * descs[entry].coreset), 0);
    store_first[entry] = int'(geom[6:0]) + int'(descs[entry].first_cce);
  end

  // Decodes, escalation and jobs
  foreach (sb.checked[entry]) begin
    record_t record;
    logic [3:0] status;
    string key;
    record = sb.checked[entry];
    status = rec_status(record);
    if (!descs.exists(entry) || !(status inside {StFound, StNotFound})) continue;
    cover_decode.sample(int'(descs[entry].al), int'(record[RecLsizeLsb+:2]), slot_cfg[1],
                        status == StFound);
    if (slot_cfg[2] && (record[RecEscalatedBit] || record[RecLsizeLsb+:2] == 2'd1))
      cover_escalation.sample(record[RecEscalatedBit] ? 0 : status == StFound ? 1 : 2);
    key = $sformatf("%0d %0d %0d %0d %0d", descs[entry].coreset, descs[entry].first_cce,
                    descs[entry].al, descs[entry].a, descs[entry].c_init);
    job_entries[key] = job_entries.exists(key) ? job_entries[key] + 1 : 1;
    if (!job_found.exists(key)) begin
      job_found[key] = 0;
      job_not_found[key] = 0;
    end
    if (status == StFound) job_found[key]++;
    else job_not_found[key]++;
  end
  foreach (job_entries[key])
    cover_job.sample(job_entries[key], job_found[key] > 0 && job_not_found[key] > 0);

  // Skips by the found map or by the early stop
  early_stopped = 1'b0;
  foreach (sb.checked[entry]) begin
    bit overlaps;
    if (rec_status(sb.checked[entry]) != StSkipped || !descs.exists(entry)) continue;
    overlaps = 1'b0;
    foreach (sb.checked[other]) begin
      int marked;
      if (rec_status(sb.checked[other]) != StFound || !descs.exists(other)) continue;
      marked = descs[other].al >= 3'd4 ? 8 : 1 << descs[other].al;
      if (store_first[entry] < store_first[other] + marked &&
          store_first[other] < store_first[entry] + (1 << descs[entry].al))
        overlaps = 1'b1;
    end
    cover_skip.sample(overlaps ? 0 : 1);
    if (!overlaps) early_stopped = 1'b1;
  end
  if (counts_set) cover_slot_stop.sample(early_stopped ? 0 : 1);

  // Budget stops
  budget_aborts = 0;
  budget_records = 0;
  foreach (sb.checked[entry]) begin
    if (rec_status(sb.checked[entry]) != StBudget) continue;
    budget_records++;
    if (sb.checked[entry][RecLsizeLsb+:2] != 0) budget_aborts++;
  end
  if (budget_records > 0) cover_slot_stop.sample(budget_aborts > 0 ? 2 : 3);
endfunction

// Samples a reset phase only when the ports and enables show that phase at the reset
function automatic void cover_reset_at(reset_phase_e phase);
  bit seen;
  case (phase)
    RESET_TREE_WALK, RESET_ESCALATED_DECODE: seen = paths_enabled() != 0;
    RESET_QCHANNEL_DRAIN: seen = !qreq_n && qaccept_n && !qdeny && paths_enabled() != 0;
    default: seen = 1'b1;
  endcase
  if (seen) cover_reset.sample(int'(phase));
endfunction
