// Partial sums of every path, one array per stage, shared between paths through pointer rows.
module atl_psum
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,
    atl_psum_if.psum ps,
    atl_surv_if.user surv
);

  localparam int unsigned Stages = $clog2(N_MAX);  // arrays 0 to n_max - 1
  localparam int unsigned StoreBits = (1 << Stages) - 1;  // stage k at bit 2^k - 1
  localparam int unsigned SlotWidth = $clog2(L_MAX);  // slot index within the build
  localparam int unsigned NodeBits = (1 << NodeMaxLog2) - 1;  // stages below a fast node

  typedef logic [SlotWidth-1:0] slot_t;
  typedef slot_t [Stages-1:0] row_t;

  function automatic int unsigned stage_offset(int unsigned stage);
    return (1 << stage) - 1;
  endfunction

  // STATE
  row_t ptr_row[L_MAX];
  logic [StoreBits-1:0] store[L_MAX];  // data only, reset below a fast node
  logic [L_MAX-1:0] gclk;

  // MAP AND COMMIT SOURCES
  logic map_take;
  logic write_take;
  slot_t [L_MAX-1:0] parent;
  logic [L_MAX-1:0] commit_live;

  assign map_take   = surv.valid && surv.info;
  assign write_take = ps.commit && ps.commit_write;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      parent[q] = surv.parent[q][SlotWidth-1:0];
      commit_live[q] = ps.live[q];
    end
  end

  // POINTER ROWS
  // A commit never shares a cycle with a map, so the two updates need no priority.
  always_ff @(posedge clk) begin
    if (!rst_n || ps.start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < Stages; k++) ptr_row[q][k] <= slot_t'(q);
      end
    end else if (map_take) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (surv.live[q]) ptr_row[q] <= ptr_row[parent[q]];
      end
    end else if (write_take) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (commit_live[q]) ptr_row[q][ps.commit_stage] <= slot_t'(q);
      end
    end
  end

  // PER-PATH COMBINE AND STORE
  // The chain starts from the node's own partial sums at its stage and folds in the stored
  // left sums of every stage up to the one that the commit completes.
  for (genvar q = 0; q < L_MAX; q++) begin : g_path
    logic [StoreBits-1:0] chain;  // partial sums of the node completed at each stage
    logic [StoreBits-1:0] write_mask;
    logic [StoreBits-1:0] store_next;
    logic [NodeBits-1:0] store_low_q;
    logic [StoreBits-1:NodeBits] store_high_q;
    logic [StoreBits-1:0] store_q;
    logic write;

    assign chain[0] = ps.commit_beta[q][0];
    for (genvar k = 0; k + 1 < Stages; k++) begin : g_chain
      localparam int unsigned Width = 1 << k;
      logic [  Width-1:0] left;
      logic [  Width-1:0] right;
      logic [2*Width-1:0] node;

      assign left = store[ptr_row[q][k]][stage_offset(k)+:Width];
      if (k == 0) begin : g_leaf
        assign right = ps.commit_beta[q][0];
      end else begin : g_inner
        assign right = g_chain[k-1].node;
      end
      if (k < NodeMaxLog2) begin : g_node
        assign node = ps.commit_size == NLog2Width'(k + 1) ?
            ps.commit_beta[q][2*Width-1:0] : {right, left ^ right};
      end else begin : g_above
        assign node = {right, left ^ right};
      end
      assign chain[stage_offset(k+1)+:2*Width] = node;
    end

    for (genvar k = 0; k < Stages; k++) begin : g_mask
      localparam int unsigned Width = 1 << k;
      assign write_mask[stage_offset(k)+:Width] = {Width{ps.commit_stage == NLog2Width'(k)}};
    end

    atl_clkgate u_gate (
        .clk    (clk),
        .en     (ps.path_en[q]),
        .test_en(1'b0),
        .gclk   (gclk[q])
    );

    assign write = write_take && commit_live[q];

    assign store_next = (store_q & ~write_mask) | (chain & write_mask);

    // Every commit reads the stored left sums of the stages below a fast node, and the node
    // select drops them. Synthesis can fold that select into a term that keeps an unwritten X
    // in a gate-level simulation, so these stages are cleared in reset. Every path clock runs
    // during reset.
    always_ff @(posedge gclk[q]) begin
      if (!rst_n) store_low_q <= '0;
      else if (write) store_low_q <= store_next[NodeBits-1:0];
    end

    always_ff @(posedge gclk[q]) begin
      if (write) store_high_q <= store_next[StoreBits-1:NodeBits];
    end

    assign store_q  = {store_high_q, store_low_q};
    assign store[q] = store_q;
  end

  // READ FOR G
  // Every slot reads the same stage and chunk, so each owner selects its chunk once and the
  // crossbar only picks owners.
  logic [PeNum-1:0] owner_chunk[L_MAX];

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      owner_chunk[q] = '0;
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ps.rd_stage == NLog2Width'(k)) begin
          if (k < PeNumLog2) begin
            for (int unsigned i = 0; i < (1 << k); i++) begin
              owner_chunk[q][i] = store[q][stage_offset(k)+i];
            end
          end else begin
            for (int unsigned c = 0; c < (1 << (k - PeNumLog2)); c++) begin
              if (ps.rd_chunk == (NMaxLog2 - PeNumLog2)'(c)) begin
                owner_chunk[q] = store[q][stage_offset(k)+c*PeNum+:PeNum];
              end
            end
          end
        end
      end
    end
  end

  logic [$clog2(Stages)-1:0] rd_stage;

  assign rd_stage = ps.rd_stage < NLog2Width'(Stages) ? $bits(rd_stage)'(ps.rd_stage) : '0;

  always_comb begin
    ps.rd_bits = '0;
    if (ps.rd_en) begin
      for (int unsigned p = 0; p < L_MAX; p++) ps.rd_bits[p] = owner_chunk[ptr_row[p][rd_stage]];
    end
  end

endmodule
