module atl_tb_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [35:0] beat_addr_t;

  typedef struct {
    logic [39:0] addr;
    int beats;
    longint due;
  } request_t;

  typedef struct {
    logic [1:0] resp;
    longint due;
  } response_t;

  // SETTINGS
  int read_latency_min = 0;
  int read_latency_max = 30;
  int write_latency_min = 0;
  int write_latency_max = 30;
  int ready_percent = 70;  // chance that a ready is high in a cycle
  int valid_gap_percent = 20;  // chance of an idle cycle before an R beat or a B response
  bit hold_reads;  // keeps arready low
  int arready_low;  // cycles each read address waits before arready can rise
  int awready_low;  // cycles each write address waits before awready can rise
  int wready_low;  // cycles the first W beat of each burst waits before wready can rise
  int rvalid_low;  // cycles each R beat is held back once it is due

  // STATE
  logic [127:0] memory[beat_addr_t];
  bit read_error[beat_addr_t];  // by beat address
  bit write_error[beat_addr_t];  // by burst start address
  request_t read_queue[$];
  int read_beat;
  request_t write_queue[$];
  logic [127:0] write_beats[$];
  int write_bursts_ready;  // complete W bursts not yet matched with an address
  response_t response_queue[$];
  longint cycle;
  int read_wait;  // cycles the present read address has waited
  int write_wait;  // cycles the present write address has waited
  int data_wait;  // cycles the first beat of the present W burst has waited
  bit data_first;  // the next W beat starts a burst
  int beat_wait;  // cycles the next R beat has been due

  // READ LOG
  typedef struct {
    logic [39:0] addr;
    int beats;
    longint cycle;
  } read_entry_t;
  read_entry_t read_log[$];  // every read burst since the last clear_log

  function automatic void clear_log();
    read_log.delete();
  endfunction

  // STATISTICS
  int unloaded_reads;
  int read_bursts;
  int write_bursts;
  int read_beats;

  // BACKDOOR
  function automatic void load(logic [39:0] addr, logic [127:0] data);
    memory[addr[39:4]] = data;
  endfunction

  function automatic logic [127:0] peek(logic [39:0] addr);
    if (memory.exists(addr[39:4])) return memory[addr[39:4]];
    return 'x;
  endfunction

  function automatic void clear();
    memory.delete();
    read_error.delete();
    write_error.delete();
  endfunction

  function automatic void set_read_error(logic [39:0] addr);
    read_error[addr[39:4]] = 1'b1;
  endfunction

  function automatic void set_write_error(logic [39:0] addr);
    write_error[addr[39:4]] = 1'b1;
  endfunction

  function automatic void set_profile(int latency_min, int latency_max, int ready, int gap);
    read_latency_min = latency_min;
    read_latency_max = latency_max;
    write_latency_min = latency_min;
    write_latency_max = latency_max;
    ready_percent = ready;
    valid_gap_percent = gap;
  endfunction

  function automatic void clear_stalls();
    arready_low = 0;
    awready_low = 0;
    wready_low = 0;
    rvalid_low = 0;
  endfunction

  function automatic int reads_pending();
    return read_queue.size();
  endfunction

  function automatic int writes_pending();
    return write_queue.size() + response_queue.size() + write_beats.size();
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  assign bid = 4'd0;
  assign rid = 4'd0;

  // CHANNEL PROCESS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      write_beats.delete();
      response_queue.delete();
      write_bursts_ready = 0;
      read_beat = 0;
      read_wait = 0;
      write_wait = 0;
      data_wait = 0;
      data_first = 1'b1;
      beat_wait = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      // Handshakes of this edge
      if (arvalid && arready) begin
        read_queue.push_back('{araddr, int'(arlen) + 1,
                             cycle + longint'($urandom_range(read_latency_max, read_latency_min))});
        read_log.push_back('{araddr, int'(arlen) + 1, cycle});
        read_bursts++;
      end
      if (rvalid && rready) begin
        beat_wait = 0;
        read_beat++;
        read_beats++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
      if (awvalid && awready) write_queue.push_back('{awaddr, int'(awlen) + 1, 0});
      if (wvalid && wready) begin
        write_beats.push_back(wdata);
        if (wlast) write_bursts_ready++;
      end
      if (bvalid && bready) void'(response_queue.pop_front());

      // Stretches of low ready, counted from the cycle a valid is first seen
      if (arvalid && arready) read_wait = 0;
      else if (arvalid) read_wait++;
      if (awvalid && awready) write_wait = 0;
      else if (awvalid) write_wait++;
      if (wvalid && wready) begin
        data_wait  = 0;
        data_first = wlast;
      end else if (wvalid && data_first) data_wait++;

      // Complete a write burst once its address and its data are both in
      if (write_queue.size() > 0 && write_bursts_ready > 0) begin
        request_t request;
        request = write_queue.pop_front();
        for (int i = 0; i < request.beats && write_beats.size() > 0; i++) begin
          memory[request.addr[39:4]+36'(i)] = write_beats.pop_front();
        end
        write_bursts_ready--;
        write_bursts++;
        response_queue.push_back(
            '{write_error.exists(request.addr[39:4]) ? RespSlverr : RespOkay,
            cycle + longint'($urandom_range(write_latency_max, write_latency_min))});
      end

      // Ready signals for the next cycle
      arready <= !hold_reads && read_wait >= arready_low && chance(ready_percent);
      awready <= write_wait >= awready_low && chance(ready_percent);
      wready  <= (!data_first || data_wait >= wready_low) && chance(ready_percent);

      // Read data
      if (!(rvalid && !rready)) begin
        if (read_queue.size() > 0 && read_queue[0].due <= cycle && beat_wait < rvalid_low) begin
          beat_wait++;
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end else if (read_queue.size() > 0 && read_queue[0].due <= cycle &&
                     !chance(valid_gap_percent)) begin
          beat_addr_t address;
          address = read_queue[0].addr[39:4] + 36'(read_beat);
          rvalid <= 1'b1;
          rlast  <= read_beat == read_queue[0].beats - 1;
          if (read_error.exists(address)) begin
            rresp <= RespSlverr;
            rdata <= {4{$urandom}};
          end else if (memory.exists(address)) begin
            rresp <= RespOkay;
            rdata <= memory[address];
          end else begin
            unloaded_reads++;
            rresp <= RespOkay;
            rdata <= {4{$urandom}};
          end
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
          rdata  <= {4{$urandom}};
        end
      end

      // Write responses
      if (!(bvalid && !bready)) begin
        if (response_queue.size() > 0 && response_queue[0].due <= cycle && !chance(
                valid_gap_percent
            )) begin
          bvalid <= 1'b1;
          bresp  <= response_queue[0].resp;
        end else begin
          bvalid <= 1'b0;
          bresp  <= 2'($urandom);
        end
      end
    end
  end

endmodule
