// LLR stage arrays of one SC path, with one read port shared by every slot that points here.
module atl_sc_mem
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic gclk,

    // Write, own arrays only
    input logic wr_en,
    input logic [NLog2Width-1:0] wr_stage,
    input logic [NMaxLog2-PeNumLog2-1:0] wr_chunk,
    input llr_t [PeNum-1:0] wr_data,

    // Read of a single-cycle node input, both halves
    input  logic [PeNumLog2:0] near_stage,  // one-hot, bit s - 1 for stage s
    output llr_t [  PeNum-1:0] near_a,
    output llr_t [  PeNum-1:0] near_b,

    // Read of a sixteen-output beat of a wider stage
    input logic [NLog2Width-1:0] far_stage,
    input logic [NMaxLog2-PeNumLog2-1:0] far_chunk,
    output llr_t [PeNum-1:0] far_a,
    output llr_t [PeNum-1:0] far_b
);

  localparam int unsigned Stages = $clog2(N_MAX);
  localparam int unsigned StoreLlrs = (1 << Stages) - 1;  // stage w at 2^w - 1
  localparam int unsigned DirectStage = PeNumLog2 + 1;

  typedef logic [NMaxLog2-PeNumLog2-1:0] chunk_t;

  llr_t mem[StoreLlrs];

  // WRITE
  always_ff @(posedge gclk) begin
    if (wr_en) begin
      for (int unsigned w = 0; w < Stages; w++) begin
        for (int unsigned j = 0; j < (1 << w); j++) begin
          if (wr_stage == NLog2Width'(w) && wr_chunk == chunk_t'(j / PeNum)) begin
            mem[(1<<w)-1+j] <= wr_data[j%PeNum];
          end
        end
      end
    end
  end

  // READ
  // The two reads are separate so that the chunk select of the wide stages stays out of the
  // single-cycle f loop. Both outputs are zero when their stage is not selected.
  always_comb begin
    near_a = '0;
    near_b = '0;
    for (int unsigned s = 1; s <= DirectStage && s < Stages; s++) begin
      for (int unsigned j = 0; j < (1 << (s - 1)); j++) begin
        near_a[j] = near_a[j] | (mem[(1<<s)-1+j] & {LlrWidth{near_stage[s-1]}});
        near_b[j] = near_b[j] | (mem[(1<<s)-1+(1<<(s-1))+j] & {LlrWidth{near_stage[s-1]}});
      end
    end
  end

  always_comb begin
    far_a = '0;
    far_b = '0;
    for (int unsigned s = DirectStage + 1; s < Stages; s++) begin
      if (far_stage == NLog2Width'(s)) begin
        for (int unsigned j = 0; j < (1 << (s - 1)); j++) begin
          if (far_chunk == chunk_t'(j / PeNum)) begin
            far_a[j%PeNum] = mem[(1<<s)-1+j];
            far_b[j%PeNum] = mem[(1<<s)-1+(1<<(s-1))+j];
          end
        end
      end
    end
  end

endmodule
