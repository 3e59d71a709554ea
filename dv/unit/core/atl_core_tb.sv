module atl_core_tb
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
);

  localparam int unsigned DecodeLimit = 20000;  // watchdog, cycles per decode
  localparam int unsigned MaxSteps = 512;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  atl_dec_if dec ();
  atl_chan_rd_if chan ();
  atl_cons_rd_if cons_frozen ();
  atl_cons_rd_if cons_pi ();
  atl_pwr_if pwr ();

  atl_core #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec        (dec),
      .chan       (chan),
      .cons_frozen(cons_frozen),
      .cons_pi    (cons_pi),
      .pwr        (pwr)
  );

  // CASE UNDER TEST
  int case_id;
  int n_log2;
  int a_bits;
  int k_bits;
  int list_size;
  int et;
  int rnti_mask;
  int rnti[RntiNum];
  int uci;  // UCI CRC rule and PC leaves
  llr_t chan_llr[NMax];
  logic [NMax-1:0] frozen_map;
  logic [NMax-1:0] pc_map;
  node_word_t node_map[NMax/PeNum];
  int pi_seq[KMax];
  int step_count;

  typedef struct {
    int index;
    int is_fork;  // 0 for a metric step
    int leaf;  // first leaf of the leaf or node
    int level;  // log2 of its size
    int live;
    int parent[LMax];
    int bits;
    int pm[LMax];
    int offset;
  } step_rec_t;

  step_rec_t step_rec[MaxSteps];

  int exp_found;
  int exp_rnti_idx;
  logic [AMax-1:0] exp_payload;
  int exp_metric;
  int exp_esc_valid;
  int exp_esc_metric;

  // MEMORY MODELS
  // The channel memory, frozen map, node classes and interleaver answer one cycle after the
  // address, like the rate-recovery and construction units.
  llr_t chan_mem[2][NMax];
  int read_errors;

  always_ff @(posedge clk) begin
    if (chan.en) begin
      for (int i = 0; i < PeNum; i++) begin
        chan.data_a[i] <= chan_mem[chan.half][int'(chan.addr_a)*PeNum+i];
        chan.data_b[i] <= chan_mem[chan.half][int'(chan.addr_b)*PeNum+i];
      end
    end else begin
      chan.data_a <= 'x;
      chan.data_b <= 'x;
    end
    if (cons_frozen.frozen_en) begin
      for (int i = 0; i < PeNum; i++) begin
        cons_frozen.frozen_data[i] <= frozen_map[int'(cons_frozen.frozen_addr)*PeNum+i];
        cons_frozen.pc_data[i] <= pc_map[int'(cons_frozen.frozen_addr)*PeNum+i];
      end
      cons_frozen.node_data <= node_map[int'(cons_frozen.frozen_addr)];
    end
    if (cons_pi.pi_en) cons_pi.pi_data <= k_t'(pi_seq[int'(cons_pi.pi_addr)]);
  end

  // Reads must stay inside the code and name the job's cache entry
  always @(posedge clk) begin
    if (rst_n && chan.en && (chan.half != dec.chan_half ||
        int'(chan.addr_a) >= (1 << n_log2) / PeNum || int'(chan.addr_b) >= (1 << n_log2) / PeNum))
    begin
      $display("ERROR case %0d: channel read half %0d addr %0d %0d outside N = %0d", case_id,
               chan.half, chan.addr_a, chan.addr_b, 1 << n_log2);
      read_errors++;
    end
    if (rst_n && cons_frozen.frozen_en && (cons_frozen.entry != dec.cons_entry ||
        int'(cons_frozen.frozen_addr) >= (1 << n_log2) / PeNum)) begin
      $display("ERROR case %0d: frozen read entry %0d addr %0d", case_id, cons_frozen.entry,
               cons_frozen.frozen_addr);
      read_errors++;
    end
    if (rst_n && cons_pi.pi_en && int'(cons_pi.pi_addr) >= KMax) begin
      $display("ERROR case %0d: interleaver read addr %0d", case_id, cons_pi.pi_addr);
      read_errors++;
    end
  end

  // POWER MODEL
  // Slot 0 gets its clock two cycles late, so the core must wait for it. The other slots
  // follow the live register in the same cycle, as in the power unit.
  logic [1:0] enable_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) enable_delay <= '0;
    else enable_delay <= {enable_delay[0], pwr.core_busy};
  end

  assign pwr.path_en = pwr.core_busy && enable_delay[1] ? pwr.core_live | LMax'(1) : '0;

  // SURVIVOR MAP MONITOR
  // Every step gives one map, a metric step the identity map.
  int map_count;
  int map_errors;
  bit compare_maps;
  longint unsigned step_cycle;
  int fork_count;
  int fork_sum;
  int fork_max;
  int fork_max_all[3];

  always @(posedge clk) begin
    if (rst_n && dut.leaf_bus.valid) step_cycle = cycle;
    if (rst_n && dut.surv_bus.valid && compare_maps) begin
      if (dut.surv_bus.info) begin
        fork_count++;
        fork_sum += int'(cycle - step_cycle);
        if (int'(cycle - step_cycle) > fork_max) fork_max = int'(cycle - step_cycle);
      end
      if (map_count >= step_count) begin
        if (map_errors < 4) begin
          $display("ERROR case %0d: map %0d beyond the %0d expected steps", case_id, map_count,
                   step_count);
        end
        map_errors++;
      end else begin
        check_map(step_rec[map_count]);
      end
      map_count++;
    end
  end

  task automatic check_map(step_rec_t rec);
    bit bad;
    bad = 0;
    if (int'(dut.surv_bus.info) != rec.is_fork) bad = 1;
    if (int'(dut.surv_bus.live) != rec.live) bad = 1;
    if (int'(dut.metric_bus.offset) != rec.offset) bad = 1;
    for (int s = 0; s < LMax; s++) begin
      if (rec.live[s]) begin
        if (int'(dut.surv_bus.parent[s]) != rec.parent[s]) bad = 1;
        if (dut.surv_bus.bits[s] != rec.bits[s]) bad = 1;
        if (int'(dut.metric_bus.pm[s]) != rec.pm[s]) bad = 1;
        if (!dut.metric_bus.live[s]) bad = 1;
      end
    end
    if (bad) begin
      if (map_errors < 4) begin
        $display(
            "ERROR case %0d step %0d (node at leaf %0d of %0d leaves): expected fork %0d live %02x bits %02x offset %0d",
            case_id, rec.index, rec.leaf, 1 << rec.level, rec.is_fork, rec.live, rec.bits,
            rec.offset);
        $display("  expected parent %p pm %p", rec.parent, rec.pm);
        $display("  seen     info %0d live %02x bits %02x offset %0d parent %p pm %p",
                 dut.surv_bus.info, dut.surv_bus.live, dut.surv_bus.bits, dut.metric_bus.offset,
                 dut.surv_bus.parent, dut.metric_bus.pm);
      end
      map_errors++;
    end
  endtask

  // DONE MONITOR AND WATCHDOG
  int passed;
  int failed;
  int done_count;
  int quiet_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && dec.done) done_count++;
    quiet_cycles = (dec.start || dec.done) ? 0 : quiet_cycles + 1;
    if (quiet_cycles > 2 * DecodeLimit) begin
      $display("ERROR: no decode started or finished for %0d cycles", quiet_cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // COVER POINTS
  // Every node the walk stops on, by class and size, and every decode by list size and
  // outcome. A decode with early termination on that sees every path fail stops there.
  typedef enum int {
    DECODE_FOUND,
    DECODE_NOT_FOUND,
    DECODE_EARLY_STOP,
    DECODE_ABORTED
  } decode_outcome_e;

  // Node key: class times 8 plus log2 of the size
  covergroup cg_node with function sample (int node_key);
    cp_node: coverpoint node_key {
      bins leaf_frozen = {NODE_RATE0 * 8};
      bins leaf_info = {NODE_RATE1 * 8};
      bins rate0_2 = {NODE_RATE0 * 8 + 1};
      bins rate0_4 = {NODE_RATE0 * 8 + 2};
      bins rate0_8 = {NODE_RATE0 * 8 + 3};
      bins rate0_16 = {NODE_RATE0 * 8 + 4};
      bins rate1_2 = {NODE_RATE1 * 8 + 1};
      bins rate1_4 = {NODE_RATE1 * 8 + 2};
      bins rate1_8 = {NODE_RATE1 * 8 + 3};
      bins rate1_16 = {NODE_RATE1 * 8 + 4};
      bins rep_2 = {NODE_REP * 8 + 1};
      bins rep_4 = {NODE_REP * 8 + 2};
      bins rep_8 = {NODE_REP * 8 + 3};
      bins rep_16 = {NODE_REP * 8 + 4};
      bins spc_2 = {NODE_SPC * 8 + 1};
      bins spc_4 = {NODE_SPC * 8 + 2};
      bins spc_8 = {NODE_SPC * 8 + 3};
      bins spc_16 = {NODE_SPC * 8 + 4};
    }
  endgroup

  covergroup cg_decode with function sample (int list_size_seen, decode_outcome_e outcome);
    cp_list: coverpoint list_size_seen {
      bins l2 = {2};
      bins l4 = {4};
      bins l8 = {8};
    }
    cp_outcome: coverpoint outcome {
      bins found = {DECODE_FOUND};
      bins not_found = {DECODE_NOT_FOUND};
      bins early_stop = {DECODE_EARLY_STOP};
      bins aborted = {DECODE_ABORTED};
    }
    x_list_outcome: cross cp_list, cp_outcome;
  endgroup

  // PC leaves of UCI decodes: all of them, those right after an information leaf, and the
  // cycles in which one waited for a CRC commit before its step
  int uci_cases;
  int pc_leaves;
  int pc_after_info;
  int pc_waits;

  always @(posedge clk) begin
    if (rst_n && dut.u_sc.capture && dut.u_sc.capture_pc) begin
      pc_leaves++;
      if (dut.u_sc.walk_leaf != 0 && !frozen_map[dut.u_sc.walk_leaf-1]) pc_after_info++;
    end
    if (rst_n && dut.u_sc.u_node.pc_wait && !dut.u_sc.pc_ready) pc_waits++;
  end

  cg_node node_cover = new();
  cg_decode decode_cover = new();
  int cover_list_size;
  bit cover_et_stop;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sc.capture) node_cover.sample(int'(dut.u_sc.capture_class) * 8 + int'(dut.u_sc.child_of_op));
      if (dec.start) begin
        cover_list_size = lsize_value(dec.lsize);
        cover_et_stop = 0;
      end
      if (dut.u_sc.et_enable && dut.crc_bus.fail_all) cover_et_stop = 1;
      if (dec.done) begin
        decode_cover.sample(cover_list_size, dec.result.aborted ? DECODE_ABORTED :
                            cover_et_stop ? DECODE_EARLY_STOP :
                            dec.result.found ? DECODE_FOUND : DECODE_NOT_FOUND);
      end
    end
  end

  // DECODE DRIVER
  task automatic start_decode(logic half);
    lsize_e code;
    case (list_size)
      2: code = LSIZE_2;
      4: code = LSIZE_4;
      default: code = LSIZE_8;
    endcase
    @(negedge clk);
    while (!dec.ready) @(negedge clk);
    dec.n_log2 = NLog2Width'(n_log2);
    dec.a = a_t'(a_bits);
    dec.k = k_t'(k_bits);
    dec.lsize = code;
    dec.chan_half = half;
    dec.cons_entry = CacheIdxWidth'($urandom_range(3));
    for (int r = 0; r < RntiNum; r++) dec.rnti[r] = rnti_t'(rnti[r]);
    dec.rnti_mask = rnti_mask_t'(rnti_mask);
    dec.et_enable = et[0];
    dec.uci = uci[0];
    dec.start = 1'b1;
    @(negedge clk);
    dec.start = 1'b0;
  endtask

  // Returns the cycles from start to done, or -1 on a timeout
  task automatic wait_done(output int cycles);
    cycles = 0;
    while (!dec.done) begin
      @(posedge clk);
      #0;
      cycles++;
      if (cycles > DecodeLimit) begin
        cycles = -1;
        return;
      end
    end
  endtask

  // ONE CASE
  int aborts;
  int decode_max[3];

  task automatic run_case(bit with_abort);
    int cycles;
    int errors;
    logic half;
    dec_result_t result;

    errors = 0;
    half   = 1'($urandom_range(1));
    for (int i = 0; i < NMax; i++) begin
      chan_mem[half][i]  = i < (1 << n_log2) ? chan_llr[i] : llr_t'($urandom);
      chan_mem[!half][i] = llr_t'($urandom);
    end
    map_count = 0;
    map_errors = 0;
    fork_count = 0;
    fork_sum = 0;
    fork_max = 0;
    read_errors = 0;
    done_count = 0;
    compare_maps = 1;

    if (uci != 0) uci_cases++;
    start_decode(half);
    wait_done(cycles);
    result = dec.result;
    if (cycles < 0) begin
      $display("ERROR case %0d: no done within %0d cycles", case_id, DecodeLimit);
      errors++;
      failed++;
      reset_dut();
      return;
    end
    repeat (3) @(posedge clk);
    #0;

    if (done_count != 1) begin
      $display("ERROR case %0d: %0d done pulses", case_id, done_count);
      errors++;
    end
    if (map_count != step_count) begin
      $display("ERROR case %0d: %0d maps, expected %0d", case_id, map_count, step_count);
      errors++;
    end
    errors += map_errors + read_errors;

    if (int'(result.found) != exp_found || int'(result.rnti_idx) != exp_rnti_idx ||
        result.payload != exp_payload || int'(result.metric) != exp_metric ||
        int'(result.esc_valid) != exp_esc_valid || int'(result.esc_metric) != exp_esc_metric ||
        result.aborted || result.cycles != '0) begin
      $display("ERROR case %0d: result expected found %0d rnti %0d metric %0d esc %0d/%0d",
               case_id, exp_found, exp_rnti_idx, exp_metric, exp_esc_valid, exp_esc_metric);
      $display("  seen found %0d rnti %0d metric %0d esc %0d/%0d aborted %0d cycles %0d",
               result.found, result.rnti_idx, result.metric, result.esc_valid, result.esc_metric,
               result.aborted, result.cycles);
      if (result.payload != exp_payload) begin
        $display("  payload expected %035h seen %035h", exp_payload, result.payload);
      end
      errors++;
    end

    $display(
        "case %0d n %0d a %0d L %0d et %0d: decode %0d cycles, %0d steps, %0d forks of max %0d mean %0.2f cycles, %s",
        case_id, n_log2, a_bits, list_size, et, cycles, step_count, fork_count, fork_max,
        fork_count > 0 ? real'(fork_sum) / fork_count : 0.0, errors > 0 ? "FAILED" : "ok");
    if (n_log2 == 9 && cycles > decode_max[list_size/4]) decode_max[list_size/4] = cycles;
    if (fork_max > fork_max_all[list_size/4]) fork_max_all[list_size/4] = fork_max;

    // The same job aborted part way must report aborted and leave the core ready
    if (with_abort && errors == 0) begin
      int stop_at;
      stop_at = $urandom_range(cycles - 5, 1);
      map_count = 0;
      done_count = 0;
      start_decode(half);
      repeat (stop_at) @(posedge clk);
      @(negedge clk);
      dec.abort = 1'b1;
      wait_done(cycles);
      result = dec.result;
      @(negedge clk);
      dec.abort = 1'b0;
      repeat (3) @(posedge clk);
      #0;
      aborts++;
      if (cycles < 0 || cycles > 40 || !result.aborted || done_count != 1 || map_errors != 0 ||
          read_errors != 0) begin
        $display(
            "ERROR case %0d: abort after %0d cycles gave done after %0d, aborted %0d, %0d done pulses, %0d map errors",
            case_id, stop_at, cycles, result.aborted, done_count, map_errors);
        errors++;
        if (cycles < 0) reset_dut();
      end
    end

    if (errors == 0) passed++;
    else failed++;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // VECTOR FILE
  task automatic read_line_rest(int fd);
    string rest;
    if ($fgets(rest, fd) == 0) return;
  endtask

  initial begin
    string path;
    string token;
    string frozen_text;
    int fd;
    int abort_every;
    int case_number;

    rst_n = 1'b0;
    dec.start = 1'b0;
    dec.abort = 1'b0;
    dec.n_log2 = '0;
    dec.a = '0;
    dec.k = '0;
    dec.lsize = LSIZE_8;
    dec.chan_half = 1'b0;
    dec.cons_entry = '0;
    dec.rnti = '0;
    dec.rnti_mask = '0;
    dec.et_enable = 1'b0;
    dec.pbch = 1'b0;
    dec.uci = 1'b0;
    compare_maps = 0;
    passed = 0;
    failed = 0;
    aborts = 0;
    uci_cases = 0;
    pc_leaves = 0;
    pc_after_info = 0;
    pc_waits = 0;
    case_number = 0;
    decode_max = '{default: 0};
    fork_max_all = '{default: 0};

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("ERROR: no +vectors=FILE");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    if (!$value$plusargs("abort_every=%d", abort_every)) abort_every = 7;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1);
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.substr(0, 0) == "#") begin
        read_line_rest(fd);
      end else if (token == "case") begin
        void'($fscanf(fd, "%d", case_id));
        step_count = 0;
        uci = 0;
        pc_map = '0;
      end else if (token == "job") begin
        void'($fscanf(fd, "%d %d %d %d %d %h", n_log2, a_bits, k_bits, list_size, et, rnti_mask));
        for (int r = 0; r < RntiNum; r++) void'($fscanf(fd, "%h", rnti[r]));
      end else if (token == "chan") begin
        for (int i = 0; i < (1 << n_log2); i++) begin
          int value;
          void'($fscanf(fd, "%d", value));
          chan_llr[i] = llr_t'(value);
        end
      end else if (token == "frozen") begin
        void'($fscanf(fd, "%s", frozen_text));
        frozen_map = '1;
        for (int i = 0; i < frozen_text.len(); i++) frozen_map[i] = frozen_text[i] == "1";
      end else if (token == "uci") begin
        void'($fscanf(fd, "%d", uci));
      end else if (token == "pc") begin
        void'($fscanf(fd, "%s", frozen_text));
        for (int i = 0; i < frozen_text.len(); i++) pc_map[i] = frozen_text[i] == "1";
      end else if (token == "nodes") begin
        for (int g = 0; g < (1 << n_log2) / PeNum; g++) begin
          logic [$bits(node_word_t)-1:0] word;
          void'($fscanf(fd, "%h", word));
          node_map[g] = node_word_t'(word);
        end
      end else if (token == "pi") begin
        for (int j = 0; j < k_bits; j++) void'($fscanf(fd, "%d", pi_seq[j]));
      end else if (token == "step") begin
        step_rec_t rec;
        void'($fscanf(fd, "%d %d %d %d %h", rec.index, rec.is_fork, rec.leaf, rec.level, rec.live));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%d", rec.parent[s]));
        void'($fscanf(fd, "%h", rec.bits));
        for (int s = 0; s < LMax; s++) void'($fscanf(fd, "%d", rec.pm[s]));
        void'($fscanf(fd, "%d", rec.offset));
        if (step_count < MaxSteps) step_rec[step_count] = rec;
        step_count++;
      end else if (token == "result") begin
        void'($fscanf(
            fd,
            "%d %d %h %d %d %d",
            exp_found,
            exp_rnti_idx,
            exp_payload,
            exp_metric,
            exp_esc_valid,
            exp_esc_metric
        ));
      end else if (token == "end") begin
        if ((1 << n_log2) > N_MAX || list_size > L_MAX) begin
          $display("ERROR case %0d: N = %0d, L = %0d beyond this build", case_id, 1 << n_log2,
                   list_size);
          failed++;
        end else begin
          run_case(abort_every > 0 && case_number % abort_every == abort_every - 1);
        end
        case_number++;
      end else begin
        $display("ERROR: unknown token %s in %s", token, path);
        failed++;
        read_line_rest(fd);
      end
    end
    $fclose(fd);

    if (passed + failed == 0) begin
      $display("ERROR: no case in %s", path);
      failed++;
    end
    $display("largest fork latency, L = 2 / 4 / 8: %0d / %0d / %0d cycles", fork_max_all[0],
             fork_max_all[1], fork_max_all[2]);
    $display("largest decode at N = 512, L = 2 / 4 / 8: %0d / %0d / %0d cycles", decode_max[0],
             decode_max[1], decode_max[2]);
    $display("%0d decodes aborted part way", aborts);
    $display("%0d UCI decodes, %0d PC leaves, %0d after an information leaf, %0d wait cycles",
             uci_cases, pc_leaves, pc_after_info, pc_waits);
    if (uci_cases > 0 && (pc_leaves == 0 || pc_after_info == 0 || pc_waits == 0)) begin
      $display("ERROR: no PC leaf, none after an information leaf or none waiting");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule
