// Assertions for the slot scheduler.
module atl_sched_chk
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor reads
    input logic                    arvalid,
    input logic                    arready,
    input logic [  AxiIdWidth-1:0] arid,
    input logic [AxiAddrWidth-1:0] araddr,
    input logic [             7:0] arlen,
    input logic [             2:0] arsize,
    input logic [             1:0] arburst,
    input logic [             3:0] arcache,
    input logic                    rvalid,
    input logic                    rready,
    input logic                    rlast,

    // Preparation
    input job_t job,
    input logic rrec_valid,
    input logic rrec_ready,
    input logic cons_valid,
    input logic cons_ready,
    input logic cancel,
    input logic rrec_busy,

    // Decode
    input logic                     dec_start,
    input logic                     dec_ready,
    input logic                     dec_done,
    input logic [CacheIdxWidth-1:0] dec_cons_entry,
    input logic [   NLog2Width-1:0] dec_n_log2,
    input logic                     dec_chan_half,
    input logic [ CacheEntries-1:0] cons_lock,

    // Records
    input logic                            res_valid,
    input logic                            res_ready,
    input logic         [AxiAddrWidth-1:0] res_addr,
    input record_tail_t                    res_tail,
    input logic                            res_idle,
    input cell_id_t                        res_cell_id,
    input logic                            res_lmax64,

    // Slots
    input logic                          start,
    input logic                          start_ctx,
    input logic      [       CtxNum-1:0] ctx_busy,
    input logic                          release_valid,
    input logic                          release_ctx,
    input logic                          head,
    input logic      [              6:0] head_count,
    input logic      [ AxiAddrWidth-1:5] head_result_row,  // result address without its low bits
    input pbch_cfg_t [      PbchNum-1:0] head_pbch,
    input logic      [UciCountWidth-1:0] head_uci_count,
    input logic      [       CtxNum-1:0] budget,  // budget event of each context

    // Merging, found map and early stop of the head slot
    input logic                 head_merged,
    input logic                 table_write,
    input logic                 dispatch_load,
    input logic                 prep_to_dec,
    input logic [StoreCces-1:0] prep_cces,
    input logic [StoreCces-1:0] found,
    input logic                 stopped,
    input logic                 found_mark,
    input logic [StoreCces-1:0] mark_cces,
    input logic                 dec_pbch,
    input logic                 dec_uci,
    input logic                 escalated,
    input logic                 prep_valid,
    input logic                 prep_single,    // the prepared job is a PBCH or UCI job

    // INVALID events of the descriptor checks, and of PBCH records waiting for a free cycle
    input logic table_invalid,
    input logic uci_invalid,
    input logic pbch_invalid_record,
    input logic pbch_invalid_owed_full,

    // UCI descriptor check stage
    input logic uci_desc_valid,
    input logic uci_check_valid,

    // Candidate stage
    input logic cand_valid,
    input logic pbch_ready,
    input logic uci_ready,

    // Record walk loads
    input logic   report_load,
    input logic   report_pbch,
    input logic   report_uci,
    input entry_t report_entry,

    // Escalation settings at the power unit and in the head slot
    input logic                dec_valid,             // the decode stage holds a job
    input logic                esc_valid,
    input logic                esc_enable,
    input metric_t [AlNum-1:0] esc_threshold,
    input metric_t [AlNum-1:0] esc_threshold_l4,
    input logic                head_esc_enable,
    input metric_t [AlNum-1:0] head_esc_threshold,
    input metric_t [AlNum-1:0] head_esc_threshold_l4,

    // Formal twins
    input logic hold,
    input logic rrec_done,
    input logic cons_done
);

  // RESET EXIT
  logic past_reset;  // rst_n was low at the edge before

  always_ff @(posedge clk) past_reset <= !rst_n;

  // AXI READ RULES
  logic [2:0] bursts;
  logic ar_take;
  logic r_end;

  assign ar_take = arvalid && arready;
  assign r_end   = rvalid && rready && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) bursts <= '0;
    else bursts <= bursts + 3'(ar_take) - 3'(r_end);
  end

  a_two_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) bursts <= 3'd2);

  a_read_needs_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> bursts != '0);

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd15);

  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 13'(araddr[11:0]) + ((13'(arlen) + 13'd1) << 4) <= 13'd4096);

  a_fixed_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == '0 && arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011 &&
      araddr[3:0] == '0);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  // PREPARATION HANDSHAKES
  // Each ready is its unit's registered idle flag, with no cancel or reset term. The
  // scheduler offers no job under a cancel or in the first cycle after reset, so a handshake
  // below is taken on valid and ready alone.
  a_no_offer_in_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> !rrec_valid && !cons_valid);

  a_no_offer_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_reset |-> !rrec_valid && !cons_valid);

  a_rrec_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_valid && !rrec_ready |=> rrec_valid || cancel);

  a_cons_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_valid && !cons_ready |=> cons_valid || cancel);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rrec_valid && !rrec_ready || cons_valid && !cons_ready) |=> cancel || $stable(
      job
  ));

  // DECODE
  logic decoding;

  always_ff @(posedge clk) begin
    if (!rst_n) decoding <= 1'b0;
    else if (dec_start) decoding <= 1'b1;
    else if (dec_done) decoding <= 1'b0;
  end

  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start |-> dec_ready && !decoding);

  a_decode_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) decoding && !dec_done |=> $stable(
      dec_cons_entry
  ) && $stable(
      dec_n_log2
  ) && $stable(
      dec_chan_half
  ));

  a_decode_entry_locked :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> cons_lock[dec_cons_entry]);

  a_chan_half_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && (rrec_valid && rrec_ready) |-> job.chan_half != dec_chan_half);

  // RECORDS, ONE PER ENTRY, ENABLED PBCH JOB AND UCI JOB
  // Row r holds the record of table entry r, rows 64 and 65 those of the PBCH jobs and rows
  // 66 to 81 those of the UCI jobs.
  localparam int unsigned RowNum = CandMax + PbchNum + UciNum;

  logic [RowNum-1:0] written;
  logic [RowNum-1:0] expected;
  logic record_take;
  logic [6:0] record_row;
  logic record_known;

  assign record_take = res_valid && res_ready;

  always_comb begin
    if (res_tail.uci) begin
      record_row   = 7'(UciRecordBase) + 7'(res_tail.entry[UciIdxWidth-1:0]);
      record_known = !res_tail.pbch && 7'(res_tail.entry) < 7'(head_uci_count);
    end else if (res_tail.pbch) begin
      record_row   = 7'(PbchRecordBase) + 7'(res_tail.entry[0]);
      record_known = res_tail.entry < entry_t'(PbchNum) && head_pbch[res_tail.entry[0]].enable;
    end else begin
      record_row   = 7'(res_tail.entry);
      record_known = 7'(res_tail.entry) < head_count;
    end
  end

  for (genvar i = 0; i < CandMax; i++) begin : g_expected
    assign expected[i] = 7'(i) < head_count;
  end

  for (genvar p = 0; p < PbchNum; p++) begin : g_expected_pbch
    assign expected[CandMax+p] = head_pbch[p].enable;
  end

  for (genvar u = 0; u < UciNum; u++) begin : g_expected_uci
    assign expected[UciRecordBase+u] = 5'(u) < head_uci_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (release_valid) written <= '0;
    else if (record_take) written[record_row] <= 1'b1;
  end

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_addr
  ) && $stable(
      res_tail
  ));

  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> !written[record_row]);

  a_record_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> record_known);

  a_record_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_addr == {head_result_row, 5'b00000} + (AxiAddrWidth'(record_row) << 5));

  // PBCH RECORDS
  a_pbch_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_tail.pbch |-> res_tail.a == a_t'(PbchA) && res_tail.rnti == '0 &&
      res_tail.rnti_idx == '0 && res_tail.status != ST_SKIPPED &&
      res_tail.status != ST_DESC_ERROR && res_cell_id == head_pbch[res_tail.entry[0]].cell_id &&
      res_lmax64 == head_pbch[res_tail.entry[0]].lmax64);

  a_pbch_llr_sum_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_tail.status != ST_FOUND && res_tail.status != ST_NOT_FOUND |->
      res_tail.llr_sum == '0 && res_tail.llr_sum_hi == '0);

  a_dci_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_tail.pbch && !res_tail.uci |-> res_tail.llr_sum == '0 &&
      res_tail.llr_sum_hi == '0 && res_cell_id == '0 && !res_lmax64);

  // UCI RECORDS
  a_uci_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_tail.uci |-> !res_tail.pbch && res_tail.rnti == '0 &&
      res_tail.rnti_idx == '0 && !res_tail.escalated && res_tail.status != ST_SKIPPED &&
      res_cell_id == '0 && !res_lmax64 && (res_tail.status != ST_DESC_ERROR || res_tail.a == '0));

  a_pbch_llr_sum_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_tail.pbch |-> res_tail.llr_sum_hi == '0);

  a_pbch_invalid_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbch_invalid_record |-> !pbch_invalid_owed_full);

  // The two descriptor checks share one INVALID pulse, which counts one entry or UCI job.
  a_invalid_checks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_invalid && uci_invalid));

  // SLOTS
  a_start_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !ctx_busy[start_ctx] || release_valid && release_ctx == start_ctx);

  a_release_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> ctx_busy[release_ctx] && release_ctx == head);

  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> written == expected && res_idle && !res_valid && !rrec_busy);

  // A context raises its budget event at most once per slot, while the slot is busy and before
  // the slot_done pulse of its release.
  logic [CtxNum-1:0] budget_counted;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CtxNum; c++) begin
      if (!rst_n || start && start_ctx == 1'(c)) budget_counted[c] <= 1'b0;
      else if (budget[c]) budget_counted[c] <= 1'b1;
    end
  end

  for (genvar c = 0; c < CtxNum; c++) begin : g_budget
    a_budget_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        budget[c] |-> ctx_busy[c] && !budget_counted[c] &&
            !(release_valid && release_ctx == 1'(c)));
  end

  a_uci_count_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) head_uci_count <= 5'(UciNum));

  // The check stage holds only a descriptor that arrived in the cycle before, also right
  // after reset, because a stale check would write a job and could raise INVALID.
  a_uci_check_follows_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      uci_check_valid |-> !past_reset && $past(uci_desc_valid));

  // PBCH JOBS AHEAD OF TABLE JOBS
  // A PBCH job has passed once rate recovery took it or the record walk loaded its record,
  // which it does without a decode for a job that cannot start. Either may happen in the cycle
  // in which a later job is taken. The result writer may hold the record back for as long as
  // the AXI subordinate stalls, so the record's take is no mark of order.
  logic [PbchNum-1:0] pbch_passed;
  logic [PbchNum-1:0] pbch_pass;
  logic [PbchNum-1:0] pbch_waiting;
  logic rrec_take;

  assign rrec_take = rrec_valid && rrec_ready;

  for (genvar p = 0; p < PbchNum; p++) begin : g_pbch_passed
    assign pbch_pass[p] = rrec_take && job.pbch && job.entry == entry_t'(p) ||
        report_load && report_pbch && report_entry == entry_t'(p);
    assign pbch_waiting[p] = head_pbch[p].enable && !pbch_passed[p] && !pbch_pass[p];

    always_ff @(posedge clk) begin
      if (!rst_n || release_valid) pbch_passed[p] <= 1'b0;
      else if (pbch_pass[p]) pbch_passed[p] <= 1'b1;
    end
  end

  a_pbch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_take && !job.pbch |-> pbch_waiting == '0);

  a_pbch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_take && job.pbch && job.entry != '0 |-> !pbch_waiting[0]);

  a_pbch_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_valid && job.pbch |-> job.entry < entry_t'(PbchNum) && job.al == AL_8 &&
      job.coreset == '0 && job.a == a_t'(PbchA) && job.k == k_t'(PbchK) &&
      job.e == e_t'(PbchE) && job.rm == rm_params(
      k_t'(PbchK), e_t'(PbchE)
  ) && job.rnti_mask == '0 && job.first_cce == head_pbch[job.entry[0]].first_cce &&
      job.c_init == cinit_t'(head_pbch[job.entry[0]].cell_id) &&
      job.pbch_phase == head_pbch[job.entry[0]].phase && job.lsize == lsize_of(
      head_pbch[job.entry[0]].lsize
  ));

  a_pbch_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n) found_mark |-> !dec_pbch);

  // The preparation load and the record select pick the PBCH job on its ready alone.
  a_pbch_or_table_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !(cand_valid && pbch_ready));

  // UCI JOBS AFTER THE PBCH JOBS AND AHEAD OF TABLE JOBS
  // A UCI job has passed once rate recovery took it or the record walk loaded its record. Both
  // can happen in one cycle for two jobs. A record load may overtake the rate recovery take of
  // an earlier job, so the order is checked at rate recovery takes.
  logic [UciNum-1:0] uci_passed;
  logic [UciNum-1:0] uci_pass;
  logic [UciNum-1:0] uci_taken;
  logic [UciNum-1:0] uci_waiting;
  logic uci_in_order;

  for (genvar u = 0; u < UciNum; u++) begin : g_uci_passed
    assign uci_taken[u] = rrec_take && job.uci && job.entry == entry_t'(u);
    assign uci_pass[u] = uci_taken[u] || report_load && report_uci && report_entry == entry_t'(u);
    assign uci_waiting[u] = 5'(u) < head_uci_count && !uci_passed[u];

    always_ff @(posedge clk) begin
      if (!rst_n || release_valid) uci_passed[u] <= 1'b0;
      else if (uci_pass[u]) uci_passed[u] <= 1'b1;
    end
  end

  always_comb begin
    uci_in_order = 1'b1;
    for (int u = 0; u < UciNum; u++) begin
      for (int v = 0; v < u; v++) begin
        if (uci_taken[u] && uci_waiting[v] && !uci_pass[v]) uci_in_order = 1'b0;
      end
    end
  end

  a_uci_after_pbch :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_take && job.uci |-> pbch_waiting == '0);

  a_uci_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_take && !job.pbch && !job.uci |-> uci_waiting == '0);

  a_uci_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) uci_in_order);

  a_uci_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_valid && job.uci |-> !job.pbch && 7'(job.entry) < 7'(head_uci_count) &&
      job.al == AL_1 && job.coreset == '0 && job.c_init == '0 && job.rnti_mask == '0 &&
      job.pbch_phase == '0 && job.k == uci_k(
      job.a
  ) && job.a >= a_t'(AMin) && job.a <= a_t'(AMax) && job.e <= e_t'(UciEMax) &&
      job.rm == rm_params_nmax(
      job.k, job.e, 1'b1
  ) && job.rm.n_log2 <= 4'(NMaxLog2) && job.lsize != LSIZE_8_RSVD);

  a_uci_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n) found_mark |-> !dec_uci);

  a_uci_never_escalates :
  assert property (@(posedge clk) disable iff (!rst_n) escalated |-> !dec_uci);

  a_uci_or_other_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) uci_ready |-> !cand_valid && !pbch_ready);

  // The windows of PBCH and UCI jobs are zero from preparation on.
  a_window_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_single |-> prep_cces == '0);

  // MERGING
  // No entry leaves the table before the last descriptor of the slot has passed the merge.
  a_dispatch_merged :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_load |-> head_merged);

  // The candidate macro has one port, and a dispatch read must not meet a descriptor write.
  a_table_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_load |-> !table_write);

  // PBCH jobs do not wait for the descriptors, and a UCI job waits only for its own.
  a_prepare_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rrec_valid || cons_valid) && !job.pbch && !job.uci || dec_start && !dec_pbch && !dec_uci
      |-> head_merged);

  // FOUND MAP AND EARLY STOP
  a_decode_clear_of_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_to_dec |-> (prep_cces & found) == '0 && !stopped);

  a_mark_eight_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) found_mark |-> $countones(mark_cces) <= 8);

  a_found_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid |=> (found & $past(
      found
  )) == $past(
      found
  ));

  a_found_only_marked :
  assert property (@(posedge clk) disable iff (!rst_n) !found_mark |=> found == $past(
      found
  ) || $past(
      release_valid
  ) && found == '0);

  a_stop_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopped && !release_valid && !start |=> stopped);

  a_release_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |=> !release_valid);

  // ESCALATION SETTINGS
  // The power unit sees the head slot's settings one scheduler edge late. esc_valid keeps the
  // last decode's flag through a release, a new start and a stopped clock, so the check applies
  // only while a job is in the decode stage, where every decision is taken.
  a_esc_settings_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && esc_valid |-> esc_enable == head_esc_enable &&
      esc_threshold == head_esc_threshold && esc_threshold_l4 == head_esc_threshold_l4);

  // FORMAL TWINS
  // The scheduler proofs' properties that the assertions above do not already state, with the
  // slot order kept from the slot ports alone. Slots end in start order, so the head is the
  // older busy context.
  localparam int unsigned GapCyclesMax = 16384;  // over ten times one N = 512 decode
  localparam int unsigned GapWidth = $clog2(GapCyclesMax + 1);

  logic [CtxNum-1:0] order_busy;
  logic [CtxNum-1:0] order_left;
  logic order_head;

  always_comb begin
    order_left = order_busy;
    if (release_valid) order_left[release_ctx] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_busy <= '0;
      order_head <= 1'b0;
    end else begin
      order_busy <= order_left;
      if (start) order_busy[start_ctx] <= 1'b1;
      if (order_left == '0) begin
        if (start) order_head <= start_ctx;
      end else if (!order_left[order_head]) begin
        order_head <= !order_head;
      end
    end
  end

  a_record_head_busy :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> order_busy[order_head]);

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> order_busy[order_head] && release_ctx == order_head);

  // The scheduler waits on the descriptor subordinate while it refuses an address or owes data,
  // and on the result writer while it refuses a record or, once the head slot has every record,
  // owes a write response. Neither wait is bounded, so the gaps below count only other cycles.
  logic partner_wait;

  assign partner_wait = arvalid && !arready || bursts != '0 && !rvalid ||
      res_valid && !res_ready || written == expected && !res_idle;

  // A busy head sees a handshake on one of the scheduler's ports within the gap, except while
  // the power unit holds the scheduler. The proof bounds the gap with prompt rate recovery,
  // construction and decoder, and the gap here allows for the slowest models of those in the
  // testbenches.
  logic progress;
  logic job_step;
  logic [GapWidth-1:0] gap;

  assign job_step = rrec_valid && rrec_ready || cons_valid && cons_ready || rrec_done ||
      cons_done || dec_start || dec_done;
  assign progress = ar_take || rvalid && rready || job_step || record_take || release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || progress || hold || !order_busy[order_head]) gap <= '0;
    else if (!partner_wait && gap != GapWidth'(GapCyclesMax)) gap <= gap + 1'b1;
  end

  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n) gap < GapWidth'(GapCyclesMax));

  // A busy head whose records are all taken ends within the same gap of own cycles.
  logic [GapWidth-1:0] done_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || release_valid || hold || !order_busy[order_head] || written != expected) begin
      done_wait <= '0;
    end else if (!partner_wait && done_wait != GapWidth'(GapCyclesMax)) begin
      done_wait <= done_wait + 1'b1;
    end
  end

  a_release_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) done_wait < GapWidth'(GapCyclesMax));

endmodule
