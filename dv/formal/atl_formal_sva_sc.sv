// Node input ownership of the SC controller, as concurrent assertions for simulation.
module atl_formal_sva_sc
  import atl_pkg::*;
#(
    parameter  int unsigned L_MAX     = 8,
    parameter  int unsigned N_MAX     = 512,
    localparam int unsigned SlotWidth = $clog2(L_MAX),
    localparam int unsigned Stages    = $clog2(N_MAX)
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
    input logic [NLog2Width-1:0]                cmp_stage,
    input logic                                 node_active_info,
    input logic [NLog2Width-1:0]                node_stage,
    input logic [     L_MAX-1:0][SlotWidth-1:0] node_origin
);

  typedef logic [SlotWidth-1:0] slot_t;

  // Array that holds each path's data per stage, and whether it is still intact
  slot_t owner[L_MAX][Stages];
  logic intact[L_MAX][Stages];
  slot_t owner_next[L_MAX][Stages];
  logic intact_next[L_MAX][Stages];
  logic [NLog2Width-1:0] write_stage;
  logic [L_MAX-1:0] writer;
  logic info_map;

  assign write_stage = cmp_stage - NLog2Width'(1);
  assign writer = cmp_valid ? path_write : '0;
  assign info_map = surv_valid && surv_info;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (info_map && surv_live[q]) begin
          owner_next[q][s]  = owner[parent[q]][s];
          intact_next[q][s] = intact[parent[q]][s];
        end else begin
          owner_next[q][s]  = owner[q][s];
          intact_next[q][s] = intact[q][s];
        end
      end
    end
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (writer[q] && !info_map && write_stage == NLog2Width'(s)) begin
          owner_next[q][s]  = slot_t'(q);
          intact_next[q][s] = 1'b1;
        end else if (write_stage == NLog2Width'(s) && writer[owner_next[q][s]]) begin
          intact_next[q][s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || leaf_start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned s = 0; s < Stages; s++) begin
          owner[q][s]  <= slot_t'(q);
          intact[q][s] <= 1'b0;
        end
      end
    end else begin
      owner  <= owner_next;
      intact <= intact_next;
    end
  end

  // A slot of an information node steps on its origin's input, which is the intact array
  // that the slot owns at the node stage.
  logic node_owned;

  always_comb begin
    node_owned = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (live[p] && node_stage == NLog2Width'(s) &&
            (owner[p][s] != node_origin[p] || !intact[p][s])) begin
          node_owned = 1'b0;
        end
      end
    end
  end

  a_node_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid && node_active_info |-> node_owned);

endmodule
