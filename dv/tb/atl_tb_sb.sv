module atl_tb_sb
  import atl_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         awvalid,
    input logic         awready,
    input logic [ 39:0] awaddr,
    input logic         wvalid,
    input logic         wready,
    input logic [127:0] wdata,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  1:0] bresp
);

  typedef struct {
    logic [39:0] addr;
    record_t record;
    int beats;
    logic [1:0] resp;
    bit responded;
    longint response_cycle;
  } write_t;

  typedef struct {
    record_t record;
    int beats;
  } burst_t;

  logic [39:0] address_queue[$];
  logic [127:0] open_beats[$];  // W beats of the burst still open
  burst_t bursts[$];  // W bursts complete but without an address yet
  write_t writes[$];  // every completed burst since the last check
  record_t checked[int];  // records matched by the last check, by record row
  int unanswered[$];  // indices into writes awaiting a response
  longint cycle;

  int passed;
  int failed;
  bit verbose = 1'b1;

  // WRITE MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      address_queue.delete();
      open_beats.delete();
      bursts.delete();
      unanswered.delete();
    end else begin
      if (awvalid && awready) address_queue.push_back(awaddr);
      if (wvalid && wready) begin
        open_beats.push_back(wdata);
        if (wlast) begin
          burst_t burst;
          burst.record = '0;
          burst.beats  = open_beats.size();
          for (int i = 0; i < 2 && i < burst.beats; i++) burst.record[128*i+:128] = open_beats[i];
          bursts.push_back(burst);
          open_beats.delete();
        end
      end
      if (bvalid && bready) begin
        if (unanswered.size() == 0) begin
          failed++;
          $display("%0t sb: write response with no write outstanding", $time);
        end else begin
          int index;
          index = unanswered.pop_front();
          writes[index].resp = bresp;
          writes[index].responded = 1'b1;
          writes[index].response_cycle = cycle;
        end
      end

      // Pair bursts with addresses, in order
      while (address_queue.size() > 0 && bursts.size() > 0) begin
        write_t write;
        burst_t burst;
        burst = bursts.pop_front();
        write.addr = address_queue.pop_front();
        write.record = burst.record;
        write.beats = burst.beats;
        write.responded = 1'b0;
        write.resp = '0;
        write.response_cycle = 0;
        writes.push_back(write);
        unanswered.push_back(writes.size() - 1);
      end
    end
  end

  function automatic int writes_seen();
    return writes.size();
  endfunction

  function automatic void flush();
    writes.delete();
    unanswered.delete();
  endfunction

  function automatic void note(bit ok, string message);
    if (ok) passed++;
    else begin
      failed++;
      if (verbose) $display("%0t sb: FAIL %s", $time, message);
    end
  endfunction

  // Compares the writes inside the slot's record window (64 table rows and the PBCH rows) with
  // the expected records and removes them. The seq field of every expectation is replaced by
  // the slot's own number.
  task automatic check_slot(input string id, input logic [39:0] result_addr,
                            input case_expect_t expects[$], input logic [7:0] seq,
                            input bit allow_error_response = 1'b0);
    int hits[int];
    write_t others[$];
    logic [39:0] base;
    base = {result_addr[39:5], 5'd0};
    checked.delete();

    foreach (writes[w]) begin
      logic [39:0] offset;
      int entry;
      int match;
      offset = writes[w].addr - base;
      if (offset >= 40'(RecordRows * 32)) begin
        others.push_back(writes[w]);
        continue;
      end
      entry = int'(offset[39:5]);
      match = -1;
      if (offset[4:0] == 0) begin
        foreach (expects[e]) if (expects[e].entry == entry) match = e;
      end
      if (match < 0) begin
        note(0, $sformatf("slot %s: write to %h is not an expected record", id, writes[w].addr));
        continue;
      end
      hits[entry] = hits.exists(entry) ? hits[entry] + 1 : 1;
      if (hits[entry] > 1) begin
        note(0, $sformatf("slot %s entry %0d: record written %0d times", id, entry, hits[entry]));
        continue;
      end
      checked[entry] = writes[w].record;
      begin
        record_t expected;
        record_t mask;
        expected = expects[match].record;
        mask = expects[match].mask & ~RecCyclesMask | RecSeqMask;
        expected[RecSeqLsb+:8] = seq;
        note(writes[w].beats == 2, $sformatf(
             "slot %s entry %0d: burst of %0d beats", id, entry, writes[w].beats));
        note(writes[w].responded, $sformatf("slot %s entry %0d: no write response", id, entry));
        if (!allow_error_response)
          note(writes[w].resp == 2'b00, $sformatf(
               "slot %s entry %0d: write response %0d", id, entry, writes[w].resp));
        note((writes[w].record & mask) === (expected & mask), $sformatf(
             "slot %s entry %0d: record\n  seen     %h\n  expected %h\n  mask     %h",
             id,
             entry,
             writes[w].record,
             expected,
             mask
             ));
      end
    end

    foreach (expects[e]) begin
      note(hits.exists(expects[e].entry), $sformatf(
           "slot %s entry %0d: no record written", id, expects[e].entry));
    end
    writes = others;
    unanswered.delete();
    foreach (writes[w]) if (!writes[w].responded) unanswered.push_back(w);
  endtask

  // Every write not claimed by a slot is an error
  function automatic void check_leftover(string what);
    foreach (writes[w]) note(0, $sformatf("%s: unexpected write to %h", what, writes[w].addr));
    flush();
  endfunction

endmodule
