// Result record writer and status FIFO.
module atl_out
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_res_if.out        res,
    atl_axi_wr_if.manager axi,
    atl_stat_if.out       stat,
    atl_evt_if.out        evt,
    atl_pwr_if.out        pwr
);

  localparam int unsigned Outstanding = 4;
  localparam int unsigned QueueDepth = 2;  // records waiting for AW or W
  localparam int unsigned RecordWidth = RecordBytes * 8;
  localparam int unsigned LineAddrWidth = AxiAddrWidth - $clog2(RecordBytes);
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned OutLevelWidth = $clog2(Outstanding + 1);

  localparam logic [7:0] BurstLen = 8'd1;  // two beats
  localparam logic [2:0] BurstSize = 3'd4;  // 16 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheAttr = 4'b0011;

  // The UCI flag goes on top, because the formal harness reads the status and the PBCH flag
  // at fixed bits of this word.
  typedef struct packed {
    logic uci;
    logic pbch;
    logic [SeqWidth-1:0] seq;
    rnti_idx_t rnti_idx;
    status_e status;
    entry_t entry;
  } info_t;

  localparam int unsigned InfoWidth = $bits(info_t);

  // RESET EXIT
  // The valid and ready outputs come from flops with no path from rst_n or another input, so
  // they are low from the first edge that samples rst_n low, like every output of the block.
  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // PBCH PAYLOAD RECOVERY
  // The recovery feeds only the data of the W queue. res.ready comes from flops and the write
  // enable does not pass through it, so it needs no register stage of its own.
  logic [PbchA-1:0] pbch_payload;
  logic pbch_found;

  atl_out_pbch u_pbch (
      .coded  (res.payload[PbchA-1:0]),
      .cell_id(res.cell_id),
      .lmax64 (res.lmax64),
      .payload(pbch_payload)
  );

  assign pbch_found = res.tail.pbch && res.tail.status == ST_FOUND;

  // RECORD ASSEMBLY
  record_tail_t tail;
  payload_t payload;
  logic [RecordWidth-1:0] record;
  info_t info_in;

  always_comb begin
    tail = res.tail;
    tail.reserved_seq = '0;
    tail.reserved_a = '0;
    tail.reserved_lo = '0;
  end

  assign payload = pbch_found ? payload_t'(pbch_payload) : res.payload;
  assign record = {tail, payload};
  assign info_in = '{
          uci: res.tail.uci,
          pbch: res.tail.pbch,
          seq: res.tail.seq,
          rnti_idx: res.tail.rnti_idx,
          status: res.tail.status,
          entry: res.tail.entry
      };

  // INTAKE
  logic accept;
  logic aw_full;
  logic w_full;
  logic info_full;
  logic info_empty_unused;

  assign res.ready = active && !aw_full && !w_full && !info_full;
  assign accept = res.valid && res.ready;

  // WRITE ADDRESS
  logic [LineAddrWidth-1:0] aw_line;
  logic aw_valid;
  logic aw_ready_unused;
  logic aw_empty;
  logic [QueueLevelWidth-1:0] aw_level_unused;

  atl_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH(LineAddrWidth)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(aw_ready_unused),
      .in_data(res.addr[AxiAddrWidth-1-:LineAddrWidth]),
      .out_valid(aw_valid),
      .out_ready(axi.awready && active),
      .out_data(aw_line),
      .full(aw_full),
      .empty(aw_empty),
      .level(aw_level_unused)
  );

  assign axi.awvalid = aw_valid && active;
  assign axi.awid = '0;
  assign axi.awaddr = {aw_line, {(AxiAddrWidth - LineAddrWidth) {1'b0}}};
  assign axi.awlen = BurstLen;
  assign axi.awsize = BurstSize;
  assign axi.awburst = BurstIncr;
  assign axi.awcache = CacheAttr;
  assign axi.awprot = '0;

  // WRITE DATA
  // The head record leaves the queue as two beats, and each beat is registered before the
  // port, so the data, valid and last outputs come from flops. A beat is loaded when the
  // register is empty or its beat is taken in the same cycle, so the channel can move one beat
  // per cycle.
  logic [RecordWidth-1:0] w_record;
  logic w_head_valid;
  logic w_ready_unused;
  logic w_empty;
  logic [QueueLevelWidth-1:0] w_level_unused;
  logic beat;  // the next beat loaded is the second of the head record
  logic w_load;
  logic w_valid_q;
  logic w_last_q;
  logic [AxiDataWidth-1:0] w_data_q;

  assign w_load = w_head_valid && active && (!w_valid_q || axi.wready);

  atl_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH(RecordWidth)
  ) u_w_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(w_ready_unused),
      .in_data(record),
      .out_valid(w_head_valid),
      .out_ready(w_load && beat),
      .out_data(w_record),
      .full(w_full),
      .empty(w_empty),
      .level(w_level_unused)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 1'b0;
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
    end else if (w_load) begin
      beat <= !beat;
      w_valid_q <= 1'b1;
      w_last_q <= beat;
    end else if (axi.wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= beat ? w_record[RecordWidth-1-:AxiDataWidth] : w_record[AxiDataWidth-1:0];
    end
  end

  assign axi.wvalid = w_valid_q;
  assign axi.wdata  = w_data_q;
  assign axi.wstrb  = '1;
  assign axi.wlast  = w_last_q;

  // WRITE RESPONSE
  // Responses come back in AW order because every write uses ID 0.
  info_t info_head;
  logic info_ready_unused;
  logic info_valid;
  logic [OutLevelWidth-1:0] outstanding;
  logic b_fire;

  assign axi.bready = active && info_valid;
  assign b_fire = axi.bvalid && axi.bready;

  // Every write uses ID 0, and OKAY and EXOKAY are treated alike.
  logic response_unused;
  assign response_unused = ^{axi.bid, axi.bresp[0]};

  atl_fifo #(
      .DEPTH(Outstanding),
      .WIDTH(InfoWidth)
  ) u_info_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(info_ready_unused),
      .in_data(info_in),
      .out_valid(info_valid),
      .out_ready(b_fire),
      .out_data(info_head),
      .full(info_full),
      .empty(info_empty_unused),
      .level(outstanding)
  );

  // STATUS FIFO
  info_t status_head;
  logic  status_in_ready;
  logic  status_valid;
  logic  status_full_unused;

  // The pop comes late in the cycle from the register file, so the spare slot keeps it off
  // the write enables of all 128 words. The head register ends the 129-word read select at a
  // flop, because the register file takes stat.data through its own read select.
  atl_fifo #(
      .DEPTH(StatusFifoDepth),
      .WIDTH(InfoWidth),
      .SPARE_ENTRY(1'b1),
      .HEAD_REGISTER(1'b1)
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(b_fire),
      .in_ready(status_in_ready),
      .in_data(info_head),
      .out_valid(status_valid),
      .out_ready(stat.pop),
      .out_data(status_head),
      .full(status_full_unused),
      .empty(stat.empty),
      .level(stat.level)
  );

  // The head reads zero while the FIFO is empty, so every bit of the word is a flop or a
  // constant.
  always_comb begin
    stat.data = '0;
    stat.data.valid = status_valid;
    stat.data.uci = status_head.uci;
    stat.data.pbch = status_head.pbch;
    stat.data.seq = status_head.seq;
    stat.data.rnti_idx = status_head.rnti_idx;
    stat.data.status = status_head.status;
    stat.data.entry = status_head.entry;
  end

  // EVENTS
  logic result_err_q;
  logic dci_found_q;
  logic pbch_found_q;
  logic uci_found_q;
  logic fifo_overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_err_q <= 1'b0;
      dci_found_q <= 1'b0;
      pbch_found_q <= 1'b0;
      uci_found_q <= 1'b0;
      fifo_overflow_q <= 1'b0;
    end else begin
      result_err_q <= b_fire && axi.bresp[1];  // SLVERR or DECERR
      dci_found_q <= b_fire && info_head.status == ST_FOUND && !info_head.pbch && !info_head.uci;
      pbch_found_q <= b_fire && info_head.status == ST_FOUND && info_head.pbch;
      uci_found_q <= b_fire && info_head.status == ST_FOUND && info_head.uci;
      fifo_overflow_q <= b_fire && !status_in_ready;
    end
  end

  assign evt.result_err = result_err_q;
  assign evt.dci_found = dci_found_q;
  assign evt.uci_found = uci_found_q;
  assign evt.pbch_found = pbch_found_q;
  assign evt.fifo_overflow = fifo_overflow_q;

  // ACTIVITY
  // Event pulses count as work because their flops must be clocked once more to fall.
  assign res.idle = outstanding == '0 && aw_empty && w_empty && !w_valid_q;
  assign pwr.out_busy = res.valid || outstanding != '0 || result_err_q || dci_found_q
      || pbch_found_q || uci_found_q || fifo_overflow_q;

endmodule
