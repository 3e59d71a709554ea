// Assertions for the register file.
module atl_regs_chk
  import atl_pkg::*;
#(
    parameter int unsigned CounterNum      = 15,
    parameter int unsigned CounterWidth    = 16,
    parameter int unsigned NsWords         = 36,
    parameter int unsigned NsPbchFloor     = 32,
    parameter int unsigned CntStartRefused = 1,
    parameter int unsigned CntHalfRefused  = 2,
    parameter int unsigned CntTableOverrun = 3,
    parameter int unsigned CntBudget       = 9,
    parameter int unsigned CntPbchFound    = 13,
    parameter int unsigned CntUciFound     = 14,
    parameter int unsigned ReadKindNum     = 8
) (
    input logic clk,
    input logic rst_n,

    input logic stopped,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic write,
    input logic read,
    input logic pslverr,
    input logic decode_none,
    input logic error,
    input logic [ApbDataWidth-1:0] rdata,
    input logic [ReadKindNum-1:0] read_kind,  // decode() of paddr
    input logic [ReadKindNum-1:0][ApbDataWidth-1:0] read_word,  // the register of each kind
    input logic read_late_reset,  // paddr names a next-slot word or a counter
    input logic read_floor,  // paddr names NS_PBCH_FLOOR

    input logic start,
    input logic start_ctx,
    input logic start_half,
    input slot_ctx_t [CtxNum-1:0] ctx,
    input logic [CtxNum-1:0] ctx_busy,
    input logic [1:0] half_sealed,

    input logic start_accept,
    input logic start_new_ctx,
    input logic [CtxNum-1:0] start_pending,
    input logic start_waiting,
    input logic [PbchNum-1:0][31:0] pbch_job,
    input logic [31:0] pbch_floor,
    input logic [7:0] table_count,  // NS_TABLE_COUNT as written
    input logic [31:4] uci_addr_lo,  // the context clears the low bits
    input logic [31:0] uci_addr_hi,
    input logic [31:0] uci_count,
    input logic [31:0] ns_word[NsWords],

    input logic pop,
    input logic empty,

    input logic [CauseNum-1:0] irq_status,
    input logic [CauseNum-1:0] irq_enable,
    input logic irq,
    input logic pbch_found,
    input logic uci_found,
    input logic [CtxNum-1:0] budget,
    input logic counter_write,
    input logic [3:0] counter_idx,
    input logic [CounterWidth-1:0] counter[CounterNum]
);

  localparam logic [CounterWidth-1:0] CounterMax = {CounterWidth{1'b1}};

  logic rst_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_q <= rst_n;

  // APB
  a_pready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_irq_after_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // An access waits while the Q-channel is stopped and takes effect only with pready
  a_wait_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !pready);

  a_access_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n)
      write || read || start_accept || pop || counter_write |-> psel && penable && pready);

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_error_response :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> error == decode_none);

  // The read data taken in a setup phase is the register that decode() names. In a cycle after
  // an edge with rst_n low, a next-slot word or a counter reads as its reset value.
  logic [ApbDataWidth-1:0] decoded_word;
  logic read_due;
  logic [ApbDataWidth-1:0] read_expected;

  always_comb begin
    decoded_word = '0;
    for (int k = 0; k < ReadKindNum; k++) if (read_kind[k]) decoded_word = read_word[k];
    if (!rst_q && read_late_reset) decoded_word = read_floor ? 32'(PbchFloorReset) : '0;
  end

  always_ff @(posedge clk) begin
    read_due <= rst_n && psel;
    read_expected <= decoded_word;
  end

  a_read_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) read_due |-> rdata == read_expected);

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
      $past(rst_n) && $past(start) |->
          start && start_ctx == $past(start_ctx) || ctx_busy[$past(start_ctx)]);

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ctx[start_ctx].table_count <= 7'(CandMax));

  a_start_uci_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ctx[start_ctx].uci_count <= UciCountWidth'(UciNum));

  // The contexts take a registered copy of the reset, so they clear at the edge after every
  // edge that samples rst_n low.
  a_context_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 ctx == '0);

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

  // PBCH REGISTERS
  localparam logic [31:0] PbchJobReserved = 32'hFC00_8080;
  localparam logic [31:0] PbchFloorReserved = 32'hFFFF_0000;

  // The next-slot words take a registered reset, so they may hold old values in the first cycle
  // after a reset of one edge and are checked from the cycle after that.
  for (genvar p = 0; p < PbchNum; p++) begin : g_pbch_word
    a_pbch_job_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_q |-> (pbch_job[p] & PbchJobReserved) == 0);
  end

  a_pbch_floor_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q |-> (pbch_floor & PbchFloorReserved) == 0);

  a_pbch_floor_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |=> pbch_floor == 32'(PbchFloorReset));

  // Every next-slot word clears at the edge after each edge that samples rst_n low
  logic ns_at_reset;

  always_comb begin
    ns_at_reset = 1'b1;
    for (int i = 0; i < NsWords; i++) begin
      if (ns_word[i] != (i == NsPbchFloor ? 32'(PbchFloorReset) : '0)) ns_at_reset = 1'b0;
    end
  end

  a_ns_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 ns_at_reset);

  // The words seen at an accepted start are checked in the context one cycle later
  logic copy_due;
  logic copy_ctx;
  logic [PbchNum-1:0][31:0] copy_job;
  pbch_floor_t copy_floor;
  logic [7:0] copy_table_count;
  logic [AxiAddrWidth-1:0] copy_uci_addr;
  logic [7:0] copy_uci_count;

  always_ff @(posedge clk) begin
    copy_due <= start_accept && rst_n;
    copy_ctx <= start_new_ctx;
    copy_job <= pbch_job;
    copy_floor <= pbch_floor[PbchFloorWidth-1:0];
    copy_table_count <= table_count;
    copy_uci_addr <= {uci_addr_hi[7:0], uci_addr_lo[31:4], 4'b0000};
    copy_uci_count <= uci_count[7:0];
  end

  for (genvar p = 0; p < PbchNum; p++) begin : g_pbch_copy
    pbch_cfg_t copied;

    assign copied = ctx[copy_ctx].pbch[p];

    a_pbch_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_due |-> copied.enable == copy_job[p][0] && copied.lsize == lsize_e'(copy_job[p][2:1])
            && copied.lmax64 == copy_job[p][3] && copied.phase == copy_job[p][6:4]
            && copied.first_cce == copy_job[p][14:8] && copied.cell_id == copy_job[p][25:16]);
  end

  a_pbch_floor_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_due |-> ctx[copy_ctx].pbch_floor == copy_floor);

  // UCI REGISTERS
  localparam logic [31:0] UciByteReserved = 32'hFFFF_FF00;

  a_uci_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q |-> (uci_addr_hi & UciByteReserved) == 0 && (uci_count & UciByteReserved) == 0);

  a_uci_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_due |-> ctx[copy_ctx].uci_addr == copy_uci_addr && ctx[copy_ctx].uci_count ==
          (copy_uci_count > 8'(UciNum) ? UciCountWidth'(UciNum) : UciCountWidth'(copy_uci_count)));

  a_uci_found_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(uci_found) |-> irq_status[CAUSE_UCI_FOUND]);

  a_pbch_found_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(pbch_found) |-> irq_status[CAUSE_PBCH_FOUND]);

  // STATUS FIFO
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // INTERRUPT AND COUNTERS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  logic [CounterWidth-1:0] counter_prev[CounterNum];
  logic counter_prev_valid;
  logic late_prev_valid;  // also for the counters on a registered reset

  always_ff @(posedge clk) begin
    counter_prev <= counter;
    counter_prev_valid <= rst_n;
    late_prev_valid <= rst_n && rst_q;
  end

  // The counters of refused starts and table overruns clear at the edge after each edge that
  // samples rst_n low
  a_counter_late_reset :
  assert property (@(posedge clk) !rst_n |-> ##2
      counter[CntStartRefused] == 0 && counter[CntHalfRefused] == 0 &&
          counter[CntTableOverrun] == 0);

  for (genvar i = 0; i < CounterNum; i++) begin : g_counter
    a_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        counter_prev_valid && counter_prev[i] == CounterMax |->
            counter[i] == CounterMax || counter[i] == 0);
  end

  logic pbch_count_due;
  logic pbch_clear_due;
  logic uci_count_due;
  logic uci_clear_due;

  always_ff @(posedge clk) begin
    pbch_count_due <= rst_n && pbch_found && counter[CntPbchFound] != CounterMax;
    pbch_clear_due <= rst_n && counter_write && counter_idx == 4'(CntPbchFound);
    uci_count_due  <= rst_n && uci_found && counter[CntUciFound] != CounterMax;
    uci_clear_due  <= rst_n && counter_write && counter_idx == 4'(CntUciFound);
  end

  a_pbch_found_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbch_count_due && !pbch_clear_due |->
          counter[CntPbchFound] == counter_prev[CntPbchFound] + 1'b1);

  a_pbch_counter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbch_clear_due |-> counter[CntPbchFound] == 0);

  a_uci_found_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      uci_count_due && !uci_clear_due |->
          counter[CntUciFound] == counter_prev[CntUciFound] + 1'b1);

  a_uci_counter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) uci_clear_due |-> counter[CntUciFound] == 0);

  // A start whose table count, UCI count or both are truncated counts one overrun, and
  // nothing else moves the counter but a clearing write.
  logic overrun_due;
  logic overrun_clear_due;
  logic [CounterWidth-1:0] overrun_step;

  assign overrun_due  = copy_due && (copy_table_count > 8'(CandMax) || copy_uci_count > 8'(UciNum));
  assign overrun_step = counter_prev[CntTableOverrun] == CounterMax ? '0 : CounterWidth'(1);

  always_ff @(posedge clk) begin
    overrun_clear_due <= rst_n && counter_write && counter_idx == 4'(CntTableOverrun);
  end

  a_overrun_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_prev_valid && !overrun_clear_due |-> counter[CntTableOverrun] ==
          counter_prev[CntTableOverrun] + (overrun_due ? overrun_step : '0));

  // Each context's budget event is a slot of its own, so two in one cycle count two, up to
  // saturation, and nothing else moves the counter but a clearing write.
  logic [CtxNum-1:0] budget_prev;
  logic budget_clear_due;
  logic [CounterWidth:0] budget_sum;

  always_ff @(posedge clk) begin
    budget_prev <= budget;
    budget_clear_due <= rst_n && counter_write && counter_idx == 4'(CntBudget);
  end

  assign budget_sum = (CounterWidth + 1)'(counter_prev[CntBudget]) +
      (CounterWidth + 1)'($countones(budget_prev));

  a_budget_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_prev_valid && !budget_clear_due |-> counter[CntBudget] ==
          (budget_sum > (CounterWidth + 1)'(CounterMax) ? CounterMax :
                                                          budget_sum[CounterWidth-1:0]));

  a_budget_counter_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      budget_clear_due |-> counter[CntBudget] == 0);

  a_budget_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(budget) != '0 |-> irq_status[CAUSE_BUDGET]);

  // The waiting flag is registered from the next pending set, so it must repeat the set it
  // stands for
  a_waiting_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start_waiting == (start_pending != '0));

  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun_due |-> irq_status[CAUSE_TABLE_OVERRUN]);

endmodule
