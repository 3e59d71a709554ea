// Unit testbench of the slot scheduler with memory, preparation, decoder and writer models.
module tb_atl_sched;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 600_000;
  localparam int RowNum = CandMax + PbchNum + UciNum;  // table rows, PBCH rows, UCI rows
  localparam int UciRow = CandMax + PbchNum;  // row of UCI job 0
  localparam int unsigned SlotTimeout = 60_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic drained;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  atl_slot_if slot ();
  atl_axi_rd_if axi ();
  atl_job_if job ();
  atl_dec_if dec ();
  atl_res_if res ();
  atl_evt_if evt ();
  atl_esc_if esc ();
  atl_pwr_if pwr ();
  atl_llr_rd_if llr ();

  // CLOCK ENABLE MODEL
  // Like the power unit, but without the cycle after an APB access, and a stopped clock
  // restarts up to four cycles late. A slot start must wait in the registers until taken, and
  // the waiting start wakes the scheduler because its own busy no longer includes the start.
  logic sched_clk;
  logic wake_now;
  logic wake_q;
  logic sleeping;
  int wake_delay;
  int starts_held;

  assign wake_now = !rst_n || pwr.sched_busy || pwr.start_waiting || slot.ctx_busy != '0;

  always @(posedge clk) begin
    wake_q <= wake_now;
    if (!rst_n) begin
      sleeping <= 1'b0;
    end else if (!wake_now && !wake_q) begin
      sleeping   <= 1'b1;
      wake_delay <= rnd_range(0, 4);
    end else if (sleeping && wake_now) begin
      if (wake_delay == 0) sleeping <= 1'b0;
      else wake_delay <= wake_delay - 1;
    end
  end

  // Registers model: a start is shown while its context is not busy
  logic start_pending;
  logic start_ctx;
  int start_waits;
  logic [1:0][StoreCces-1:0] written_map;

  assign slot.start = start_pending && !slot.ctx_busy[start_ctx];
  assign pwr.start_waiting = start_pending;
  assign slot.start_ctx = start_ctx;
  assign slot.start_half = slot.ctx[start_ctx].half;
  assign llr.written = written_map;

  always @(posedge clk) begin
    if (!start_pending) start_waits <= 0;
    else if (slot.start) start_waits <= start_waits + 1;
  end

  atl_clkgate u_gate (
      .clk(clk),
      .en((wake_now || wake_q) && !sleeping),
      .test_en(1'b0),
      .gclk(sched_clk)
  );

  atl_sched u_dut (
      .clk(sched_clk),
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

  // RANDOM NUMBERS
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  // RESULT BOOKKEEPING
  int errors = 0;
  int case_errors = 0;
  int cases_passed = 0;
  int cases_failed = 0;

  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
    case_errors++;
  endfunction

  // INDEPENDENT REFERENCE RULES
  function automatic int ceil_log2(int x);
    int n = 0;
    while ((1 << n) < x) n++;
    return n;
  endfunction

  function automatic rm_param_t ref_rm(int k, int e, int n_max = 9);
    int c;
    int n1;
    int n2;
    int n;
    rm_param_t p;
    c = ceil_log2(e);
    if (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e) n1 = c - 1;
    else n1 = c;
    n2 = ceil_log2(8 * k);
    n  = n1 < n2 ? n1 : n2;
    if (n > n_max) n = n_max;
    if (n < 5) n = 5;
    p.n_log2 = 4'(n);
    if (e >= (1 << n)) p.mode = RM_REPEAT;
    else if (16 * k <= 7 * e) p.mode = RM_PUNCTURE;
    else p.mode = RM_SHORTEN;
    return p;
  endfunction

  // CORESET geometry rules of the Descriptors section, duration and sizes as values
  function automatic bit ref_bundle_allowed(int duration, int bundle);
    if (duration == 1) return bundle == 2 || bundle == 6;
    return bundle == duration || bundle == 6;
  endfunction

  // The largest shift index n_shift that 3GPP TS 38.211 section 7.3.2.2 allows
  localparam int RefShiftMax = 274;

  function automatic bit ref_bad_geometry(coreset_t g, bit interleaver_rule = 1);
    if (g.cce_count == 0) return 1;
    if (g.store_base + g.cce_count > 128) return 1;
    if (!(int'(g.duration) inside {[1 : 3]})) return 1;
    // A CORESET spans a multiple of six resource blocks in every symbol
    if (int'(g.cce_count) % int'(g.duration) != 0) return 1;
    if (!g.interleaved) return 0;
    if (!(int'(g.r) inside {2, 3, 6})) return 1;
    if (!ref_bundle_allowed(int'(g.duration), int'(g.bundle))) return 1;
    if (int'(g.shift) > RefShiftMax) return 1;
    return interleaver_rule && ((6 * g.cce_count) % (g.bundle * g.r)) != 0;
  endfunction

  function automatic bit ref_invalid(desc_t d, coreset_t g);
    int al_n;
    if (d.al > 4) return 1;
    al_n = 1 << d.al;
    if (d.a < 12 || d.a > 140) return 1;
    if (d.a + 24 > 108 * al_n) return 1;
    if (d.rnti_mask == 0) return 1;
    if (d.first_cce + al_n > g.cce_count) return 1;
    return ref_bad_geometry(g);
  endfunction

  function automatic int lsize_code(lsize_e l);
    return l == LSIZE_8_RSVD ? 3 : int'(l);
  endfunction

  // UCI code rules of the UCI jobs section
  function automatic int ref_uci_k(int a);
    return a + (a <= 19 ? 6 : 11);
  endfunction

  function automatic int ref_uci_cces(int e);
    return (e + 107) / 108;
  endfunction

  function automatic bit ref_uci_invalid(uci_desc_t d);
    int a;
    int e;
    int k;
    int n_pc;
    a = int'(d.a);
    e = int'(d.e);
    k = ref_uci_k(a);
    n_pc = k <= 25 ? 3 : 0;
    if (a < 12 || a > 140) return 1;
    if (e > 8192) return 1;
    if (e < k + n_pc) return 1;
    if (ref_rm(k, e, 10).n_log2 == 4'd10) return 1;
    return int'(d.first_cce) + ref_uci_cces(e) > 128;
  endfunction

  function automatic logic [StoreCces-1:0] ref_uci_window(uci_desc_t d);
    logic [StoreCces-1:0] cces;
    cces = '0;
    for (int m = 0; m < ref_uci_cces(int'(d.e)) && int'(d.first_cce) + m < StoreCces; m++)
      cces[int'(d.first_cce)+m] = 1'b1;
    return cces;
  endfunction

  function automatic bit same_job(desc_t x, desc_t y);
    return x.coreset == y.coreset && x.first_cce == y.first_cce && x.al == y.al && x.a == y.a &&
        x.c_init == y.c_init;
  endfunction

  function automatic logic [StoreCces-1:0] ref_cces(desc_t d, coreset_t g, int count);
    logic [StoreCces-1:0] cces;
    cces = '0;
    for (int i = 0; i < count; i++) cces[int'(g.store_base)+int'(d.first_cce)+i] = 1'b1;
    return cces;
  endfunction

  // SLOT DATA
  // Plan of one entry: how the stand-in decoder answers it
  typedef struct {
    desc_t desc;
    bit desc_error;
    bit missing;  // a CCE is not in the written map
    bit rrec_missing;  // rate recovery reports a CCE missing all the same
    int found_from;  // smallest list size code that finds it, 4 for never
    int rnti_idx;
    int metric;
    int esc_metric;
    payload_t payload;
    int cons_delay;
    int rrec_delay;  // -1 draws one
    int dec_delay;  // -1 draws one
  } plan_t;

  typedef struct {
    slot_ctx_t cfg;
    int ctx;
    plan_t plan[CandMax];
    plan_t pbch_plan[PbchNum];  // desc unused
    int pbch_llr_sum[PbchNum];
    bit pbch_prep_due[PbchNum];  // the PBCH job must reach rate recovery
    bit pbch_prepared[PbchNum];
    plan_t uci_plan[UciNum];  // desc unused, the descriptor is in uci_desc
    uci_desc_t uci_desc[UciNum];
    int uci_llr_sum[UciNum];
    bit uci_prep_due[UciNum];
    bit uci_prepared[UciNum];
    int uci_beats_seen;
    bit table_prepared;
    bit recorded[RowNum];
    int records;
    bit released;
    longint unsigned start_cycle;
    bit allow_budget;
    bit missing_record_while_cons;  // a record was taken while cons was still busy
    int beats_seen;
    logic [StoreCces-1:0] written;
    // Reference outcome of every entry, cycles aside
    int leader[CandMax];  // first entry of the job, -1 for bad entries
    rnti_mask_t job_mask[CandMax];
    int job_lsize[CandMax];
    bit job_starts_2[CandMax];
    record_tail_t x_tail[RowNum];
    payload_t x_payload[RowNum];
    bit x_decoded[RowNum];
    int x_skip[CandMax];  // skipped by the found map (1) or the early stop (2)
  } slot_t;

  slot_t slots[$];
  int head_slot = 0;  // index of the oldest slot not released
  logic [AxiAddrWidth-1:0] err_beats[$];

  // Model expectations of the back-to-back merge slot, per entry
  bit model_check = 0;
  bit model_job[CandMax];
  bit model_decoded[CandMax];
  rnti_mask_t model_mask[CandMax];
  int model_lsize[CandMax];
  record_tail_t model_tail[CandMax];
  payload_t model_payload[CandMax];

  // Per entry of the head slot: decode history
  longint unsigned first_start[RowNum];
  longint unsigned last_done[RowNum];
  int decode_count[RowNum];
  int prep_half_of[RowNum];
  int cons_entry_of[RowNum];

  // PBCH plans for the next add_slot, and the last PBCH records seen
  plan_t pbch_plan_next[PbchNum];
  int pbch_sum_next[PbchNum];
  record_tail_t pbch_tail_seen[PbchNum];
  payload_t pbch_payload_seen[PbchNum];

  // UCI descriptors, errors, plans and sums for the next add_slot, and the last UCI records seen
  uci_desc_t uci_desc_next[UciNum];
  bit uci_err_next[UciNum];
  plan_t uci_plan_next[UciNum];
  int uci_sum_next[UciNum];
  record_tail_t uci_tail_seen[UciNum];
  payload_t uci_payload_seen[UciNum];
  bit uci_escalate_forced = 0;  // the power unit model asks every UCI job to escalate

  function automatic int job_row(job_t j);
    if (j.uci) return UciRow + int'(j.entry);
    return j.pbch ? CandMax + int'(j.entry) : int'(j.entry);
  endfunction

  function automatic plan_t head_plan(int row);
    if (row >= UciRow) return slots[head_slot].uci_plan[row-UciRow];
    if (row >= CandMax) return slots[head_slot].pbch_plan[row-CandMax];
    return slots[head_slot].plan[row];
  endfunction

  // Starting list size code, L = 2 flag and AL code of a row's job in the head slot
  function automatic int row_lsize(int row);
    if (row >= UciRow) return lsize_code(slots[head_slot].uci_desc[row-UciRow].lsize);
    if (row >= CandMax) return lsize_code(slots[head_slot].cfg.pbch[row-CandMax].lsize);
    return slots[head_slot].job_lsize[row];
  endfunction

  function automatic bit row_starts_2(int row);
    if (row >= UciRow) return 0;
    return row >= CandMax ? row_lsize(row) == 1 : slots[head_slot].job_starts_2[row];
  endfunction

  function automatic int row_al(int row);
    if (row >= UciRow) return 0;
    return row >= CandMax ? 3 : int'(slots[head_slot].plan[row].desc.al);
  endfunction

  function automatic int pbch_count(slot_ctx_t cfg);
    int n = 0;
    for (int p = 0; p < PbchNum; p++) n += int'(cfg.pbch[p].enable);
    return n;
  endfunction

  // REFERENCE SLOT OUTCOME
  // Merging, decode order, found map and early stop, from the plans of the stand-in decoder
  // PBCH rows: checks, floor, decode at the register's list size and escalation as at AL 8
  function automatic void build_pbch_reference(ref slot_t s);
    for (int p = 0; p < PbchNum; p++) begin
      record_tail_t x;
      plan_t pl;
      pbch_cfg_t c;
      int row;
      int l;
      bit found;
      bit escalated;
      logic [StoreCces-1:0] cces;
      row = CandMax + p;
      c = s.cfg.pbch[p];
      pl = s.pbch_plan[p];
      x = '0;
      x.pbch = 1'b1;
      x.entry = 6'(p);
      x.seq = s.cfg.seq;
      x.a = 8'd32;
      s.x_payload[row] = '0;
      s.x_decoded[row] = 0;
      s.pbch_prep_due[p] = 0;
      cces = '0;
      for (int m = 0; m < 8 && int'(c.first_cce) + m < StoreCces; m++)
        cces[int'(c.first_cce)+m] = 1'b1;
      if (!c.enable) begin
        s.x_tail[row] = x;
        continue;
      end
      if (int'(c.first_cce) > 120) begin
        x.status = ST_INVALID;
      end else if ((cces & ~s.written) != '0) begin
        x.status = ST_LLR_MISSING;
      end else begin
        s.pbch_prep_due[p] = 1;
        if (pl.rrec_missing) begin
          x.status = ST_LLR_MISSING;
        end else if (s.pbch_llr_sum[p] < int'(s.cfg.pbch_floor)) begin
          x.status = ST_NOT_FOUND;
          x.llr_sum = 16'(s.pbch_llr_sum[p]);
        end else begin
          l = lsize_code(c.lsize);
          found = l >= pl.found_from;
          escalated = 0;
          if (!found && s.cfg.esc_enable && l == 1 &&
              pl.esc_metric < int'(s.cfg.esc_threshold[3])) begin
            l = 3;
            escalated = 1;
            found = l >= pl.found_from;
          end
          s.x_decoded[row] = 1;
          x.status = found ? ST_FOUND : ST_NOT_FOUND;
          x.lsize = lsize_e'(l);
          x.escalated = escalated;
          x.metric = 16'(found ? pl.metric : pl.esc_metric);
          x.llr_sum = 16'(s.pbch_llr_sum[p]);
          if (found) s.x_payload[row] = pl.payload & payload_t'(32'hffff_ffff);
        end
      end
      s.x_tail[row] = x;
    end
  endfunction

  // UCI rows: fetch-time checks, written map, then one decode at the descriptor's list size
  function automatic void build_uci_reference(ref slot_t s);
    for (int u = 0; u < UciNum; u++) begin
      record_tail_t x;
      plan_t pl;
      uci_desc_t d;
      int row;
      int l;
      bit found;
      row = UciRow + u;
      d = s.uci_desc[u];
      pl = s.uci_plan[u];
      x = '0;
      x.uci = 1'b1;
      x.entry = 6'(u);
      x.seq = s.cfg.seq;
      x.a = d.a;
      s.x_payload[row] = '0;
      s.x_decoded[row] = 0;
      s.uci_prep_due[u] = 0;
      if (u >= int'(s.cfg.uci_count)) begin
        s.x_tail[row] = x;
        continue;
      end
      if (pl.desc_error) begin
        x.status = ST_DESC_ERROR;
        x.a = '0;
      end else if (ref_uci_invalid(d)) begin
        x.status = ST_INVALID;
      end else if ((ref_uci_window(d) & ~s.written) != '0) begin
        x.status = ST_LLR_MISSING;
      end else begin
        s.uci_prep_due[u] = 1;
        if (pl.rrec_missing) begin
          x.status = ST_LLR_MISSING;
        end else begin
          l = lsize_code(d.lsize);
          found = l >= pl.found_from;
          s.x_decoded[row] = 1;
          x.status = found ? ST_FOUND : ST_NOT_FOUND;
          x.lsize = lsize_e'(l);
          x.metric = 16'(found ? pl.metric : pl.esc_metric);
          {x.llr_sum_hi, x.llr_sum} = 18'(s.uci_llr_sum[u]);
          if (found) s.x_payload[row] = pl.payload;
        end
      end
      s.x_tail[row] = x;
    end
  endfunction

  function automatic void build_reference(ref slot_t s);
    int jobs[$];
    logic [StoreCces-1:0] found_map;
    int found_count[RntiNum];
    bit stopped;
    int count;
    count = int'(s.cfg.table_count);
    found_map = '0;
    stopped = 0;
    foreach (found_count[k]) found_count[k] = 0;

    for (int e = 0; e < count; e++) begin
      plan_t p;
      record_tail_t x;
      p = s.plan[e];
      x = '0;
      x.entry = 6'(e);
      x.seq = s.cfg.seq;
      x.a = p.desc.a;
      s.leader[e] = -1;
      s.x_payload[e] = '0;
      s.x_decoded[e] = 0;
      s.x_skip[e] = 0;
      if (p.desc_error) begin
        x.status = ST_DESC_ERROR;
        x.a = '0;
      end else if (ref_invalid(p.desc, s.cfg.coreset[p.desc.coreset])) begin
        x.status = ST_INVALID;
      end else begin
        int lead;
        int l;
        lead = -1;
        foreach (jobs[j]) if (same_job(s.plan[jobs[j]].desc, p.desc)) lead = jobs[j];
        if (lead < 0) begin
          lead = e;
          s.job_mask[e] = '0;
          s.job_lsize[e] = 0;
          s.job_starts_2[e] = 0;
          // Descending AL, table order within an AL
          begin
            int at;
            at = jobs.size();
            for (int j = jobs.size() - 1; j >= 0; j--)
            if (s.plan[jobs[j]].desc.al < p.desc.al) at = j;
            jobs.insert(at, e);
          end
        end
        s.leader[e] = lead;
        s.job_mask[lead] |= p.desc.rnti_mask;
        l = lsize_code(s.cfg.ss_lsize[p.desc.ss]);
        if (l > s.job_lsize[lead]) s.job_lsize[lead] = l;
        if (l == 1) s.job_starts_2[lead] = 1;
      end
      s.x_tail[e] = x;
    end

    foreach (jobs[j]) begin
      int lead;
      plan_t p;
      logic [StoreCces-1:0] cces;
      status_e fixed;
      bit found;
      int l;
      bit escalated;
      lead = jobs[j];
      p = s.plan[lead];
      cces = ref_cces(p.desc, s.cfg.coreset[p.desc.coreset], 1 << p.desc.al);
      fixed = ST_NOT_FOUND;
      if ((cces & ~s.written) != '0) fixed = ST_LLR_MISSING;
      else if (stopped || (cces & found_map) != '0) fixed = ST_SKIPPED;
      else if (p.rrec_missing) fixed = ST_LLR_MISSING;
      l = s.job_lsize[lead];
      found = l >= p.found_from;
      escalated = 0;
      if (fixed == ST_NOT_FOUND && !found && s.cfg.esc_enable && s.job_starts_2[lead] && l < 3 &&
          p.esc_metric < int'(l == 2 ? s.cfg.esc_threshold_l4[p.desc.al] :
                                       s.cfg.esc_threshold[p.desc.al])) begin
        l = 3;
        escalated = 1;
        found = l >= p.found_from;
      end
      for (int e = 0; e < count; e++) begin
        if (s.leader[e] != lead) continue;
        if (fixed != ST_NOT_FOUND) begin
          s.x_tail[e].status = fixed;
          if (fixed == ST_SKIPPED) s.x_skip[e] = stopped ? 2 : 1;
          continue;
        end
        s.x_decoded[e] = 1;
        s.x_tail[e].lsize = lsize_e'(l);
        s.x_tail[e].escalated = escalated;
        s.x_tail[e].metric = 16'(found ? p.metric : p.esc_metric);
        if (found && s.plan[e].desc.rnti_mask[p.rnti_idx]) begin
          s.x_tail[e].status = ST_FOUND;
          s.x_tail[e].rnti_idx = 3'(p.rnti_idx);
          s.x_tail[e].rnti = s.cfg.rnti[p.rnti_idx];
          s.x_payload[e] = p.payload;
        end else begin
          s.x_tail[e].status = ST_NOT_FOUND;
        end
      end
      if (fixed == ST_NOT_FOUND && found) begin
        found_map |= ref_cces(p.desc, s.cfg.coreset[p.desc.coreset], p.desc.al == 4 ? 8 :
                                                                       1 << p.desc.al);
        if (found_count[p.rnti_idx] < 15) found_count[p.rnti_idx]++;
        stopped = 1;
        for (int k = 0; k < RntiNum; k++)
        if (found_count[k] < int'(s.cfg.expected[k])) stopped = 0;
        if (s.cfg.expected == '0) stopped = 0;
      end
    end
  endfunction

  // AXI MEMORY MODEL
  logic [127:0] memory[logic [AxiAddrWidth-1:0]];
  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    int beats;
    longint unsigned ready_cycle;
  } burst_t;
  burst_t bursts[$];
  int outstanding = 0;
  int beat_in_burst = 0;
  int max_outstanding_seen = 0;
  int read_latency_max = 20;
  bit memory_fast = 0;  // no wait states: address always taken, data every cycle
  bit memory_stall = 0;  // every address refused
  longint unsigned beat_cycle[logic [AxiAddrWidth-1:0]];

  function automatic bit is_err_beat(logic [AxiAddrWidth-1:0] addr);
    foreach (err_beats[i]) if (err_beats[i] == addr) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.arready <= 1'b0;
      axi.rvalid <= 1'b0;
      axi.rlast <= 1'b0;
      axi.rid <= '0;
      axi.rresp <= '0;
      axi.rdata <= '0;
      outstanding = 0;
      bursts.delete();
      beat_in_burst = 0;
    end else begin
      // Address channel
      if (axi.arvalid && axi.arready) begin
        burst_t b;
        if (axi.arlen > 15) fail($sformatf("arlen %0d", axi.arlen));
        if (int'(axi.araddr[11:0]) + (int'(axi.arlen) + 1) * 16 > 4096)
          fail($sformatf("burst at %h len %0d crosses 4 KB", axi.araddr, axi.arlen));
        if (axi.arsize != 3'd4 || axi.arburst != 2'b01 || axi.arcache != 4'b0011 ||
            axi.arid != 0 || axi.arprot != 0)
          fail("AR attributes");
        b.addr = axi.araddr;
        b.beats = int'(axi.arlen) + 1;
        b.ready_cycle = cycle + rnd_range(1, read_latency_max);
        if (memory_fast) b.ready_cycle = cycle;
        bursts.push_back(b);
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (outstanding > 2) fail("more than two bursts outstanding");
      end
      axi.arready <= ((rnd() % 4) != 0 || memory_fast) && !memory_stall;

      // Read data channel, in order
      if (axi.rvalid && axi.rready) begin
        logic [AxiAddrWidth-1:0] beat_addr;
        bit owned;
        beat_addr = bursts[0].addr + AxiAddrWidth'(16 * beat_in_burst);
        beat_cycle[beat_addr] = cycle;
        owned = 0;
        for (int i = head_slot; i < slots.size(); i++) begin
          logic [AxiAddrWidth-1:0] base;
          logic [AxiAddrWidth-1:0] uci_base;
          base = {slots[i].cfg.table_addr[AxiAddrWidth-1:4], 4'b0};
          uci_base = {slots[i].cfg.uci_addr[AxiAddrWidth-1:4], 4'b0};
          if (beat_addr >= base && beat_addr < base + AxiAddrWidth'(16 * slots[i].cfg.table_count))
          begin
            slots[i].beats_seen++;
            owned = 1;
            if (slots[i].beats_seen > int'(slots[i].cfg.table_count))
              fail("descriptor beat fetched twice");
            if (slots[i].uci_beats_seen != int'(slots[i].cfg.uci_count))
              fail("candidate descriptor read ahead of the UCI table");
          end
          if (beat_addr >= uci_base &&
              beat_addr < uci_base + AxiAddrWidth'(16 * slots[i].cfg.uci_count)) begin
            slots[i].uci_beats_seen++;
            owned = 1;
            if (beat_addr != uci_base + AxiAddrWidth'(16 * (slots[i].uci_beats_seen - 1)))
              fail($sformatf("UCI descriptor at %h out of table order", beat_addr));
            if (slots[i].uci_beats_seen > int'(slots[i].cfg.uci_count))
              fail("UCI descriptor beat fetched twice");
          end
        end
        if (!owned) fail($sformatf("read of %h outside every pending table", beat_addr));
        if (axi.rlast) begin
          void'(bursts.pop_front());
          outstanding--;
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end
      if (!(axi.rvalid && !axi.rready)) begin
        axi.rvalid <= 1'b0;
        if (bursts.size() != 0 && bursts[0].ready_cycle <= cycle && ((rnd() % 5) != 0 || memory_fast))
        begin
          logic [AxiAddrWidth-1:0] addr;
          addr = bursts[0].addr + AxiAddrWidth'(16 * beat_in_burst);
          axi.rvalid <= 1'b1;
          axi.rdata  <= memory.exists(addr) ? memory[addr] : {4{32'hdead_beef}};
          axi.rresp  <= is_err_beat(addr) ? 2'b10 : 2'b00;
          axi.rlast  <= beat_in_burst == bursts[0].beats - 1;
        end
      end
    end
  end

  // PREPARATION MODELS
  // Rate recovery: random acceptance and run time, LLR_MISSING from the plan
  int   rrec_timer = 0;
  bit   rrec_active = 0;
  int   rrec_drain = 0;
  job_t rrec_job;
  int   order_al = -1;
  int   order_entry = -1;
  int   rrec_finished;
  int   cons_finished;
  int   cons_timer = 0;
  bit   cons_active = 0;
  int   cons_drain = 0;
  job_t cons_job;

  // A cancelled unit keeps its busy high this many cycles, as reads still in flight would
  int   cancel_drain = 0;
  int   rrec_cancels = 0;
  int   cons_cancels = 0;
  bit   dec_active = 0;
  int   dec_entry = 0;
  int   dec_half = 0;

  // PBCH job fields from the slot's register copy
  function automatic void check_pbch_job(job_t j, string who);
    pbch_cfg_t c;
    slot_t s;
    s = slots[head_slot];
    if (int'(j.entry) >= PbchNum) begin
      fail($sformatf("%s PBCH job %0d", who, j.entry));
      return;
    end
    c = s.cfg.pbch[j.entry];
    if (!c.enable) fail($sformatf("%s job of disabled PBCH %0d", who, j.entry));
    if (!s.pbch_prep_due[j.entry]) fail($sformatf("%s job of PBCH %0d, which must not be prepared",
                                                  who, j.entry));
    if (j.ctx != 1'(s.ctx) || j.half != s.cfg.half) fail($sformatf("%s PBCH job ctx or half", who));
    if (j.coreset != 0 || j.first_cce != c.first_cce || j.al != AL_8 || j.a != 8'd32 ||
        int'(j.k) != 56 || int'(j.e) != 864 || j.rm != ref_rm(56, 864) ||
        j.c_init != 31'(c.cell_id) || j.rnti_mask != 0 || j.pbch_phase != c.phase ||
        lsize_code(j.lsize) != lsize_code(c.lsize))
      fail($sformatf("%s job fields of PBCH %0d: %p", who, j.entry, j));
  endfunction

  // UCI job fields from the slot's UCI descriptor
  function automatic void check_uci_job(job_t j, string who);
    uci_desc_t d;
    slot_t s;
    int k;
    s = slots[head_slot];
    if (int'(j.entry) >= int'(s.cfg.uci_count)) begin
      fail($sformatf("%s UCI job %0d beyond the UCI count", who, j.entry));
      return;
    end
    d = s.uci_desc[j.entry];
    k = ref_uci_k(int'(d.a));
    if (!s.uci_prep_due[j.entry])
      fail($sformatf("%s job of UCI %0d, which must not be prepared", who, j.entry));
    if (j.ctx != 1'(s.ctx) || j.half != s.cfg.half) fail($sformatf("%s UCI job ctx or half", who));
    if (j.pbch || j.pbch_phase != 0 || j.coreset != 0 || j.first_cce != d.first_cce ||
        j.al != AL_1 || j.a != d.a || int'(j.k) != k || int'(j.e) != int'(d.e) ||
        j.rm != ref_rm(k, int'(d.e), 10) || j.c_init != 0 || j.rnti_mask != 0 ||
        lsize_code(j.lsize) != lsize_code(d.lsize) || j.lsize == LSIZE_8_RSVD)
      fail($sformatf("%s job fields of UCI %0d: %p", who, j.entry, j));
  endfunction

  function automatic void check_job(job_t j, string who);
    slot_t s;
    plan_t p;
    int e;
    if (j.uci) begin
      check_uci_job(j, who);
      return;
    end
    if (j.pbch) begin
      check_pbch_job(j, who);
      return;
    end
    s = slots[head_slot];
    if (j.pbch_phase != 0) fail($sformatf("%s job of entry %0d with a PBCH phase", who, j.entry));
    p = s.plan[j.entry];
    e = 108 << p.desc.al;
    if (int'(j.entry) >= int'(s.cfg.table_count)) fail($sformatf("%s job entry %0d", who, j.entry));
    if (j.ctx != 1'(s.ctx) || j.half != s.cfg.half) fail($sformatf("%s job ctx or half", who));
    if (j.coreset != p.desc.coreset || j.first_cce != p.desc.first_cce || j.al != al_e'(p.desc.al)
        || j.a != p.desc.a || j.c_init != p.desc.c_init || j.rnti_mask != s.job_mask[j.entry])
      fail($sformatf("%s job fields of entry %0d", who, j.entry));
    if (s.leader[j.entry] != int'(j.entry))
      fail($sformatf("%s job for entry %0d, which belongs to the job of entry %0d", who, j.entry,
                     s.leader[j.entry]));
    if (int'(j.k) != int'(p.desc.a) + 24 || int'(j.e) != e || j.rm != ref_rm(int'(j.k), e))
      fail($sformatf("%s job K, E or rate matching of entry %0d", who, j.entry));
    if (p.desc_error || ref_invalid(p.desc, s.cfg.coreset[p.desc.coreset]))
      fail($sformatf("%s job for an entry that must not be prepared (%0d)", who, j.entry));
    if (model_check && (!model_job[j.entry] || j.rnti_mask != model_mask[j.entry] ||
                        lsize_code(j.lsize) != model_lsize[j.entry]))
      fail($sformatf("%s job of entry %0d: mask %h and list size %0d, model %h and %0d", who,
                     j.entry, j.rnti_mask, lsize_code(j.lsize), model_mask[j.entry],
                     model_lsize[j.entry]));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job.rrec_ready <= 1'b0;
      job.rrec_done <= 1'b0;
      job.rrec_llr_missing <= 1'b0;
      job.rrec_llr_sum <= '0;
      job.rrec_below_floor <= 1'b0;
      job.rrec_busy <= 1'b0;
      rrec_active = 0;
      rrec_drain = 0;
    end else begin
      job.rrec_done <= 1'b0;
      job.rrec_llr_missing <= 1'b0;
      job.rrec_below_floor <= 1'b0;
      // Any sum between the done pulses, without a draw that would move the random stream
      job.rrec_llr_sum <= 16'(cycle * 40503);
      if (job.cancel && rrec_active) begin
        rrec_active = 0;
        rrec_cancels++;
        rrec_drain = cancel_drain;
        if (rrec_drain == 0) job.rrec_busy <= 1'b0;
      end else if (rrec_drain != 0) begin
        rrec_drain--;
        if (rrec_drain == 0) job.rrec_busy <= 1'b0;
      end else if (rrec_active) begin
        if (rrec_timer == 0) begin
          rrec_active = 0;
          job.rrec_busy <= 1'b0;
          job.rrec_done <= 1'b1;
          job.rrec_llr_missing <= head_plan(job_row(rrec_job)).rrec_missing;
          // A table job gets any sum and never the floor flag
          if (rrec_job.uci) job.rrec_llr_sum <= 18'(slots[head_slot].uci_llr_sum[rrec_job.entry]);
          if (rrec_job.pbch) begin
            int sum;
            sum = slots[head_slot].pbch_llr_sum[rrec_job.entry];
            job.rrec_llr_sum <= 16'(sum);
            job.rrec_below_floor <= sum < int'(slots[head_slot].cfg.pbch_floor);
          end
          rrec_finished = job_row(rrec_job);
        end else begin
          rrec_timer--;
        end
      end
      if (job.rrec_valid && job.rrec_ready) begin
        if (rrec_active) fail("rrec job while busy");
        rrec_job = job.job;
        check_job(job.job, "rrec");
        if (job.job.uci) begin
          // UCI jobs after the PBCH jobs and ahead of the table jobs, in UCI table order
          if (slots[head_slot].table_prepared)
            fail($sformatf("UCI %0d prepared after a table job", job.job.entry));
          for (int p = 0; p < PbchNum; p++) begin
            if (slots[head_slot].pbch_prep_due[p] && !slots[head_slot].pbch_prepared[p])
              fail($sformatf("UCI %0d prepared ahead of PBCH %0d", job.job.entry, p));
          end
          for (int u = 0; u < int'(job.job.entry); u++) begin
            if (slots[head_slot].uci_prep_due[u] && !slots[head_slot].uci_prepared[u])
              fail($sformatf("UCI %0d prepared ahead of UCI %0d", job.job.entry, u));
          end
          if (int'(job.job.entry) < UciNum) slots[head_slot].uci_prepared[job.job.entry] = 1;
        end else if (job.job.pbch) begin
          // PBCH jobs first, PBCH 0 before PBCH 1, without waiting for the descriptors
          if (slots[head_slot].table_prepared)
            fail($sformatf("PBCH %0d prepared after a table job", job.job.entry));
          if (job.job.entry != 0 && slots[head_slot].pbch_prep_due[0] &&
              !slots[head_slot].pbch_prepared[0])
            fail("PBCH 1 prepared ahead of PBCH 0");
          if (int'(job.job.entry) < PbchNum) slots[head_slot].pbch_prepared[job.job.entry] = 1;
        end else begin
          if (slots[head_slot].beats_seen != int'(slots[head_slot].cfg.table_count))
            fail("preparation before the last descriptor beat");
          for (int p = 0; p < PbchNum; p++) begin
            if (slots[head_slot].pbch_prep_due[p] && !slots[head_slot].pbch_prepared[p])
              fail($sformatf("entry %0d prepared ahead of PBCH %0d", job.job.entry, p));
          end
          for (int u = 0; u < UciNum; u++) begin
            if (slots[head_slot].uci_prep_due[u] && !slots[head_slot].uci_prepared[u])
              fail($sformatf("entry %0d prepared ahead of UCI %0d", job.job.entry, u));
          end
          slots[head_slot].table_prepared = 1;
        end
        // Descending AL, table order within an AL
        if (!job.job.pbch && !job.job.uci && order_al >= 0 && (int'(job.job.al) > order_al ||
            int'(job.job.al) == order_al && int'(job.job.entry) <= order_entry))
          fail($sformatf(
               "entry %0d at AL code %0d prepared after entry %0d at AL code %0d",
               job.job.entry,
               job.job.al,
               order_entry,
               order_al
               ));
        if (!job.job.pbch && !job.job.uci) begin
          order_al = int'(job.job.al);
          order_entry = int'(job.job.entry);
        end
        if (dec_active && int'(job.job.chan_half) == dec_half)
          fail("preparation writes the channel half under decode");
        prep_half_of[job_row(job.job)] = int'(job.job.chan_half);
        rrec_active = 1;
        rrec_timer = head_plan(job_row(job.job)).rrec_delay >= 0 ?
            head_plan(job_row(job.job)).rrec_delay : rnd_range(3, 40);
        job.rrec_busy <= 1'b1;
      end
      job.rrec_ready <= !rrec_active && rrec_drain == 0 && (rnd() % 3) != 0;
    end
  end

  // Code construction: any entry not locked
  always @(posedge clk) begin
    if (!rst_n) begin
      job.cons_ready <= 1'b0;
      job.cons_done  <= 1'b0;
      job.cons_entry <= '0;
      job.cons_busy  <= 1'b0;
      cons_active = 0;
      cons_drain = 0;
    end else begin
      job.cons_done <= 1'b0;
      if (job.cancel && cons_active) begin
        cons_active = 0;
        cons_cancels++;
        cons_drain = cancel_drain;
        if (cons_drain == 0) job.cons_busy <= 1'b0;
      end else if (cons_drain != 0) begin
        cons_drain--;
        if (cons_drain == 0) job.cons_busy <= 1'b0;
      end else if (cons_active) begin
        if (cons_timer == 0) begin
          int pick;
          pick = rnd_range(0, 3);
          while (job.cons_lock[pick]) pick = (pick + 1) % 4;
          cons_active = 0;
          job.cons_busy  <= 1'b0;
          job.cons_done  <= 1'b1;
          job.cons_entry <= 2'(pick);
          cons_entry_of[job_row(cons_job)] = pick;
          cons_finished = job_row(cons_job);
        end else begin
          cons_timer--;
        end
      end
      if (job.cons_valid && job.cons_ready) begin
        if (cons_active) fail("cons job while busy");
        cons_job = job.job;
        check_job(job.job, "cons");
        cons_active = 1;
        cons_timer  = head_plan(job_row(job.job)).cons_delay;
        job.cons_busy <= 1'b1;
      end
      job.cons_ready <= !cons_active && cons_drain == 0 && (rnd() % 3) != 0;
    end
  end

  // Prepared job waiting for the decoder, seen from the done pulses
  int rrec_done_entry = -1;
  int cons_done_entry = -1;
  int prepared_entry = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rrec_done_entry = -1;
      cons_done_entry = -1;
      prepared_entry  = -1;
    end else begin
      if (job.rrec_done && !job.rrec_llr_missing) rrec_done_entry = rrec_finished;
      if (job.cons_done) cons_done_entry = cons_finished;
      if (rrec_done_entry >= 0 && rrec_done_entry == cons_done_entry) begin
        prepared_entry  = rrec_done_entry;
        rrec_done_entry = -1;
        cons_done_entry = -1;
      end
      if (dec.start && prepared_entry == dec_entry_of_half[dec.chan_half]) prepared_entry = -1;
    end
  end

  // DECODER MODEL
  int dec_timer = 0;
  lsize_e dec_lsize_seen;
  int dec_entry_of_half[2];

  always @(posedge clk) begin
    if (job.rrec_valid && job.rrec_ready) dec_entry_of_half[job.job.chan_half] = job_row(job.job);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec.ready  <= 1'b0;
      dec.done   <= 1'b0;
      dec.result <= '0;
      dec_active = 0;
    end else begin
      dec.done <= 1'b0;
      if (dec.done) last_done[dec_entry] = cycle;
      if (dec_active) begin
        if (dec_timer == 0 || dec.abort) begin
          plan_t p;
          dec_result_t r;
          p = head_plan(dec_entry);
          r = '0;
          if (dec.abort) begin
            r.aborted = 1'b1;
            r.metric  = 16'(rnd());
          end else if (lsize_code(dec_lsize_seen) >= p.found_from) begin
            r.found = 1'b1;
            r.rnti_idx = 3'(p.rnti_idx);
            r.payload = p.payload;
            r.metric = 16'(p.metric);
          end else begin
            r.esc_valid = 1'b1;
            r.esc_metric = 16'(p.esc_metric);
            r.metric = 16'(p.esc_metric + 7);
          end
          r.cycles = 16'(rnd());
          dec.result <= r;
          dec.done   <= 1'b1;
          dec_active = 0;
        end else begin
          dec_timer--;
        end
      end
      if (dec.start) begin
        slot_t s;
        plan_t p;
        int expect_l;
        if (!dec.ready || dec_active) fail("decoder started while not ready");
        if (budget_watch && budget_pulses != 0) fail("decode started after the budget ran out");
        dec_entry = dec_entry_of_half[dec.chan_half];
        dec_half = int'(dec.chan_half);
        s = slots[head_slot];
        p = head_plan(dec_entry);
        if (prep_half_of[dec_entry] != int'(dec.chan_half))
          fail("decode on the wrong channel half");
        if (int'(dec.cons_entry) != cons_entry_of[dec_entry])
          fail("decode on the wrong cons entry");
        if (dec_entry >= UciRow) begin
          uci_desc_t d;
          int k;
          d = s.uci_desc[dec_entry-UciRow];
          k = ref_uci_k(int'(d.a));
          if (!dec.uci || dec.pbch || dec.a != d.a || int'(dec.k) != k ||
              dec.n_log2 != ref_rm(k, int'(d.e), 10).n_log2 || dec.rnti_mask != 0 ||
              dec.et_enable != s.cfg.et_enable)
            fail($sformatf("decode parameters of UCI %0d", dec_entry - UciRow));
        end else if (dec_entry >= CandMax) begin
          if (dec.uci || !dec.pbch || dec.a != 8'd32 || int'(dec.k) != 56 ||
              int'(dec.n_log2) != 9 || dec.rnti_mask != 0 || dec.et_enable != s.cfg.et_enable)
            fail($sformatf("decode parameters of PBCH %0d", dec_entry - CandMax));
        end else begin
          if (dec.pbch || dec.uci || dec.a != p.desc.a || int'(dec.k) != int'(p.desc.a) + 24 ||
              dec.n_log2 != ref_rm(int'(p.desc.a) + 24, 108 << p.desc.al).n_log2)
            fail($sformatf("decode parameters of entry %0d", dec_entry));
          if (dec.rnti != s.cfg.rnti || dec.rnti_mask != s.job_mask[dec_entry] ||
              dec.et_enable != s.cfg.et_enable)
            fail("decode RNTIs or early termination");
        end
        expect_l = decode_count[dec_entry] == 0 ? row_lsize(dec_entry) : 3;
        if (decode_count[dec_entry] > (s.x_tail[dec_entry].escalated ? 1 : 0))
          fail($sformatf("job of entry %0d decoded %0d times", dec_entry,
                         decode_count[dec_entry] + 1));
        if (lsize_code(dec.lsize) != expect_l)
          fail($sformatf(
               "entry %0d decode %0d list size %0d, expected %0d",
               dec_entry,
               decode_count[dec_entry],
               dec.lsize,
               expect_l
               ));
        if (model_check && dec_entry < CandMax) begin
          if (dec.rnti_mask != model_mask[dec_entry])
            fail($sformatf("decode of entry %0d with mask %h, model %h", dec_entry, dec.rnti_mask,
                           model_mask[dec_entry]));
          model_decoded[dec_entry] = 1;
        end
        if (decode_count[dec_entry] == 0) first_start[dec_entry] = cycle;
        decode_count[dec_entry]++;
        dec_lsize_seen = dec.lsize;
        dec_active = 1;
        dec_timer = p.dec_delay >= 0 ? p.dec_delay : rnd_range(10, 150);
      end
      dec.ready <= !dec_active && !dec.start && (rnd() % 4) != 0;
    end
  end

  // POWER UNIT MODEL
  // List size straight from the search space; escalation decided with one register stage.
  logic esc_compared;  // a threshold field decides
  metric_t esc_limit;

  assign esc.job_lsize = esc.ss_lsize;
  assign esc_compared = esc.esc_valid && esc.esc_enable && esc.starts_at_2 &&
      esc.dec_lsize inside {LSIZE_2, LSIZE_4};
  assign esc_limit = esc.dec_lsize == LSIZE_4 ? esc.esc_threshold_l4[esc.dec_al] :
      esc.esc_threshold[esc.dec_al];

  always @(posedge clk) begin
    if (!rst_n) esc.escalate <= 1'b0;
    else esc.escalate <= esc_compared && esc.esc_metric < esc_limit || uci_escalate_forced;
  end

  // Escalation inputs one cycle after each decode ends, when they show that decode
  covergroup cg_esc_decision with function sample (bit l4_field, bit escalates);
    cp_field: coverpoint l4_field {
      bins l2 = {0};
      bins l4 = {1};
    }
    cp_decision: coverpoint escalates {
      bins refused = {0};
      bins escalated = {1};
    }
    x_field_decision: cross cp_field, cp_decision;
  endgroup

  cg_esc_decision esc_cover = new();
  int esc_decisions[2][2] = '{default: 0};  // by field (L = 2, L = 4) and outcome
  logic dec_done_q;

  always @(posedge clk) begin
    dec_done_q <= rst_n && dec.done;
    if (rst_n && dec_done_q && esc.esc_valid && head_slot < slots.size()) begin
      slot_t s;
      int expect_l;
      bit l4_field;
      bit escalates;
      s = slots[head_slot];
      expect_l = decode_count[dec_entry] > 1 ? 3 : row_lsize(dec_entry);
      if (esc.esc_threshold != s.cfg.esc_threshold || esc.esc_threshold_l4 != s.cfg.esc_threshold_l4
          || esc.dec_al != al_e'(row_al(dec_entry)) || lsize_code(esc.dec_lsize) != expect_l
          || esc.starts_at_2 != row_starts_2(dec_entry) || esc.esc_enable != s.cfg.esc_enable)
        fail($sformatf("escalation inputs of entry %0d: AL code %0d, list size %0d, L = 2 entry %0d",
                       dec_entry, esc.dec_al, lsize_code(esc.dec_lsize), esc.starts_at_2));
      if (esc_compared) begin
        l4_field = esc.dec_lsize == LSIZE_4;
        escalates = esc.esc_metric < esc_limit;
        esc_cover.sample(l4_field, escalates);
        esc_decisions[l4_field][escalates]++;
      end
    end
  end

  logic hold = 1'b0;
  assign pwr.hold = hold;

  // RESULT WRITER MODEL
  int status_seen[16];
  int escalated_seen = 0;
  int inflight = 0;
  longint unsigned response_due[$];
  int response_hold = 0;  // fixed write response delay, 0 draws one per record
  longint unsigned response_edge;  // edge that took the latest write response

  function automatic bit rrec_missing_only(slot_t s, int row);
    if (row >= UciRow) return s.uci_prep_due[row-UciRow];
    if (row >= CandMax) return s.pbch_prep_due[row-CandMax];
    return s.leader[row] >= 0 && !s.plan[s.leader[row]].missing &&
        s.plan[s.leader[row]].rrec_missing;
  endfunction

  function automatic void check_record(logic [AxiAddrWidth-1:0] addr, payload_t payload,
                                       record_tail_t t, cell_id_t cell_id, logic lmax64);
    slot_t s;
    int e;
    int row;
    record_tail_t x;
    payload_t x_payload;
    bit budget_ok;
    cell_id_t x_cell_id;
    logic x_lmax64;

    s = slots[head_slot];
    e = int'(t.entry);
    row = t.uci ? UciRow + e : (t.pbch ? CandMax + e : e);
    if (t.uci && (t.pbch || e >= int'(s.cfg.uci_count))) begin
      fail($sformatf("record for UCI %0d beyond the UCI count", e));
      return;
    end
    if (t.pbch && (e >= PbchNum || !s.cfg.pbch[e%PbchNum].enable)) begin
      fail($sformatf("record for PBCH %0d, which is not enabled", e));
      return;
    end
    if (!t.pbch && !t.uci && e >= int'(s.cfg.table_count)) begin
      fail($sformatf("record for entry %0d beyond the table", e));
      return;
    end
    if (s.recorded[row]) fail($sformatf("second record for row %0d", row));
    slots[head_slot].recorded[row] = 1;
    status_seen[t.status]++;
    if (t.escalated) escalated_seen++;
    slots[head_slot].records++;
    if (addr != {s.cfg.result_addr[AxiAddrWidth-1:5], 5'b0} + AxiAddrWidth'(32 * row))
      fail($sformatf("record address %h for row %0d", addr, row));
    x_cell_id = t.pbch ? s.cfg.pbch[e%PbchNum].cell_id : '0;
    x_lmax64 = t.pbch ? s.cfg.pbch[e%PbchNum].lmax64 : 1'b0;
    if (cell_id != x_cell_id || lmax64 != x_lmax64)
      fail($sformatf("record of row %0d with N_ID %0d and L_max class %0d", row, cell_id, lmax64));

    // Expected record, with the cycles of the job's decodes
    x = s.x_tail[row];
    x_payload = s.x_payload[row];
    if (s.x_decoded[row]) begin
      int lead;
      lead = t.pbch || t.uci ? row : s.leader[e];
      x.cycles = (last_done[lead] - first_start[lead] > 65535) ? 16'hffff :
          16'(last_done[lead] - first_start[lead]);
    end

    // A budget record may stand for any entry not yet settled when the budget ran out. That
    // includes a job whose CCEs are all in the written map but which rate recovery would have
    // found missing, because the budget can stop its preparation first.
    budget_ok = s.allow_budget && t.status == ST_BUDGET && (!(x.status inside {ST_INVALID,
        ST_DESC_ERROR, ST_LLR_MISSING}) || x.status == ST_LLR_MISSING && rrec_missing_only(s, row));
    if (budget_ok) begin
      if (payload != '0 || t.rnti != 0 || t.rnti_idx != 0 || t.metric != 0 || t.a != x.a ||
          t.seq != x.seq || t.pbch != x.pbch || t.uci != x.uci || t.llr_sum != 0 ||
          t.llr_sum_hi != 0 || t.uci && t.escalated)
        fail($sformatf("budget record of row %0d: %p", row, t));
    end else if (t != x || payload != x_payload) begin
      fail($sformatf("record of row %0d\n  seen     %p\n  expected %p", row, t, x));
    end
    if (t.pbch) begin
      pbch_tail_seen[e%PbchNum] = t;
      pbch_payload_seen[e%PbchNum] = payload;
    end
    if (t.uci) begin
      uci_tail_seen[e%UciNum] = t;
      uci_payload_seen[e%UciNum] = payload;
    end

    // The model has no cycle timing and numbers slots on its own
    if (model_check && !t.pbch && !t.uci) begin
      record_tail_t m;
      m = model_tail[e];
      m.seq = t.seq;
      m.cycles = t.cycles;
      if (t != m || payload != model_payload[e])
        fail($sformatf("record of entry %0d\n  seen  %p\n  model %p", e, t, m));
    end
  endfunction

  int response_delay = 0;  // added to every write response
  bit writer_full = 0;  // every record refused

  always @(posedge clk) begin
    if (!rst_n) begin
      res.ready <= 1'b0;
      res.idle  <= 1'b1;
      inflight = 0;
      response_due.delete();
    end else begin
      while (response_due.size() != 0 && response_due[0] <= cycle) begin
        void'(response_due.pop_front());
        inflight--;
        response_edge = cycle;
      end
      if (res.valid && res.ready) begin
        check_record(res.addr, res.payload, res.tail, res.cell_id, res.lmax64);
        if (res.tail.status == ST_LLR_MISSING && cons_active)
          slots[head_slot].missing_record_while_cons = 1;
        inflight++;
        response_due.push_back(cycle + (response_hold > 0 ? longint'(response_hold) :
                                        longint'(rnd_range(2, 25)) + response_delay));
      end
      res.idle  <= inflight == 0;
      res.ready <= (rnd() % 3) != 0 && !writer_full;
    end
  end

  // COVER POINTS
  // Every record by status, with merged jobs, the cause of a skip, escalation and the first
  // validation rule that an invalid descriptor breaks
  typedef enum int {
    RULE_NONE,
    RULE_AL,
    RULE_A_RANGE,
    RULE_K_OVER_E,
    RULE_NO_RNTI,
    RULE_CCE_RANGE,
    RULE_EMPTY_CORESET,
    RULE_STORE_RANGE,
    RULE_DURATION,
    RULE_R_SIZE,
    RULE_BUNDLE_SIZE,
    RULE_INTERLEAVER,
    RULE_CCE_MULTIPLE,
    RULE_SHIFT
  } rule_e;

  localparam int RuleNum = RULE_SHIFT + 1;

  function automatic rule_e invalid_rule(desc_t d, coreset_t g);
    if (d.al > 4) return RULE_AL;
    if (d.a < 12 || d.a > 140) return RULE_A_RANGE;
    if (d.a + 24 > 108 * (1 << d.al)) return RULE_K_OVER_E;
    if (d.rnti_mask == 0) return RULE_NO_RNTI;
    if (g.cce_count == 0) return RULE_EMPTY_CORESET;
    if (d.first_cce + (1 << d.al) > g.cce_count) return RULE_CCE_RANGE;
    if (g.store_base + g.cce_count > 128) return RULE_STORE_RANGE;
    if (!(int'(g.duration) inside {[1 : 3]})) return RULE_DURATION;
    // An interleaved CORESET's CCE count rule is checked after the interleaver rule, so a
    // count that breaks both still counts for the interleaver rule
    if (!g.interleaved)
      return int'(g.cce_count) % int'(g.duration) != 0 ? RULE_CCE_MULTIPLE : RULE_NONE;
    if (!(int'(g.r) inside {2, 3, 6})) return RULE_R_SIZE;
    if (!ref_bundle_allowed(int'(g.duration), int'(g.bundle))) return RULE_BUNDLE_SIZE;
    if (((6 * g.cce_count) % (g.bundle * g.r)) != 0) return RULE_INTERLEAVER;
    if (int'(g.cce_count) % int'(g.duration) != 0) return RULE_CCE_MULTIPLE;
    if (int'(g.shift) > RefShiftMax) return RULE_SHIFT;
    return RULE_NONE;
  endfunction

  covergroup cg_record with function sample (status_e status, bit merged, int skip,
                                             bit escalated, rule_e rule);
    cp_status: coverpoint status {
      bins not_found = {ST_NOT_FOUND};
      bins found = {ST_FOUND};
      bins skipped = {ST_SKIPPED};
      bins budget = {ST_BUDGET};
      bins invalid = {ST_INVALID};
      bins llr_missing = {ST_LLR_MISSING};
      bins desc_error = {ST_DESC_ERROR};
    }
    cp_merged: coverpoint merged {
      bins single = {0};
      bins merged = {1};
    }
    cp_skip: coverpoint skip {
      bins found_map = {1};
      bins early_stop = {2};
    }
    cp_escalated: coverpoint escalated {
      bins not_escalated = {0};
      bins escalated = {1};
    }
    cp_rule: coverpoint rule {
      bins al = {RULE_AL};
      bins a_range = {RULE_A_RANGE};
      bins k_over_e = {RULE_K_OVER_E};
      bins no_rnti = {RULE_NO_RNTI};
      bins cce_range = {RULE_CCE_RANGE};
      bins empty_coreset = {RULE_EMPTY_CORESET};
      bins store_range = {RULE_STORE_RANGE};
      bins duration = {RULE_DURATION};
      bins r_size = {RULE_R_SIZE};
      bins bundle_size = {RULE_BUNDLE_SIZE};
      bins interleaver = {RULE_INTERLEAVER};
      bins cce_multiple = {RULE_CCE_MULTIPLE};
      bins shift = {RULE_SHIFT};
    }
  endgroup

  cg_record record_cover = new();

  covergroup cg_pbch_record with function sample (status_e status, bit escalated, bit index);
    cp_status: coverpoint status {
      bins not_found = {ST_NOT_FOUND};
      bins found = {ST_FOUND};
      bins budget = {ST_BUDGET};
      bins invalid = {ST_INVALID};
      bins llr_missing = {ST_LLR_MISSING};
    }
    cp_escalated: coverpoint escalated {
      bins not_escalated = {0};
      bins escalated = {1};
    }
    cp_index: coverpoint index {
      bins pbch_0 = {0};
      bins pbch_1 = {1};
    }
  endgroup

  cg_pbch_record pbch_cover = new();

  covergroup cg_uci_record with function sample (status_e status);
    cp_status: coverpoint status {
      bins not_found = {ST_NOT_FOUND};
      bins found = {ST_FOUND};
      bins budget = {ST_BUDGET};
      bins invalid = {ST_INVALID};
      bins llr_missing = {ST_LLR_MISSING};
      bins desc_error = {ST_DESC_ERROR};
    }
  endgroup

  cg_uci_record uci_cover = new();
  int interleaver_records = 0;
  int rule_records[RuleNum] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n && res.valid && res.ready && head_slot < slots.size()) begin
      slot_t s;
      int e;
      int members;
      rule_e rule;
      s = slots[head_slot];
      e = int'(res.tail.entry);
      members = 0;
      rule = RULE_NONE;
      if (res.tail.uci) begin
        uci_cover.sample(res.tail.status);
      end else if (res.tail.pbch) begin
        pbch_cover.sample(res.tail.status, res.tail.escalated, res.tail.entry[0]);
      end else if (e < CandMax) begin
        for (int i = 0; i < int'(s.cfg.table_count); i++)
        if (s.leader[e] >= 0 && s.leader[i] == s.leader[e]) members++;
        if (res.tail.status == ST_INVALID)
          rule = invalid_rule(s.plan[e].desc, s.cfg.coreset[s.plan[e].desc.coreset]);
        if (rule == RULE_INTERLEAVER) interleaver_records++;
        rule_records[rule]++;
        record_cover.sample(res.tail.status, members > 1,
                            res.tail.status == ST_SKIPPED ? s.x_skip[e] : 0, res.tail.escalated,
                            rule);
      end
    end
  end

  // SLOT RELEASE AND EVENTS
  int budget_pulses = 0;
  bit budget_watch = 0;
  int desc_err_pulses = 0;
  int invalid_pulses = 0;
  int llr_missing_pulses = 0;
  int escalated_pulses = 0;
  int ar_taken = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      budget_pulses += $countones(evt.budget);
      if (evt.desc_err) desc_err_pulses++;
      if (evt.invalid) invalid_pulses++;
      if (evt.llr_missing) llr_missing_pulses++;
      if (evt.escalated) escalated_pulses++;
      if (axi.arvalid && axi.arready) ar_taken++;
      if (slot.release_valid) begin
        if (!evt.slot_done) fail("release without slot_done");
        if (head_slot >= slots.size()) begin
          fail("release with no slot");
        end else begin
          slot_t s;
          s = slots[head_slot];
          if (int'(slot.release_ctx) != s.ctx || slot.release_half != s.cfg.half)
            fail("release of the wrong context or half");
          if (s.beats_seen != int'(s.cfg.table_count)) fail("release before every descriptor beat");
          if (s.records != int'(s.cfg.table_count) + pbch_count(s.cfg) + int'(s.cfg.uci_count))
            fail($sformatf("release with %0d of %0d records", s.records,
                           int'(s.cfg.table_count) + pbch_count(s.cfg) + int'(s.cfg.uci_count)));
          if (s.uci_beats_seen != int'(s.cfg.uci_count))
            fail("release before every UCI descriptor beat");
          if (inflight != 0 || res.valid) fail("release with a record in flight");
          if (rrec_active || cons_active || job.rrec_busy || job.cons_busy)
            fail("release while a preparation runs");
          if (dec_active) fail("release while decoding");
          slots[head_slot].released = 1;
          head_slot++;
          order_al = -1;
          for (int i = 0; i < RowNum; i++) begin
            decode_count[i] = 0;
            first_start[i] = 0;
            last_done[i] = 0;
          end
        end
      end else if (evt.slot_done) begin
        fail("slot_done without release");
      end
    end
  end

  // Hold: no new fetch and no new preparation may begin
  logic arvalid_q;
  logic rrec_valid_q;
  logic cons_valid_q;
  logic hold_q;

  always @(posedge clk) begin
    arvalid_q <= axi.arvalid;
    rrec_valid_q <= job.rrec_valid;
    cons_valid_q <= job.cons_valid;
    hold_q <= hold;
    if (rst_n && hold && hold_q) begin
      if (axi.arvalid && !arvalid_q) fail("burst requested under hold");
      if (job.rrec_valid && !rrec_valid_q || job.cons_valid && !cons_valid_q)
        fail("preparation started under hold");
    end
  end

  // STIMULUS
  function automatic coreset_t make_coreset(int base, int count, bit interleaved);
    coreset_t g;
    int b_opts[3] = '{2, 3, 6};
    g = '0;
    g.store_base = 7'(base);
    g.cce_count = 8'(count);
    g.duration = 2'(rnd_range(1, 3));
    // A good CORESET's CCE count is a multiple of its duration: take the largest duration
    // up to the one drawn that divides it, with no extra draw
    while (count % int'(g.duration) != 0) g.duration = g.duration - 2'd1;
    g.interleaved = interleaved;
    g.bundle = 3'd6;
    if (interleaved) g.bundle = 3'(rnd_range(0, 1) != 0 ? 6 : (g.duration == 3 ? 3 : 2));
    g.r = 3'(b_opts[rnd_range(0, 2)]);
    g.shift = 9'(rnd_range(0, 274));
    return g;
  endfunction

  function automatic slot_ctx_t make_cfg(int count, logic [AxiAddrWidth-1:0] table_addr,
                                         logic [AxiAddrWidth-1:0] result_addr, int half, int seq);
    slot_ctx_t c;
    c = '0;
    c.table_addr = table_addr;
    c.table_count = 7'(count);
    c.result_addr = result_addr;
    c.coreset[0] = make_coreset(0, 48, 0);
    c.coreset[1] = make_coreset(48, 36, 1);
    c.coreset[2] = make_coreset(84, 36, 1);
    c.coreset[3] = make_coreset(120, 8, 0);
    for (int k = 0; k < RntiNum; k++) c.rnti[k] = 16'(rnd());
    for (int s = 0; s < SsNum; s++) c.ss_lsize[s] = lsize_e'(rnd_range(0, 3));
    // Thresholds differ by AL and starting list size, so a metric of 500 escalates from L = 2
    // at AL 1, 4 and 16 only, and from L = 4 at AL 2 and 8 only
    for (int a = 0; a < AlNum; a++) begin
      c.esc_threshold[a] = a % 2 == 0 ? 16'd1000 : 16'd400;
      c.esc_threshold_l4[a] = a % 2 == 0 ? 16'd400 : 16'd1000;
    end
    c.esc_enable = 1'b1;
    c.et_enable = 1'(rnd());
    c.budget = '0;
    c.half = 1'(half);
    c.seq = 8'(seq);
    return c;
  endfunction

  // A descriptor that passes validation, on a random CORESET or the one given
  function automatic desc_t make_good_desc(slot_ctx_t cfg, int coreset = -1);
    desc_t d;
    int al;
    int count;
    d = desc_t'({rnd(), rnd(), rnd(), rnd()});
    d.coreset = 2'(coreset < 0 ? rnd_range(0, 3) : coreset);
    count = int'(cfg.coreset[d.coreset].cce_count);
    al = rnd_range(0, 4);
    while ((1 << al) > count) al--;
    d.al = 3'(al);
    d.first_cce = 7'(rnd_range(0, (count - (1 << al)) >> al) << al);
    d.a = 8'(rnd_range(12, 140));
    while (int'(d.a) + 24 > 108 * (1 << al)) d.a = 8'(rnd_range(12, 140));
    d.rnti_mask = 8'(rnd_range(1, 255));
    d.ss = 4'(rnd_range(0, 15));
    return d;
  endfunction

  // A descriptor with one field broken, or left random
  function automatic desc_t make_bad_desc(slot_ctx_t cfg);
    desc_t d;
    d = make_good_desc(cfg);
    case (rnd_range(
        0, 5
    ))
      0: d.al = 3'(rnd_range(5, 7));
      1: d.a = 8'(rnd() % 2 ? rnd_range(0, 11) : rnd_range(141, 255));
      2: begin
        d.al = 3'd0;
        d.a  = 8'(rnd_range(85, 140));
      end
      3: d.rnti_mask = '0;
      4: d.first_cce = 7'(cfg.coreset[d.coreset].cce_count - (1 << d.al) + rnd_range(1, 8));
      default: d = desc_t'({rnd(), rnd(), rnd(), rnd()});
    endcase
    return d;
  endfunction

  function automatic plan_t make_plan(desc_t d);
    plan_t p;
    p.desc = d;
    p.desc_error = 0;
    p.missing = 0;
    p.rrec_missing = 0;
    p.found_from = rnd_range(1, 4);
    p.rnti_idx = rnd_range(0, 7);
    while (d.rnti_mask != 0 && !d.rnti_mask[p.rnti_idx]) p.rnti_idx = (p.rnti_idx + 1) % 8;
    p.metric = rnd_range(0, 3000);
    p.esc_metric = rnd_range(0, 2000);
    p.payload = '0;
    for (int i = 0; i < int'(d.a) && i < AMax; i++) p.payload[i] = 1'(rnd());
    p.cons_delay = rnd_range(2, 30);
    p.rrec_delay = -1;
    p.dec_delay = -1;
    return p;
  endfunction

  // Copies of good entries under other search spaces and masks, at random places
  function automatic void add_copies(input slot_ctx_t cfg, ref plan_t plan[CandMax],
                                    input int count);
    for (int i = 0; i < count; i++) begin
      int from;
      if (rnd() % 4 != 0) continue;
      from = rnd_range(0, count - 1);
      if (from == i || plan[from].desc_error || ref_invalid(plan[from].desc,
                                                            cfg.coreset[plan[from].desc.coreset]))
        continue;
      plan[i] = make_plan(plan[from].desc);
      plan[i].desc.rnti_mask = 8'(rnd_range(1, 255));
      plan[i].desc.ss = 4'(rnd_range(0, 15));
    end
  endfunction

  // PBCH job register and decode plan with random fields, enabled
  function automatic pbch_cfg_t make_pbch(int first_cce);
    pbch_cfg_t c;
    c = pbch_cfg_t'(rnd());
    c.enable = 1'b1;
    c.first_cce = 7'(first_cce);
    return c;
  endfunction

  function automatic plan_t make_pbch_plan();
    plan_t p;
    p.desc = '0;
    p.desc_error = 0;
    p.missing = 0;
    p.rrec_missing = 0;
    p.found_from = rnd_range(1, 4);
    p.rnti_idx = 0;
    p.metric = rnd_range(0, 3000);
    p.esc_metric = rnd_range(0, 2000);
    // Bits above the payload stand for decoder state that the record must not show
    p.payload = payload_t'({5{rnd()}});
    p.cons_delay = rnd_range(2, 30);
    p.rrec_delay = -1;
    p.dec_delay = -1;
    return p;
  endfunction

  // Store CCE offset of a hole in each PBCH job's CCEs for the next add_slot, -1 for none
  int pbch_hole[PbchNum] = '{default: -1};
  int store_holes[$];  // further store CCEs left unwritten in the next add_slot

  // Place the table in memory and queue the slot
  task automatic add_slot(slot_ctx_t cfg, plan_t plan[CandMax], bit allow_budget, int holes = 0);
    slot_t s;
    s.cfg = cfg;
    s.plan = plan;
    s.records = 0;
    s.released = 0;
    s.allow_budget = allow_budget;
    s.missing_record_while_cons = 0;
    s.beats_seen = 0;
    for (int i = 0; i < RowNum; i++) s.recorded[i] = 0;
    s.pbch_plan = pbch_plan_next;
    s.pbch_llr_sum = pbch_sum_next;
    s.pbch_prepared = '{default: 0};
    s.uci_desc = uci_desc_next;
    s.uci_plan = uci_plan_next;
    s.uci_llr_sum = uci_sum_next;
    s.uci_prepared = '{default: 0};
    s.uci_beats_seen = 0;
    for (int u = 0; u < UciNum; u++) s.uci_plan[u].desc_error = uci_err_next[u];
    s.table_prepared = 0;
    s.written = '1;
    for (int i = 0; i < holes; i++) s.written[rnd_range(0, StoreCces - 1)] = 1'b0;
    for (int p = 0; p < PbchNum; p++) begin
      if (pbch_hole[p] >= 0) s.written[cfg.pbch[p].first_cce+7'(pbch_hole[p])] = 1'b0;
      pbch_hole[p] = -1;
    end
    foreach (store_holes[i]) s.written[store_holes[i]] = 1'b0;
    store_holes.delete();
    for (int i = 0; i < int'(cfg.table_count); i++) begin
      coreset_t g;
      g = cfg.coreset[plan[i].desc.coreset];
      s.plan[i].missing = !plan[i].desc_error && !ref_invalid(plan[i].desc, g) &&
          (ref_cces(plan[i].desc, g, 1 << plan[i].desc.al) & ~s.written) != '0;
    end
    build_reference(s);
    build_pbch_reference(s);
    build_uci_reference(s);
    for (int i = 0; i < int'(cfg.table_count); i++) begin
      logic [AxiAddrWidth-1:0] addr;
      addr = {cfg.table_addr[AxiAddrWidth-1:4], 4'b0} + AxiAddrWidth'(16 * i);
      memory[addr] = plan[i].desc;
      if (plan[i].desc_error) err_beats.push_back(addr);
    end
    for (int u = 0; u < int'(cfg.uci_count); u++) begin
      logic [AxiAddrWidth-1:0] addr;
      addr = {cfg.uci_addr[AxiAddrWidth-1:4], 4'b0} + AxiAddrWidth'(16 * u);
      memory[addr] = s.uci_desc[u];
      if (uci_err_next[u]) err_beats.push_back(addr);
    end
    uci_err_next = '{default: 0};

    // Regs model: wait for a free context and half, then show the start until it is taken
    @(posedge clk);
    while (&slot.ctx_busy || head_slot < slots.size() && slots[slots.size()-1].cfg.half == cfg.half)
      @(posedge clk);
    s.ctx = slot.ctx_busy[0] ? 1 : 0;
    s.start_cycle = cycle;
    slots.push_back(s);
    written_map[cfg.half] <= s.written;
    slot.ctx[s.ctx] <= cfg;
    start_ctx <= 1'(s.ctx);
    start_pending <= 1'b1;
    @(posedge clk);
    while (!slot.ctx_busy[s.ctx]) @(posedge clk);
    start_pending <= 1'b0;
    if (start_waits > 1) starts_held++;
  endtask

  task automatic wait_slots_done(string name);
    longint unsigned limit;
    limit = cycle + SlotTimeout;
    while (head_slot < slots.size() && cycle < limit) @(posedge clk);
    if (head_slot < slots.size()) fail($sformatf("%s: slot %0d never released", name, head_slot));
  endtask

  task automatic finish_case(string name);
    if (case_errors == 0) begin
      cases_passed++;
      $display("PASS %s", name);
    end else begin
      cases_failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
    case_errors = 0;
  endtask

  int seq_next = 1;
  logic [AxiAddrWidth-1:0] table_base = 40'h12_3456_0000;

  function automatic logic [AxiAddrWidth-1:0] next_table(int offset_beats);
    table_base += 40'h1_0000;
    return table_base + AxiAddrWidth'(offset_beats * 16);
  endfunction

  // CASES
  task automatic case_basic();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    // Table 5 beats below a 4 KB boundary, so the first burst is cut there
    cfg = make_cfg(40, next_table(256 - 5), 40'h80_0000_0000, 0, seq_next++);
    for (int i = 0; i < 40; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      plan[i].missing = 0;
    end
    add_slot(cfg, plan, 0);
    wait_slots_done("basic");
    if (max_outstanding_seen != 2)
      fail($sformatf("at most %0d bursts outstanding, expected two", max_outstanding_seen));
    finish_case("basic table in order, 4 KB split");
  endtask

  task automatic case_validation();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int invalid_seen;
    cfg = make_cfg(64, next_table(rnd_range(0, 255)), 40'h80_0001_0000 + 40'h1f, 1, seq_next++);
    cfg.coreset[3].store_base = 7'd124;  // store range runs past CCE 128
    cfg.coreset[2].cce_count = 8'd35;  // 6 x 35 fits only some interleavers
    for (int i = 0; i < 64; i++) begin
      plan[i] = make_plan(rnd() % 2 ? make_bad_desc(cfg) : make_good_desc(cfg));
      plan[i].desc_error = (rnd() % 8) == 0;
    end
    add_slot(cfg, plan, 0, 6);
    wait_slots_done("validation");
    finish_case("validation, descriptor errors, LLR_MISSING");
  endtask

  task automatic case_escalation();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(12, next_table(3), 40'h80_0002_0000, 0, seq_next++);
    cfg.ss_lsize[0] = LSIZE_2;
    cfg.ss_lsize[1] = LSIZE_4;
    cfg.ss_lsize[2] = LSIZE_8_RSVD;
    for (int i = 0; i < 12; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      plan[i].missing = 0;
      plan[i].desc.ss = 4'(i % 3);
      plan[i].found_from = (i % 4 == 0) ? 4 : 3;  // found only at L = 8, or never
      plan[i].esc_metric = (i % 6 < 3) ? 500 : 1500;  // below and above the threshold
    end
    add_slot(cfg, plan, 0);
    wait_slots_done("escalation");
    // Threshold met in a slot with escalation off: no second decode
    cfg = make_cfg(6, next_table(0), 40'h80_0003_0000, 1, seq_next++);
    cfg.esc_enable = 1'b0;
    for (int s = 0; s < SsNum; s++) cfg.ss_lsize[s] = LSIZE_2;
    for (int i = 0; i < 6; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      plan[i].missing = 0;
      plan[i].found_from = 3;
      plan[i].esc_metric = 10;
    end
    add_slot(cfg, plan, 0);
    wait_slots_done("escalation off");
    finish_case("escalation re-decode at L = 8");
  endtask

  task automatic case_late_preparation();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(5, next_table(10), 40'h80_0004_0000, 0, seq_next++);
    for (int i = 0; i < 5; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      plan[i].missing = 0;
    end
    for (int i = 0; i < 5; i++) plan[i].found_from = 4;
    plan[4].rrec_missing = 1;
    plan[4].cons_delay = 400;  // rrec reports the CCE missing long before cons is done
    add_slot(cfg, plan, 0);
    wait_slots_done("late preparation");
    if (!slots[slots.size()-1].missing_record_while_cons)
      fail("the last record never met a running preparation");
    finish_case("release waits for a preparation after the last record");
  endtask

  task automatic case_two_slots();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    // Three slots back to back, one of them empty, so both contexts are busy at once
    for (int n = 0; n < 3; n++) begin
      int count;
      count = n == 1 ? 0 : rnd_range(20, 64);
      cfg = make_cfg(
          count,
          next_table(
              rnd_range(200, 255)
          ),
          40'h80_0010_0000 + 40'(n) * 40'h1000,
          n % 2,
          seq_next++
      );
      for (int i = 0; i < count; i++) plan[i] = make_plan(make_good_desc(cfg));
      add_copies(cfg, plan, count);
      add_slot(cfg, plan, 0, 3);
    end
    wait_slots_done("two slots");
    finish_case("back-to-back slots, empty table");
  endtask

  task automatic case_budget();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(30, next_table(0), 40'h80_0020_0000, 1, seq_next++);
    cfg.budget = 24'd1500;
    for (int i = 0; i < 30; i++)
      plan[i] = make_plan(rnd() % 5 == 0 ? make_bad_desc(cfg) : make_good_desc(cfg));
    budget_pulses = 0;
    budget_watch  = 1;
    add_slot(cfg, plan, 1);
    wait_slots_done("budget");
    budget_watch = 0;
    if (budget_pulses != 1) fail($sformatf("%0d budget events, expected one", budget_pulses));
    finish_case("cycle budget abort");
  endtask

  // DRAIN MONITOR
  // The result writer and the preparation busy flags are joined with drained at the power unit,
  // so drained itself covers only the fetches, jobs and records of the scheduler.
  logic drain_watch = 1'b0;
  int drain_waiting = -1;  // the job prepared when hold rose

  function automatic bit units_idle();
    return !rrec_active && !cons_active && !job.rrec_busy && !job.cons_busy && inflight == 0 &&
        res.idle;
  endfunction

  // The prepared job is followed by its record, not by the done-pulse model, whose blocking
  // updates race the other models at the clock edge.
  always @(negedge clk) begin
    if (rst_n && drain_watch && drained &&
        (outstanding != 0 || dec_active || dec.done || res.valid ||
         drain_waiting >= 0 && !slots[head_slot].recorded[drain_waiting]))
      fail($sformatf(
           "drained with %0d bursts, decode %0b, done %0b, record %0b, prepared entry %0d unrecorded",
           outstanding, dec_active, dec.done, res.valid, drain_waiting));
  end

  // Slow partners: arready low for 20,000 cycles from the start, then write responses 17,000
  // cycles late, longer than any gap of the scheduler's own
  task automatic case_slow_partners();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int taken_before;
    cfg = make_cfg(2, next_table(0), 40'h80_0038_0000, 0, seq_next++);
    for (int i = 0; i < 2; i++) plan[i] = make_plan(make_good_desc(cfg));
    memory_stall = 1;
    taken_before = ar_taken;
    add_slot(cfg, plan, 0);
    repeat (20_000) @(posedge clk);
    if (ar_taken != taken_before) fail("descriptor address taken while arready is low");
    memory_stall = 0;
    wait_slots_done("slow descriptor memory");
    cfg = make_cfg(2, next_table(0), 40'h80_0039_0000, 0, seq_next++);
    for (int i = 0; i < 2; i++) plan[i] = make_plan(make_good_desc(cfg));
    response_delay = 17_000;
    add_slot(cfg, plan, 0);
    wait_slots_done("slow write responses");
    response_delay = 0;
    finish_case("slow descriptor memory and write responses");
  endtask

  task automatic case_hold();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    longint unsigned limit;
    int waiting;
    cfg = make_cfg(64, next_table(100), 40'h80_0030_0000, 0, seq_next++);
    for (int i = 0; i < 64; i++) plan[i] = make_plan(make_good_desc(cfg));
    add_slot(cfg, plan, 0);
    // Raise hold with one job decoding and the next one prepared
    limit = cycle + 5000;
    while (!(dec_active && prepared_entry >= 0) && cycle < limit) @(posedge clk);
    if (!(dec_active && prepared_entry >= 0)) fail("no prepared job behind a decoding one");
    waiting = prepared_entry;
    drain_waiting = waiting;
    hold <= 1'b1;
    drain_watch <= 1'b1;
    limit = cycle + 5000;
    while (!(drained && units_idle()) && cycle < limit) @(posedge clk);
    if (!drained) fail("never drained under hold");
    if (!units_idle()) fail("preparation or result writer still busy under hold");
    repeat (3) @(posedge clk);
    if (!drained || !units_idle() || dec_active || outstanding != 0)
      fail("drain complete while work is in flight");
    drain_watch <= 1'b0;
    drain_waiting = -1;
    if (waiting >= 0 && !slots[head_slot].recorded[waiting])
      fail("the prepared job was not decoded during the drain");
    repeat (200) @(posedge clk);
    if (!drained) fail("drained fell under hold");
    hold <= 1'b0;
    // Hold again during the table fetch of the next slot
    cfg = make_cfg(64, next_table(250), 40'h80_0031_0000, 1, seq_next++);
    for (int i = 0; i < 64; i++) plan[i] = make_plan(make_good_desc(cfg));
    fork
      add_slot(cfg, plan, 0);
      begin
        repeat (4) @(posedge clk);
        hold <= 1'b1;
        repeat (300) @(posedge clk);
        hold <= 1'b0;
      end
    join
    wait_slots_done("hold");
    finish_case("hold stops fetch and preparation");
  endtask

  // Reset in the middle of a slot abandons it, and the next slot runs normally
  task automatic case_reset();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(64, next_table(128), 40'h80_0040_0000, 0, seq_next++);
    for (int i = 0; i < 64; i++) plan[i] = make_plan(make_good_desc(cfg));
    add_slot(cfg, plan, 0);
    repeat (rnd_range(100, 900)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (slot.ctx_busy != 0 || axi.arvalid || axi.rready || res.valid || job.rrec_valid ||
        job.cons_valid || dec.start || slot.release_valid)
      fail("outputs active in reset");
    rst_n <= 1'b1;
    head_slot = slots.size();
    order_al  = -1;
    for (int i = 0; i < RowNum; i++) decode_count[i] = 0;
    @(posedge clk);
    if (axi.rready || axi.arvalid) fail("read channel active in the first cycle after reset");
    cfg = make_cfg(20, next_table(240), 40'h80_0041_0000, 0, seq_next++);
    for (int i = 0; i < 20; i++) plan[i] = make_plan(make_good_desc(cfg));
    add_slot(cfg, plan, 0);
    wait_slots_done("after reset");
    finish_case("reset in mid-slot");
  endtask

  // One candidate in three entries, spread over the table, with the L = 2 search space last.
  // The job starts at L = 4 and escalates for the last entry. That copy arrives long after the
  // first job could have left.
  task automatic case_merge();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    desc_t shared;
    cfg = make_cfg(48, next_table(200), 40'h80_0050_0000, 1, seq_next++);
    cfg.ss_lsize[0] = LSIZE_8_RSVD;
    cfg.ss_lsize[1] = LSIZE_4;
    cfg.ss_lsize[2] = LSIZE_2;
    cfg.esc_threshold = {AlNum{16'd1000}};
    cfg.esc_threshold_l4 = {AlNum{16'd1000}};
    for (int i = 0; i < 48; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      plan[i].found_from = 4;
    end
    shared = make_good_desc(cfg);
    shared.al = 3'd3;
    shared.coreset = 2'd0;
    shared.first_cce = 7'd16;
    shared.a = 8'd60;
    foreach (plan[i]) begin
      if (!(i inside {2, 17, 41})) continue;
      plan[i] = make_plan(shared);
      plan[i].desc.ss = 4'(i == 41 ? 2 : 1);
      plan[i].desc.rnti_mask = i == 2 ? 8'h01 : (i == 17 ? 8'h06 : 8'h40);
    end
    // Found only at L = 8 with RNTI 6, so the job must escalate for entry 41 alone
    plan[2].found_from = 3;
    plan[2].rnti_idx = 6;
    plan[2].esc_metric = 200;
    add_slot(cfg, plan, 0);
    wait_slots_done("merge");
    if (slots[slots.size()-1].x_tail[41].status != ST_FOUND ||
        !slots[slots.size()-1].x_tail[41].escalated)
      fail("merge case does not escalate the merged job");
    finish_case("merging across search spaces, union mask, escalation of a merged job");
  endtask

  // Runs of three to five copies of one candidate in consecutive descriptor beats, from a memory
  // without wait states, so each merge updates the job that the previous beat has just changed.
  // Job masks and records are checked against the slot model as well.
  task automatic case_merge_burst();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    string path;
    int fd;
    int count;
    int threshold;
    int coresets;
    logic [127:0] word;
    int runs_first[$];
    int runs_last[$];
    rnti_t rntis[RntiNum];
    int ss_codes[SsNum];
    int bases[CoresetNum];
    int sizes[CoresetNum];
    logic [AxiAddrWidth-1:0] base;

    count = 0;
    threshold = 0;
    coresets = 0;
    foreach (model_job[e]) model_job[e] = 0;
    foreach (model_decoded[e]) model_decoded[e] = 0;
    if (!$value$plusargs("merge_case=%s", path)) begin
      fail("no +merge_case file given");
      finish_case("back-to-back merges at full descriptor rate");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_case("back-to-back merges at full descriptor rate");
      return;
    end

    // Case file from the model
    forever begin
      int e;
      int v[8];
      logic [31:0] hex_value;
      payload_t hex_payload;
      word = '0;
      if ($fscanf(fd, "%s", word) != 1) begin
        fail("merge case file ends without its end line");
        break;
      end
      if (word == "end") break;
      if (word == "count") begin
        void'($fscanf(fd, "%d", count));
      end else if (word == "threshold") begin
        void'($fscanf(fd, "%d", threshold));
      end else if (word == "rnti") begin
        for (int k = 0; k < RntiNum; k++) begin
          void'($fscanf(fd, "%h", hex_value));
          rntis[k] = 16'(hex_value);
        end
      end else if (word == "ss_lsize") begin
        for (int k = 0; k < SsNum; k++) void'($fscanf(fd, "%d", ss_codes[k]));
      end else if (word == "coreset") begin
        void'($fscanf(fd, "%d %d", bases[coresets], sizes[coresets]));
        coresets++;
      end else if (word == "entry") begin
        desc_t d;
        void'($fscanf(fd, "%d %d %d %d %d", e, v[0], v[1], v[2], v[3]));
        d = '0;
        d.coreset = 2'(v[0]);
        d.first_cce = 7'(v[1]);
        d.al = 3'(v[2]);
        d.a = 8'(v[3]);
        void'($fscanf(fd, "%h", hex_value));
        d.c_init = 31'(hex_value);
        void'($fscanf(fd, "%h", hex_value));
        d.rnti_mask = 8'(hex_value);
        void'($fscanf(fd, "%d %d %d %d %d %h", v[0], v[1], v[2], v[3], v[4], hex_payload));
        d.ss = 4'(v[0]);
        plan[e] = make_plan(d);
        plan[e].found_from = v[1];
        plan[e].rnti_idx = v[2];
        plan[e].metric = v[3];
        plan[e].esc_metric = v[4];
        plan[e].payload = hex_payload;
      end else if (word == "run") begin
        void'($fscanf(fd, "%d %d", v[0], v[1]));
        runs_first.push_back(v[0]);
        runs_last.push_back(v[1]);
      end else if (word == "job") begin
        void'($fscanf(fd, "%d %h %d %d", e, hex_value, v[0], v[1]));
        model_job[e] = 1;
        model_mask[e] = 8'(hex_value);
        model_lsize[e] = v[0];
      end else if (word == "record") begin
        record_tail_t m;
        void'($fscanf(fd, "%d %d %d %d %d %d %h %h", e, v[0], v[1], v[2], v[3], v[4], hex_value,
                      hex_payload));
        m = '0;
        m.entry = 6'(e);
        m.a = plan[e].desc.a;
        m.status = status_e'(v[0]);
        m.rnti_idx = 3'(v[1]);
        m.escalated = 1'(v[2]);
        m.lsize = lsize_e'(v[3]);
        m.metric = 16'(v[4]);
        m.rnti = 16'(hex_value);
        model_tail[e] = m;
        model_payload[e] = hex_payload;
      end else begin
        fail($sformatf("merge case file: unknown line %s", word));
        break;
      end
    end
    $fclose(fd);
    if (count == 0 || coresets != CoresetNum || runs_first.size() == 0)
      fail("merge case file lacks its count, CORESETs or runs");

    cfg = make_cfg(count, next_table(0), 40'h80_0080_0000, 0, seq_next++);
    cfg.esc_enable = 1'b1;
    cfg.esc_threshold = {AlNum{16'(threshold)}};
    cfg.esc_threshold_l4 = {AlNum{16'(threshold)}};
    cfg.expected = '0;
    for (int k = 0; k < RntiNum; k++) cfg.rnti[k] = rntis[k];
    for (int k = 0; k < SsNum; k++) cfg.ss_lsize[k] = lsize_e'(ss_codes[k]);
    for (int k = 0; k < CoresetNum; k++) cfg.coreset[k] = make_coreset(bases[k], sizes[k], 0);
    base = {cfg.table_addr[AxiAddrWidth-1:4], 4'b0};

    memory_fast  = 1;
    model_check  = 1;
    add_slot(cfg, plan, 0);
    wait_slots_done("back-to-back merges");
    memory_fast = 0;
    model_check = 0;

    // Every run arrived at one descriptor per cycle, and every job of the model was decoded
    foreach (runs_first[r]) begin
      for (int e = runs_first[r]; e < runs_last[r]; e++) begin
        logic [AxiAddrWidth-1:0] addr;
        addr = base + AxiAddrWidth'(16 * e);
        if (!beat_cycle.exists(addr) || !beat_cycle.exists(addr + 16) ||
            beat_cycle[addr+16] != beat_cycle[addr] + 1)
          fail($sformatf("descriptors %0d and %0d were not in consecutive cycles", e, e + 1));
      end
    end
    for (int e = 0; e < count; e++) begin
      if (model_job[e] && !model_decoded[e]) fail($sformatf("job of entry %0d never decoded", e));
    end
    finish_case("back-to-back merges at full descriptor rate");
  endtask

  // An AL 16 DCI marks CCEs 0 to 7 only: the AL 8 candidate on CCEs 8 to 15 and the AL 4 one
  // on CCEs 12 to 15 are decoded, the AL 8 one on CCEs 0 to 7 is skipped.
  task automatic case_found_map();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int first[5] = '{0, 8, 0, 12, 4};
    int al[5] = '{4, 3, 3, 2, 1};
    cfg = make_cfg(5, next_table(7), 40'h80_0060_0000, 0, seq_next++);
    for (int i = 0; i < 5; i++) begin
      desc_t d;
      d = make_good_desc(cfg);
      d.coreset = 2'd0;
      d.al = 3'(al[i]);
      d.first_cce = 7'(first[i]);
      d.a = 8'd40;
      plan[i] = make_plan(d);
      plan[i].found_from = i == 3 ? 4 : 1;
    end
    add_slot(cfg, plan, 0);
    wait_slots_done("found map");
    if (slots[slots.size()-1].x_tail[2].status != ST_SKIPPED ||
        slots[slots.size()-1].x_tail[1].status != ST_FOUND)
      fail("found map case does not exercise the AL 16 rule");
    finish_case("found map, AL 16 marks eight CCEs");
  endtask

  // Two DCIs expected for RNTI 3 and one for RNTI 5. A job found twice by merging or by the
  // AL 8 copy of an AL 16 DCI counts once, and all-zero counts never stop a slot.
  task automatic case_early_stop();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    for (int round = 0; round < 2; round++) begin
      cfg = make_cfg(30, next_table(31), 40'h80_0070_0000 + 40'(round) * 40'h1000, round,
                     seq_next++);
      if (round == 0) begin
        cfg.expected[3] = 4'd2;
        cfg.expected[5] = 4'd1;
      end
      for (int i = 0; i < 30; i++) begin
        plan[i] = make_plan(make_good_desc(cfg));
        plan[i].found_from = 4;
        plan[i].desc.rnti_mask = 8'hff;
      end
      foreach (plan[i]) begin
        if (i >= 30 || i % 7 != 3) continue;
        plan[i].found_from = 1;
        plan[i].rnti_idx = i < 15 ? 3 : 5;
      end
      add_copies(cfg, plan, 30);
      add_slot(cfg, plan, 0);
      wait_slots_done("early stop");
    end
    finish_case("early stop on expected counts, none with zero counts");
  endtask

  task automatic case_random(int n);
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    for (int k = 0; k < n; k++) begin
      int count;
      count = rnd_range(0, 64);
      read_latency_max = rnd_range(1, 60);
      cfg = make_cfg(count, next_table(rnd_range(0, 255)), {8'h81, 32'(rnd())}, k % 2, seq_next++);
      if (rnd() % 3 == 0) cfg.budget = 24'(rnd_range(200, 6000));
      for (int i = 0; i < count; i++) begin
        plan[i] = make_plan(rnd() % 4 == 0 ? make_bad_desc(cfg) : make_good_desc(cfg));
        plan[i].desc_error = (rnd() % 16) == 0;
      end
      add_copies(cfg, plan, count);
      if (rnd() % 2 == 0) for (int r = 0; r < RntiNum; r++) cfg.expected[r] = 4'(rnd_range(0, 2));
      add_slot(cfg, plan, cfg.budget != 0, rnd_range(0, 6));
    end
    wait_slots_done("random");
    finish_case($sformatf("%0d random slots", n));
  endtask

  // An AL 16 DCI meets the only expected count, so every later job is skipped by the early
  // stop. Its found map covers none of their CCEs.
  task automatic case_early_stop_first();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(8, next_table(9), 40'h80_0090_0000, 0, seq_next++);
    cfg.expected[0] = 4'd1;
    for (int i = 0; i < 8; i++) begin
      desc_t d;
      d = make_good_desc(cfg);
      d.coreset = 2'd0;
      d.al = i == 0 ? 3'd4 : 3'd1;
      d.first_cce = i == 0 ? 7'd0 : 7'(16 + 2 * i);
      d.rnti_mask = 8'hff;
      plan[i] = make_plan(d);
      plan[i].found_from = i == 0 ? 1 : 4;
      plan[i].rnti_idx = 0;
    end
    add_slot(cfg, plan, 0);
    wait_slots_done("early stop after the first job");
    for (int i = 1; i < 8; i++) begin
      if (slots[slots.size()-1].x_tail[i].status != ST_SKIPPED || slots[slots.size()-1].x_skip[i] != 2)
        fail($sformatf("entry %0d not skipped by the early stop", i));
    end
    finish_case("early stop after the first job");
  endtask

  // A CORESET of no CCEs makes every descriptor on it invalid
  task automatic case_empty_coreset();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = make_cfg(6, next_table(2), 40'h80_00a0_0000, 1, seq_next++);
    for (int i = 0; i < 6; i++) begin
      plan[i] = make_plan(make_good_desc(cfg));
      if (i % 2 == 1) begin
        plan[i].desc.coreset = 2'd3;
        plan[i].desc.al = 3'd0;
        plan[i].desc.first_cce = 7'd0;
      end
    end
    // Emptied after the descriptors are drawn, which need a CORESET with CCEs
    cfg.coreset[3].cce_count = 8'd0;
    add_slot(cfg, plan, 0);
    wait_slots_done("empty CORESET");
    for (int i = 1; i < 6; i += 2) begin
      if (slots[slots.size()-1].x_tail[i].status != ST_INVALID)
        fail($sformatf("entry %0d on an empty CORESET not invalid", i));
    end
    finish_case("descriptors on an empty CORESET");
  endtask

  // Interleaved CORESETs that break only the rule that B x R divides six times the CCE count,
  // one for each duration, B and R that can break it alone, next to counts just accepted.
  // Because the count is a multiple of the duration, six times it is always a multiple of
  // B x R at B = 3, and at B = 2 with duration 2. B = 6 with R = 3 at duration 1 stands in for
  // B = 3 with R = 6. No pair but B = 3 with R = 3 gives the product 9, so that row takes the
  // one combination left, B = 6 with R = 2 at duration 3.
  task automatic case_interleaver();
    localparam int Variants = 16;
    localparam int EntriesPerCoreset = 3;
    int bundle[Variants] = '{2, 2, 6, 6, 6, 6, 6, 6, 6, 6, 2, 3, 2, 3, 6, 2};
    int duration[Variants] = '{1, 1, 1, 3, 1, 2, 3, 1, 2, 1, 1, 3, 1, 3, 2, 2};
    int r[Variants] = '{2, 6, 2, 2, 3, 3, 6, 6, 6, 6, 3, 2, 2, 3, 3, 6};
    int count[Variants] = '{35, 9, 15, 15, 35, 10, 33, 16, 10, 36, 35, 18, 36, 15, 12, 10};
    bit rejected[Variants] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0};
    int first_slot;
    int expected_records;
    int records_before;

    first_slot = slots.size();
    expected_records = 0;
    records_before = interleaver_records;
    for (int k = 0; k < Variants / CoresetNum; k++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      int base;
      cfg = make_cfg(CoresetNum * EntriesPerCoreset, next_table(rnd_range(0, 200)),
                     40'h80_00b0_0000 + 40'(k) * 40'h1000, k % 2, seq_next++);
      base = 0;
      for (int c = 0; c < CoresetNum; c++) begin
        int v;
        v = CoresetNum * k + c;
        cfg.coreset[c] = make_coreset(base, count[v], 1'b1);
        cfg.coreset[c].bundle = 3'(bundle[v]);
        cfg.coreset[c].duration = 2'(duration[v]);
        cfg.coreset[c].r = 3'(r[v]);
        // Every other rule must pass
        if (ref_bad_geometry(cfg.coreset[c], 0))
          fail($sformatf(
               "B %0d, R %0d, duration %0d, %0d CCEs break another geometry rule",
               bundle[v],
               r[v],
               duration[v],
               count[v]
               ));
        base += count[v];
      end
      for (int i = 0; i < CoresetNum * EntriesPerCoreset; i++) begin
        plan[i] = make_plan(make_good_desc(cfg, i % CoresetNum));
        if (rejected[CoresetNum*k+i%CoresetNum]) expected_records++;
      end
      add_slot(cfg, plan, 0);
    end
    wait_slots_done("interleaver");

    // The testbench's rules must agree with the table, and the records with the rules
    for (int k = 0; k < Variants / CoresetNum; k++) begin
      slot_t s;
      s = slots[first_slot+k];
      for (int e = 0; e < int'(s.cfg.table_count); e++) begin
        int v;
        bit invalid;
        rule_e found;
        v = CoresetNum * k + int'(s.plan[e].desc.coreset);
        invalid = ref_invalid(s.plan[e].desc, s.cfg.coreset[s.plan[e].desc.coreset]);
        found = invalid_rule(s.plan[e].desc, s.cfg.coreset[s.plan[e].desc.coreset]);
        if (invalid != rejected[v] || found != (rejected[v] ? RULE_INTERLEAVER : RULE_NONE) ||
            (s.x_tail[e].status == ST_INVALID) != rejected[v])
          fail($sformatf(
               "B %0d, R %0d, %0d CCEs: entry %0d %s (%s), expected %s",
               bundle[v],
               r[v],
               count[v],
               e,
               invalid ? "invalid" : "valid",
               found.name(),
               rejected[v] ? "invalid" : "valid"
               ));
      end
    end
    if (interleaver_records - records_before != expected_records)
      fail($sformatf("%0d records for the interleaver rule, expected %0d",
                     interleaver_records - records_before, expected_records));
    finish_case("CORESET sizes that the interleaver does not divide");
  endtask

  // CORESETs that break one geometry rule each, next to a neighbour that passes. The
  // duration field has two bits, so 0 is the only duration out of range and 3 the largest.
  // The last twenty rows take the CCE count rule at durations 2 and 3 (interleaved rows pass
  // the interleaver rules) and the shift index at 274 and above, which a non-interleaved
  // CORESET ignores. A shift of -1 keeps the drawn one (0 to 274).
  task automatic case_geometry();
    localparam int Variants = 48;
    localparam int EntriesPerCoreset = 3;
    bit interleaved[Variants] = '{
        0, 0, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1,
        1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1,
        0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 1,
        1, 1, 0, 0
    };
    int duration[Variants] = '{
        0, 1, 0, 1, 3, 3, 1, 1, 2, 2, 3, 3, 1, 1,
        2, 2, 1, 1, 3, 3, 1, 1, 1, 2, 3, 0, 2, 1,
        2, 2, 3, 3, 3, 3, 2, 2, 3, 3, 1, 1, 1, 1, 3, 2,
        3, 3, 3, 2
    };
    int bundle[Variants] = '{
        6, 6, 6, 6, 6, 6, 3, 2, 3, 2, 2, 3, 4, 0,
        7, 6, 2, 2, 3, 3, 6, 2, 3, 0, 2, 3, 5, 1,
        6, 6, 6, 6, 3, 3, 2, 2, 6, 6, 6, 6, 6, 6, 6, 2,
        3, 3, 6, 6
    };
    int r[Variants] = '{
        2, 2, 2, 2, 3, 3, 2, 2, 3, 3, 2, 2, 2, 2,
        6, 6, 4, 0, 7, 6, 1, 3, 2, 0, 5, 3, 2, 6,
        2, 2, 2, 2, 2, 2, 3, 3, 2, 2, 2, 2, 2, 2, 2, 3,
        6, 6, 2, 2
    };
    // 6 x 24 is a multiple of every allowed B x R, and 24 of every duration
    int count[Variants] = '{
        24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24,
        24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24,
        8, 9, 8, 9, 8, 9, 9, 8, 10, 12, 24, 24, 24, 24, 24, 24,
        24, 24, 8, 2
    };
    int shift[Variants] = '{
        -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
        -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
        -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, 274, 275, 511, 511, 275, 275,
        274, 276, 511, 300
    };
    rule_e rule[Variants] = '{
        RULE_DURATION, RULE_NONE, RULE_DURATION, RULE_NONE,
        RULE_NONE, RULE_NONE, RULE_BUNDLE_SIZE, RULE_NONE,
        RULE_BUNDLE_SIZE, RULE_NONE, RULE_BUNDLE_SIZE, RULE_NONE,
        RULE_BUNDLE_SIZE, RULE_BUNDLE_SIZE, RULE_BUNDLE_SIZE, RULE_NONE,
        RULE_R_SIZE, RULE_R_SIZE, RULE_R_SIZE, RULE_NONE,
        RULE_R_SIZE, RULE_NONE, RULE_NONE, RULE_NONE,
        RULE_NONE, RULE_DURATION, RULE_BUNDLE_SIZE, RULE_BUNDLE_SIZE,
        RULE_NONE, RULE_CCE_MULTIPLE, RULE_CCE_MULTIPLE, RULE_NONE,
        RULE_CCE_MULTIPLE, RULE_NONE, RULE_CCE_MULTIPLE, RULE_NONE,
        RULE_CCE_MULTIPLE, RULE_NONE, RULE_NONE, RULE_SHIFT,
        RULE_SHIFT, RULE_NONE, RULE_NONE, RULE_SHIFT,
        RULE_NONE, RULE_SHIFT, RULE_CCE_MULTIPLE, RULE_NONE
    };
    int first_slot;
    int expected[RuleNum];
    int earlier[RuleNum];

    first_slot = slots.size();
    expected = '{default: 0};
    earlier = rule_records;
    for (int k = 0; k < Variants / CoresetNum; k++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      int base;
      cfg = make_cfg(CoresetNum * EntriesPerCoreset, next_table(rnd_range(0, 200)),
                     40'h80_00c0_0000 + 40'(k) * 40'h1000, k % 2, seq_next++);
      base = 0;
      for (int c = 0; c < CoresetNum; c++) begin
        int v;
        v = CoresetNum * k + c;
        cfg.coreset[c] = make_coreset(base, count[v], interleaved[v]);
        cfg.coreset[c].duration = 2'(duration[v]);
        cfg.coreset[c].bundle = 3'(bundle[v]);
        cfg.coreset[c].r = 3'(r[v]);
        if (shift[v] >= 0) cfg.coreset[c].shift = 9'(shift[v]);
        base += count[v];
      end
      for (int i = 0; i < CoresetNum * EntriesPerCoreset; i++) begin
        plan[i] = make_plan(make_good_desc(cfg, i % CoresetNum));
        expected[rule[CoresetNum*k+i%CoresetNum]]++;
      end
      add_slot(cfg, plan, 0);
    end
    wait_slots_done("geometry");

    // The testbench's rules must agree with the table, and the records with the rules
    for (int k = 0; k < Variants / CoresetNum; k++) begin
      slot_t s;
      s = slots[first_slot+k];
      for (int e = 0; e < int'(s.cfg.table_count); e++) begin
        int v;
        rule_e found;
        v = CoresetNum * k + int'(s.plan[e].desc.coreset);
        found = invalid_rule(s.plan[e].desc, s.cfg.coreset[s.plan[e].desc.coreset]);
        if (found != rule[v] || (s.x_tail[e].status == ST_INVALID) != (rule[v] != RULE_NONE))
          fail($sformatf("%s duration %0d, B %0d, R %0d, %0d CCEs, shift %0d: entry %0d breaks %s, expected %s",
                         interleaved[v] ? "interleaved" : "plain", duration[v], bundle[v], r[v],
                         count[v], s.cfg.coreset[s.plan[e].desc.coreset].shift, e, found.name(),
                         rule[v].name()));
      end
    end
    for (int k = RULE_AL; k < RuleNum; k++) begin
      rule_e named;
      named = rule_e'(k);
      if (rule_records[k] - earlier[k] != expected[k])
        fail($sformatf("%0d records for %s, expected %0d", rule_records[k] - earlier[k],
                       named.name(), expected[k]));
    end
    finish_case("CORESET duration, bundle size, R, CCE count and shift");
  endtask

  // Thresholds that differ by list size, reversed between AL 4 and AL 2: at AL 4 the L = 2
  // field is 600 and the L = 4 field 300, at AL 2 the other way round. Metrics of 450 and
  // 599 and the values next to each threshold then escalate from one field and not the other.
  // A job starts at L = 4 by merging an L = 4 entry with an L = 2 copy at the end of the table.
  // The last job starts at L = 4 with no L = 2 entry, so it never escalates.
  task automatic case_threshold_by_lsize();
    localparam int Jobs = 13;
    int al[Jobs] = '{2, 2, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1};
    int start[Jobs] = '{2, 4, 2, 2, 4, 4, 2, 4, 4, 4, 2, 2, 4};
    bit with_l2_copy[Jobs] = '{0, 1, 0, 0, 1, 1, 0, 1, 1, 1, 0, 0, 0};
    int metric[Jobs] = '{450, 450, 599, 600, 299, 300, 450, 450, 599, 600, 299, 300, 0};
    bit escalates[Jobs] = '{1, 0, 1, 0, 1, 0, 0, 1, 1, 0, 1, 0, 0};
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int count;
    int copy_of[CandMax];
    int decisions_before[2][2];
    int expected[2][2];
    string outcome_name[2] = '{"refused", "escalated"};
    slot_t s;

    cfg = make_cfg(0, next_table(60), 40'h80_00d0_0000, 1, seq_next++);
    cfg.ss_lsize[0] = LSIZE_2;
    cfg.ss_lsize[1] = LSIZE_4;
    cfg.esc_threshold = '0;
    cfg.esc_threshold_l4 = '0;
    cfg.esc_threshold[2] = 16'd600;
    cfg.esc_threshold_l4[2] = 16'd300;
    cfg.esc_threshold[1] = 16'd300;
    cfg.esc_threshold_l4[1] = 16'd600;
    cfg.esc_enable = 1'b1;
    cfg.expected = '0;
    expected = '{default: 0};

    // One entry per job on its own CCEs of CORESET 0, found only at L = 8
    count = 0;
    for (int j = 0; j < Jobs; j++) begin
      desc_t d;
      d = make_good_desc(cfg, 0);
      d.al = 3'(al[j]);
      d.first_cce = 7'(al[j] == 2 ? 4 * j : 24 + 2 * (j - 6));
      d.a = 8'(rnd_range(12, 80));
      d.ss = start[j] == 2 ? 4'd0 : 4'd1;
      plan[count] = make_plan(d);
      plan[count].found_from = 3;
      plan[count].esc_metric = metric[j];
      copy_of[count] = -1;
      count++;
      if (with_l2_copy[j] || start[j] == 2)
        expected[start[j] == 4][escalates[j]]++;
    end
    for (int j = 0; j < Jobs; j++) begin
      if (!with_l2_copy[j]) continue;
      plan[count] = make_plan(plan[j].desc);
      plan[count].desc.ss = 4'd0;
      copy_of[count] = j;
      count++;
    end
    cfg.table_count = 7'(count);
    for (int e = 0; e < count; e++) begin
      if (ref_invalid(plan[e].desc, cfg.coreset[0])) fail($sformatf("entry %0d is invalid", e));
    end

    decisions_before = esc_decisions;
    add_slot(cfg, plan, 0);
    wait_slots_done("thresholds by list size");

    // The reference must take the decision of the table, so that the records check it
    s = slots[slots.size()-1];
    for (int e = 0; e < count; e++) begin
      int j;
      j = copy_of[e] < 0 ? e : copy_of[e];
      if (s.x_tail[e].escalated != escalates[j] ||
          lsize_code(s.x_tail[e].lsize) != (escalates[j] ? 3 : start[j] == 4 ? 2 : 1))
        fail($sformatf("entry %0d: reference list size %0d, escalated %0d, expected %0d",
                       e, lsize_code(s.x_tail[e].lsize), s.x_tail[e].escalated, escalates[j]));
    end
    for (int field = 0; field < 2; field++) begin
      for (int outcome = 0; outcome < 2; outcome++) begin
        int seen;
        seen = esc_decisions[field][outcome] - decisions_before[field][outcome];
        if (seen != expected[field][outcome] || seen == 0)
          fail($sformatf("%0d decisions %s on the L = %0d field, expected %0d", seen,
                         outcome_name[outcome], field ? 4 : 2, expected[field][outcome]));
      end
    end
    finish_case("escalation thresholds by starting list size");
  endtask

  // Three slots in a row, each queued while the one before runs, so the head moves straight
  // to the next slot. Every job fails at L = 2 with metric 500, which escalates only under the
  // thresholds of the middle slot. The last slot has the same thresholds with escalation off.
  task automatic case_slot_thresholds();
    localparam int Slots = 3;
    localparam int Jobs = 3;
    int threshold[Slots] = '{100, 1000, 1000};
    bit enable[Slots] = '{1, 1, 0};
    bit escalates[Slots] = '{0, 1, 0};
    int first;
    int decisions_before[2][2];
    int refused;
    int escalated;

    decisions_before = esc_decisions;
    first = slots.size();
    for (int n = 0; n < Slots; n++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      cfg = make_cfg(Jobs, next_table(40), 40'h80_00f0_0000 + 40'(n) * 40'h1000, n % 2,
                     seq_next++);
      cfg.ss_lsize[0] = LSIZE_2;
      cfg.esc_threshold = {AlNum{16'(threshold[n])}};
      cfg.esc_threshold_l4 = {AlNum{16'(threshold[n])}};
      cfg.esc_enable = enable[n];
      cfg.expected = '0;

      // AL 4 jobs in table order, the last one slow so the next slot is queued behind it
      for (int j = 0; j < Jobs; j++) begin
        desc_t d;
        d = make_good_desc(cfg, 0);
        d.al = 3'd2;
        d.first_cce = 7'(4 * j);
        d.a = 8'(rnd_range(12, 80));
        d.ss = 4'd0;
        plan[j] = make_plan(d);
        plan[j].found_from = 4;
        plan[j].esc_metric = 500;
        plan[j].rrec_delay = 3;
        plan[j].cons_delay = 3;
        plan[j].dec_delay = j == Jobs - 1 ? 300 : 5;
      end
      add_slot(cfg, plan, 0);
    end
    wait_slots_done("thresholds per slot");

    // Reference decisions against the table
    for (int n = 0; n < Slots; n++) begin
      slot_t s;
      s = slots[first+n];
      for (int e = 0; e < Jobs; e++) begin
        if (s.x_tail[e].escalated != escalates[n] ||
            lsize_code(s.x_tail[e].lsize) != (escalates[n] ? 3 : 1))
          fail($sformatf("slot %0d entry %0d: reference list size %0d, escalated %0d, expected %0d",
                         n, e, lsize_code(s.x_tail[e].lsize), s.x_tail[e].escalated,
                         escalates[n]));
      end
    end

    // Compared decisions, none from the slot with escalation off
    refused = esc_decisions[0][0] - decisions_before[0][0];
    escalated = esc_decisions[0][1] - decisions_before[0][1];
    if (refused != Jobs || escalated != Jobs || esc_decisions[1] != decisions_before[1])
      fail($sformatf("%0d refused and %0d escalated decisions, expected %0d of each", refused,
                     escalated, Jobs));
    finish_case("escalation settings of consecutive slots");
  endtask

  // The budget runs out while the next job is still being prepared, so the stop cancels that
  // preparation just before the slot ends. The decoder either waits for the job or is aborted
  // in a long decode of its own. In rounds 1 and 3 the cancelled units stay busy for 60 cycles
  // after the cancel, and the release must wait for them.
  task automatic case_cancel_release();
    for (int round = 0; round < 4; round++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      bit aborted;
      int cancels_before;
      int budget_before;
      aborted = round >= 2;
      cancel_drain = round % 2 == 0 ? 0 : 60;
      cfg = make_cfg(4, next_table(30), 40'h80_00e0_0000 + 40'(round) * 40'h1000, round % 2,
                     seq_next++);
      cfg.expected = '0;
      cfg.budget = 24'd900;
      for (int i = 0; i < 4; i++) begin
        desc_t d;
        d = make_good_desc(cfg, 0);
        d.al = i == 0 ? 3'd4 : i == 1 ? 3'd3 : 3'd1;
        d.first_cce = i == 0 ? 7'd0 : i == 1 ? 7'd16 : 7'(32 + 2 * i);
        d.a = 8'd40;
        d.rnti_mask = 8'h01;
        plan[i] = make_plan(d);
        plan[i].found_from = i == 0 && !aborted ? 1 : 4;
        plan[i].rnti_idx = 0;
        plan[i].cons_delay = 4;
        plan[i].rrec_delay = 4;
      end
      plan[1].rrec_delay = 3000;
      plan[1].cons_delay = 3000;
      if (aborted) plan[0].dec_delay = 3000;
      cancels_before = rrec_cancels + cons_cancels;
      budget_before = status_seen[ST_BUDGET];
      budget_pulses = 0;
      budget_watch = 1;
      add_slot(cfg, plan, 1);
      wait_slots_done("cancel before release");
      budget_watch = 0;
      cancel_drain = 0;
      if (rrec_cancels + cons_cancels == cancels_before)
        fail($sformatf("round %0d: no preparation cancelled", round));
      if (budget_pulses != 1 || status_seen[ST_BUDGET] - budget_before != (aborted ? 4 : 3))
        fail($sformatf("round %0d: %0d budget events and %0d budget records, expected 1 and %0d",
                       round, budget_pulses, status_seen[ST_BUDGET] - budget_before,
                       aborted ? 4 : 3));
    end
    finish_case("preparation cancelled by the budget just before the slot ends");
  endtask

  // BUDGET AT THE SLOT END
  // Edges counted in cycles of clk. A slot is accepted at the edge before its busy flag shows.
  longint unsigned accept_edge[CtxNum];
  longint unsigned record_edge;
  longint unsigned budget_edge;
  longint unsigned budget_ctx_edge[CtxNum];
  longint unsigned done_edge;
  longint unsigned done_edges[$];
  longint unsigned end_response_edge[$];  // last response edge of each slot at its release
  logic [CtxNum-1:0] busy_seen = '0;

  always @(posedge clk) begin
    busy_seen <= slot.ctx_busy;
    for (int c = 0; c < CtxNum; c++)
      if (slot.ctx_busy[c] && !busy_seen[c]) accept_edge[c] = cycle - 1;
    if (res.valid && res.ready) record_edge = cycle;
    if (evt.budget != '0) budget_edge = cycle;
    for (int c = 0; c < CtxNum; c++) if (evt.budget[c]) budget_ctx_edge[c] = cycle;
    if (evt.slot_done) begin
      done_edge = cycle;
      done_edges.push_back(cycle);
      end_response_edge.push_back(response_edge);
    end
  end

  // Replay of a measured run
  // The random stream is put back as it was at the start of the measuring run, with the
  // scheduler clock stopped in both, so a run of the same slots repeats its timing up to the
  // budget stop. The clock model draws its wake delay afresh in every idle cycle.
  int unsigned replay_rng;

  task automatic replay_point(bit measure);
    longint unsigned limit;
    limit = cycle + 5000;
    while (!(sleeping && units_idle() && slot.ctx_busy == '0) && cycle < limit)
      @(posedge clk);
    if (!sleeping) fail("the scheduler clock never stopped before a replayed run");
    repeat (4) @(posedge clk);
    if (measure) replay_rng = rng_state;
    else rng_state = replay_rng;
  endtask

  // The budget of the slot runs out at the edge that many cycles after acceptance. It counts
  // when that edge is at most two after the edge that took the last write response, which is
  // before the release raises slot_done. Records never change once they are all handed over.
  function automatic void check_budget_end(string what, int ctx, int budget, int pulses);
    longint unsigned due;
    bit counted;
    due = accept_edge[ctx] + longint'(budget);
    counted = budget != 0 && due <= response_edge + 2;
    if (pulses != int'(counted))
      fail($sformatf("%s: %0d budget events for a budget due %0d cycles after the last response",
                     what, pulses, longint'(due) - longint'(response_edge)));
    else if (counted && budget_edge != due)
      fail($sformatf("%s: budget event at edge %0d, due at %0d", what, budget_edge, due));
    if (counted && budget_edge >= done_edge)
      fail($sformatf("%s: budget event %0d cycles after slot_done", what, budget_edge - done_edge));
  endfunction

  // One table entry, one PBCH job or one UCI job, each with its write response held for 200
  // cycles. The budget runs out 30 cycles after the record is handed over and must count.
  task automatic case_budget_after_record();
    string kind[3] = '{"table entry", "PBCH job", "UCI job"};
    response_hold = 200;
    for (int round = 0; round < 3; round++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      longint unsigned to_record;
      longint unsigned to_response;
      cfg = uci_cfg(round == 0 ? 1 : 0, round == 2 ? 1 : 0, round % 2, 30 + round);
      cfg.expected = '0;
      if (round == 0) begin
        desc_t d;
        d = make_good_desc(cfg, 0);
        d.al = 3'd1;
        d.first_cce = 7'(2 * rnd_range(0, 23));
        plan[0] = make_plan(d);
      end
      pbch_plans();
      if (round == 1) cfg.pbch[0] = make_pbch(rnd_range(0, 120));
      uci_desc_next[0] = make_uci_desc();
      uci_plans();
      for (int run = 0; run < 2; run++) begin
        string what;
        what = $sformatf("%s, run %0d", kind[round], run);
        replay_point(run == 0);
        cfg.budget = run == 0 ? '0 : 24'(to_record + 30);
        budget_pulses = 0;
        budget_watch = 1;
        add_slot(cfg, plan, 0);
        wait_slots_done(what);
        repeat (8) @(posedge clk);
        budget_watch = 0;
        if (run == 0) begin
          to_record = record_edge - accept_edge[slots[slots.size()-1].ctx];
          to_response = response_edge - accept_edge[slots[slots.size()-1].ctx];
          if (to_response < to_record + 200) fail($sformatf("%s: response not held", what));
        end else if (record_edge - accept_edge[slots[slots.size()-1].ctx] != to_record ||
                     response_edge - accept_edge[slots[slots.size()-1].ctx] != to_response) begin
          fail($sformatf("%s: timing differs from the measuring run", what));
        end
        check_budget_end(what, slots[slots.size()-1].ctx, int'(cfg.budget), budget_pulses);
      end
    end
    response_hold = 0;
    finish_case("budget out between the last record and its write response");
  endtask

  // Ten table entries, both PBCH jobs and two UCI jobs with every write response 200 cycles
  // late. The budget runs out from 40 cycles before the last response to six after it.
  task automatic case_budget_at_slot_end();
    int offset[10] = '{-40, -3, -2, -1, 0, 1, 2, 3, 4, 6};
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    longint unsigned to_response;
    response_hold = 200;
    cfg = uci_cfg(10, 2, 0, 33);
    cfg.expected = '0;
    for (int i = 0; i < 10; i++) plan[i] = make_plan(make_good_desc(cfg));
    pbch_plans();
    for (int p = 0; p < PbchNum; p++) cfg.pbch[p] = make_pbch(rnd_range(0, 120));
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
    uci_plans();
    for (int run = -1; run < 10; run++) begin
      string what;
      int ctx;
      what = run < 0 ? "measuring run" : $sformatf("budget due %0d after the last response",
                                                    offset[run]);
      replay_point(run < 0);
      cfg.budget = run < 0 ? '0 : 24'(longint'(to_response) + offset[run]);
      budget_pulses = 0;
      budget_watch = 1;
      add_slot(cfg, plan, 0);
      wait_slots_done(what);
      repeat (8) @(posedge clk);
      budget_watch = 0;
      ctx = slots[slots.size()-1].ctx;
      if (run < 0) begin
        to_response = response_edge - accept_edge[ctx];
        if (record_edge + 40 >= response_edge)
          fail("the last record is handed over too late for the budget offsets");
      end else if (response_edge - accept_edge[ctx] != to_response)
        fail($sformatf("%s: timing differs from the measuring run", what));
      check_budget_end(what, ctx, int'(cfg.budget), budget_pulses);
    end
    response_hold = 0;
    finish_case("budget out in the last cycles before and after the slot end");
  endtask

  // Two slots, one in each context. The slot in context 0 holds one table entry and waits 200
  // cycles for its write response while the slot in context 1, with three entries, is fetched.
  typedef struct {
    slot_ctx_t first;
    slot_ctx_t second;
    plan_t first_plan[CandMax];
    plan_t second_plan[CandMax];
    longint unsigned to_response;  // first slot's last response after its acceptance
    longint unsigned between;  // second acceptance after the first
  } context_pair_t;

  function automatic context_pair_t context_pair(int row);
    context_pair_t pair;
    pair.first = uci_cfg(1, 0, 0, row);
    pair.first.expected = '0;
    pair.first_plan[0] = make_plan(make_good_desc(pair.first, 0));
    pair.second = uci_cfg(3, 0, 1, row + 1);
    for (int i = 0; i < 3; i++) pair.second_plan[i] = make_plan(make_good_desc(pair.second));
    return pair;
  endfunction

  // One run of the pair with its budgets already set. The measuring run takes the timing, and
  // every later run must repeat it and end with three budget records.
  task automatic run_context_pair(string what, bit measure, inout context_pair_t pair);
    int budget_before;
    replay_point(measure);
    budget_before = status_seen[ST_BUDGET];
    budget_pulses = 0;
    budget_ctx_edge = '{default: 0};
    done_edges.delete();
    budget_watch = 1;
    add_slot(pair.first, pair.first_plan, 0);
    repeat (20) @(posedge clk);
    add_slot(pair.second, pair.second_plan, 1);
    wait_slots_done(what);
    repeat (8) @(posedge clk);
    budget_watch = 0;
    if (slots[slots.size()-2].ctx != 0 || slots[slots.size()-1].ctx != 1)
      fail($sformatf("%s: slots in contexts %0d and %0d", what, slots[slots.size()-2].ctx,
                     slots[slots.size()-1].ctx));
    if (measure) begin
      pair.to_response = end_response_edge[end_response_edge.size()-2] - accept_edge[0];
      pair.between = accept_edge[1] - accept_edge[0];
      if (budget_pulses != 0) fail($sformatf("%s: %0d budget events", what, budget_pulses));
      return;
    end
    if (accept_edge[1] - accept_edge[0] != pair.between ||
        end_response_edge[end_response_edge.size()-2] - accept_edge[0] != pair.to_response)
      fail($sformatf("%s: timing differs from the measuring run", what));
    if (status_seen[ST_BUDGET] - budget_before != 3)
      fail($sformatf("%s: %0d budget records, expected 3", what,
                     status_seen[ST_BUDGET] - budget_before));
  endtask

  // The second budget runs out as the first slot is released and must count, while the first
  // runs out three or four cycles after its last response and must not.
  task automatic case_budget_next_context();
    context_pair_t pair;
    pair = context_pair(36);
    response_hold = 200;
    for (int run = -1; run < 3; run++) begin
      string what;
      what = run < 0 ? "measuring run" :
          $sformatf("second budget due %0d after the first slot's last response", run + 2);
      pair.first.budget = run < 0 ? '0 : 24'(pair.to_response + (run == 2 ? 3 : 4));
      pair.second.budget = run < 0 ? '0 :
          24'(pair.to_response + longint'(run) + 2 - pair.between);
      run_context_pair(what, run < 0, pair);
      if (run < 0) continue;
      if (budget_pulses != 1 || budget_edge != accept_edge[1] + longint'(pair.second.budget))
        fail($sformatf("%s: %0d budget events, the last at edge %0d, expected one at %0d", what,
                       budget_pulses, budget_edge, accept_edge[1] + longint'(pair.second.budget)));
    end
    response_hold = 0;
    finish_case("budget of the next slot at the release of the head slot");
  endtask

  // The same two slots with both budgets running out at one edge, 20 cycles before the first
  // slot's last write response and then two cycles after it, the last edge at which the first
  // still counts. Each context has its own event bit, so that edge must carry two events.
  task automatic case_budget_both_contexts();
    int offset[2] = '{-20, 2};
    context_pair_t pair;
    pair = context_pair(38);
    response_hold = 200;
    for (int run = -1; run < 2; run++) begin
      string what;
      longint unsigned due;
      what = run < 0 ? "measuring run" :
          $sformatf("both budgets due %0d after the first slot's last response", offset[run]);
      pair.first.budget = run < 0 ? '0 : 24'(longint'(pair.to_response) + longint'(offset[run]));
      pair.second.budget = run < 0 ? '0 :
          24'(longint'(pair.to_response) + longint'(offset[run]) - longint'(pair.between));
      run_context_pair(what, run < 0, pair);
      if (run < 0) continue;
      due = accept_edge[0] + longint'(pair.first.budget);
      if (accept_edge[1] + longint'(pair.second.budget) != due)
        fail($sformatf("%s: budgets due at edges %0d and %0d", what, due,
                       accept_edge[1] + longint'(pair.second.budget)));
      if (budget_pulses != 2 || budget_ctx_edge[0] != due || budget_ctx_edge[1] != due)
        fail($sformatf("%s: %0d budget events, at edges %0d and %0d, expected two at %0d", what,
                       budget_pulses, budget_ctx_edge[0], budget_ctx_edge[1], due));
      if (done_edges.size() != 2 || due >= done_edges[0])
        fail($sformatf("%s: budget events not ahead of the first slot_done", what));
    end
    response_hold = 0;
    finish_case("budgets of both contexts at one edge");
  endtask


  // UCI JOBS
  // A UCI descriptor with random reserved bits. Fields left at -1 are drawn so that the job
  // passes every check.
  function automatic uci_desc_t make_uci_desc(int a = -1, int e = -1, int first_cce = -1);
    uci_desc_t d;
    int k;
    d = uci_desc_t'({rnd(), rnd(), rnd(), rnd()});
    d.a = 8'(a >= 0 ? a : rnd_range(12, 140));
    k = ref_uci_k(int'(d.a));
    if (e >= 0) d.e = 14'(e);
    else d.e = 14'(rnd_range(k + (k <= 25 ? 3 : 0), k > 64 ? 576 : 8192));
    if (first_cce >= 0) d.first_cce = 7'(first_cce);
    else d.first_cce = 7'(rnd_range(0, 128 - ref_uci_cces(int'(d.e))));
    d.lsize = lsize_e'(rnd_range(0, 3));
    return d;
  endfunction

  // Decode plans and LLR magnitude sums of every UCI job for the next slot
  function automatic void uci_plans();
    for (int u = 0; u < UciNum; u++) begin
      plan_t p;
      p = make_pbch_plan();
      p.payload = '0;
      for (int i = 0; i < int'(uci_desc_next[u].a) && i < AMax; i++) p.payload[i] = 1'(rnd());
      uci_plan_next[u] = p;
      uci_sum_next[u] = rnd_range(0, 253952);
    end
  endfunction

  function automatic slot_ctx_t uci_cfg(int table_count, int uci_count, int half, int row,
                                        int uci_offset_beats = 0);
    slot_ctx_t cfg;
    cfg = pbch_cfg(table_count, half, row);
    cfg.uci_addr = next_table(uci_offset_beats);
    cfg.uci_count = 5'(uci_count);
    return cfg;
  endfunction

  function automatic int uci_records_by(slot_t s, status_e status);
    int n = 0;
    for (int u = 0; u < int'(s.cfg.uci_count); u++) n += int'(s.x_tail[UciRow+u].status == status);
    return n;
  endfunction

  // UCI counts of 0, 1 and 16 beside tables and PBCH jobs. The 16 descriptors start five beats
  // below a 4 KB boundary, so their first burst is cut there, and the last UCI job decodes
  // slowly in a slot without a table, so the slot end waits for its record.
  task automatic case_uci_counts();
    int count[4] = '{0, 1, 16, 2};
    int entries[4] = '{6, 5, 20, 0};
    for (int round = 0; round < 4; round++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      slot_t s;
      cfg = uci_cfg(entries[round], count[round], round % 2, 20 + round, round == 2 ? 256 - 5 : 0);
      for (int i = 0; i < entries[round]; i++) plan[i] = make_plan(make_good_desc(cfg));
      pbch_plans();
      if (round >= 1 && round <= 2) cfg.pbch[round-1] = make_pbch(rnd_range(0, 120));
      for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
      uci_plans();
      if (round == 3) begin
        uci_plan_next[1].dec_delay = 2000;
        uci_plan_next[1].found_from = 1;
      end
      memory_fast = round == 2;
      add_slot(cfg, plan, 0);
      wait_slots_done("UCI counts");
      memory_fast = 0;
      s = slots[slots.size()-1];
      for (int u = 0; u < count[round]; u++) begin
        if (!s.recorded[UciRow+u]) fail($sformatf("round %0d: no record for UCI %0d", round, u));
        if (s.uci_prep_due[u] && !s.uci_prepared[u])
          fail($sformatf("round %0d: UCI %0d never prepared", round, u));
      end
      if (uci_records_by(s, ST_FOUND) + uci_records_by(s, ST_NOT_FOUND) != count[round])
        fail($sformatf("round %0d: some UCI job was not decoded", round));
    end
    finish_case("UCI counts 0, 1 and 16, slot end after the last UCI record");
  endtask

  // The checks at their edges, one job each, with the outcome the specification gives
  typedef struct {
    int a;
    int e;
    int first_cce;
    status_e status;
  } uci_edge_t;

  task automatic case_uci_validation();
    uci_edge_t edges[2][UciNum] = '{
        '{
            '{11, 200, 0, ST_INVALID},  // A below 12
            '{12, 200, 0, ST_NOT_FOUND},
            '{140, 300, 10, ST_NOT_FOUND},
            '{141, 300, 10, ST_INVALID},  // A above 140
            '{12, 20, 20, ST_INVALID},  // K = 18, E = K + n_PC - 1
            '{12, 21, 21, ST_NOT_FOUND},
            '{19, 27, 22, ST_INVALID},  // K = 25, E = K + n_PC - 1
            '{19, 28, 23, ST_NOT_FOUND},
            '{20, 30, 24, ST_INVALID},  // K = 31, E = K - 1
            '{20, 31, 25, ST_NOT_FOUND},
            '{30, 8192, 52, ST_NOT_FOUND},  // 76 CCEs ending at CCE 127
            '{30, 8193, 0, ST_INVALID},  // E above 8,192
            '{54, 576, 30, ST_NOT_FOUND},  // K = 65, N = 512
            '{54, 577, 30, ST_INVALID},  // K = 65, N = 1024
            '{40, 108, 127, ST_NOT_FOUND},  // one CCE ending at CCE 127
            '{40, 109, 127, ST_INVALID}  // two CCEs, the second past CCE 127
        },
        '{
            '{30, 8192, 53, ST_INVALID},  // 76 CCEs ending at CCE 128
            '{24, 216, 100, ST_NOT_FOUND},  // two CCEs ending at CCE 101
            '{65, 2000, 0, ST_INVALID},  // K = 76, N = 1024
            '{53, 900, 0, ST_NOT_FOUND},  // K = 64 with E above 576, N = 512
            '{12, 21, 40, ST_DESC_ERROR},
            '{141, 300, 40, ST_DESC_ERROR},  // the error ahead of the invalid A
            '{30, 400, 60, ST_LLR_MISSING},  // CCE 62 is not written
            '{11, 400, 60, ST_INVALID},  // invalid and unwritten
            '{19, 28, 0, ST_NOT_FOUND},
            '{15, 1000, 3, ST_NOT_FOUND},
            '{100, 500, 2, ST_NOT_FOUND},
            '{140, 151, 0, ST_NOT_FOUND},  // K = 151 = E
            '{140, 150, 0, ST_INVALID},
            '{26, 37, 9, ST_NOT_FOUND},
            '{12, 0, 0, ST_INVALID},
            '{19, 2000, 100, ST_NOT_FOUND}
        }
    };
    int invalid_before;
    int missing_before;
    int err_before;
    int status_before[16];
    for (int round = 0; round < 2; round++) begin
      slot_ctx_t cfg;
      plan_t plan[CandMax];
      slot_t s;
      invalid_before = invalid_pulses;
      missing_before = llr_missing_pulses;
      err_before = desc_err_pulses;
      status_before = status_seen;
      cfg = uci_cfg(3, UciNum, round, 30 + round);
      for (int i = 0; i < 3; i++) plan[i] = make_plan(make_good_desc(cfg));
      pbch_plans();
      for (int u = 0; u < UciNum; u++) begin
        uci_desc_next[u] = make_uci_desc(edges[round][u].a, edges[round][u].e,
                                         edges[round][u].first_cce);
        uci_err_next[u] = edges[round][u].status == ST_DESC_ERROR;
      end
      uci_plans();
      for (int u = 0; u < UciNum; u++) uci_plan_next[u].found_from = 4;
      if (round == 1) store_holes.push_back(62);
      add_slot(cfg, plan, 0, 0);
      s = slots[slots.size()-1];
      wait_slots_done("UCI validation");
      for (int u = 0; u < UciNum; u++) begin
        if (s.x_tail[UciRow+u].status != edges[round][u].status)
          fail($sformatf("round %0d UCI %0d: reference gives %s, the case expects %s", round, u,
                         s.x_tail[UciRow+u].status.name(), edges[round][u].status.name()));
      end
      if (invalid_pulses - invalid_before != status_seen[ST_INVALID] - status_before[ST_INVALID] ||
          llr_missing_pulses - missing_before !=
          status_seen[ST_LLR_MISSING] - status_before[ST_LLR_MISSING] ||
          desc_err_pulses - err_before != status_seen[ST_DESC_ERROR] - status_before[ST_DESC_ERROR])
        fail($sformatf("round %0d: %0d INVALID, %0d LLR_MISSING and %0d DESC_ERROR events", round,
                       invalid_pulses - invalid_before, llr_missing_pulses - missing_before,
                       desc_err_pulses - err_before));
    end
    finish_case("UCI checks at their edges, descriptor errors and unwritten CCEs");
  endtask

  // The budget stops UCI 1 in its decode. UCI 2 is not decoded, UCI 3 to 5 keep INVALID,
  // DESC_ERROR and LLR_MISSING, and the table entries report BUDGET.
  task automatic case_uci_budget();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    record_tail_t t;
    cfg = uci_cfg(4, 6, 1, 40);
    cfg.expected = '0;
    cfg.budget = 24'd700;
    for (int i = 0; i < 4; i++) plan[i] = make_plan(make_good_desc(cfg));
    pbch_plans();
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc(-1, -1, 100);
    for (int u = 0; u < 3; u++) uci_desc_next[u] = make_uci_desc(40, 300, 10 + 4 * u);
    uci_desc_next[1].lsize = LSIZE_4;
    uci_desc_next[3] = make_uci_desc(141, 300, 30);
    uci_err_next[4] = 1'b1;
    uci_desc_next[5] = make_uci_desc(40, 300, 40);
    store_holes.push_back(41);
    uci_plans();
    for (int u = 0; u < 3; u++) begin
      uci_plan_next[u].rrec_delay = 5;
      uci_plan_next[u].cons_delay = 5;
      uci_plan_next[u].dec_delay = u == 1 ? 3000 : 50;
    end
    uci_tail_seen = '{default: '0};
    budget_pulses = 0;
    budget_watch = 1;
    add_slot(cfg, plan, 1);
    wait_slots_done("UCI budget");
    budget_watch = 0;
    t = uci_tail_seen[1];
    if (t.status != ST_BUDGET || !t.uci || t.lsize != LSIZE_4 || t.cycles == 0 || t.metric != 0 ||
        t.escalated || {t.llr_sum_hi, t.llr_sum} != 0 || uci_payload_seen[1] != '0)
      fail($sformatf("UCI 1 stopped in its decode: %p", t));
    t = uci_tail_seen[2];
    if (t.status != ST_BUDGET || t.lsize != LSIZE_8_RSVD || t.cycles != 0)
      fail($sformatf("UCI 2 not decoded: %p", t));
    if (uci_tail_seen[0].status == ST_BUDGET || uci_tail_seen[3].status != ST_INVALID ||
        uci_tail_seen[4].status != ST_DESC_ERROR || uci_tail_seen[5].status != ST_LLR_MISSING)
      fail("UCI 0 or the jobs decided at fetch changed under the budget");
    if (budget_pulses != 1) fail($sformatf("%0d budget events", budget_pulses));
    finish_case("budget in a UCI decode, fixed UCI outcomes kept");
  endtask

  // A power unit that asks every job to escalate: UCI jobs at L = 2 and 4 that are not found
  // are decoded once, and their records show no escalation.
  task automatic case_uci_no_escalation();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int pulses_before;
    cfg = uci_cfg(0, 4, 0, 42);
    cfg.esc_enable = 1'b1;
    cfg.esc_threshold = {AlNum{16'hffff}};
    cfg.esc_threshold_l4 = {AlNum{16'hffff}};
    pbch_plans();
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
    uci_plans();
    for (int u = 0; u < 4; u++) begin
      uci_desc_next[u].lsize = u % 2 == 0 ? LSIZE_2 : LSIZE_4;
      uci_plan_next[u].found_from = 3;
      uci_plan_next[u].esc_metric = 1;
    end
    pulses_before = escalated_pulses;
    uci_escalate_forced = 1;
    add_slot(cfg, plan, 0);
    wait_slots_done("UCI without escalation");
    uci_escalate_forced = 0;
    if (escalated_pulses != pulses_before)
      fail($sformatf("%0d escalation events", escalated_pulses - pulses_before));
    finish_case("UCI jobs never escalate");
  endtask

  // Random tables, PBCH jobs and UCI tables, with descriptor errors, holes and budgets
  task automatic case_uci_random(int n);
    plan_t plan[CandMax];
    for (int k = 0; k < n; k++) begin
      slot_ctx_t cfg;
      int count;
      count = rnd_range(0, 64);
      read_latency_max = rnd_range(1, 60);
      cfg = uci_cfg(count, rnd_range(0, 16), k % 2, 50 + k, rnd_range(0, 255));
      if (rnd() % 3 == 0) cfg.budget = 24'(rnd_range(200, 6000));
      for (int i = 0; i < count; i++) begin
        plan[i] = make_plan(rnd() % 4 == 0 ? make_bad_desc(cfg) : make_good_desc(cfg));
        plan[i].desc_error = (rnd() % 16) == 0;
      end
      add_copies(cfg, plan, count);
      if (rnd() % 2 == 0) for (int r = 0; r < RntiNum; r++) cfg.expected[r] = 4'(rnd_range(0, 2));
      pbch_plans(rnd_range(0, 6000), rnd_range(0, 6000));
      for (int p = 0; p < PbchNum; p++) begin
        cfg.pbch[p] = make_pbch(rnd_range(0, 120));
        cfg.pbch[p].enable = rnd() % 3 == 0;
      end
      for (int u = 0; u < UciNum; u++) begin
        uci_desc_next[u] = make_uci_desc();
        if (rnd() % 5 == 0) uci_desc_next[u] = uci_desc_t'({rnd(), rnd(), rnd(), rnd()});
        uci_err_next[u] = rnd() % 12 == 0;
      end
      uci_plans();
      for (int u = 0; u < UciNum; u++) uci_plan_next[u].rrec_missing = rnd() % 10 == 0;
      add_slot(cfg, plan, cfg.budget != 0, rnd_range(0, 6));
    end
    wait_slots_done("UCI random");
    read_latency_max = 20;
    finish_case($sformatf("%0d random slots with UCI jobs", n));
  endtask

  // Hold from the slot start: no UCI descriptor is requested and no UCI job prepared until it
  // falls. Then a reset in the middle of a UCI table abandons the slot, and the next one runs.
  task automatic case_uci_hold_reset();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = uci_cfg(10, UciNum, 0, 44);
    for (int i = 0; i < 10; i++) plan[i] = make_plan(make_good_desc(cfg));
    pbch_plans();
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
    uci_plans();
    fork
      add_slot(cfg, plan, 0);
      begin
        @(posedge clk);
        hold <= 1'b1;
        repeat (300) @(posedge clk);
        if (slots[slots.size()-1].uci_beats_seen != 0 ||
            slots[slots.size()-1].uci_prepared != '{default: 0})
          fail("UCI descriptor read or UCI job prepared under hold");
        hold <= 1'b0;
      end
    join
    wait_slots_done("UCI under hold");

    cfg = uci_cfg(20, UciNum, 1, 45);
    for (int i = 0; i < 20; i++) plan[i] = make_plan(make_good_desc(cfg));
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
    uci_plans();
    add_slot(cfg, plan, 0);
    repeat (rnd_range(20, 400)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    head_slot = slots.size();
    order_al  = -1;
    for (int i = 0; i < RowNum; i++) decode_count[i] = 0;
    @(posedge clk);
    cfg = uci_cfg(8, 5, 0, 46);
    for (int i = 0; i < 8; i++) plan[i] = make_plan(make_good_desc(cfg));
    for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
    uci_plans();
    add_slot(cfg, plan, 0);
    wait_slots_done("UCI after reset");
    finish_case("hold stops UCI fetch and preparation, reset in a UCI table");
  endtask

  // PBCH JOBS
  // Decode plans of both PBCH jobs for the next slot, with their LLR magnitude sums
  function automatic void pbch_plans(int sum_0 = 5000, int sum_1 = 5000);
    for (int p = 0; p < PbchNum; p++) pbch_plan_next[p] = make_pbch_plan();
    pbch_sum_next[0] = sum_0;
    pbch_sum_next[1] = sum_1;
  endfunction

  function automatic slot_ctx_t pbch_cfg(int count, int half, int row);
    slot_ctx_t cfg;
    cfg = make_cfg(count, next_table(rnd_range(0, 200)), 40'h80_0100_0000 + 40'(row) * 40'h1000,
                   half, seq_next++);
    cfg.pbch_floor = 16'(PbchFloorReset);
    return cfg;
  endfunction

  // Slots of no table entries with one PBCH job each: no descriptor is read and the slot ends
  // with that record alone
  task automatic case_pbch_only();
    plan_t plan[CandMax];
    int first;
    first = slots.size();
    for (int round = 0; round < 2; round++) begin
      slot_ctx_t cfg;
      int ar_before;
      cfg = pbch_cfg(0, round, round);
      cfg.pbch[round] = make_pbch(round == 0 ? 0 : 120);
      pbch_plans();
      pbch_plan_next[round].found_from = round == 0 ? 1 : 4;
      ar_before = ar_taken;
      add_slot(cfg, plan, 0);
      wait_slots_done("PBCH only");
      if (ar_taken != ar_before) fail("descriptor read in a slot of no table entries");
    end
    if (slots[first].x_tail[CandMax].status != ST_FOUND ||
        slots[first+1].x_tail[CandMax+1].status != ST_NOT_FOUND)
      fail("PBCH-only slots do not give one found and one missed job");
    finish_case("PBCH jobs in slots of no table entries");
  endtask

  // Both PBCH jobs on the same store CCEs ahead of a table that arrives at full rate, then
  // PBCH 1 alone beside a table
  task automatic case_pbch_table();
    plan_t plan[CandMax];
    for (int round = 0; round < 2; round++) begin
      slot_ctx_t cfg;
      int count;
      count = round == 0 ? 30 : 20;
      cfg = pbch_cfg(count, round, 2 + round);
      if (round == 0) begin
        cfg.pbch[0] = make_pbch(48);
        cfg.pbch[1] = make_pbch(48);
      end else begin
        cfg.pbch[1] = make_pbch(rnd_range(0, 120));
      end
      for (int i = 0; i < count; i++) plan[i] = make_plan(make_good_desc(cfg));
      add_copies(cfg, plan, count);
      pbch_plans();
      memory_fast = round == 0;
      add_slot(cfg, plan, 0);
      wait_slots_done("PBCH with a table");
      memory_fast = 0;
      for (int p = 0; p < PbchNum; p++) begin
        if (cfg.pbch[p].enable && !slots[slots.size()-1].pbch_prepared[p])
          fail($sformatf("PBCH %0d never prepared", p));
      end
    end
    finish_case("PBCH jobs ahead of the table jobs, both on the same CCEs, PBCH 1 alone");
  endtask

  // Found PBCH jobs on the CCEs of table candidates, in a slot that expects one DCI for RNTI 0.
  // Neither marks the found map nor counts, so the AL 8 and AL 4 candidates below them are
  // decoded and the slot stops only after the AL 2 DCI.
  task automatic case_pbch_stop();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    int first[6] = '{0, 8, 16, 24, 26, 28};
    int al[6] = '{3, 2, 1, 0, 0, 0};
    slot_t s;
    cfg = pbch_cfg(6, 0, 4);
    cfg.expected = '0;
    cfg.expected[0] = 4'd1;
    cfg.pbch[0] = make_pbch(0);
    cfg.pbch[1] = make_pbch(8);
    for (int i = 0; i < 6; i++) begin
      desc_t d;
      d = make_good_desc(cfg, 0);
      d.al = 3'(al[i]);
      d.first_cce = 7'(first[i]);
      d.a = 8'd40;
      d.rnti_mask = 8'h01;
      plan[i] = make_plan(d);
      plan[i].found_from = i == 2 ? 1 : (i < 2 ? 4 : 1);
      plan[i].rnti_idx = 0;
    end
    pbch_plans();
    pbch_plan_next[0].found_from = 1;
    pbch_plan_next[1].found_from = 1;
    add_slot(cfg, plan, 0);
    wait_slots_done("PBCH with the found map and early stop");
    s = slots[slots.size()-1];
    if (s.x_tail[CandMax].status != ST_FOUND || s.x_tail[CandMax+1].status != ST_FOUND ||
        !s.x_decoded[0] || !s.x_decoded[1] || s.x_tail[2].status != ST_FOUND ||
        s.x_skip[3] != 2 || s.x_skip[5] != 2)
      fail("found map and early stop case does not take the intended turns");
    finish_case("PBCH jobs beside the found map and the early stop");
  endtask

  // INVALID and LLR_MISSING PBCH jobs, each counted once. The third slot reads 64 invalid
  // descriptors from a memory without wait states, so the descriptor checks raise their
  // event in the cycles where the PBCH records are written. A random table entry of the first
  // slot can cover the PBCH job's unwritten CCE, so the reference outcomes give the count.
  task automatic case_pbch_fixed();
    plan_t plan[CandMax];
    int invalid_before;
    int llr_before;
    int invalid_records;
    int llr_records;
    int llr_expected;
    invalid_before = invalid_pulses;
    llr_before = llr_missing_pulses;
    invalid_records = status_seen[ST_INVALID];
    llr_records = status_seen[ST_LLR_MISSING];
    llr_expected = 0;
    for (int round = 0; round < 3; round++) begin
      slot_ctx_t cfg;
      int count;
      count = round == 0 ? 8 : (round == 1 ? 0 : 64);
      cfg = pbch_cfg(count, round % 2, 5 + round);
      for (int i = 0; i < count; i++) begin
        plan[i] = make_plan(make_good_desc(cfg));
        if (round == 2) plan[i].desc.rnti_mask = '0;
      end
      pbch_plans();
      case (round)
        0: begin
          cfg.pbch[0] = make_pbch(121);
          cfg.pbch[1] = make_pbch(40);
          pbch_hole[1] = 7;
        end
        1: begin
          cfg.pbch[0] = make_pbch(127);
          cfg.pbch[1] = make_pbch(100);
          pbch_plan_next[1].rrec_missing = 1;
        end
        default: begin
          cfg.pbch[0] = make_pbch(122);
          cfg.pbch[1] = make_pbch(125);
        end
      endcase
      memory_fast = round == 2;
      add_slot(cfg, plan, 0);
      wait_slots_done("INVALID and LLR_MISSING PBCH jobs");
      memory_fast = 0;
      for (int row = 0; row < RowNum; row++) begin
        if ((row < count || row == CandMax || row == CandMax + 1) &&
            slots[slots.size()-1].x_tail[row].status == ST_LLR_MISSING)
          llr_expected++;
      end
    end
    invalid_records = status_seen[ST_INVALID] - invalid_records;
    llr_records = status_seen[ST_LLR_MISSING] - llr_records;
    if (invalid_records != 68 || invalid_pulses - invalid_before != invalid_records)
      fail($sformatf("%0d INVALID events for %0d records, expected 68", invalid_pulses -
                     invalid_before, invalid_records));
    if (llr_expected < 2 || llr_records != llr_expected ||
        llr_missing_pulses - llr_before != llr_records)
      fail($sformatf("%0d LLR_MISSING events for %0d records, expected %0d (at least 2)",
                     llr_missing_pulses - llr_before, llr_records, llr_expected));
    finish_case("INVALID and LLR_MISSING PBCH jobs and their events");
  endtask

  // LLR magnitude sums at the floor and one below it, all-zero LLRs under the reset floor and
  // the largest sum
  task automatic case_pbch_floor();
    plan_t plan[CandMax];
    int first;
    first = slots.size();
    for (int round = 0; round < 2; round++) begin
      slot_ctx_t cfg;
      cfg = pbch_cfg(4, round, 8 + round);
      for (int i = 0; i < 4; i++) plan[i] = make_plan(make_good_desc(cfg));
      cfg.pbch[0] = make_pbch(rnd_range(0, 120));
      cfg.pbch[1] = make_pbch(rnd_range(0, 120));
      if (round == 0) begin
        cfg.pbch_floor = 16'd1000;
        pbch_plans(999, 1000);
      end else begin
        pbch_plans(0, 26784);
      end
      pbch_plan_next[0].found_from = 1;
      pbch_plan_next[1].found_from = 1;
      add_slot(cfg, plan, 0);
      wait_slots_done("PBCH floor");
    end
    for (int round = 0; round < 2; round++) begin
      slot_t s;
      s = slots[first+round];
      if (s.x_decoded[CandMax] || s.x_tail[CandMax].status != ST_NOT_FOUND ||
          !s.x_decoded[CandMax+1])
        fail("floor case does not skip the decode below the floor alone");
    end
    finish_case("PBCH LLR magnitude floor");
  endtask

  // Escalation as at AL 8 from L = 2 only: metrics one below and at the L = 2 threshold, an
  // L = 4 job under a large L = 4 threshold, list size code 0 and a slot with escalation off
  task automatic case_pbch_escalation();
    plan_t plan[CandMax];
    int first;
    int pulses_before;
    lsize_e lsize[3][2] = '{'{LSIZE_2, LSIZE_2}, '{LSIZE_4, LSIZE_8_RSVD}, '{LSIZE_2, LSIZE_2}};
    int metric[3][2] = '{'{699, 700}, '{10, 10}, '{10, 10}};
    bit escalates[3][2] = '{'{1, 0}, '{0, 0}, '{0, 0}};
    first = slots.size();
    pulses_before = escalated_pulses;
    for (int round = 0; round < 3; round++) begin
      slot_ctx_t cfg;
      cfg = pbch_cfg(round == 1 ? 3 : 0, round % 2, 10 + round);
      for (int i = 0; i < int'(cfg.table_count); i++) begin
        plan[i] = make_plan(make_good_desc(cfg));
        plan[i].found_from = 4;
      end
      cfg.esc_threshold = {AlNum{16'd0}};
      cfg.esc_threshold_l4 = {AlNum{16'd5000}};
      cfg.esc_threshold[3] = 16'd700;
      cfg.esc_enable = round != 2;
      pbch_plans();
      for (int p = 0; p < PbchNum; p++) begin
        cfg.pbch[p] = make_pbch(rnd_range(0, 120));
        cfg.pbch[p].lsize = lsize[round][p];
        pbch_plan_next[p].found_from = 3;
        pbch_plan_next[p].esc_metric = metric[round][p];
      end
      add_slot(cfg, plan, 0);
      wait_slots_done("PBCH escalation");
    end
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < PbchNum; p++) begin
        record_tail_t x;
        x = slots[first+round].x_tail[CandMax+p];
        if (x.escalated != escalates[round][p] || (x.status == ST_FOUND) !=
            (escalates[round][p] || lsize[round][p] inside {LSIZE_8, LSIZE_8_RSVD}))
          fail($sformatf("slot %0d PBCH %0d: reference escalation %0d, status %s", round, p,
                         x.escalated, x.status.name()));
      end
    end
    if (escalated_pulses - pulses_before != 1)
      fail($sformatf("%0d escalation events, expected one", escalated_pulses - pulses_before));
    finish_case("PBCH escalation from L = 2 against the AL 8 threshold");
  endtask

  // The budget stops PBCH 0 in its first decode, and in round 1 in its escalated second
  // decode. PBCH 1 and the table are not decoded.
  task automatic case_pbch_budget();
    plan_t plan[CandMax];
    for (int round = 0; round < 2; round++) begin
      slot_ctx_t cfg;
      record_tail_t t;
      int pulses_before;
      cfg = pbch_cfg(4, round, 13 + round);
      cfg.expected = '0;
      for (int i = 0; i < 4; i++) plan[i] = make_plan(make_good_desc(cfg));
      cfg.esc_enable = 1'b1;
      cfg.esc_threshold[3] = 16'd1000;
      cfg.budget = round == 0 ? 24'd400 : 24'd220;
      pbch_plans();
      for (int p = 0; p < PbchNum; p++) begin
        cfg.pbch[p] = make_pbch(rnd_range(0, 120));
        pbch_plan_next[p].rrec_delay = 5;
        pbch_plan_next[p].cons_delay = 5;
      end
      cfg.pbch[0].lsize = round == 0 ? LSIZE_4 : LSIZE_2;
      pbch_plan_next[0].found_from = round == 0 ? 1 : 4;
      pbch_plan_next[0].esc_metric = 10;
      pbch_plan_next[0].dec_delay = round == 0 ? 3000 : 100;
      pbch_tail_seen = '{default: '0};
      pulses_before = escalated_pulses;
      budget_pulses = 0;
      budget_watch = 1;
      add_slot(cfg, plan, 1);
      wait_slots_done("PBCH budget");
      budget_watch = 0;
      t = pbch_tail_seen[0];
      if (t.status != ST_BUDGET || !t.pbch || lsize_code(t.lsize) != (round == 0 ? 2 : 3) ||
          t.escalated != 1'(round) || t.cycles == 0 || t.llr_sum != 0 || t.metric != 0 ||
          pbch_payload_seen[0] != '0)
        fail($sformatf("round %0d: PBCH 0 record stopped in its decode: %p", round, t));
      t = pbch_tail_seen[1];
      if (t.status != ST_BUDGET || !t.pbch || t.lsize != LSIZE_8_RSVD || t.cycles != 0 ||
          t.escalated)
        fail($sformatf("round %0d: PBCH 1 record not decoded: %p", round, t));
      if (budget_pulses != 1 || escalated_pulses - pulses_before != round)
        fail($sformatf("round %0d: %0d budget and %0d escalation events", round, budget_pulses,
                       escalated_pulses - pulses_before));
    end
    finish_case("budget in a PBCH decode and in its escalated decode");
  endtask

  // Hold from the slot start: no PBCH preparation begins until it falls
  task automatic case_pbch_hold();
    slot_ctx_t cfg;
    plan_t plan[CandMax];
    cfg = pbch_cfg(10, 0, 15);
    for (int i = 0; i < 10; i++) plan[i] = make_plan(make_good_desc(cfg));
    cfg.pbch[0] = make_pbch(rnd_range(0, 120));
    cfg.pbch[1] = make_pbch(rnd_range(0, 120));
    pbch_plans();
    fork
      add_slot(cfg, plan, 0);
      begin
        @(posedge clk);
        hold <= 1'b1;
        repeat (300) @(posedge clk);
        if (slots[slots.size()-1].pbch_prepared[0] || slots[slots.size()-1].pbch_prepared[1])
          fail("PBCH job prepared under hold");
        hold <= 1'b0;
      end
    join
    wait_slots_done("PBCH under hold");
    finish_case("hold stops PBCH preparation");
  endtask

  // Random tables with random PBCH jobs, budgets, holes and expected counts
  task automatic case_pbch_random(int n);
    plan_t plan[CandMax];
    for (int k = 0; k < n; k++) begin
      slot_ctx_t cfg;
      int count;
      count = rnd_range(0, 64);
      read_latency_max = rnd_range(1, 60);
      cfg = pbch_cfg(count, k % 2, 16 + k);
      if (rnd() % 3 == 0) cfg.budget = 24'(rnd_range(200, 6000));
      cfg.pbch_floor = 16'(rnd_range(0, 3000));
      for (int i = 0; i < count; i++) begin
        plan[i] = make_plan(rnd() % 4 == 0 ? make_bad_desc(cfg) : make_good_desc(cfg));
        plan[i].desc_error = (rnd() % 16) == 0;
      end
      add_copies(cfg, plan, count);
      if (rnd() % 2 == 0) for (int r = 0; r < RntiNum; r++) cfg.expected[r] = 4'(rnd_range(0, 2));
      pbch_plans(rnd_range(0, 6000), rnd_range(0, 6000));
      for (int p = 0; p < PbchNum; p++) begin
        cfg.pbch[p] = make_pbch(rnd_range(0, 127));
        cfg.pbch[p].enable = rnd() % 4 != 0;
        pbch_plan_next[p].rrec_missing = rnd() % 10 == 0;
        if (rnd() % 8 == 0) pbch_hole[p] = rnd_range(0, 7);
      end
      add_slot(cfg, plan, cfg.budget != 0, rnd_range(0, 6));
    end
    wait_slots_done("PBCH random");
    finish_case($sformatf("%0d random slots with PBCH jobs", n));
  endtask

  // PBCH job 0 has an unwritten CCE, so its record goes to the writer without a decode, and
  // PBCH job 1, UCI jobs and table entries follow it. The writer refuses every record for a
  // while from the slot start, as it does behind a stalled AXI subordinate.
  task automatic case_pbch_record_held(int n);
    plan_t plan[CandMax];
    for (int k = 0; k < n; k++) begin
      slot_ctx_t cfg;
      int count;
      count = rnd_range(0, 8);
      read_latency_max = rnd_range(1, 8);
      memory_fast = rnd() % 2;
      cfg = uci_cfg(count, rnd_range(0, 4), k % 2, 50 + k % 60, rnd_range(0, 255));
      for (int i = 0; i < count; i++) plan[i] = make_plan(make_good_desc(cfg));
      pbch_plans();
      cfg.pbch[0] = make_pbch(rnd_range(0, 120));
      cfg.pbch[1] = make_pbch(rnd_range(0, 120));
      cfg.pbch[1].enable = rnd() % 2;
      pbch_hole[0] = rnd_range(0, 7);
      for (int u = 0; u < UciNum; u++) uci_desc_next[u] = make_uci_desc();
      uci_plans();
      fork
        begin
          repeat (rnd_range(0, 3)) @(posedge clk);
          writer_full = 1;
          repeat (rnd_range(20, 400)) @(posedge clk);
          writer_full = 0;
        end
      join_none
      add_slot(cfg, plan, 0);
      wait_slots_done("PBCH record held");
    end
    memory_fast = 0;
    read_latency_max = 20;
    finish_case($sformatf("%0d slots with a held PBCH record ahead of later jobs", n));
  endtask

  // MAIN
  initial begin
    start_pending = 1'b0;
    start_ctx = 1'b0;
    starts_held = 0;
    written_map = '0;
    slot.ctx = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case_basic();
    case_validation();
    case_escalation();
    case_late_preparation();
    case_two_slots();
    case_budget();
    case_slow_partners();
    case_hold();
    case_reset();
    case_merge();
    case_merge_burst();
    case_found_map();
    case_early_stop();
    case_random(12);
    case_early_stop_first();
    case_empty_coreset();
    case_interleaver();
    case_geometry();
    case_threshold_by_lsize();
    case_slot_thresholds();
    case_cancel_release();
    case_pbch_only();
    case_pbch_table();
    case_pbch_stop();
    case_pbch_fixed();
    case_pbch_floor();
    case_pbch_escalation();
    case_pbch_budget();
    case_pbch_hold();
    case_pbch_random(12);
    case_pbch_record_held(40);
    case_uci_counts();
    case_uci_validation();
    case_uci_budget();
    case_uci_no_escalation();
    case_uci_hold_reset();
    case_uci_random(16);
    case_budget_after_record();
    case_budget_at_slot_end();
    case_budget_next_context();
    case_budget_both_contexts();
    if (starts_held == 0) begin
      fail("no slot start had to wait for the scheduler clock");
      cases_failed++;
    end

    // One event pulse per descriptor error and per invalid entry, as the counters take them
    if (desc_err_pulses != status_seen[ST_DESC_ERROR] || invalid_pulses != status_seen[ST_INVALID])
    begin
      fail($sformatf("%0d descriptor error and %0d invalid pulses for %0d and %0d records",
                     desc_err_pulses, invalid_pulses, status_seen[ST_DESC_ERROR],
                     status_seen[ST_INVALID]));
      cases_failed++;
    end

    $display("records: %0d not found, %0d found, %0d budget, %0d invalid, %0d missing",
             status_seen[0], status_seen[1], status_seen[3], status_seen[4], status_seen[5]);
    $display("records: %0d descriptor error, %0d skipped, %0d escalated", status_seen[6],
             status_seen[2], escalated_seen);
    $display("starts held for the scheduler clock: %0d", starts_held);
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0 || errors != 0) $fatal(1, "scheduler unit test failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", cases_passed, cases_failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
