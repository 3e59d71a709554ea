// Result records from the scheduler to the result writer.
interface atl_res_if;
  import atl_pkg::*;

  logic valid;
  logic ready;
  logic [AxiAddrWidth-1:0] addr;  // result address + 32 x entry
  payload_t payload;
  record_tail_t tail;

  // No record is waiting or in flight on AXI
  logic idle;

  modport sched(output valid, addr, payload, tail, input ready, idle);
  modport out(input valid, addr, payload, tail, output ready, idle);
endinterface
