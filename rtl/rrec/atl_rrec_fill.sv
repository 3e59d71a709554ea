// Descrambling, bit-selection recovery and sub-block deinterleaving into the channel memory.
module atl_rrec_fill
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned CountWidth = 5,
    localparam int unsigned RoundWidth = 3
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

  localparam int unsigned SlotNum = 32;
  localparam int unsigned BlockNum = N_MAX / SlotNum;
  localparam int unsigned Groups = N_MAX / PeNum;

  // STAGES 1 AND 2, DESCRAMBLE AND WINDOW
  logic repeat_mode;
  logic s1_valid;
  logic s2_valid;
  llr_t [SlotNum-1:0] s2_value;
  logic [SlotNum-1:0] s2_used;
  logic [SlotNum-1:0] s2_in_a;
  logic [BlockNum-1:0] s2_hot_a;
  logic [BlockNum-1:0] s2_hot_b;

  atl_rrec_fill_window #(
      .N_MAX(N_MAX)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .rm(rm),
      .e_low(e_low),
      .c_init(c_init),
      .pbch(pbch),
      .phase(phase),
      .uci(uci),
      .word_valid(word_valid),
      .word(word),
      .row_pos(row_pos),
      .row_count(row_count),
      .flush(flush),
      .repeat_mode(repeat_mode),
      .s1_valid(s1_valid),
      .s2_valid(s2_valid),
      .s2_value(s2_value),
      .s2_used(s2_used),
      .s2_in_a(s2_in_a),
      .s2_hot_a(s2_hot_a),
      .s2_hot_b(s2_hot_b)
  );

  assign busy = s1_valid || s2_valid;

  // STAGE 3, ENTRY SELECT
  logic [N_MAX-1:0] entry_write;
  llr_t [N_MAX-1:0] entry_value;

  atl_rrec_fill_select #(
      .N_MAX(N_MAX)
  ) u_select (
      .clk(clk),
      .init(init),
      .n_log2(rm.n_log2),
      .s2_valid(s2_valid),
      .s2_value(s2_value),
      .s2_used(s2_used),
      .s2_in_a(s2_in_a),
      .s2_hot_a(s2_hot_a),
      .s2_hot_b(s2_hot_b),
      .entry_write(entry_write),
      .entry_value(entry_value)
  );

  // STAGE 3, COMBINE AND WRITE
  ch_sum_t [Groups-1:0][1:0][PeNum-1:0] stored;

  atl_rrec_fill_store #(
      .N_MAX(N_MAX)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .fill_half(fill_half),
      .shorten(rm.mode == RM_SHORTEN),
      .round_bits(round_bits),
      .repeat_mode(repeat_mode),
      .write_valid(s2_valid),
      .entry_write(entry_write),
      .entry_value(entry_value),
      .stored(stored)
  );

  // DECODER READ PORT
  atl_rrec_fill_read #(
      .N_MAX(N_MAX)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .fill_half(fill_half),
      .round_bits(round_bits),
      .stored(stored),
      .chan_en(chan_en),
      .chan_half(chan_half),
      .chan_addr_a(chan_addr_a),
      .chan_addr_b(chan_addr_b),
      .chan_data_a(chan_data_a),
      .chan_data_b(chan_data_b)
  );

endmodule
