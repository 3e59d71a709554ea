module tb_atl_fifo;

  localparam int unsigned WatchdogCycles = 50_000;
  localparam int Width = 12;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  `include "dv/unit/common/atl_tb_check.svh"

  // One small FIFO of odd depth, one deep FIFO with a spare slot, and one built as the status
  // FIFO, with the spare slot and the head register
  localparam int FifoNum = 3;

  logic [FifoNum-1:0] in_valid;
  logic [FifoNum-1:0] in_ready;
  logic [FifoNum-1:0] out_valid;
  logic [FifoNum-1:0] out_ready;
  logic [FifoNum-1:0] full;
  logic [FifoNum-1:0] empty;
  logic [Width-1:0] in_data[FifoNum];
  logic [Width-1:0] out_data[FifoNum];
  logic [2:0] level_small;
  logic [7:0] level_large;
  logic [7:0] level_status;
  int depth[FifoNum] = '{5, 128, 128};
  bit head_register[FifoNum] = '{0, 0, 1};

  atl_fifo #(
      .DEPTH(5),
      .WIDTH(Width)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[0]),
      .in_ready(in_ready[0]),
      .in_data(in_data[0]),
      .out_valid(out_valid[0]),
      .out_ready(out_ready[0]),
      .out_data(out_data[0]),
      .full(full[0]),
      .empty(empty[0]),
      .level(level_small)
  );

  atl_fifo #(
      .DEPTH(128),
      .WIDTH(Width),
      .SPARE_ENTRY(1'b1)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[1]),
      .in_ready(in_ready[1]),
      .in_data(in_data[1]),
      .out_valid(out_valid[1]),
      .out_ready(out_ready[1]),
      .out_data(out_data[1]),
      .full(full[1]),
      .empty(empty[1]),
      .level(level_large)
  );

  atl_fifo #(
      .DEPTH(128),
      .WIDTH(Width),
      .SPARE_ENTRY(1'b1),
      .HEAD_REGISTER(1'b1)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[2]),
      .in_ready(in_ready[2]),
      .in_data(in_data[2]),
      .out_valid(out_valid[2]),
      .out_ready(out_ready[2]),
      .out_data(out_data[2]),
      .full(full[2]),
      .empty(empty[2]),
      .level(level_status)
  );

  // REFERENCE QUEUES
  logic [Width-1:0] model[FifoNum][$];
  int push_percent;
  int pop_percent;
  int full_pass_through[FifoNum];
  int rates[6][2] = '{'{50, 50}, '{80, 20}, '{95, 90}, '{20, 80}, '{100, 100}, '{90, 60}};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < FifoNum; f++) model[f].delete();
    end else begin
      for (int f = 0; f < FifoNum; f++) begin
        int level;
        logic was_full;
        level = f == 0 ? int'(level_small) : f == 1 ? int'(level_large) : int'(level_status);
        was_full = model[f].size() == depth[f];
        check(level == model[f].size(), $sformatf(
              "fifo %0d level %0d, expected %0d", f, level, model[f].size()));
        check(empty[f] == (model[f].size() == 0), "empty flag");
        check(full[f] == (model[f].size() == depth[f]), "full flag");
        check(out_valid[f] == (model[f].size() != 0), "out_valid");
        check(in_ready[f] == (model[f].size() < depth[f] || out_ready[f]), "in_ready");
        if (model[f].size() != 0) begin
          check(out_data[f] == model[f][0], $sformatf("fifo %0d head word", f));
        end else if (head_register[f]) begin
          check(out_data[f] == '0, $sformatf("fifo %0d head word zero while empty", f));
        end
        if (out_valid[f] && out_ready[f]) begin
          check(out_data[f] == model[f][0], "data order");
          void'(model[f].pop_front());
        end
        if (in_valid[f] && in_ready[f]) begin
          if (was_full) full_pass_through[f]++;
          model[f].push_back(in_data[f]);
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int f = 0; f < FifoNum; f++) begin
      in_valid[f]  = $urandom_range(99) < push_percent;
      in_data[f]   = Width'($urandom);
      out_ready[f] = $urandom_range(99) < pop_percent;
    end
  end

  initial begin
    rst_n = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      push_percent = rates[phase][0];
      pop_percent  = rates[phase][1];
      repeat (2000) @(posedge clk);
      if (phase == 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    for (int f = 0; f < FifoNum; f++) begin
      check(full_pass_through[f] > 0, $sformatf("fifo %0d push taken when full during a pop", f));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atl_fifo unit test failed");
    $finish;
  end

endmodule
