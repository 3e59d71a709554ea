// Simulation model of the ASAP7 fakeregfile_128x64 macro, one read and one write port.
`ifndef SYNTHESIS
/* verilator lint_off DECLFILENAME */  // the model must carry the macro name
// verilog_lint: waive module-filename  the model carries the macro name
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // WRITE PORT
  // A clear mask bit keeps the stored bit
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // READ PORT
  // The output is undefined after a cycle without a read and after a read of the word being
  // written, so nothing can rely on it holding a value.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
`endif
