// Unit testbench for the clock gate, the two-flop synchronizer and the 1R1W RAM wrapper.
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

  // 1R1W RAM, TWO ROWS AND TWO COLUMNS OF 128-WORD MACROS
  localparam int unsigned RamDepth = 200;
  localparam int unsigned RamWidth = 100;
  localparam int unsigned RamAddrWidth = 8;

  logic ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [RamWidth-1:0] ram_rdata;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [RamWidth-1:0] ram_wdata;

  atl_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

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

  // Random reads and writes against an array, every word written before it is read. A read
  // of the word being written in the same cycle is undefined and is not made.
  task automatic test_ram();
    logic [RamWidth-1:0] shadow[RamDepth];
    logic [RamWidth-1:0] expected;
    logic pending;
    ram_re = 1'b0;
    ram_we = 1'b0;
    for (int unsigned a = 0; a < RamDepth; a++) begin
      ram_we = 1'b1;
      ram_waddr = RamAddrWidth'(a);
      ram_wdata = RamWidth'({$urandom, $urandom, $urandom, $urandom});
      shadow[a] = ram_wdata;
      @(negedge clk);
    end
    ram_we  = 1'b0;
    pending = 1'b0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      ram_re = ($urandom % 4) != 0;
      ram_raddr = RamAddrWidth'($urandom % RamDepth);
      ram_we = ($urandom % 2) == 1;
      ram_waddr = RamAddrWidth'($urandom % RamDepth);
      if (ram_re && ram_we && ram_waddr == ram_raddr) ram_we = 1'b0;
      ram_wdata = RamWidth'({$urandom, $urandom, $urandom, $urandom});
      if (pending) begin
        check(ram_rdata == expected, $sformatf("RAM read %h, expected %h", ram_rdata, expected));
      end
      pending  = ram_re;
      expected = shadow[ram_raddr];
      if (ram_we) shadow[ram_waddr] = ram_wdata;
      @(negedge clk);
    end
    ram_re = 1'b0;
    ram_we = 1'b0;
    if (pending) check(ram_rdata == expected, "RAM last read");
  endtask

  initial begin
    en = 1'b0;
    test_en = 1'b0;
    ram_re = 1'b0;
    ram_we = 1'b0;
    test_sync();
    test_gate();
    test_ram();
    summary();
  end

endmodule
