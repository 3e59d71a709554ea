// LLR store read port and written maps, used by rate recovery.
interface atl_llr_rd_if;
  import atl_pkg::*;

  // Request, one REG word per cycle from a sealed half
  logic req;
  logic half;
  store_addr_t addr;  // store CCE x 6 + REG word

  // Data returns with rvalid, in request order, a fixed latency after req
  logic rvalid;
  reg_word_t rdata;  // LLR j of the REG in bits 6j+5:6j

  // One bit per store CCE of each half
  logic [1:0][StoreCces-1:0] written;

  modport llrbuf(input req, half, addr, output rvalid, rdata, written);
  modport rrec(output req, half, addr, input rvalid, rdata, written);
  modport sched(input written);
endinterface
