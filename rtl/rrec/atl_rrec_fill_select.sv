// Window slot of every channel entry for the code size of the job.
module atl_rrec_fill_select
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned SlotNum = 32,
    localparam int unsigned BlockNum = N_MAX / SlotNum
) (
    input logic clk,

    input logic init,
    input logic [NLog2Width-1:0] n_log2,

    input logic s2_valid,
    input llr_t [SlotNum-1:0] s2_value,
    input logic [SlotNum-1:0] s2_used,
    input logic [SlotNum-1:0] s2_in_a,
    input logic [BlockNum-1:0] s2_hot_a,
    input logic [BlockNum-1:0] s2_hot_b,

    output logic [N_MAX-1:0] entry_write,
    output llr_t [N_MAX-1:0] entry_value
);

  localparam int unsigned NOptions = NMaxLog2 - NMinLog2 + 1;

  // SUB-BLOCK PERMUTATION CONSTANTS
  function automatic int unsigned perm_inverse(int unsigned p);
    for (int unsigned i = 0; i < 32; i++) begin
      if (int'(atl_tables_pkg::SUBBLOCK_PERM[i]) == int'(p)) return i;
    end
    return 0;
  endfunction

  // Position n of y that lands on channel entry k for N = 2^log2n
  function automatic int unsigned y_position(int unsigned k, int unsigned log2n);
    int unsigned sub_size;
    sub_size = 1 << (log2n - 5);
    return perm_inverse(k / sub_size) * sub_size + k % sub_size;
  endfunction

  logic [NOptions-1:0] size_hot;  // one-hot N = 32 to 512

  always_ff @(posedge clk) begin
    if (init) size_hot <= NOptions'(1) << (n_log2 - NLog2Width'(NMinLog2));
  end

  // Each entry takes the window slot of its own y position for the current N.
  for (genvar k = 0; k < N_MAX; k++) begin : g_entry
    logic [NOptions-1:0] hit;
    llr_t [NOptions-1:0] pick;

    for (genvar o = 0; o < NOptions; o++) begin : g_size
      localparam bit InCode = k < (1 << (NMinLog2 + o)) && (1 << (NMinLog2 + o)) <= N_MAX;
      localparam int unsigned Pos = InCode ? y_position(k, NMinLog2 + o) : 0;
      localparam int unsigned Slot = Pos % SlotNum;
      localparam int unsigned Block = Pos / SlotNum;

      assign hit[o] = InCode && size_hot[o] && s2_used[Slot]
          && (s2_in_a[Slot] ? s2_hot_a[Block] : s2_hot_b[Block]);
      assign pick[o] = (InCode && size_hot[o]) ? s2_value[Slot] : '0;
    end

    assign entry_value[k] = pick[0] | pick[1] | pick[2] | pick[3] | pick[4];
    assign entry_write[k] = s2_valid && (hit != '0);
  end

endmodule
