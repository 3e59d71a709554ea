// Record writer of the scheduler: one record per entry of a job, one entry per cycle.
module atl_sched_report
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_res_if.sched res,

    // Head slot
    input logic      [AxiAddrWidth-1:5] result_row,   // result address without its low bits
    input logic      [    SeqWidth-1:0] seq,
    input rnti_t     [     RntiNum-1:0] rnti,
    input pbch_cfg_t [     PbchNum-1:0] pbch,
    input logic                         release_slot,

    // Job to report, taken while ready
    input  logic                        load,
    output logic                        ready,
    input  logic                        load_pbch,       // PBCH job, one record at row 64 + entry
    input  logic                        load_uci,        // UCI job, one record at row 66 + entry
    input  entry_t                      load_entry,      // first entry of the job, or its index
    input  status_e                     load_status,
    input  logic                        load_decoded,    // FOUND or NOT_FOUND per entry mask
    input  a_t                          load_a,
    input  lsize_e                      load_lsize,
    input  logic                        load_escalated,
    input  logic      [CyclesWidth-1:0] load_cycles,
    input  metric_t                     load_metric,
    input  rnti_idx_t                   load_rnti_idx,
    input  llr_sum_t                    load_llr_sum,

    // Payload of a decoded job, held until done
    input payload_t payload,

    // Member walk through the table
    output entry_t     member,
    input  entry_t     member_next,
    input  logic       member_last,
    input  rnti_mask_t member_mask,

    output logic                     done,              // last record of the job loaded
    output logic                     idle,              // no job walked and no record waiting
    output logic [     EntryWidth:0] record_count,      // table records taken in the head slot
    output logic [      PbchNum-1:0] pbch_recorded,     // PBCH records taken in the head slot
    output logic [UciCountWidth-1:0] uci_record_count,  // UCI records taken in the head slot
    output logic                     llr_missing,
    output logic                     pbch_invalid
);

  localparam payload_t PbchPayloadMask = payload_t'({PbchA{1'b1}});
  localparam int unsigned RowWidth = 7;
  localparam logic [RowWidth-1:0] UciRow = RowWidth'(UciRecordBase);

  // WALK
  logic walk_busy_q;
  logic walk_pbch_q;
  logic walk_uci_q;
  logic walk_single;
  llr_sum_t walk_llr_sum_q;
  entry_t walk_entry_q;
  status_e walk_status_q;
  logic walk_decoded_q;
  a_t walk_a_q;
  lsize_e walk_lsize_q;
  logic walk_escalated_q;
  logic [CyclesWidth-1:0] walk_cycles_q;
  metric_t walk_metric_q;
  rnti_idx_t walk_rnti_idx_q;
  logic record_valid_q;
  logic record_free;
  logic step;

  assign record_free = !record_valid_q || res.ready;
  assign step = walk_busy_q && record_free;
  assign ready = !walk_busy_q;
  assign walk_single = walk_pbch_q || walk_uci_q;
  assign done = step && (member_last || walk_single);
  assign member = walk_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_q  <= 1'b0;
      walk_entry_q <= '0;
    end else if (load) begin
      walk_busy_q  <= 1'b1;
      walk_entry_q <= load_entry;
    end else if (step) begin
      if (member_last || walk_single) walk_busy_q <= 1'b0;
      walk_entry_q <= member_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      walk_status_q <= load_status;
      walk_decoded_q <= load_decoded;
      walk_a_q <= load_a;
      walk_lsize_q <= load_lsize;
      walk_escalated_q <= load_escalated;
      walk_cycles_q <= load_cycles;
      walk_metric_q <= load_metric;
      walk_rnti_idx_q <= load_rnti_idx;
      walk_pbch_q <= load_pbch;
      walk_uci_q <= load_uci;
      walk_llr_sum_q <= load_llr_sum;
    end
  end

  // RECORD
  // A decoded job found its DCI for an entry only when the winning RNTI is in the entry's mask.
  // PBCH and UCI jobs have no RNTI and report their own outcome.
  logic member_found;
  payload_t record_payload;
  record_tail_t record_tail;
  logic [RowWidth-1:0] record_offset;
  logic [AxiAddrWidth-6:0] record_row;
  cell_id_t record_cell_id_q;
  logic record_lmax64_q;
  logic [AxiAddrWidth-1:0] record_addr_q;
  payload_t record_payload_q;
  record_tail_t record_tail_q;

  assign member_found = walk_decoded_q && walk_status_q == ST_FOUND &&
      (walk_single || member_mask[walk_rnti_idx_q]);

  always_comb begin
    record_tail = '0;
    record_payload = '0;
    record_tail.pbch = walk_pbch_q;
    record_tail.uci = walk_uci_q;
    record_tail.seq = seq;
    record_tail.entry = walk_entry_q;
    record_tail.a = walk_a_q;
    record_tail.status = walk_status_q;
    record_tail.escalated = walk_escalated_q;
    record_tail.lsize = walk_lsize_q;
    record_tail.cycles = walk_cycles_q;
    record_tail.metric = walk_metric_q;
    if (walk_decoded_q && !member_found) record_tail.status = ST_NOT_FOUND;
    if (member_found && walk_pbch_q) begin
      record_payload = payload & PbchPayloadMask;
    end else if (member_found && walk_uci_q) begin
      record_payload = payload;
    end else if (member_found) begin
      record_payload = payload;
      record_tail.rnti_idx = walk_rnti_idx_q;
      record_tail.rnti = rnti[walk_rnti_idx_q];
    end
    if (walk_single && (record_tail.status == ST_FOUND || record_tail.status == ST_NOT_FOUND)) begin
      {record_tail.llr_sum_hi, record_tail.llr_sum} = walk_llr_sum_q;
    end
  end

  // PBCH rows follow the 64 table rows, and UCI rows the two PBCH rows
  assign record_offset = walk_uci_q ? UciRow + RowWidth'(walk_entry_q) :
      {walk_pbch_q, walk_entry_q};
  assign record_row = result_row + (AxiAddrWidth - 5)'(record_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_count <= '0;
      pbch_recorded <= '0;
      uci_record_count <= '0;
      llr_missing <= 1'b0;
      pbch_invalid <= 1'b0;
    end else begin
      if (step) record_valid_q <= 1'b1;
      else if (res.ready) record_valid_q <= 1'b0;
      if (record_valid_q && res.ready) begin
        if (record_tail_q.pbch) pbch_recorded[record_tail_q.entry[0]] <= 1'b1;
        else if (record_tail_q.uci) uci_record_count <= uci_record_count + 1'b1;
        else record_count <= record_count + 1'b1;
      end
      if (release_slot) begin
        record_count <= '0;
        pbch_recorded <= '0;
        uci_record_count <= '0;
      end
      llr_missing  <= step && walk_status_q == ST_LLR_MISSING;
      // Table entries are counted INVALID by the descriptor checks
      pbch_invalid <= step && walk_pbch_q && walk_status_q == ST_INVALID;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      record_addr_q <= {record_row, 5'b00000};
      record_payload_q <= record_payload;
      record_tail_q <= record_tail;
      record_cell_id_q <= walk_pbch_q ? pbch[walk_entry_q[0]].cell_id : '0;
      record_lmax64_q <= walk_pbch_q && pbch[walk_entry_q[0]].lmax64;
    end
  end

  assign idle = !walk_busy_q && !record_valid_q;

  assign res.valid = record_valid_q;
  assign res.addr = record_addr_q;
  assign res.payload = record_payload_q;
  assign res.tail = record_tail_q;
  assign res.cell_id = record_cell_id_q;
  assign res.lmax64 = record_lmax64_q;

endmodule
