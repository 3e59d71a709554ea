// Assertions for the result writer.
module atl_out_chk
  import atl_pkg::*;
  import atl_out_chk_pkg::*;
#(
    parameter int unsigned Outstanding   = 4,
    parameter int unsigned OutLevelWidth = 3
) (
    input logic clk,
    input logic rst_n,

    input logic res_valid,
    input logic res_ready,
    input logic res_idle,
    input logic [AxiAddrWidth-1:5] res_line,  // result address without its low bits
    input payload_t res_payload,
    input record_tail_t res_tail,
    input cell_id_t res_cell_id,
    input logic res_lmax64,
    input logic pbch_found,
    input payload_t payload,  // as written

    input logic awvalid,
    input logic awready,
    input logic [AxiIdWidth-1:0] awid,
    input logic [AxiAddrWidth-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic bresp_error,  // bresp[1], SLVERR or DECERR

    input logic pop,
    input logic empty,
    input logic [StatusLevelWidth-1:0] level,
    input logic [OutLevelWidth-1:0] outstanding,

    input logic evt_dci_found,
    input logic evt_pbch_found,
    input logic evt_uci_found,
    input logic evt_result_err,
    input logic evt_fifo_overflow
);

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready && !res_ready);

  // WRITE ADDRESS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      awvalid && !awready
  ) |-> awvalid && awaddr == $past(
      awaddr
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'd1 && awsize == 3'd4 && awburst == 2'b01
          && awcache == 4'b0011 && awprot == 3'b000 && awaddr[4:0] == '0);

  // WRITE DATA
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      wvalid && !wready
  ) |-> wvalid && wdata == $past(
      wdata
  ) && wlast == $past(
      wlast
  ));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // Beats taken so far, counted from reset: every even beat is the first of a record and
  // every odd beat its last. AXI defines wlast only while wvalid is high.
  logic second_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) second_beat <= 1'b0;
    else if (wvalid && wready) second_beat <= !second_beat;
  end

  a_w_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == second_beat);

  // WRITE RESPONSE AND OCCUPANCY
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bready |-> outstanding != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutLevelWidth'(Outstanding));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) res_idle |-> !awvalid && !wvalid && !bready);

  // STATUS FIFO
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // INTAKE
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      res_valid && !res_ready
  ) |-> res_valid);

  // PBCH PAYLOAD
  // The written payload is encoded again by 3GPP TS 38.212 sections 7.1.1 and 7.1.2, with the
  // Gold sequence stepped here rather than taken from the column tables of the design.
  localparam int unsigned GoldShift = 1600;
  localparam int unsigned GoldWidth = 31;

  function automatic logic [PbchScrambleBits-1:0] gold_sequence(cell_id_t cell_id);
    logic [GoldWidth-1:0] x1;
    logic [GoldWidth-1:0] x2;
    logic [PbchScrambleBits-1:0] scramble;
    x1 = GoldWidth'(1);
    x2 = GoldWidth'(cell_id);
    for (int unsigned n = 0; n < GoldShift + PbchScrambleBits; n++) begin
      if (n >= GoldShift) scramble[n-GoldShift] = x1[0] ^ x2[0];
      x1 = {x1[3] ^ x1[0], x1[GoldWidth-1:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[GoldWidth-1:1]};
    end
    return scramble;
  endfunction

  function automatic int unsigned interleaver_entry(int unsigned i);
    if (i == 0) return 14;
    if (i <= 6) return i - 1;
    if (i <= 23) return i + 8;
    return i - 18;
  endfunction

  function automatic logic [PbchA-1:0] pbch_encode(logic [PbchA-1:0] bits, cell_id_t cell_id,
                                                   logic lmax64);
    logic [PbchA-1:0] word;
    logic [PbchScrambleBits-1:0] scramble;
    int unsigned span;
    int unsigned phase;
    int unsigned j;
    for (int unsigned i = 0; i < PbchA; i++) begin
      word[atl_tables_pkg::PBCH_G[interleaver_entry(i)]] = bits[i];
    end
    scramble = gold_sequence(cell_id);
    span = lmax64 ? 26 : 29;
    phase = 2 * 32'(bits[25]) + 32'(bits[26]);
    j = 0;
    for (int unsigned i = 0; i < PbchA; i++) begin
      logic [4:0] position;
      logic skip;
      position = 5'(i);
      skip = position == atl_tables_pkg::PBCH_G[7] || position == atl_tables_pkg::PBCH_G[8]
          || position == atl_tables_pkg::PBCH_G[10];
      if (lmax64) begin
        skip = skip || position == atl_tables_pkg::PBCH_G[11]
            || position == atl_tables_pkg::PBCH_G[12] || position == atl_tables_pkg::PBCH_G[13];
      end
      if (!skip) begin
        word[i] ^= scramble[j+phase*span];
        j++;
      end
    end
    return word;
  endfunction

  logic pbch_check;
  logic [PbchA-1:0] pbch_coded;
  logic [PbchA-1:0] pbch_encoded;

  always_ff @(posedge clk) begin
    if (!rst_n) pbch_check <= 1'b0;
    else pbch_check <= res_valid && res_ready && pbch_found;
    if (res_valid && res_ready && pbch_found) begin
      pbch_coded   <= res_payload[PbchA-1:0];
      pbch_encoded <= pbch_encode(payload[PbchA-1:0], res_cell_id, res_lmax64);
    end
  end

  a_pbch_payload :
  assert property (@(posedge clk) disable iff (!rst_n) pbch_check |-> pbch_encoded == pbch_coded);

  a_pbch_payload_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && pbch_found |-> payload[AMax-1:PbchA] == '0);

  a_payload_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !pbch_found |-> payload == res_payload);

  a_found_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {evt_dci_found, evt_pbch_found, evt_uci_found}
  ));

  // A UCI record is never a PBCH record, so its payload is written as handed over
  a_uci_not_pbch :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_tail.uci |-> !res_tail.pbch);

  // RECORD ORDER AND COUNTS
  // The counts of the formal harness: records taken, addresses taken, bursts whose second beat
  // was taken and responses, each modulo 16. The proof follows one record of its choice, and
  // here a ring of the records in flight holds every one of them.
  localparam int unsigned CountWidth = 4;
  localparam int unsigned RingSize = 1 << CountWidth;
  localparam int unsigned LineWidth = AxiAddrWidth - 5;
  localparam int unsigned LevelWidth = StatusLevelWidth;
  localparam int unsigned WaitWidth = 16;
  // The proof's bounds. They count only the writer's own cycles, so any subordinate meets them.
  localparam int unsigned ResponseCyclesMax = 7;
  localparam int unsigned IntakeCyclesMax = 3;

  typedef logic [CountWidth-1:0] count_t;

  logic take;
  logic b_take;
  logic w_burst_end;
  count_t taken_q;
  count_t aw_q;
  count_t w_q;
  count_t b_q;
  count_t aw_owed;
  count_t w_owed;
  count_t b_owed;

  assign take = res_valid && res_ready;
  assign b_take = bvalid && bready;
  assign w_burst_end = wvalid && wready && second_beat;
  assign aw_owed = taken_q - aw_q;
  assign w_owed = taken_q - w_q;
  assign b_owed = taken_q - b_q;

  // The subordinate holds the writer while it refuses an address or a beat, or owes the
  // response of the oldest record, whose address and both beats it has taken. AXI bounds none
  // of these waits, so the progress checks below do not count such cycles.
  logic b_due;
  logic subordinate_wait;

  assign b_due = aw_q != b_q && w_q != b_q;
  assign subordinate_wait = awvalid && !awready || wvalid && !wready || b_due && !bvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
      aw_q <= '0;
      w_q <= '0;
      b_q <= '0;
    end else begin
      taken_q <= taken_q + count_t'(take);
      aw_q <= aw_q + count_t'(awvalid && awready);
      w_q <= w_q + count_t'(w_burst_end);
      b_q <= b_q + count_t'(b_take);
    end
  end

  logic [LineWidth-1:0] ring_line[RingSize];
  logic [RecordWidth-1:0] ring_bits[RingSize];
  logic [RecordWidth-1:0] ring_mask[RingSize];
  logic [RingSize-1:0] ring_dci;
  logic [RingSize-1:0] ring_pbch;
  logic [RingSize-1:0] ring_uci;
  logic [WaitWidth-1:0] ring_time[RingSize];  // own cycle after the take
  logic [WaitWidth-1:0] own_cycle;
  logic [RecordWidth-1:0] w_bits;
  logic [RecordWidth-1:0] w_mask;
  logic [AxiDataWidth-1:0] beat_bits;
  logic [AxiDataWidth-1:0] beat_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) own_cycle <= '0;
    else if (!subordinate_wait) own_cycle <= own_cycle + 1'b1;
    if (take) begin
      ring_line[taken_q] <= res_line;
      ring_bits[taken_q] <= record_bits(res_payload, res_tail);
      ring_mask[taken_q] <= record_mask(res_tail);
      ring_dci[taken_q]  <= res_tail.status == ST_FOUND && !res_tail.pbch && !res_tail.uci;
      ring_pbch[taken_q] <= res_tail.status == ST_FOUND && res_tail.pbch;
      ring_uci[taken_q]  <= res_tail.status == ST_FOUND && res_tail.uci;
      ring_time[taken_q] <= own_cycle + WaitWidth'(!subordinate_wait);
    end
  end

  assign w_bits = ring_bits[w_q];
  assign w_mask = ring_mask[w_q];
  assign beat_bits = second_beat ? w_bits[RecordWidth-1-:AxiDataWidth] : w_bits[AxiDataWidth-1:0];
  assign beat_mask = second_beat ? w_mask[RecordWidth-1-:AxiDataWidth] : w_mask[AxiDataWidth-1:0];

  a_aw_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_owed <= count_t'(Outstanding) && (!awvalid || aw_owed != '0));

  a_w_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_owed <= count_t'(Outstanding) && (!wvalid || w_owed != '0));

  a_b_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_owed <= count_t'(Outstanding) && (!bready || b_owed != '0));

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) res_idle == (b_owed == '0));

  a_aw_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && aw_owed != '0 |-> awaddr == {ring_line[aw_q], 5'b00000});

  a_w_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && w_owed != '0 |-> (wdata & beat_mask) == (beat_bits & beat_mask));

  // RESPONSES COUNTED
  logic [LevelWidth-1:0] status_level_q;
  logic status_push;
  logic overflow_q;
  logic result_err_q;
  logic events_q;
  logic dci_q;
  logic pbch_q;
  logic uci_q;

  assign status_push = b_take && (status_level_q != LevelWidth'(StatusFifoDepth) || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_level_q <= '0;
      overflow_q <= 1'b0;
      result_err_q <= 1'b0;
      events_q <= 1'b0;
    end else begin
      status_level_q <= status_level_q + LevelWidth'(status_push) - LevelWidth'(pop);
      overflow_q <= b_take && !status_push;
      result_err_q <= b_take && bresp_error;
      events_q <= b_take;
    end
    dci_q  <= ring_dci[b_q];
    pbch_q <= ring_pbch[b_q];
    uci_q  <= ring_uci[b_q];
  end

  a_status_counted :
  assert property (@(posedge clk) disable iff (!rst_n) level == status_level_q);

  a_response_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_fifo_overflow == overflow_q && evt_result_err == result_err_q);

  a_found_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_q |-> evt_dci_found == dci_q && evt_pbch_found == pbch_q && evt_uci_found == uci_q);

  a_found_events_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !events_q |-> !evt_dci_found && !evt_pbch_found && !evt_uci_found);

  // PROGRESS
  // Both waits are counted in own cycles. The oldest record in flight bounds the others,
  // because responses come in order.
  logic [WaitWidth-1:0] intake_wait_q;
  logic [WaitWidth-1:0] response_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !res_valid || res_ready) intake_wait_q <= '0;
    else if (!subordinate_wait && intake_wait_q != '1) intake_wait_q <= intake_wait_q + 1'b1;
  end

  assign response_age = own_cycle - ring_time[b_q];

  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_owed != '0 |-> response_age < WaitWidth'(ResponseCyclesMax));

  a_intake_bound :
  assert property (@(posedge clk) disable iff (!rst_n) intake_wait_q < WaitWidth'(IntakeCyclesMax));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == OutLevelWidth'(Outstanding));

  c_b_meets_accept :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && res_valid && res_ready);

endmodule
