// PBCH jobs of the head slot, taken from the slot context ahead of the table jobs.
module atl_sched_pbch
  import atl_pkg::*;
  import atl_sched_pkg::*;
#(
    parameter int unsigned SETTLE = 8  // cycles from a slot start to its first written map read
) (

    input logic clk,
    input logic rst_n,

    // Slot contexts and the head slot
    input slot_ctx_t [CtxNum-1:0]                ctx,
    input logic      [CtxNum-1:0]                busy,
    input logic                                  head,
    input logic                                  start,
    input logic                                  start_ctx,
    input logic                                  release_slot,
    input logic                                  hold,
    input logic                                  expired,
    input logic      [       1:0][StoreCces-1:0] written,

    // Candidate, taken for preparation or for its record
    output logic    ready,        // checked and waiting
    output logic    fixed,        // no decode, the status below goes to the record
    output status_e status,
    output job_t    job,          // channel half left to the caller
    output logic    starts_at_2,
    input  logic    take,
    output logic    open,         // a PBCH job of the head slot is still to be dispatched
    output logic    settled,      // the head slot's written map can be read

    // Event counting of INVALID records, shared with the descriptor checks
    input  logic invalid_record,
    input  logic fetch_invalid,
    output logic invalid,
    output logic invalid_owed
);

  localparam cce_t LastFirstCce = cce_t'(StoreCces - PbchCces);  // 120
  localparam rm_param_t PbchRm = rm_params(k_t'(PbchK), e_t'(PbchE));
  localparam int unsigned SettleWidth = $clog2(SETTLE + 1);
  localparam int unsigned OwedWidth = 3;
  localparam logic [1:0] NextDone = 2'(PbchNum);

  localparam logic [SettleWidth-1:0] SettleCycles = SettleWidth'(SETTLE);

  // SETTLING
  logic [CtxNum-1:0][SettleWidth-1:0] age_q;

  for (genvar c = 0; c < CtxNum; c++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_q[c] <= '0;
      end else if (start && start_ctx == 1'(c)) begin
        age_q[c] <= '0;
      end else if (busy[c] && age_q[c] != SettleCycles) begin
        age_q[c] <= age_q[c] + 1'b1;
      end
    end
  end

  assign settled = age_q[head] == SettleCycles;

  // DISPATCH
  // The two registers are visited in order, one per step. A disabled one is passed over at
  // once, so a slot without PBCH jobs does not wait for its written map.
  logic [1:0] next_q;
  logic valid_q;
  logic checked_q;
  logic step;
  /* verilator lint_off UNUSEDSIGNAL */  // the record walker reads the L_max class
  pbch_cfg_t next_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign next_cfg = ctx[head].pbch[next_q[0]];
  assign step = busy[head] && !release_slot && !hold && (settled || !next_cfg.enable) &&
      next_q != NextDone && !valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || release_slot) begin
      next_q <= '0;
      valid_q <= 1'b0;
      checked_q <= 1'b0;
    end else begin
      if (step) begin
        next_q <= next_q + 1'b1;
        valid_q <= next_cfg.enable;
        checked_q <= 1'b0;
      end else if (take) begin
        valid_q <= 1'b0;
      end
      if (valid_q) checked_q <= 1'b1;
    end
  end

  assign open = next_q != NextDone || valid_q;

  // CANDIDATE
  cell_id_t cell_id_q;
  cce_t first_cce_q;
  logic [2:0] phase_q;
  lsize_e lsize_q;
  logic index_q;
  logic ctx_q;
  logic half_q;
  logic invalid_q;
  logic missing_q;

  always_ff @(posedge clk) begin
    if (step) begin
      cell_id_q <= next_cfg.cell_id;
      first_cce_q <= next_cfg.first_cce;
      phase_q <= next_cfg.phase;
      lsize_q <= lsize_of(next_cfg.lsize);
      index_q <= next_q[0];
      ctx_q <= head;
      half_q <= ctx[head].half;
      invalid_q <= next_cfg.first_cce > LastFirstCce;
    end
  end

  // The written map is read one cycle after the load, from the registered first CCE.
  always_ff @(posedge clk) begin
    if (valid_q && !checked_q) begin
      missing_q <= (cce_window(first_cce_q, 3'(AL_8)) & ~written[half_q]) != '0;
    end
  end

  assign ready = valid_q && checked_q;
  assign fixed = invalid_q || missing_q || expired;

  always_comb begin
    if (invalid_q) status = ST_INVALID;
    else if (missing_q) status = ST_LLR_MISSING;
    else status = ST_BUDGET;
  end

  always_comb begin
    job = '0;
    job.pbch = 1'b1;
    job.pbch_phase = phase_q;
    job.entry = entry_t'(index_q);
    job.ctx = ctx_q;
    job.half = half_q;
    job.first_cce = first_cce_q;
    job.al = AL_8;
    job.a = a_t'(PbchA);
    job.k = k_t'(PbchK);
    job.e = e_t'(PbchE);
    job.rm = PbchRm;
    job.c_init = cinit_t'(cell_id_q);
    job.lsize = lsize_q;
  end

  assign starts_at_2 = lsize_q == LSIZE_2;

  // INVALID EVENTS
  // Descriptor checks and PBCH records can find an entry invalid in the same cycle, and the
  // event is one pulse, so a PBCH record waits for a cycle without a descriptor pulse.
  logic [OwedWidth-1:0] owed_q;
  logic owed_paid;

  assign owed_paid = owed_q != '0 && !fetch_invalid;

  always_ff @(posedge clk) begin
    if (!rst_n) owed_q <= '0;
    else owed_q <= owed_q + OwedWidth'(invalid_record) - OwedWidth'(owed_paid);
  end

  assign invalid = fetch_invalid || owed_q != '0;
  assign invalid_owed = owed_q != '0;

endmodule
