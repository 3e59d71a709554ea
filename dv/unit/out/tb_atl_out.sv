module tb_atl_out;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int FifoDepth = 128;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  atl_res_if res ();
  atl_axi_wr_if axi ();
  atl_stat_if stat ();
  atl_evt_if evt ();
  atl_pwr_if pwr ();

  atl_out dut (
      .clk  (clk),
      .rst_n(rst_n),
      .res  (res),
      .axi  (axi),
      .stat (stat),
      .evt  (evt),
      .pwr  (pwr)
  );

  `include "dv/unit/common/atl_tb_check.svh"

  // RECORDS
  typedef struct {
    logic [39:0] addr;
    logic [139:0] payload;  // driven
    logic [139:0] written;  // expected in the record
    logic pbch;
    logic uci;
    logic [9:0] cell_id;
    logic lmax64;
    logic [3:0] status;
    logic [2:0] rnti_idx;
    logic escalated;
    logic [1:0] lsize;
    logic [5:0] entry;
    logic [15:0] metric;
    logic [15:0] cycles;
    logic [7:0] a;
    logic [7:0] seq;
    logic [15:0] rnti;
    logic [15:0] llr_sum;
    logic [1:0] llr_sum_hi;
    logic [115:0] junk;  // driven into the reserved tail fields
  } rec_t;

  // PBCH vectors: decoded word d and the payload it carries
  typedef struct {
    logic [9:0]  cell_id;
    logic        lmax64;
    logic [31:0] coded;
    logic [31:0] payload;
  } pbch_vec_t;

  pbch_vec_t pbch_vectors[$];
  int pbch_next;  // next vector for a found PBCH record
  int pbch_percent;  // share of PBCH records
  int uci_percent;  // share of UCI records

  // Record bytes from the result table of the specification
  function automatic logic [255:0] pack_record(rec_t r);
    logic [255:0] bits;
    bits = '0;
    bits[139:0] = r.written;
    bits[140] = r.pbch;
    bits[141] = r.uci;
    bits[147:144] = r.status;
    bits[150:148] = r.rnti_idx;
    bits[151] = r.escalated;
    bits[153:152] = r.lsize;
    bits[159:154] = r.entry;
    bits[175:160] = r.metric;
    bits[191:176] = r.cycles;
    bits[199:192] = r.a;
    bits[215:208] = r.seq;
    bits[217:216] = r.llr_sum_hi;
    bits[239:224] = r.rnti;
    bits[255:240] = r.llr_sum;
    return bits;
  endfunction

  function automatic logic [31:0] status_word(rec_t r);
    return {1'b1, 7'd0, r.seq, 1'b0, r.uci, r.pbch, r.rnti_idx, r.status, r.entry};
  endfunction

  function automatic rec_t random_record();
    rec_t r;
    r.addr = {8'($urandom), $urandom};
    r.payload = {12'($urandom), $urandom, $urandom, $urandom, $urandom};
    r.status = 4'($urandom_range(0, 6));
    r.rnti_idx = 3'($urandom);
    r.escalated = 1'($urandom);
    r.lsize = 2'($urandom);
    r.entry = 6'($urandom);
    r.metric = 16'($urandom);
    r.cycles = 16'($urandom);
    r.a = 8'($urandom);
    r.seq = 8'($urandom);
    r.rnti = 16'($urandom);
    r.llr_sum = 16'($urandom);
    r.llr_sum_hi = 2'($urandom);
    r.junk = {20'($urandom), $urandom, $urandom, $urandom};
    r.cell_id = 10'($urandom);
    r.lmax64 = 1'($urandom);
    r.pbch = $urandom_range(99) < pbch_percent;
    r.uci = !r.pbch && $urandom_range(99) < uci_percent;
    r.written = r.payload;
    if (r.pbch) begin
      // A PBCH record is FOUND, NOT_FOUND, BUDGET, INVALID or LLR_MISSING
      r.status = 4'($urandom_range(0, 5));
      if (r.status == 4'd2) r.status = 4'd1;
      if (r.status == 4'd1) pbch_found_record(r, pbch_vectors[pbch_next%pbch_vectors.size()]);
    end
    if (r.uci) uci_record(r);
    return r;
  endfunction

  // A UCI record is never SKIPPED and has zero RNTI fields and escalated flag. Its payload is
  // written as driven, also when the PBCH fields would recover one.
  function automatic void uci_record(ref rec_t r);
    r.pbch = 1'b0;
    r.uci = 1'b1;
    if (r.status == 4'd2) r.status = 4'd1;
    r.rnti_idx = '0;
    r.rnti = '0;
    r.escalated = 1'b0;
    r.written = r.payload;
  endfunction

  // Found PBCH: the word d in bits 31:0 and junk above, which the record must not show
  function automatic void pbch_found_record(ref rec_t r, input pbch_vec_t v);
    r.pbch = 1'b1;
    r.status = 4'd1;
    r.cell_id = v.cell_id;
    r.lmax64 = v.lmax64;
    r.payload[31:0] = v.coded;
    r.written = {108'd0, v.payload};
    pbch_next++;
  endfunction

  // TESTBENCH STATE
  rec_t to_send[$];
  rec_t sent[$];  // accepted and not yet answered, for AW and W checks
  int accepted_count;
  int response_count;
  int res_gap_percent;
  logic res_valid_q;

  int aw_ready_percent;
  int w_ready_percent;
  int b_latency_min = 0;
  int b_latency_max;
  int error_percent;
  int aw_done;  // addresses taken
  int w_done;  // bursts whose last beat was taken
  logic w_beat;
  int b_due[$];  // cycle from which each response may go out

  logic [31:0] expect_fifo[$];
  logic expect_result_err;
  logic expect_dci_found;
  logic expect_pbch_found;
  logic expect_uci_found;
  logic expect_overflow;
  int pop_percent;
  int overflow_count;
  int result_err_count;
  int dci_found_count;
  int pbch_found_count;
  int uci_found_count;
  int pbch_words;  // status words popped with the PBCH bit
  int uci_words;  // status words popped with the UCI bit
  int uci_checked;  // UCI records whose data was compared
  int pop_count;
  int max_outstanding;
  int pbch_checked;  // found PBCH records whose data was compared
  int full_meetings;  // pushes that met a pop of a full FIFO

  // One block samples the pre-edge values and then updates every model, so that the
  // bookkeeping has a fixed order.
  always @(posedge clk) begin
    if (!rst_n) begin
      res.valid <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.bid <= '0;
      axi.bresp <= '0;
      sent.delete();
      aw_done = 0;
      w_done  = 0;
      w_beat  = 1'b0;
      b_due.delete();
      expect_fifo.delete();
      expect_result_err = 1'b0;
      expect_dci_found  = 1'b0;
      expect_pbch_found = 1'b0;
      expect_uci_found  = 1'b0;
      expect_overflow   = 1'b0;
    end else begin
      check_outputs();
      status_side();
      axi_side();
      record_side();
    end
    res_valid_q <= res.valid;
  end

  task automatic check_outputs();
    check(evt.result_err == expect_result_err, "result_err pulse");
    check(evt.dci_found == expect_dci_found, "dci_found pulse");
    check(evt.pbch_found == expect_pbch_found, "pbch_found pulse");
    check(evt.uci_found == expect_uci_found, "uci_found pulse");
    check(evt.fifo_overflow == expect_overflow, "fifo_overflow pulse");
    result_err_count += int'(evt.result_err);
    dci_found_count += int'(evt.dci_found);
    pbch_found_count += int'(evt.pbch_found);
    uci_found_count += int'(evt.uci_found);
    overflow_count += int'(evt.fifo_overflow);

    check(stat.empty == (expect_fifo.size() == 0), "status FIFO empty flag");
    check(stat.level == 8'(expect_fifo.size()), $sformatf(
          "status FIFO level %0d, expected %0d", stat.level, expect_fifo.size()));
    check(32'(stat.data) == (expect_fifo.size() != 0 ? expect_fifo[0] : 32'd0), $sformatf(
          "status head 0x%08h, expected 0x%08h", 32'(stat.data),
          expect_fifo.size() != 0 ? expect_fifo[0] : 32'd0));
    check(res.idle == (sent.size() == 0), "idle when nothing is in flight");
    check(
        !pwr.out_busy == (sent.size() == 0 && !res.valid && !evt.result_err &&
                            !evt.dci_found && !evt.pbch_found && !evt.uci_found &&
                            !evt.fifo_overflow),
        "out_busy");
    if (sent.size() > max_outstanding) max_outstanding = sent.size();
  endtask

  // Pop first, so that a push meeting a pop of a full FIFO is kept
  task automatic status_side();
    if (stat.pop && axi.bvalid && axi.bready && expect_fifo.size() == FifoDepth) full_meetings++;
    if (stat.pop) begin
      logic [31:0] word;
      word = {
        stat.data.valid,
        7'd0,
        stat.data.seq,
        1'b0,
        stat.data.uci,
        stat.data.pbch,
        stat.data.rnti_idx,
        stat.data.status,
        stat.data.entry
      };
      check(expect_fifo.size() != 0, "pop of an empty FIFO");
      if (expect_fifo.size() != 0) begin
        check(word == expect_fifo[0], $sformatf(
              "status word 0x%08h, expected 0x%08h", word, expect_fifo[0]));
        void'(expect_fifo.pop_front());
      end
      pop_count++;
      pbch_words += int'(stat.data.pbch);
      uci_words += int'(stat.data.uci);
    end

    expect_result_err = 1'b0;
    expect_dci_found  = 1'b0;
    expect_pbch_found = 1'b0;
    expect_uci_found  = 1'b0;
    expect_overflow   = 1'b0;
    if (axi.bvalid && axi.bready) begin
      rec_t r;
      check(sent.size() != 0, "response without a record");
      r = sent[0];
      response_count++;
      expect_result_err = axi.bresp[1];
      expect_dci_found  = r.status == 4'd1 && !r.pbch && !r.uci;
      expect_pbch_found = r.status == 4'd1 && r.pbch;
      expect_uci_found  = r.status == 4'd1 && r.uci;
      if (expect_fifo.size() < FifoDepth) expect_fifo.push_back(status_word(r));
      else expect_overflow = 1'b1;
    end
  endtask

  task automatic axi_side();
    logic b_fire;
    b_fire = axi.bvalid && axi.bready;
    if (axi.awvalid && axi.awready) begin
      rec_t r;
      check(sent.size() > aw_done, "AW without an accepted record");
      if (sent.size() > aw_done) begin
        r = sent[aw_done];
        check(axi.awaddr == {r.addr[39:5], 5'b0}, $sformatf(
              "awaddr 0x%010h, expected 0x%010h", axi.awaddr, {r.addr[39:5], 5'b0}));
      end
      check(
          axi.awid == 0 && axi.awlen == 1 && axi.awsize == 4 && axi.awburst == 2'b01 &&
            axi.awcache == 4'b0011 && axi.awprot == 0,
          "AW attributes");
      aw_done++;
    end
    if (axi.wvalid && axi.wready) begin
      rec_t r;
      logic [255:0] bits;
      check(sent.size() > w_done, "W without an accepted record");
      if (sent.size() > w_done) begin
        r = sent[w_done];
        bits = pack_record(r);
        check(axi.wdata == (w_beat ? bits[255:128] : bits[127:0]), $sformatf(
              "record %0d beat %0d data%s",
              w_done,
              w_beat,
              r.pbch && r.status == 4'd1 ? " of a found PBCH" : ""
              ));
        if (w_beat && r.pbch && r.status == 4'd1) pbch_checked++;
        if (w_beat && r.uci) uci_checked++;
      end
      check(axi.wlast == w_beat, "wlast on the second beat only");
      check(axi.wstrb == '1, "wstrb all ones");
      if (w_beat) w_done++;
      w_beat = !w_beat;
    end

    if (b_fire) begin
      void'(b_due.pop_front());
      void'(sent.pop_front());
      aw_done--;
      w_done--;
    end

    // A response is due once both the address and the last beat are in
    while (b_due.size() < aw_done && b_due.size() < w_done) begin
      b_due.push_back(int'(cycle) + $urandom_range(b_latency_min, b_latency_max));
    end
    if ((!axi.bvalid || b_fire) && b_due.size() > 0 && int'(cycle) >= b_due[0]) begin
      axi.bvalid <= 1'b1;
      axi.bresp  <= ($urandom_range(99) < error_percent) ? 2'($urandom_range(2, 3)) : 2'b00;
    end else if (b_fire) begin
      axi.bvalid <= 1'b0;
    end
    axi.awready <= $urandom_range(99) < aw_ready_percent;
    axi.wready  <= $urandom_range(99) < w_ready_percent;
  endtask

  task automatic record_side();
    logic taken;
    taken = res.valid && res.ready;
    if (taken) begin
      sent.push_back(to_send.pop_front());
      accepted_count++;
    end
    if ((taken || !res.valid) && to_send.size() > 0 && $urandom_range(99) >= res_gap_percent) begin
      rec_t r;
      r = to_send[0];
      res.valid <= 1'b1;
      res.addr <= r.addr;
      res.payload <= r.payload;
      res.tail <= r.junk;
      res.tail.pbch <= r.pbch;
      res.tail.uci <= r.uci;
      res.tail.llr_sum_hi <= r.llr_sum_hi;
      res.tail.llr_sum <= r.llr_sum;
      res.cell_id <= r.cell_id;
      res.lmax64 <= r.lmax64;
      res.tail.status <= status_e'(r.status);
      res.tail.rnti_idx <= r.rnti_idx;
      res.tail.escalated <= r.escalated;
      res.tail.lsize <= lsize_e'(r.lsize);
      res.tail.entry <= r.entry;
      res.tail.metric <= r.metric;
      res.tail.cycles <= r.cycles;
      res.tail.a <= r.a;
      res.tail.seq <= r.seq;
      res.tail.rnti <= r.rnti;
    end else if (taken) begin
      res.valid <= 1'b0;
    end
  endtask

  always @(negedge clk) begin
    stat.pop = rst_n && !stat.empty && $urandom_range(99) < pop_percent;
  end

  // RESET CHECKS
  logic rst_sampled = 1'b0;  // rst_n at the last rising edge
  logic rst_sampled_before = 1'b0;  // rst_n at the edge before that

  always @(posedge clk) begin
    rst_sampled <= rst_n;
    rst_sampled_before <= rst_sampled;
  end

  always @(negedge clk) begin
    if (!rst_sampled) begin
      check(!axi.awvalid && !axi.wvalid && !axi.bready && !res.ready, $sformatf(
            "awvalid %b, wvalid %b, bready %b, record ready %b after an edge with rst_n low",
            axi.awvalid, axi.wvalid, axi.bready, res.ready));
    end else if (!rst_sampled_before) begin
      check(!axi.awvalid && !axi.wvalid && !axi.bready, $sformatf(
            "awvalid %b, wvalid %b, bready %b in the cycle after the edge that ends reset",
            axi.awvalid, axi.wvalid, axi.bready));
    end
  end

  int aw_seen;  // address handshakes since time zero

  always @(posedge clk) if (rst_n && axi.awvalid && axi.awready) aw_seen++;

  // SEQUENCES
  task automatic set_traffic(int gap, int aw_percent, int w_percent, int latency, int errors,
                             int pops);
    res_gap_percent = gap;
    aw_ready_percent = aw_percent;
    w_ready_percent = w_percent;
    b_latency_max = latency;
    error_percent = errors;
    pop_percent = pops;
  endtask

  task automatic send(int count);
    repeat (count) to_send.push_back(random_record());
  endtask

  // Every vector as a found PBCH record, and its word again in a PBCH record of every other
  // status, in a found DCI record and in a found UCI record, which keep the payload as driven
  task automatic send_pbch_sweep();
    foreach (pbch_vectors[n]) begin
      rec_t r;
      rec_t other;
      r = random_record();
      pbch_found_record(r, pbch_vectors[n]);
      to_send.push_back(r);
      other = r;
      other.status = 4'(n % 6);
      if (other.status == 4'd1) other.status = 4'd0;
      if (other.status == 4'd2) other.status = 4'd3;
      other.written = other.payload;
      to_send.push_back(other);
      other = r;
      other.pbch = 1'b0;
      other.written = other.payload;
      to_send.push_back(other);
      other = r;
      other.status = 4'd1;
      uci_record(other);
      to_send.push_back(other);
    end
  endtask

  task automatic read_pbch_vectors();
    string path;
    int fd;
    string tag;
    pbch_vec_t v;
    if (!$value$plusargs("pbch_vectors=%s", path)) $fatal(1, "no +pbch_vectors file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s %d %d %h %h", tag, v.cell_id, v.lmax64, v.coded, v.payload
    ) == 5) begin
      if (tag != "P") $fatal(1, "bad PBCH vector tag %s", tag);
      pbch_vectors.push_back(v);
    end
    $fclose(fd);
    if (pbch_vectors.size() == 0) $fatal(1, "no PBCH vectors in %s", path);
  endtask

  task automatic wait_drained(int limit = 50_000);
    int waited = 0;
    while ((to_send.size() != 0 || sent.size() != 0 || res.valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "traffic drained");
    repeat (3) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    to_send.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int before_resp;
    int before_overflow;
    int before_dci;
    int before_uci;
    read_pbch_vectors();
    pbch_percent = 0;
    uci_percent = 0;
    rst_n = 1'b0;
    res.valid = 1'b0;
    stat.pop = 1'b0;
    set_traffic(0, 100, 100, 0, 0, 0);
    do_reset(4);

    // Single record with no back-pressure
    send(1);
    wait_drained();
    check(response_count == 1 && expect_fifo.size() == 1, "one record, one status word");
    pop_percent = 100;
    repeat (4) @(posedge clk);
    check(pop_count == 1, "status word popped");

    // PBCH records of every vector, then random traffic with back-pressure, B latency and
    // errors, a quarter of it PBCH records and a fifth UCI records
    set_traffic(0, 100, 100, 2, 0, 100);
    before_dci = dci_found_count;
    before_uci = uci_found_count;
    send_pbch_sweep();
    wait_drained();
    check(pbch_checked == pbch_vectors.size(), $sformatf(
          "found PBCH records compared %0d, expected %0d", pbch_checked, pbch_vectors.size()));
    check(pbch_found_count == pbch_vectors.size(), $sformatf(
          "pbch_found pulses %0d, expected %0d", pbch_found_count, pbch_vectors.size()));
    check(dci_found_count - before_dci == pbch_vectors.size(), $sformatf(
          "dci_found pulses %0d, expected %0d", dci_found_count - before_dci, pbch_vectors.size()));
    check(uci_found_count - before_uci == pbch_vectors.size(), $sformatf(
          "uci_found pulses %0d, expected %0d", uci_found_count - before_uci, pbch_vectors.size()));
    before_resp  = response_count;
    pbch_percent = 25;
    uci_percent  = 25;
    set_traffic(30, 60, 60, 12, 10, 40);
    send(400);
    wait_drained();
    check(response_count - before_resp == 400, $sformatf(
          "every record answered (%0d)", response_count - before_resp));
    check(result_err_count > 0, "error responses seen");
    check(dci_found_count > 0, "found records seen");
    check(overflow_count == 0, "no overflow while popping");

    // Heavy back-pressure on W only, then AW only
    set_traffic(0, 100, 15, 4, 5, 60);
    send(100);
    wait_drained();
    set_traffic(0, 15, 100, 4, 5, 60);
    send(100);
    wait_drained();

    // Long responses fill the outstanding limit
    max_outstanding = 0;
    set_traffic(0, 100, 100, 60, 0, 60);
    send(40);
    wait_drained();
    check(max_outstanding == 4, $sformatf("four records in flight (%0d)", max_outstanding));

    // Slow subordinate: every response 4,500 cycles late, then the address and then the data
    // channel refused for 6,000 cycles
    before_resp = response_count;
    set_traffic(0, 100, 100, 4500, 0, 100);
    b_latency_min = 4500;
    send(1);
    wait_drained();
    b_latency_min = 0;
    set_traffic(0, 0, 100, 0, 0, 100);
    send(1);
    repeat (6000) @(posedge clk);
    check(sent.size() == 1 && aw_done == 0, "address held while awready is low");
    set_traffic(0, 100, 100, 0, 0, 100);
    wait_drained();
    set_traffic(0, 100, 0, 0, 0, 100);
    send(1);
    repeat (6000) @(posedge clk);
    check(sent.size() == 1 && w_done == 0, "data held while wready is low");
    set_traffic(0, 100, 100, 0, 0, 100);
    wait_drained();
    check(response_count - before_resp == 3, "records to a slow subordinate answered");

    // Zero latency at full rate
    set_traffic(0, 100, 100, 0, 0, 100);
    send(100);
    wait_drained();

    // Overflow with no pops
    pop_percent = 100;
    repeat (80) @(posedge clk);
    pop_percent = 0;
    before_resp = response_count;
    before_overflow = overflow_count;
    set_traffic(10, 80, 80, 3, 0, 0);
    send(FifoDepth + 9);
    wait_drained();
    check(response_count - before_resp == FifoDepth + 9, "records written while the FIFO is full");
    check(overflow_count - before_overflow == 9, $sformatf(
          "overflow events %0d, expected 9", overflow_count - before_overflow));
    check(stat.level == 8'(FifoDepth), "FIFO full");
    pop_percent = 50;
    repeat (800) @(posedge clk);
    check(expect_fifo.size() == 0, "FIFO drained after overflow");

    // Filled to exactly 128 words, then the 129th response is dropped and counted once
    pop_percent = 0;
    before_resp = response_count;
    before_overflow = overflow_count;
    set_traffic(0, 100, 100, 0, 0, 0);
    send(FifoDepth);
    wait_drained();
    check(stat.level == 8'd128 && !stat.empty && overflow_count == before_overflow, $sformatf(
          "128 words held with no overflow, level %0d", stat.level));
    send(1);
    wait_drained();
    check(response_count - before_resp == 129, "the 129th record is written");
    check(overflow_count - before_overflow == 1, $sformatf(
          "one overflow for the 129th word, %0d seen", overflow_count - before_overflow));
    check(stat.level == 8'd128, "level stays at 128 after the dropped word");
    pop_percent = 100;
    repeat (200) @(posedge clk);
    check(expect_fifo.size() == 0 && stat.level == 8'd0, "FIFO drained in order after the drop");

    // Pops meeting pushes while nearly full
    pop_percent = 0;
    set_traffic(0, 100, 100, 0, 0, 0);
    send(FifoDepth - 1);
    wait_drained();
    pop_percent = 50;
    send(40);
    wait_drained();
    pop_percent = 100;
    repeat (200) @(posedge clk);

    // Full FIFO with slow pops, so that pushes meet pops at level 128
    pop_percent = 0;
    set_traffic(0, 100, 100, 0, 0, 0);
    send(FifoDepth);
    wait_drained();
    before_overflow = overflow_count;
    pop_percent = 30;
    send(120);
    wait_drained();
    check(full_meetings > 0, $sformatf("push met a pop of a full FIFO (%0d)", full_meetings));
    check(overflow_count > before_overflow, "overflow while popping slowly");
    pop_percent = 100;
    repeat (200) @(posedge clk);

    // Reset under traffic
    for (int round = 0; round < 4; round++) begin
      set_traffic(20, 70, 70, 8, 10, 50);
      send(60);
      repeat ($urandom_range(20, 200)) @(posedge clk);
      do_reset($urandom_range(1, 5));
      set_traffic(20, 70, 70, 8, 10, 50);
      send(30);
      wait_drained();
      pop_percent = 100;
      repeat (100) @(posedge clk);
    end

    // Record offered at the edge that starts a reset of one cycle, with records in flight. With
    // a single edge in reset, no later reset edge can hide a record that wrongly won over it.
    begin
      int waited;
      int aw_before;
      int accepted_before;
      set_traffic(0, 100, 100, 20, 0, 100);
      accepted_before = accepted_count;
      send(8);
      waited = 0;
      while (!(accepted_count >= accepted_before + 2 && res.valid && res.ready) && waited < 1000)
      begin
        @(negedge clk);
        waited++;
      end
      check(res.valid && res.ready, "record offered with ready high before a one-cycle reset");
      rst_n = 1'b0;
      to_send.delete();
      @(negedge clk);
      rst_n = 1'b1;
      aw_before = aw_seen;
      repeat (100) @(posedge clk);
      check(aw_seen == aw_before && sent.size() == 0 && res.idle, $sformatf(
            "record at the edge that starts reset not written, %0d addresses seen",
            aw_seen - aw_before));
      before_resp = response_count;
      send(10);
      wait_drained();
      check(response_count - before_resp == 10, "records after a one-cycle reset answered");
    end

    check(pbch_words > 0, "status words with the PBCH bit popped");
    check(pbch_checked > pbch_vectors.size(), "found PBCH records in random traffic");
    check(uci_words > 0, "status words with the UCI bit popped");
    check(uci_checked > pbch_vectors.size(), "UCI records in random traffic");
    check(uci_found_count > pbch_vectors.size(), "found UCI records in random traffic");
    $display("records %0d, errors %0d, found %0d DCI and %0d PBCH (%0d compared), overflows %0d",
             response_count, result_err_count, dci_found_count, pbch_found_count, pbch_checked,
             overflow_count);
    $display("UCI records %0d compared, %0d found", uci_checked, uci_found_count);
    $display("pops %0d, %0d with the PBCH bit, %0d with the UCI bit", pop_count, pbch_words,
             uci_words);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atl_out unit test failed");
    $finish;
  end

endmodule
