// Path manager unit testbench at L_MAX 8, 4 and 2.
module atl_path_tb;

  localparam int unsigned CycleLimit = 5_000_000;

  logic clk;
  logic [2:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  atl_path_env #(
      .L_MAX(8),
      .SEED (11)
  ) u_env_8 (
      .clk (clk),
      .done(done[2])
  );

  atl_path_env #(
      .L_MAX(4),
      .SEED (12)
  ) u_env_4 (
      .clk (clk),
      .done(done[1])
  );

  atl_path_env #(
      .L_MAX(2),
      .SEED (13)
  ) u_env_2 (
      .clk (clk),
      .done(done[0])
  );

  // WATCHDOG AND SUMMARY
  initial begin
    int unsigned cycles;
    int unsigned passed;
    int unsigned failed;
    cycles = 0;
    while (done !== 3'b111) begin
      @(posedge clk);
      cycles++;
      if (cycles > CycleLimit) begin
        $display("watchdog: no completion after %0d cycles", cycles);
        $display("0 passed, 1 failed");
        $fatal(1);
      end
    end
    passed = u_env_8.passed + u_env_4.passed + u_env_2.passed;
    failed = u_env_8.failed + u_env_4.failed + u_env_2.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
