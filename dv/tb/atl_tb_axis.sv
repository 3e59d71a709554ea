module atl_tb_axis
  import atl_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic [ 15:0] tkeep,
    output logic         tlast,
    output logic [  7:0] tuser
);

  localparam logic [15:0] KeepFull = 16'hFFFF;
  localparam logic [15:0] KeepLast = 16'h0FFF;

  int gap_percent = 30;  // chance of an idle cycle before a beat
  int first_wait;  // cycles the first beat of the last packet waited for tready
  bit aborted;  // the last packet met a reset
  int beats_sent;
  bit halt;  // makes send return at once, for a reset in mid-traffic
  realtime parked_at = -1.0;  // falling edge at which the last packet ended

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  function automatic bit gap_now();
    return $urandom_range(99, 0) < gap_percent;
  endfunction

  // Sends one packet, malformed as the kind says. Signals change on the falling edge. No idle
  // cycle comes before the first beat when no_gap is set.
  task automatic send(input bit half, input int cce, input cce_llrs_t llrs,
                      input pkt_kind_e kind = PKT_GOOD, input bit no_gap = 1'b0);
    int beats;
    int bad_beat;
    int waited;

    beats = 7;
    bad_beat = $urandom_range(5, 0);
    if (kind == PKT_EARLY_LAST) beats = bad_beat + 1;
    if (kind == PKT_USER_CHANGE) bad_beat = $urandom_range(6, 1);
    if (kind == PKT_BAD_KEEP) bad_beat = $urandom_range(6, 0);
    aborted = 1'b0;
    if (halt) begin
      aborted = 1'b1;
      return;
    end
    if (parked_at != $realtime) @(negedge clk);

    for (int beat = 0; beat < beats; beat++) begin
      if (!(no_gap && beat == 0)) begin
        while (gap_now()) begin
          tvalid = 1'b0;
          tdata  = {4{$urandom}};
          @(negedge clk);
          if (!rst_n || halt) begin
            aborted   = 1'b1;
            parked_at = $realtime;
            return;
          end
        end
      end

      // Beat contents
      tvalid = 1'b1;
      tdata  = beat < 6 ? llrs[128*beat+:128] : {32'($urandom), llrs[768+:96]};
      tkeep  = beat < 6 ? KeepFull : KeepLast;
      tlast  = beat == 6;
      tuser  = {half, 7'(cce)};
      case (kind)
        PKT_EARLY_LAST: if (beat == bad_beat) tlast = 1'b1;
        PKT_NO_LAST: if (beat == 6) tlast = 1'b0;
        PKT_BAD_KEEP: if (beat == bad_beat) tkeep = beat < 6 ? 16'h7FFF : KeepFull;
        PKT_USER_CHANGE: if (beat == bad_beat) tuser = {half, 7'(cce ^ 1)};
        default: ;
      endcase

      // Handshake
      waited = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (tready) break;
        waited++;
      end
      @(negedge clk);
      if (aborted) break;
      if (beat == 0) first_wait = waited;
      beats_sent++;
    end
    tvalid = 1'b0;
    tlast = 1'b0;
    tdata = {4{$urandom}};
    parked_at = $realtime;
  endtask

  // Drives the first beat of a packet at once, also while clk is stopped. A send of the same
  // packet with no_gap set then keeps it and goes on from there.
  task automatic present(input bit half, input int cce, input cce_llrs_t llrs);
    tvalid = 1'b1;
    tdata  = llrs[127:0];
    tkeep  = KeepFull;
    tlast  = 1'b0;
    tuser  = {half, 7'(cce)};
  endtask

  // Drops tvalid at once, for a reset in mid-packet
  task automatic idle();
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

endmodule
