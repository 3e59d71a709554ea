// LLR store with two halves of 128 CCEs, filled from the stream and read by rate recovery.
module atl_llrbuf
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_axis_if.sink axis,
    atl_slot_if.llrbuf slot,
    atl_llr_rd_if.llrbuf rd,
    atl_evt_if.llrbuf evt,
    atl_pwr_if.llrbuf pwr
);

  localparam int unsigned Halves = 2;
  localparam int unsigned BeatWidth = 3;
  localparam int unsigned WordWidth = 3;
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(AxisBeatsPerCce - 1);
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(RegsPerCce - 1);

  // RESET RELEASE
  // Nothing is taken in the first cycle after reset, so the flag comes up one cycle late.
  logic armed;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // SEALING
  logic [Halves-1:0] sealed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sealed <= '0;
    end else begin
      if (slot.release_valid) sealed[slot.release_half] <= 1'b0;
      if (slot.start) sealed[slot.start_half] <= 1'b1;
    end
  end

  assign slot.half_sealed = sealed;

  // INPUT REGISTERS
  // The ready comes from flops only, so the port takes a beat before it knows the named half.
  // Beats go through a head register, and a skid register takes the one beat that can
  // arrive while the head waits. A beat remembers whether its half was filling when it was
  // taken, so a packet taken before a seal still belongs to that fill.
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] keep;
    logic last;
    logic [AxisUserWidth-1:0] user;
    logic filling;  // the named half was filling when the port took the beat
    logic released;  // that fill has since been released
  } beat_t;

  beat_t port_beat;
  beat_t head;
  beat_t skid;
  logic  head_valid;
  logic  skid_valid;
  logic  head_load;
  logic  port_fire;
  logic  beat_fire;  // the head beat is processed

  assign axis.tready = armed && !pwr.hold && !skid_valid;
  assign port_fire   = axis.tvalid && axis.tready;
  assign head_load   = !head_valid || beat_fire;

  always_comb begin
    port_beat.data = axis.tdata;
    port_beat.keep = axis.tkeep;
    port_beat.last = axis.tlast;
    port_beat.user = axis.tuser;
    port_beat.filling = !sealed[axis.tuser[AxisUserWidth-1]];
    port_beat.released = 1'b0;
  end

  // A release ends the fill of every held beat taken before it
  function automatic beat_t age(beat_t beat);
    beat_t aged;
    aged = beat;
    if (slot.release_valid && beat.filling && beat.user[AxisUserWidth-1] == slot.release_half) begin
      aged.released = 1'b1;
    end
    return aged;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= skid_valid || port_fire;
      skid_valid <= 1'b0;
    end else if (port_fire) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) head <= age(skid_valid ? skid : port_beat);
    else head <= age(head);
    if (!head_load && port_fire) skid <= port_beat;
    else skid <= age(skid);
  end

  // PACKET ASSEMBLY
  logic [BeatWidth-1:0] beat;  // beat index inside the packet
  logic [AxisUserWidth-1:0] packet_user;
  logic packet_bad;
  ch_llr_t [LlrsPerCce-1:0] assembly;

  logic beat_safe;
  logic beat_bad;
  logic beat_end;
  logic beat_user_half;
  logic [AxiStrbWidth-1:0] keep_expected;

  logic writer_active;
  logic writer_fire;
  logic [WordWidth-1:0] writer_word;
  logic writer_half;
  cce_t writer_cce;
  logic writer_keep;  // cleared when the half is released under the writer

  function automatic ch_llr_t saturate(llr_t value);
    if (value > llr_t'(ChLlrMax)) return ch_llr_t'(ChLlrMax);
    if (value < -llr_t'(ChLlrMax)) return -ch_llr_t'(ChLlrMax);
    return ch_llr_t'(value);
  endfunction

  // A beat overwrites LLRs 16b to 16b+15 of the assembly buffer, which must already be in
  // the store. Word w holds LLRs 18w to 18w+17, so beat b needs min(b+1, 6) words written.
  logic [WordWidth:0] words_done;
  logic [WordWidth:0] words_needed;

  assign words_done = {1'b0, writer_word} + (WordWidth + 1)'(writer_fire);
  assign words_needed = (beat == LastBeat) ? (WordWidth + 1)'(RegsPerCce)
      : (WordWidth + 1)'(beat) + 1'b1;
  assign beat_safe = !writer_active || (words_done >= words_needed);

  assign beat_user_half = head.user[AxisUserWidth-1];
  assign beat_fire = head_valid && (head.filling || !sealed[beat_user_half]) && beat_safe;

  // Malformed beat checks
  assign keep_expected = (beat == LastBeat) ? AxisLastKeep : '1;
  assign beat_end = head.last || (beat == LastBeat);
  assign beat_bad = (head.keep != keep_expected)
      || ((beat != '0) && (head.user != packet_user))
      || (head.last != (beat == LastBeat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      packet_user <= '0;
      packet_bad <= 1'b0;
    end else if (beat_fire) begin
      if (beat == '0) packet_user <= head.user;
      if (beat_end) begin
        beat <= '0;
        packet_bad <= 1'b0;
      end else begin
        beat <= beat + 1'b1;
        packet_bad <= packet_bad || beat_bad;
      end
    end
  end

  for (genvar i = 0; i < LlrsPerCce; i++) begin : g_assembly
    localparam logic [BeatWidth-1:0] BeatOf = BeatWidth'(i / AxisBeatLlrs);
    localparam int unsigned Lane = i % AxisBeatLlrs;

    always_ff @(posedge clk) begin
      if (beat_fire && (beat == BeatOf)) begin
        assembly[i] <= saturate(head.data[Lane*LlrWidth+:LlrWidth]);
      end
    end
  end

  // COMMIT AND ERRORS
  logic packet_commit;
  logic packet_drop;

  assign packet_commit = beat_fire && beat_end && !packet_bad && !beat_bad;
  assign packet_drop   = beat_fire && beat_end && (packet_bad || beat_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) evt.stream_err <= 1'b0;
    else evt.stream_err <= packet_drop;
  end

  // STORE WRITER
  // A read of the writer's half wins and the write waits a cycle. Reads come only from
  // sealed halves, so this meets only the last words of a packet taken before the seal.
  logic read_hits_writer;
  logic [Halves-1:0][StoreCces-1:0] written;
  store_addr_t writer_addr;
  reg_word_t writer_data;

  assign read_hits_writer = rd.req && (rd.half == writer_half);
  assign writer_fire = writer_active && !read_hits_writer;
  assign writer_addr = store_addr_t'(writer_cce) * store_addr_t'(RegsPerCce)
      + store_addr_t'(writer_word);

  always_comb begin
    writer_data = '0;
    for (int w = 0; w < RegsPerCce; w++) begin
      if (writer_word == WordWidth'(w)) begin
        writer_data = assembly[w*LlrsPerReg+:LlrsPerReg];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_active <= 1'b0;
      writer_word <= '0;
      writer_half <= 1'b0;
      writer_cce <= '0;
      writer_keep <= 1'b0;
      written <= '0;
    end else begin
      if (writer_fire) begin
        writer_word <= writer_word + 1'b1;
        if (writer_word == LastWord) begin
          writer_active <= 1'b0;
          if (writer_keep) written[writer_half][writer_cce] <= 1'b1;
        end
      end

      if (slot.release_valid) begin
        written[slot.release_half] <= '0;
        if (slot.release_half == writer_half) writer_keep <= 1'b0;
      end

      if (packet_commit) begin
        writer_active <= 1'b1;
        writer_word <= '0;
        writer_half <= packet_user[AxisUserWidth-1];
        writer_cce <= cce_t'(packet_user);
        writer_keep <= !age(head).released;
      end
    end
  end

  assign rd.written = written;

  // MACROS
  logic [Halves-1:0] ram_cs;
  logic [Halves-1:0] ram_we;
  store_addr_t [Halves-1:0] ram_addr;
  reg_word_t [Halves-1:0] ram_rdata;

  for (genvar h = 0; h < Halves; h++) begin : g_half
    logic read_here;
    logic write_here;

    assign read_here   = rd.req && (rd.half == 1'(h));
    assign write_here  = writer_fire && (writer_half == 1'(h));
    assign ram_cs[h]   = read_here || write_here;
    assign ram_we[h]   = write_here;
    assign ram_addr[h] = write_here ? writer_addr : rd.addr;

    atl_ram_1p #(
        .DEPTH(StoreWords),
        .WIDTH(RegWordWidth)
    ) u_ram (
        .clk(clk),
        .cs(ram_cs[h]),
        .we(ram_we[h]),
        .addr(ram_addr[h]),
        .wdata(writer_data),
        .rdata(ram_rdata[h])
    );
  end

  // READ PORT
  logic read_half;

  always_ff @(posedge clk) begin
    if (!rst_n) rd.rvalid <= 1'b0;
    else rd.rvalid <= rd.req;
  end

  always_ff @(posedge clk) begin
    if (rd.req) read_half <= rd.half;
  end

  assign rd.rdata = ram_rdata[read_half];

  // ACTIVITY
  assign pwr.llrbuf_busy = head_valid || skid_valid || (beat != '0) || writer_active;

endmodule
