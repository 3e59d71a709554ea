// Job preparation: the scheduler hands a job to rate recovery and code construction.
interface atl_job_if;
  import atl_pkg::*;

  job_t job;  // stable while either valid is high

  // Separate handshakes, so each unit takes the job when it is free. Each ready comes straight
  // from a flop of its unit and is low in the first cycle after reset. Valid is never raised
  // with the cancel or in that cycle.
  logic rrec_valid;
  logic rrec_ready;
  logic cons_valid;
  logic cons_ready;

  // Rate recovery has filled job.chan_half, one cycle
  logic rrec_done;
  logic rrec_llr_missing;
  llr_sum_t rrec_llr_sum;  // sum of the job's LLR magnitudes
  logic rrec_below_floor;  // PBCH job whose sum is below the slot's floor, not decoded
  logic rrec_busy;

  // Construction entry is ready, one cycle
  logic cons_done;
  logic [CacheIdxWidth-1:0] cons_entry;
  logic cons_busy;

  // Entries held by a prepared or decoding job are never replaced
  logic [CacheEntries-1:0] cons_lock;

  // Drop the preparation under way; no done pulse follows
  logic cancel;

  modport sched(
      output job, rrec_valid, cons_valid, cons_lock, cancel,
      input rrec_ready, cons_ready, rrec_done, rrec_llr_missing, rrec_llr_sum, rrec_below_floor,
      input rrec_busy,
      input cons_done, cons_entry, cons_busy
  );

  modport rrec(
      input job, rrec_valid, cancel,
      output rrec_ready, rrec_done, rrec_llr_missing, rrec_llr_sum, rrec_below_floor, rrec_busy
  );

  modport cons(
      input job, cons_valid, cons_lock, cancel,
      output cons_ready, cons_done, cons_entry, cons_busy
  );
endinterface
