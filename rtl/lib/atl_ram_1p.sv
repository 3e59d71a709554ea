// One-port RAM built from a grid of ASAP7 one-port macros.
module atl_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned MACRO_DEPTH = 256,  // 256 x 128 (fakeram_256x128) or 128 x 64
    parameter int unsigned MACRO_WIDTH = 128,  // (fakeram7_128x64)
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
  localparam int unsigned MacroDepth = MACRO_DEPTH;
  localparam int unsigned MacroWidth = MACRO_WIDTH;
  localparam int unsigned MacroAddrWidth = $clog2(MACRO_DEPTH);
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
      if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(row_cs[r]),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256 && MacroWidth == 128) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(row_cs[r]),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_unsupported
        $error("atl_ram_1p has no macro of %0d x %0d", MacroDepth, MacroWidth);
      end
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
