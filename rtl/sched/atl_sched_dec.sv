// Decode stage of the scheduler: decode, escalation, found map and early stop.
module atl_sched_dec
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_dec_if.sched dec,
    atl_esc_if.sched esc,

    // Head slot
    input rnti_t   [RntiNum-1:0]                  rnti,
    input logic    [RntiNum-1:0][ExpectWidth-1:0] expected,
    input logic                                   et_enable,
    input logic                                   esc_enable,
    input metric_t [  AlNum-1:0]                  esc_threshold,
    input metric_t [  AlNum-1:0]                  esc_threshold_l4,
    input logic                                   expired,
    input logic                                   release_slot,

    // Prepared job, taken with load
    input logic                         load,
    input job_t                         load_job,
    input logic                         load_starts_at_2,
    input logic     [CacheIdxWidth-1:0] load_cons_entry,
    input logic     [    StoreCces-1:0] load_cces,
    input llr_sum_t                     load_llr_sum,

    output logic                     valid,
    output logic                     open,       // the job's outcome is not decided yet
    output logic                     chan_half,
    output logic [CacheIdxWidth-1:0] cons_entry,

    // Found map and early stop of the head slot
    output logic [StoreCces-1:0] found,
    output logic                 stopped,

    // Outcome for the record walk, held until report_done
    output logic                        report_req,
    input  logic                        report_take,
    input  logic                        report_done,
    output logic                        report_pbch,
    output logic                        report_uci,
    output entry_t                      report_entry,
    output status_e                     report_status,
    output logic                        report_decoded,
    output a_t                          report_a,
    output lsize_e                      report_lsize,
    output logic                        report_escalated,
    output logic      [CyclesWidth-1:0] report_cycles,
    output metric_t                     report_metric,
    output rnti_idx_t                   report_rnti_idx,
    output payload_t                    report_payload,
    output llr_sum_t                    report_llr_sum,

    output logic escalated  // one cycle per escalation
);

  localparam int unsigned MarkedAl16Cces = 8;

  typedef enum logic [2:0] {
    DEC_START,
    DEC_RUN,
    DEC_WAIT,
    DEC_DECIDE,
    DEC_REPORT,
    DEC_WALK
  } dec_state_e;

  logic dec_valid_q;
  dec_state_e dec_state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder takes only part of the job
  job_t dec_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dec_starts_2_q;
  logic [StoreCces-1:0] dec_cces_q;
  llr_sum_t dec_llr_sum_q;
  logic [CacheIdxWidth-1:0] dec_cons_entry_q;
  logic dec_escalated_q;
  logic dec_started_q;
  logic [CyclesWidth-1:0] dec_cycles_q;
  logic [CyclesWidth-1:0] res_cycles_q;
  status_e dec_status_q;
  logic res_found_q;
  logic res_aborted_q;
  rnti_idx_t res_rnti_idx_q;
  payload_t res_payload_q;
  metric_t res_metric_q;
  logic res_esc_valid_q;
  metric_t res_esc_metric_q;
  logic dec_start;
  logic dec_final;
  logic escalate_now;
  lsize_e job_lsize;

  assign dec_start = dec_valid_q && dec_state_q == DEC_START && !expired && dec.ready;
  // The decision ignores the budget. A job whose budget runs out here escalates and reports
  // BUDGET from the second decode's start state, so its record shows L = 8 and the flag.
  // A UCI job never escalates, whatever the power unit answers.
  assign escalate_now = dec_state_q == DEC_DECIDE && !res_found_q && !res_aborted_q &&
      !dec_escalated_q && dec_job_q.lsize != LSIZE_8 && !dec_job_q.uci && esc.escalate;
  assign dec_final = dec_valid_q && dec_state_q == DEC_DECIDE && !escalate_now;

  always_comb begin
    job_lsize = esc.job_lsize;
    if (job_lsize == LSIZE_8_RSVD) job_lsize = LSIZE_8;
  end

  // STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_state_q <= DEC_START;
      dec_starts_2_q <= 1'b0;
      dec_cons_entry_q <= '0;
      dec_escalated_q <= 1'b0;
      dec_started_q <= 1'b0;
      dec_cycles_q <= '0;
      res_cycles_q <= '0;
      dec_status_q <= ST_NOT_FOUND;
      res_found_q <= 1'b0;
      res_aborted_q <= 1'b0;
      res_rnti_idx_q <= '0;
      res_metric_q <= '0;
      res_esc_valid_q <= 1'b0;
      res_esc_metric_q <= '0;
    end else begin
      if (dec_started_q && dec_cycles_q != '1) dec_cycles_q <= dec_cycles_q + 1'b1;

      if (load) begin
        dec_valid_q <= 1'b1;
        dec_state_q <= DEC_START;
        dec_starts_2_q <= load_starts_at_2;
        dec_cons_entry_q <= load_cons_entry;
        dec_escalated_q <= 1'b0;
        dec_started_q <= 1'b0;
        dec_cycles_q <= '0;
        res_cycles_q <= '0;
      end else if (dec_valid_q) begin
        case (dec_state_q)
          DEC_START: begin
            if (expired) begin
              dec_status_q <= ST_BUDGET;
              dec_state_q  <= DEC_REPORT;
              res_cycles_q <= dec_cycles_q;
            end else if (dec.ready) begin
              dec_state_q <= DEC_RUN;
              if (!dec_started_q) begin
                dec_started_q <= 1'b1;
                dec_cycles_q  <= CyclesWidth'(1);
              end
            end
          end
          DEC_RUN: begin
            if (dec.done) begin
              res_found_q <= dec.result.found;
              res_aborted_q <= dec.result.aborted;
              res_rnti_idx_q <= dec.result.rnti_idx;
              res_metric_q <= dec.result.metric;
              res_esc_valid_q <= dec.result.esc_valid;
              res_esc_metric_q <= dec.result.esc_metric;
              res_cycles_q <= dec_cycles_q;
              dec_state_q <= DEC_WAIT;
            end
          end
          // One spare cycle lets the power unit register its escalation decision.
          DEC_WAIT: dec_state_q <= DEC_DECIDE;
          DEC_DECIDE: begin
            if (escalate_now) begin
              dec_escalated_q <= 1'b1;
              dec_state_q <= DEC_START;
            end else begin
              dec_state_q <= DEC_REPORT;
              if (res_aborted_q) dec_status_q <= ST_BUDGET;
              else if (res_found_q) dec_status_q <= ST_FOUND;
              else dec_status_q <= ST_NOT_FOUND;
            end
          end
          DEC_REPORT: begin
            if (report_take) dec_state_q <= DEC_WALK;
          end
          default: begin
            if (report_done) dec_valid_q <= 1'b0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      dec_job_q <= load_job;
      dec_job_q.lsize <= job_lsize;
      dec_cces_q <= load_cces;
      dec_llr_sum_q <= load_llr_sum;
    end else if (escalate_now) begin
      dec_job_q.lsize <= LSIZE_8;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_state_q == DEC_RUN && dec.done) res_payload_q <= dec.result.payload;
  end

  assign valid = dec_valid_q;
  assign open = dec_valid_q && dec_state_q != DEC_REPORT && dec_state_q != DEC_WALK;
  assign chan_half = dec_job_q.chan_half;
  assign cons_entry = dec_cons_entry_q;

  // DECODER AND POWER UNIT
  // Cycles are counted here from the first start, so an escalated job includes both decodes.
  /* verilator lint_off UNUSEDSIGNAL */  // sink for the decoder cycle count
  logic [CyclesWidth-1:0] unused_cycles;
  assign unused_cycles = dec.result.cycles;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec.start = dec_start;
  assign dec.n_log2 = dec_job_q.rm.n_log2;
  assign dec.a = dec_job_q.a;
  assign dec.k = dec_job_q.k;
  assign dec.lsize = dec_job_q.lsize;
  assign dec.chan_half = dec_job_q.chan_half;
  assign dec.cons_entry = dec_cons_entry_q;
  assign dec.rnti = rnti;
  assign dec.rnti_mask = dec_job_q.rnti_mask;
  assign dec.et_enable = et_enable;
  assign dec.pbch = dec_job_q.pbch;
  assign dec.uci = dec_job_q.uci;
  assign dec.abort = dec_valid_q && dec_state_q == DEC_RUN && expired;

  // Starting list size for the prepared job, escalation inputs for the decoding job
  assign esc.ss_lsize = load_job.lsize;
  assign esc.starts_at_2 = dec_starts_2_q;
  assign esc.dec_lsize = dec_job_q.lsize;
  assign esc.dec_al = dec_job_q.al;
  assign esc.esc_valid = res_esc_valid_q;
  assign esc.esc_metric = res_esc_metric_q;

  // The head slot's escalation settings reach the power unit from flops, so the slot select
  // and its hold buffers stay inside this unit. They are static while the head slot is busy,
  // and a decode's metric follows its load by many cycles, so the one cycle of lag after a
  // change of head is never seen by a decision.
  logic esc_enable_q;
  metric_t [AlNum-1:0] esc_threshold_q;
  metric_t [AlNum-1:0] esc_threshold_l4_q;

  always_ff @(posedge clk) begin
    esc_enable_q <= esc_enable;
    esc_threshold_q <= esc_threshold;
    esc_threshold_l4_q <= esc_threshold_l4;
  end

  assign esc.esc_enable = esc_enable_q;
  assign esc.esc_threshold = esc_threshold_q;
  assign esc.esc_threshold_l4 = esc_threshold_l4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) escalated <= 1'b0;
    else escalated <= escalate_now;
  end

  // FOUND MAP AND COUNTS
  // Both belong to the head slot and are cleared when it is released. A found AL 16 job marks
  // only its first eight CCEs, because an AL 8 DCI repeated over them decodes at AL 16 too.
  // PBCH and UCI jobs neither mark nor count.
  logic [StoreCces-1:0] found_q;
  logic [RntiNum-1:0][ExpectWidth-1:0] found_count_q;
  logic [RntiNum-1:0] count_met;
  logic [RntiNum-1:0] count_watched;
  logic found_mark;
  logic [StoreCces-1:0] mark_cces;

  assign found_mark = dec_final && res_found_q && !res_aborted_q && !dec_job_q.pbch &&
      !dec_job_q.uci;
  assign mark_cces = dec_job_q.al == AL_16 ? dec_cces_q & ~(dec_cces_q << MarkedAl16Cces) :
      dec_cces_q;

  always_ff @(posedge clk) begin
    if (!rst_n || release_slot) begin
      found_q <= '0;
      found_count_q <= '0;
    end else if (found_mark) begin
      found_q <= found_q | mark_cces;
      if (found_count_q[res_rnti_idx_q] != '1) begin
        found_count_q[res_rnti_idx_q] <= found_count_q[res_rnti_idx_q] + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < RntiNum; k++) begin : g_count
    assign count_watched[k] = expected[k] != '0;
    assign count_met[k] = found_count_q[k] >= expected[k];
  end

  assign found = found_q;
  assign stopped = count_watched != '0 && count_met == '1;

  // REPORT
  assign report_req = dec_valid_q && dec_state_q == DEC_REPORT;
  assign report_pbch = dec_job_q.pbch;
  assign report_uci = dec_job_q.uci;
  assign report_entry = dec_job_q.entry;
  assign report_status = dec_status_q;
  assign report_decoded = dec_status_q != ST_BUDGET;
  assign report_a = dec_job_q.a;
  assign report_lsize = dec_started_q ? dec_job_q.lsize : LSIZE_8_RSVD;
  assign report_escalated = dec_escalated_q;
  assign report_cycles = dec_started_q ? res_cycles_q : '0;
  assign report_rnti_idx = res_rnti_idx_q;
  assign report_payload = res_payload_q;
  assign report_llr_sum = dec_llr_sum_q;

  always_comb begin
    report_metric = '0;
    if (dec_status_q == ST_FOUND) report_metric = res_metric_q;
    else if (dec_status_q == ST_NOT_FOUND) report_metric = res_esc_metric_q;
  end

endmodule
