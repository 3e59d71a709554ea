// Candidate tables, merging of identical candidates and the dispatch lists.
module atl_sched_table
  import atl_pkg::*;
  import atl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_ctx_t [CtxNum-1:0] ctx,
    input logic                   start,
    input logic                   start_ctx,

    // Validated entries in table order
    input logic   entry_valid,
    input logic   entry_ctx,
    input entry_t entry,
    input cand_t  entry_data,

    // Dispatch read of the read context, combinational
    input  logic     read_ctx,
    input  entry_t   read_entry,
    output cand_t    read_data,
    output job_sum_t read_job,    // valid for the first entry of a job
    output entry_t   read_next,   // entry after read_entry in its list

    // Dispatch lists of the read context
    output logic   [ListNum-1:0] list_filled,
    output entry_t [ListNum-1:0] list_head,
    output entry_t [ListNum-1:0] list_tail,

    // Entries of a job in the read context, from its first entry on
    input  entry_t     member,
    output entry_t     member_next,
    output logic       member_last,
    output rnti_mask_t member_mask,

    output logic [CtxNum-1:0] merging  // an entry of the context is still in the merge stage
);

  // COMPARE STAGE
  // Every arriving entry is compared with the first entry of every job of its slot. The entry
  // in the link stage is not yet marked as a job, so it is forwarded.
  logic [CtxNum-1:0][CandMax-1:0] first_q;
  logic [CtxNum-1:0][CandMax-1:0] key_hit;
  logic link_valid_q;
  logic link_ctx_q;
  entry_t link_entry_q;
  cand_t link_data_q;
  logic [CandMax-1:0] link_hit_q;
  lsize_e link_lsize_q;
  logic link_new_job;
  logic [CandMax-1:0] compare_first;
  logic [CandMax-1:0] compare_hit;
  lsize_e entry_lsize;

  assign link_new_job = link_valid_q && !link_data_q.bad && link_hit_q == '0;

  always_comb begin
    compare_first = first_q[entry_ctx];
    if (link_new_job && link_ctx_q == entry_ctx) compare_first[link_entry_q] = 1'b1;
  end

  assign compare_hit = compare_first & key_hit[entry_ctx];

  assign entry_lsize = lsize_of(ctx[entry_ctx].ss_lsize[entry_data.ss]);

  always_ff @(posedge clk) begin
    if (!rst_n) link_valid_q <= 1'b0;
    else link_valid_q <= entry_valid;
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      link_ctx_q <= entry_ctx;
      link_entry_q <= entry;
      link_data_q <= entry_data;
      link_hit_q <= compare_hit;
      link_lsize_q <= entry_lsize;
    end
  end

  // LINK STAGE
  // A matching entry joins the job found, right behind its first entry. Any other good entry
  // starts a job and is appended to its AL list, and a bad entry to the list of bad entries.
  entry_t link_job;
  logic link_append;
  list_t link_list;

  always_comb begin
    link_job = '0;
    for (int i = 0; i < CandMax; i++) begin
      if (link_hit_q[i]) link_job |= entry_t'(i);
    end
  end

  assign link_append = link_valid_q && (link_data_q.bad || link_hit_q == '0);
  assign link_list = cand_list(link_data_q);

  logic [CtxNum-1:0][ListNum-1:0] filled;
  entry_t [CtxNum-1:0][ListNum-1:0] heads;
  entry_t [CtxNum-1:0][ListNum-1:0] tails;
  entry_t [CtxNum-1:0] next_read;
  job_sum_t [CtxNum-1:0] job_read;
  entry_t [CtxNum-1:0] member_next_read;
  logic [CtxNum-1:0] member_last_read;

  cand_t [CtxNum-1:0] table_read;
  rnti_mask_t [CtxNum-1:0] mask_read;

  // One table per context keeps each at 4,096 bits, the largest that may stay in flops.
  for (genvar c = 0; c < CtxNum; c++) begin : g_ctx
    cand_t entries_q[CandMax];
    entry_t next_q[CandMax];
    job_sum_t jobs_q[CandMax];
    entry_t member_next_q[CandMax];
    logic [CandMax-1:0] member_last_q;
    logic write;
    logic link;
    logic restart;

    assign write = entry_valid && entry_ctx == 1'(c);
    assign link = link_valid_q && link_ctx_q == 1'(c);
    assign restart = start && start_ctx == 1'(c);

    // Table and key compare
    always_ff @(posedge clk) begin
      if (write) entries_q[entry] <= entry_data;
    end

    for (genvar i = 0; i < CandMax; i++) begin : g_key
      assign key_hit[c][i] = same_key(entries_q[i], entry_data);
    end

    // Lists and job marks
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_q[c] <= '0;
        filled[c] <= '0;
        heads[c] <= '0;
        tails[c] <= '0;
      end else if (restart) begin
        first_q[c] <= '0;
        filled[c]  <= '0;
      end else if (link && link_append) begin
        if (!link_data_q.bad) first_q[c][link_entry_q] <= 1'b1;
        filled[c][link_list] <= 1'b1;
        tails[c][link_list]  <= link_entry_q;
        if (!filled[c][link_list]) heads[c][link_list] <= link_entry_q;
      end
    end

    always_ff @(posedge clk) begin
      if (link && link_append && filled[c][link_list]) next_q[tails[c][link_list]] <= link_entry_q;
    end

    // Job summaries and member chains
    always_ff @(posedge clk) begin
      if (link) begin
        if (link_append) begin
          jobs_q[link_entry_q].rnti_mask <= link_data_q.rnti_mask;
          jobs_q[link_entry_q].lsize <= link_lsize_q;
          jobs_q[link_entry_q].starts_at_2 <= link_lsize_q == LSIZE_2;
          member_last_q[link_entry_q] <= 1'b1;
        end else begin
          jobs_q[link_job].rnti_mask <= jobs_q[link_job].rnti_mask | link_data_q.rnti_mask;
          if (link_lsize_q > jobs_q[link_job].lsize) jobs_q[link_job].lsize <= link_lsize_q;
          if (link_lsize_q == LSIZE_2) jobs_q[link_job].starts_at_2 <= 1'b1;
          member_next_q[link_entry_q] <= member_next_q[link_job];
          member_last_q[link_entry_q] <= member_last_q[link_job];
          member_next_q[link_job] <= link_entry_q;
          member_last_q[link_job] <= 1'b0;
        end
      end
    end

    assign table_read[c] = entries_q[read_entry];
    assign mask_read[c] = entries_q[member].rnti_mask;
    assign next_read[c] = next_q[read_entry];
    assign job_read[c] = jobs_q[read_entry];
    assign member_next_read[c] = member_next_q[member];
    assign member_last_read[c] = member_last_q[member];
    assign merging[c] = link;
  end

  // READ PORTS
  assign read_data = table_read[read_ctx];
  assign read_job = job_read[read_ctx];
  assign read_next = next_read[read_ctx];
  assign list_filled = filled[read_ctx];
  assign list_head = heads[read_ctx];
  assign list_tail = tails[read_ctx];
  assign member_next = member_next_read[read_ctx];
  assign member_last = member_last_read[read_ctx];
  assign member_mask = mask_read[read_ctx];

endmodule
