// Descrambling, bit-selection recovery and sub-block deinterleaving into the channel memory.
module atl_rrec_fill
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned CountWidth = 5,
    localparam int unsigned RoundWidth = 3,
    localparam int unsigned RoundOptions = 6  // w = 0 to 5
) (
    input logic clk,
    input logic rst_n,

    // Job setup, ahead of the first word
    input logic init,
    input logic fill_half,
    input rm_param_t rm,
    input logic [NMaxLog2-1:0] e_low,  // E, used only when E < N
    input cinit_t c_init,
    input logic pbch,
    input logic [2:0] phase,  // v of a PBCH job
    input logic uci,  // rows placed by position, no descrambling
    input logic [RoundWidth-1:0] round_bits,  // w of a UCI repetition, else 0

    // REG words in gather order, or tile rows of a UCI job
    input logic word_valid,
    input reg_word_t word,
    input logic [NMaxLog2-1:0] row_pos,  // position in e of lane 0, modulo 512
    input logic [CountWidth-1:0] row_count,  // lanes in use from lane 0
    input logic flush,
    output logic busy,

    // Decoder read port
    input logic chan_en,
    input logic chan_half,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    output llr_t [PeNum-1:0] chan_data_a,
    output llr_t [PeNum-1:0] chan_data_b
);

  localparam int unsigned Lanes = LlrsPerReg;  // 18
  localparam int unsigned SlotNum = 32;  // window over n modulo 32
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned BlockNum = N_MAX / SlotNum;  // 16 at full size
  localparam int unsigned BlockWidth = 4;
  localparam int unsigned GoldWidth = 31;
  localparam int unsigned NOptions = NMaxLog2 - NMinLog2 + 1;
  localparam int unsigned PosWidth = NMaxLog2;

  typedef logic signed [ChSumWidth-1:0] ch_sum_t;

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
  logic repeat_mode;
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
  logic s1_valid;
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
  logic s2_valid;
  llr_t [SlotNum-1:0] s2_value;
  logic [SlotNum-1:0] s2_used;
  logic [SlotNum-1:0] s2_in_a;
  logic [BlockNum-1:0] s2_hot_a;
  logic [BlockNum-1:0] s2_hot_b;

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

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int w = 0; w < SlotNum; w++) begin
        s2_used[w]  <= slot_lane[w] < SlotWidth'(s1_count);
        s2_value[w] <= (slot_lane[w] < SlotWidth'(Lanes)) ? s1_lane[slot_lane[w]] : '0;
        s2_in_a[w]  <= SlotWidth'(w) >= first_slot;
      end
      s2_hot_a <= BlockNum'(1) << block_a;
      s2_hot_b <= BlockNum'(1) << block_b;
    end
  end

  // STAGE 3, COMBINE AND WRITE
  // The channel entries hold exact repetition sums of up to 32 terms and are rounded only on
  // the decoder's read, because UCI tiles deliver the repeats of a position out of e order.
  // A UCI repetition entry starts at the rounding offset 2^(w-1) instead of 0, so the read
  // needs only an arithmetic shift by w.
  localparam int unsigned Groups = N_MAX / PeNum;

  ch_sum_t [Groups-1:0][1:0][PeNum-1:0] stored;
  logic [NOptions-1:0] size_hot;  // one-hot N = 32 to 512
  logic fill_half_q;
  logic init_q;
  ch_sum_t init_value;
  logic [1:0][RoundOptions-1:0] half_round;  // one-hot w of the job in each half

  always_ff @(posedge clk) begin
    if (init) begin
      fill_half_q <= fill_half;
      size_hot <= NOptions'(1) << (rm.n_log2 - NLog2Width'(NMinLog2));
      if (rm.mode == RM_SHORTEN) init_value <= ch_sum_t'(LlrMax);
      else if (round_bits != '0) init_value <= ch_sum_t'(1) << (round_bits - 1'b1);
      else init_value <= '0;
    end
  end

  // The decoder reads one half while the other fills, so w is kept per half and not per job.
  always_ff @(posedge clk) begin
    if (!rst_n) half_round <= {2{RoundOptions'(1)}};
    else if (init) half_round[fill_half] <= RoundOptions'(1) << round_bits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) init_q <= 1'b0;
    else init_q <= init;
  end

  // Each entry takes the window slot of its own y position for the current N.
  logic [N_MAX-1:0] entry_write;
  ch_sum_t [N_MAX-1:0] entry_next;

  for (genvar k = 0; k < N_MAX; k++) begin : g_entry
    logic [NOptions-1:0] hit;
    llr_t [NOptions-1:0] pick;
    llr_t value;
    ch_sum_t old_value;

    for (genvar o = 0; o < NOptions; o++) begin : g_size
      localparam bit InCode = k < (1 << (NMinLog2 + o)) && (1 << (NMinLog2 + o)) <= N_MAX;
      localparam int unsigned Pos = InCode ? y_position(k, NMinLog2 + o) : 0;
      localparam int unsigned Slot = Pos % SlotNum;
      localparam int unsigned Block = Pos / SlotNum;

      assign hit[o] = InCode && size_hot[o] && s2_used[Slot]
          && (s2_in_a[Slot] ? s2_hot_a[Block] : s2_hot_b[Block]);
      assign pick[o] = (InCode && size_hot[o]) ? s2_value[Slot] : '0;
    end

    assign value = pick[0] | pick[1] | pick[2] | pick[3] | pick[4];
    assign old_value = stored[k/PeNum][fill_half_q][k%PeNum];
    assign entry_write[k] = s2_valid && (hit != '0);
    assign entry_next[k] = repeat_mode ? old_value + ch_sum_t'(value) : ch_sum_t'(value);
  end

  // Channel halves, split by decoder group to keep each array small
  for (genvar g = 0; g < Groups; g++) begin : g_group
    ch_sum_t [1:0][PeNum-1:0] bank;

    always_ff @(posedge clk) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < PeNum; i++) begin
          if (fill_half_q == 1'(h)) begin
            if (init_q) bank[h][i] <= init_value;
            else if (entry_write[g*PeNum+i]) bank[h][i] <= entry_next[g*PeNum+i];
          end
        end
      end
    end

    assign stored[g] = bank;
  end

  assign busy = s1_valid || s2_valid;

  // DECODER READ PORT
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
