// Descrambling and the window of the fill over y positions modulo 32.
module atl_rrec_fill_window
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned CountWidth = 5,
    localparam int unsigned SlotNum = 32,  // window over n modulo 32
    localparam int unsigned BlockNum = N_MAX / SlotNum  // 16 at full size
) (
    input logic clk,
    input logic rst_n,

    // Job setup, ahead of the first word
    input logic init,
    input rm_param_t rm,
    input logic [NMaxLog2-1:0] e_low,
    input cinit_t c_init,
    input logic pbch,
    input logic [2:0] phase,
    input logic uci,

    // REG words in gather order, or tile rows of a UCI job
    input logic word_valid,
    input reg_word_t word,
    input logic [NMaxLog2-1:0] row_pos,
    input logic [CountWidth-1:0] row_count,
    input logic flush,

    // Window slots
    output logic repeat_mode,
    output logic s1_valid,
    output logic s2_valid,
    output llr_t [SlotNum-1:0] s2_value,
    output logic [SlotNum-1:0] s2_used,
    output logic [SlotNum-1:0] s2_in_a,
    output logic [BlockNum-1:0] s2_hot_a,
    output logic [BlockNum-1:0] s2_hot_b
);

  localparam int unsigned Lanes = LlrsPerReg;  // 18
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned BlockWidth = 4;
  localparam int unsigned GoldWidth = 31;
  localparam int unsigned PosWidth = NMaxLog2;

  // GOLD SEQUENCE
  logic [GoldWidth-1:0] x1;
  logic [GoldWidth-1:0] x2;
  logic [GoldWidth-1:0] x1_start;
  logic [GoldWidth-1:0] x2_start;
  logic [GoldWidth-1:0] x1_jump;
  logic [GoldWidth-1:0] x2_jump;
  logic [GoldWidth-1:0] x1_next;
  logic [GoldWidth-1:0] x2_next;
  logic [Lanes-1:0] gold;

  // Start states by constant GF(2) jumps, 1600 steps for a DCI and 1600 + 864v for a PBCH.
  // The job fields settle at acceptance, two cycles ahead of init, so the jump is registered
  // to keep its 31-input XOR apart from the generator step.
  always_comb begin
    x1_jump = atl_tables_pkg::GOLD_X1_1600;
    x2_jump = '0;
    if (pbch) x1_jump = atl_tables_pkg::GOLD_X1_PBCH[phase];
    for (int c = 0; c < GoldWidth; c++) begin
      if (c_init[c]) begin
        if (pbch) x2_jump ^= atl_tables_pkg::GOLD_X2_PBCH[GoldWidth*int'(phase)+c];
        else x2_jump ^= atl_tables_pkg::GOLD_X2_ADV[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    x1_start <= x1_jump;
    x2_start <= x2_jump;
  end

  always_comb begin
    x1_next = x1 >> Lanes;
    x2_next = x2 >> Lanes;
    for (int j = 0; j < Lanes; j++) begin
      x1_next[GoldWidth-Lanes+j] = x1[j+3] ^ x1[j];
      x2_next[GoldWidth-Lanes+j] = x2[j+3] ^ x2[j+2] ^ x2[j+1] ^ x2[j];
    end
    gold = x1[Lanes-1:0] ^ x2[Lanes-1:0];
  end

  // POSITION IN Y
  logic [PosWidth-1:0] n_pos;  // y position of lane 0
  logic [PosWidth-1:0] n_start;
  logic [PosWidth:0] n_step;
  logic placed;  // UCI rows
  logic [NLog2Width-1:0] n_log2;
  logic [PosWidth-1:0] size_mask;
  logic [PosWidth-1:0] row_n;

  assign n_step = {1'b0, n_pos} + (PosWidth + 1)'(Lanes);

  // Puncturing drops the first N - E positions.
  assign n_start = (rm.mode == RM_PUNCTURE)
      ? PosWidth'((PosWidth + 1)'(1) << rm.n_log2) - e_low : '0;

  always_ff @(posedge clk) begin
    if (init) begin
      x1 <= x1_start;
      x2 <= x2_start;
      n_pos <= n_start;
      repeat_mode <= rm.mode == RM_REPEAT;
      n_log2 <= rm.n_log2;
      placed <= uci;
    end else if (word_valid) begin
      x1 <= x1_next;
      x2 <= x2_next;
      if (repeat_mode && (n_step >= ((PosWidth + 1)'(1) << n_log2))) begin
        n_pos <= PosWidth'(n_step - ((PosWidth + 1)'(1) << n_log2));
      end else begin
        n_pos <= PosWidth'(n_step);
      end
    end
  end

  // A row at position q lands on y position q mod N in repetition and q + N - E in puncturing,
  // both taken modulo N, since N is at most 512.
  assign size_mask = PosWidth'(((PosWidth + 1)'(1) << n_log2) - 1'b1);
  assign row_n = (row_pos + n_start) & size_mask;

  // STAGE 1, DESCRAMBLE AND WIDEN
  llr_t [Lanes-1:0] s1_lane;
  logic [PosWidth-1:0] s1_pos;
  logic [CountWidth-1:0] s1_count;
  ch_llr_t [Lanes-1:0] lane_llr;

  assign lane_llr = word;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s1_valid <= 1'b0;
    else s1_valid <= word_valid && !init;
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      s1_pos   <= placed ? row_n : n_pos;
      s1_count <= placed ? row_count : CountWidth'(Lanes);
      for (int j = 0; j < Lanes; j++) begin
        s1_lane[j] <= (gold[j] && !placed) ? -llr_t'(lane_llr[j]) : llr_t'(lane_llr[j]);
      end
    end
  end

  // STAGE 2, WINDOW OVER N MODULO 32
  // Eighteen consecutive positions fall in at most two 32-position blocks, A and the next.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  logic [SlotWidth-1:0] first_slot;
  logic [BlockWidth-1:0] block_a;
  logic [BlockWidth-1:0] block_b;
  logic [BlockWidth:0] block_count;
  logic [SlotNum-1:0][SlotWidth-1:0] slot_lane;

  assign first_slot = SlotWidth'(s1_pos);
  assign block_a = BlockWidth'(s1_pos >> SlotWidth);
  assign block_count = (BlockWidth + 1)'(1) << (n_log2 - NLog2Width'(SlotWidth));
  assign block_b = ({1'b0, block_a} + 1'b1 == block_count) ? '0 : block_a + 1'b1;

  for (genvar w = 0; w < SlotNum; w++) begin : g_window
    assign slot_lane[w] = SlotWidth'(w) - first_slot;
  end

  // The values are reset because the store's clear reads them through logic that keeps an
  // unknown value unknown in a simulation from X, although a clear ignores them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_value <= '0;
    end else if (s1_valid) begin
      for (int w = 0; w < SlotNum; w++) begin
        s2_value[w] <= (slot_lane[w] < SlotWidth'(Lanes)) ? s1_lane[slot_lane[w]] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int w = 0; w < SlotNum; w++) begin
        s2_used[w]  <= slot_lane[w] < SlotWidth'(s1_count);
        s2_in_a[w]  <= SlotWidth'(w) >= first_slot;
      end
      s2_hot_a <= BlockNum'(1) << block_a;
      s2_hot_b <= BlockNum'(1) << block_b;
    end
  end

endmodule
