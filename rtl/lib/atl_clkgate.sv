// Integrated clock gate with a test enable.
module atl_clkgate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef ATL_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  // Intended latch, open while clk is low, so the enable cannot glitch gclk
  always_latch begin
    if (!clk) enable_latched = en || test_en;
  end

  assign gclk = clk && enable_latched;
`endif

endmodule
