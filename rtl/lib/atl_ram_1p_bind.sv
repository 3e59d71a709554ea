// Checker binding for the macro RAM wrapper.
bind atl_ram_1p atl_ram_1p_chk #(
    .Rows(Rows),
    .RowWidth(RowWidth)
) u_atl_ram_1p_chk (
    .clk(clk),
    .cs(cs),
    .row(row),
    .row_cs(row_cs)
);
