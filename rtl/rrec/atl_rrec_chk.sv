// Assertions for rate recovery.
module atl_rrec_chk
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    input job_t job,
    input logic rrec_valid,
    input logic rrec_ready,
    input logic rrec_done,
    input logic rrec_llr_missing,
    input logic rrec_busy,
    input logic cancel,
    input logic [2:0] outstanding,  // LLR reads in flight
    input logic [1:0] duration,
    input logic [2:0] bundle,
    input logic interleaved,
    input logic [2:0] r,

    input logic llr_req,
    input logic llr_half,
    input store_addr_t llr_addr,
    input logic llr_rvalid,
    input logic controller_busy,  // state out of idle
    input logic tile_state,
    input logic tile_req,
    input store_addr_t tile_addr,
    input logic gather_read,
    input store_addr_t gather_addr,

    input logic chan_en,
    input logic chan_half,

    input logic job_half,
    input logic job_chan_half,

    input llr_sum_t llr_sum,
    input logic sum_busy,
    input logic below_floor,
    input llr_sum_t pbch_floor,

    input logic row_valid,
    input e_t row_pos,
    input logic [4:0] row_count,
    input logic stage_busy,

    input logic fill_init,
    input logic [2:0] round_bits,
    input logic store_init,
    input logic store_write,  // some entry takes a term
    input logic store_half,
    input logic [1:0] store_half_en,  // clock enables of the channel halves
    input ch_sum_t [N_MAX-1:0] store_next,  // adder outputs of the entries
    input logic [PeNum-1:0][ChSumWidth-1:0] read_a,  // rounded sums at the read select
    input logic [PeNum-1:0][ChSumWidth-1:0] read_b,
    input llr_t [PeNum-1:0] chan_data_a,
    input llr_t [PeNum-1:0] chan_data_b
);

  logic accept;
  logic past_reset;  // rst_n was low at the edge before

  assign accept = rrec_valid && rrec_ready;

  always_ff @(posedge clk) past_reset <= !rst_n;

  // JOB HANDSHAKE
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_valid && !rrec_ready && !cancel |=> rrec_valid && $stable(
      job
  ));

  a_ready_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_ready |-> !rrec_busy);

  // Ready is registered from the controller's next state, so it must follow the state it repeats
  a_ready_is_idle :
  assert property (@(posedge clk) disable iff (!rst_n || past_reset)
      rrec_ready == (!rrec_busy && outstanding == '0));

  // Busy is registered from the next state, so it must follow the state it repeats
  a_busy_is_state :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_busy == controller_busy);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_done |=> !rrec_done);

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n || past_reset) rrec_done |-> $past(rrec_busy));

  // The power unit gates the clock on rrec_busy alone
  a_busy_covers_stages :
  assert property (@(posedge clk) disable iff (!rst_n) stage_busy |-> rrec_busy);

  a_missing_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_llr_missing |-> rrec_done);

  // Downlink repetition needs E >= N, which only AL 8 and 16 reach, both at N = 512.
  a_repetition_at_512 :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !job.uci && (job.rm.mode == RM_REPEAT) |-> job.rm.n_log2 == NLog2Width'(NMaxLog2));

  // A reduced build takes no code longer than N_MAX
  a_code_fits_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (32'd1 << job.rm.n_log2) <= N_MAX);

  // GEOMETRY OF THE JOB
  a_duration_range :
  assert property (@(posedge clk) disable iff (!rst_n) !past_reset && $rose(
      rrec_busy
  ) |=> duration inside {2'd1, 2'd2, 2'd3});

  a_bundle_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) !past_reset && $rose(
      rrec_busy
  ) && interleaved |=> ((duration == 2'd3) ? bundle inside {3'd3, 3'd6} :
                        bundle inside {3'd2, 3'd6}) && r inside {3'd2, 3'd3, 3'd6});

  // MEMORIES
  a_read_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) llr_req |-> llr_half == job_half);

  // The address register follows tile_addr through the tile state with no request select, so
  // the tile may only request there.
  a_tile_reads_in_tile_state :
  assert property (@(posedge clk) disable iff (!rst_n) tile_req |-> tile_state);

  a_tile_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req && $past(tile_req) |-> llr_addr == $past(tile_addr));

  a_gather_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req && $past(gather_read) |-> llr_addr == $past(gather_addr));

  a_request_has_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req |-> $past(tile_req) || $past(gather_read));

  a_no_data_without_request :
  assert property (@(posedge clk) disable iff (!rst_n || past_reset) llr_rvalid |-> $past(llr_req));

  a_decoder_reads_other_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_busy && chan_en |-> chan_half != job_chan_half);

  // The entries have no hold multiplexer and take their adder output on every clock of the half.
  a_half_clock_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_init || store_write |-> store_half_en[store_half]);

  a_read_half_not_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) chan_en |-> !store_half_en[chan_half]);

  // NARROW ENTRIES
  // At full size the entries from N_MAX/2 up are held in one bit less than the others.
  localparam int unsigned NarrowFrom = (N_MAX == NMax) ? N_MAX / 2 : N_MAX;

  function automatic bit narrow_fits(ch_sum_t [N_MAX-1:0] value);
    for (int k = NarrowFrom; k < N_MAX; k++) begin
      if (value[k][ChSumWidth-1] != value[k][ChSumWidth-2]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic narrow_fit;

  assign narrow_fit = narrow_fits(store_next);

  a_narrow_entries_fit :
  assert property (@(posedge clk) disable iff (!rst_n) store_half_en != '0 |-> narrow_fit);

  // PBCH JOBS
  localparam int unsigned PbchWords = PbchCces * RegsPerCce;  // 48
  localparam int unsigned ReadCountWidth = 8;

  logic pbch_q;
  store_addr_t pbch_base;
  logic [ReadCountWidth-1:0] read_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pbch_q <= 1'b0;
      pbch_base <= '0;
      read_count <= '0;
    end else if (accept) begin
      pbch_q <= job.pbch;
      pbch_base <= store_addr_t'(job.first_cce) * store_addr_t'(RegsPerCce);
      read_count <= '0;
    end else if (llr_req) begin
      read_count <= read_count + 1'b1;
    end
  end

  // The scheduler marks a PBCH job past CCE 120 INVALID and never sends it.
  a_pbch_inside_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && job.pbch |-> job.first_cce <= cce_t'(StoreCces - PbchCces));

  a_pbch_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && job.pbch |-> (job.e == e_t'(PbchE)) && (job.rm.mode == RM_REPEAT)
      && (job.rm.n_log2 == NLog2Width'(NMaxLog2)));

  a_pbch_store_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req && pbch_q |-> llr_addr == pbch_base + store_addr_t'(read_count));

  a_pbch_all_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_done && pbch_q && !rrec_llr_missing |-> read_count == ReadCountWidth'(PbchWords));

  a_sum_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_done |-> !sum_busy);

  a_pbch_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_done && pbch_q |-> llr_sum <= llr_sum_t'(PbchE * ChLlrMax));

  a_below_floor_pbch_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      below_floor |-> rrec_done && pbch_q && !rrec_llr_missing);

  a_below_floor_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_done && pbch_q && !rrec_llr_missing |-> below_floor == (llr_sum < pbch_floor));

  a_no_sum_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_llr_missing |-> llr_sum == '0);

  // UCI JOBS
  logic uci_q;
  e_t uci_e;
  store_addr_t uci_base;
  int unsigned row_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uci_q <= 1'b0;
      uci_e <= '0;
      uci_base <= '0;
      row_total <= 0;
    end else if (accept) begin
      uci_q <= job.uci;
      uci_e <= job.e;
      uci_base <= store_addr_t'(job.first_cce) * store_addr_t'(RegsPerCce);
      row_total <= 0;
    end else if (row_valid) begin
      row_total <= row_total + int'(row_count);
    end
  end

  a_uci_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && job.uci |-> !job.pbch && (job.e <= e_t'(UciEMax)) && (job.e >= e_t'(LlrsPerReg))
      && (int'(job.first_cce) * LlrsPerCce + int'(job.e) <= StoreCces * LlrsPerCce));

  a_uci_reads_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req && uci_q |-> (llr_addr >= uci_base)
      && ((int'(llr_addr) - int'(uci_base)) * LlrsPerReg < int'(uci_e)));

  a_rows_uci_only :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> uci_q);

  a_uci_rows_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> int'(row_pos) + int'(row_count) <= int'(uci_e));

  a_uci_every_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_done && uci_q && !rrec_llr_missing |-> row_total == int'(uci_e));

  a_uci_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrec_done && uci_q |-> int'(llr_sum) <= int'(uci_e) * ChLlrMax);

  // ROUNDING OF REPETITION SUMS
  localparam int unsigned RoundMax = 5;  // 32 terms

  logic repeat_q;
  logic [NLog2Width-1:0] n_log2_q;
  logic [1:0] half_filled;  // initialized since reset
  logic [1:0] half_rounded;  // holds a UCI repetition

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repeat_q <= 1'b0;
      n_log2_q <= '0;
    end else if (accept) begin
      repeat_q <= job.rm.mode == RM_REPEAT;
      n_log2_q <= job.rm.n_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_filled  <= '0;
      half_rounded <= '0;
    end else if (fill_init) begin
      half_filled[job_chan_half]  <= 1'b1;
      half_rounded[job_chan_half] <= uci_q && repeat_q;
    end
  end

  // The least w with E <= 2^w N
  function automatic int rounding(int e, int n_log2);
    int w;
    w = 0;
    while (e > ((1 << n_log2) << w)) w++;
    return w;
  endfunction

  function automatic bit sums_within(logic [PeNum-1:0][ChSumWidth-1:0] value, int limit);
    for (int i = 0; i < PeNum; i++) begin
      if ((int'($signed(value[i])) > limit) || (int'($signed(value[i])) < -limit)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit llrs_within(llr_t [PeNum-1:0] value, int limit);
    for (int i = 0; i < PeNum; i++) begin
      if ((int'(value[i]) > limit) || (int'(value[i]) < -limit)) return 1'b0;
    end
    return 1'b1;
  endfunction

  int   job_rounding;
  int   held_rounding;
  logic read_fits;
  logic data_within;

  assign job_rounding = rounding(int'(job.e), int'(job.rm.n_log2));
  assign held_rounding = (uci_q && repeat_q) ? rounding(int'(uci_e), int'(n_log2_q)) : 0;
  assign read_fits = sums_within(read_a, LlrMax) && sums_within(read_b, LlrMax);
  assign data_within = llrs_within(chan_data_a, ChLlrMax) && llrs_within(chan_data_b, ChLlrMax);

  a_uci_repeat_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && job.uci && (job.rm.mode == RM_REPEAT) |-> job_rounding <= RoundMax);

  a_round_bits_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_init |-> int'(round_bits) == held_rounding);

  // The read port keeps the low byte with no clamp, so the rounded value must fit it.
  a_read_fits_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_en && half_filled[chan_half] |-> read_fits);

  a_uci_repeat_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_en && half_filled[chan_half] && half_rounded[chan_half] |=> data_within);

endmodule
