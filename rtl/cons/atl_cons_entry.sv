// Frozen map and interleaver sequence of one construction cache entry.
module atl_cons_entry
  import atl_pkg::*;
#(
    parameter int unsigned ChunkLanes = 32,
    parameter int unsigned PiLanes = 8,
    localparam int unsigned ChunkNum = NMax / ChunkLanes,
    localparam int unsigned ChunkWidth = $clog2(ChunkNum),
    localparam int unsigned PiWords = (KMax + PiLanes - 1) / PiLanes,
    localparam int unsigned PiWordWidth = $clog2(PiWords),
    localparam int unsigned FrozenAddrWidth = NMaxLog2 - PeNumLog2
) (
    input logic clk,

    // BUILD WRITES
    input logic frozen_we,
    input logic [ChunkWidth-1:0] frozen_waddr,  // 32 positions per chunk
    input logic [ChunkLanes-1:0] frozen_wdata,
    input node_word_t [ChunkLanes/NodeMax-1:0] node_wdata,  // classes of the chunk's groups
    input logic pi_we,
    input logic [PiWordWidth-1:0] pi_waddr,
    input k_t [PiLanes-1:0] pi_wdata,

    // READS
    input  logic       [FrozenAddrWidth-1:0] frozen_raddr,
    output logic       [          PeNum-1:0] frozen_rdata,
    output node_word_t                       node_rdata,
    input  k_t                               pi_raddr,
    output k_t                               pi_rdata
);

  localparam int unsigned FrozenWords = NMax / PeNum;
  localparam int unsigned WordsPerChunk = ChunkLanes / PeNum;
  localparam int unsigned WordSelectWidth = $clog2(WordsPerChunk);
  localparam int unsigned PiLaneWidth = $clog2(PiLanes);

  // Flops rather than a one-port macro, because a build writes one entry while the core reads
  // another. Arrays are per entry (512, 1,440 and 1,344 bits) to keep each under 4,096 bits.
  logic [PeNum-1:0] frozen_words[FrozenWords];
  node_word_t node_words[FrozenWords];
  k_t [PiLanes-1:0] pi_words[PiWords];

  // WRITES
  always_ff @(posedge clk) begin
    if (frozen_we) begin
      for (int unsigned w = 0; w < WordsPerChunk; w++) begin
        frozen_words[{frozen_waddr, WordSelectWidth'(w)}] <= frozen_wdata[w*PeNum+:PeNum];
        node_words[{frozen_waddr, WordSelectWidth'(w)}]   <= node_wdata[w];
      end
    end
    if (pi_we) pi_words[pi_waddr] <= pi_wdata;
  end

  // READS
  logic [KWidth-PiLaneWidth-1:0] pi_word_index;
  logic [PiLaneWidth-1:0] pi_lane;

  assign pi_word_index = pi_raddr[KWidth-1:PiLaneWidth];
  assign pi_lane = pi_raddr[PiLaneWidth-1:0];

  assign frozen_rdata = frozen_words[frozen_raddr];
  assign node_rdata = node_words[frozen_raddr];

  always_comb begin
    pi_rdata = '0;
    if (32'(pi_word_index) < PiWords) pi_rdata = pi_words[PiWordWidth'(pi_word_index)][pi_lane];
  end

endmodule
