// Channel entries of both halves, with their initial value and repetition combining.
module atl_rrec_fill_store
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned RoundWidth = 3,
    localparam int unsigned Groups = N_MAX / PeNum,
    localparam int unsigned NarrowFrom = (N_MAX == NMax) ? N_MAX / 2 : N_MAX,
    localparam int unsigned NarrowWidth = ChSumWidth - 1
) (
    input logic clk,
    input logic rst_n,

    input logic init,
    input logic fill_half,
    input logic shorten,
    input logic [RoundWidth-1:0] round_bits,
    input logic repeat_mode,

    input logic write_valid,
    input logic [N_MAX-1:0] entry_write,
    input llr_t [N_MAX-1:0] entry_value,

    output ch_sum_t [Groups-1:0][1:0][PeNum-1:0] stored
);

  // The channel entries hold exact repetition sums of up to 32 terms and are rounded only on
  // the decoder's read, because UCI tiles deliver the repeats of a position out of e order.
  // A UCI repetition entry starts at the rounding offset 2^(w-1) instead of 0, so the read
  // needs only an arithmetic shift by w.
  logic fill_half_q;
  logic init_q;
  ch_sum_t init_value;

  always_ff @(posedge clk) begin
    if (init) begin
      fill_half_q <= fill_half;
      if (shorten) init_value <= ch_sum_t'(LlrMax);
      else if (round_bits != '0) init_value <= ch_sum_t'(1) << (round_bits - 1'b1);
      else init_value <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) init_q <= 1'b0;
    else init_q <= init;
  end

  // HALF CLOCKS
  // A half is clocked only in its initialization cycle and in the cycles with a valid combine
  // stage for it, and every entry of the half then takes its adder output. The flops need no
  // hold multiplexer, which ASAP7 would otherwise add in front of each one.
  logic [1:0] half_en;
  logic [1:0] half_clk;

  for (genvar h = 0; h < 2; h++) begin : g_clock
    assign half_en[h] = (fill_half_q == 1'(h)) && (init_q || write_valid);

    atl_clkgate u_gate (
        .clk    (clk),
        .en     (half_en[h]),
        .test_en(1'b0),
        .gclk   (half_clk[h])
    );
  end

  // COMBINE
  // The adder's first operand is one AND-OR of three terms: the entry's stored value in the
  // fill half, the initial value in the initialization cycle, or zero. An entry that is not
  // hit keeps its value by adding zero to it. A hit adds its term to the stored value in
  // repetition and to zero otherwise.
  logic [1:0] keep_half;  // the half's stored value is kept when not hit
  logic [1:0] add_half;  // and added to when hit

  for (genvar h = 0; h < 2; h++) begin : g_add
    assign keep_half[h] = !init_q && (fill_half_q == 1'(h));
    assign add_half[h]  = keep_half[h] && repeat_mode;
  end

  ch_sum_t [N_MAX-1:0] entry_next;

  for (genvar k = 0; k < N_MAX; k++) begin : g_entry
    logic [1:0] old_pick;
    logic hit;
    ch_sum_t base;
    ch_sum_t term;

    assign hit = entry_write[k] && !init_q;

    for (genvar h = 0; h < 2; h++) begin : g_pick
      assign old_pick[h] = add_half[h] || (keep_half[h] && !entry_write[k]);
    end

    assign base = (stored[k/PeNum][0][k%PeNum] & {ChSumWidth{old_pick[0]}})
        | (stored[k/PeNum][1][k%PeNum] & {ChSumWidth{old_pick[1]}})
        | (init_value & {ChSumWidth{init_q}});
    assign term = hit ? ch_sum_t'(entry_value[k]) : '0;
    assign entry_next[k] = base + term;
  end

  // CHANNEL HALVES
  // Split by decoder group and half to keep each array small. At full size the entries from
  // N_MAX/2 up are reached only by N = 512 codes. E is at most 8,192, so such an entry sums at
  // most 16 terms and a rounding offset of 8, which fits 10 bits. These entries are held in 10
  // bits and sign-extended, and the top bit of their adder is left unused.
  for (genvar g = 0; g < Groups; g++) begin : g_group
    for (genvar h = 0; h < 2; h++) begin : g_half
      if (g * PeNum >= NarrowFrom) begin : g_narrow
        logic [PeNum-1:0][NarrowWidth-1:0] bank;

        always_ff @(posedge half_clk[h]) begin
          for (int i = 0; i < PeNum; i++) begin
            bank[i] <= entry_next[g*PeNum+i][NarrowWidth-1:0];
          end
        end

        for (genvar i = 0; i < PeNum; i++) begin : g_extend
          assign stored[g][h][i] = {bank[i][NarrowWidth-1], bank[i]};
        end
      end else begin : g_full
        ch_sum_t [PeNum-1:0] bank;

        always_ff @(posedge half_clk[h]) begin
          bank <= entry_next[g*PeNum+:PeNum];
        end

        assign stored[g][h] = bank;
      end
    end
  end

endmodule
