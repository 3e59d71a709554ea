// Assertions for the register file.
module atl_regs_chk
  import atl_pkg::*;
#(
    parameter int unsigned CounterNum   = 13,
    parameter int unsigned CounterWidth = 16
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic decode_none,
    input logic error,

    input logic start,
    input logic start_ctx,
    input logic start_half,
    input slot_ctx_t [CtxNum-1:0] ctx,
    input logic [CtxNum-1:0] ctx_busy,
    input logic [1:0] half_sealed,

    input logic pop,
    input logic empty,

    input logic [CauseNum-1:0] irq_status,
    input logic [CauseNum-1:0] irq_enable,
    input logic irq,
    input logic [CounterWidth-1:0] counter[CounterNum]
);

  localparam logic [CounterWidth-1:0] CounterMax = {CounterWidth{1'b1}};

  // APB
  a_pready_after_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !pready);

  a_irq_after_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !irq);

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_error_response :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> error == decode_none);

  // SLOT START
  a_start_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !ctx_busy[start_ctx]);

  // A start is shown until the scheduler takes it, and its half is sealed only then.
  logic start_q;
  logic start_ctx_q;
  logic start_again;

  always_ff @(posedge clk) begin
    start_q <= start && rst_n;
    start_ctx_q <= start_ctx;
  end

  assign start_again = start_q && start_ctx_q == start_ctx;

  a_start_open_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !start_again |-> !half_sealed[start_half]);

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |=> start && start_ctx == $past(start_ctx) || ctx_busy[$past(start_ctx)]);

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ctx[start_ctx].table_count <= 7'(CandMax));

  for (genvar c = 0; c < CtxNum; c++) begin : g_ctx
    a_context_stable :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        ctx_busy[c]
    ) && ctx_busy[c] |-> ctx[c] == $past(
        ctx[c]
    ));
  end

  // STATUS FIFO
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // INTERRUPT AND COUNTERS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  logic [CounterWidth-1:0] counter_prev[CounterNum];
  logic counter_prev_valid;

  always_ff @(posedge clk) begin
    counter_prev <= counter;
    counter_prev_valid <= rst_n;
  end

  for (genvar i = 0; i < CounterNum; i++) begin : g_counter
    a_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        counter_prev_valid && counter_prev[i] == CounterMax |->
            counter[i] == CounterMax || counter[i] == 0);
  end

endmodule
