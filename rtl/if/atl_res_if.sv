// Result records from the scheduler to the result writer.
interface atl_res_if;
  import atl_pkg::*;

  logic valid;
  logic ready;
  logic [AxiAddrWidth-1:0] addr;  // result address + 32 x entry
  payload_t payload;
  record_tail_t tail;
  // Payload recovery of a found PBCH record
  cell_id_t cell_id;
  logic lmax64;

  // No record is waiting or in flight on AXI
  logic idle;

  modport sched(output valid, addr, payload, tail, cell_id, lmax64, input ready, idle);
  modport out(input valid, addr, payload, tail, cell_id, lmax64, output ready, idle);
endinterface
