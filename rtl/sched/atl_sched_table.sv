// Candidate tables, merging of identical candidates and the dispatch lists.
module atl_sched_table
  import atl_pkg::*;
  import atl_sched_pkg::*;
#(
    parameter int unsigned CAND_MAX = CandMax  // table depth per context
) (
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

    // Dispatch read of the read context, data one cycle after read_en
    input  logic     read_ctx,
    input  entry_t   read_entry,
    output logic     read_ready,  // no entry is written in this cycle
    input  logic     read_en,
    output cand_t    read_data,
    output job_sum_t read_job,    // valid for the first entry of a job, combinational
    output entry_t   read_next,   // entry after read_entry in its list, combinational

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

  localparam int unsigned IndexWidth = $clog2(CAND_MAX);
  localparam int unsigned WordNum = CtxNum * CAND_MAX;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;

  typedef logic [IndexWidth-1:0] index_t;

  // CANDIDATE MACRO
  // Dispatch reads each entry once, so the whole validated entry is written once into a
  // one-port macro. Writes win the port, and dispatch waits for a free cycle.
  logic ram_cs;
  logic [IndexWidth:0] ram_addr;
  cand_t ram_wdata;
  logic [$bits(cand_t)-1:0] ram_rdata;

  assign read_ready = !entry_valid;
  assign ram_cs = entry_valid || read_en;
  assign ram_addr = entry_valid ? {entry_ctx, index_t'(entry)} : {read_ctx, index_t'(read_entry)};
  assign read_data = cand_t'(ram_rdata);

  // The write data is zero outside a write. The gate also lengthens the path from the entry
  // flops, whose clock arrives after the macro's, which otherwise ends within a picosecond of
  // the macro's BC hold limit after routing.
  assign ram_wdata = entry_valid ? entry_data : '0;

  atl_ram_1p #(
      .DEPTH(WordNum),
      .WIDTH($bits(cand_t)),
      .MACRO_DEPTH(MacroDepth),
      .MACRO_WIDTH(MacroWidth)
  ) u_ram (
      .clk(clk),
      .cs(ram_cs),
      .we(entry_valid),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // COMPARE STAGE
  // Every arriving entry is compared with the first entry of every job of its slot. The keys
  // stay in flops for this compare. The entry in the link stage is not yet marked as a job,
  // so it is forwarded.
  logic [CtxNum-1:0][CAND_MAX-1:0] first_q;
  logic [CtxNum-1:0][CAND_MAX-1:0] key_hit;
  logic link_valid_q;
  logic link_ctx_q;
  entry_t link_entry_q;
  logic link_bad_q;
  logic [2:0] link_al_q;
  rnti_mask_t link_mask_q;
  logic [CAND_MAX-1:0] link_hit_q;
  lsize_e link_lsize_q;
  logic link_new_job;
  logic [CAND_MAX-1:0] compare_first;
  logic [CAND_MAX-1:0] compare_hit;
  lsize_e entry_lsize;
  key_t entry_key;

  assign link_new_job = link_valid_q && !link_bad_q && link_hit_q == '0;
  assign entry_key = key_of(entry_data);

  always_comb begin
    compare_first = first_q[entry_ctx];
    if (link_new_job && link_ctx_q == entry_ctx) compare_first[index_t'(link_entry_q)] = 1'b1;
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
      link_bad_q <= entry_data.bad;
      link_al_q <= entry_data.al;
      link_mask_q <= entry_data.rnti_mask;
      link_hit_q <= compare_hit;
      link_lsize_q <= entry_lsize;
    end
  end

  // LINK STAGE
  // A matching entry joins the job found, right behind its first entry. Any other good entry
  // starts a job and is appended to its AL list, and a bad entry to the list of bad entries.
  // The job summary is updated in flops, so merges in consecutive cycles see each other.
  entry_t link_job;
  logic link_append;
  list_t link_list;
  cand_t link_cand;

  always_comb begin
    link_job = '0;
    for (int i = 0; i < CAND_MAX; i++) begin
      if (link_hit_q[i]) link_job |= entry_t'(i);
    end
  end

  always_comb begin
    link_cand = '0;
    link_cand.bad = link_bad_q;
    link_cand.al = link_al_q;
  end

  assign link_append = link_valid_q && (link_bad_q || link_hit_q == '0);
  assign link_list = cand_list(link_cand);

  logic [CtxNum-1:0][ListNum-1:0] filled;
  entry_t [CtxNum-1:0][ListNum-1:0] heads;
  entry_t [CtxNum-1:0][ListNum-1:0] tails;
  entry_t [CtxNum-1:0] next_read;
  job_sum_t [CtxNum-1:0] job_read;
  entry_t [CtxNum-1:0] member_next_read;
  logic [CtxNum-1:0] member_last_read;
  rnti_mask_t [CtxNum-1:0] mask_read;

  for (genvar c = 0; c < CtxNum; c++) begin : g_ctx
    key_t keys_q[CAND_MAX];
    rnti_mask_t masks_q[CAND_MAX];  // own mask of each entry, for the record walk
    entry_t next_q[CAND_MAX];
    job_sum_t jobs_q[CAND_MAX];
    entry_t member_next_q[CAND_MAX];
    logic [CAND_MAX-1:0] member_last_q;
    logic write;
    logic link;
    logic restart;
    index_t link_index;
    index_t job_index;

    assign write = entry_valid && entry_ctx == 1'(c);
    assign link = link_valid_q && link_ctx_q == 1'(c);
    assign restart = start && start_ctx == 1'(c);
    assign link_index = index_t'(link_entry_q);
    assign job_index = index_t'(link_job);

    // Keys and own masks
    always_ff @(posedge clk) begin
      if (write) begin
        keys_q[index_t'(entry)]  <= entry_key;
        masks_q[index_t'(entry)] <= entry_data.rnti_mask;
      end
    end

    for (genvar i = 0; i < CAND_MAX; i++) begin : g_key
      assign key_hit[c][i] = keys_q[i] == entry_key;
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
        if (!link_bad_q) first_q[c][link_index] <= 1'b1;
        filled[c][link_list] <= 1'b1;
        tails[c][link_list]  <= link_entry_q;
        if (!filled[c][link_list]) heads[c][link_list] <= link_entry_q;
      end
    end

    always_ff @(posedge clk) begin
      if (link && link_append && filled[c][link_list])
        next_q[index_t'(tails[c][link_list])] <= link_entry_q;
    end

    // Job summaries and member chains
    always_ff @(posedge clk) begin
      if (link) begin
        if (link_append) begin
          jobs_q[link_index].rnti_mask <= link_mask_q;
          jobs_q[link_index].lsize <= link_lsize_q;
          jobs_q[link_index].starts_at_2 <= link_lsize_q == LSIZE_2;
          member_last_q[link_index] <= 1'b1;
        end else begin
          jobs_q[job_index].rnti_mask <= jobs_q[job_index].rnti_mask | link_mask_q;
          if (link_lsize_q > jobs_q[job_index].lsize) jobs_q[job_index].lsize <= link_lsize_q;
          if (link_lsize_q == LSIZE_2) jobs_q[job_index].starts_at_2 <= 1'b1;
          member_next_q[link_index] <= member_next_q[job_index];
          member_last_q[link_index] <= member_last_q[job_index];
          member_next_q[job_index] <= link_entry_q;
          member_last_q[job_index] <= 1'b0;
        end
      end
    end

    assign mask_read[c] = masks_q[index_t'(member)];
    assign next_read[c] = next_q[index_t'(read_entry)];
    assign job_read[c] = jobs_q[index_t'(read_entry)];
    assign member_next_read[c] = member_next_q[index_t'(member)];
    assign member_last_read[c] = member_last_q[index_t'(member)];
    assign merging[c] = link;
  end

  // READ PORTS
  assign read_job = job_read[read_ctx];
  assign read_next = next_read[read_ctx];
  assign list_filled = filled[read_ctx];
  assign list_head = heads[read_ctx];
  assign list_tail = tails[read_ctx];
  assign member_next = member_next_read[read_ctx];
  assign member_last = member_last_read[read_ctx];
  assign member_mask = mask_read[read_ctx];

endmodule
