// Sum of the LLR magnitudes of a job, from the store words or from the tile rows.
module atl_rrec_sum
  import atl_pkg::*;
#(
    localparam int unsigned RowCountWidth = 5
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,
    input logic clear,

    input logic uci,
    input logic word_valid,
    input reg_word_t word,
    input logic row_valid,
    input ch_llr_t [LlrsPerReg-1:0] row_llr,
    input logic [RowCountWidth-1:0] row_count,

    output logic mag_valid,
    output logic word_sum_valid,
    output llr_sum_t llr_sum
);

  // LLR MAGNITUDE SUM
  // The magnitudes are registered straight off the store, then each word goes through one
  // adder tree into the accumulator. That is as deep as the channel fill, so the sum is final
  // when the fill drains and the finish condition needs no term of its own.
  localparam int unsigned MagWidth = ChLlrWidth;  // 6 bits, so a stray -32 still counts 32
  localparam int unsigned WordSumWidth = MagWidth + 4;  // 18 x 32 at most
  localparam int unsigned PairNum = LlrsPerReg / 2;
  localparam int unsigned QuadNum = 4;

  logic [LlrsPerReg-1:0][MagWidth-1:0] magnitude;
  logic [WordSumWidth-1:0] word_sum;
  logic [WordSumWidth-1:0] word_sum_next;

  // A UCI job sums the rows of its tiles, which hold each LLR once, and not the store words,
  // which the tiles read partly twice.
  logic sum_valid;
  reg_word_t sum_word;

  assign sum_valid = word_valid || row_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      mag_valid <= 1'b0;
      word_sum_valid <= 1'b0;
    end else begin
      mag_valid <= sum_valid;
      word_sum_valid <= mag_valid;
    end
  end

  always_comb begin
    sum_word = word;
    if (uci) begin
      for (int j = 0; j < LlrsPerReg; j++) begin
        sum_word[j*ChLlrWidth+:ChLlrWidth] = (RowCountWidth'(j) < row_count) ? row_llr[j] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int j = 0; j < LlrsPerReg; j++) begin
        ch_llr_t value;
        value = sum_word[j*ChLlrWidth+:ChLlrWidth];
        magnitude[j] <= value[ChLlrWidth-1] ? MagWidth'(-value) : MagWidth'(value);
      end
    end
  end

  // Balanced tree, 18 to 9 to 4 (the ninth pair waits) to 2 to 1, then the ninth pair
  logic [PairNum-1:0][MagWidth:0] pair_sum;
  logic [QuadNum-1:0][MagWidth+1:0] quad_sum;
  logic [1:0][MagWidth+2:0] octet_sum;

  always_comb begin
    for (int p = 0; p < PairNum; p++) begin
      pair_sum[p] = (MagWidth + 1)'(magnitude[2*p]) + (MagWidth + 1)'(magnitude[2*p+1]);
    end
    for (int q = 0; q < QuadNum; q++) begin
      quad_sum[q] = (MagWidth + 2)'(pair_sum[2*q]) + (MagWidth + 2)'(pair_sum[2*q+1]);
    end
    for (int o = 0; o < 2; o++) begin
      octet_sum[o] = (MagWidth + 3)'(quad_sum[2*o]) + (MagWidth + 3)'(quad_sum[2*o+1]);
    end
    word_sum_next = WordSumWidth'(octet_sum[0]) + WordSumWidth'(octet_sum[1])
        + WordSumWidth'(pair_sum[PairNum-1]);
  end

  always_ff @(posedge clk) begin
    if (mag_valid) word_sum <= word_sum_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) llr_sum <= '0;
    else if (word_sum_valid) llr_sum <= llr_sum + LlrSumWidth'(word_sum);
  end

endmodule
