// Formal harness of the result writer with a free record source and AXI write subordinate.
module atl_formal_out
  import atl_pkg::*;
  import atl_out_chk_pkg::*;
#(
    parameter bit Live = 1'b0,  // the progress checks alone
    parameter bit Fair = 1'b0,  // bounded subordinate stalls
    parameter int unsigned StallMax = 2,
    parameter int unsigned ResponseCyclesMax = 7,
    parameter int unsigned IntakeCyclesMax = 3
) (
    input logic clk,
    input logic reset_free,

    // Records
    input logic                    res_valid_free,
    input logic [AxiAddrWidth-1:0] res_addr_free,
    input payload_t                res_payload_free,
    input record_tail_t            res_tail_free,
    input cell_id_t                res_cell_id_free,
    input logic                    res_lmax64_free,
    input logic                    track_free,

    // AXI write subordinate and status reads
    input logic       awready_free,
    input logic       wready_free,
    input logic       bvalid_free,
    input logic [1:0] bresp_free,
    input logic       pop_free
);

  localparam int unsigned Outstanding = 4;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned LineWidth = AxiAddrWidth - 5;
  localparam int unsigned LevelWidth = StatusLevelWidth;
  localparam int unsigned AgeWidth = 7;

  typedef logic [CountWidth-1:0] count_t;

  // RESET
  // Reset is held in the first cycle and may come again at any edge, with the subordinate and
  // the harness reset alongside the writer.
  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) past_valid <= 1'b1;
  assign rst_n = past_valid && !reset_free;

  // DESIGN UNDER PROOF
  atl_res_if res ();
  atl_axi_wr_if axi ();
  atl_stat_if stat ();
  atl_evt_if evt ();
  atl_pwr_if pwr ();

  atl_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .res  (res),
      .axi  (axi),
      .stat (stat),
      .evt  (evt),
      .pwr  (pwr)
  );

  assign res.valid = res_valid_free;
  assign res.addr = res_addr_free;
  assign res.payload = res_payload_free;
  assign res.tail = res_tail_free;
  assign res.cell_id = res_cell_id_free;
  assign res.lmax64 = res_lmax64_free;
  assign stat.pop = pop_free && !stat.empty;

  // HANDSHAKE COUNTS
  // Records taken, addresses taken, bursts whose second beat was taken and responses, each
  // modulo 16. A burst is two beats by the harness's own count, so wlast is checked against it.
  logic take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic w_burst_end;
  count_t taken_q;
  count_t aw_q;
  count_t w_q;
  count_t b_q;
  logic second_beat_q;
  count_t aw_owed;
  count_t w_owed;
  count_t b_owed;

  assign take = res.valid && res.ready;
  assign aw_take = axi.awvalid && axi.awready;
  assign w_take = axi.wvalid && axi.wready;
  assign b_take = axi.bvalid && axi.bready;
  assign w_burst_end = w_take && second_beat_q;

  assign aw_owed = taken_q - aw_q;
  assign w_owed = taken_q - w_q;
  assign b_owed = taken_q - b_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
      aw_q <= '0;
      w_q <= '0;
      b_q <= '0;
      second_beat_q <= 1'b0;
    end else begin
      taken_q <= taken_q + count_t'(take);
      aw_q <= aw_q + count_t'(aw_take);
      w_q <= w_q + count_t'(w_burst_end);
      b_q <= b_q + count_t'(b_take);
      if (w_take) second_beat_q <= !second_beat_q;
    end
  end

  // AXI WRITE SUBORDINATE
  // Address and data are taken at any time and in any order. A response is given, in order
  // and with ID 0, only for a burst whose address and second beat were both taken, and it is
  // held with its code until taken.
  logic b_due;
  logic b_hold_q;
  logic [1:0] bresp_q;

  assign b_due = aw_q != b_q && w_q != b_q;

  assign axi.awready = awready_free;
  assign axi.wready = wready_free;
  assign axi.bvalid = b_hold_q || b_due && bvalid_free;
  assign axi.bresp = b_hold_q ? bresp_q : bresp_free;
  assign axi.bid = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) b_hold_q <= 1'b0;
    else b_hold_q <= axi.bvalid && !axi.bready;
    bresp_q <= axi.bresp;
  end

  // HELD CHANNELS
  logic aw_wait_q;
  logic w_wait_q;
  logic [AxiAddrWidth-1:0] awaddr_q;
  logic [AxiDataWidth-1:0] wdata_q;
  logic wlast_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= axi.awvalid && !axi.awready;
      w_wait_q  <= axi.wvalid && !axi.wready;
    end
    awaddr_q <= axi.awaddr;
    wdata_q  <= axi.wdata;
    wlast_q  <= axi.wlast;
  end

  // TRACKED RECORD
  // One record, chosen freely when taken, is followed through its address, its two beats and
  // its response. Its place in the order of records names its burst on each channel.
  logic tracked_q;
  count_t track_index_q;
  logic [LineWidth-1:0] track_line_q;
  logic [RecordWidth-1:0] track_bits_q;
  logic [RecordWidth-1:0] track_mask_q;
  logic track_dci_q;
  logic track_pbch_q;
  logic track_uci_q;
  logic track_aw_q;
  logic track_w_q;
  logic track_b_q;
  logic track_aw_now;
  logic track_w_now;
  logic track_b_now;
  logic track_events_q;
  logic [AxiDataWidth-1:0] track_beat;
  logic [AxiDataWidth-1:0] track_beat_mask;

  assign track_aw_now = tracked_q && !track_aw_q && aw_q == track_index_q;
  assign track_w_now = tracked_q && !track_w_q && w_q == track_index_q;
  assign track_b_now = tracked_q && !track_b_q && b_q == track_index_q;
  assign track_beat = second_beat_q ? track_bits_q[RecordWidth-1-:AxiDataWidth] :
      track_bits_q[AxiDataWidth-1:0];
  assign track_beat_mask = second_beat_q ? track_mask_q[RecordWidth-1-:AxiDataWidth] :
      track_mask_q[AxiDataWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      track_aw_q <= 1'b0;
      track_w_q <= 1'b0;
      track_b_q <= 1'b0;
      track_events_q <= 1'b0;
    end else begin
      if (take && !tracked_q && track_free) tracked_q <= 1'b1;
      if (aw_take && track_aw_now) track_aw_q <= 1'b1;
      if (w_burst_end && track_w_now) track_w_q <= 1'b1;
      if (b_take && track_b_now) track_b_q <= 1'b1;
      track_events_q <= b_take && track_b_now;
    end
    if (take && !tracked_q) begin
      track_index_q <= taken_q;
      track_line_q <= res.addr[AxiAddrWidth-1:5];
      track_bits_q <= record_bits(res.payload, res.tail);
      track_mask_q <= record_mask(res.tail);
      track_dci_q <= res.tail.status == ST_FOUND && !res.tail.pbch && !res.tail.uci;
      track_pbch_q <= res.tail.status == ST_FOUND && res.tail.pbch;
      track_uci_q <= res.tail.status == ST_FOUND && res.tail.uci;
    end
  end

  // STATUS WORDS
  // Every response pushes one status word, or counts an overflow when the FIFO is full and
  // not popped in that cycle.
  logic status_push;
  logic [LevelWidth-1:0] status_level_q;
  logic overflow_q;
  logic result_err_q;

  assign status_push = b_take && (status_level_q != LevelWidth'(StatusFifoDepth) || stat.pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_level_q <= '0;
      overflow_q <= 1'b0;
      result_err_q <= 1'b0;
    end else begin
      status_level_q <= status_level_q + LevelWidth'(status_push) - LevelWidth'(stat.pop);
      overflow_q <= b_take && !status_push;
      result_err_q <= b_take && axi.bresp[1];
    end
  end

  // AXI WRITE ORDER
  always_comb begin
    if (rst_n && !Live) begin
      if (aw_wait_q) a_aw_stable : assert (axi.awvalid && axi.awaddr == awaddr_q);
      if (axi.awvalid) begin
        a_aw_fields :
        assert (axi.awid == '0 && axi.awlen == 8'd1 && axi.awsize == 3'd4 &&
                axi.awburst == 2'b01 && axi.awcache == 4'b0011 && axi.awprot == '0 &&
                axi.awaddr[4:0] == '0);
      end
      if (w_wait_q) begin
        a_w_stable : assert (axi.wvalid && axi.wdata == wdata_q && axi.wlast == wlast_q);
      end
      if (axi.wvalid) begin
        a_w_strobes : assert (axi.wstrb == '1);
        a_w_two_beats : assert (axi.wlast == second_beat_q);
      end
    end
  end

  // NOTHING LOST OR DUPLICATED
  // Every address and beat belongs to a taken record, at most four records are in flight, and
  // the tracked record's burst carries its address and data.
  always_comb begin
    if (rst_n && !Live) begin
      a_aw_counted : assert (aw_owed <= count_t'(Outstanding) && (!axi.awvalid || aw_owed != '0));
      a_w_counted : assert (w_owed <= count_t'(Outstanding) && (!axi.wvalid || w_owed != '0));
      a_b_counted : assert (b_owed <= count_t'(Outstanding) && (!axi.bready || b_owed != '0));
      a_idle_exact : assert (res.idle == (b_owed == '0));
      if (axi.awvalid && track_aw_now) begin
        a_aw_address : assert (axi.awaddr == {track_line_q, 5'b00000});
      end
      if (axi.wvalid && track_w_now) begin
        a_w_data : assert ((axi.wdata & track_beat_mask) == (track_beat & track_beat_mask));
      end
    end
  end

  // RESPONSES COUNTED
  always_comb begin
    if (rst_n && !Live) begin
      a_status_counted : assert (stat.level == status_level_q);
      a_response_events :
      assert (evt.fifo_overflow == overflow_q && evt.result_err == result_err_q);
      if (track_events_q) begin
        a_found_events :
        assert (evt.dci_found == track_dci_q && evt.pbch_found == track_pbch_q &&
                evt.uci_found == track_uci_q);
      end
    end
  end

  // QUEUE CONTENTS
  // Induction needs the writer's queues tied to the counts: each queue holds the records that
  // the counts leave owed, in order from its read pointer, and the tracked record's address,
  // beats and response fields sit at its place. The info word keeps the status in bits 9:6, the
  // PBCH flag in bit 21 and the UCI flag in bit 22.
  localparam int unsigned InfoWidth = 23;
  localparam int unsigned InfoPbch = 21;
  localparam int unsigned InfoUci = 22;

  logic [LineWidth-1:0] aw_mem[2];
  logic [RecordWidth-1:0] w_mem[2];
  logic [InfoWidth-1:0] info_mem[4];
  logic [1:0] aw_level;
  logic [1:0] w_level;
  logic [2:0] info_level;
  logic aw_read;
  logic aw_write;
  logic w_read;
  logic w_write;
  logic [1:0] info_read;
  logic [1:0] info_write;
  logic beat;
  logic w_valid;
  logic [AxiDataWidth-1:0] w_data;
  logic second_held;  // the second beat of the head record waits in the register
  count_t track_rank;
  count_t track_aw_rank;
  count_t track_w_rank;
  logic [RecordWidth-1:0] track_w_mem;
  logic [InfoWidth-1:0] track_info;
  logic queues_match;
  logic track_match;

  assign aw_mem = u_out.u_aw_queue.mem;
  assign w_mem = u_out.u_w_queue.mem;
  assign info_mem = u_out.u_info_queue.mem;
  assign aw_level = u_out.u_aw_queue.level;
  assign w_level = u_out.u_w_queue.level;
  assign info_level = u_out.u_info_queue.level;
  assign aw_read = u_out.u_aw_queue.read_ptr;
  assign aw_write = u_out.u_aw_queue.write_ptr;
  assign w_read = u_out.u_w_queue.read_ptr;
  assign w_write = u_out.u_w_queue.write_ptr;
  assign info_read = u_out.u_info_queue.read_ptr;
  assign info_write = u_out.u_info_queue.write_ptr;
  assign beat = u_out.beat;
  assign w_valid = u_out.w_valid_q;
  assign w_data = u_out.w_data_q;
  assign second_held = w_valid && second_beat_q;

  assign track_rank = track_index_q - b_q;
  assign track_aw_rank = track_index_q - aw_q;
  assign track_w_rank = track_index_q - w_q - count_t'(second_held);
  assign track_w_mem = w_mem[w_read^track_w_rank[0]];
  assign track_info = info_mem[info_read+track_rank[1:0]];

  always_comb begin
    queues_match = aw_level <= 2'd2 && w_level <= 2'd2 && info_level <= 3'(Outstanding);
    queues_match &= count_t'(aw_level) == aw_owed && aw_write == (aw_read ^ aw_level[0]);
    queues_match &= count_t'(w_level) + count_t'(second_held) == w_owed;
    queues_match &= w_write == (w_read ^ w_level[0]);
    queues_match &= count_t'(info_level) == b_owed && info_write == info_read + info_level[1:0];
    queues_match &= aw_owed <= b_owed && w_owed <= b_owed;
    queues_match &= beat == (w_valid ^ second_beat_q) && (!beat || w_level != '0);
    queues_match &= !b_hold_q || b_due;
    queues_match &= u_out.active || b_owed == '0 && !w_valid && !second_beat_q && !b_hold_q;
    queues_match &= tracked_q || !track_aw_q && !track_w_q && !track_b_q;
    queues_match &= !track_b_q || track_aw_q && track_w_q;
    if (tracked_q && !track_b_q) begin
      queues_match &= track_rank < b_owed;
      queues_match &= track_aw_q == (track_rank < aw_q - b_q);
      queues_match &= track_w_q == (track_rank < w_q - b_q);
    end
  end

  always_comb begin
    track_match = 1'b1;
    if (tracked_q && !track_b_q) begin
      track_match &= track_dci_q ==
          (track_info[9:6] == ST_FOUND && !track_info[InfoPbch] && !track_info[InfoUci]);
      track_match &= track_pbch_q == (track_info[9:6] == ST_FOUND && track_info[InfoPbch]);
      track_match &= track_uci_q == (track_info[9:6] == ST_FOUND && track_info[InfoUci]);
    end
    if (tracked_q && !track_aw_q) track_match &= aw_mem[aw_read^track_aw_rank[0]] == track_line_q;
    if (tracked_q && !track_w_q && w_valid && w_q == track_index_q) begin
      track_match &= (w_data & track_beat_mask) == (track_beat & track_beat_mask);
    end
    if (tracked_q && !track_w_q && !(second_held && w_q == track_index_q)) begin
      track_match &= (track_w_mem & track_mask_q) == (track_bits_q & track_mask_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_queues_match : assert (queues_match);
      if (!Live) a_track_held : assert (track_match);
    end
  end

  // STATUS HEAD
  // stat.data must be the word that the read select of the status FIFO gives at its read
  // pointer, with the valid bit, or zero when the FIFO is empty. Induction needs the write
  // pointer tied to the read pointer and level, because the spare slot takes every offered word.
  localparam int unsigned StatusSlots = StatusFifoDepth + 1;
  localparam int unsigned StatusPtrWidth = $clog2(StatusSlots);

  logic [InfoWidth-1:0] status_mem[StatusSlots];
  logic [StatusPtrWidth-1:0] status_read;
  logic [StatusPtrWidth-1:0] status_write;
  logic [LevelWidth-1:0] status_level;
  logic [StatusPtrWidth:0] status_write_sum;
  logic [InfoWidth-1:0] status_stored;
  logic [31:0] status_word;
  logic status_ptrs_match;

  assign status_mem = u_out.u_status_fifo.mem;
  assign status_read = u_out.u_status_fifo.read_ptr;
  assign status_write = u_out.u_status_fifo.write_ptr;
  assign status_level = u_out.u_status_fifo.level;
  assign status_write_sum = (StatusPtrWidth + 1)'(status_read) + (StatusPtrWidth + 1)'(status_level);
  assign status_stored = status_mem[status_read];

  always_comb begin
    status_word = '0;
    if (status_level != '0) begin
      status_word[31] = 1'b1;
      status_word[23:16] = status_stored[20:13];
      status_word[14] = status_stored[InfoUci];
      status_word[13] = status_stored[InfoPbch];
      status_word[12:0] = status_stored[12:0];
    end
  end

  always_comb begin
    status_ptrs_match = status_level <= LevelWidth'(StatusFifoDepth);
    status_ptrs_match &= status_read < StatusPtrWidth'(StatusSlots);
    status_ptrs_match &= status_write < StatusPtrWidth'(StatusSlots);
    if (status_write_sum < (StatusPtrWidth + 1)'(StatusSlots)) begin
      status_ptrs_match &= (StatusPtrWidth + 1)'(status_write) == status_write_sum;
    end else begin
      status_ptrs_match &= (StatusPtrWidth + 1)'(status_write) ==
          status_write_sum - (StatusPtrWidth + 1)'(StatusSlots);
    end
  end

  always_comb begin
    if (rst_n && !Live) begin
      a_status_ptrs : assert (status_ptrs_match);
      a_status_head : assert (stat.data == status_word);
    end
  end

  // REACH
  // A reset with records in flight is followed by another record's response.
  logic abandoned_q = 1'b0;

  always_ff @(posedge clk) begin
    if (past_valid && !rst_n && b_owed != '0) abandoned_q <= 1'b1;
  end

  always_comb begin
    if (rst_n && !Live) begin
      c_four_in_flight : cover (b_owed == count_t'(Outstanding) && res.valid);
      c_w_ahead : cover (w_q - aw_q == count_t'(2));
      c_tracked_answered : cover (track_events_q && track_pbch_q);
      c_tracked_uci : cover (track_events_q && track_uci_q);
      c_wrap : cover (b_take && b_q == '1 && track_b_now);
      c_after_reset : cover (abandoned_q && track_events_q);
    end
  end

  // FAIR SUBORDINATE
  // Address, data and response each wait at most StallMax cycles while they are due.
  if (Fair) begin : g_fair
    localparam int unsigned WaitNum = 3;

    logic [WaitNum-1:0] want;
    logic [WaitNum-1:0] give;
    logic [WaitNum-1:0][2:0] stall_q;

    assign want = {b_due && !b_hold_q, axi.wvalid, axi.awvalid};
    assign give = {bvalid_free, wready_free, awready_free};

    always_ff @(posedge clk) begin
      for (int i = 0; i < WaitNum; i++) begin
        if (!rst_n || !want[i] || give[i]) stall_q[i] <= '0;
        else stall_q[i] <= stall_q[i] + 1'b1;
      end
    end

    always_comb begin
      for (int i = 0; i < WaitNum; i++) begin
        if (stall_q[i] >= 3'(StallMax)) assume (!want[i] || give[i]);
      end
    end
  end

  if (Live) begin : g_live
    // PROGRESS
    // The tracked record has its response within ResponseCyclesMax cycles of being taken, and
    // a record waits at most IntakeCyclesMax cycles to be taken. Both count only the writer's
    // own cycles, those in which the subordinate refuses no address or beat and owes no
    // response. The induction closes only with the stalls bounded, so the live task assumes a
    // fair subordinate and the live_free task checks the same bounds to its depth without one.
    logic subordinate_wait;
    logic [AgeWidth-1:0] track_age_q;
    logic [AgeWidth-1:0] intake_wait_q;

    assign subordinate_wait = axi.awvalid && !axi.awready || axi.wvalid && !axi.wready ||
        b_due && !axi.bvalid;

    always_ff @(posedge clk) begin
      if (!rst_n || !tracked_q || track_b_q) track_age_q <= '0;
      else if (!subordinate_wait && track_age_q != '1) track_age_q <= track_age_q + 1'b1;
      if (!rst_n || !res.valid || res.ready) intake_wait_q <= '0;
      else if (!subordinate_wait && intake_wait_q != '1) intake_wait_q <= intake_wait_q + 1'b1;
    end

    always_comb begin
      if (rst_n) begin
        a_response_bound : assert (track_age_q < AgeWidth'(ResponseCyclesMax));
        a_intake_bound : assert (intake_wait_q < AgeWidth'(IntakeCyclesMax));
        c_response_near : cover (track_age_q == AgeWidth'(ResponseCyclesMax - 1));
        c_intake_near : cover (intake_wait_q == AgeWidth'(IntakeCyclesMax - 1));
      end
    end
  end

endmodule
