// Assertions for the result writer.
module atl_out_chk
  import atl_pkg::*;
#(
    parameter int unsigned Outstanding   = 4,
    parameter int unsigned OutLevelWidth = 3
) (
    input logic clk,
    input logic rst_n,

    input logic res_valid,
    input logic res_ready,
    input logic res_idle,

    input logic awvalid,
    input logic awready,
    input logic [AxiIdWidth-1:0] awid,
    input logic [AxiAddrWidth-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,

    input logic pop,
    input logic empty,
    input logic [OutLevelWidth-1:0] outstanding
);

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !awvalid && !wvalid && !bready && !res_ready);

  // WRITE ADDRESS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      awvalid && !awready
  ) |-> awvalid && awaddr == $past(
      awaddr
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'd1 && awsize == 3'd4 && awburst == 2'b01
          && awcache == 4'b0011 && awprot == 3'b000 && awaddr[4:0] == '0);

  // WRITE DATA
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      wvalid && !wready
  ) |-> wvalid && wdata == $past(
      wdata
  ) && wlast == $past(
      wlast
  ));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  a_w_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      wvalid && wready
  ) |-> wlast != $past(
      wlast
  ));

  // WRITE RESPONSE AND OCCUPANCY
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bready |-> outstanding != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutLevelWidth'(Outstanding));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) res_idle |-> !awvalid && !wvalid && !bready);

  // STATUS FIFO
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // INTAKE
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      res_valid && !res_ready
  ) |-> res_valid);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == OutLevelWidth'(Outstanding));

  c_b_meets_accept :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && res_valid && res_ready);

endmodule
