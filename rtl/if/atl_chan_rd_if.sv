// Channel memory read port of rate recovery, used by the decoder core.
interface atl_chan_rd_if;
  import atl_pkg::*;

  // Two groups of sixteen LLRs per cycle; data is registered, one cycle after the address
  logic en;
  logic half;
  logic [NMaxLog2-PeNumLog2-1:0] addr_a;
  logic [NMaxLog2-PeNumLog2-1:0] addr_b;
  llr_t [PeNum-1:0] data_a;
  llr_t [PeNum-1:0] data_b;

  modport rrec(input en, half, addr_a, addr_b, output data_a, data_b);
  modport core(output en, half, addr_a, addr_b, input data_a, data_b);
endinterface
