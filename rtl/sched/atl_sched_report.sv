// Record writer of the scheduler: one record per entry of a job, one entry per cycle.
module atl_sched_report
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_res_if.sched res,

    // Head slot
    input logic [AxiAddrWidth-1:5] result_row,  // result address without its low bits
    input logic [    SeqWidth-1:0] seq,
    input rnti_t [    RntiNum-1:0] rnti,
    input logic                    release_slot,

    // Job to report, taken while ready
    input  logic                   load,
    output logic                   ready,
    input  entry_t                 load_entry,        // first entry of the job
    input  status_e                load_status,
    input  logic                   load_decoded,      // FOUND or NOT_FOUND per entry mask
    input  a_t                     load_a,
    input  lsize_e                 load_lsize,
    input  logic                   load_escalated,
    input  logic [CyclesWidth-1:0] load_cycles,
    input  metric_t                load_metric,
    input  rnti_idx_t              load_rnti_idx,

    // Payload of a decoded job, held until done
    input payload_t payload,

    // Member walk through the table
    output entry_t     member,
    input  entry_t     member_next,
    input  logic       member_last,
    input  rnti_mask_t member_mask,

    output logic                 done,          // last record of the job loaded
    output logic                 idle,          // no job walked and no record waiting
    output logic [EntryWidth:0]  record_count,  // records taken in the head slot
    output logic                 llr_missing
);

  // WALK
  logic walk_busy_q;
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
  assign done = step && member_last;
  assign member = walk_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_entry_q <= '0;
    end else if (load) begin
      walk_busy_q  <= 1'b1;
      walk_entry_q <= load_entry;
    end else if (step) begin
      if (member_last) walk_busy_q <= 1'b0;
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
    end
  end

  // RECORD
  // A decoded job found its DCI for an entry only when the winning RNTI is in the entry's mask.
  logic member_found;
  payload_t record_payload;
  record_tail_t record_tail;
  logic [AxiAddrWidth-6:0] record_row;
  logic [AxiAddrWidth-1:0] record_addr_q;
  payload_t record_payload_q;
  record_tail_t record_tail_q;

  assign member_found = walk_decoded_q && walk_status_q == ST_FOUND && member_mask[walk_rnti_idx_q];

  always_comb begin
    record_tail = '0;
    record_payload = '0;
    record_tail.seq = seq;
    record_tail.entry = walk_entry_q;
    record_tail.a = walk_a_q;
    record_tail.status = walk_status_q;
    record_tail.escalated = walk_escalated_q;
    record_tail.lsize = walk_lsize_q;
    record_tail.cycles = walk_cycles_q;
    record_tail.metric = walk_metric_q;
    if (walk_decoded_q && !member_found) record_tail.status = ST_NOT_FOUND;
    if (member_found) begin
      record_payload = payload;
      record_tail.rnti_idx = walk_rnti_idx_q;
      record_tail.rnti = rnti[walk_rnti_idx_q];
    end
  end

  assign record_row = result_row + (AxiAddrWidth - 5)'(walk_entry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_count <= '0;
      llr_missing <= 1'b0;
    end else begin
      if (step) record_valid_q <= 1'b1;
      else if (res.ready) record_valid_q <= 1'b0;
      if (record_valid_q && res.ready) record_count <= record_count + 1'b1;
      if (release_slot) record_count <= '0;
      llr_missing <= step && walk_status_q == ST_LLR_MISSING;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      record_addr_q <= {record_row, 5'b00000};
      record_payload_q <= record_payload;
      record_tail_q <= record_tail;
    end
  end

  assign idle = !walk_busy_q && !record_valid_q;

  assign res.valid = record_valid_q;
  assign res.addr = record_addr_q;
  assign res.payload = record_payload_q;
  assign res.tail = record_tail_q;

endmodule
