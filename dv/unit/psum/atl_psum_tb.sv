// Partial-sum unit testbench, against per-path copies of every stage array.
module atl_psum_tb
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
);

  localparam int unsigned Stages = NMaxLog2;
  localparam int unsigned DecodeCount = 400;
  localparam int unsigned ArrayMax = NMax / 2;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  atl_psum_if ps ();
  atl_surv_if surv ();

  atl_psum #(
      .L_MAX(L_MAX),
      .N_MAX(NMax)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ps(ps.psum),
      .surv(surv.user)
  );

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned commits[NodeMaxLog2+1];
  int unsigned reads;
  int unsigned clones;

  // REFERENCE, ONE FULL COPY PER PATH
  int unsigned list_size;
  bit ref_live[LMax];
  bit [ArrayMax-1:0] ref_array[LMax][Stages];
  bit ref_written[LMax][Stages];

  task automatic ref_start();
    for (int q = 0; q < LMax; q++) begin
      ref_live[q] = q == 0;
      for (int k = 0; k < Stages; k++) ref_written[q][k] = 1'b0;
    end
  endtask

  function automatic logic [LMax-1:0] live_vector();
    logic [LMax-1:0] result;
    for (int q = 0; q < LMax; q++) result[q] = ref_live[q];
    return result;
  endfunction

  // DRIVERS
  task automatic do_start();
    @(negedge clk);
    ps.start <= 1'b1;
    @(negedge clk);
    ps.start <= 1'b0;
    ref_start();
    ps.live <= live_vector();
  endtask

  // A metric step leaves the rows alone
  task automatic do_metric_map();
    @(negedge clk);
    surv.valid <= 1'b1;
    surv.info  <= 1'b0;
    surv.live  <= live_vector();
    for (int q = 0; q < LMax; q++) surv.parent[q] <= LMaxLog2'(q);
    @(negedge clk);
    surv.valid <= 1'b0;
  endtask

  // A fork with the slot rule: a parent with survivors keeps its slot, clones fill the lowest
  // free slots in parent order
  task automatic do_fork_map();
    int unsigned live_count;
    int unsigned survivors;
    int unsigned children[LMax];
    int unsigned parent_of[LMax];
    bit next_live[LMax];
    int unsigned left;
    int unsigned next_free;
    bit [ArrayMax-1:0] old_array[LMax][Stages];
    bit old_written[LMax][Stages];

    live_count = 0;
    for (int q = 0; q < LMax; q++) if (ref_live[q]) live_count++;
    survivors = 2 * live_count < list_size ? 2 * live_count : list_size;

    // Hand out the survivors, at most two per parent
    for (int q = 0; q < LMax; q++) children[q] = 0;
    left = survivors;
    while (left > 0) begin
      logic [LMaxLog2-1:0] p;
      p = LMaxLog2'($urandom);
      if (ref_live[p] && children[p] < 2) begin
        children[p]++;
        left--;
      end
    end

    for (int q = 0; q < LMax; q++) begin
      next_live[q] = children[q] > 0;
      parent_of[q] = q;
    end
    next_free = 0;
    for (int p = 0; p < LMax; p++) begin
      if (children[p] < 2) continue;
      while (next_live[next_free]) next_free++;
      next_live[next_free] = 1'b1;
      parent_of[next_free] = p;
      clones++;
    end

    old_array   = ref_array;
    old_written = ref_written;
    for (int q = 0; q < LMax; q++) begin
      ref_live[q] = next_live[q];
      if (next_live[q]) begin
        ref_array[q]   = old_array[parent_of[q]];
        ref_written[q] = old_written[parent_of[q]];
      end
    end

    @(negedge clk);
    surv.valid <= 1'b1;
    surv.info  <= 1'b1;
    surv.live  <= live_vector();
    for (int q = 0; q < LMax; q++) surv.parent[q] <= LMaxLog2'(parent_of[q]);
    @(negedge clk);
    surv.valid <= 1'b0;
    for (int q = 0; q < LMax; q++) surv.parent[q] <= LMaxLog2'($urandom);
    ps.live <= live_vector();
  endtask

  // Node commit: combine up to the stage and keep the result in every live path
  task automatic do_commit(int unsigned size, int unsigned stage, bit write);
    logic [LMax-1:0][NodeMax-1:0] beta;
    for (int q = 0; q < LMax; q++) beta[q] = NodeMax'($urandom);

    for (int q = 0; q < LMax; q++) begin
      bit [ArrayMax-1:0] chain;
      int unsigned width;
      if (!ref_live[q]) continue;
      chain = '0;
      width = 1 << size;
      for (int i = 0; i < width; i++) chain[i] = beta[q][i];
      for (int k = size; k < stage; k++) begin
        bit [ArrayMax-1:0] node;
        if (!ref_written[q][k]) $fatal(1, "testbench: commit over an unwritten stage");
        node = '0;
        for (int i = 0; i < (1 << k); i++) begin
          node[i] = ref_array[q][k][i] ^ chain[i];
          node[i+(1<<k)] = chain[i];
        end
        chain = node;
      end
      if (write) begin
        ref_array[q][stage]   = chain;
        ref_written[q][stage] = 1'b1;
      end
    end

    @(negedge clk);
    ps.commit <= 1'b1;
    ps.commit_write <= write;
    ps.commit_size <= NLog2Width'(size);
    ps.commit_stage <= NLog2Width'(stage);
    ps.commit_beta <= beta;
    @(negedge clk);
    ps.commit <= 1'b0;
    ps.commit_beta <= '0;
    commits[size]++;
  endtask

  // Reads of one stage, every chunk, checked in the read cycle
  task automatic do_reads(int unsigned stage);
    int unsigned chunks;
    chunks = stage > PeNumLog2 ? 1 << (stage - PeNumLog2) : 1;
    for (int c = 0; c < chunks; c++) begin
      bit ok;
      @(negedge clk);
      ps.rd_en <= 1'b1;
      ps.rd_stage <= NLog2Width'(stage);
      ps.rd_chunk <= (NMaxLog2 - PeNumLog2)'(c);
      #1;
      ok = 1'b1;
      for (int q = 0; q < L_MAX; q++) begin
        logic [PeNum-1:0] expected;
        if (!ref_live[q]) continue;
        expected = '0;
        for (int i = 0; i < PeNum && i < (1 << stage); i++) begin
          expected[i] = ref_array[q][stage][c*PeNum+i];
        end
        if (ps.rd_bits[q] !== expected) begin
          ok = 1'b0;
          if (failed < 10) begin
            $display("L_MAX %0d: read stage %0d chunk %0d slot %0d: expected %h, seen %h", L_MAX,
                     stage, c, q, expected, ps.rd_bits[q]);
          end
        end
      end
      reads++;
      if (ok) passed++;
      else failed++;
    end
    @(negedge clk);
    ps.rd_en <= 1'b0;
  endtask

  // One decode: the tree is cut into nodes of random size, and each node ends in a commit that
  // carries its sums up to the stage of the left node it completes
  task automatic run_decode(int unsigned n_log2);
    int unsigned leaf;
    int unsigned leaf_count;
    leaf_count = 1 << n_log2;
    do_start();
    leaf = 0;
    while (leaf < leaf_count) begin
      int unsigned size;
      int unsigned stage;
      int unsigned steps;
      bit last;
      do begin
        size = $urandom_range(NodeMaxLog2);
      end while (size > n_log2 || leaf % (1 << size) != 0);

      steps = $urandom_range(3);
      for (int t = 0; t < steps; t++) begin
        if ($urandom_range(2) == 0) do_metric_map();
        else do_fork_map();
        repeat ($urandom_range(1)) @(negedge clk);
      end

      stage = size;
      while (stage < n_log2 && ((leaf >> stage) & 1) == 1) stage++;
      last = leaf + (1 << size) == leaf_count;
      do_commit(size, stage, !last);
      if (!last) do_reads(stage);
      leaf += 1 << size;
    end
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    reads  = 0;
    clones = 0;
    for (int s = 0; s <= NodeMaxLog2; s++) commits[s] = 0;
    ps.start = 1'b0;
    ps.live = '0;
    ps.path_en = '1;
    ps.commit = 1'b0;
    ps.commit_write = 1'b0;
    ps.commit_size = '0;
    ps.commit_stage = '0;
    ps.commit_beta = '0;
    ps.rd_en = 1'b0;
    ps.rd_stage = '0;
    ps.rd_chunk = '0;
    surv.valid = 1'b0;
    surv.info = 1'b0;
    surv.live = '0;
    surv.bits = '0;
    for (int q = 0; q < LMax; q++) surv.parent[q] = LMaxLog2'(q);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int d = 0; d < DecodeCount; d++) begin
      list_size = 2 << $urandom_range($clog2(L_MAX) - 1);
      run_decode($urandom_range(NMinLog2, NMaxLog2));
    end

    $display("L_MAX %0d: %0d reads, %0d clones, commits of size 0 to 4: %0d %0d %0d %0d %0d",
             L_MAX, reads, clones, commits[0], commits[1], commits[2], commits[3], commits[4]);
    for (int s = 0; s <= NodeMaxLog2; s++) begin
      if (commits[s] == 0) begin
        failed++;
        $display("L_MAX %0d: no commit of size %0d", L_MAX, s);
      end
    end
    if (clones == 0) begin
      failed++;
      $display("L_MAX %0d: no clone", L_MAX);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
