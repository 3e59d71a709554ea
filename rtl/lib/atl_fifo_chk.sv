// Assertions for the flop FIFO.
module atl_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned LevelWidth = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic full,
    input logic empty,
    input logic [LevelWidth-1:0] level
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // OCCUPANCY
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LevelWidth'(DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == '0));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LevelWidth'(DEPTH)));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> level == $past(
      level
  ) + LevelWidth'($past(
      push
  )) - LevelWidth'($past(
      pop
  )));

  // HANDSHAKES
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_valid_is_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == !empty);

endmodule
