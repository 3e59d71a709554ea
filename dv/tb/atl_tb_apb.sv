module atl_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int max_gap = 2;  // idle cycles between transfers, drawn from 0 to max_gap
  int wait_states;  // of the last transfer
  bit aborted;  // the last transfer met a reset
  realtime parked_at = -1.0;  // falling edge at which the last transfer ended

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Setup phase at once, also while clk is stopped
  task automatic setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                       input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'($urandom);
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom);
  endtask

  task automatic park();
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
    parked_at = $realtime;
  endtask

  task automatic begin_access();
    penable = 1'b1;
    wait_states = 0;
    aborted = 1'b0;
  endtask

  // Access phase from a falling edge of clk until pready
  task automatic access(output logic [31:0] rdata, output logic error);
    begin_access();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (pready) break;
      wait_states++;
      if (wait_states > 64) begin
        aborted = 1'b1;
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    park();
  endtask

  // Signals change on the falling edge and are sampled on the rising edge, so the block never
  // races the model. A transfer with no gap follows the last one back to back.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input int gap, output logic [31:0] rdata,
                          output logic error);
    if (gap > 0 || parked_at != $realtime) begin
      repeat (gap) @(posedge clk);
      @(negedge clk);
    end
    setup(write, addr, wdata, strb);
    @(negedge clk);
    access(rdata, error);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                       output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, wdata, strb, $urandom_range(max_gap, 0), unused, error);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output logic error);
    transfer(1'b0, addr, '0, '0, $urandom_range(max_gap, 0), rdata, error);
  endtask

endmodule
