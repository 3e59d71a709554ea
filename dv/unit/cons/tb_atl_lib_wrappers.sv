// Unit testbench for the clock gate and the two-flop synchronizer.
module tb_atl_lib_wrappers;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Seed = 32'h0c1c_9a7e;

  logic clk = 1'b0;
  logic rst_n;

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  `include "dv/unit/common/atl_tb_check.svh"

  task automatic summary();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "library wrapper unit test failed");
    $finish;
  endtask

  // SYNCHRONIZERS, ONE PER RESET VALUE
  logic async_d;
  logic q_low;
  logic q_high;

  atl_sync2 #(
      .ResetValue(1'b0)
  ) u_sync_low (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (async_d),
      .q    (q_low)
  );

  atl_sync2 #(
      .ResetValue(1'b1)
  ) u_sync_high (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (async_d),
      .q    (q_high)
  );

  // CLOCK GATE
  logic en;
  logic test_en;
  logic gclk;
  int unsigned gated_edges = 0;
  logic [7:0] source_count;
  logic [7:0] gated_copy;

  atl_clkgate u_gate (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  always @(posedge gclk) gated_edges++;

  // A flop on clk feeding a flop on gclk must see the value from before the edge
  always_ff @(posedge clk) begin
    if (!rst_n) source_count <= '0;
    else source_count <= source_count + 1'b1;
  end

  always_ff @(posedge gclk) gated_copy <= source_count;

  // TESTS
  task automatic test_sync();
    logic sampled[$];
    void'($urandom(Seed));
    rst_n   = 1'b0;
    async_d = 1'b1;
    repeat (3) @(negedge clk);
    check(q_low == 1'b0 && q_high == 1'b1, "synchronizer reset values");
    rst_n = 1'b1;

    // d moves at odd times; q is the value of d two edges earlier
    for (int unsigned n = 0; n < Cycles; n++) begin
      repeat ($urandom % 8 + 1) #1;
      if ($urandom % 3 == 0) async_d = ~async_d;
      @(posedge clk);
      sampled.push_back(async_d);
      #1;
      if (sampled.size() > 2) begin
        void'(sampled.pop_front());
        check(q_low == sampled[0] && q_high == sampled[0], $sformatf(
              "synchronizer at cycle %0d: q %b/%b, expected %b", cycle, q_low, q_high, sampled[0]));
      end
    end
  endtask

  task automatic test_gate();
    int unsigned expected_edges;
    int unsigned edges_at_start;
    logic [7:0] previous;
    logic high_level;
    en = 1'b0;
    test_en = 1'b0;
    @(negedge clk);
    edges_at_start = gated_edges;
    expected_edges = 0;

    // Enable from a flop, changed after the falling edge
    for (int unsigned n = 0; n < Cycles; n++) begin
      en = ($urandom % 2) == 1;
      test_en = ($urandom % 8) == 0;
      if (en || test_en) expected_edges++;
      previous = source_count;
      @(posedge clk);
      #1;
      check(gclk == (en || test_en), $sformatf("gclk %b with en %b, test_en %b", gclk, en, test_en
            ));
      if (en || test_en) begin
        check(gated_copy == previous, $sformatf(
              "gated flop took %0d, expected %0d", gated_copy, previous));
      end

      // An enable change in the high phase must not reach gclk
      high_level = gclk;
      en = ~en;
      test_en = 1'b0;
      #2;
      check(gclk == high_level, "gclk changed with the enable while clk was high");
      @(negedge clk);
    end
    check(gated_edges - edges_at_start == expected_edges, $sformatf(
          "%0d gated edges, expected %0d", gated_edges - edges_at_start, expected_edges));
  endtask

  initial begin
    en = 1'b0;
    test_en = 1'b0;
    test_sync();
    test_gate();
    summary();
  end

endmodule
