// Descriptor fetch of the UCI and candidate tables, and candidate validation.
module atl_sched_fetch
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_axi_rd_if.manager axi,

    // Slot contexts in start order
    input slot_ctx_t [CtxNum-1:0] ctx,
    input logic      [CtxNum-1:0] ctx_busy,
    input logic                   head,
    input logic                   start,
    input logic                   start_ctx,
    input logic                   hold,

    // Validated entries in table order
    output logic   entry_valid,
    output logic   entry_ctx,
    output entry_t entry,
    output cand_t  entry_data,

    // UCI descriptors in UCI table order, checked by the UCI unit
    output logic      uci_valid,
    output logic      uci_ctx,
    output uci_idx_t  uci_index,
    output logic      uci_err,
    output uci_desc_t uci_desc,

    output logic [CtxNum-1:0] fetched,   // every descriptor of the context has left validation
    output logic              idle,      // no burst requested or outstanding
    output logic              desc_err,
    output logic              invalid
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 4;
  localparam int unsigned MaxBurst = 16;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // REQUEST SIDE
  // Each context reads its UCI table first and then its candidate table.
  logic [CtxNum-1:0][CountWidth-1:0] issued;
  logic [CtxNum-1:0][CountWidth-1:0] received;
  logic [CtxNum-1:0][UciCountWidth-1:0] uci_issued;
  logic [CtxNum-1:0][UciCountWidth-1:0] uci_received;
  logic [CtxNum-1:0] issue_uci;
  logic [CtxNum-1:0] issue_done;
  logic [1:0] outstanding;
  logic ar_valid_q;
  logic [AxiAddrWidth-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic issue_ctx;
  logic issue_want;
  logic [CountWidth-1:0] issue_left;
  logic [BeatAddrWidth-1:0] issue_beat_addr;
  logic [8:0] to_boundary;
  logic [CountWidth-1:0] burst_beats;
  logic launch;
  logic ar_done;
  logic r_last_done;

  for (genvar c = 0; c < CtxNum; c++) begin : g_issue
    assign issue_uci[c]  = uci_issued[c] != ctx[c].uci_count;
    assign issue_done[c] = !issue_uci[c] && issued[c] == ctx[c].table_count;
  end

  // The younger context is fetched only after every burst of the older one is requested.
  always_comb begin
    issue_ctx = head;
    if (!ctx_busy[head] || issue_done[head]) issue_ctx = !head;
  end

  assign issue_want = ctx_busy[issue_ctx] && !issue_done[issue_ctx];

  always_comb begin
    if (issue_uci[issue_ctx]) begin
      issue_left = CountWidth'(ctx[issue_ctx].uci_count - uci_issued[issue_ctx]);
      issue_beat_addr = ctx[issue_ctx].uci_addr[AxiAddrWidth-1:4] +
          BeatAddrWidth'(uci_issued[issue_ctx]);
    end else begin
      issue_left = ctx[issue_ctx].table_count - issued[issue_ctx];
      issue_beat_addr = ctx[issue_ctx].table_addr[AxiAddrWidth-1:4] +
          BeatAddrWidth'(issued[issue_ctx]);
    end
  end

  assign to_boundary = 9'd256 - 9'(issue_beat_addr[7:0]);

  always_comb begin
    burst_beats = CountWidth'(MaxBurst);
    if (issue_left < burst_beats) burst_beats = issue_left;
    if (to_boundary < 9'(burst_beats)) burst_beats = CountWidth'(to_boundary);
  end

  assign launch = issue_want && !ar_valid_q && !hold && (outstanding < 2'd2);
  assign ar_done = ar_valid_q && axi.arready;
  assign r_last_done = axi.rvalid && axi.rready && axi.rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      outstanding <= '0;
      issued <= '0;
      uci_issued <= '0;
    end else begin
      if (launch) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= {issue_beat_addr, 4'b0000};
        ar_len_q   <= 8'(burst_beats - 1'b1);
        if (issue_uci[issue_ctx]) begin
          uci_issued[issue_ctx] <= uci_issued[issue_ctx] + UciCountWidth'(burst_beats);
        end else begin
          issued[issue_ctx] <= issued[issue_ctx] + burst_beats;
        end
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
      end

      // A burst counts as outstanding from launch, before its address is taken.
      if (launch && !r_last_done) outstanding <= outstanding + 1'b1;
      else if (r_last_done && !launch) outstanding <= outstanding - 1'b1;

      if (start) begin
        issued[start_ctx] <= '0;
        uci_issued[start_ctx] <= '0;
      end
    end
  end

  assign axi.arvalid = ar_valid_q;
  assign axi.arid = '0;
  assign axi.araddr = ar_addr_q;
  assign axi.arlen = ar_len_q;
  assign axi.arsize = Size16;
  assign axi.arburst = BurstIncr;
  assign axi.arcache = CacheModifiable;
  assign axi.arprot = '0;

  assign idle = !ar_valid_q && outstanding == '0;

  // READ DATA SIDE
  // rready rises one cycle after reset so that nothing is taken in the first cycle.
  logic alive_q;
  logic receive_ctx;
  logic beat;
  logic [CtxNum-1:0] receive_uci;
  logic [CtxNum-1:0] receive_done;

  always_ff @(posedge clk) begin
    if (!rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign axi.rready = alive_q;

  // Every read uses ID 0, and EXOKAY is never asked for, so only rresp[1] matters.
  /* verilator lint_off UNUSEDSIGNAL */  // sink for the ignored read channel bits
  logic unused_read_bits;
  assign unused_read_bits = ^{axi.rid, axi.rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */
  assign beat = axi.rvalid && axi.rready;

  for (genvar c = 0; c < CtxNum; c++) begin : g_receive
    assign receive_uci[c]  = uci_received[c] != ctx[c].uci_count;
    assign receive_done[c] = !receive_uci[c] && received[c] == ctx[c].table_count;
  end

  always_comb begin
    receive_ctx = head;
    if (!ctx_busy[head] || receive_done[head]) receive_ctx = !head;
  end

  // BEAT REGISTER
  logic   beat_valid_q;
  logic   beat_ctx_q;
  logic   beat_uci_q;
  entry_t beat_entry_q;
  desc_t  beat_desc_q;
  logic   beat_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_ctx_q <= 1'b0;
      beat_uci_q <= 1'b0;
      beat_entry_q <= '0;
      beat_err_q <= 1'b0;
      received <= '0;
      uci_received <= '0;
    end else begin
      beat_valid_q <= beat;
      if (beat) begin
        beat_ctx_q <= receive_ctx;
        beat_uci_q <= receive_uci[receive_ctx];
        beat_err_q <= axi.rresp[1];
        if (receive_uci[receive_ctx]) begin
          beat_entry_q <= entry_t'(uci_received[receive_ctx]);
          uci_received[receive_ctx] <= uci_received[receive_ctx] + 1'b1;
        end else begin
          beat_entry_q <= entry_t'(received[receive_ctx]);
          received[receive_ctx] <= received[receive_ctx] + 1'b1;
        end
      end
      if (start) begin
        received[start_ctx] <= '0;
        uci_received[start_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) beat_desc_q <= desc_t'(axi.rdata);
  end

  // VALIDATION
  logic  beat_invalid;
  cand_t checked;

  assign beat_invalid = desc_invalid(beat_desc_q, ctx[beat_ctx_q].coreset[beat_desc_q.coreset]);

  always_comb begin
    checked.bad = beat_err_q || beat_invalid;
    checked.al = beat_err_q ? 3'd1 : (beat_invalid ? 3'd0 : beat_desc_q.al);
    checked.coreset = beat_desc_q.coreset;
    checked.first_cce = beat_desc_q.first_cce;
    checked.a = beat_err_q ? '0 : beat_desc_q.a;
    checked.c_init = beat_desc_q.c_init;
    checked.rnti_mask = beat_desc_q.rnti_mask;
    checked.ss = beat_desc_q.ss;
  end

  assign entry_valid = beat_valid_q && !beat_uci_q;
  assign entry_ctx = beat_ctx_q;
  assign entry = beat_entry_q;
  assign entry_data = checked;

  assign uci_valid = beat_valid_q && beat_uci_q;
  assign uci_ctx = beat_ctx_q;
  assign uci_index = uci_idx_t'(beat_entry_q);
  assign uci_err = beat_err_q;
  assign uci_desc = uci_desc_t'(beat_desc_q);

  // EVENTS
  // The INVALID pulse of an entry is delayed by one cycle to the stage at which the UCI checks
  // raise theirs, so the two pulses never meet.
  logic invalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_err  <= 1'b0;
      invalid_q <= 1'b0;
      invalid   <= 1'b0;
    end else begin
      desc_err  <= beat_valid_q && beat_err_q;
      invalid_q <= entry_valid && !beat_err_q && beat_invalid;
      invalid   <= invalid_q;
    end
  end

  for (genvar c = 0; c < CtxNum; c++) begin : g_fetched
    assign fetched[c] = receive_done[c] && !(beat_valid_q && beat_ctx_q == 1'(c));
  end

endmodule
