module atl_tb_qch
  import atl_tb_pkg::*;
#(
    parameter realtime Period = 1.74ns
) (
    input  logic clk,
    input  logic rst_n,
    output logic qreq_n,
    input  logic qaccept_n,
    input  logic qdeny,
    input  logic qactive,
    input  logic arvalid,
    input  logic awvalid,
    input  logic wvalid,
    input  logic s_axis_tready,
    input  int   axi_pending
);

  localparam int SyncEdges = 3;  // synchronizer plus output flop, as seen from the pins

  int   errors;
  int   request_low_edges;
  int   request_high_edges;
  logic accept_n_prev = 1'b1;
  logic deny_prev = 1'b0;
  logic reset_prev = 1'b1;  // the previous edge sampled rst_n low
  bit clock_off;  // the controller holds clk low
  bit wake_on_active;  // leave Q_STOPPED when qactive rises
  realtime wake_delay = 40ns;  // from qactive to the clock restarting
  int wakes;
  realtime wake_at;  // clock restart of the last wake

  initial qreq_n = 1'b1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%0t qch: %s", $time, message);
  endfunction

  // Moves qreq_n at a random point inside the cycle after the next edge, never on the edge
  task automatic drive(input logic value);
    @(posedge clk);
    /* verilator lint_off ZERODLY */
    #(Period * real'($urandom_range(95, 5)) / 100.0);
    /* verilator lint_on ZERODLY */
    qreq_n = value;
  endtask

  // Request, then wait for acceptance or denial
  task automatic request(input int timeout, output q_outcome_e outcome);
    while (!(qaccept_n && !qdeny)) @(posedge clk);
    drive(1'b0);
    outcome = Q_NONE;
    for (int cycle = 0; cycle < timeout; cycle++) begin
      @(posedge clk);
      if (!qaccept_n) begin
        outcome = Q_ACCEPTED;
        break;
      end
      if (qdeny) begin
        outcome = Q_DENIED;
        break;
      end
    end
  endtask

  // Withdraw the request, then wait for the return to run
  task automatic release_request(input int timeout, output bit ok);
    drive(1'b1);
    ok = 1'b0;
    for (int cycle = 0; cycle < timeout; cycle++) begin
      @(posedge clk);
      if (qaccept_n && !qdeny) begin
        ok = 1'b1;
        break;
      end
    end
  endtask

  // CLOCK CONTROL
  // The generator stops only on a low phase, so clk ends its high phase before it halts
  task automatic stop_clock();
    clock_off = 1'b1;
  endtask

  task automatic start_clock();
    clock_off = 1'b0;
  endtask

  // WAKE ON ACTIVITY
  // Acts on levels, so a qactive that is already high at the acceptance also wakes the block
  initial
    forever begin
      wait (wake_on_active && qactive && !qreq_n && !qaccept_n);
      #(wake_delay);
      wake_at = $realtime;
      clock_off = 1'b0;
      drive(1'b1);
      wakes++;
    end

  // HANDSHAKE RULES
  always @(posedge clk) begin
    request_low_edges  = qreq_n ? 0 : request_low_edges + 1;
    request_high_edges = qreq_n ? request_high_edges + 1 : 0;
    if (rst_n) begin
      if (!qaccept_n && qdeny) fail("qaccept_n and qdeny asserted together");
      // Reset drives qaccept_n and qdeny low, so a fall at the edge after a reset of one edge
      // is the device reset's own.
      if (accept_n_prev && !qaccept_n && !reset_prev) begin
        if (request_low_edges < SyncEdges) fail("qaccept_n fell without a settled request");
        if (axi_pending != 0)
          fail($sformatf("accepted with %0d AXI transactions open", axi_pending));
      end
      if (!accept_n_prev && qaccept_n && request_high_edges < SyncEdges)
        fail("qaccept_n rose while the request was still asserted");
      if (!deny_prev && qdeny && request_low_edges < SyncEdges)
        fail("qdeny rose without a settled request");
      if (deny_prev && !qdeny && !reset_prev && request_high_edges < SyncEdges)
        fail("qdeny fell while the request was still asserted");
      if (!accept_n_prev && !qaccept_n) begin
        if (arvalid || awvalid || wvalid) fail("AXI request issued while stopped");
        if (s_axis_tready) fail("stream beat taken while stopped");
      end
    end
    accept_n_prev <= qaccept_n;
    deny_prev <= qdeny;
    reset_prev <= !rst_n;
  end

endmodule
