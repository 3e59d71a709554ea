// Event pulses counted by the registers and raised as interrupt causes.
interface atl_evt_if;
  import atl_pkg::*;

  logic stream_err;  // malformed packet dropped
  logic desc_err;  // descriptor beat with an error response
  logic invalid;  // invalid descriptor
  logic llr_missing;  // candidate with an unwritten CCE
  logic [CtxNum-1:0] budget;  // cycle budget of each context ran out
  logic slot_done;  // every entry of a slot has its record
  logic escalated;  // job decoded again at L = 8
  logic dci_found;  // DCI record with status FOUND written
  logic pbch_found;  // PBCH record with status FOUND written
  logic uci_found;  // UCI record with status FOUND written
  logic result_err;  // record write with an error response
  logic fifo_overflow;  // status word dropped

  modport llrbuf(output stream_err);
  modport sched(output desc_err, invalid, llr_missing, budget, slot_done, escalated);
  modport out(output dci_found, pbch_found, uci_found, result_err, fifo_overflow);
  modport regs(
      input stream_err, desc_err, invalid, llr_missing, budget, slot_done,
      input escalated, dci_found, pbch_found, uci_found, result_err, fifo_overflow
  );
endinterface
