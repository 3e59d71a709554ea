// Unit testbench of the LLR store with a behavioural reference of the stream rules.
module tb_atl_llrbuf;
  import atl_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned WaitLimit = 20_000;
  localparam int unsigned Seed = 20261220;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  atl_axis_if axis ();
  atl_slot_if slot ();
  atl_llr_rd_if rd ();
  atl_evt_if evt ();
  atl_pwr_if pwr ();

  atl_llrbuf dut (
      .clk(clk),
      .rst_n(rst_n),
      .axis(axis),
      .slot(slot),
      .rd(rd),
      .evt(evt),
      .pwr(pwr)
  );

  `include "dv/unit/common/atl_tb_check.svh"

  task automatic report_end();
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  // REFERENCE MODEL
  int ref_store[2][StoreCces][LlrsPerCce];
  bit ref_written[2][StoreCces];
  int ref_errors = 0;
  int ref_beat = 0;
  int ref_user;
  bit ref_bad;
  int ref_llrs[LlrsPerCce];

  function automatic int saturate(int value);
    if (value > ChLlrMax) return ChLlrMax;
    if (value < -ChLlrMax) return -ChLlrMax;
    return value;
  endfunction

  function automatic void ref_reset();
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < StoreCces; c++) ref_written[h][c] = 0;
    end
    ref_beat = 0;
    ref_bad  = 0;
  endfunction

  function automatic void ref_take(logic [AxiDataWidth-1:0] data, logic [AxiStrbWidth-1:0] keep,
                                   logic last, logic [AxisUserWidth-1:0] user);
    bit bad;
    bit ends;
    logic [AxiStrbWidth-1:0] keep_ok;
    keep_ok = (ref_beat == 6) ? AxisLastKeep : 16'hffff;
    bad = (keep != keep_ok) || (last != (ref_beat == 6))
        || ((ref_beat != 0) && (int'(user) != ref_user));
    if (ref_beat == 0) ref_user = int'(user);
    for (int i = 0; i < AxisBeatLlrs; i++) begin
      if (ref_beat * AxisBeatLlrs + i < LlrsPerCce) begin
        ref_llrs[ref_beat*AxisBeatLlrs+i] = saturate(int'($signed(data[i*8+:8])));
      end
    end
    ends = last || (ref_beat == 6);
    if (ends) begin
      if (bad || ref_bad) begin
        ref_errors++;
      end else begin
        int half;
        int cce;
        half = ref_user >> 7;
        cce  = ref_user & 127;
        for (int i = 0; i < LlrsPerCce; i++) ref_store[half][cce][i] = ref_llrs[i];
        ref_written[half][cce] = 1;
      end
      ref_beat = 0;
      ref_bad  = 0;
    end else begin
      ref_beat++;
      ref_bad = ref_bad || bad;
    end
  endfunction

  // Stream monitor feeds the reference
  // A beat taken at the edge that starts reset is lost, so the reference never sees it.
  int   taken = 0;
  int   taken_in_reset = 0;  // at a later edge of reset or at the edge that ends it
  int   lost_at_reset = 0;  // at the edge that starts reset
  logic rst_sampled = 1'b0;  // rst_n at the last rising edge
  logic rst_sampled_before = 1'b0;  // rst_n at the edge before that

  always @(posedge clk) begin
    rst_sampled <= rst_n;
    rst_sampled_before <= rst_sampled;
    if (axis.tvalid && axis.tready) begin
      if (!rst_n && rst_sampled) lost_at_reset <= lost_at_reset + 1;
      else if (!rst_n || !rst_sampled) taken_in_reset <= taken_in_reset + 1;
      else begin
        ref_take(axis.tdata, axis.tkeep, axis.tlast, axis.tuser);
        taken <= taken + 1;
      end
    end
  end

  // Every reset here is applied with the hold off, so tready must rise right after it.
  always @(negedge clk) begin
    if (!rst_sampled) begin
      check(!axis.tready, "tready low from the edge that starts reset to the edge that ends it");
    end else if (!rst_sampled_before) begin
      check(axis.tready, "tready high in the cycle after the edge that ends reset");
    end
  end

  int seen_errors = 0;

  always @(posedge clk) begin
    if (rst_n && evt.stream_err) seen_errors <= seen_errors + 1;
  end

  // COVER POINTS
  // Packets as the store sees them, each with the first rule it breaks
  typedef enum int {
    SEEN_GOOD,
    SEEN_EARLY_LAST,
    SEEN_NO_LAST,
    SEEN_BAD_KEEP,
    SEEN_USER_CHANGE
  } seen_kind_e;

  covergroup cg_packet with function sample (seen_kind_e kind);
    cp_kind: coverpoint kind {
      bins good = {SEEN_GOOD};
      bins early_last = {SEEN_EARLY_LAST};
      bins no_last = {SEEN_NO_LAST};
      bins bad_keep = {SEEN_BAD_KEEP};
      bins user_change = {SEEN_USER_CHANGE};
    }
  endgroup

  cg_packet packet_cover = new();
  int cover_beat = 0;
  logic [AxisUserWidth-1:0] cover_user;
  bit cover_keep_bad;
  bit cover_user_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      cover_beat = 0;
    end else if (axis.tvalid && axis.tready) begin
      bit keep_bad;
      bit user_bad;
      keep_bad = axis.tkeep != (cover_beat == 6 ? AxisLastKeep : 16'hffff);
      user_bad = cover_beat != 0 && axis.tuser != cover_user;
      if (cover_beat == 0) begin
        cover_user = axis.tuser;
        cover_keep_bad = 0;
        cover_user_bad = 0;
      end
      cover_keep_bad |= keep_bad;
      cover_user_bad |= user_bad;
      if (axis.tlast || cover_beat == 6) begin
        if (axis.tlast && cover_beat < 6) packet_cover.sample(SEEN_EARLY_LAST);
        else if (!axis.tlast) packet_cover.sample(SEEN_NO_LAST);
        else if (cover_keep_bad) packet_cover.sample(SEEN_BAD_KEEP);
        else if (cover_user_bad) packet_cover.sample(SEEN_USER_CHANGE);
        else packet_cover.sample(SEEN_GOOD);
        cover_beat = 0;
      end else begin
        cover_beat++;
      end
    end
  end

  // STREAM SOURCE
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] keep;
    logic last;
    logic [AxisUserWidth-1:0] user;
  } beat_t;

  beat_t beats[$];
  int gap_max = 3;
  bit source_flush = 0;

  bit beat_taken = 0;

  always @(posedge clk) beat_taken <= axis.tvalid && axis.tready;

  initial begin
    axis.tvalid = 1'b0;
    axis.tdata  = '0;
    axis.tkeep  = '0;
    axis.tlast  = 1'b0;
    axis.tuser  = '0;
    forever begin
      @(negedge clk);
      if (source_flush) begin
        beats.delete();
        axis.tvalid = 1'b0;
      end else begin
        if (beat_taken) begin
          void'(beats.pop_front());
          axis.tvalid = 1'b0;
        end
        if (!axis.tvalid && (beats.size() != 0) && ($urandom_range(0, gap_max) == 0)) begin
          axis.tvalid = 1'b1;
          {axis.tdata, axis.tkeep, axis.tlast, axis.tuser} = beats[0];
        end
      end
    end
  end

  typedef enum int {
    PKT_GOOD,
    PKT_EARLY_LAST,
    PKT_NO_LAST,
    PKT_BAD_KEEP,
    PKT_USER_CHANGE
  } kind_e;

  task automatic queue_packet(input int half, input int cce, input int llrs[LlrsPerCce],
                              input kind_e kind);
    int bad_beat;
    int beat_count;
    bad_beat   = $urandom_range(0, 6);
    beat_count = AxisBeatsPerCce;
    if (kind == PKT_EARLY_LAST) begin
      bad_beat   = $urandom_range(0, 5);
      beat_count = bad_beat + 1;
    end
    if (kind == PKT_USER_CHANGE) bad_beat = $urandom_range(1, 6);
    for (int b = 0; b < beat_count; b++) begin
      beat_t beat;
      for (int i = 0; i < AxisBeatLlrs; i++) begin
        int index;
        index = b * AxisBeatLlrs + i;
        beat.data[i*8+:8] = (index < LlrsPerCce) ? 8'(llrs[index]) : 8'($urandom());
      end
      beat.keep = (b == 6) ? AxisLastKeep : 16'hffff;
      beat.last = (b == 6);
      beat.user = AxisUserWidth'({half[0], cce[6:0]});
      case (kind)
        PKT_EARLY_LAST: if (b == bad_beat) beat.last = 1'b1;
        PKT_NO_LAST: if (b == 6) beat.last = 1'b0;
        PKT_BAD_KEEP: begin
          if (b == bad_beat) begin
            logic [AxiStrbWidth-1:0] keep;
            do keep = AxiStrbWidth'($urandom()); while (keep == beat.keep);
            beat.keep = keep;
          end
        end
        // The changed CCE stays in the same half, so the beat is never held off.
        PKT_USER_CHANGE: if (b >= bad_beat) beat.user = {half[0], 7'(cce + 1)};
        default: ;
      endcase
      beats.push_back(beat);
    end
  endtask

  function automatic void random_llrs(output int llrs[LlrsPerCce], input int style);
    for (int i = 0; i < LlrsPerCce; i++) begin
      case (style)
        0: llrs[i] = $urandom_range(0, 255) - 128;
        1: llrs[i] = ($urandom_range(0, 1) == 1) ? 127 : -127;
        default: llrs[i] = $urandom_range(0, 62) - 31;
      endcase
    end
  endfunction

  task automatic queue_random(input int half, input int cce, input bit allow_bad);
    int llrs[LlrsPerCce];
    kind_e kind;
    random_llrs(llrs, $urandom_range(0, 2));
    kind = PKT_GOOD;
    if (allow_bad && ($urandom_range(0, 4) == 0)) kind = kind_e'($urandom_range(1, 4));
    queue_packet(half, cce, llrs, kind);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while ((beats.size() != 0) || axis.tvalid || pwr.llrbuf_busy) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        check(0, "stream did not drain");
        break;
      end
    end
    repeat (2) @(negedge clk);
  endtask

  // Signals are sampled a little after the falling edge, once every process has run.
  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  // SLOT CONTROL
  task automatic start_half(input int half);
    slot.start = 1'b1;
    slot.start_half = half[0];
    slot.start_ctx = 1'b0;
    @(negedge clk);
    slot.start = 1'b0;
  endtask

  task automatic release_half(input int half);
    slot.release_valid = 1'b1;
    slot.release_half  = half[0];
    slot.release_ctx   = 1'b0;
    @(negedge clk);
    slot.release_valid = 1'b0;
    for (int c = 0; c < StoreCces; c++) ref_written[half][c] = 0;
  endtask

  // READ PORT
  // One read a cycle; data is compared one cycle later.
  int read_errors = 0;

  task automatic read_word(input int half, input int cce, input int word);
    rd.req  = 1'b1;
    rd.half = half[0];
    rd.addr = store_addr_t'(cce * RegsPerCce + word);
    @(negedge clk);
    rd.req = 1'b0;
    if (!rd.rvalid) read_errors++;
    for (int j = 0; j < LlrsPerReg; j++) begin
      int got;
      got = int'($signed(rd.rdata[j*ChLlrWidth+:ChLlrWidth]));
      if (got != ref_store[half][cce][word*LlrsPerReg+j]) begin
        if (read_errors < 5) begin
          $display("  half %0d CCE %0d word %0d LLR %0d is %0d, expected %0d", half, cce, word, j,
                   got, ref_store[half][cce][word*LlrsPerReg+j]);
        end
        read_errors++;
      end
    end
  endtask

  task automatic check_half(input int half, input string what);
    bit map_ok;
    read_errors = 0;
    map_ok = 1;
    for (int c = 0; c < StoreCces; c++) begin
      if (rd.written[half][c] != ref_written[half][c]) map_ok = 0;
      if (ref_written[half][c]) for (int w = 0; w < RegsPerCce; w++) read_word(half, c, w);
    end
    check(map_ok, {what, ": written map"});
    check(read_errors == 0, {what, ": store contents"});
  endtask

  task automatic check_errors(input string what);
    @(negedge clk);
    check(seen_errors == ref_errors, $sformatf(
          "%s: %0d stream errors, expected %0d", what, seen_errors, ref_errors));
  endtask

  // Random reads of a sealed half while the other half fills
  bit background_en = 0;
  int background_half;
  int background_reads = 0;

  task automatic background_reader();
    while (background_en) begin
      int c;
      c = $urandom_range(0, StoreCces - 1);
      if (ref_written[background_half][c] && ($urandom_range(0, 1) == 1)) begin
        read_word(background_half, c, $urandom_range(0, RegsPerCce - 1));
        background_reads++;
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // Random hold from the power unit
  bit hold_en = 0;

  always @(negedge clk) begin
    pwr.hold <= hold_en && ($urandom_range(0, 7) == 0);
  end

  // MAIN
  initial begin
    int llrs[LlrsPerCce];

    void'($urandom(Seed));
    slot.start = 1'b0;
    slot.start_half = 1'b0;
    slot.start_ctx = 1'b0;
    slot.release_valid = 1'b0;
    slot.release_half = 1'b0;
    slot.release_ctx = 1'b0;
    slot.ctx = '0;
    rd.req = 1'b0;
    rd.half = 1'b0;
    rd.addr = '0;
    pwr.hold = 1'b0;
    ref_reset();

    // Reset with a beat waiting; it is taken from the second cycle after reset
    rst_n = 1'b0;
    random_llrs(llrs, 0);
    queue_packet(0, 3, llrs, PKT_GOOD);
    gap_max = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check(!axis.tready, "tready low in the first cycle after reset");
    @(negedge clk);
    check(axis.tready, "tready high in the second cycle after reset");
    wait_idle();
    check(taken_in_reset == 0, "no beat taken in or just after reset");
    check(rd.written[0][3], "first packet after reset written");

    // Saturation, directed
    for (int i = 0; i < LlrsPerCce; i++) begin
      automatic int values[8] = '{127, -128, -127, 32, -32, 31, -31, 0};
      llrs[i] = values[i%8];
    end
    queue_packet(0, 10, llrs, PKT_GOOD);
    random_llrs(llrs, 1);
    queue_packet(0, 11, llrs, PKT_GOOD);

    // Every malformed kind over a written CCE, which must keep its contents
    for (int kind = 1; kind <= 4; kind++) begin
      for (int n = 0; n < 4; n++) begin
        random_llrs(llrs, 0);
        queue_packet(0, 20 + kind, llrs, PKT_GOOD);
        random_llrs(llrs, 0);
        queue_packet(0, 20 + kind, llrs, kind_e'(kind));
        random_llrs(llrs, 0);
        queue_packet(0, 40 + kind, llrs, PKT_GOOD);
      end
    end
    wait_idle();
    check_errors("malformed packets");

    // Random packets with gaps and hold, half 0
    gap_max = 3;
    hold_en = 1;
    for (int n = 0; n < 150; n++) queue_random(0, $urandom_range(0, StoreCces - 1), 1);
    wait_idle();
    hold_en = 0;
    check_errors("random packets, half 0");
    start_half(0);
    check_half(0, "half 0 after random packets");

    // Half 1 fills while half 0 is read; a packet for half 0 waits for the release
    background_half = 0;
    background_en   = 1;
    fork
      background_reader();
    join_none
    hold_en = 1;
    for (int n = 0; n < 100; n++) queue_random(1, $urandom_range(0, StoreCces - 1), 1);
    random_llrs(llrs, 0);
    queue_packet(0, 77, llrs, PKT_GOOD);
    for (int n = 0; n < 800; n++) @(negedge clk);
    check(beats.size() != 0, "packet for a sealed half held off");
    background_en = 0;
    @(negedge clk);
    check(background_reads > 50, $sformatf("background reads, %0d", background_reads));
    check(read_errors == 0, "background reads of the sealed half");
    release_half(0);
    wait_idle();
    hold_en = 0;
    check_errors("half 1 with reads of half 0");
    start_half(1);
    check_half(1, "half 1");
    start_half(0);
    check_half(0, "half 0 after release and one packet");
    release_half(1);
    release_half(0);

    // Start at the last beat of a packet, then reads of that half at once
    gap_max = 0;
    for (int n = 0; n < 6; n++) begin
      random_llrs(llrs, 0);
      queue_packet(1, 60 + n, llrs, PKT_GOOD);
    end
    wait_idle();
    random_llrs(llrs, 0);
    queue_packet(1, 90, llrs, PKT_GOOD);
    while (!(axis.tvalid && axis.tlast && axis.tready)) settle();
    slot.start = 1'b1;
    slot.start_half = 1'b1;
    @(negedge clk);
    slot.start  = 1'b0;
    read_errors = 0;
    for (int n = 0; n < 12; n++) read_word(1, 60 + n % 6, n % RegsPerCce);
    check(read_errors == 0, "reads during the last writes after a seal");
    wait_idle();
    check_half(1, "half 1 sealed with a packet pending");
    release_half(1);

    // Release while the last words are still being written; the CCE stays unwritten
    random_llrs(llrs, 0);
    queue_packet(0, 33, llrs, PKT_GOOD);
    while (!(axis.tvalid && axis.tlast && axis.tready)) settle();
    slot.start = 1'b1;
    slot.start_half = 1'b0;
    @(negedge clk);
    slot.start = 1'b0;
    release_half(0);
    wait_idle();
    check(rd.written[0] == '0, "release during the last writes leaves the map clear");

    // Start in the middle of a packet; two more beats are taken, the rest waits for the release
    random_llrs(llrs, 0);
    queue_packet(0, 100, llrs, PKT_GOOD);
    while (!(axis.tvalid && axis.tready && (ref_beat == 2))) settle();
    start_half(0);
    for (int n = 0; n < 50; n++) @(negedge clk);
    check(ref_beat == 5 && axis.tvalid && !axis.tready, "rest of a packet held by the seal");
    check(pwr.llrbuf_busy, "busy with a packet in progress");
    release_half(0);
    wait_idle();
    check(!pwr.llrbuf_busy, "idle after the stream drains");
    start_half(0);
    check_half(0, "packet finished after the release");
    release_half(0);

    // Reset in the middle of a packet, with the next packet waiting
    gap_max = 0;
    random_llrs(llrs, 0);
    queue_packet(1, 5, llrs, PKT_GOOD);
    while (!(axis.tvalid && axis.tready && (ref_beat == 4))) settle();
    rst_n = 1'b0;
    source_flush = 1;
    settle();
    source_flush = 0;
    ref_reset();
    random_llrs(llrs, 0);
    queue_packet(1, 6, llrs, PKT_GOOD);
    @(negedge clk);
    rst_n = 1'b1;
    check(!axis.tready, "tready low in the first cycle after a reset in traffic");
    wait_idle();
    check(rd.written[1] == (StoreCces'(1) << 6) && rd.written[0] == '0,
          "maps after a reset in traffic");
    check(taken_in_reset == 0, "no beat taken in or just after the second reset");
    check(lost_at_reset == 1, $sformatf(
          "one beat at the edge that starts the second reset, %0d seen", lost_at_reset));
    start_half(1);
    check_half(1, "half 1 after a reset in traffic");
    release_half(1);

    // Last beat of a packet at the edge that starts a reset of one cycle. With a single edge in
    // reset, no later reset edge can hide a beat that wrongly won over the reset.
    random_llrs(llrs, 0);
    queue_packet(0, 50, llrs, PKT_GOOD);
    while (!(axis.tvalid && axis.tready && axis.tlast)) settle();
    rst_n = 1'b0;
    source_flush = 1;
    settle();
    source_flush = 0;
    rst_n = 1'b1;
    ref_reset();
    wait_idle();
    check(lost_at_reset == 2, $sformatf(
          "last beat at the edge that starts a one-cycle reset, %0d beats lost", lost_at_reset));
    check(taken_in_reset == 0, "no beat taken in or just after the one-cycle reset");
    check(rd.written[0] == '0 && rd.written[1] == '0,
          "packet ending at the edge that starts reset not stored");
    check_errors("packet ending at the edge that starts reset");
    random_llrs(llrs, 0);
    queue_packet(0, 51, llrs, PKT_GOOD);
    wait_idle();
    start_half(0);
    check_half(0, "half 0 after a one-cycle reset");

    // Read of the sealed half at the edge that starts a reset of one cycle, with the read
    // before it in flight
    rd.req  = 1'b1;
    rd.half = 1'b0;
    rd.addr = '0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rd.req = 1'b0;
    rst_n  = 1'b1;
    check(!rd.rvalid, "no read data in the cycle after the edge that starts reset");
    @(negedge clk);
    ref_reset();
    check(!rd.rvalid && rd.written[0] == '0 && slot.half_sealed == '0,
          "read at the edge that starts a one-cycle reset dropped with the half");

    // Random slots, both halves, with hold and malformed packets
    gap_max = 2;
    hold_en = 1;
    for (int round = 0; round < 4; round++) begin
      int half;
      half = round % 2;
      for (int n = 0; n < 60; n++) queue_random(half, $urandom_range(0, StoreCces - 1), 1);
      wait_idle();
      start_half(half);
      check_half(half, $sformatf("random slot %0d", round));
      release_half(half);
    end
    hold_en = 0;
    check_errors("random slots");

    report_end();
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
