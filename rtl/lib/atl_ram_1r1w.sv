// RAM with one read and one write port, built from fakeregfile macros.
module atl_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    // READ PORT, DATA ONE CYCLE AFTER THE ADDRESS
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,

    // WRITE PORT
    input logic                 we,
    input logic [AddrWidth-1:0] waddr,
    input logic [    WIDTH-1:0] wdata
);

  // MACRO GRID
  // The 64-word macro up to its depth, else 128-word macros
  localparam int unsigned MacroDepth = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Cols * MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  logic [PadWidth-1:0] wdata_pad;
  logic [Rows-1:0][PadWidth-1:0] row_rdata;
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;
  logic [RowWidth-1:0] data_row;  // row of the last read, selects rdata
  logic [MacroAddrWidth-1:0] macro_raddr;
  logic [MacroAddrWidth-1:0] macro_waddr;

  assign wdata_pad   = PadWidth'(wdata);
  assign macro_raddr = MacroAddrWidth'(raddr);
  assign macro_waddr = MacroAddrWidth'(waddr);

  if (Rows > 1) begin : g_rows
    assign read_row  = RowWidth'(raddr >> MacroAddrWidth);
    assign write_row = RowWidth'(waddr >> MacroAddrWidth);
  end else begin : g_one_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_re;
    logic row_we;

    assign row_re = re && (read_row == RowWidth'(r));
    assign row_we = we && (write_row == RowWidth'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
        );
      end
    end
  end

  // READ DATA
  // The row register is data-path state and needs no reset, because rdata is only defined in
  // the cycle after a read.
  always_ff @(posedge clk) begin
    if (re) data_row <= read_row;
  end

  assign rdata = WIDTH'(row_rdata[data_row]);

endmodule
