// Channel entries of both halves, with their initial value and repetition combining.
module atl_rrec_fill_store
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned RoundWidth = 3,
    localparam int unsigned Groups = N_MAX / PeNum
) (
    input logic clk,
    input logic rst_n,

    input logic init,
    input logic fill_half,
    input logic shorten,
    input logic [RoundWidth-1:0] round_bits,
    input logic repeat_mode,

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

  // COMBINE
  // The stored value of the fill half, the initial value or zero is taken as one AND-OR of
  // three terms ahead of the adder, where a select per half, a repetition select and an
  // initialization select behind the adder would each cost a multiplexer per bit.
  logic [1:0] add_half;  // the half's stored value is added

  for (genvar h = 0; h < 2; h++) begin : g_add
    assign add_half[h] = repeat_mode && !init_q && (fill_half_q == 1'(h));
  end

  ch_sum_t [N_MAX-1:0] entry_next;

  for (genvar k = 0; k < N_MAX; k++) begin : g_entry
    ch_sum_t base;
    ch_sum_t term;

    assign base = (stored[k/PeNum][0][k%PeNum] & {ChSumWidth{add_half[0]}})
        | (stored[k/PeNum][1][k%PeNum] & {ChSumWidth{add_half[1]}})
        | (init_value & {ChSumWidth{init_q}});
    assign term = init_q ? '0 : ch_sum_t'(entry_value[k]);
    assign entry_next[k] = base + term;
  end

  // Channel halves, split by decoder group to keep each array small
  for (genvar g = 0; g < Groups; g++) begin : g_group
    ch_sum_t [1:0][PeNum-1:0] bank;

    always_ff @(posedge clk) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < PeNum; i++) begin
          if (fill_half_q == 1'(h)) begin
            if (init_q || entry_write[g*PeNum+i]) bank[h][i] <= entry_next[g*PeNum+i];
          end
        end
      end
    end

    assign stored[g] = bank;
  end

endmodule
