// Register with a load enable and a synchronous clear, kept as a netlist module of its own.
(* keep_hierarchy *)
module atl_load_reg #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic             load,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Synthesis maps this module alone, so a late load ends at the hold select of each flop and
  // is never folded into the logic in front of d.
  always_ff @(posedge clk) begin
    if (!rst_n) q <= '0;
    else if (load) q <= d;
  end

endmodule
