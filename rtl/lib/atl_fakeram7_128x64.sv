// Simulation model of the ASAP7 fakeram7_128x64 one-port macro.
`ifndef SYNTHESIS
/* verilator lint_off DECLFILENAME */  // the model must carry the macro name
// verilog_lint: waive module-filename  the model carries the macro name
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  // The output is undefined after a write, so nothing can rely on it holding the last read.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
`endif
