// Partial-sum write set against the survivor list, as concurrent assertions for simulation.
module atl_formal_sva_psum
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic             commit,
    input logic             commit_write,
    input logic [L_MAX-1:0] commit_live,
    input logic             surv_valid,
    input logic [ LMax-1:0] surv_live
);

  // The list after the last survivor map, restarted with one path by every decode
  logic [L_MAX-1:0] list_live;

  always_ff @(posedge clk) begin
    if (!rst_n) list_live <= '0;
    else if (start) list_live <= L_MAX'(1);
    else if (surv_valid) list_live <= surv_live[L_MAX-1:0];
  end

  // Every path of the list writes its own array at the commit stage, and no other does.
  a_ps_write_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write |-> commit_live == list_live);
  a_ps_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !surv_valid);

endmodule
