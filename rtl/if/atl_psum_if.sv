// Partial-sum port between the SC controller and the partial-sum unit.
interface atl_psum_if;
  import atl_pkg::*;

  // Decode start, every pointer row names its own slot
  logic start;
  logic [LMax-1:0] live;
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  logic [LMax-1:0] path_en;  // clock enable of each slot's partial sums
  /* verilator lint_on UNUSEDSIGNAL */

  // Pointer rows follow every information survivor map on the survivor bus by themselves.
  // A node commit comes at least one cycle after the node's last map, never in a map cycle,
  // and writes the node's partial sums beta of every live slot combined up to commit_stage.
  logic commit;
  logic commit_write;  // low for the last node, whose partial sums are never read
  logic [NLog2Width-1:0] commit_size;  // stage of the node, 0 for a leaf, at most 4
  logic [NLog2Width-1:0] commit_stage;  // stage of the left node that the commit completes
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  logic [LMax-1:0][NodeMax-1:0] commit_beta;  // bit i is beta(i) of the node
  /* verilator lint_on UNUSEDSIGNAL */

  // Left-child partial sums for g, sixteen per read, through each slot's pointer row
  logic rd_en;
  logic [NLog2Width-1:0] rd_stage;
  logic [NMaxLog2-PeNumLog2-1:0] rd_chunk;
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  logic [LMax-1:0][PeNum-1:0] rd_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  modport sc(
      output start, live, path_en, commit, commit_write, commit_size, commit_stage, commit_beta,
      output rd_en, rd_stage, rd_chunk,
      input rd_bits
  );

  modport psum(
      input start, live, path_en, commit, commit_write, commit_size, commit_stage, commit_beta,
      input rd_en, rd_stage, rd_chunk,
      output rd_bits
  );
endinterface
