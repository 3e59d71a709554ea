// Assertions for the flop FIFO.
module atl_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit HEAD_REGISTER = 1'b0,
    parameter int unsigned LevelWidth = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [WIDTH-1:0] stored_head,  // the word at the read pointer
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

  // HEAD REGISTER
  if (HEAD_REGISTER) begin : g_head
    a_head_word :
    assert property (@(posedge clk) disable iff (!rst_n) out_data == (empty ? '0 : stored_head));
  end else begin : g_select
    // Without the head register out_data is the read select itself.
    logic head_unused;
    assign head_unused = ^{out_data, stored_head};
  end

endmodule
