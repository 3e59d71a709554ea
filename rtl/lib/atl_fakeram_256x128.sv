// Simulation model of the ASAP7 fakeram_256x128 one-port macro.
`ifndef SYNTHESIS
/* verilator lint_off DECLFILENAME */  // the model must carry the macro name
// verilog_lint: waive module-filename  the model carries the macro name
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem[256];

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
