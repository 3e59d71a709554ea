// Slot scheduler: slot contexts, job pipeline, records and slot release.
module atl_sched
  import atl_pkg::*;
  import atl_sched_pkg::*;
#(
    parameter int unsigned CAND_MAX = CandMax,  // table depth per context
    // A packet whose last beat meets a slot start reaches the written map up to seven cycles
    // after the start is seen here, so PBCH and UCI jobs read the map eight cycles after the start.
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

  // PBCH and UCI jobs of the head slot
  logic [PbchNum-1:0] pbch_enabled;
  logic [PbchNum-1:0] pbch_recorded;
  logic pbch_all_recorded;
  logic [UciCountWidth-1:0] uci_record_count;
  logic uci_all_recorded;

  assign head_ctx = slot.ctx[head_q];
  assign all_recorded = record_count == head_ctx.table_count;
  assign uci_all_recorded = uci_record_count == head_ctx.uci_count;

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
  logic uci_desc_valid;
  logic uci_desc_ctx;
  uci_idx_t uci_desc_index;
  logic uci_desc_err;
  uci_desc_t uci_desc;
  logic uci_invalid;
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
      .uci_valid(uci_desc_valid),
      .uci_ctx(uci_desc_ctx),
      .uci_index(uci_desc_index),
      .uci_err(uci_desc_err),
      .uci_desc(uci_desc),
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

  // A budget counts until its slot is released rather than until the last record is handed
  // over, because the slot ends only with the last write response. The release pulse and the
  // cycle after it cover the context until its busy flag drops.
  for (genvar c = 0; c < CtxNum; c++) begin : g_budget
    logic [BudgetWidth-1:0] next_elapsed;
    logic settled;

    assign next_elapsed = elapsed_q[c] + 1'b1;
    assign settled = (head_q == 1'(c) && release_fire) || (release_q && release_ctx_q == 1'(c));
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
  logic report_uci;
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
  // The lists are walked once the whole table is merged and the slot's PBCH and UCI jobs have
  // left for preparation or their records.
  logic dispatch_walk;
  logic read_valid;
  logic cand_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the masks and search space stay in the table
  cand_t cand;
  /* verilator lint_on UNUSEDSIGNAL */
  job_sum_t cand_sum;
  logic [StoreCces-1:0] cand_cces;
  entry_t cand_entry;
  logic cand_missing;
  logic cand_blocked;
  logic cand_fixed;
  logic cand_to_prep;
  logic cand_to_report;
  logic earlier_open;
  status_e cand_status;

  logic prep_valid;
  logic prep_open;
  logic dec_valid;
  logic dec_open;
  logic dec_chan_half;
  logic [CacheIdxWidth-1:0] dec_cons_entry;
  logic [StoreCces-1:0] found;
  logic stopped;
  logic hold;
  logic pbch_open;
  logic uci_open;

  assign hold = pwr.hold;
  assign dispatch_walk = busy_q[head_q] && merged[head_q] && !release_q && !hold && !uci_open &&
      !pbch_open;
  assign earlier_open = prep_open || dec_open;

  atl_sched_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .coreset(head_ctx.coreset),
      .written(llr.written[head_ctx.half]),
      .walk(dispatch_walk),
      .release_slot(release_q),
      .expired(head_expired),
      .found(found),
      .stopped(stopped),
      .earlier_open(earlier_open),
      .list_filled(list_filled),
      .list_head(list_head),
      .list_tail(list_tail),
      .read_entry(dispatch_entry),
      .read_ready(table_ready),
      .read_en(dispatch_load),
      .read_data(table_data),
      .read_job(table_job),
      .read_next(table_next),
      .read_valid(read_valid),
      .cand_valid(cand_valid),
      .cand(cand),
      .cand_job(cand_sum),
      .cand_cces(cand_cces),
      .cand_entry(cand_entry),
      .cand_missing(cand_missing),
      .cand_blocked(cand_blocked),
      .cand_fixed(cand_fixed),
      .cand_status(cand_status),
      .take(cand_to_prep || cand_to_report)
  );

  assign cand_to_prep = cand_valid && !cand.bad && !cand_missing && !head_expired &&
      !cand_blocked && !prep_valid && !hold;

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
  logic written_settled;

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
      .settled(written_settled),
      .invalid_record(pbch_invalid_record),
      .fetch_invalid(fetch_invalid || uci_invalid),
      .invalid(evt.invalid),
      .invalid_owed(pbch_invalid_owed)
  );

  assign pbch_to_prep = pbch_ready && !pbch_fixed && !prep_valid && !hold;

  // UCI CANDIDATE
  logic uci_ready;
  logic uci_fixed;
  status_e uci_status;
  job_t uci_job;
  logic uci_to_prep;
  logic uci_to_report;

  atl_sched_uci u_uci (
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
      .settled(written_settled),
      .pbch_open(pbch_open),
      .written(llr.written),
      .desc_valid(uci_desc_valid),
      .desc_ctx(uci_desc_ctx),
      .desc_index(uci_desc_index),
      .desc_err(uci_desc_err),
      .desc(uci_desc),
      .ready(uci_ready),
      .fixed(uci_fixed),
      .status(uci_status),
      .job(uci_job),
      .take(uci_to_prep || uci_to_report),
      .open(uci_open),
      .invalid(uci_invalid)
  );

  assign uci_to_prep = uci_ready && !uci_fixed && !prep_valid && !hold;

  // PREPARE
  logic prep_to_dec;
  logic prep_to_report;
  logic prep_report_req;
  logic prep_load;
  logic prep_other;
  job_t prep_job;
  logic prep_starts_2;
  logic [StoreCces-1:0] prep_cces;
  logic [CacheIdxWidth-1:0] prep_cons_entry;
  llr_sum_t prep_llr_sum;
  status_e prep_status;
  job_t cand_job;
  job_t other_job;

  // Job fields from the first entry and the job summary
  always_comb begin
    cand_job.uci = 1'b0;
    cand_job.pbch = 1'b0;
    cand_job.pbch_phase = '0;
    cand_job.entry = cand_entry;
    cand_job.ctx = head_q;
    cand_job.half = head_ctx.half;
    // Preparation writes the channel half that the decoding job does not read.
    cand_job.chan_half = dec_valid ? !dec_chan_half : 1'b0;
    cand_job.coreset = cand.coreset;
    cand_job.first_cce = cand.first_cce;
    cand_job.al = al_e'(cand.al);
    cand_job.a = cand.a;
    cand_job.k = cand.a + k_t'(CrcWidth);
    cand_job.e = al_to_e(al_e'(cand.al));
    cand_job.rm = rm_params(cand_job.k, cand_job.e);
    cand_job.c_init = cand.c_init;
    cand_job.rnti_mask = cand_sum.rnti_mask;
    cand_job.lsize = cand_sum.lsize;
  end

  // PBCH and UCI jobs are selected ahead of the table job, whose fields come later.
  always_comb begin
    other_job = pbch_ready ? pbch_job : uci_job;
    other_job.chan_half = dec_valid ? !dec_chan_half : 1'b0;
  end

  // The PBCH, UCI and table candidates are never held at once.
  assign prep_load  = cand_to_prep || pbch_to_prep || uci_to_prep;
  assign prep_other = pbch_ready || uci_ready;

  atl_sched_prep u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .load(prep_load),
      .load_job(prep_other ? other_job : cand_job),
      .load_starts_at_2(pbch_ready ? pbch_starts_2 : !uci_ready && cand_sum.starts_at_2),
      .load_cces(prep_other ? '0 : cand_cces),
      .expired(head_expired),
      .found(found),
      .stopped(stopped),
      .dec_valid(dec_valid),
      .dec_cons_entry(dec_cons_entry),
      .valid(prep_valid),
      .open(prep_open),
      .to_dec(prep_to_dec),
      .prep_job(prep_job),
      .starts_at_2(prep_starts_2),
      .cces(prep_cces),
      .cons_entry(prep_cons_entry),
      .llr_sum(prep_llr_sum),
      .report_req(prep_report_req),
      .report_take(prep_to_report),
      .report_status(prep_status)
  );

  // DECODE
  logic dec_report_req;
  logic dec_to_report;
  logic dec_pbch;
  logic dec_uci;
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
      .load_job(prep_job),
      .load_starts_at_2(prep_starts_2),
      .load_cons_entry(prep_cons_entry),
      .load_cces(prep_cces),
      .load_llr_sum(prep_llr_sum),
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
      .report_uci(dec_uci),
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

  // RECORDS
  // The decoder has the first claim on the record walk, then preparation, then dispatch.
  assign dec_to_report = dec_report_req && report_ready;
  assign prep_to_report = prep_report_req && report_ready && !dec_to_report;
  assign cand_to_report = cand_valid && cand_fixed && !hold && report_ready && !dec_to_report &&
      !prep_report_req;
  assign pbch_to_report = pbch_ready && pbch_fixed && !hold && report_ready && !dec_to_report &&
      !prep_report_req;
  assign uci_to_report = uci_ready && uci_fixed && !hold && report_ready && !dec_to_report &&
      !prep_report_req;
  assign report_load = dec_to_report || prep_to_report || cand_to_report || pbch_to_report ||
      uci_to_report;

  always_comb begin
    report_pbch = 1'b0;
    report_uci = 1'b0;
    report_llr_sum = '0;
    report_decoded = 1'b0;
    report_lsize = LSIZE_8_RSVD;
    report_escalated = 1'b0;
    report_cycles = '0;
    report_metric = '0;
    report_rnti_idx = '0;
    if (dec_to_report) begin
      report_pbch = dec_pbch;
      report_uci = dec_uci;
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
      report_pbch = prep_job.pbch;
      report_uci = prep_job.uci;
      report_llr_sum = prep_llr_sum;
      report_entry = prep_job.entry;
      report_a = prep_job.a;
      report_status = prep_status;
    end else if (prep_other) begin
      report_pbch = pbch_ready;
      report_uci = !pbch_ready;
      report_entry = other_job.entry;
      report_a = other_job.a;
      report_status = pbch_ready ? pbch_status : uci_status;
    end else begin
      report_entry  = cand_entry;
      report_a      = cand.a;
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
      .load_uci(report_uci),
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
      .uci_record_count(uci_record_count),
      .llr_missing(evt.llr_missing),
      .pbch_invalid(pbch_invalid_record)
  );

  // RELEASE
  // The condition must hold for two cycles because res.idle may lag a record handshake by one.
  assign release_ready = busy_q[head_q] && merged[head_q] && all_recorded && !read_valid &&
      !cand_valid && !pbch_open && pbch_all_recorded && !uci_open && uci_all_recorded &&
      !prep_valid && !dec_valid && report_idle && res.idle && !job.rrec_busy &&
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
      evt.budget <= '0;
      evt.slot_done <= 1'b0;
    end else begin
      evt.budget <= expire_now;
      evt.slot_done <= release_fire;
    end
  end

  // A start waiting in the registers wakes the scheduler through the power unit, not through
  // this flag, so no input of the unit reaches it.
  assign pwr.sched_busy = |busy_q || !fetch_idle || read_valid || cand_valid ||
      prep_valid || dec_valid || !report_idle || pbch_invalid_owed;
  // The idle flags of the result writer and the preparing units join at the power unit.
  assign drained = fetch_idle && !prep_valid && !dec_valid && report_idle;

endmodule
