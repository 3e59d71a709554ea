// UCI jobs of both slot contexts: descriptor checks, job state and the UCI candidate.
module atl_sched_uci
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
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
    input logic                                  settled,       // the written map can be read
    input logic                                  pbch_open,
    input logic      [       1:0][StoreCces-1:0] written,

    // UCI descriptors from the fetch, in UCI table order
    input logic      desc_valid,
    input logic      desc_ctx,
    input uci_idx_t  desc_index,
    input logic      desc_err,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved descriptor bits
    input uci_desc_t desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Candidate, taken for preparation or for its record
    output logic    ready,   // checked and waiting
    output logic    fixed,   // no decode, the status below goes to the record
    output status_e status,
    output job_t    job,     // channel half left to the caller
    input  logic    take,
    output logic    open,    // a UCI job of the head slot is still to be dispatched

    output logic invalid  // one cycle per INVALID descriptor
);

  localparam e_t ELimit = e_t'(UciEMax);
  localparam logic [NLog2Width-1:0] NLog2Over = NLog2Width'(UciNMaxLog2);

  // CHECK STAGE
  // The first stage registers K, n_PC and the checks on single fields. The second takes the
  // code size and writes the outcome into the job state.
  logic check_valid_q;
  logic check_ctx_q;
  uci_idx_t check_index_q;
  logic check_err_q;
  cce_t check_first_cce_q;
  e_t check_e_q;
  a_t check_a_q;
  k_t check_k_q;
  logic [1:0] check_pc_q;
  lsize_e check_lsize_q;
  logic check_field_bad_q;  // A out of range, E above 8,192 or CCEs past CCE 127
  logic desc_fits;

  assign desc_fits = uci_cces_fit(desc.first_cce, desc.e);

  always_ff @(posedge clk) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= desc_valid;
  end

  always_ff @(posedge clk) begin
    if (desc_valid) begin
      check_ctx_q <= desc_ctx;
      check_index_q <= desc_index;
      check_err_q <= desc_err;
      check_first_cce_q <= desc.first_cce;
      check_e_q <= desc.e;
      check_a_q <= desc.a;
      check_k_q <= uci_k(desc.a);
      check_pc_q <= uci_pc_count(uci_k(desc.a));
      check_lsize_q <= lsize_of(desc.lsize);
      check_field_bad_q <= desc.a < a_t'(AMin) || desc.a > a_t'(AMax) || desc.e > ELimit ||
          !desc_fits;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the code size is checked here
  rm_param_t check_rm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic check_invalid;
  uci_job_t checked;

  assign check_rm = rm_params_nmax(check_k_q, check_e_q, 1'b1);
  assign check_invalid = check_field_bad_q ||
      15'(check_e_q) < 15'(check_k_q) + 15'(check_pc_q) || check_rm.n_log2 == NLog2Over;

  always_comb begin
    checked.state = CAND_OK;
    if (check_err_q) checked.state = CAND_DESC_ERROR;
    else if (check_invalid) checked.state = CAND_INVALID;
    checked.first_cce = check_first_cce_q;
    checked.e = check_e_q;
    checked.a = check_err_q ? '0 : check_a_q;
    checked.lsize = check_lsize_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) invalid <= 1'b0;
    else invalid <= check_valid_q && !check_err_q && check_invalid;
  end

  // JOB STATE
  // Sixteen jobs per context in flops, each marked once its descriptor is checked. K and the
  // code size are taken again for the candidate, which costs less than keeping them here.
  uci_job_t [CtxNum-1:0][UciNum-1:0] jobs_q;
  logic [CtxNum-1:0][UciNum-1:0] known_q;

  always_ff @(posedge clk) begin
    if (check_valid_q) jobs_q[check_ctx_q][check_index_q] <= checked;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
    end else begin
      if (start) known_q[start_ctx] <= '0;
      if (check_valid_q) known_q[check_ctx_q][check_index_q] <= 1'b1;
    end
  end

  // DISPATCH
  // Jobs leave in UCI table order, each once its descriptor is checked, after the PBCH jobs.
  logic [UciCountWidth-1:0] next_q;
  logic valid_q;
  logic looked_q;  // the written map has been read
  logic next_open;
  logic step;

  assign next_open = next_q != ctx[head].uci_count;
  assign step = busy[head] && !release_slot && !hold && settled && !pbch_open && next_open &&
      known_q[head][uci_idx_t'(next_q)] && !valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || release_slot) begin
      next_q   <= '0;
      valid_q  <= 1'b0;
      looked_q <= 1'b0;
    end else begin
      if (step) begin
        next_q   <= next_q + 1'b1;
        valid_q  <= 1'b1;
        looked_q <= 1'b0;
      end else if (take) begin
        valid_q <= 1'b0;
      end
      if (valid_q) looked_q <= 1'b1;
    end
  end

  assign open = next_open || valid_q;

  // CANDIDATE
  uci_job_t cand_q;
  uci_idx_t index_q;
  logic ctx_q;
  logic half_q;
  logic missing_q;
  k_t k_q;
  rm_param_t rm_q;

  always_ff @(posedge clk) begin
    if (step) begin
      cand_q  <= jobs_q[head][uci_idx_t'(next_q)];
      index_q <= uci_idx_t'(next_q);
      ctx_q   <= head;
      half_q  <= ctx[head].half;
    end
  end

  // The written map is read one cycle after the load, from the registered job.
  always_ff @(posedge clk) begin
    if (valid_q && !looked_q) begin
      missing_q <= (uci_cce_window(cand_q.first_cce, cand_q.e) & ~written[half_q]) != '0;
      k_q <= uci_k(cand_q.a);
      rm_q <= rm_params_nmax(uci_k(cand_q.a), cand_q.e, 1'b1);
    end
  end

  assign ready = valid_q && looked_q;
  assign fixed = cand_q.state != CAND_OK || missing_q || expired;

  always_comb begin
    case (cand_q.state)
      CAND_DESC_ERROR: status = ST_DESC_ERROR;
      CAND_INVALID: status = ST_INVALID;
      default: status = missing_q ? ST_LLR_MISSING : ST_BUDGET;
    endcase
  end

  always_comb begin
    job = '0;
    job.uci = 1'b1;
    job.entry = entry_t'(index_q);
    job.ctx = ctx_q;
    job.half = half_q;
    job.first_cce = cand_q.first_cce;
    job.al = AL_1;
    job.a = cand_q.a;
    job.k = k_q;
    job.e = cand_q.e;
    job.rm = rm_q;
    job.lsize = cand_q.lsize;
  end

endmodule
