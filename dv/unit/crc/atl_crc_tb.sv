// CRC unit testbench driven by survivor maps and node commits from the vector script.
module atl_crc_tb #(
    parameter int unsigned L_MAX = 8
);
  import atl_pkg::*;

  localparam int unsigned CycleLimit = 4_000_000;
  localparam int unsigned IdleTimeout = 50;
  localparam int unsigned ReadyTimeout = 40;
  localparam int unsigned ResetJob = 150;
  localparam int unsigned AbortJob = 250;  // dropped by the next start

  logic clk;
  logic rst_n;

  atl_crc_ctl_if ctl ();
  atl_surv_if surv ();
  atl_metric_if metric ();
  atl_cons_rd_if cons ();

  atl_crc #(
      .L_MAX(L_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl.crc),
      .surv(surv.user),
      .metric(metric.user),
      .pi(cons.pi_rd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CONSTRUCTION CACHE MODEL
  k_t pi_table[KMax];

  always_ff @(posedge clk) begin
    if (cons.pi_en) cons.pi_data <= pi_table[cons.pi_addr];
  end

  // RESULT MONITOR
  int unsigned finals;
  logic seen_found;
  rnti_idx_t seen_rnti_idx;
  payload_t seen_payload;
  metric_t seen_metric;
  logic seen_esc_valid;
  metric_t seen_esc_metric;

  always @(posedge clk) begin
    if (!rst_n) finals <= 0;
    else if (ctl.final_valid) begin
      finals <= finals + 1;
      seen_found <= ctl.found;
      seen_rnti_idx <= ctl.rnti_idx;
      seen_payload <= ctl.payload;
      seen_metric <= ctl.metric;
      seen_esc_valid <= ctl.esc_valid;
      seen_esc_metric <= ctl.esc_metric;
    end
  end

  // SETTLED MONITOR
  // With check_idle high and no map or commit in the cycle, every check so far is done, so
  // fail_all must show whether a commit of the job has failed, with the escalation metric out.
  // The failing commit is read from the vectors at the end of the job.
  int unsigned maps_watched;
  int unsigned commits_watched;
  int unsigned job_commits;  // commits since the start
  int settled_pass_max;  // most commits seen settled with fail_all low, -1 for none
  int settled_fail_min;  // fewest commits seen settled with fail_all high, -1 for none
  int unsigned settled_cycles;
  int unsigned settled_failing;
  int unsigned esc_violations;

  always @(posedge clk) begin
    if (!rst_n) begin
      maps_watched <= 0;
      commits_watched <= 0;
      settled_cycles <= 0;
      settled_failing <= 0;
      esc_violations <= 0;
    end else begin
      if (surv.valid) maps_watched <= maps_watched + 1;
      if (ctl.commit) commits_watched <= commits_watched + 1;
      if (ctl.check_idle && !ctl.commit && !surv.valid) begin
        settled_cycles <= settled_cycles + 1;
        if (ctl.fail_all) settled_failing <= settled_failing + 1;
        if (ctl.esc_valid != ctl.fail_all) esc_violations <= esc_violations + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      job_commits <= 0;
      settled_pass_max <= -1;
      settled_fail_min <= -1;
    end else begin
      if (ctl.commit) job_commits <= job_commits + 1;
      if (ctl.check_idle && !ctl.commit && !surv.valid) begin
        if (!ctl.fail_all) settled_pass_max <= int'(job_commits);
        else if (settled_fail_min < 0) settled_fail_min <= int'(job_commits);
      end
    end
  end

  // COMMIT COVERAGE
  int unsigned commits_single;
  int unsigned commits_full;
  int unsigned commits_waited;  // held back by ready
  int unsigned commits_after_map;  // in the cycle after a map
  int unsigned maps_after_commit;  // in the cycle after a commit
  logic map_last_cycle;
  logic commit_last_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      commits_single <= 0;
      commits_full <= 0;
      commits_after_map <= 0;
      maps_after_commit <= 0;
      map_last_cycle <= 1'b0;
      commit_last_cycle <= 1'b0;
    end else begin
      if (ctl.commit && ctl.commit_count == 1) commits_single <= commits_single + 1;
      if (ctl.commit && ctl.commit_count == NodeMax) commits_full <= commits_full + 1;
      if (ctl.commit && map_last_cycle) commits_after_map <= commits_after_map + 1;
      if (surv.valid && commit_last_cycle) maps_after_commit <= maps_after_commit + 1;
      map_last_cycle <= surv.valid;
      commit_last_cycle <= ctl.commit;
    end
  end

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned checks_seen;
  int unsigned final_latency_max;
  int unsigned refused_rnti;  // compared jobs whose escalation metric is a refusal
  int unsigned refused_saturated;
  int unsigned pbch_found;  // compared PBCH jobs
  int unsigned pbch_not_found;
  int unsigned uci_found;  // compared UCI jobs
  int unsigned uci_not_found;
  int unsigned parity_checks;  // parity register comparisons, UCI and others
  int unsigned parity_set;  // of those, UCI comparisons with a register bit set

  int unsigned reports;

  task automatic report(int unsigned job, string what);
    reports++;
    if (reports <= 20) $display("job %0d: %s", job, what);
  endtask

  task automatic wait_idle(int unsigned job);
    int unsigned cycles;
    cycles = 0;
    while (!ctl.check_idle) begin
      @(negedge clk);
      cycles++;
      if (cycles > IdleTimeout) begin
        $display("job %0d: CRC unit never idle", job);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  endtask

  task automatic wait_ready(int unsigned job);
    int unsigned cycles;
    cycles = 0;
    if (!ctl.ready) commits_waited++;
    while (!ctl.ready) begin
      @(negedge clk);
      cycles++;
      if (cycles > ReadyTimeout) begin
        $display("job %0d: interleaver window never ready", job);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  endtask

  // MAIN
  initial begin
    int fd;
    string path;
    string tag;
    string kind;
    int unsigned job;
    int event_index;  // maps and commits of the job
    int commit_index;
    int fail_seen_at;
    int unsigned a;
    int unsigned k;
    int unsigned mask;
    int unsigned pbch;
    int unsigned uci;
    int unsigned rnti[RntiNum];
    bit final_with_event;
    bit in_reset_job;
    bit ok;
    int unsigned finals_before;

    passed = 0;
    failed = 0;
    checks_seen = 0;
    refused_rnti = 0;
    refused_saturated = 0;
    pbch_found = 0;
    pbch_not_found = 0;
    uci_found = 0;
    uci_not_found = 0;
    parity_checks = 0;
    parity_set = 0;
    reports = 0;
    final_latency_max = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    ctl.start = 1'b0;
    ctl.a = '0;
    ctl.k = '0;
    ctl.rnti = '0;
    ctl.rnti_mask = '0;
    ctl.pbch = 1'b0;
    ctl.uci = 1'b0;
    ctl.final_req = 1'b0;
    ctl.commit = 1'b0;
    ctl.commit_count = '0;
    ctl.commit_bits = '0;
    ctl.commit_leaf_bits = '0;
    ctl.commit_phase = '0;
    surv.valid = 1'b0;
    surv.info = 1'b0;
    surv.live = '0;
    surv.parent = '0;
    surv.bits = '0;
    metric.live = '0;
    metric.pm = '0;
    metric.offset = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    job = 0;
    event_index = 0;
    commit_index = 0;
    fail_seen_at = -1;
    final_with_event = 1'b0;
    in_reset_job = 1'b0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag == "J") begin
        void'($fscanf(fd, "%d %d %h %d %d", a, k, mask, pbch, uci));
        for (int r = 0; r < RntiNum; r++) void'($fscanf(fd, "%h", rnti[r]));
        void'($fscanf(fd, "%s", kind));
        void'($fscanf(fd, "%s", tag));
        if (tag != "I") $fatal(1, "job %0d: interleaver line missing", job);
        for (int j = 0; j < k; j++) void'($fscanf(fd, "%d", pi_table[j]));

        @(negedge clk);
        ctl.start <= 1'b1;
        ctl.a <= a_t'(a);
        ctl.k <= k_t'(k);
        ctl.rnti_mask <= rnti_mask_t'(mask);
        ctl.pbch <= pbch[0];
        ctl.uci <= uci[0];
        for (int r = 0; r < RntiNum; r++) ctl.rnti[r] <= rnti_t'(rnti[r]);
        metric.live <= LMax'(1);
        metric.pm <= '0;
        metric.offset <= '0;
        @(negedge clk);
        ctl.start <= 1'b0;
        repeat (3) @(negedge clk);
        event_index = 0;
        commit_index = 0;
        fail_seen_at = -1;
        final_with_event = job % 5 == 0;
        finals_before = finals;
        ok = 1'b1;
        in_reset_job = job == ResetJob;

      end else if (tag == "M") begin
        int unsigned info;
        int unsigned live;
        int unsigned parent[LMax];
        int unsigned bits;
        int unsigned pm[LMax];
        int unsigned offset;
        int unsigned gap;
        int unsigned last;
        void'($fscanf(fd, "%d %h", info, live));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%d", parent[s]));
        void'($fscanf(fd, "%h", bits));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%d", pm[s]));
        void'($fscanf(fd, "%d %d %d", offset, gap, last));

        // A reset in the middle of one job, which is then dropped
        if (in_reset_job && event_index == 40) begin
          rst_n <= 1'b0;
          repeat (3) @(negedge clk);
          rst_n <= 1'b1;
          @(negedge clk);
          if (ctl.fail_all || ctl.final_valid || !ctl.check_idle || ctl.esc_valid) begin
            report(job, "state left after reset");
            failed++;
          end else passed++;
          in_reset_job = 1'b0;
          event_index = -1_000_000;
        end
        if (job == AbortJob && event_index == 30) event_index = -1_000_000;
        if (event_index < 0) continue;

        if (ctl.fail_all && fail_seen_at < 0) fail_seen_at = commit_index - 1;

        surv.valid <= 1'b1;
        surv.info  <= info[0];
        surv.live  <= LMax'(live);
        for (int s = 0; s < LMax; s++) begin
          surv.parent[s] <= LMaxLog2'(parent[s]);
          metric.pm[s]   <= pm_t'(pm[s]);
        end
        surv.bits <= LMax'(bits);
        metric.live <= LMax'(live);
        metric.offset <= metric_t'(offset);
        if (last != 0 && final_with_event) ctl.final_req <= 1'b1;
        @(negedge clk);
        surv.valid <= 1'b0;
        ctl.final_req <= 1'b0;
        for (int s = 0; s < LMax; s++) surv.parent[s] <= LMaxLog2'($urandom);
        surv.bits <= LMax'($urandom);
        repeat (gap) @(negedge clk);
        event_index++;

      end else if (tag == "P") begin
        int unsigned live;
        int unsigned expected[LMax];
        void'($fscanf(fd, "%h", live));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%h", expected[s]));
        if (event_index < 0) continue;

        // Every live slot's parity register, after the event before. Other jobs must leave
        // them at zero whatever leaf bits they are given.
        for (int s = 0; s < L_MAX; s++) begin
          if (live[s]) begin
            parity_checks++;
            if (expected[s] != 0) parity_set++;
            if (ctl.pc_reg[s] != pc_reg_t'(expected[s])) begin
              ok = 1'b0;
              report(job, $sformatf(
                     "%s after %0d events: slot %0d parity %b, expected %b",
                     uci != 0 ? "UCI" : "non-UCI",
                     event_index,
                     s,
                     ctl.pc_reg[s],
                     pc_reg_t'(expected[s])
                     ));
            end
          end
        end

      end else if (tag == "C") begin
        int unsigned count;
        int unsigned bits[LMax];
        int unsigned phase;
        int unsigned leaf_bits[LMax];
        int unsigned gap;
        int unsigned last;
        void'($fscanf(fd, "%d", count));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%h", bits[s]));
        void'($fscanf(fd, "%d", phase));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%h", leaf_bits[s]));
        void'($fscanf(fd, "%d %d", gap, last));
        if (uci == 0) begin
          phase = $urandom_range(PcRegWidth - 1);
          for (int s = 0; s < LMax; s++) leaf_bits[s] = $urandom_range(16'hffff);
        end

        if (job == AbortJob && event_index == 30) event_index = -1_000_000;
        if (event_index < 0) continue;

        if (ctl.fail_all && fail_seen_at < 0) fail_seen_at = commit_index - 1;
        wait_ready(job);

        ctl.commit <= 1'b1;
        ctl.commit_count <= NodeCountWidth'(count);
        ctl.commit_phase <= $bits(ctl.commit_phase)'(phase);
        for (int s = 0; s < LMax; s++) begin
          ctl.commit_bits[s] <= NodeMax'(bits[s]);
          ctl.commit_leaf_bits[s] <= NodeMax'(leaf_bits[s]);
        end
        if (last != 0 && final_with_event) ctl.final_req <= 1'b1;
        @(negedge clk);
        ctl.commit <= 1'b0;
        ctl.final_req <= 1'b0;
        ctl.commit_count <= NodeCountWidth'($urandom);
        ctl.commit_phase <= $bits(ctl.commit_phase)'($urandom);
        for (int s = 0; s < LMax; s++) begin
          ctl.commit_bits[s] <= NodeMax'($urandom);
          ctl.commit_leaf_bits[s] <= NodeMax'($urandom);
        end
        repeat (gap) @(negedge clk);
        event_index++;
        commit_index++;

      end else if (tag == "E") begin
        int unsigned found;
        int unsigned rnti_idx;
        payload_t payload;
        int unsigned metric_value;
        int unsigned esc_valid;
        int unsigned esc_metric;
        int first_fail;
        string esc_kind;
        int unsigned latency;
        void'($fscanf(
            fd,
            "%d %d %h %d %d %d %d %s",
            found,
            rnti_idx,
            payload,
            metric_value,
            esc_valid,
            esc_metric,
            first_fail,
            esc_kind
        ));
        if (event_index < 0) begin
          job++;
          continue;
        end
        if (esc_kind == "refused_rnti") refused_rnti++;
        if (esc_kind == "refused_saturated") refused_saturated++;

        if (!final_with_event) begin
          wait_idle(job);
          if (ctl.fail_all && fail_seen_at < 0) fail_seen_at = commit_index - 1;
          ctl.final_req <= 1'b1;
          @(negedge clk);
          ctl.final_req <= 1'b0;
        end
        latency = 1;
        while (finals == finals_before) begin
          @(negedge clk);
          latency++;
          if (latency > IdleTimeout) begin
            $display("job %0d: no final_valid", job);
            $display("%0d passed, %0d failed", passed, failed + 1);
            $fatal(1);
          end
        end
        if (latency > final_latency_max) final_latency_max = latency;
        repeat (2) @(negedge clk);
        if (finals != finals_before + 1) begin
          report(job, "more than one final_valid");
          ok = 1'b0;
        end
        if (ctl.fail_all && fail_seen_at < 0) fail_seen_at = commit_index - 1;

        if (seen_found != found[0]) begin
          ok = 1'b0;
          report(job, $sformatf(
                 "%s%s, A %0d: found %0d, expected %0d",
                 pbch != 0 ? "PBCH " : "",
                 kind,
                 a,
                 seen_found,
                 found
                 ));
        end
        if (seen_rnti_idx != rnti_idx_t'(rnti_idx)) begin
          ok = 1'b0;
          report(job, $sformatf("RNTI index %0d, expected %0d", seen_rnti_idx, rnti_idx));
        end
        if (seen_payload != payload) begin
          ok = 1'b0;
          report(job, $sformatf("payload %h, expected %h", seen_payload, payload));
        end
        if (seen_metric != metric_t'(metric_value)) begin
          ok = 1'b0;
          report(job, $sformatf("metric %0d, expected %0d", seen_metric, metric_value));
        end
        if (seen_esc_valid != esc_valid[0] || ctl.fail_all != esc_valid[0] ||
            (esc_valid != 0 && seen_esc_metric != metric_t'(esc_metric))) begin
          ok = 1'b0;
          report(job, $sformatf(
                 "escalation %0d %0d fail_all %0d, expected %0d %0d",
                 seen_esc_valid,
                 seen_esc_metric,
                 ctl.fail_all,
                 esc_valid,
                 esc_metric
                 ));
        end
        if (fail_seen_at != first_fail) begin
          ok = 1'b0;
          report(job, $sformatf(
                 "first failing commit %0d, expected %0d", fail_seen_at, first_fail));
        end
        if (first_fail >= 0 ? settled_pass_max > first_fail ||
            (settled_fail_min >= 0 && settled_fail_min <= first_fail) : settled_fail_min >= 0) begin
          ok = 1'b0;
          report(job, $sformatf(
                 "settled with fail_all low after %0d commits, high after %0d, first failing %0d",
                 settled_pass_max,
                 settled_fail_min,
                 first_fail
                 ));
        end
        if (first_fail >= 0) checks_seen++;
        if (pbch != 0 && found != 0) pbch_found++;
        if (pbch != 0 && found == 0) pbch_not_found++;
        if (uci != 0 && found != 0) uci_found++;
        if (uci != 0 && found == 0) uci_not_found++;
        if (ok) passed++;
        else failed++;
        job++;
      end else begin
        $fatal(1, "bad vector line tag %s", tag);
      end
    end
    $fclose(fd);

    $display("%0d jobs, %0d with a failing check, final latency up to %0d cycles", job,
             checks_seen, final_latency_max);
    if (job == 0) begin
      failed++;
      $display("no jobs read");
    end
    $display("%0d commits: %0d single, %0d of sixteen, %0d held by ready, %0d after a map",
             commits_watched, commits_single, commits_full, commits_waited, commits_after_map);
    $display("%0d settled cycles, %0d with fail_all high", settled_cycles, settled_failing);
    $display("escalations refused: %0d on RNTI bits, %0d saturated", refused_rnti,
             refused_saturated);
    $display("PBCH jobs: %0d found, %0d not found", pbch_found, pbch_not_found);
    $display("UCI jobs: %0d found, %0d not found", uci_found, uci_not_found);
    $display("%0d parity register comparisons, %0d of UCI registers with a bit set", parity_checks,
             parity_set);
    if (maps_watched == 0 || commits_watched == 0 || settled_failing == 0 ||
        settled_failing == settled_cycles || esc_violations != 0) begin
      failed++;
      $display("escalation flag apart from fail_all in %0d settled cycles", esc_violations);
    end else begin
      passed++;
    end

    // Both kinds of refused escalation compared
    if (refused_rnti == 0 || refused_saturated == 0) begin
      failed++;
      $display("no job with an escalation refused on RNTI bits, or none saturated");
    end else begin
      passed++;
    end

    // PBCH jobs compared both ways
    if (pbch_found == 0 || pbch_not_found == 0) begin
      failed++;
      $display("no PBCH job found, or none not found");
    end else begin
      passed++;
    end

    // UCI jobs compared both ways, and parity registers that move
    if (uci_found == 0 || uci_not_found == 0 || parity_set == 0) begin
      failed++;
      $display("no UCI job found, none not found, or no parity register set");
    end else begin
      passed++;
    end

    // Commit cases the vectors must reach
    if (commits_single == 0 || commits_full == 0 || commits_waited == 0 ||
        commits_after_map == 0 || maps_after_commit == 0) begin
      failed++;
      $display("commit cases missed");
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("watchdog: no completion after %0d cycles", CycleLimit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
