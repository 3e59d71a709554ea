// Assertions for the macro RAM wrapper.
module atl_ram_1p_chk #(
    parameter int unsigned Rows = 1,
    parameter int unsigned RowWidth = 1
) (
    input logic clk,
    input logic cs,
    input logic [RowWidth-1:0] row,
    input logic [Rows-1:0] row_cs
);

  // CHIP SELECTS
  // One macro row per access, and none without an access
  a_one_row_per_access :
  assert property (@(posedge clk) row_cs == (cs ? Rows'(1) << row : '0));

endmodule
