// Partial-sum port between the SC controller and the partial-sum unit.
interface atl_psum_if;
  import atl_pkg::*;

  // Decode start, every pointer row names its own slot
  logic start;
  logic [LMax-1:0] live;
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  logic [LMax-1:0] path_en;  // clock enable of each slot's partial sums
  /* verilator lint_on UNUSEDSIGNAL */

  // Leaf commit. An information leaf commits in its survivor-map cycle with the parents and
  // bits of the map. A frozen leaf commits zero bits on the identity map.
  logic commit;
  logic commit_info;
  logic commit_write;  // low for the last leaf, whose partial sums are never read
  logic [NLog2Width-1:0] commit_stage;  // stage of the left node that the leaf completes

  // Left-child partial sums for g, sixteen per read, through each slot's pointer row
  logic rd_en;
  logic [NLog2Width-1:0] rd_stage;
  logic [NMaxLog2-PeNumLog2-1:0] rd_chunk;
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  logic [LMax-1:0][PeNum-1:0] rd_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  modport sc(
      output start, live, path_en, commit, commit_info, commit_write, commit_stage,
      output rd_en, rd_stage, rd_chunk,
      input rd_bits
  );

  modport psum(
      input start, live, path_en, commit, commit_info, commit_write, commit_stage,
      input rd_en, rd_stage, rd_chunk,
      output rd_bits
  );
endinterface
