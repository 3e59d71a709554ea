// Sixteen f/g processing elements of one SC datapath.
module atl_sc_pe
  import atl_pkg::*;
(
    input logic is_g,
    input llr_t [PeNum-1:0] alpha_a,  // alpha(i)
    input llr_t [PeNum-1:0] alpha_b,  // alpha(i + 2^(s-1))
    input logic [PeNum-1:0] beta,  // left-child partial sums
    output llr_t [PeNum-1:0] result
);

  localparam logic signed [LlrWidth:0] SumMax = (LlrWidth + 1)'(LlrMax);
  localparam logic signed [LlrWidth:0] SumMin = -(LlrWidth + 1)'(LlrMax);

  always_comb begin
    for (int unsigned i = 0; i < PeNum; i++) begin
      logic [LlrWidth-1:0] mag_a;
      logic [LlrWidth-1:0] mag_b;
      logic [LlrWidth-1:0] mag_min;
      logic signed [LlrWidth:0] sum;
      logic negative;

      // f, min-sum
      mag_a = alpha_a[i][LlrWidth-1] ? LlrWidth'(-alpha_a[i]) : alpha_a[i];
      mag_b = alpha_b[i][LlrWidth-1] ? LlrWidth'(-alpha_b[i]) : alpha_b[i];
      mag_min = mag_a < mag_b ? mag_a : mag_b;
      negative = alpha_a[i][LlrWidth-1] ^ alpha_b[i][LlrWidth-1];

      // g, saturating
      if (beta[i]) sum = (LlrWidth + 1)'(alpha_b[i]) - (LlrWidth + 1)'(alpha_a[i]);
      else sum = (LlrWidth + 1)'(alpha_b[i]) + (LlrWidth + 1)'(alpha_a[i]);

      if (!is_g) begin
        result[i] = negative ? llr_t'(-mag_min) : llr_t'(mag_min);
      end else if (sum > SumMax) begin
        result[i] = llr_t'(LlrMax);
      end else if (sum < SumMin) begin
        result[i] = llr_t'(-LlrMax);
      end else begin
        result[i] = llr_t'(sum);
      end
    end
  end

endmodule
