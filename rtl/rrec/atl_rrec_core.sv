// Rate recovery apart from the tile deinterleaver, which the caller places beside it.
module atl_rrec_core
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512,
    localparam int unsigned RowCountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    atl_job_if.rrec job,
    atl_slot_if.reader slot,
    atl_llr_rd_if.rrec llr,
    atl_chan_rd_if.rrec chan,

    // Tile deinterleaver of a UCI job
    output logic tile_start,
    output e_t job_e,
    output store_addr_t word_base,
    output logic tile_read_enable,
    input logic tile_req,
    input store_addr_t tile_addr,
    input logic row_valid,
    input ch_llr_t [LlrsPerReg-1:0] row_llr,
    input logic [NMaxLog2-1:0] row_pos,
    input logic [RowCountWidth-1:0] row_count,
    input logic tile_busy,
    input logic tile_done
);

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
  logic [2:0] job_phase;
  llr_sum_t job_floor;

  // HANDSHAKE AND JOB REGISTERS
  logic [OutstandingWidth-1:0] outstanding;
  logic accept;
  logic finish;

  assign accept = job.rrec_valid && job.rrec_ready && rst_n;

  // A PBCH job is gathered as AL 8 in a one-symbol non-interleaved CORESET based at its first
  // store CCE, and the slot's CORESET registers play no part. A UCI job takes the same base.
  coreset_t pbch_geometry;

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

  // GATHER
  logic setup_first;
  logic setup_last;
  logic rank_last;
  logic last_read;
  store_addr_t read_addr;
  cce_t start_cce;

  atl_rrec_gather u_gather (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .check(state == ST_CHECK),
      .setup(state == ST_SETUP),
      .ranking(state == ST_RANK),
      .reading(state == ST_READ),
      .geometry(geometry),
      .job_first_cce(job_first_cce),
      .job_al(job_al),
      .setup_first(setup_first),
      .setup_last(setup_last),
      .rank_last(rank_last),
      .last_read(last_read),
      .read_addr(read_addr),
      .word_base(word_base),
      .start_cce(start_cce)
  );

  // WRITTEN MAP CHECK
  logic [StoreCces-1:0] al_mask;
  logic [StoreCces-1:0] uci_mask;  // bit m set for 108m < E
  logic [StoreCces-1:0] candidate_mask;
  logic missing;

  always_comb begin
    for (int m = 0; m < StoreCces; m++) begin
      uci_mask[m] = (EWidth + 1)'(m * LlrsPerCce) < (EWidth + 1)'(job_e);
    end
  end

  assign al_mask = StoreCces'((StoreCces'(1) << al_cces(job_al)) - 1'b1);
  assign candidate_mask = (job_uci ? uci_mask : al_mask) << start_cce;
  assign missing = |(candidate_mask & ~llr.written[job_half]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr.req <= 1'b0;
    end else begin
      llr.req <= ((state == ST_READ) || tile_req) && !job.cancel;
    end
  end

  // The address and half load on every cycle with no hold or request select. The store reads
  // them only with a request.
  always_ff @(posedge clk) begin
    llr.addr <= (state == ST_TILE) ? tile_addr : read_addr;
    llr.half <= job_half;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OutstandingWidth'(llr.req) - OutstandingWidth'(llr.rvalid);
  end

  // LLR MAGNITUDE SUM
  logic word_valid;
  logic mag_valid;
  logic word_sum_valid;
  llr_sum_t llr_sum;
  logic below_floor;

  atl_rrec_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(job.cancel),
      .clear(accept),
      .uci(job_uci),
      .word_valid(word_valid),
      .word(llr.rdata),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_count(row_count),
      .mag_valid(mag_valid),
      .word_sum_valid(word_sum_valid),
      .llr_sum(llr_sum)
  );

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
  logic running;  // state out of idle

  // Registered, so that the written-map check of E ends in the core and the tile's start
  // logic sees only a clock to output. The tile and the fill start a cycle after the check.
  always_ff @(posedge clk) begin
    if (!rst_n) tile_start <= 1'b0;
    else tile_start <= (state == ST_CHECK) && job_uci && !missing && !job.cancel;
  end

  assign running = state != ST_IDLE;
  assign tile_read_enable = state == ST_TILE;
  assign fill_init = ((state == ST_SETUP) && setup_first) || tile_start;
  assign word_valid = llr.rvalid && !job_uci && ((state == ST_READ) || (state == ST_DRAIN));
  assign finish = (state == ST_DRAIN) && (outstanding == '0) && !llr.req && !fill_busy
      && !word_valid && !tile_busy && !mag_valid && !word_sum_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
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
          if (setup_last) state <= ST_RANK;
        end
        ST_RANK: begin
          if (rank_last) state <= ST_READ;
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
      if (job.cancel && running) begin
        state <= ST_IDLE;
        job.rrec_done <= 1'b0;
        job.rrec_llr_missing <= 1'b0;
        job.rrec_below_floor <= 1'b0;
      end
    end
  end

  // READY AND BUSY
  // Ready comes straight from a flop for the scheduler's budget. It is set for every cycle in
  // which the controller is idle with no read outstanding, so its next value repeats the
  // transitions above and the read count, and must follow any change to them. Busy is the
  // controller's own state out of idle, and is likewise registered from the next state for the
  // power unit's budget.
  logic ready_q;
  logic busy_q;
  logic idle_next;

  always_comb begin
    case (state)
      ST_IDLE: idle_next = !accept;
      ST_CHECK: idle_next = job.cancel || missing;
      ST_SETUP, ST_RANK, ST_READ, ST_TILE: idle_next = job.cancel;
      ST_DRAIN: idle_next = job.cancel || finish;
      default: idle_next = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= idle_next && outstanding + OutstandingWidth'(llr.req)
        - OutstandingWidth'(llr.rvalid) == '0;
  end

  assign job.rrec_ready = ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= 1'b0;
    else busy_q <= !idle_next;
  end

  assign job.rrec_busy = busy_q;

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
      .row_pos(row_pos),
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
