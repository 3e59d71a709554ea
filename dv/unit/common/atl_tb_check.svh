// The including module declares clk and WatchdogCycles.

int passed = 0;
int failed = 0;
int unsigned cycle = 0;

// Failures past the first 30 are counted but not printed
task automatic check(bit ok, string what);
  if (ok) passed++;
  else begin
    failed++;
    if (failed <= 30) $display("FAIL @%0d: %s", cycle, what);
  end
endtask

always @(posedge clk) begin
  cycle++;
  if (cycle > WatchdogCycles) begin
    $display("FAIL: watchdog after %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end
end
