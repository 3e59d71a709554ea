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
    input logic surv_valid,
    input logic surv_info,
    input logic [L_MAX-1:0] surv_live,
    input logic [L_MAX-1:0][SlotWidth-1:0] parent,
    input logic commit,
    input logic commit_write,
    input logic [NLog2Width-1:0] commit_size,
    input logic [NLog2Width-1:0] commit_stage,
    input logic rd_en,
    input logic [NLog2Width-1:0] rd_stage,
    input logic [L_MAX-1:0] live,
    input logic [L_MAX-1:0] path_en,
    input logic [Stages-1:0][SlotWidth-1:0] ptr_row[L_MAX],

    // Formal twins
    input logic [L_MAX-1:0] commit_live
);

  typedef logic [7:0] generation_t;

  // ARRAY GENERATIONS
  // A pointer must name the generation of the array it was set to. A write that another live
  // path still needs leaves that path's pointer on an old generation, which the freshness
  // checks of the next commit or read catch.
  generation_t array_gen[L_MAX][Stages];
  logic array_written[L_MAX][Stages];
  generation_t pointer_gen[L_MAX][Stages];
  logic [L_MAX-1:0] map_live;  // live set of the latest map
  logic written_q;
  logic [NLog2Width-1:0] written_stage_q;
  logic [L_MAX-1:0] written_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) written_q <= 1'b0;
    else written_q <= commit && commit_write && !start;
    written_stage_q <= commit_stage;
    written_live_q  <= live;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      map_live <= L_MAX'(1);
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          array_gen[q][k] <= '0;
          array_written[q][k] <= 1'b0;
          pointer_gen[q][k] <= '0;
        end
      end
    end else if (surv_valid) begin
      map_live <= surv_live;
      if (surv_info) begin
        for (int unsigned q = 0; q < L_MAX; q++) begin
          if (surv_live[q]) pointer_gen[q] <= pointer_gen[parent[q]];
        end
      end
    end else if (commit && commit_write) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (live[q]) begin
          array_gen[q][commit_stage] <= array_gen[q][commit_stage] + generation_t'(1);
          array_written[q][commit_stage] <= 1'b1;
          pointer_gen[q][commit_stage] <= array_gen[q][commit_stage] + generation_t'(1);
        end
      end
    end
  end

  logic commit_fresh;
  logic read_fresh;
  logic pointers_live;
  logic rows_own;

  always_comb begin
    commit_fresh = 1'b1;
    read_fresh = 1'b1;
    pointers_live = 1'b1;
    rows_own = 1'b1;
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (live[q] && k >= commit_size && k < commit_stage) begin
          if (!array_written[ptr_row[q][k]][k] ||
              array_gen[ptr_row[q][k]][k] != pointer_gen[q][k]) begin
            commit_fresh = 1'b0;
          end
        end
        if (live[q] && !live[ptr_row[q][k]]) pointers_live = 1'b0;
      end
      if (written_live_q[q] && written_stage_q < NLog2Width'(Stages)) begin
        if (ptr_row[q][written_stage_q] != SlotWidth'(q)) rows_own = 1'b0;
      end
      if (live[q] && rd_stage < NLog2Width'(Stages)) begin
        if (!array_written[ptr_row[q][rd_stage]][rd_stage] ||
            array_gen[ptr_row[q][rd_stage]][rd_stage] != pointer_gen[q][rd_stage]) begin
          read_fresh = 1'b0;
        end
      end
    end
  end

  // COMMITS
  a_commit_not_in_map :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !surv_valid);
  a_commit_not_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !start);
  a_commit_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> commit_size <= NLog2Width'(NodeMaxLog2) && commit_size <= commit_stage);
  a_commit_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write |-> commit_stage < NLog2Width'(Stages));
  a_commit_live_set :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> live == map_live);
  a_commit_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_write |-> commit_fresh);

  // EXCLUSIVE WRITES
  // Every live path writes its own array at the commit stage and points its row at it.
  a_write_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write |-> (live & ~path_en) == '0);
  a_write_rows_own :
  assert property (@(posedge clk) disable iff (!rst_n) written_q && !start |-> rows_own);

  // READS AND POINTERS
  a_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> read_fresh);
  a_pointers_live :
  assert property (@(posedge clk) disable iff (!rst_n) !start |-> pointers_live);
  a_read_stage :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_stage < NLog2Width'(Stages));

  // FORMAL TWINS
  // The partial-sum ownership that the core proofs close, in the proofs' own form. The record
  // of the array that holds each path's sums at each stage is kept from the survivor maps and
  // the commits, not from the pointer rows. The stages whose left sums a later commit combines
  // follow from the commits alone.
  typedef logic [SlotWidth-1:0] slot_t;

  logic ps_write;
  logic [L_MAX-1:0] ps_writer;
  logic [Stages-1:0] left_pending;
  slot_t ps_owner[L_MAX][Stages];
  logic ps_intact[L_MAX][Stages];
  slot_t ps_owner_next[L_MAX][Stages];
  logic ps_intact_next[L_MAX][Stages];

  assign ps_write  = commit && commit_write;
  assign ps_writer = ps_write ? commit_live : '0;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (surv_valid && surv_info && surv_live[q]) begin
          ps_owner_next[q][k]  = ps_owner[parent[q]][k];
          ps_intact_next[q][k] = ps_intact[parent[q]][k];
        end else begin
          ps_owner_next[q][k]  = ps_owner[q][k];
          ps_intact_next[q][k] = ps_intact[q][k];
        end
      end
    end
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ps_write && map_live[q] && commit_stage == NLog2Width'(k)) begin
          ps_owner_next[q][k]  = slot_t'(q);
          ps_intact_next[q][k] = ps_writer[q];
        end else if (commit_stage == NLog2Width'(k) && ps_writer[ps_owner_next[q][k]]) begin
          ps_intact_next[q][k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          ps_owner[q][k]  <= slot_t'(q);
          ps_intact[q][k] <= 1'b0;
        end
      end
    end else begin
      ps_owner  <= ps_owner_next;
      ps_intact <= ps_intact_next;
    end
  end

  // A writing commit consumes the left sums it combines and leaves its own for the right half
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      left_pending <= '0;
    end else if (ps_write) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (NLog2Width'(k) >= commit_size && NLog2Width'(k) < commit_stage) left_pending[k] <= 1'b0;
        if (NLog2Width'(k) == commit_stage) left_pending[k] <= 1'b1;
      end
    end
  end

  logic ps_rows_match;
  logic left_owned;
  logic ps_commit_owned;
  logic ps_read_owned;

  always_comb begin
    ps_rows_match = 1'b1;
    left_owned = 1'b1;
    ps_commit_owned = 1'b1;
    ps_read_owned = 1'b1;
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ptr_row[q][k] != ps_owner[q][k]) ps_rows_match = 1'b0;
        if (map_live[q] && left_pending[k] && !ps_intact[q][k]) left_owned = 1'b0;
        if (map_live[q] && NLog2Width'(k) >= commit_size && NLog2Width'(k) < commit_stage) begin
          if (ptr_row[q][k] != ps_owner[q][k] || !ps_intact[q][k]) ps_commit_owned = 1'b0;
        end
      end
      if (map_live[q] && rd_stage < NLog2Width'(Stages)) begin
        if (ptr_row[q][rd_stage] != ps_owner[q][rd_stage] || !ps_intact[q][rd_stage]) begin
          ps_read_owned = 1'b0;
        end
      end
    end
  end

  a_ps_write_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) ps_write |-> commit_live == map_live);
  a_ps_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ps_rows_match && left_owned && (!ps_write || ps_commit_owned));
  a_ps_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ps_read_owned);

endmodule
