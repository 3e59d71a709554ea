// Leaf LLR ownership of the SC controller, as concurrent assertions for simulation.
module atl_formal_sva_sc
  import atl_pkg::*;
#(
    parameter  int unsigned L_MAX     = 8,
    localparam int unsigned SlotWidth = $clog2(L_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                                 leaf_start,
    input logic                                 leaf_valid,
    input logic                                 surv_valid,
    input logic                                 surv_info,
    input logic [      LMax-1:0]                surv_live,
    input logic [     L_MAX-1:0][SlotWidth-1:0] parent,
    input logic [     L_MAX-1:0]                live,
    input logic [     L_MAX-1:0]                path_write,
    input logic                                 cmp_valid,
    input logic [NLog2Width-1:0]                cmp_stage
);

  // Stage 0 of a path's own array holds that path's LLR once the path wrote it. A path that
  // takes another parent's state owns its stage 0 again only after its next write.
  logic [L_MAX-1:0] own_leaf;

  always_ff @(posedge clk) begin
    if (!rst_n || leaf_start) begin
      own_leaf <= '0;
    end else if (surv_valid && surv_info) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (surv_live[p] && parent[p] != SlotWidth'(p)) own_leaf[p] <= 1'b0;
      end
    end else if (cmp_valid && cmp_stage == NLog2Width'(1)) begin
      own_leaf <= own_leaf | path_write;
    end
  end

  a_leaf_owned :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> (live & ~own_leaf) == '0);

endmodule
