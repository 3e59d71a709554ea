// Unit testbench for code construction and its cache.
module tb_atl_cons;
  import atl_pkg::*;

  localparam int unsigned CaseMax = 4096;
  localparam int unsigned FrozenWords = NMax / PeNum;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned DoneTimeout = 400;
  localparam int unsigned HitCycles = 2;
  localparam int unsigned SoakOps = 1500;
  localparam int unsigned Seed = 32'h5eed_c0de;

  logic clk = 1'b0;
  logic rst_n;
  logic invalidate;

  atl_job_if job ();
  atl_cons_rd_if rd ();

  atl_cons dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job),
      .rd        (rd),
      .invalidate(invalidate)
  );

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  `include "dv/unit/common/atl_tb_check.svh"

  task automatic summary();
    // Checker failures count too. Slang does not resolve names inside a bound instance, so the
    // reference is left to Verilator, which runs this testbench.
`ifdef VERILATOR
    failed += dut.u_atl_cons_chk.failures;
`endif
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "code construction unit test failed");
    $finish;
  endtask

  // REFERENCE VECTORS
  int case_count;
  int dci_count;
  bit case_uci[CaseMax];
  int case_n_pc[CaseMax];
  int case_n_wm[CaseMax];
  int case_a[CaseMax];
  int case_al[CaseMax];
  int case_k[CaseMax];
  int case_e[CaseMax];
  int case_n_log2[CaseMax];
  int case_mode[CaseMax];
  logic [PeNum-1:0] case_frozen[CaseMax][FrozenWords];
  logic [PeNum-1:0] case_pc[CaseMax][FrozenWords];
  node_word_t case_node[CaseMax][FrozenWords];  // from the model, the first N/16 words
  int case_pi[CaseMax][KMax];

  task automatic load_vectors();
    string path;
    int fd;
    int got;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    got = $fscanf(fd, "%d", case_count);
    if (got != 1 || case_count > CaseMax) $fatal(1, "bad vector header in %s", path);
    for (int c = 0; c < case_count; c++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          case_a[c],
          case_al[c],
          case_k[c],
          case_e[c],
          case_n_log2[c],
          case_mode[c]
      );
      if (got != 6) $fatal(1, "bad vector line %0d", c);
      for (int w = 0; w < FrozenWords; w++) got = $fscanf(fd, "%h", case_frozen[c][w]);
      for (int w = 0; w < FrozenWords; w++) got = $fscanf(fd, "%h", case_node[c][w]);
      for (int j = 0; j < KMax; j++) got = $fscanf(fd, "%d", case_pi[c][j]);
    end
    $fclose(fd);
    dci_count = case_count;
    for (int c = 0; c < dci_count; c++) begin
      case_uci[c]  = 1'b0;
      case_n_pc[c] = 0;
      case_n_wm[c] = 0;
      for (int w = 0; w < FrozenWords; w++) case_pc[c][w] = '0;
    end
    load_uci_vectors();
    $display("loaded %0d DCI and %0d UCI construction cases", dci_count, case_count - dci_count);
  endtask

  // UCI lines: A K E n mode n_PC n_wm, frozen words, PC words, node words, sequence
  task automatic load_uci_vectors();
    string path;
    int fd;
    int got;
    int count;
    if (!$value$plusargs("uci_vectors=%s", path)) $fatal(1, "missing +uci_vectors=<file>");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    got = $fscanf(fd, "%d", count);
    if (got != 1 || case_count + count > CaseMax) $fatal(1, "bad vector header in %s", path);
    for (int c = case_count; c < case_count + count; c++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          case_a[c],
          case_k[c],
          case_e[c],
          case_n_log2[c],
          case_mode[c],
          case_n_pc[c],
          case_n_wm[c]
      );
      if (got != 7) $fatal(1, "bad UCI vector line %0d", c - case_count);
      case_uci[c] = 1'b1;
      case_al[c]  = 0;
      for (int w = 0; w < FrozenWords; w++) got = $fscanf(fd, "%h", case_frozen[c][w]);
      for (int w = 0; w < FrozenWords; w++) got = $fscanf(fd, "%h", case_pc[c][w]);
      for (int w = 0; w < FrozenWords; w++) got = $fscanf(fd, "%h", case_node[c][w]);
      for (int j = 0; j < KMax; j++) got = $fscanf(fd, "%d", case_pi[c][j]);
      if (got != 1) $fatal(1, "short UCI vector line %0d", c - case_count);
    end
    $fclose(fd);
    case_count += count;
  endtask

  function automatic int find_case(int a, int al);
    for (int c = 0; c < dci_count; c++) begin
      if (case_a[c] == a && case_al[c] == al) return c;
    end
    $fatal(1, "no case for A = %0d, AL code %0d", a, al);
    return 0;
  endfunction

  function automatic int find_uci(int a, int e);
    for (int c = dci_count; c < case_count; c++) begin
      if (case_a[c] == a && case_e[c] == e) return c;
    end
    $fatal(1, "no UCI case for A = %0d, E = %0d", a, e);
    return 0;
  endfunction

  function automatic string case_name(int c);
    if (case_uci[c]) begin
      return $sformatf(
          "UCI A %0d E %0d (K %0d, n_PC %0d, n_wm %0d)",
          case_a[c],
          case_e[c],
          case_k[c],
          case_n_pc[c],
          case_n_wm[c]
      );
    end
    return $sformatf(
        "A %0d AL %0d (K %0d, E %0d)", case_a[c], 1 << case_al[c], case_k[c], case_e[c]
    );
  endfunction

  // CACHE MODEL
  // Expected entry for every request: a hit on the entry holding the key, else the lowest free
  // unlocked entry, else the unlocked entry used longest ago.
  bit model_valid[CacheEntries];
  int model_case[CacheEntries];
  int unsigned model_used[CacheEntries];
  int unsigned use_clock;
  logic [CacheEntries-1:0] lock;

  task automatic model_reset();
    for (int i = 0; i < CacheEntries; i++) begin
      model_valid[i] = 1'b0;
      model_case[i]  = -1;
      model_used[i]  = 0;
    end
    use_clock = 0;
  endtask

  function automatic int model_hit(int c);
    for (int i = 0; i < CacheEntries; i++) begin
      if (!model_valid[i]) continue;
      if (case_uci[model_case[i]] == case_uci[c] && case_k[model_case[i]] == case_k[c] &&
          case_e[model_case[i]] == case_e[c]) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int model_victim();
    int best;
    best = -1;
    for (int i = 0; i < CacheEntries; i++) begin
      if (!lock[i] && !model_valid[i]) return i;
    end
    for (int i = 0; i < CacheEntries; i++) begin
      if (!lock[i] && (best < 0 || model_used[i] < model_used[best])) best = i;
    end
    return best;
  endfunction

  task automatic model_touch(int entry, int c);
    model_valid[entry] = 1'b1;
    model_case[entry]  = c;
    use_clock++;
    model_used[entry] = use_clock;
  endtask

  task automatic model_invalidate();
    for (int i = 0; i < CacheEntries; i++) if (!lock[i]) model_valid[i] = 1'b0;
  endtask

  // DRIVERS
  int unsigned build_min = '1;
  int unsigned build_max = 0;
  longint unsigned build_sum = 0;
  int unsigned build_count = 0;
  int unsigned uci_build_min = '1;
  int unsigned uci_build_max = 0;
  int unsigned pc_build_max = 0;
  int unsigned uci_build_count = 0;

  task automatic reset_dut();
    rst_n = 1'b0;
    invalidate = 1'b0;
    lock = '0;
    job.cons_valid = 1'b0;
    job.cons_lock = '0;
    job.cancel = 1'b0;
    job.job = '0;
    rd.entry = '0;
    rd.frozen_en = 1'b0;
    rd.frozen_addr = '0;
    rd.pi_en = 1'b0;
    rd.pi_addr = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    model_reset();
  endtask

  task automatic set_locks(logic [CacheEntries-1:0] value);
    lock = value;
    job.cons_lock = value;
  endtask

  function automatic job_t job_of(int c);
    job_t value;
    value = '0;
    value.uci = case_uci[c];
    value.a = a_t'(case_a[c]);
    value.al = al_e'(case_al[c]);
    value.k = k_t'(case_k[c]);
    value.e = e_t'(case_e[c]);
    value.rm.n_log2 = NLog2Width'(case_n_log2[c]);
    value.rm.mode = rm_mode_e'(case_mode[c]);
    return value;
  endfunction

  // Presents the job and returns at the negedge after the accepting edge
  task automatic offer(int c, output int unsigned accept_cycle);
    job.job = job_of(c);
    job.cons_valid = 1'b1;
    while (!job.cons_ready) @(negedge clk);
    accept_cycle = cycle;
    @(negedge clk);
    job.cons_valid = 1'b0;
  endtask

  task automatic wait_done(input int unsigned accept_cycle, output int entry,
                           output int unsigned cycles);
    int unsigned waited;
    waited = 0;
    entry  = -1;
    cycles = 0;
    while (!job.cons_done && waited < DoneTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (job.cons_done) begin
      entry  = int'(job.cons_entry);
      cycles = cycle - accept_cycle;
      @(negedge clk);
    end
  endtask

  // One request checked against the cache model; returns the entry used
  task automatic request(input int c, output int entry, output int unsigned cycles);
    int unsigned accept_cycle;
    int expect_entry;
    bit expect_hit;
    string name;
    string kind;
    name = case_name(c);
    expect_entry = model_hit(c);
    expect_hit = expect_entry >= 0;
    if (!expect_hit) expect_entry = model_victim();
    offer(c, accept_cycle);
    wait_done(accept_cycle, entry, cycles);
    check(entry >= 0, $sformatf("%s: no done within %0d cycles", name, DoneTimeout));
    if (entry < 0) return;
    kind = expect_hit ? "hit" : "miss";
    check(entry == expect_entry, $sformatf(
          "%s: %s in %0d, expected %0d", name, kind, entry, expect_entry));
    if (expect_hit) begin
      check(cycles == HitCycles, $sformatf("%s: hit took %0d cycles", name, cycles));
    end else begin
      check(cycles > HitCycles, $sformatf("%s: miss took %0d cycles", name, cycles));
      build_min = cycles < build_min ? cycles : build_min;
      build_max = cycles > build_max ? cycles : build_max;
      build_sum += 64'(cycles);
      build_count++;
      if (case_uci[c]) begin
        uci_build_min = cycles < uci_build_min ? cycles : uci_build_min;
        uci_build_max = cycles > uci_build_max ? cycles : uci_build_max;
        uci_build_count++;
        if (case_n_pc[c] != 0) pc_build_max = cycles > pc_build_max ? cycles : pc_build_max;
      end
    end
    model_touch(entry, c);
  endtask

  // Reads the first words of the frozen map and the interleaver sequence together, in order,
  // as the decoder does. Gaps of up to max_gap idle cycles go between reads.
  int unsigned gap_seed = Seed;

  task automatic read_frozen(int c, int words, int max_gap, output int errors, output int first_bad,
                             output int node_errors, output int node_first_bad);
    int gap;
    errors = 0;
    first_bad = -1;
    node_errors = 0;
    node_first_bad = -1;
    for (int w = 0; w <= words; w++) begin
      rd.frozen_en   = w < words;
      rd.frozen_addr = 5'(w);
      @(negedge clk);
      rd.frozen_en = 1'b0;
      if (w < words && (rd.frozen_data !== case_frozen[c][w] || rd.pc_data !== case_pc[c][w])) begin
        errors++;
        if (first_bad < 0) first_bad = w;
      end
      if (w < words && w < (1 << case_n_log2[c]) / PeNum && rd.node_data !== case_node[c][w]) begin
        node_errors++;
        if (node_first_bad < 0) node_first_bad = w;
      end
      gap = max_gap > 0 && w < words ? $urandom(gap_seed) % (max_gap + 1) : 0;
      repeat (gap) @(negedge clk);
      gap_seed += 1;
    end
  endtask

  task automatic read_pi(int c, int entries, int max_gap, output int errors, output int first_bad);
    int gap;
    errors = 0;
    first_bad = -1;
    for (int j = 0; j <= entries; j++) begin
      rd.pi_en   = j < entries;
      rd.pi_addr = k_t'(j);
      @(negedge clk);
      rd.pi_en = 1'b0;
      if (j < entries && rd.pi_data !== k_t'(case_pi[c][j])) begin
        errors++;
        if (first_bad < 0) first_bad = j;
      end
      gap = max_gap > 0 && j < entries ? $urandom(gap_seed + 7) % (max_gap + 1) : 0;
      repeat (gap) @(negedge clk);
      gap_seed += 3;
    end
  endtask

  task automatic check_reads(int c, int entry, int words, int entries, int max_gap);
    string name;
    int errors;
    int first_bad;
    int node_errors;
    int node_first_bad;
    int pi_errors;
    int pi_first_bad;
    name = $sformatf("%s entry %0d", case_name(c), entry);
    // The decoder presents its entry at least one cycle before the first read
    rd.entry = CacheIdxWidth'(entry);
    @(negedge clk);
    fork
      read_frozen(c, words, max_gap, errors, first_bad, node_errors, node_first_bad);
      read_pi(c, entries, max_gap, pi_errors, pi_first_bad);
    join
    check(errors == 0, $sformatf("%s: %0d map words wrong, first %0d", name, errors, first_bad));
    check(node_errors == 0, $sformatf(
          "%s: %0d node words wrong, first %0d", name, node_errors, node_first_bad));
    check(pi_errors == 0, $sformatf(
          "%s: %0d Pi entries wrong, first %0d", name, pi_errors, pi_first_bad));
  endtask

  // The whole frozen map and the K interleaver entries, one read per cycle
  task automatic check_entry(int c, int entry);
    check_reads(c, entry, FrozenWords, case_k[c], 0);
  endtask

  task automatic check_cached();
    for (int i = 0; i < CacheEntries; i++) begin
      if (model_valid[i]) check_entry(model_case[i], i);
    end
  endtask

  task automatic expect_quiet(int unsigned cycles, string what);
    bit seen;
    seen = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      seen |= job.cons_done;
    end
    check(!seen, $sformatf("%s: unexpected done", what));
  endtask

  // TESTS
  task automatic test_sweep();
    int entry;
    int unsigned cycles;
    $display("sweep: every valid DCI (A, AL) and every UCI (A, E) case, miss then hit");
    for (int c = 0; c < case_count; c++) begin
      // The scheduler takes N and the mode from the package, so it must agree with the model
      if (case_uci[c]) begin
        rm_param_t rm;
        rm = rm_params_nmax(k_t'(case_k[c]), e_t'(case_e[c]), 1'b1);
        check(int'(rm.n_log2) == case_n_log2[c] && int'(rm.mode) == case_mode[c], $sformatf(
              "%s: package gives n %0d mode %0d", case_name(c), rm.n_log2, rm.mode));
      end
      request(c, entry, cycles);
      if (entry < 0) continue;
      check_entry(c, entry);
      request(c, entry, cycles);
    end
  endtask

  task automatic test_boundaries();
    int entry;
    int unsigned cycles;
    int picks[8];
    picks = '{
        find_case(12, 0),
        find_case(23, 0),
        find_case(24, 0),
        find_case(84, 0),
        find_case(70, 1),
        find_case(71, 1),
        find_case(140, 1),
        find_case(140, 4)
    };
    $display("boundaries: smallest and largest K, puncture and shorten edges");
    model_invalidate();
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    foreach (picks[i]) begin
      request(picks[i], entry, cycles);
      if (entry < 0) continue;
      $display("  %s N %0d mode %0d: built in %0d cycles", case_name(picks[i]),
               1 << case_n_log2[picks[i]], case_mode[picks[i]], cycles);
      check_entry(picks[i], entry);
    end
  endtask

  // UCI edges, then DCI and UCI jobs of equal K and E, which must use separate entries
  task automatic test_uci();
    int entry;
    int unsigned cycles;
    int picks[14];
    int pairs[2][2];
    int pair_entry[2];
    picks = '{
        find_uci(12, 207),
        find_uci(12, 208),
        find_uci(19, 214),
        find_uci(19, 215),
        find_uci(15, 47),
        find_uci(15, 48),
        find_uci(12, 21),
        find_uci(20, 31),
        find_uci(20, 8192),
        find_uci(140, 151),
        find_uci(140, 576),
        find_uci(64, 512),
        find_uci(64, 511),
        find_uci(30, 864)
    };
    pairs = '{'{find_case(127, 2), find_uci(140, 432)}, '{find_case(12, 0), find_uci(25, 108)}};
    $display("uci: weight-bit and mode edges, link direction in the key");
    reset_dut();
    foreach (picks[i]) begin
      request(picks[i], entry, cycles);
      if (entry < 0) continue;
      $display("  %s N %0d mode %0d: built in %0d cycles", case_name(picks[i]),
               1 << case_n_log2[picks[i]], case_mode[picks[i]], cycles);
      check_entry(picks[i], entry);
    end

    foreach (pairs[p]) begin
      int dci;
      int uci;
      dci = pairs[p][0];
      uci = pairs[p][1];
      check(case_k[dci] == case_k[uci] && case_e[dci] == case_e[uci], "pair of unequal K or E");
      model_invalidate();
      invalidate = 1'b1;
      @(negedge clk);
      invalidate = 1'b0;
      for (int side = 0; side < 2; side++) begin
        request(pairs[p][side], entry, cycles);
        check(cycles > HitCycles, {case_name(pairs[p][side]), ": hit on the other link"});
        pair_entry[side] = entry;
      end
      check(pair_entry[0] != pair_entry[1], $sformatf("pair shares entry %0d", pair_entry[0]));
      for (int side = 1; side >= 0; side--) begin
        request(pairs[p][side], entry, cycles);
        check(entry == pair_entry[side], $sformatf(
              "%s: hit in %0d, built in %0d", case_name(pairs[p][side]), entry, pair_entry[side]));
        if (entry >= 0) check_entry(pairs[p][side], entry);
      end
    end
  endtask

  task automatic test_locks();
    int entry;
    int unsigned cycles;
    int unsigned accept_cycle;
    int keys[6];
    int locked_entry;
    keys = '{
        find_case(40, 2),
        find_case(41, 2),
        find_case(100, 3),
        find_case(60, 4),
        find_case(20, 1),
        find_case(30, 0)
    };
    $display("locks: eviction order, reads during a build, every entry locked");
    reset_dut();
    for (int i = 0; i < 4; i++) request(keys[i], entry, cycles);
    request(keys[0], entry, cycles);

    // Oldest two locked, the next miss must take an unlocked entry
    set_locks(4'b0110);
    request(keys[4], entry, cycles);
    check(entry != 1 && entry != 2, $sformatf("locked entry %0d rebuilt", entry));

    // Locked entry read while another entry builds
    locked_entry = 1;
    fork
      request(keys[5], entry, cycles);
      check_entry(model_case[locked_entry], locked_entry);
    join
    check_cached();

    // Every entry locked: the miss waits until one is released
    set_locks(4'b1111);
    offer(keys[0], accept_cycle);
    expect_quiet(60, "every entry locked");
    check(job.cons_busy, "busy low while waiting for a free entry");
    set_locks(4'b1011);
    wait_done(accept_cycle, entry, cycles);
    check(entry == 2, $sformatf("released entry 2, construction used %0d", entry));
    if (entry >= 0) begin
      model_touch(entry, keys[0]);
      check_entry(keys[0], entry);
    end
    set_locks('0);
    check_cached();
  endtask

  task automatic test_invalidate();
    int entry;
    int unsigned cycles;
    int unsigned accept_cycle;
    int keys[4];
    keys = '{find_case(12, 4), find_case(13, 4), find_case(90, 2), find_case(91, 2)};
    $display("invalidate: locked entries survive, during a build, during a lookup");
    reset_dut();
    foreach (keys[i]) request(keys[i], entry, cycles);

    set_locks(4'b1001);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    model_invalidate();
    foreach (keys[i]) request(keys[i], entry, cycles);
    check_cached();
    set_locks('0);

    // During a build the entry under construction is kept
    offer(find_case(50, 3), accept_cycle);
    repeat (10) @(negedge clk);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    model_invalidate();
    wait_done(accept_cycle, entry, cycles);
    check(entry >= 0, "no done after an invalidate during a build");
    if (entry >= 0) begin
      model_touch(entry, find_case(50, 3));
      request(find_case(50, 3), entry, cycles);
      check_entry(find_case(50, 3), entry);
    end

    // In the lookup cycle the hit is dropped and the key is rebuilt
    offer(find_case(50, 3), accept_cycle);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    model_invalidate();
    wait_done(accept_cycle, entry, cycles);
    check(entry == 0 && cycles > HitCycles, $sformatf(
          "invalidate in lookup: entry %0d after %0d cycles", entry, cycles));
    if (entry >= 0) begin
      model_touch(entry, find_case(50, 3));
      check_entry(find_case(50, 3), entry);
    end
  endtask

  task automatic test_cancel();
    int entry;
    int unsigned cycles;
    int unsigned accept_cycle;
    int keep;
    $display("cancel: during a hit lookup, a miss lookup and builds");
    reset_dut();
    keep = find_case(64, 3);
    request(keep, entry, cycles);

    // Lookup cycle of a hit: nothing changes
    offer(keep, accept_cycle);
    job.cancel = 1'b1;
    @(negedge clk);
    job.cancel = 1'b0;
    expect_quiet(20, "cancel in a hit lookup");
    request(keep, entry, cycles);

    // Lookup cycle of a miss: no entry is touched
    offer(find_case(65, 3), accept_cycle);
    job.cancel = 1'b1;
    @(negedge clk);
    job.cancel = 1'b0;
    expect_quiet(20, "cancel in a miss lookup");
    request(keep, entry, cycles);

    // Builds abandoned at several points, up to the cycle in which the build finishes
    for (int delay = 1; delay <= 46; delay += (delay < 38 ? 6 : 1)) begin
      int c;
      int victim;
      bit finished;
      c = find_case(66 + delay % 8, 2);
      if (model_hit(c) >= 0) c = find_case(66 + delay % 8, 3);
      victim   = model_victim();
      finished = 1'b0;
      offer(c, accept_cycle);
      repeat (delay - 1) begin
        @(negedge clk);
        finished |= job.cons_done;
      end
      job.cancel = 1'b1;
      finished |= job.cons_done;
      @(negedge clk);
      job.cancel = 1'b0;
      if (finished) begin
        model_touch(victim, c);
        $display("  cancel %0d cycles after the accept comes after the done", delay);
      end else begin
        model_valid[victim] = 1'b0;
        expect_quiet(60, $sformatf("cancel %0d cycles after the accept", delay));
      end
      check(!job.cons_busy, "busy after cancel");
      request(c, entry, cycles);
      if (entry >= 0) check_entry(c, entry);
    end
    check_cached();
  endtask

  // A job held through reset is taken only from the second cycle after it, and a job offered
  // under a cancel is not taken at all
  task automatic test_refusals();
    int c;
    int entry;
    int unsigned cycles;
    int unsigned accept_cycle;
    $display("refusals: a job offered in reset, right after it and under a cancel");
    c = find_case(40, 2);
    rst_n = 1'b0;
    job.job = job_of(c);
    job.cons_valid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(!job.cons_ready && !job.cons_busy, "ready or busy in reset");
    end
    rst_n = 1'b1;
    model_reset();
    #1;
    check(!job.cons_ready, "ready in the first cycle after reset");
    @(negedge clk);
    check(!job.cons_busy, "job taken in the first cycle after reset");
    check(job.cons_ready, "not ready in the second cycle after reset");
    accept_cycle = cycle;
    @(negedge clk);
    job.cons_valid = 1'b0;
    check(job.cons_busy, "job not taken in the second cycle after reset");
    wait_done(accept_cycle, entry, cycles);
    check(entry == 0 && cycles > HitCycles, $sformatf(
          "job taken after reset: entry %0d after %0d cycles", entry, cycles));
    if (entry >= 0) begin
      model_touch(entry, c);
      check_entry(c, entry);
    end

    // The idle unit stays ready under the cancel
    job.job = job_of(c);
    job.cons_valid = 1'b1;
    job.cancel = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(job.cons_ready && !job.cons_busy && !job.cons_done, "job taken under a cancel");
    end
    job.cancel = 1'b0;
    accept_cycle = cycle;
    @(negedge clk);
    job.cons_valid = 1'b0;
    check(job.cons_busy, "job not taken after the cancel");
    wait_done(accept_cycle, entry, cycles);
    check(entry == 0 && cycles == HitCycles, $sformatf(
          "job taken after the cancel: entry %0d after %0d cycles", entry, cycles));
  endtask

  // Reads with idle cycles between them, and decodes abandoned part way and restarted on
  // another entry, as after an abort
  task automatic test_reads();
    int entry;
    int unsigned cycles;
    int keys[4];
    keys = '{find_case(33, 0), find_case(77, 2), find_case(140, 4), find_case(20, 3)};
    $display("reads: spaced reads, restarts part way, entry changes");
    reset_dut();
    foreach (keys[i]) request(keys[i], entry, cycles);
    for (int round = 0; round < 40; round++) begin
      int first;
      int second;
      int words;
      int entries;
      first   = $urandom(gap_seed + round) % CacheEntries;
      second  = $urandom(gap_seed + 2 * round + 1) % CacheEntries;
      words   = 1 + $urandom(gap_seed) % FrozenWords;
      entries = 1 + $urandom(gap_seed + 5) % case_k[model_case[first]];
      check_reads(model_case[first], first, words, entries, 3);
      check_reads(model_case[second], second, FrozenWords, case_k[model_case[second]], round % 4);
    end
  endtask

  task automatic test_soak();
    int entry;
    int unsigned cycles;
    int unsigned accept_cycle;
    int pool[10];
    int unsigned seed_state;
    seed_state = Seed;
    $display("soak: %0d random requests with locks, invalidates and cancels", SoakOps);
    reset_dut();
    foreach (pool[i]) pool[i] = $urandom(seed_state + i) % case_count;
    pool[9] = pool[0];
    void'($urandom(Seed));
    for (int op = 0; op < SoakOps; op++) begin
      int c;
      int roll;
      logic [CacheEntries-1:0] new_lock;
      c = pool[$urandom%10];
      roll = $urandom % 100;

      // At most two entries held, as with one job decoding and one prepared
      new_lock = '0;
      for (int i = 0; i < 2; i++) begin
        int pick;
        pick = $urandom % CacheEntries;
        if ($urandom % 2 == 0 && model_valid[pick]) new_lock[pick] = 1'b1;
      end
      set_locks(new_lock);

      if (roll < 5) begin
        invalidate = 1'b1;
        @(negedge clk);
        invalidate = 1'b0;
        model_invalidate();
      end else if (roll < 10 && model_hit(c) < 0) begin
        int victim;
        int unsigned delay;

        // A cancel in the lookup cycle leaves the cache as it was
        victim = model_victim();
        delay  = $urandom % 40;
        offer(c, accept_cycle);
        repeat (delay) @(negedge clk);
        job.cancel = 1'b1;
        @(negedge clk);
        job.cancel = 1'b0;
        if (delay > 0) model_valid[victim] = 1'b0;
        expect_quiet(2, "cancel during soak");
      end else begin
        request(c, entry, cycles);
        if (entry >= 0 && roll < 40) check_entry(c, entry);
      end
    end
    set_locks('0);
    check_cached();
  endtask

  initial begin
    load_vectors();
    reset_dut();
    test_sweep();
    test_boundaries();
    test_uci();
    test_locks();
    test_invalidate();
    test_cancel();
    test_refusals();
    test_reads();
    test_soak();
    if (build_count != 0) begin
      $display("build cycles from accept to done: min %0d, mean %0d, max %0d over %0d builds",
               build_min, int'(build_sum / 64'(build_count)), build_max, build_count);
    end
    if (uci_build_count != 0) begin
      $display("UCI builds: min %0d, max %0d over %0d builds, max %0d with PC bits", uci_build_min,
               uci_build_max, uci_build_count, pc_build_max);
    end
    summary();
  end

endmodule
