// Slot progress of the scheduler, as concurrent assertions for simulation.
module atl_formal_sva
  import atl_pkg::*;
#(
    parameter int unsigned GapCyclesMax = 65535  // longest job plus its record, in cycles
) (
    input logic clk,
    input logic rst_n,

    input logic [CtxNum-1:0] ctx_busy,
    input logic              arvalid,
    input logic              arready,
    input logic              rvalid,
    input logic              rready,
    input logic              res_valid,
    input logic              res_ready,
    input logic              release_valid
);

  localparam int unsigned GapWidth = $clog2(GapCyclesMax + 1);

  logic progress;
  logic [GapWidth-1:0] gap;

  assign progress = arvalid && arready || rvalid && rready || res_valid && res_ready ||
      release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || progress || ctx_busy == '0) gap <= '0;
    else if (gap != GapWidth'(GapCyclesMax)) gap <= gap + 1'b1;
  end

  // A busy slot sees a descriptor beat, a record or its release within the gap. With one
  // record per entry, this bounds the time to the slot's release.
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_busy != '0 && !progress |-> gap < GapWidth'(GapCyclesMax));

endmodule
