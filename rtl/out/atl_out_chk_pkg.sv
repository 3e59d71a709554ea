// Result record packing for the checks of the result writer.
package atl_out_chk_pkg;
  import atl_pkg::*;

  localparam int unsigned RecordWidth = RecordBytes * 8;

  /* verilator lint_off UNUSEDSIGNAL */  // the reserved fields of the tail stay zero
  // Record fields by bit position
  function automatic logic [RecordWidth-1:0] record_bits(payload_t payload, record_tail_t tail);
    logic [RecordWidth-1:0] bits;
    bits = '0;
    bits[139:0] = payload;
    bits[140] = tail.pbch;
    bits[141] = tail.uci;
    bits[147:144] = tail.status;
    bits[150:148] = tail.rnti_idx;
    bits[151] = tail.escalated;
    bits[153:152] = tail.lsize;
    bits[159:154] = tail.entry;
    bits[175:160] = tail.metric;
    bits[191:176] = tail.cycles;
    bits[199:192] = tail.a;
    bits[215:208] = tail.seq;
    bits[217:216] = tail.llr_sum_hi;
    bits[239:224] = tail.rnti;
    bits[255:240] = tail.llr_sum;
    if (tail.pbch && tail.status == ST_FOUND) bits[139:32] = '0;
    return bits;
  endfunction

  // The recovered payload of a found PBCH record is left out of the mask, because
  // a_pbch_payload checks it in simulation by encoding it again.
  function automatic logic [RecordWidth-1:0] record_mask(record_tail_t tail);
    logic [RecordWidth-1:0] mask;
    mask = '1;
    if (tail.pbch && tail.status == ST_FOUND) mask[31:0] = '0;
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
