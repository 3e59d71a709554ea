// Assertions on the partial sums: writes only to own arrays, reads only of current data.
module atl_psum_chk
  import atl_pkg::*;
#(
    parameter  int unsigned L_MAX     = 8,
    parameter  int unsigned N_MAX     = 512,
    localparam int unsigned Stages    = $clog2(N_MAX),
    localparam int unsigned SlotWidth = $clog2(L_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic commit,
    input logic commit_info,
    input logic commit_write,
    input logic [NLog2Width-1:0] commit_stage,
    input logic rd_en,
    input logic [NLog2Width-1:0] rd_stage,
    input logic [L_MAX-1:0] live,
    input logic [L_MAX-1:0] path_en,
    input logic [L_MAX-1:0][SlotWidth-1:0] parent,
    input logic [L_MAX-1:0] commit_live,
    input logic [Stages-1:0][SlotWidth-1:0] ptr_row[L_MAX],
    input logic [Stages-1:0][SlotWidth-1:0] src_row[L_MAX]
);

  typedef logic [7:0] generation_t;

  // ARRAY GENERATIONS
  // A pointer must name the generation of the array it was set to, or the slot would read
  // partial sums that a later leaf of another path wrote.
  generation_t array_gen[L_MAX][Stages];
  logic array_written[L_MAX][Stages];
  generation_t pointer_gen[L_MAX][Stages];
  generation_t source_gen[L_MAX][Stages];

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      source_gen[q] = commit_info ? pointer_gen[parent[q]] : pointer_gen[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          array_gen[q][k] <= '0;
          array_written[q][k] <= 1'b0;
          pointer_gen[q][k] <= '0;
        end
      end
    end else if (commit) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (commit_live[q]) begin
          pointer_gen[q] <= source_gen[q];
          if (commit_write) begin
            array_gen[q][commit_stage] <= array_gen[q][commit_stage] + generation_t'(1);
            array_written[q][commit_stage] <= 1'b1;
            pointer_gen[q][commit_stage] <= array_gen[q][commit_stage] + generation_t'(1);
          end
        end
      end
    end
  end

  logic commit_fresh;
  logic read_fresh;
  logic pointers_live;

  always_comb begin
    commit_fresh = 1'b1;
    read_fresh = 1'b1;
    pointers_live = 1'b1;
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (commit_live[q] && k < commit_stage) begin
          if (!array_written[src_row[q][k]][k] ||
              array_gen[src_row[q][k]][k] != source_gen[q][k]) begin
            commit_fresh = 1'b0;
          end
        end
        if (live[q] && !live[ptr_row[q][k]]) pointers_live = 1'b0;
      end
      if (live[q] && rd_stage < NLog2Width'(Stages)) begin
        if (!array_written[ptr_row[q][rd_stage]][rd_stage] ||
            array_gen[ptr_row[q][rd_stage]][rd_stage] != pointer_gen[q][rd_stage]) begin
          read_fresh = 1'b0;
        end
      end
    end
  end

  a_commit_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_fresh);
  a_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> read_fresh);
  a_pointers_live :
  assert property (@(posedge clk) disable iff (!rst_n) !start |-> pointers_live);
  a_commit_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write |-> commit_stage < NLog2Width'(Stages));
  a_write_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write |-> (commit_live & ~path_en) == '0);
  a_read_stage :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_stage < NLog2Width'(Stages));

endmodule
