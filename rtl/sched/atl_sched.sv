// Slot scheduler: slot contexts, job pipeline, records and slot release.
module atl_sched
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_slot_if.sched     slot,
    atl_axi_rd_if.manager axi,
    atl_job_if.sched      job,
    atl_dec_if.sched      dec,
    atl_res_if.sched      res,
    atl_evt_if.sched      evt,
    atl_esc_if.sched      esc,
    atl_pwr_if.sched      pwr,

    output logic drained  // nothing in flight, for the Q-channel drain
);

  localparam int unsigned CountWidth = 7;

  typedef enum logic [2:0] {
    DEC_START,
    DEC_RUN,
    DEC_WAIT,
    DEC_DECIDE,
    DEC_REPORT
  } dec_state_e;

  // SLOT CONTEXTS
  logic [CtxNum-1:0] busy_q;
  logic head_q;  // oldest busy context
  /* verilator lint_off UNUSEDSIGNAL */  // the table address and budget are used by the fetch unit
  slot_ctx_t head_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CountWidth-1:0] record_count_q;
  logic all_recorded;
  logic release_q;
  logic release_ctx_q;
  logic release_half_q;
  logic release_ready_q;
  logic release_ready;
  logic release_fire;

  assign head_ctx = slot.ctx[head_q];
  assign all_recorded = record_count_q == head_ctx.table_count;

  // FETCH
  cand_t table_data;
  entry_t table_next;
  logic [ListNum-1:0] list_filled;
  entry_t [ListNum-1:0] list_head;
  entry_t [ListNum-1:0] list_tail;
  logic [CtxNum-1:0] fetched;
  logic fetch_idle;
  entry_t dispatch_entry;

  atl_sched_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .axi(axi),
      .ctx(slot.ctx),
      .ctx_busy(busy_q),
      .head(head_q),
      .start(slot.start),
      .start_ctx(slot.start_ctx),
      .hold(pwr.hold),
      .read_ctx(head_q),
      .read_entry(dispatch_entry),
      .read_data(table_data),
      .read_next(table_next),
      .list_filled(list_filled),
      .list_head(list_head),
      .list_tail(list_tail),
      .fetched(fetched),
      .idle(fetch_idle),
      .desc_err(evt.desc_err),
      .invalid(evt.invalid)
  );

  // BUDGET
  logic [CtxNum-1:0][BudgetWidth-1:0] elapsed_q;
  logic [CtxNum-1:0] expired_q;
  logic [CtxNum-1:0] expire_now;
  logic head_expired;

  assign head_expired = expired_q[head_q];

  for (genvar c = 0; c < CtxNum; c++) begin : g_budget
    logic [BudgetWidth-1:0] next_elapsed;
    logic settled;

    assign next_elapsed = elapsed_q[c] + 1'b1;
    assign settled = head_q == 1'(c) && fetched[c] && all_recorded;
    assign expire_now[c] = busy_q[c] && !expired_q[c] && !settled &&
        slot.ctx[c].budget != '0 && next_elapsed >= slot.ctx[c].budget;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        elapsed_q[c] <= '0;
        expired_q[c] <= 1'b0;
      end else if (slot.start && slot.start_ctx == 1'(c)) begin
        elapsed_q[c] <= BudgetWidth'(1);
        expired_q[c] <= 1'b0;
      end else if (busy_q[c] && !expired_q[c]) begin
        if (next_elapsed != '0) elapsed_q[c] <= next_elapsed;
        if (expire_now[c]) expired_q[c] <= 1'b1;
      end
    end
  end

  // DISPATCH
  // The lists are walked once the whole table is in: bad entries, then AL 16 down to AL 1.
  list_t  list_q;
  entry_t list_entry_q;
  logic   list_at_head_q;
  logic   list_active;
  list_t  list_index;
  logic   list_last;
  logic   dispatch_step;
  logic   cand_valid_q;
  cand_t  cand_q;
  entry_t cand_entry_q;
  logic   cand_good;
  logic   cand_to_prep;
  logic   cand_to_record;
  logic   dispatch_load;

  logic   prep_valid_q;
  logic   hold;

  assign hold = pwr.hold;
  assign cand_good = !cand_q.bad && !head_expired;
  assign cand_to_prep = cand_valid_q && cand_good && !prep_valid_q && !hold;

  assign list_active = list_q < list_t'(ListNum);
  assign list_index = list_active ? list_q : '0;
  assign dispatch_entry = list_at_head_q ? list_head[list_index] : list_entry_q;
  assign list_last = dispatch_entry == list_tail[list_index];

  assign dispatch_step = busy_q[head_q] && fetched[head_q] && !release_q && !hold &&
      list_active && (!cand_valid_q || cand_to_prep || cand_to_record);
  assign dispatch_load = dispatch_step && list_filled[list_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q   <= 1'b0;
      cand_entry_q   <= '0;
      list_q         <= '0;
      list_entry_q   <= '0;
      list_at_head_q <= 1'b1;
    end else begin
      if (dispatch_load) begin
        cand_valid_q <= 1'b1;
        cand_entry_q <= dispatch_entry;
      end else if (cand_to_prep || cand_to_record) begin
        cand_valid_q <= 1'b0;
      end

      if (dispatch_step) begin
        if (!dispatch_load || list_last) begin
          list_q <= list_q + 1'b1;
          list_at_head_q <= 1'b1;
        end else begin
          list_entry_q   <= table_next;
          list_at_head_q <= 1'b0;
        end
      end

      if (release_q) begin
        list_q <= '0;
        list_at_head_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_load) cand_q <= table_data;
  end

  // PREPARE
  job_t prep_job_q;
  logic prep_starts_2_q;
  logic rrec_req_q;
  logic rrec_wait_q;
  logic cons_req_q;
  logic cons_wait_q;
  logic prep_missing_q;
  logic prep_budget_q;
  logic prep_recorded_q;
  logic prep_cons_have_q;
  logic [CacheIdxWidth-1:0] prep_cons_entry_q;
  logic prep_running;
  logic prep_dead;
  logic prep_kill;
  logic prep_to_dec;
  logic prep_to_record;
  logic prep_free;
  logic dec_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder takes only part of the job
  job_t dec_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t cand_job;
  lsize_e cand_lsize;

  assign prep_running = rrec_req_q || rrec_wait_q || cons_req_q || cons_wait_q;
  assign prep_dead = prep_missing_q || prep_budget_q;
  assign prep_kill = prep_valid_q && !prep_dead && head_expired;
  assign prep_to_dec = prep_valid_q && !prep_running && !prep_dead && !head_expired && !dec_valid_q;
  assign prep_free = prep_valid_q && !prep_running && prep_dead &&
      (prep_recorded_q || prep_to_record);

  // Job fields from the table entry
  always_comb begin
    cand_lsize = head_ctx.ss_lsize[cand_q.ss];
    if (cand_lsize == LSIZE_8_RSVD) cand_lsize = LSIZE_8;
    cand_job.entry = cand_entry_q;
    cand_job.ctx = head_q;
    cand_job.half = head_ctx.half;
    // Preparation writes the channel half that the decoding job does not read.
    cand_job.chan_half = dec_valid_q ? !dec_job_q.chan_half : 1'b0;
    cand_job.coreset = cand_q.coreset;
    cand_job.first_cce = cand_q.first_cce;
    cand_job.al = al_e'(cand_q.al);
    cand_job.a = cand_q.a;
    cand_job.k = cand_q.a + k_t'(CrcWidth);
    cand_job.e = al_to_e(al_e'(cand_q.al));
    cand_job.rm = rm_params(cand_job.k, cand_job.e);
    cand_job.c_init = cand_q.c_init;
    cand_job.rnti_mask = cand_q.rnti_mask;
    cand_job.lsize = cand_lsize;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      rrec_req_q <= 1'b0;
      rrec_wait_q <= 1'b0;
      cons_req_q <= 1'b0;
      cons_wait_q <= 1'b0;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_recorded_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_cons_entry_q <= '0;
      prep_starts_2_q <= 1'b0;
    end else if (cand_to_prep) begin
      prep_valid_q <= 1'b1;
      rrec_req_q <= 1'b1;
      cons_req_q <= 1'b1;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_recorded_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_starts_2_q <= cand_lsize == LSIZE_2;
    end else if (prep_kill) begin
      // Budget ran out: drop the preparation, the done pulses of this cycle included.
      rrec_req_q <= 1'b0;
      rrec_wait_q <= 1'b0;
      cons_req_q <= 1'b0;
      cons_wait_q <= 1'b0;
      prep_budget_q <= 1'b1;
      prep_cons_have_q <= 1'b0;
    end else begin
      if (rrec_req_q && job.rrec_ready) begin
        rrec_req_q  <= 1'b0;
        rrec_wait_q <= 1'b1;
      end
      if (rrec_wait_q && job.rrec_done) begin
        rrec_wait_q <= 1'b0;
        if (job.rrec_llr_missing) prep_missing_q <= 1'b1;
      end
      if (cons_req_q && job.cons_ready) begin
        cons_req_q  <= 1'b0;
        cons_wait_q <= 1'b1;
      end
      if (cons_wait_q && job.cons_done) begin
        cons_wait_q <= 1'b0;
        prep_cons_have_q <= 1'b1;
        prep_cons_entry_q <= job.cons_entry;
      end
      if (prep_to_record) prep_recorded_q <= 1'b1;
      if (prep_to_dec || prep_free) begin
        prep_valid_q <= 1'b0;
        prep_cons_have_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_to_prep) prep_job_q <= cand_job;
  end

  assign job.job = prep_job_q;
  assign job.rrec_valid = rrec_req_q && !prep_kill;
  assign job.cons_valid = cons_req_q && !prep_kill;
  assign job.cancel = prep_kill && prep_running;

  // DECODE
  dec_state_e dec_state_q;
  logic dec_starts_2_q;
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
  logic dec_to_record;
  logic escalate_now;
  lsize_e job_lsize;

  assign dec_start = dec_valid_q && dec_state_q == DEC_START && !head_expired && dec.ready;
  assign escalate_now = dec_state_q == DEC_DECIDE && !res_found_q && !res_aborted_q &&
      !dec_escalated_q && dec_job_q.lsize != LSIZE_8 && !head_expired && esc.escalate;

  always_comb begin
    job_lsize = esc.job_lsize;
    if (job_lsize == LSIZE_8_RSVD) job_lsize = LSIZE_8;
  end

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

      if (prep_to_dec) begin
        dec_valid_q <= 1'b1;
        dec_state_q <= DEC_START;
        dec_starts_2_q <= prep_starts_2_q;
        dec_cons_entry_q <= prep_cons_entry_q;
        dec_escalated_q <= 1'b0;
        dec_started_q <= 1'b0;
        dec_cycles_q <= '0;
        res_cycles_q <= '0;
      end else if (dec_valid_q) begin
        case (dec_state_q)
          DEC_START: begin
            if (head_expired) begin
              dec_status_q <= ST_BUDGET;
              dec_state_q  <= DEC_REPORT;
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
              else if (res_found_q && dec_job_q.rnti_mask[res_rnti_idx_q]) dec_status_q <= ST_FOUND;
              else dec_status_q <= ST_NOT_FOUND;
            end
          end
          default: begin
            if (dec_to_record) dec_valid_q <= 1'b0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep_to_dec) begin
      dec_job_q <= prep_job_q;
      dec_job_q.lsize <= job_lsize;
    end else if (escalate_now) begin
      dec_job_q.lsize <= LSIZE_8;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_state_q == DEC_RUN && dec.done) res_payload_q <= dec.result.payload;
  end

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
  assign dec.rnti = head_ctx.rnti;
  assign dec.rnti_mask = dec_job_q.rnti_mask;
  assign dec.et_enable = head_ctx.et_enable;
  assign dec.abort = dec_valid_q && dec_state_q == DEC_RUN && head_expired;

  // Starting list size for the prepared job, escalation inputs for the decoding job
  assign esc.ss_lsize = prep_job_q.lsize;
  assign esc.starts_at_2 = dec_starts_2_q;
  assign esc.dec_lsize = dec_job_q.lsize;
  assign esc.esc_enable = head_ctx.esc_enable;
  assign esc.esc_valid = res_esc_valid_q;
  assign esc.esc_metric = res_esc_metric_q;
  assign esc.esc_threshold = head_ctx.esc_threshold;

  // Construction entries of the prepared and the decoding job
  always_comb begin
    job.cons_lock = '0;
    if (prep_valid_q && prep_cons_have_q) job.cons_lock[prep_cons_entry_q] = 1'b1;
    if (dec_valid_q) job.cons_lock[dec_cons_entry_q] = 1'b1;
  end

  // RECORDS
  // The decoder has the first claim on the record register, then preparation, then dispatch.
  logic record_valid_q;
  logic [AxiAddrWidth-1:0] record_addr_q;
  payload_t record_payload_q;
  record_tail_t record_tail_q;
  logic record_free;
  logic record_load;
  entry_t record_entry;
  payload_t record_payload;
  record_tail_t record_tail;
  logic [AxiAddrWidth-6:0] record_row;

  assign record_free = !record_valid_q || res.ready;
  assign dec_to_record = dec_valid_q && dec_state_q == DEC_REPORT && record_free;
  assign prep_to_record = prep_valid_q && prep_dead && !prep_recorded_q && record_free &&
      !dec_to_record;
  assign cand_to_record = cand_valid_q && !cand_good && !hold && record_free && !dec_to_record &&
      !(prep_valid_q && prep_dead && !prep_recorded_q);
  assign record_load = dec_to_record || prep_to_record || cand_to_record;

  always_comb begin
    record_tail = '0;
    record_payload = '0;
    record_tail.seq = head_ctx.seq;
    if (dec_to_record) begin
      record_entry = dec_job_q.entry;
      record_tail.status = dec_status_q;
      record_tail.a = dec_job_q.a;
      record_tail.escalated = dec_escalated_q;
      if (dec_started_q) begin
        record_tail.lsize  = dec_job_q.lsize;
        record_tail.cycles = res_cycles_q;
      end
      if (dec_status_q == ST_FOUND) begin
        record_payload = res_payload_q;
        record_tail.rnti_idx = res_rnti_idx_q;
        record_tail.rnti = head_ctx.rnti[res_rnti_idx_q];
        record_tail.metric = res_metric_q;
      end else if (dec_status_q == ST_NOT_FOUND) begin
        record_tail.metric = res_esc_metric_q;
      end
    end else if (prep_to_record) begin
      record_entry = prep_job_q.entry;
      record_tail.status = prep_missing_q ? ST_LLR_MISSING : ST_BUDGET;
      record_tail.a = prep_job_q.a;
    end else begin
      record_entry  = cand_entry_q;
      record_tail.a = cand_q.a;
      case (cand_state(
          cand_q
      ))
        CAND_INVALID: record_tail.status = ST_INVALID;
        CAND_DESC_ERROR: record_tail.status = ST_DESC_ERROR;
        default: record_tail.status = ST_BUDGET;
      endcase
    end
    record_tail.entry = record_entry;
  end

  assign record_row = head_ctx.result_addr[AxiAddrWidth-1:5] + (AxiAddrWidth - 5)'(record_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_count_q <= '0;
    end else begin
      if (record_load) record_valid_q <= 1'b1;
      else if (res.ready) record_valid_q <= 1'b0;
      if (record_valid_q && res.ready) record_count_q <= record_count_q + 1'b1;
      if (release_q) record_count_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      record_addr_q <= {record_row, 5'b00000};
      record_payload_q <= record_payload;
      record_tail_q <= record_tail;
    end
  end

  assign res.valid = record_valid_q;
  assign res.addr = record_addr_q;
  assign res.payload = record_payload_q;
  assign res.tail = record_tail_q;

  // RELEASE
  // The condition must hold for two cycles because res.idle may lag a record handshake by one.
  assign release_ready = busy_q[head_q] && fetched[head_q] && all_recorded && !cand_valid_q &&
      !prep_valid_q && !dec_valid_q && !record_valid_q && res.idle && !job.rrec_busy &&
      !job.cons_busy;
  assign release_fire = release_ready && release_ready_q && !release_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      head_q <= 1'b0;
      release_q <= 1'b0;
      release_ctx_q <= 1'b0;
      release_half_q <= 1'b0;
      release_ready_q <= 1'b0;
    end else begin
      release_ready_q <= release_ready && !release_fire && !release_q;
      release_q <= release_fire;
      if (release_fire) begin
        release_ctx_q  <= head_q;
        release_half_q <= head_ctx.half;
      end

      // The release of a context applies before a start in the same cycle.
      if (release_q) begin
        busy_q[release_ctx_q] <= 1'b0;
        if (busy_q[!release_ctx_q]) head_q <= !release_ctx_q;
        else if (slot.start) head_q <= slot.start_ctx;
      end else if (slot.start && !busy_q[head_q]) begin
        head_q <= slot.start_ctx;
      end
      if (slot.start) busy_q[slot.start_ctx] <= 1'b1;
    end
  end

  assign slot.ctx_busy = busy_q;
  assign slot.release_valid = release_q;
  assign slot.release_ctx = release_ctx_q;
  assign slot.release_half = release_half_q;

  // EVENTS AND ACTIVITY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.llr_missing <= 1'b0;
      evt.budget <= 1'b0;
      evt.slot_done <= 1'b0;
      evt.escalated <= 1'b0;
    end else begin
      evt.llr_missing <= prep_valid_q && rrec_wait_q && job.rrec_done && job.rrec_llr_missing &&
          !prep_kill;
      evt.budget <= |expire_now;
      evt.slot_done <= release_fire;
      evt.escalated <= escalate_now;
    end
  end

  assign pwr.sched_busy = |busy_q || !fetch_idle || cand_valid_q || prep_valid_q || dec_valid_q ||
      record_valid_q;
  assign drained = fetch_idle && !prep_valid_q && !dec_valid_q && !record_valid_q && res.idle &&
      !job.rrec_busy && !job.cons_busy;

endmodule
