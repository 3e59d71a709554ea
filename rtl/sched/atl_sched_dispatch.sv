// Table job dispatch: the walk of the dispatch lists and the table candidate.
module atl_sched_dispatch
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head slot
    input coreset_t [CoresetNum-1:0] coreset,
    input logic     [ StoreCces-1:0] written,
    input logic                      walk,          // the table is merged and its turn has come
    input logic                      release_slot,
    input logic                      expired,
    input logic     [ StoreCces-1:0] found,
    input logic                      stopped,
    input logic                      earlier_open,  // an earlier job is still undecided

    // Dispatch lists and the candidate macro of the head slot
    input  logic     [ListNum-1:0] list_filled,
    input  entry_t   [ListNum-1:0] list_head,
    input  entry_t   [ListNum-1:0] list_tail,
    output entry_t                 read_entry,
    input  logic                   read_ready,
    output logic                   read_en,
    input  cand_t                  read_data,
    input  job_sum_t               read_job,
    input  entry_t                 read_next,
    output logic                   read_valid,   // an entry is on its way to the candidate

    // Candidate, taken for preparation or for its record
    output logic cand_valid,
    output cand_t cand,
    output job_sum_t cand_job,
    output logic [StoreCces-1:0] cand_cces,
    output entry_t cand_entry,
    output logic cand_missing,
    output logic cand_blocked,
    output logic cand_fixed,  // no decode, the status below goes to the record
    output status_e cand_status,
    input logic take
);

  // LIST WALK
  // Bad entries first, then AL 16 down to AL 1.
  list_t list_q;
  entry_t list_entry_q;
  logic list_at_head_q;
  logic list_active;
  list_t list_index;
  logic list_last;
  logic step;
  logic read_valid_q;
  entry_t read_entry_q;
  job_sum_t read_job_q;
  logic cand_valid_q;
  cand_t cand_q;
  job_sum_t cand_job_q;
  logic [StoreCces-1:0] cand_cces_q;
  entry_t cand_entry_q;

  assign list_active = list_q < list_t'(ListNum);
  assign list_index = list_active ? list_q : '0;
  assign read_entry = list_at_head_q ? list_head[list_index] : list_entry_q;
  assign list_last = read_entry == list_tail[list_index];

  // An entry is read from the macro only when the candidate register is free in the next cycle.
  assign step = walk && list_active && read_ready && !read_valid_q && (!cand_valid_q || take);
  assign read_en = step && list_filled[list_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      read_entry_q   <= '0;
      cand_valid_q   <= 1'b0;
      cand_entry_q   <= '0;
      list_q         <= '0;
      list_entry_q   <= '0;
      list_at_head_q <= 1'b1;
    end else begin
      read_valid_q <= read_en;
      if (read_en) read_entry_q <= read_entry;

      if (read_valid_q) begin
        cand_valid_q <= 1'b1;
        cand_entry_q <= read_entry_q;
      end else if (take) begin
        cand_valid_q <= 1'b0;
      end

      if (step) begin
        if (!read_en || list_last) begin
          list_q <= list_q + 1'b1;
          list_at_head_q <= 1'b1;
        end else begin
          list_entry_q   <= read_next;
          list_at_head_q <= 1'b0;
        end
      end

      if (release_slot) begin
        list_q <= '0;
        list_at_head_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) read_job_q <= read_job;
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      cand_q <= read_data;
      cand_job_q <= read_job_q;
      cand_cces_q <= cce_window(
          coreset[read_data.coreset].store_base + read_data.first_cce, read_data.al
      );
    end
  end

  // CANDIDATE OUTCOME
  // A job overlapping the found map, or meeting a stopped slot, is skipped only when every
  // earlier job is decided, because an earlier job may still turn into a budget stop.
  assign cand_missing = (cand_cces_q & ~written) != '0;
  assign cand_blocked = (cand_cces_q & found) != '0 || stopped;

  always_comb begin
    cand_fixed  = 1'b1;
    cand_status = ST_SKIPPED;
    case (cand_state(
        cand_q
    ))
      CAND_INVALID: cand_status = ST_INVALID;
      CAND_DESC_ERROR: cand_status = ST_DESC_ERROR;
      default: begin
        if (cand_missing) cand_status = ST_LLR_MISSING;
        else if (expired) cand_status = ST_BUDGET;
        else if (cand_blocked) cand_fixed = !earlier_open;
        else cand_fixed = 1'b0;
      end
    endcase
  end

  assign read_valid = read_valid_q;
  assign cand_valid = cand_valid_q;
  assign cand = cand_q;
  assign cand_job = cand_job_q;
  assign cand_cces = cand_cces_q;
  assign cand_entry = cand_entry_q;

endmodule
