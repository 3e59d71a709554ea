module atl_tb_axi_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 39:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         wvalid,
    input logic         wready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] arid,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         rvalid,
    input logic         rready,
    input logic         rlast
);

  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheValue = 4'b0011;
  localparam int MaxReadBeats = 16;
  localparam int MaxReadBursts = 2;
  localparam int RecordBeats = 2;

  int errors;
  int read_bursts_open;
  int write_beat;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%0t axi_chk: %s", $time, message);
  endfunction

  function automatic bit crosses_4k(logic [39:0] addr, logic [7:0] len);
    return (13'(addr[11:0]) + 13'((int'(len) + 1) * 16)) > 13'd4096;
  endfunction

  // VALID STABLE UNTIL READY
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else fail("AR dropped or changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else fail("AW dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else fail("W dropped or changed before wready");

  // NO UNKNOWN CONTROL
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, bready, rready}
  ))
  else fail("unknown valid or ready");

  // READ ADDRESS
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arid == 4'd0 &&
                   arsize == Size16 && arburst == BurstIncr && arcache == CacheValue &&
                   arprot == 3'd0)
  else
    fail($sformatf(
         "AR attributes id %0d size %0d burst %0d cache %0d prot %0d",
         arid,
         arsize,
         arburst,
         arcache,
         arprot
         ));

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arlen) < MaxReadBeats)
  else fail($sformatf("arlen %0d over 15", arlen));

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[3:0] == 4'd0)
  else fail($sformatf("araddr %h not beat aligned", araddr));

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !crosses_4k(araddr, arlen))
  else fail($sformatf("read burst at %h length %0d crosses 4 KB", araddr, arlen + 1));

  // WRITE ADDRESS AND DATA
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == 4'd0 &&
                   awsize == Size16 && awburst == BurstIncr && awcache == CacheValue &&
                   awprot == 3'd0)
  else
    fail($sformatf(
         "AW attributes id %0d size %0d burst %0d cache %0d prot %0d",
         awid,
         awsize,
         awburst,
         awcache,
         awprot
         ));

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> int'(awlen) == RecordBeats - 1)
  else fail($sformatf("awlen %0d, a record is two beats", awlen));

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[4:0] == 5'd0)
  else fail($sformatf("awaddr %h not record aligned", awaddr));

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !crosses_4k(awaddr, awlen))
  else fail($sformatf("write burst at %h crosses 4 KB", awaddr));

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF)
  else fail($sformatf("wstrb %h", wstrb));

  // BURST COUNTS
  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts_open = 0;
      write_beat = 0;
    end else begin
      if (arvalid && arready) read_bursts_open++;
      if (rvalid && rready && rlast) read_bursts_open--;
      if (read_bursts_open > MaxReadBursts)
        fail($sformatf("%0d read bursts outstanding", read_bursts_open));
      if (read_bursts_open < 0) begin
        fail("read data with no burst outstanding");
        read_bursts_open = 0;
      end

      if (wvalid && wready) begin
        if (wlast != (write_beat == RecordBeats - 1))
          fail($sformatf("wlast %0d on beat %0d of a record", wlast, write_beat));
        write_beat = wlast ? 0 : write_beat + 1;
      end
    end
  end

endmodule
