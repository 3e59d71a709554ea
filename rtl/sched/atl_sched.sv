// Slot scheduler: slot contexts, job pipeline, records and slot release.
module atl_sched
  import atl_pkg::*;
  import atl_sched_pkg::*;
#(
    parameter int unsigned CAND_MAX = CandMax,  // table depth per context
    // A packet whose last beat meets a slot start reaches the written map up to seven cycles
    // after the start is seen here, so PBCH jobs read the map eight cycles after the start.
    parameter int unsigned PBCH_SETTLE = 8
) (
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
    atl_llr_rd_if.sched   llr,

    output logic drained  // no fetch, job or record in flight here, for the Q-channel drain
);

  // SLOT CONTEXTS
  logic [CtxNum-1:0] busy_q;
  logic head_q;  // oldest busy context
  /* verilator lint_off UNUSEDSIGNAL */  // the table address and budget are used by the fetch unit
  slot_ctx_t head_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth:0] record_count;
  logic all_recorded;
  logic release_q;
  logic release_ctx_q;
  logic release_half_q;
  logic release_ready_q;
  logic release_ready;
  logic release_fire;

  // PBCH jobs of the head slot
  logic [PbchNum-1:0] pbch_enabled;
  logic [PbchNum-1:0] pbch_recorded;
  logic pbch_all_recorded;
  logic pbch_open;

  assign head_ctx = slot.ctx[head_q];
  assign all_recorded = record_count == head_ctx.table_count;

  for (genvar p = 0; p < PbchNum; p++) begin : g_pbch_enabled
    assign pbch_enabled[p] = head_ctx.pbch[p].enable;
  end

  assign pbch_all_recorded = (pbch_recorded | ~pbch_enabled) == '1;

  // FETCH AND MERGE
  logic entry_valid;
  logic entry_ctx;
  entry_t entry;
  cand_t entry_data;
  logic table_ready;
  cand_t table_data;
  job_sum_t table_job;
  entry_t table_next;
  logic [ListNum-1:0] list_filled;
  entry_t [ListNum-1:0] list_head;
  entry_t [ListNum-1:0] list_tail;
  logic [CtxNum-1:0] fetched;
  logic [CtxNum-1:0] merging;
  logic [CtxNum-1:0] merged;
  logic fetch_idle;
  logic fetch_invalid;
  entry_t dispatch_entry;
  logic dispatch_load;
  entry_t member;
  entry_t member_next;
  logic member_last;
  rnti_mask_t member_mask;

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
      .entry_valid(entry_valid),
      .entry_ctx(entry_ctx),
      .entry(entry),
      .entry_data(entry_data),
      .fetched(fetched),
      .idle(fetch_idle),
      .desc_err(evt.desc_err),
      .invalid(fetch_invalid)
  );

  atl_sched_table #(
      .CAND_MAX(CAND_MAX)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(slot.ctx),
      .start(slot.start),
      .start_ctx(slot.start_ctx),
      .entry_valid(entry_valid),
      .entry_ctx(entry_ctx),
      .entry(entry),
      .entry_data(entry_data),
      .read_ctx(head_q),
      .read_entry(dispatch_entry),
      .read_ready(table_ready),
      .read_en(dispatch_load),
      .read_data(table_data),
      .read_job(table_job),
      .read_next(table_next),
      .list_filled(list_filled),
      .list_head(list_head),
      .list_tail(list_tail),
      .member(member),
      .member_next(member_next),
      .member_last(member_last),
      .member_mask(member_mask),
      .merging(merging)
  );

  // A slot is merged once its last descriptor has left the link stage.
  assign merged = fetched & ~merging;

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
    assign settled = head_q == 1'(c) && merged[c] && all_recorded && pbch_all_recorded;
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

  // REPORT
  logic report_load;
  logic report_pbch;
  llr_sum_t report_llr_sum;
  logic report_ready;
  logic report_done;
  logic report_idle;
  entry_t report_entry;
  status_e report_status;
  logic report_decoded;
  a_t report_a;
  lsize_e report_lsize;
  logic report_escalated;
  logic [CyclesWidth-1:0] report_cycles;
  metric_t report_metric;
  rnti_idx_t report_rnti_idx;

  // DISPATCH
  // The lists are walked once the whole table is merged and the slot's PBCH jobs have left for
  // preparation or their records: bad entries, then AL 16 down to AL 1.
  list_t list_q;
  entry_t list_entry_q;
  logic list_at_head_q;
  logic list_active;
  list_t list_index;
  logic list_last;
  logic dispatch_step;
  logic read_valid_q;
  entry_t read_entry_q;
  job_sum_t read_job_q;
  logic cand_valid_q;
  cand_t cand_q;
  job_sum_t cand_job_q;
  logic [StoreCces-1:0] cand_cces_q;
  entry_t cand_entry_q;
  logic cand_missing;
  logic cand_blocked;
  logic cand_fixed;
  logic cand_to_prep;
  logic cand_to_report;
  logic earlier_open;
  status_e cand_status;

  logic prep_valid_q;
  logic prep_dead;
  logic dec_valid;
  logic dec_open;
  logic dec_chan_half;
  logic [CacheIdxWidth-1:0] dec_cons_entry;
  logic [StoreCces-1:0] found;
  logic stopped;
  logic hold;

  assign hold = pwr.hold;

  assign list_active = list_q < list_t'(ListNum);
  assign list_index = list_active ? list_q : '0;
  assign dispatch_entry = list_at_head_q ? list_head[list_index] : list_entry_q;
  assign list_last = dispatch_entry == list_tail[list_index];

  // An entry is read from the macro only when the candidate register is free in the next cycle.
  assign dispatch_step = busy_q[head_q] && merged[head_q] && !release_q && !hold && list_active &&
      table_ready && !read_valid_q && (!cand_valid_q || cand_to_prep || cand_to_report) &&
      !pbch_open;
  assign dispatch_load = dispatch_step && list_filled[list_index];

  // A job overlapping the found map, or meeting a stopped slot, is skipped only when every
  // earlier job is decided, because an earlier job may still turn into a budget stop.
  assign earlier_open = prep_valid_q && !prep_dead || dec_open;
  assign cand_missing = (cand_cces_q & ~llr.written[head_ctx.half]) != '0;
  assign cand_blocked = (cand_cces_q & found) != '0 || stopped;

  always_comb begin
    cand_fixed = 1'b1;
    cand_status = ST_SKIPPED;
    case (cand_state(
        cand_q
    ))
      CAND_INVALID: cand_status = ST_INVALID;
      CAND_DESC_ERROR: cand_status = ST_DESC_ERROR;
      default: begin
        if (cand_missing) cand_status = ST_LLR_MISSING;
        else if (head_expired) cand_status = ST_BUDGET;
        else if (cand_blocked) cand_fixed = !earlier_open;
        else cand_fixed = 1'b0;
      end
    endcase
  end

  assign cand_to_prep = cand_valid_q && !cand_q.bad && !cand_missing && !head_expired &&
      !cand_blocked && !prep_valid_q && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      read_entry_q   <= '0;
      cand_valid_q   <= 1'b0;
      cand_entry_q   <= '0;
      list_q         <= '0;
      list_entry_q   <= '0;
      list_at_head_q <= 1'b1;
    end else begin
      read_valid_q <= dispatch_load;
      if (dispatch_load) read_entry_q <= dispatch_entry;

      if (read_valid_q) begin
        cand_valid_q <= 1'b1;
        cand_entry_q <= read_entry_q;
      end else if (cand_to_prep || cand_to_report) begin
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
    if (dispatch_load) read_job_q <= table_job;
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      cand_q <= table_data;
      cand_job_q <= read_job_q;
      cand_cces_q <= cce_window(head_ctx.coreset[table_data.coreset].store_base +
                                table_data.first_cce, table_data.al);
    end
  end

  // PBCH CANDIDATE
  logic pbch_ready;
  logic pbch_fixed;
  status_e pbch_status;
  job_t pbch_job;
  logic pbch_starts_2;
  logic pbch_to_prep;
  logic pbch_to_report;
  logic pbch_invalid_record;
  logic pbch_invalid_owed;

  atl_sched_pbch #(
      .SETTLE(PBCH_SETTLE)
  ) u_pbch (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(slot.ctx),
      .busy(busy_q),
      .head(head_q),
      .start(slot.start),
      .start_ctx(slot.start_ctx),
      .release_slot(release_q),
      .hold(hold),
      .expired(head_expired),
      .written(llr.written),
      .ready(pbch_ready),
      .fixed(pbch_fixed),
      .status(pbch_status),
      .job(pbch_job),
      .starts_at_2(pbch_starts_2),
      .take(pbch_to_prep || pbch_to_report),
      .open(pbch_open),
      .invalid_record(pbch_invalid_record),
      .fetch_invalid(fetch_invalid),
      .invalid(evt.invalid),
      .invalid_owed(pbch_invalid_owed)
  );

  assign pbch_to_prep = pbch_ready && !pbch_fixed && !prep_valid_q && !hold;

  // PREPARE
  job_t prep_job_q;
  logic prep_starts_2_q;
  logic [StoreCces-1:0] prep_cces_q;
  logic rrec_req_q;
  logic rrec_wait_q;
  logic cons_req_q;
  logic cons_wait_q;
  logic prep_missing_q;
  logic prep_budget_q;
  logic prep_skipped_q;
  logic prep_floor_q;  // PBCH job below the LLR magnitude floor
  llr_sum_t prep_llr_sum_q;
  logic prep_reported_q;
  logic prep_cons_have_q;
  logic [CacheIdxWidth-1:0] prep_cons_entry_q;
  logic prep_running;
  logic prep_turn;
  logic prep_blocked;
  logic prep_skip;
  logic prep_kill;
  logic prep_to_dec;
  logic prep_to_report;
  logic prep_free;
  logic prep_load;
  job_t cand_job;
  job_t prep_pbch_job;

  assign prep_running = rrec_req_q || rrec_wait_q || cons_req_q || cons_wait_q;
  assign prep_dead = prep_missing_q || prep_budget_q || prep_skipped_q || prep_floor_q;
  assign prep_kill = prep_valid_q && !prep_dead && head_expired;
  assign prep_turn = prep_valid_q && !prep_running && !prep_dead && !head_expired && !dec_valid;
  assign prep_blocked = !prep_job_q.pbch && ((prep_cces_q & found) != '0 || stopped);
  assign prep_skip = prep_turn && prep_blocked;
  assign prep_to_dec = prep_turn && !prep_blocked;
  assign prep_free = prep_valid_q && !prep_running && prep_dead &&
      (prep_reported_q || prep_to_report);

  // Job fields from the first entry and the job summary
  always_comb begin
    cand_job.uci = 1'b0;
    cand_job.pbch = 1'b0;
    cand_job.pbch_phase = '0;
    cand_job.entry = cand_entry_q;
    cand_job.ctx = head_q;
    cand_job.half = head_ctx.half;
    // Preparation writes the channel half that the decoding job does not read.
    cand_job.chan_half = dec_valid ? !dec_chan_half : 1'b0;
    cand_job.coreset = cand_q.coreset;
    cand_job.first_cce = cand_q.first_cce;
    cand_job.al = al_e'(cand_q.al);
    cand_job.a = cand_q.a;
    cand_job.k = cand_q.a + k_t'(CrcWidth);
    cand_job.e = al_to_e(al_e'(cand_q.al));
    cand_job.rm = rm_params(cand_job.k, cand_job.e);
    cand_job.c_init = cand_q.c_init;
    cand_job.rnti_mask = cand_job_q.rnti_mask;
    cand_job.lsize = cand_job_q.lsize;
  end

  always_comb begin
    prep_pbch_job = pbch_job;
    prep_pbch_job.chan_half = dec_valid ? !dec_chan_half : 1'b0;
  end

  // A PBCH candidate and a table candidate are never held at once.
  assign prep_load = cand_to_prep || pbch_to_prep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      rrec_req_q <= 1'b0;
      rrec_wait_q <= 1'b0;
      cons_req_q <= 1'b0;
      cons_wait_q <= 1'b0;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_skipped_q <= 1'b0;
      prep_floor_q <= 1'b0;
      prep_reported_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_cons_entry_q <= '0;
      prep_starts_2_q <= 1'b0;
    end else if (prep_load) begin
      prep_valid_q <= 1'b1;
      rrec_req_q <= 1'b1;
      cons_req_q <= 1'b1;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_skipped_q <= 1'b0;
      prep_floor_q <= 1'b0;
      prep_reported_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_starts_2_q <= pbch_ready ? pbch_starts_2 : cand_job_q.starts_at_2;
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
        else if (job.rrec_below_floor && prep_job_q.pbch) prep_floor_q <= 1'b1;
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
      if (prep_skip) prep_skipped_q <= 1'b1;
      if (prep_to_report) prep_reported_q <= 1'b1;
      if (prep_to_dec || prep_free) begin
        prep_valid_q <= 1'b0;
        prep_cons_have_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep_load) begin
      prep_job_q  <= pbch_ready ? prep_pbch_job : cand_job;
      prep_cces_q <= cand_cces_q;
    end
    if (rrec_wait_q && job.rrec_done) prep_llr_sum_q <= job.rrec_llr_sum;
  end

  assign job.job = prep_job_q;
  assign job.rrec_valid = rrec_req_q && !prep_kill;
  assign job.cons_valid = cons_req_q && !prep_kill;
  assign job.cancel = prep_kill && prep_running;

  // DECODE
  logic dec_report_req;
  logic dec_to_report;
  logic dec_pbch;
  llr_sum_t dec_llr_sum;
  entry_t dec_entry;
  status_e dec_status;
  logic dec_decoded;
  a_t dec_a;
  lsize_e dec_lsize;
  logic dec_escalated;
  logic [CyclesWidth-1:0] dec_cycles;
  metric_t dec_metric;
  rnti_idx_t dec_rnti_idx;
  payload_t dec_payload;

  atl_sched_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .dec(dec),
      .esc(esc),
      .rnti(head_ctx.rnti),
      .expected(head_ctx.expected),
      .et_enable(head_ctx.et_enable),
      .esc_enable(head_ctx.esc_enable),
      .esc_threshold(head_ctx.esc_threshold),
      .esc_threshold_l4(head_ctx.esc_threshold_l4),
      .expired(head_expired),
      .release_slot(release_q),
      .load(prep_to_dec),
      .load_job(prep_job_q),
      .load_starts_at_2(prep_starts_2_q),
      .load_cons_entry(prep_cons_entry_q),
      .load_cces(prep_cces_q),
      .load_llr_sum(prep_llr_sum_q),
      .valid(dec_valid),
      .open(dec_open),
      .chan_half(dec_chan_half),
      .cons_entry(dec_cons_entry),
      .found(found),
      .stopped(stopped),
      .report_req(dec_report_req),
      .report_take(dec_to_report),
      .report_done(report_done),
      .report_pbch(dec_pbch),
      .report_entry(dec_entry),
      .report_status(dec_status),
      .report_decoded(dec_decoded),
      .report_a(dec_a),
      .report_lsize(dec_lsize),
      .report_escalated(dec_escalated),
      .report_cycles(dec_cycles),
      .report_metric(dec_metric),
      .report_rnti_idx(dec_rnti_idx),
      .report_payload(dec_payload),
      .report_llr_sum(dec_llr_sum),
      .escalated(evt.escalated)
  );

  // Construction entries of the prepared and the decoding job
  always_comb begin
    job.cons_lock = '0;
    if (prep_valid_q && prep_cons_have_q) job.cons_lock[prep_cons_entry_q] = 1'b1;
    if (dec_valid) job.cons_lock[dec_cons_entry] = 1'b1;
  end

  // RECORDS
  // The decoder has the first claim on the record walk, then preparation, then dispatch.
  assign dec_to_report = dec_report_req && report_ready;
  assign prep_to_report = prep_valid_q && prep_dead && !prep_reported_q && report_ready &&
      !dec_to_report;
  assign cand_to_report = cand_valid_q && cand_fixed && !hold && report_ready && !dec_to_report &&
      !(prep_valid_q && prep_dead && !prep_reported_q);
  assign pbch_to_report = pbch_ready && pbch_fixed && !hold && report_ready && !dec_to_report &&
      !(prep_valid_q && prep_dead && !prep_reported_q);
  assign report_load = dec_to_report || prep_to_report || cand_to_report || pbch_to_report;

  always_comb begin
    report_pbch = 1'b0;
    report_llr_sum = '0;
    report_decoded = 1'b0;
    report_lsize = LSIZE_8_RSVD;
    report_escalated = 1'b0;
    report_cycles = '0;
    report_metric = '0;
    report_rnti_idx = '0;
    if (dec_to_report) begin
      report_pbch = dec_pbch;
      report_llr_sum = dec_llr_sum;
      report_entry = dec_entry;
      report_status = dec_status;
      report_a = dec_a;
      report_decoded = dec_decoded;
      report_lsize = dec_lsize;
      report_escalated = dec_escalated;
      report_cycles = dec_cycles;
      report_metric = dec_metric;
      report_rnti_idx = dec_rnti_idx;
    end else if (prep_to_report) begin
      report_pbch = prep_job_q.pbch;
      report_llr_sum = prep_llr_sum_q;
      report_entry = prep_job_q.entry;
      report_a = prep_job_q.a;
      if (prep_missing_q) report_status = ST_LLR_MISSING;
      else if (prep_budget_q) report_status = ST_BUDGET;
      else if (prep_floor_q) report_status = ST_NOT_FOUND;
      else report_status = ST_SKIPPED;
    end else if (pbch_ready) begin
      report_pbch = 1'b1;
      report_entry = pbch_job.entry;
      report_a = pbch_job.a;
      report_status = pbch_status;
    end else begin
      report_entry  = cand_entry_q;
      report_a      = cand_q.a;
      report_status = cand_status;
    end
  end

  atl_sched_report u_report (
      .clk(clk),
      .rst_n(rst_n),
      .res(res),
      .result_row(head_ctx.result_addr[AxiAddrWidth-1:5]),
      .seq(head_ctx.seq),
      .rnti(head_ctx.rnti),
      .pbch(head_ctx.pbch),
      .release_slot(release_q),
      .load(report_load),
      .ready(report_ready),
      .load_pbch(report_pbch),
      .load_entry(report_entry),
      .load_status(report_status),
      .load_decoded(report_decoded),
      .load_a(report_a),
      .load_lsize(report_lsize),
      .load_escalated(report_escalated),
      .load_cycles(report_cycles),
      .load_metric(report_metric),
      .load_rnti_idx(report_rnti_idx),
      .load_llr_sum(report_llr_sum),
      .payload(dec_payload),
      .member(member),
      .member_next(member_next),
      .member_last(member_last),
      .member_mask(member_mask),
      .done(report_done),
      .idle(report_idle),
      .record_count(record_count),
      .pbch_recorded(pbch_recorded),
      .llr_missing(evt.llr_missing),
      .pbch_invalid(pbch_invalid_record)
  );

  // RELEASE
  // The condition must hold for two cycles because res.idle may lag a record handshake by one.
  assign release_ready = busy_q[head_q] && merged[head_q] && all_recorded && !read_valid_q &&
      !cand_valid_q && !pbch_open && pbch_all_recorded &&
      !prep_valid_q && !dec_valid && report_idle && res.idle && !job.rrec_busy &&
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
      evt.budget <= 1'b0;
      evt.slot_done <= 1'b0;
    end else begin
      evt.budget <= |expire_now;
      evt.slot_done <= release_fire;
    end
  end

  // A start waiting in the registers wakes the scheduler through the power unit, not through
  // this flag, so no input of the unit reaches it.
  assign pwr.sched_busy = |busy_q || !fetch_idle || read_valid_q || cand_valid_q ||
      prep_valid_q || dec_valid || !report_idle || pbch_invalid_owed;
  // The idle flags of the result writer and the preparing units join at the power unit.
  assign drained = fetch_idle && !prep_valid_q && !dec_valid && report_idle;

endmodule
