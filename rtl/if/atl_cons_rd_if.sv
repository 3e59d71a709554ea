// Construction cache read ports, used by the decoder core.
interface atl_cons_rd_if;
  import atl_pkg::*;

  // Each sequence is read in order from address 0, one step at a time, on one entry, because
  // the construction unit fetches the next word from its macro ahead of the read. The unit
  // selects on a registered copy of the entry, so a new entry must be presented at least one
  // cycle before the first read on it.
  logic [CacheIdxWidth-1:0] entry;  // held for the whole decode

  // Frozen map, sixteen leaves per read, one cycle latency; bit i is leaf 16 x addr + i.
  // node_data holds the classes of the tree nodes over the same sixteen leaves. A PC leaf of
  // a UCI entry is set in both frozen_data and pc_data, and no fast node holds one.
  logic frozen_en;
  logic [NMaxLog2-PeNumLog2-1:0] frozen_addr;
  logic [PeNum-1:0] frozen_data;
  logic [PeNum-1:0] pc_data;
  node_word_t node_data;

  // Interleaver sequence, one cycle latency: information bit j in decoding order
  // carries bit pi_data of the CRC-coded block (payload when below A, else CRC bit pi_data - A)
  logic pi_en;
  k_t pi_addr;
  k_t pi_data;

  modport cons(
      input entry, frozen_en, frozen_addr, pi_en, pi_addr,
      output frozen_data, pc_data, node_data, pi_data
  );
  modport frozen_rd(output entry, frozen_en, frozen_addr, input frozen_data, pc_data, node_data);
  modport pi_rd(output pi_en, pi_addr, input pi_data);
endinterface
