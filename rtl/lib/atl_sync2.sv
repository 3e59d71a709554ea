// Two-flop synchronizer for one asynchronous level.
module atl_sync2 #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  logic meta;  // may go metastable, read only by q

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta <= ResetValue;
      q <= ResetValue;
    end else begin
      meta <= d;
      q <= meta;
    end
  end

endmodule
