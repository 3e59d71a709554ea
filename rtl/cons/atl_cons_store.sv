// Construction cache entries in register-file macros, with the decoder's read port.
module atl_cons_store
  import atl_pkg::*;
#(
    parameter int unsigned ChunkLanes = 32,
    parameter int unsigned PiLanes = 8,
    localparam int unsigned ChunkNum = NMax / ChunkLanes,
    localparam int unsigned ChunkWidth = $clog2(ChunkNum),
    localparam int unsigned GroupsPerChunk = ChunkLanes / PeNum,
    localparam int unsigned PiWords = (KMax + PiLanes - 1) / PiLanes,
    localparam int unsigned PiWordWidth = $clog2(PiWords)
) (
    input logic clk,
    input logic rst_n,

    // BUILD WRITES
    input logic [CacheIdxWidth-1:0] build_entry,
    input logic frozen_we,
    input logic [ChunkWidth-1:0] frozen_waddr,  // 32 positions per chunk
    input logic [ChunkLanes-1:0] frozen_wdata,
    input node_word_t [GroupsPerChunk-1:0] node_wdata,  // classes of the chunk's groups
    input logic pi_we,
    input logic [PiWordWidth-1:0] pi_waddr,
    input k_t [PiLanes-1:0] pi_wdata,
    input logic pc_we,
    input logic pc_valid,  // the entry has PC bits
    input logic [NMaxLog2-1:0] pc_position[UciPcNum],

    // DECODER READS
    atl_cons_rd_if.cons rd
);

  localparam int unsigned GroupSelectWidth = $clog2(GroupsPerChunk);
  localparam int unsigned FrozenAddrWidth = NMaxLog2 - PeNumLog2;
  localparam int unsigned FrozenRows = CacheEntries * ChunkNum;
  localparam int unsigned FrozenRowWidth = CacheIdxWidth + ChunkWidth;
  localparam int unsigned PiLaneWidth = $clog2(PiLanes);
  localparam int unsigned PiRows = CacheEntries << PiWordWidth;
  localparam int unsigned PiRowWidth = CacheIdxWidth + PiWordWidth;

  typedef struct packed {
    node_word_t node;
    logic [PeNum-1:0] frozen;
  } group_word_t;

  typedef group_word_t [GroupsPerChunk-1:0] chunk_word_t;
  typedef k_t [PiLanes-1:0] pi_word_t;

  // The decoder reads the frozen map from group 0 and the interleaver sequence from value 0, in
  // order, one step at a time. The first chunk and the first Pi word of every entry are kept in
  // flops, and each later word is fetched from its macro when the decoder enters the word
  // before it, so every read is answered from flops one cycle after the address.

  // READ ENTRY
  // Reads select on a copy of the entry from the cycle before, so the port drives one
  // register instead of the head and PC selects. The entry is held for the whole decode and
  // is presented at least one cycle ahead of the first read of either sequence.
  logic [CacheIdxWidth-1:0] read_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) read_entry <= '0;
    else read_entry <= rd.entry;
  end

  // FROZEN MAP AND NODE CLASSES
  // One macro per group of a chunk, one row per chunk of every entry
  chunk_word_t frozen_wword;
  chunk_word_t frozen_rword;
  logic frozen_re;
  logic [FrozenRowWidth-1:0] frozen_raddr;
  logic [FrozenRowWidth-1:0] frozen_waddr_row;

  for (genvar g = 0; g < GroupsPerChunk; g++) begin : g_group
    assign frozen_wword[g].frozen = frozen_wdata[g*PeNum+:PeNum];
    assign frozen_wword[g].node   = node_wdata[g];

    atl_ram_1r1w #(
        .DEPTH(FrozenRows),
        .WIDTH($bits(group_word_t))
    ) u_frozen_ram (
        .clk  (clk),
        .re   (frozen_re),
        .raddr(frozen_raddr),
        .rdata(frozen_rword[g]),
        .we   (frozen_we),
        .waddr(frozen_waddr_row),
        .wdata(frozen_wword[g])
    );
  end

  assign frozen_waddr_row = {build_entry, frozen_waddr};

  chunk_word_t frozen_head[CacheEntries];  // chunk 0

  always_ff @(posedge clk) begin
    if (frozen_we && frozen_waddr == '0) frozen_head[build_entry] <= frozen_wword;
  end

  // Frozen reads
  logic [ChunkWidth-1:0] read_chunk;
  logic [GroupSelectWidth-1:0] read_group;
  logic read_first;
  logic frozen_fetch;
  logic frozen_land;
  logic [CacheIdxWidth-1:0] frozen_fetch_entry;
  logic [ChunkWidth-1:0] frozen_fetch_chunk;
  chunk_word_t chunk_next;  // fetched chunk
  chunk_word_t chunk_q;  // chunk being read
  chunk_word_t chunk_enter;

  assign read_chunk = rd.frozen_addr[FrozenAddrWidth-1:GroupSelectWidth];
  assign read_group = rd.frozen_addr[GroupSelectWidth-1:0];
  assign read_first = read_chunk == '0;

  // A chunk is entered at its first group, at the earliest in the cycle its fetch lands
  always_comb begin
    if (read_first) chunk_enter = frozen_head[read_entry];
    else if (frozen_land) chunk_enter = frozen_rword;
    else chunk_enter = chunk_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_fetch <= 1'b0;
      frozen_land  <= 1'b0;
    end else begin
      frozen_fetch <= rd.frozen_en && read_group == '0 && read_chunk != ChunkWidth'(ChunkNum - 1);
      frozen_land  <= frozen_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.frozen_en && read_group == '0) begin
      frozen_fetch_entry <= read_entry;
      frozen_fetch_chunk <= read_chunk + 1'b1;
      chunk_q <= chunk_enter;
    end
    if (frozen_land) chunk_next <= frozen_rword;
  end

  assign frozen_re = frozen_fetch;
  assign frozen_raddr = {frozen_fetch_entry, frozen_fetch_chunk};

  // INTERLEAVER SEQUENCE
  // One macro, one row per word of every entry
  pi_word_t pi_rword;
  logic pi_re;
  logic [PiRowWidth-1:0] pi_raddr;

  atl_ram_1r1w #(
      .DEPTH(PiRows),
      .WIDTH($bits(pi_word_t))
  ) u_pi_ram (
      .clk  (clk),
      .re   (pi_re),
      .raddr(pi_raddr),
      .rdata(pi_rword),
      .we   (pi_we),
      .waddr({build_entry, pi_waddr}),
      .wdata(pi_wdata)
  );

  pi_word_t pi_head[CacheEntries];  // word 0

  always_ff @(posedge clk) begin
    if (pi_we && pi_waddr == '0) pi_head[build_entry] <= pi_wdata;
  end

  // Pi reads. A word lasts eight reads, so its successor has landed before it is entered.
  logic [PiWordWidth-1:0] read_word;
  logic [PiLaneWidth-1:0] read_lane;
  logic pi_fetch;
  logic pi_land;
  logic [CacheIdxWidth-1:0] pi_fetch_entry;
  logic [PiWordWidth-1:0] pi_fetch_word;
  pi_word_t pi_next;  // fetched word
  pi_word_t pi_q;  // word being read
  pi_word_t pi_enter;
  pi_word_t pi_source;

  assign read_word = PiWordWidth'(rd.pi_addr >> PiLaneWidth);
  assign read_lane = rd.pi_addr[PiLaneWidth-1:0];
  assign pi_enter  = read_word == '0 ? pi_head[read_entry] : pi_next;
  assign pi_source = read_lane == '0 ? pi_enter : pi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pi_fetch <= 1'b0;
      pi_land  <= 1'b0;
    end else begin
      pi_fetch <= rd.pi_en && read_lane == '0 && read_word != PiWordWidth'(PiWords - 1);
      pi_land  <= pi_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.pi_en && read_lane == '0) begin
      pi_fetch_entry <= read_entry;
      pi_fetch_word <= read_word + 1'b1;
      pi_q <= pi_enter;
    end
    if (pi_land) pi_next <= pi_rword;
  end

  assign pi_re = pi_fetch;
  assign pi_raddr = {pi_fetch_entry, pi_fetch_word};

  // PC POSITIONS
  // At most three per entry, so they are listed in flops and decoded on the read
  logic [CacheEntries-1:0] pc_entry_valid;
  logic [NMaxLog2-1:0] pc_entry_position[CacheEntries][UciPcNum];
  logic [PeNum-1:0] pc_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc_entry_valid <= '0;
    end else if (pc_we) begin
      pc_entry_valid[build_entry] <= pc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pc_we) pc_entry_position[build_entry] <= pc_position;
  end

  always_comb begin
    pc_read = '0;
    for (int unsigned i = 0; i < UciPcNum; i++) begin
      if (pc_entry_valid[read_entry] &&
          pc_entry_position[read_entry][i][NMaxLog2-1:PeNumLog2] == rd.frozen_addr) begin
        pc_read[pc_entry_position[read_entry][i][PeNumLog2-1:0]] = 1'b1;
      end
    end
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.frozen_data <= '0;
      rd.pc_data <= '0;
      rd.node_data <= '0;
      rd.pi_data <= '0;
    end else begin
      if (rd.frozen_en) begin
        rd.frozen_data <= read_group == '0 ? chunk_enter[0].frozen : chunk_q[read_group].frozen;
        rd.pc_data     <= pc_read;
        rd.node_data   <= read_group == '0 ? chunk_enter[0].node : chunk_q[read_group].node;
      end
      if (rd.pi_en) rd.pi_data <= pi_source[read_lane];
    end
  end

endmodule
