// Status FIFO read port of the result writer, popped through the registers.
interface atl_stat_if;
  import atl_pkg::*;

  logic pop;  // one cycle, only when not empty
  status_word_t data;  // head of the FIFO
  logic empty;
  logic [StatusLevelWidth-1:0] level;

  modport regs(output pop, input data, empty, level);
  modport out(input pop, output data, empty, level);
endinterface
