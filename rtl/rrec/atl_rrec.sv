// Rate recovery, gathering a candidate's REGs in mapping order into one channel half.
module atl_rrec
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    atl_job_if.rrec job,
    atl_slot_if.reader slot,
    atl_llr_rd_if.rrec llr,
    atl_chan_rd_if.rrec chan
);

  localparam int unsigned BundleMax = 48;  // AL 16 with two-REG bundles
  localparam int unsigned BundleWidth = 6;
  localparam int unsigned PosWidth = 9;  // bundle positions, up to 384 per CORESET
  localparam int unsigned ShiftStepsPerCycle = 3;
  localparam int unsigned SetupLast = 3;
  localparam int unsigned OutstandingWidth = 3;
  localparam int unsigned RoundWidth = 3;  // w up to 5

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CHECK,
    ST_SETUP,
    ST_RANK,
    ST_READ,
    ST_TILE,
    ST_DRAIN
  } state_e;

  state_e state;
  coreset_t geometry;

  // Job fields kept for the preparation
  logic job_half;
  logic job_chan_half;
  cce_t job_first_cce;
  al_e job_al;
  logic [NMaxLog2-1:0] job_e_low;
  rm_param_t job_rm;
  cinit_t job_c_init;
  logic job_pbch;
  logic job_uci;
  e_t job_e;
  logic [StoreCces-1:0] job_uci_cces;  // bit m set for 108m < E
  logic [2:0] job_phase;
  llr_sum_t job_floor;

  // Division by R (2, 3 or 6) for values below 512, with x/3 taken as (171x) >> 9.
  function automatic logic [PosWidth-1:0] divide_by_r(logic [PosWidth-1:0] x, logic [2:0] r);
    logic [PosWidth-1:0] half_x;
    logic [PosWidth+8:0] product;
    half_x = x >> 1;
    case (r)
      3'd2: return half_x;
      3'd3: product = (PosWidth + 9)'(x) * (PosWidth + 9)'(171);
      default: product = (PosWidth + 9)'(half_x) * (PosWidth + 9)'(171);
    endcase
    return PosWidth'(product >> 9);
  endfunction

  function automatic logic [PosWidth-1:0] times_small(logic [PosWidth-1:0] x, logic [2:0] factor);
    case (factor)
      3'd2: return x << 1;
      3'd3: return x + (x << 1);
      3'd4: return x << 2;
      3'd5: return (x << 2) + x;
      3'd6: return (x << 2) + (x << 1);
      default: return x;
    endcase
  endfunction

  // HANDSHAKE AND JOB REGISTERS
  logic [OutstandingWidth-1:0] outstanding;
  logic accept;
  logic finish;

  assign job.rrec_ready = (state == ST_IDLE) && (outstanding == '0) && rst_n;
  assign accept = job.rrec_valid && job.rrec_ready;
  assign job.rrec_busy = state != ST_IDLE;

  // A PBCH job is gathered as AL 8 in a one-symbol non-interleaved CORESET based at its first
  // store CCE, and the slot's CORESET registers play no part. A UCI job takes the same base.
  coreset_t pbch_geometry;
  logic [StoreCces-1:0] uci_cces;

  always_comb begin
    for (int m = 0; m < StoreCces; m++) begin
      uci_cces[m] = (EWidth + 1)'(m * LlrsPerCce) < (EWidth + 1)'(job.job.e);
    end
  end

  always_comb begin
    pbch_geometry = '0;
    pbch_geometry.store_base = job.job.first_cce;
    pbch_geometry.cce_count = 8'(PbchCces);
    pbch_geometry.duration = 2'd1;
    pbch_geometry.bundle = 3'd6;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_half <= job.job.half;
      job_chan_half <= job.job.chan_half;
      job_e_low <= job.job.e[NMaxLog2-1:0];
      job_rm <= job.job.rm;
      job_c_init <= job.job.c_init;
      job_pbch <= job.job.pbch;
      job_uci <= job.job.uci;
      job_e <= job.job.e;
      job_uci_cces <= uci_cces;
      job_phase <= job.job.pbch_phase;
      job_floor <= llr_sum_t'(slot.ctx[job.job.ctx].pbch_floor);
      if (job.job.pbch || job.job.uci) begin
        job_first_cce <= '0;
        job_al <= AL_8;
        geometry <= pbch_geometry;
      end else begin
        job_first_cce <= job.job.first_cce;
        job_al <= job.job.al;
        geometry <= slot.ctx[job.job.ctx].coreset[job.job.coreset];
      end
    end
  end

  // GEOMETRY
  logic [2:0] bundle;  // REGs per bundle, 6 when not interleaved
  logic [2:0] per_cce;  // bundles per CCE, 6/B
  logic [2:0] regs_per_symbol;  // B/D
  cce_t start_cce;
  logic [PosWidth-1:0] bundle_count;  // of the CORESET
  logic [PosWidth-1:0] first_bundle;
  logic [BundleWidth-1:0] candidate_bundles;
  store_addr_t word_base;

  assign bundle = geometry.interleaved ? geometry.bundle : 3'd6;
  assign start_cce = geometry.store_base + job_first_cce;

  always_comb begin
    case (bundle)
      3'd2: per_cce = 3'd3;
      3'd3: per_cce = 3'd2;
      default: per_cce = 3'd1;
    endcase

    case ({
      bundle, geometry.duration
    })
      {3'd2, 2'd1} : regs_per_symbol = 3'd2;
      {3'd6, 2'd1} : regs_per_symbol = 3'd6;
      {3'd6, 2'd2} : regs_per_symbol = 3'd3;
      {3'd6, 2'd3} : regs_per_symbol = 3'd2;
      default: regs_per_symbol = 3'd1;  // B equal to D
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == ST_CHECK) begin
      bundle_count <= times_small(PosWidth'(geometry.cce_count), per_cce);
      first_bundle <= times_small(PosWidth'(job_first_cce), per_cce);
      candidate_bundles <= BundleWidth'(times_small(PosWidth'(al_cces(job_al)), per_cce));
      word_base <= store_addr_t'(start_cce) * store_addr_t'(RegsPerCce);
    end
  end

  // WRITTEN MAP CHECK
  logic [StoreCces-1:0] al_mask;
  logic [StoreCces-1:0] candidate_mask;
  logic missing;

  assign al_mask = StoreCces'((StoreCces'(1) << al_cces(job_al)) - 1'b1);
  assign candidate_mask = (job_uci ? job_uci_cces : al_mask) << start_cce;
  assign missing = |(candidate_mask & ~llr.written[job_half]);

  // INTERLEAVER SETUP
  // n_shift mod (bundle count) by restoring division, three compare-subtract steps a cycle.
  logic [1:0] setup_step;
  logic [PosWidth-1:0] shift_rem;
  logic [PosWidth-1:0] columns;  // C
  logic [PosWidth-1:0] column;  // c of the current bundle
  logic [2:0] row;  // r of the current bundle
  logic [PosWidth-1:0] row_offset;  // r x C of the first bundle
  logic [PosWidth-1:0] column_pos;  // (c + n_shift) mod count
  logic [PosWidth-1:0] bundle_pos;  // f(x)

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_step <= '0;
    end else if (state == ST_SETUP) begin
      setup_step <= setup_step + 1'b1;
    end else begin
      setup_step <= '0;
    end
  end

  logic [PosWidth-1:0] shift_next;
  logic [PosWidth-1:0] first_column;
  logic [PosWidth-1:0] start_column_pos;
  logic [PosWidth-1:0] start_bundle_pos;
  logic [PosWidth-1:0] next_column_pos;
  logic [PosWidth-1:0] next_row_pos;

  function automatic logic [PosWidth-1:0] wrap(logic [PosWidth:0] sum, logic [PosWidth-1:0] count);
    return (sum >= {1'b0, count}) ? PosWidth'(sum - {1'b0, count}) : PosWidth'(sum);
  endfunction

  always_comb begin
    shift_next = shift_rem;
    for (int i = 0; i < ShiftStepsPerCycle; i++) begin
      int unsigned bit_pos;
      logic [2*PosWidth-1:0] divisor;
      bit_pos = PosWidth - 1 - ShiftStepsPerCycle * int'(setup_step) - i;
      divisor = (2 * PosWidth)'(bundle_count) << bit_pos;
      if ((2 * PosWidth)'(shift_next) >= divisor) begin
        shift_next = PosWidth'((2 * PosWidth)'(shift_next) - divisor);
      end
    end
  end

  assign first_column = divide_by_r(first_bundle, geometry.r);
  assign start_column_pos = wrap({1'b0, column} + {1'b0, shift_rem}, bundle_count);
  assign start_bundle_pos = wrap({1'b0, start_column_pos} + {1'b0, row_offset}, bundle_count);
  assign next_column_pos = wrap({1'b0, column_pos} + 1'b1, bundle_count);
  assign next_row_pos = wrap({1'b0, bundle_pos} + {1'b0, columns}, bundle_count);

  always_ff @(posedge clk) begin
    if (state == ST_CHECK) shift_rem <= geometry.shift;
    else if ((state == ST_SETUP) && (setup_step != 2'(SetupLast))) shift_rem <= shift_next;
  end

  always_ff @(posedge clk) begin
    if (state == ST_SETUP) begin
      case (setup_step)
        2'd0: begin
          columns <= divide_by_r(bundle_count, geometry.r);
          column <= first_column;
          row <= 3'(first_bundle - times_small(first_column, geometry.r));
        end
        2'd1: begin
          row_offset <= '0;
          for (int i = 1; i < 6; i++) begin
            if (row == 3'(i)) row_offset <= times_small(columns, 3'(i));
          end
        end
        default: begin
          column_pos <= start_column_pos;
          bundle_pos <= start_bundle_pos;
        end
      endcase
    end else if (state == ST_RANK) begin
      if (row == geometry.r - 1'b1) begin
        row <= '0;
        column <= column + 1'b1;
        column_pos <= next_column_pos;
        bundle_pos <= next_column_pos;
      end else begin
        row <= row + 1'b1;
        bundle_pos <= next_row_pos;
      end
    end
  end

  // BUNDLE RANKING
  // Each new position goes into a sorted list. Every entry compares itself with it in
  // parallel, and the entries above it move up by one.
  logic [BundleWidth-1:0] rank_count;
  logic [PosWidth-1:0] new_pos;
  logic [BundleMax-1:0] sorted_used;
  logic [BundleMax-1:0][PosWidth-1:0] sorted_pos;
  logic [BundleMax-1:0][BundleWidth-1:0] sorted_index;
  logic [BundleMax-1:0] above;

  assign new_pos = geometry.interleaved ? bundle_pos : first_bundle + PosWidth'(rank_count);

  always_comb begin
    for (int i = 0; i < BundleMax; i++) begin
      above[i] = !sorted_used[i] || (sorted_pos[i] > new_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      sorted_used <= '0;
    end else if (state == ST_RANK) begin
      sorted_used <= {sorted_used[BundleMax-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_RANK) begin
      for (int i = 0; i < BundleMax; i++) begin
        if (above[i]) begin
          if ((i == 0) || !above[i-1]) begin
            sorted_pos[i]   <= new_pos;
            sorted_index[i] <= rank_count;
          end else begin
            sorted_pos[i]   <= sorted_pos[i-1];
            sorted_index[i] <= sorted_index[i-1];
          end
        end
      end
    end
  end

  // READ SEQUENCE
  // Symbol by symbol, bundles in frequency order, the bundle's REGs in that symbol.
  logic [1:0] symbol;
  logic [BundleWidth-1:0] rank;
  logic [2:0] reg_in_symbol;
  logic last_read;
  store_addr_t read_addr;

  assign last_read = (reg_in_symbol == regs_per_symbol - 1'b1)
      && (rank == candidate_bundles - 1'b1)
      && (symbol == geometry.duration - 1'b1);

  always_comb begin
    logic [PosWidth-1:0] bundle_offset;
    logic [PosWidth-1:0] reg_offset;
    bundle_offset = times_small(PosWidth'(sorted_index[rank]), bundle);
    reg_offset = PosWidth'(symbol) + times_small(PosWidth'(reg_in_symbol), 3'(geometry.duration));
    read_addr = word_base + store_addr_t'(bundle_offset) + store_addr_t'(reg_offset);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (state != ST_READ)) begin
      symbol <= '0;
      rank <= '0;
      reg_in_symbol <= '0;
    end else if (reg_in_symbol != regs_per_symbol - 1'b1) begin
      reg_in_symbol <= reg_in_symbol + 1'b1;
    end else begin
      reg_in_symbol <= '0;
      if (rank != candidate_bundles - 1'b1) begin
        rank <= rank + 1'b1;
      end else begin
        rank   <= '0;
        symbol <= symbol + 1'b1;
      end
    end
  end

  // Tile rows of a UCI job
  localparam int unsigned RowCountWidth = 5;

  logic tile_req;
  store_addr_t tile_addr;
  logic row_valid;
  ch_llr_t [LlrsPerReg-1:0] row_llr;
  e_t row_pos;
  logic [RowCountWidth-1:0] row_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr.req <= 1'b0;
    end else begin
      llr.req <= ((state == ST_READ) || tile_req) && !job.cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_READ) begin
      llr.addr <= read_addr;
      llr.half <= job_half;
    end else if (tile_req) begin
      llr.addr <= tile_addr;
      llr.half <= job_half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OutstandingWidth'(llr.req) - OutstandingWidth'(llr.rvalid);
  end

  // LLR MAGNITUDE SUM
  // The magnitudes are registered straight off the store, then each word goes through one
  // adder tree into the accumulator. That is as deep as the channel fill, so the sum is final
  // when the fill drains and the finish condition needs no term of its own.
  localparam int unsigned MagWidth = ChLlrWidth;  // 6 bits, so a stray -32 still counts 32
  localparam int unsigned WordSumWidth = MagWidth + 4;  // 18 x 32 at most
  localparam int unsigned PairNum = LlrsPerReg / 2;
  localparam int unsigned QuadNum = 4;

  logic word_valid;
  logic mag_valid;
  logic word_sum_valid;
  logic [LlrsPerReg-1:0][MagWidth-1:0] magnitude;
  logic [WordSumWidth-1:0] word_sum;
  logic [WordSumWidth-1:0] word_sum_next;
  llr_sum_t llr_sum;
  logic below_floor;

  // A UCI job sums the rows of its tiles, which hold each LLR once, and not the store words,
  // which the tiles read partly twice.
  logic sum_valid;
  reg_word_t sum_word;

  assign sum_valid = word_valid || row_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || job.cancel) begin
      mag_valid <= 1'b0;
      word_sum_valid <= 1'b0;
    end else begin
      mag_valid <= sum_valid;
      word_sum_valid <= mag_valid;
    end
  end

  always_comb begin
    sum_word = llr.rdata;
    if (job_uci) begin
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
    if (!rst_n || accept) llr_sum <= '0;
    else if (word_sum_valid) llr_sum <= llr_sum + LlrSumWidth'(word_sum);
  end

  assign below_floor = job_pbch && (llr_sum < job_floor);
  assign job.rrec_llr_sum = llr_sum;

  // ROUNDING OF UCI REPETITION SUMS
  // w = ceil(log2(ceil(E/N))) is taken as ceil(log2 E) - n, which is the same for E >= N and
  // needs no division. It comes from the job registers, a cycle after acceptance.
  logic [NLog2Width-1:0] log2_e;
  logic [RoundWidth-1:0] round_bits;

  assign log2_e = ceil_log2_e(job_e);
  assign round_bits = (job_uci && (job_rm.mode == RM_REPEAT))
      ? RoundWidth'(log2_e - job_rm.n_log2) : '0;

  // CONTROL
  logic fill_busy;
  logic fill_init;
  logic tile_start;
  logic tile_busy;
  logic tile_done;

  assign tile_start = (state == ST_CHECK) && job_uci && !missing;
  assign fill_init = ((state == ST_SETUP) && (setup_step == '0)) || tile_start;
  assign word_valid = llr.rvalid && !job_uci && ((state == ST_READ) || (state == ST_DRAIN));
  assign finish = (state == ST_DRAIN) && (outstanding == '0) && !llr.req && !fill_busy
      && !word_valid && !tile_busy && !mag_valid && !word_sum_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      rank_count <= '0;
      job.rrec_done <= 1'b0;
      job.rrec_llr_missing <= 1'b0;
      job.rrec_below_floor <= 1'b0;
    end else begin
      job.rrec_done <= 1'b0;
      job.rrec_llr_missing <= 1'b0;
      job.rrec_below_floor <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (accept) state <= ST_CHECK;
        end
        ST_CHECK: begin
          if (missing) begin
            state <= ST_IDLE;
            job.rrec_done <= 1'b1;
            job.rrec_llr_missing <= 1'b1;
          end else if (job_uci) begin
            state <= ST_TILE;
          end else begin
            state <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          rank_count <= '0;
          if (setup_step == 2'(SetupLast)) state <= ST_RANK;
        end
        ST_RANK: begin
          rank_count <= rank_count + 1'b1;
          if (rank_count == candidate_bundles - 1'b1) state <= ST_READ;
        end
        ST_READ: begin
          if (last_read) state <= ST_DRAIN;
        end
        ST_TILE: begin
          if (tile_done) state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (finish) begin
            state <= ST_IDLE;
            job.rrec_done <= 1'b1;
            job.rrec_below_floor <= below_floor;
          end
        end
        default: state <= ST_IDLE;
      endcase

      // A cancel drops everything, and late read data is ignored in idle.
      if (job.cancel && (state != ST_IDLE)) begin
        state <= ST_IDLE;
        job.rrec_done <= 1'b0;
        job.rrec_llr_missing <= 1'b0;
        job.rrec_below_floor <= 1'b0;
      end
    end
  end

  // CHANNEL DEINTERLEAVER
  atl_rrec_tile u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .start(tile_start),
      .flush(job.cancel),
      .e(job_e),
      .word_base(word_base),
      .read_req(tile_req),
      .read_addr(tile_addr),
      .read_valid(llr.rvalid && (state == ST_TILE)),
      .read_data(llr.rdata),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_pos(row_pos),
      .row_count(row_count),
      .busy(tile_busy),
      .done(tile_done)
  );

  // CHANNEL FILL
  atl_rrec_fill #(
      .N_MAX(N_MAX)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .init(fill_init),
      .fill_half(job_chan_half),
      .rm(job_rm),
      .e_low(job_e_low),
      .c_init(job_c_init),
      .pbch(job_pbch),
      .phase(job_phase),
      .uci(job_uci),
      .round_bits(round_bits),
      .word_valid(word_valid || row_valid),
      .word(job_uci ? row_llr : llr.rdata),
      .row_pos(row_pos[NMaxLog2-1:0]),
      .row_count(row_count),
      .flush(job.cancel),
      .busy(fill_busy),
      .chan_en(chan.en),
      .chan_half(chan.half),
      .chan_addr_a(chan.addr_a),
      .chan_addr_b(chan.addr_b),
      .chan_data_a(chan.data_a),
      .chan_data_b(chan.data_b)
  );

endmodule
