// Formal harness of the slot scheduler with free responders on every port.
module atl_formal_sched
  import atl_pkg::*;
#(
    parameter int unsigned TableCountMax = 4,
    parameter int unsigned UciCountMax = 0,
    parameter bit Fair = 1'b0,  // prompt units and no drain, for the progress check
    parameter int unsigned StallMax = 1,
    parameter int unsigned GapCyclesMax = 24,
    parameter int unsigned ReleaseCyclesMax = 6,
    // The written map is free here, so the wait for it only delays the PBCH jobs.
    parameter int unsigned PbchSettle = 1
) (
    input logic clk,

    // Slot starts
    input logic      start_request,
    input slot_ctx_t ctx_next,

    // AXI read subordinate
    input logic                    arready_free,
    input logic                    rvalid_free,
    input logic [AxiDataWidth-1:0] rdata_free,
    input logic [             1:0] rresp_free,

    // Preparation, decoder and writer responders
    input logic                            rrec_ready_free,
    input logic                            rrec_finish,
    input logic                            rrec_missing_free,
    input llr_sum_t                        rrec_sum_free,
    input logic                            rrec_floor_free,
    input logic                            cons_ready_free,
    input logic                            cons_finish,
    input logic        [CacheIdxWidth-1:0] cons_entry_free,
    input logic                            dec_ready_free,
    input logic                            dec_finish,
    input dec_result_t                     dec_result_free,
    input logic                            res_ready_free,
    input logic                            out_finish,
    input lsize_e                          job_lsize_free,
    input logic                            escalate_free,
    input logic                            hold_free,
    input logic [1:0][StoreCces-1:0]       written_free
);

  localparam int unsigned ArQueueDepth = 4;
  localparam int unsigned InflightMax = 3;
  localparam int unsigned StallWidth = 4;
  localparam int unsigned GapWidth = 6;

  // RESET
  // Reset is held in the first cycle only, so every register without reset starts free.
  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) past_valid <= 1'b1;
  assign rst_n = past_valid;

  // DESIGN UNDER PROOF
  atl_slot_if slot ();
  atl_axi_rd_if axi ();
  atl_job_if job ();
  atl_dec_if dec ();
  atl_res_if res ();
  atl_evt_if evt ();
  atl_esc_if esc ();
  atl_pwr_if pwr ();
  atl_llr_rd_if llr ();
  logic drained;

  atl_sched #(
      .PBCH_SETTLE(PbchSettle)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .axi(axi),
      .job(job),
      .dec(dec),
      .res(res),
      .evt(evt),
      .esc(esc),
      .pwr(pwr),
      .llr(llr),
      .drained(drained)
  );

  // SLOT STARTS
  // The register file rules: a start takes the lower free context, counting a waiting start as
  // taken and a release of this cycle as free, and loads the context with it. A start is shown
  // until its context is busy, the older of two first.
  slot_ctx_t [CtxNum-1:0] ctx_q;
  logic [CtxNum-1:0] pending_q;
  logic older_q;
  logic [CtxNum-1:0] pending_next;
  logic [CtxNum-1:0] shown;
  logic [CtxNum-1:0] ctx_taken;
  logic start_accept;
  logic start_ctx;

  always_comb begin
    ctx_taken = slot.ctx_busy;
    if (slot.release_valid) ctx_taken[slot.release_ctx] = 1'b0;
    ctx_taken |= pending_q;
    pending_next = pending_q;
    for (int c = 0; c < CtxNum; c++) begin
      if (slot.ctx_busy[c] && !(slot.release_valid && slot.release_ctx == 1'(c))) begin
        pending_next[c] = 1'b0;
      end
    end
    if (start_accept) pending_next[start_ctx] = 1'b1;
  end

  assign start_accept = start_request && !(&ctx_taken);
  assign start_ctx = ctx_taken[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q <= '0;
      pending_q <= '0;
      older_q <= 1'b0;
    end else begin
      pending_q <= pending_next;
      if (pending_next != '1) older_q <= pending_next[1];
      if (start_accept) ctx_q[start_ctx] <= ctx_next;
    end
  end

  assign shown = pending_q & ~slot.ctx_busy;

  always_comb begin
    if (start_request) begin
      assume (ctx_next.table_count <= 7'(TableCountMax));
      assume (ctx_next.uci_count <= 5'(UciCountMax));
    end
  end

  assign slot.start = shown != '0;
  assign slot.start_ctx = shown == '1 ? older_q : shown[1];
  assign slot.start_half = ctx_q[slot.start_ctx].half;
  assign slot.ctx = ctx_q;
  assign llr.written = written_free;

  // AXI READ SUBORDINATE
  // Bursts are answered in order with ID 0, any data and any response.
  logic [ArQueueDepth-1:0][7:0] ar_len_q;
  logic [2:0] ar_count_q;
  logic [7:0] r_beat_q;
  logic r_hold_q;
  logic [AxiDataWidth-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic ar_take;
  logic r_take;
  logic r_end;

  assign axi.arready = arready_free && ar_count_q < 3'(ArQueueDepth);
  assign axi.rvalid = ar_count_q != '0 && (rvalid_free || r_hold_q);
  assign axi.rid = '0;
  assign axi.rdata = r_hold_q ? r_data_q : rdata_free;
  assign axi.rresp = r_hold_q ? r_resp_q : rresp_free;
  assign axi.rlast = r_beat_q == ar_len_q[0];

  assign ar_take = axi.arvalid && axi.arready;
  assign r_take = axi.rvalid && axi.rready;
  assign r_end = r_take && axi.rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count_q <= '0;
      r_beat_q   <= '0;
      r_hold_q   <= 1'b0;
    end else begin
      if (r_end) begin
        for (int i = 0; i < ArQueueDepth - 1; i++) ar_len_q[i] <= ar_len_q[i+1];
      end
      if (ar_take) ar_len_q[ar_count_q-3'(r_end)] <= axi.arlen;
      ar_count_q <= ar_count_q + 3'(ar_take) - 3'(r_end);

      if (r_end) r_beat_q <= '0;
      else if (r_take) r_beat_q <= r_beat_q + 1'b1;

      r_hold_q <= axi.rvalid && !axi.rready;
      r_data_q <= axi.rdata;
      r_resp_q <= axi.rresp;
    end
  end

  // RATE RECOVERY AND CONSTRUCTION
  // Each takes one job at a time and ends it with one done pulse, or drops it on a cancel.
  // Ready is free while the unit is idle, a cancel included.
  logic rrec_busy_q;
  logic cons_busy_q;
  logic past_reset_q;

  assign job.rrec_ready = !rrec_busy_q && rrec_ready_free;
  assign job.rrec_done = rrec_busy_q && rrec_finish;
  assign job.rrec_llr_missing = job.rrec_done && rrec_missing_free;
  assign job.rrec_llr_sum = rrec_sum_free;
  assign job.rrec_below_floor = job.rrec_done && rrec_floor_free;
  assign job.rrec_busy = rrec_busy_q;

  assign job.cons_ready = !cons_busy_q && cons_ready_free;
  assign job.cons_done = cons_busy_q && cons_finish;
  assign job.cons_entry = cons_entry_free;
  assign job.cons_busy = cons_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrec_busy_q <= 1'b0;
      cons_busy_q <= 1'b0;
    end else begin
      if (job.rrec_valid && job.rrec_ready) rrec_busy_q <= 1'b1;
      else if (job.rrec_done || job.cancel) rrec_busy_q <= 1'b0;
      if (job.cons_valid && job.cons_ready) cons_busy_q <= 1'b1;
      else if (job.cons_done || job.cancel) cons_busy_q <= 1'b0;
    end
  end

  // No job is offered under a cancel or in the first cycle after reset
  always_ff @(posedge clk) past_reset_q <= !rst_n;

  always_comb begin
    if (rst_n) begin
      if (job.cancel) a_no_offer_in_cancel : assert (!job.rrec_valid && !job.cons_valid);
      if (past_reset_q) a_no_offer_after_reset : assert (!job.rrec_valid && !job.cons_valid);
    end
  end

  // DECODER
  logic dec_busy_q;

  assign dec.ready  = !dec_busy_q && dec_ready_free;
  assign dec.done   = dec_busy_q && dec_finish;
  assign dec.result = dec_result_free;

  always_ff @(posedge clk) begin
    if (!rst_n) dec_busy_q <= 1'b0;
    else if (dec.start) dec_busy_q <= 1'b1;
    else if (dec.done) dec_busy_q <= 1'b0;
  end

  // RESULT WRITER
  // A taken record stays in flight until its write response, and idle shows it a cycle late.
  logic [1:0] inflight_q;

  assign res.ready = res_ready_free && inflight_q < 2'(InflightMax);
  assign res.idle  = inflight_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) inflight_q <= '0;
    else inflight_q <= inflight_q + 2'(res.valid && res.ready) - 2'(inflight_q != '0 && out_finish);
  end

  // POWER UNIT
  assign esc.job_lsize = job_lsize_free;
  assign esc.escalate = escalate_free;
  assign pwr.hold = hold_free;

  // SLOT ORDER
  // Slots end in start order, so the head is the older of the busy contexts.
  logic [CtxNum-1:0] busy_q;
  logic [CtxNum-1:0] busy_left;
  logic head_q;
  logic [6:0] head_count;
  logic [UciCountWidth-1:0] head_uci_count;

  always_comb begin
    busy_left = busy_q;
    if (slot.release_valid) busy_left[slot.release_ctx] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      head_q <= 1'b0;
    end else begin
      busy_q <= busy_left;
      if (slot.start) busy_q[slot.start_ctx] <= 1'b1;
      if (busy_left == '0) begin
        if (slot.start) head_q <= slot.start_ctx;
      end else if (!busy_left[head_q]) begin
        head_q <= !head_q;
      end
    end
  end

  assign head_count = ctx_q[head_q].table_count;
  assign head_uci_count = ctx_q[head_q].uci_count;

  // RECORD BOOKKEEPING
  // Row r holds the record of table entry r, rows 64 and 65 those of the PBCH jobs and rows
  // 66 to 81 those of the UCI jobs.
  localparam int unsigned RowNum = CandMax + PbchNum + UciNum;

  logic [RowNum-1:0] written_q;
  logic [RowNum-1:0] expected;
  logic record_take;
  logic [6:0] record_row;
  logic record_known;
  pbch_cfg_t [PbchNum-1:0] head_pbch;

  assign head_pbch = ctx_q[head_q].pbch;
  assign record_take = res.valid && res.ready;

  always_comb begin
    if (res.tail.uci) begin
      record_row = 7'(UciRecordBase) + 7'(res.tail.entry[UciIdxWidth-1:0]);
      record_known = !res.tail.pbch && 7'(res.tail.entry) < 7'(head_uci_count);
    end else if (res.tail.pbch) begin
      record_row = 7'(PbchRecordBase) + 7'(res.tail.entry[0]);
      record_known = res.tail.entry < entry_t'(PbchNum) && head_pbch[res.tail.entry[0]].enable;
    end else begin
      record_row = 7'(res.tail.entry);
      record_known = 7'(res.tail.entry) < head_count;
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
    if (!rst_n) written_q <= '0;
    else if (slot.release_valid) written_q <= '0;
    else if (record_take) written_q[record_row] <= 1'b1;
  end

  // ONE RECORD PER ENTRY, ENABLED PBCH JOB AND UCI JOB
  always_comb begin
    if (rst_n) begin
      if (record_take) begin
        a_record_once : assert (!written_q[record_row]);
        a_record_in_table : assert (record_known);
        a_record_head_busy : assert (busy_q[head_q]);
      end
      if (slot.release_valid) begin
        a_release_in_order : assert (busy_q[head_q] && slot.release_ctx == head_q);
        a_release_complete : assert (written_q == expected);
      end
    end
  end

  // REACH
  logic [1:0] released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) released_q <= '0;
    else if (slot.release_valid && released_q != '1) released_q <= released_q + 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      c_full_slot : cover (slot.release_valid && head_count == 7'(TableCountMax));
      c_two_slots : cover (slot.release_valid && released_q == 2'd1 && head_count != '0);
      c_pbch_slot : cover (slot.release_valid && head_pbch[0].enable &&
                           head_pbch[1].enable);
      c_uci_slot : cover (slot.release_valid && head_uci_count != '0);
      c_uci_decode : cover (dec.start && dec.uci);
    end
  end

  // FAIR ENVIRONMENT
  // Rate recovery, construction and the decoder answer within StallMax cycles, and no drain
  // holds work. The AXI subordinate and the result writer stay free.
  if (Fair) begin : g_fair
    localparam int unsigned WaitNum = 5;

    logic [WaitNum-1:0] want;
    logic [WaitNum-1:0] give;
    logic [WaitNum-1:0][StallWidth-1:0] stall_q;

    assign want = {dec_busy_q, cons_busy_q, job.cons_valid, rrec_busy_q, job.rrec_valid};
    assign give = {dec_finish, cons_finish, cons_ready_free, rrec_finish, rrec_ready_free};

    always_ff @(posedge clk) begin
      for (int i = 0; i < WaitNum; i++) begin
        if (!rst_n || !want[i] || give[i]) stall_q[i] <= '0;
        else stall_q[i] <= stall_q[i] + 1'b1;
      end
    end

    always_comb begin
      assume (!hold_free);
      assume (dec_ready_free);
      for (int i = 0; i < WaitNum; i++) begin
        if (stall_q[i] >= StallWidth'(StallMax)) assume (!want[i] || give[i]);
      end
    end

    // PROGRESS
    // A busy head sees a handshake on one of the scheduler's ports at least every
    // GapCyclesMax cycles. A job escalates at most once, and every entry gets one record, so
    // this bounds the slot and the slot ends. Cycles in which the scheduler waits on the AXI
    // subordinate or the result writer are not counted, because neither bounds its latency.
    logic partner_wait;
    logic progress;
    logic job_step;
    logic [GapWidth-1:0] gap_q;

    assign partner_wait = axi.arvalid && !axi.arready || ar_count_q != '0 && !axi.rvalid ||
        res.valid && !res.ready || written_q == expected && !res.idle;
    assign job_step = job.rrec_valid && job.rrec_ready || job.cons_valid && job.cons_ready ||
        job.rrec_done || job.cons_done || dec.start || dec.done;
    assign progress = ar_take || r_take || job_step || record_take || slot.release_valid;

    always_ff @(posedge clk) begin
      if (!rst_n || progress || !busy_q[head_q]) gap_q <= '0;
      else if (!partner_wait && gap_q != '1) gap_q <= gap_q + 1'b1;
    end

    always_comb begin
      if (rst_n) a_head_progress : assert (gap_q < GapWidth'(GapCyclesMax));
    end

    // The bound is nearly met, so the check is not vacuous at the proof's depth
    always_comb begin
      if (rst_n) c_gap_near : cover (gap_q == GapWidth'(GapCyclesMax - 2));
    end

    // RELEASE
    // Once every record of the busy head slot is taken, the slot ends within ReleaseCyclesMax
    // own cycles, so no job of the slot is left without a record.
    logic [GapWidth-1:0] done_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !busy_q[head_q] || written_q != expected || slot.release_valid) done_q <= '0;
      else if (!partner_wait && done_q != '1) done_q <= done_q + 1'b1;
    end

    always_comb begin
      if (rst_n) a_release_prompt : assert (done_q < GapWidth'(ReleaseCyclesMax));
    end
  end

endmodule
