module atl_tb_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        arvalid,
    input logic [39:0] araddr,
    input logic [ 7:0] arlen,
    input logic        awvalid,
    input logic        wvalid,
    input logic        wlast,
    input logic        bready,
    input logic        rready,
    input logic        irq,
    input logic        qaccept_n,
    input logic        qdeny,
    input logic        qactive
);

  int   errors;
  logic reset_seen = 1'b0;  // a reset has been applied since time zero
  logic rst_n_q;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%0t port_chk: %s", $time, message);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    rst_n_q <= rst_n;
  end

  // RESET
  // Checked in every cycle that follows an edge with rst_n low, from the edge that starts reset
  // to the edge that ends it, so also in a cycle in which rst_n is high but not yet sampled.
  assert property (@(posedge clk) reset_seen && !$past(
      rst_n
  ) |-> !pready && !pslverr && !s_axis_tready && !arvalid && !awvalid && !wvalid && !wlast &&
      !bready && !rready && !irq && !qaccept_n && !qdeny && qactive == (psel || s_axis_tvalid) &&
      prdata == '0 && araddr == '0 && arlen == '0)
  else
    fail($sformatf(
         "port active in reset: pready %b pslverr %b tready %b arvalid %b awvalid %b wvalid %b wlast %b bready %b rready %b irq %b qaccept_n %b qdeny %b qactive %b prdata %h araddr %h arlen %h",
         pready,
         pslverr,
         s_axis_tready,
         arvalid,
         awvalid,
         wvalid,
         wlast,
         bready,
         rready,
         irq,
         qaccept_n,
         qdeny,
         qactive,
         prdata,
         araddr,
         arlen
         ));

  // APB AND Q-CHANNEL
  // pready follows qaccept_n in every access phase, so there are wait states in Q_STOPPED only
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) psel && penable && qaccept_n |->
                   pready)
  else fail($sformatf("wait state on APB access to %h", paddr));

  assert property (@(posedge clk) disable iff (!rst_n) !qaccept_n |-> !pready && !s_axis_tready)
  else fail($sformatf("pready %b, s_axis_tready %b while stopped", pready, s_axis_tready));

  // qactive stays high for the cycle after psel or s_axis_tvalid was high
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && (psel || s_axis_tvalid)
  ) |-> qactive)
  else fail("qactive low in the cycle after psel or s_axis_tvalid");

  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && !pwrite |->
                   !$isunknown(
      {prdata, pslverr}
  ))
  else fail($sformatf("unknown read data from %h", paddr));

  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ))
  else fail("unknown pslverr");

  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable &&
                   $stable(
      {paddr, pwrite, pwdata}
  ))
  else fail("APB requester left the setup phase wrongly");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, s_axis_tready, irq, qaccept_n, qdeny, qactive}
  ))
  else fail("unknown output");

endmodule
