// Preparation stage of the scheduler: rate recovery and construction handshakes of one job.
module atl_sched_prep
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    atl_job_if.sched job,

    // Job from dispatch
    input logic                 load,
    input job_t                 load_job,
    input logic                 load_starts_at_2,
    input logic [StoreCces-1:0] load_cces,         // zero for PBCH and UCI jobs

    // Head slot and the decode stage
    input logic                     expired,
    input logic [    StoreCces-1:0] found,
    input logic                     stopped,
    input logic                     dec_valid,
    input logic [CacheIdxWidth-1:0] dec_cons_entry,

    output logic valid,
    output logic open,   // the job's outcome is not decided yet
    output logic to_dec,

    // Prepared job, held until the decode stage takes it
    output job_t                         prep_job,
    output logic                         starts_at_2,
    output logic     [    StoreCces-1:0] cces,
    output logic     [CacheIdxWidth-1:0] cons_entry,
    output llr_sum_t                     llr_sum,

    // A job that is not decoded asks for its record
    output logic    report_req,
    input  logic    report_take,
    output status_e report_status
);

  job_t prep_job_q;
  logic prep_starts_2_q;
  logic [StoreCces-1:0] prep_cces_q;
  logic prep_valid_q;
  logic rrec_req_q;
  logic rrec_wait_q;
  logic cons_req_q;
  logic cons_wait_q;
  logic prep_missing_q;
  logic prep_budget_q;
  logic prep_skipped_q;
  logic prep_floor_q;  // PBCH job below the LLR magnitude floor
  llr_sum_t prep_llr_sum_q;
  logic prep_reported_q;
  logic prep_cons_have_q;
  logic [CacheIdxWidth-1:0] prep_cons_entry_q;
  logic prep_running;
  logic prep_dead;
  logic prep_turn;
  logic prep_blocked;
  logic prep_skip;
  logic prep_kill;
  logic prep_free;

  // PBCH and UCI jobs never meet the found map or the early stop.
  assign prep_running = rrec_req_q || rrec_wait_q || cons_req_q || cons_wait_q;
  assign prep_dead = prep_missing_q || prep_budget_q || prep_skipped_q || prep_floor_q;
  assign prep_kill = prep_valid_q && !prep_dead && expired;
  assign prep_turn = prep_valid_q && !prep_running && !prep_dead && !expired && !dec_valid;
  assign prep_blocked = !prep_job_q.pbch && !prep_job_q.uci &&
      ((prep_cces_q & found) != '0 || stopped);
  assign prep_skip = prep_turn && prep_blocked;
  assign to_dec = prep_turn && !prep_blocked;
  assign prep_free = prep_valid_q && !prep_running && prep_dead && (prep_reported_q || report_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      rrec_req_q <= 1'b0;
      rrec_wait_q <= 1'b0;
      cons_req_q <= 1'b0;
      cons_wait_q <= 1'b0;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_skipped_q <= 1'b0;
      prep_floor_q <= 1'b0;
      prep_reported_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_cons_entry_q <= '0;
      prep_starts_2_q <= 1'b0;
    end else if (load) begin
      prep_valid_q <= 1'b1;
      rrec_req_q <= 1'b1;
      cons_req_q <= 1'b1;
      prep_missing_q <= 1'b0;
      prep_budget_q <= 1'b0;
      prep_skipped_q <= 1'b0;
      prep_floor_q <= 1'b0;
      prep_reported_q <= 1'b0;
      prep_cons_have_q <= 1'b0;
      prep_starts_2_q <= load_starts_at_2;
    end else if (prep_kill) begin
      // Budget ran out: drop the preparation, the done pulses of this cycle included.
      rrec_req_q <= 1'b0;
      rrec_wait_q <= 1'b0;
      cons_req_q <= 1'b0;
      cons_wait_q <= 1'b0;
      prep_budget_q <= 1'b1;
      prep_cons_have_q <= 1'b0;
    end else begin
      if (rrec_req_q && job.rrec_ready) begin
        rrec_req_q  <= 1'b0;
        rrec_wait_q <= 1'b1;
      end
      if (rrec_wait_q && job.rrec_done) begin
        rrec_wait_q <= 1'b0;
        if (job.rrec_llr_missing) prep_missing_q <= 1'b1;
        else if (job.rrec_below_floor && prep_job_q.pbch) prep_floor_q <= 1'b1;
      end
      if (cons_req_q && job.cons_ready) begin
        cons_req_q  <= 1'b0;
        cons_wait_q <= 1'b1;
      end
      if (cons_wait_q && job.cons_done) begin
        cons_wait_q <= 1'b0;
        prep_cons_have_q <= 1'b1;
        prep_cons_entry_q <= job.cons_entry;
      end
      if (prep_skip) prep_skipped_q <= 1'b1;
      if (report_take) prep_reported_q <= 1'b1;
      if (to_dec || prep_free) begin
        prep_valid_q <= 1'b0;
        prep_cons_have_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      prep_job_q  <= load_job;
      prep_cces_q <= load_cces;
    end
    if (rrec_wait_q && job.rrec_done) prep_llr_sum_q <= job.rrec_llr_sum;
  end

  // RATE RECOVERY AND CONSTRUCTION
  assign job.job = prep_job_q;
  assign job.rrec_valid = rrec_req_q && !prep_kill;
  assign job.cons_valid = cons_req_q && !prep_kill;
  assign job.cancel = prep_kill && prep_running;

  // Construction entries of the prepared and the decoding job
  always_comb begin
    job.cons_lock = '0;
    if (prep_valid_q && prep_cons_have_q) job.cons_lock[prep_cons_entry_q] = 1'b1;
    if (dec_valid) job.cons_lock[dec_cons_entry] = 1'b1;
  end

  // OUTCOME
  always_comb begin
    if (prep_missing_q) report_status = ST_LLR_MISSING;
    else if (prep_budget_q) report_status = ST_BUDGET;
    else if (prep_floor_q) report_status = ST_NOT_FOUND;
    else report_status = ST_SKIPPED;
  end

  assign valid = prep_valid_q;
  assign open = prep_valid_q && !prep_dead;
  assign report_req = prep_valid_q && prep_dead && !prep_reported_q;
  assign prep_job = prep_job_q;
  assign starts_at_2 = prep_starts_2_q;
  assign cces = prep_cces_q;
  assign cons_entry = prep_cons_entry_q;
  assign llr_sum = prep_llr_sum_q;

endmodule
