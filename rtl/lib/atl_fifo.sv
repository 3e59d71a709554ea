// Flop FIFO with valid/ready on both sides.
module atl_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit SPARE_ENTRY = 1'b0,  // one more slot, so the write never waits for a pop
    parameter bit HEAD_REGISTER = 1'b0,  // out_valid and out_data from flops
    localparam int unsigned Slots = DEPTH + int'(SPARE_ENTRY),
    localparam int unsigned PtrWidth = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned LevelWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic                  full,
    output logic                  empty,
    output logic [LevelWidth-1:0] level
);

  // STORAGE
  logic [WIDTH-1:0] mem[Slots];
  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;
  logic push;
  logic pop;

  assign full = level == LevelWidth'(DEPTH);
  assign empty = level == '0;

  // A full FIFO takes a word in the cycle its head leaves.
  assign in_ready = !full || out_ready;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // POINTERS AND LEVEL
  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Slots - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      level <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      if (push && !pop) level <= level + 1'b1;
      else if (pop && !push) level <= level - 1'b1;
    end
  end

  // DATA
  // With the spare slot the write pointer never names a held word, so every offered word is
  // written there and only the pointer waits for in_ready. This keeps out_ready off the
  // write enables of a deep FIFO.
  logic write;

  assign write = SPARE_ENTRY ? in_valid : push;

  always_ff @(posedge clk) begin
    if (write) mem[write_ptr] <= in_data;
  end

  // HEAD
  // The head register holds the word at the read pointer, and zero while the FIFO is empty.
  // Its next word is selected from the slot past the read pointer without the pop, and a late
  // out_ready only enables the load. While the FIFO is empty the register loads in every
  // cycle, so out_ready can stand for the pop.
  if (HEAD_REGISTER) begin : g_head_register
    logic head_valid_q;
    logic [WIDTH-1:0] head_q;
    logic deeper;  // a second word is held
    logic [WIDTH-1:0] next_word;

    assign deeper = level > LevelWidth'(1);
    assign next_word = deeper ? mem[next_ptr(read_ptr)] : in_valid ? in_data : '0;

    atl_load_reg #(
        .WIDTH(WIDTH + 1)
    ) u_head (
        .clk  (clk),
        .rst_n(rst_n),
        .load (out_ready || empty),
        .d    ({deeper || in_valid, next_word}),
        .q    ({head_valid_q, head_q})
    );

    assign out_valid = head_valid_q;
    assign out_data  = head_q;
  end else begin : g_head_select
    assign out_valid = !empty;
    assign out_data  = mem[read_ptr];
  end

endmodule
