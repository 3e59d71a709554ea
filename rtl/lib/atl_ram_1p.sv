// One-port RAM built from fakeram_256x128 macros.
module atl_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 cs,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // MACRO GRID
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 128;
  localparam int unsigned MacroAddrWidth = 8;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Cols * MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  logic [PadWidth-1:0] wdata_pad;
  logic [Rows-1:0][PadWidth-1:0] row_rdata;
  logic [RowWidth-1:0] row;
  logic [RowWidth-1:0] row_read;  // row of the last read, selects rdata
  logic [MacroAddrWidth-1:0] macro_addr;
  logic [Rows-1:0] row_cs;

  assign wdata_pad = PadWidth'(wdata);

  // Row select from the address bits above the macro depth
  if (Rows > 1) begin : g_rows
    assign row = RowWidth'(addr >> MacroAddrWidth);
  end else begin : g_one_row
    assign row = '0;
  end
  assign macro_addr = MacroAddrWidth'(addr);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign row_cs[r] = cs && (row == RowWidth'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      fakeram_256x128 u_macro (
          .clk(clk),
          .ce_in(row_cs[r]),
          .we_in(we),
          .addr_in(macro_addr),
          .wd_in(wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // READ DATA
  // The row register is data-path state and needs no reset, because rdata is only
  // defined in the cycle after a read.
  always_ff @(posedge clk) begin
    if (cs && !we) row_read <= row;
  end

  assign rdata = WIDTH'(row_rdata[row_read]);

endmodule
