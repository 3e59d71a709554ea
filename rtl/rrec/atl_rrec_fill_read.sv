// Decoder read port of the channel halves, with the rounding shift of each half.
module atl_rrec_fill_read
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned RoundWidth = 3,
    localparam int unsigned RoundOptions = 6,  // w = 0 to 5
    localparam int unsigned Groups = N_MAX / PeNum
) (
    input logic clk,
    input logic rst_n,

    input logic init,
    input logic fill_half,
    input logic [RoundWidth-1:0] round_bits,

    input ch_sum_t [Groups-1:0][1:0][PeNum-1:0] stored,

    input logic chan_en,
    input logic chan_half,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    output llr_t [PeNum-1:0] chan_data_a,
    output llr_t [PeNum-1:0] chan_data_b
);

  logic [1:0][RoundOptions-1:0] half_round;  // one-hot w of the job in each half

  // The decoder reads one half while the other fills, so w is kept per half and not per job.
  always_ff @(posedge clk) begin
    if (!rst_n) half_round <= {2{RoundOptions'(1)}};
    else if (init) half_round[fill_half] <= RoundOptions'(1) << round_bits;
  end

  // The read select arrives late from the decoder. The group is selected in both halves, and
  // the half and its w are then taken together as one of twelve fixed shifts. The half select
  // and the one-hot w settle while the group select is still running, so the shift adds one
  // AND-OR level after it and not a shifter. The group select is an OR of decoded terms and
  // not a priority chain, so synthesis can balance it.
  // No clamp follows the shift. A UCI repetition value is within +-31, and a DCI or PBCH sum
  // has at most four terms of +-31, so the low byte is the whole value.
  function automatic ch_sum_t shift_right(ch_sum_t value, int unsigned amount);
    return value >>> amount;
  endfunction

  ch_sum_t [1:0][PeNum-1:0] pair_a;
  ch_sum_t [1:0][PeNum-1:0] pair_b;
  logic [1:0][RoundOptions-1:0] read_pick;
  ch_sum_t [PeNum-1:0] group_a;
  ch_sum_t [PeNum-1:0] group_b;

  always_comb begin
    pair_a = '0;
    pair_b = '0;
    for (int g = 0; g < Groups; g++) begin
      pair_a = pair_a | ((chan_addr_a == 5'(g)) ? stored[g] : '0);
      pair_b = pair_b | ((chan_addr_b == 5'(g)) ? stored[g] : '0);
    end

    for (int h = 0; h < 2; h++) begin
      read_pick[h] = (chan_half == 1'(h)) ? half_round[h] : '0;
    end

    group_a = '0;
    group_b = '0;
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < RoundOptions; w++) begin
        for (int i = 0; i < PeNum; i++) begin
          group_a[i] = group_a[i] | (read_pick[h][w] ? shift_right(pair_a[h][i], w) : '0);
          group_b[i] = group_b[i] | (read_pick[h][w] ? shift_right(pair_b[h][i], w) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chan_en) begin
      for (int i = 0; i < PeNum; i++) begin
        chan_data_a[i] <= llr_t'(group_a[i]);
        chan_data_b[i] <= llr_t'(group_b[i]);
      end
    end
  end

endmodule
