// Unit testbench of rate recovery against cases from gen_cases.py.
module tb_atl_rrec
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
);

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned JobTimeout = 4_000;
  localparam int unsigned Groups = N_MAX / PeNum;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  atl_job_if job ();
  atl_slot_if slot ();
  atl_llr_rd_if llr ();
  atl_chan_rd_if chan ();

  atl_rrec #(
      .N_MAX(N_MAX)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .slot (slot),
      .llr  (llr),
      .chan (chan)
  );

  `include "dv/unit/common/atl_tb_check.svh"

  // LLR STORE MODEL
  reg_word_t store[2][StoreWords];
  int reads = 0;
  int bad_reads = 0;

  always @(posedge clk) begin
    llr.rvalid <= rst_n && llr.req;
    if (llr.req) begin
      reads <= reads + 1;
      if (llr.addr >= StoreWords) bad_reads <= bad_reads + 1;
      llr.rdata <= store[llr.half][llr.addr];
    end
  end

  // CHANNEL MEMORY MODEL
  // Known contents of each half, -1000 where the design is free.
  int expected_chan[2][NMax];
  int known_groups[2] = '{0, 0};  // groups of the code last filled in each half
  int chan_errors = 0;
  logic background_en = 1'b0;
  logic background_half;

  task automatic forget_half(input logic half);
    for (int i = 0; i < NMax; i++) expected_chan[half][i] = -1000;
    known_groups[half] = 0;
  endtask

  task automatic check_group(input logic half, input int group, input llr_t data[PeNum],
                             input string what);
    for (int i = 0; i < PeNum; i++) begin
      int want;
      want = expected_chan[half][group*PeNum+i];
      if ((want != -1000) && (int'(data[i]) != want)) begin
        if (chan_errors < 10) begin
          $display("  %s: half %0d entry %0d is %0d, expected %0d", what, half, group * PeNum + i,
                   data[i], want);
        end
        chan_errors++;
      end
    end
  endtask

  // Rate recovery works on a job from its acceptance to rrec_done
  logic filling = 1'b0;
  int   done_pulses = 0;

  always @(posedge clk) begin
    if (!rst_n || job.cancel || job.rrec_done) filling <= 1'b0;
    else if (job.rrec_valid && job.rrec_ready) filling <= 1'b1;
    if (rst_n && job.rrec_done) done_pulses <= done_pulses + 1;
  end

  // HANDSHAKE CHECKS
  // Busy in every cycle with a job held up to its done, never with ready, no done without a
  // job, and neither ready nor busy in the first cycle after reset
  bit handshake_on = 1'b1;
  int handshake_errors = 0;
  string current_case = "";
  logic after_reset = 1'b0;  // reset at the last edge

  task automatic handshake_error(input string what);
    if (handshake_errors < 10) $display("  @%0d case %s: %s", cycle, current_case, what);
    handshake_errors++;
  endtask

  always @(posedge clk) begin
    after_reset <= !rst_n;
    if (rst_n && handshake_on) begin
      if (job.rrec_busy && job.rrec_ready) handshake_error("busy and ready together");
      if (filling && !job.rrec_done && !job.rrec_busy) handshake_error("not busy with a job held");
      if (job.rrec_done && !filling) handshake_error("done with no job held");
      if (after_reset && (job.rrec_ready || job.rrec_busy)) begin
        handshake_error("ready or busy in the first cycle after reset");
      end
    end
  end

  // STORE READS AROUND A DROPPED JOB
  // A drop is classed by the last store request at or before the edge that takes the cancel
  // or the reset, zero to two cycles back or none (3), and by a read returning in that cycle.
  logic [1:0] recent_req = '0;  // requests at the last two edges, newest in bit 0
  int job_reads = 0;  // requests since the last acceptance
  bit dropped = 1'b0;  // from the drop to the next acceptance
  int late_reads = 0;  // requests after the edge that takes the cancel, or after reset
  int late_total = 0;
  int late_drops = 0;
  int drop_class[2][4] = '{default: 0};  // cancel and reset, by distance
  int drop_returning[2] = '{0, 0};
  string late_label = "";

  always @(posedge clk) begin
    recent_req <= {recent_req[0], llr.req};
    if (rst_n && job.rrec_valid && job.rrec_ready) begin
      job_reads <= 0;
      dropped   <= 1'b0;
    end else if (llr.req) job_reads <= job_reads + 1;
    if (dropped && rst_n && llr.req) late_reads <= late_reads + 1;
  end

  // Sampled at the falling edge that raises the cancel or the reset
  function automatic int read_distance();
    if (llr.req) return 0;
    if (recent_req[0]) return 1;
    if (recent_req[1]) return 2;
    return 3;
  endfunction

  function automatic string distance_text(input int distance, input bit returning = 0);
    string text;
    if (distance == 0) text = "a store request in that cycle";
    else if (distance < 3) text = $sformatf("the last store request %0d cycles before", distance);
    else text = "no store request within two cycles";
    if (returning) text = {text, ", a read returning"};
    return text;
  endfunction

  task automatic open_drop(input string label);
    dropped = 1'b1;
    late_reads = 0;
    late_label = label;
  endtask

  // Requests after the previous drop, counted once the next job is accepted. The dropped job
  // must issue none, because its half can be released by then.
  task automatic close_drop();
    if (late_label != "" && late_reads != 0) begin
      $display("FAIL case %s: %0d store requests after the drop", late_label, late_reads);
      failed++;
      late_total += late_reads;
      late_drops++;
    end
    late_label = "";
  endtask

  // Decoder reads of the half that is not being filled, one read a cycle. A sweep takes
  // every group of the half's code on port a and, at a random offset, on port b.
  bit swept_a[NMax/PeNum];
  bit swept_b[NMax/PeNum];

  task automatic clear_sweep();
    for (int g = 0; g < NMax / PeNum; g++) begin
      swept_a[g] = 1'b0;
      swept_b[g] = 1'b0;
    end
  endtask

  function automatic bit swept_in_full(input logic half);
    if (known_groups[half] == 0) return 0;
    for (int g = 0; g < known_groups[half]; g++) if (!swept_a[g] || !swept_b[g]) return 0;
    return 1;
  endfunction

  initial begin
    bit   reading = 0;
    bit   read_filling;
    logic read_half;
    int   read_a;
    int   read_b;
    int   step = 0;
    int   offset = 0;
    chan.en = 1'b0;
    chan.half = 1'b0;
    chan.addr_a = '0;
    chan.addr_b = '0;
    forever begin
      @(negedge clk);
      if (reading) begin
        llr_t data_a[PeNum];
        llr_t data_b[PeNum];
        for (int i = 0; i < PeNum; i++) begin
          data_a[i] = chan.data_a[i];
          data_b[i] = chan.data_b[i];
        end
        check_group(read_half, read_a, data_a, "background a");
        check_group(read_half, read_b, data_b, "background b");
        if (read_filling && filling) begin
          swept_a[read_a] = 1'b1;
          swept_b[read_b] = 1'b1;
        end
        chan.en = 1'b0;
        reading = 0;
      end
      if (background_en) begin
        int groups;
        groups = (known_groups[background_half] != 0) ? known_groups[background_half] : Groups;
        if (step >= groups) begin
          step   = 0;
          offset = $urandom_range(0, groups - 1);
        end
        read_half = background_half;
        read_a = step;
        read_b = (step + offset) % groups;
        read_filling = filling;
        chan.en = 1'b1;
        chan.half = read_half;
        chan.addr_a = 5'(read_a);
        chan.addr_b = 5'(read_b);
        reading = 1;
        step++;
      end
    end
  end

  // CASE FILE
  int fd;
  string token;

  typedef struct {
    int index;
    string name;
    coreset_t geo;
    logic half;
    int first_cce;
    int al_code;
    int a;
    int k;
    int e;
    int n_log2;
    int mode;
    longint c_init;
    bit missing;
    int cancel;
    bit pbch;
    int phase;
    int floor;
    int llr_sum;
    bit below;
    bit uci;
    int limit;  // preparation cycles, 0 for none
    int abandon;  // cancel after this many cycles, reset if negative, 0 for a clean job
    bit full_read;  // the other half must be read in full on both ports during the fill
    bit at_once;  // the next job comes in the first cycle that the interface allows
    int reset_edges;  // edges that a reset lasts
    int word_count;
    int address[StoreWords];
    int llrs[StoreWords][LlrsPerReg];
    int n;
    int d[NMax];
  } case_t;

  function automatic int read_int();
    int value;
    void'($fscanf(fd, "%d", value));
    return value;
  endfunction

  function automatic bit read_case(ref case_t c);
    int code;
    code = $fscanf(fd, "%s", token);
    while (code == 1 && token == "#") begin
      void'($fgets(token, fd));
      code = $fscanf(fd, "%s", token);
    end
    if (code != 1 || token == "end") return 0;
    c.index = read_int();
    void'($fgets(token, fd));
    c.name = "";
    void'($sscanf(token, "%s", c.name));
    void'($fscanf(fd, "%s", token));
    c.geo.store_base = cce_t'(read_int());
    c.geo.cce_count = 8'(read_int());
    c.geo.duration = 2'(read_int());
    c.geo.bundle = 3'(read_int());
    c.geo.interleaved = 1'(read_int());
    c.geo.r = 3'(read_int());
    c.geo.shift = 9'(read_int());
    void'($fscanf(fd, "%s", token));
    c.half = 1'(read_int());
    c.first_cce = read_int();
    c.al_code = read_int();
    c.a = read_int();
    c.k = read_int();
    c.e = read_int();
    c.n_log2 = read_int();
    c.mode = read_int();
    void'($fscanf(fd, "%d", c.c_init));
    c.missing = 1'(read_int());
    c.cancel  = read_int();
    void'($fscanf(fd, "%s", token));
    c.pbch = 1'(read_int());
    c.phase = read_int();
    c.floor = read_int();
    c.llr_sum = read_int();
    c.below = 1'(read_int());
    void'($fscanf(fd, "%s", token));
    c.uci   = 1'(read_int());
    c.limit = read_int();
    void'($fscanf(fd, "%s", token));
    c.abandon   = read_int();
    c.full_read = 1'(read_int());
    c.at_once = 1'(read_int());
    c.reset_edges = read_int();
    void'($fscanf(fd, "%s", token));
    c.word_count = read_int();
    for (int w = 0; w < c.word_count; w++) begin
      c.address[w] = read_int();
      for (int j = 0; j < LlrsPerReg; j++) c.llrs[w][j] = read_int();
    end
    void'($fscanf(fd, "%s", token));
    c.n = read_int();
    for (int i = 0; i < c.n; i++) c.d[i] = read_int();
    return 1;
  endfunction

  // ONE JOB
  // A PBCH job names its first store CCE and always takes eight, a UCI job takes ceil(E/108).
  function automatic int first_store_cce(ref case_t c);
    return (c.pbch || c.uci) ? c.first_cce : int'(c.geo.store_base) + c.first_cce;
  endfunction

  function automatic int cce_count(ref case_t c);
    if (c.uci) return (c.e + LlrsPerCce - 1) / LlrsPerCce;
    return c.pbch ? PbchCces : 1 << c.al_code;
  endfunction

  task automatic load_store(ref case_t c);
    int start;
    start = first_store_cce(c);
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < StoreWords; w++) begin
        store[h][w] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      llr.written[h] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    for (int w = 0; w < c.word_count; w++) begin
      reg_word_t word;
      for (int j = 0; j < LlrsPerReg; j++)
      word[j*ChLlrWidth+:ChLlrWidth] = ChLlrWidth'(c.llrs[w][j]);
      store[c.half][c.address[w]] = word;
    end
    for (int t = 0; t < cce_count(c); t++) llr.written[c.half][start+t] = 1'b1;
    if (c.missing) llr.written[c.half][start+$urandom_range(0, cce_count(c)-1)] = 1'b0;
  endtask

  task automatic drive_job(ref case_t c, input logic chan_half, input bit at_once = 0);
    job_t j;
    int   ctx;
    int   coreset;
    ctx = $urandom_range(0, 1);
    coreset = $urandom_range(0, CoresetNum - 1);
    for (int x = 0; x < CtxNum; x++) begin
      for (int y = 0; y < CoresetNum; y++) begin
        slot.ctx[x].coreset[y] = coreset_t'({$urandom(), $urandom()});
      end
    end
    slot.ctx[ctx].coreset[coreset] = c.geo;
    slot.ctx[ctx].pbch_floor = pbch_floor_t'(c.floor);
    slot.ctx[1-ctx].pbch_floor = pbch_floor_t'($urandom());

    j = job_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    j.ctx = 1'(ctx);
    j.half = c.half;
    j.chan_half = chan_half;
    j.coreset = CoresetWidth'(coreset);
    j.first_cce = cce_t'(c.first_cce);
    j.al = al_e'(c.al_code);
    j.a = a_t'(c.a);
    j.k = k_t'(c.k);
    j.e = e_t'(c.e);
    j.rm.n_log2 = NLog2Width'(c.n_log2);
    j.rm.mode = rm_mode_e'(c.mode);
    j.c_init = cinit_t'(c.c_init);
    j.pbch = c.pbch;
    j.uci = c.uci;

    // The phase of a DCI job and the CORESET and AL of a PBCH job stay random, unused.
    if (c.pbch) begin
      j.pbch_phase = 3'(c.phase);
      j.al = al_e'($urandom_range(0, AlNum - 1));
    end

    if (!at_once) repeat ($urandom_range(0, 3)) @(negedge clk);
    job.job = j;
    job.rrec_valid = 1'b1;

    // Ready is sampled a little after the falling edge, once everything has settled.
    #1;
    while (!job.rrec_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job.rrec_valid = 1'b0;
  endtask

  // Preparation cycles, from the edge that accepts the job to the one that samples rrec_done
  int unsigned accept_cycle = 0;
  int unsigned done_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && job.rrec_valid && job.rrec_ready) accept_cycle = cycle;
    if (rst_n && job.rrec_done) done_cycle = cycle;
  end

  task automatic wait_done(output bit done, output bit missing, output int llr_sum,
                           output bit below, output int cycles);
    done = 0;
    missing = 0;
    llr_sum = 0;
    below = 0;
    cycles = 0;
    while (cycles < JobTimeout) begin
      @(negedge clk);
      cycles++;
      if (job.rrec_done) begin
        done = 1;
        missing = job.rrec_llr_missing;
        llr_sum = int'(job.rrec_llr_sum);
        below = job.rrec_below_floor;
        break;
      end
    end
  endtask

  // Every group of the code on both ports, a upwards and b downwards
  task automatic read_back(ref case_t c, input logic half);
    int groups;
    groups = c.n / PeNum;
    for (int g = 0; g < groups; g++) begin
      llr_t data_a[PeNum];
      llr_t data_b[PeNum];
      @(negedge clk);
      chan.en = 1'b1;
      chan.half = half;
      chan.addr_a = 5'(g);
      chan.addr_b = 5'(groups - 1 - g);
      @(negedge clk);
      chan.en = 1'b0;
      for (int i = 0; i < PeNum; i++) begin
        data_a[i] = chan.data_a[i];
        data_b[i] = chan.data_b[i];
      end
      check_group(half, g, data_a, "read back a");
      check_group(half, groups - 1 - g, data_b, "read back b");
    end
  endtask

  // Class of a drop in the retry cases, which run the same job again
  task automatic note_drop(ref case_t c, input bit kind);
    int distance;
    string what;
    distance = read_distance();
    what = "cancel";
    if (kind) what = "reset";
    if (c.uci) begin
      drop_class[kind][distance]++;
      if (llr.rvalid) drop_returning[kind]++;
    end
    $display("  case %0d: %s after %0d cycles, %0d store reads before it, %s", c.index, what,
             kind ? -c.cancel : c.cancel, job_reads,
             distance_text(distance, llr.rvalid));
  endtask

  task automatic run_case(ref case_t c, input logic chan_half, input bit at_once = 0);
    int reads_before;
    int cycles;
    bit done;
    bit missing;
    int llr_sum;
    bit below;
    bit ok;
    rm_param_t rm;
    string label;

    label = (c.name == "") ? $sformatf("%0d", c.index) : $sformatf("%0d %s", c.index, c.name);
    current_case = label;

    // The package function that gives job.rm, checked on its own
    rm = rm_params_nmax(k_t'(c.k), e_t'(c.e), c.uci);
    if ((int'(rm.n_log2) != c.n_log2) || (int'(rm.mode) != c.mode)) begin
      $display(
          "FAIL case %0d rm_params: K %0d E %0d gives n %0d mode %0d, the model n %0d mode %0d",
          c.index, c.k, c.e, rm.n_log2, rm.mode, c.n_log2, c.mode);
      failed++;
    end else begin
      passed++;
    end

    ok = 1;

    load_store(c);
    chan_errors = 0;
    bad_reads = 0;
    reads_before = reads;

    // Abandoned preparation first, then the same job again into the same half
    if (c.cancel > 0) begin
      background_half = !chan_half;
      background_en   = 1'b1;
      drive_job(c, chan_half);
      repeat (c.cancel) @(negedge clk);
      note_drop(c, 0);
      job.cancel = 1'b1;
      @(negedge clk);
      job.cancel = 1'b0;
      open_drop(label);
      repeat (20) begin
        @(negedge clk);
        if (job.rrec_done) begin
          $display("  case %0d: done after cancel", c.index);
          ok = 0;
        end
      end
      background_en = 1'b0;
      reads_before  = reads;
    end

    // Reset during the job; the job comes again in the first cycle after reset
    if (c.cancel < 0) begin
      drive_job(c, chan_half);
      repeat (-c.cancel) @(negedge clk);
      note_drop(c, 1);
      rst_n = 1'b0;
      open_drop(label);
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      reads_before = reads;
      forget_half(!chan_half);
      clear_sweep();
      done_pulses = 0;
      drive_job(c, chan_half, 1);
    end else begin
      background_half = !chan_half;
      if (!at_once) @(negedge clk);
      background_en = 1'b1;
      clear_sweep();
      done_pulses = 0;
      drive_job(c, chan_half, at_once);
    end
    close_drop();
    wait_done(done, missing, llr_sum, below, cycles);
    @(negedge clk);
    background_en = 1'b0;
    repeat (2) @(negedge clk);

    if (c.full_read && !swept_in_full(!chan_half)) begin
      $display("  case %0d: half %0d not read in full on both ports during the fill", c.index,
               !chan_half);
      ok = 0;
    end

    if (!done) begin
      $display("  case %0d: no done within %0d cycles", c.index, JobTimeout);
      ok = 0;
    end else if (missing != c.missing) begin
      $display("  case %0d: llr_missing %0d, expected %0d", c.index, missing, c.missing);
      ok = 0;
    end else if ((llr_sum != c.llr_sum) || (below != c.below)) begin
      $display("  case %0d: LLR sum %0d below floor %0d, expected %0d and %0d (floor %0d)",
               c.index, llr_sum, below, c.llr_sum, c.below, c.floor);
      ok = 0;
    end else if (c.missing) begin
      if (reads != reads_before) begin
        $display("  case %0d: %0d reads for a missing CCE", c.index, reads - reads_before);
        ok = 0;
      end
    end else begin
      if (!c.uci && (reads - reads_before != c.word_count)) begin
        $display("  case %0d: %0d reads, expected %0d", c.index, reads - reads_before,
                 c.word_count);
        ok = 0;
      end
      for (int i = 0; i < NMax; i++) expected_chan[chan_half][i] = (i < c.n) ? c.d[i] : -1000;
      known_groups[chan_half] = c.n / PeNum;
      read_back(c, chan_half);
    end

    if (done_pulses != 1) begin
      $display("  case %0d: %0d done pulses", c.index, done_pulses);
      ok = 0;
    end

    if (c.uci && !c.missing && (c.limit != 0) && (done_cycle - accept_cycle > c.limit)) begin
      $display("  case %0d: %0d preparation cycles, above the target of %0d", c.index,
               done_cycle - accept_cycle, c.limit);
      ok = 0;
    end

    if (bad_reads != 0) ok = 0;
    if (chan_errors != 0) begin
      $display("  case %0d: %0d channel entries differ", c.index, chan_errors);
      ok = 0;
    end

    if (ok) passed++;
    else begin
      failed++;
      if (c.uci) begin
        $display("FAIL case %s: UCI A %0d E %0d first CCE %0d N %0d mode %0d", label, c.a, c.e,
                 c.first_cce, 1 << c.n_log2, c.mode);
      end else if (c.pbch) begin
        $display("FAIL case %s: PBCH v %0d N_ID %0d first CCE %0d floor %0d", label, c.phase,
                 c.c_init, c.first_cce, c.floor);
      end else begin
        $display("FAIL case %s: AL %0d A %0d D %0d CCEs %0d B %0d int %0d R %0d shift %0d", label,
                 1 << c.al_code, c.a, c.geo.duration, c.geo.cce_count, c.geo.bundle,
                 c.geo.interleaved, c.geo.r, c.geo.shift);
        $display("  N %0d mode %0d", 1 << c.n_log2, c.mode);
      end
    end
    if (!c.missing && c.uci) begin
      $display("case %s: UCI A %0d E %0d N %0d mode %0d sum %0d, %0d reads, %0d cycles", label,
               c.a, c.e, c.n, c.mode, c.llr_sum, reads - reads_before, done_cycle - accept_cycle);
    end else if (!c.missing && c.pbch) begin
      $display("case %s: PBCH v %0d sum %0d, %0d cycles", label, c.phase, c.llr_sum, cycles);
    end else if (!c.missing) begin
      $display("case %s: AL %0d N %0d mode %0d, %0d cycles", label, 1 << c.al_code, c.n, c.mode,
               cycles);
    end
  endtask

  // A job dropped part way, by cancel or by reset. The next job fills the same half, after a
  // cancel within four cycles, so a row still in flight must not reach it.
  task automatic abandon_case(ref case_t c, input logic chan_half);
    string label;
    bit ok;
    int distance;
    bit returning;
    int reads_before_drop;
    bit kind;
    ok = 1;
    label = (c.name == "") ? $sformatf("%0d", c.index) : $sformatf("%0d %s", c.index, c.name);
    current_case = label;
    kind = c.abandon < 0;
    load_store(c);
    chan_errors = 0;
    background_half = !chan_half;
    @(negedge clk);
    background_en = 1'b1;
    done_pulses   = 0;
    drive_job(c, chan_half);
    if (c.abandon > 0) begin
      repeat (c.abandon) @(negedge clk);
      distance = read_distance();
      returning = llr.rvalid;
      reads_before_drop = job_reads;
      job.cancel = 1'b1;
      @(negedge clk);
      job.cancel = 1'b0;
      background_en = 1'b0;
      open_drop(label);
    end else begin
      repeat (-c.abandon - 1) @(negedge clk);
      background_en = 1'b0;
      @(negedge clk);
      distance = read_distance();
      returning = llr.rvalid;
      reads_before_drop = job_reads;
      rst_n = 1'b0;
      open_drop(label);
      repeat (c.reset_edges) @(negedge clk);
      rst_n = 1'b1;
      forget_half(!chan_half);

      // The scheduler offers no job in the first cycle after reset
      if (c.at_once) @(negedge clk);
    end
    if (c.uci) begin
      drop_class[kind][distance]++;
      if (returning) drop_returning[kind]++;
    end
    forget_half(chan_half);
    if (done_pulses != 0) begin
      $display("  case %0d: %0d done pulses for a dropped job", c.index, done_pulses);
      ok = 0;
    end
    if (chan_errors != 0) begin
      $display("  case %0d: %0d channel entries differ", c.index, chan_errors);
      ok = 0;
    end
    chan_errors = 0;
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL case %s: %s after %0d cycles", label, (c.abandon > 0) ? "cancel" : "reset",
               (c.abandon > 0) ? c.abandon : -c.abandon);
    end
    $display("case %s: %s after %0d cycles, N %0d mode %0d", label,
             (c.abandon > 0) ? "cancel" : "reset", (c.abandon > 0) ? c.abandon : -c.abandon, c.n,
             c.mode);
    $display("  %0d store reads before it, %s", reads_before_drop,
             distance_text(distance, returning));
  endtask

  // UNUSED STATE CODE
  // The idle unit's control state is forced to the one code that no state uses. It must
  // leave that code on the next clock and then take jobs as before. The checkers describe
  // legal operation only, so they are off until the unit has been idle for two cycles.
  task automatic unused_state_case();
    int cycles;
    @(negedge clk);
    $assertoff;
    handshake_on = 1'b0;
    // The code is no member of the state type, so the forced value cannot be cast to it.
    /* verilator lint_off ENUMVALUE */
    force dut.u_core.state = 3'b111;
    /* verilator lint_on ENUMVALUE */
    @(negedge clk);
    release dut.u_core.state;
    cycles = 0;
    while (!job.rrec_ready && cycles < 8) begin
      @(negedge clk);
      cycles++;
    end
    repeat (2) @(negedge clk);
    $asserton;
    handshake_on = 1'b1;
    if (job.rrec_ready && !job.rrec_busy) begin
      passed++;
      $display("case unused state: idle again after %0d cycles", cycles + 1);
    end else begin
      failed++;
      $display("FAIL case unused state: not idle 8 cycles after the unused state code");
    end
  endtask

  // MAIN
  initial begin
    string path;
    case_t c;
    logic  chan_half;
    bit    at_once;

    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    void'($urandom(20261220));
    for (int h = 0; h < 2; h++) for (int i = 0; i < NMax; i++) expected_chan[h][i] = -1000;

    job.job = '0;
    job.rrec_valid = 1'b0;
    job.cancel = 1'b0;
    job.cons_valid = 1'b0;
    job.cons_lock = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    unused_state_case();

    chan_half = 1'b0;
    at_once   = 1'b0;
    while (read_case(
        c
    )) begin
      if (c.abandon != 0) begin
        abandon_case(c, chan_half);
        at_once = c.at_once;
      end else begin
        run_case(c, chan_half, at_once);
        chan_half = !chan_half;
        at_once   = 1'b0;
      end
    end
    close_drop();

    check(handshake_errors == 0, $sformatf("%0d handshake errors", handshake_errors));

    // Every drop class of a UCI job, for cancel and for reset
    for (int kind = 0; kind < 2; kind++) begin
      string what;
      what = "cancel";
      if (kind != 0) what = "reset";
      $display("UCI jobs dropped by %s: %0d, %0d and %0d with the last store request 0, 1 and",
               what, drop_class[kind][0], drop_class[kind][1], drop_class[kind][2]);
      $display("  2 cycles back, %0d with none within two cycles, %0d with a read returning",
               drop_class[kind][3], drop_returning[kind]);
      for (int distance = 0; distance < 3; distance++) begin
        check(drop_class[kind][distance] != 0,
              $sformatf("no UCI job dropped by %s with %s", what, distance_text(distance)));
      end
      check(drop_returning[kind] != 0,
            $sformatf("no UCI job dropped by %s with a read returning", what));
    end
    $display("store requests after a drop: %0d in %0d dropped jobs", late_total, late_drops);

    $display("%0d passed, %0d failed", passed, failed);
    $fclose(fd);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
