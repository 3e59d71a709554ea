// Decode stage: the scheduler starts the decoder core on a prepared job.
interface atl_dec_if;
  import atl_pkg::*;

  // Start, one cycle while ready; parameters held until done
  logic start;
  logic ready;
  logic [NLog2Width-1:0] n_log2;
  a_t a;
  k_t k;
  lsize_e lsize;
  logic chan_half;
  logic [CacheIdxWidth-1:0] cons_entry;
  rnti_t [RntiNum-1:0] rnti;
  rnti_mask_t rnti_mask;
  logic et_enable;
  logic pbch;  // PBCH CRC rule
  logic uci;  // UCI CRC rule and PC bits

  // Stop at the next operation boundary; done still follows, with result.aborted set
  logic abort;

  // Result, one cycle
  logic done;
  dec_result_t result;

  modport sched(
      output start, n_log2, a, k, lsize, chan_half, cons_entry, rnti, rnti_mask, et_enable, pbch,
      output uci, abort,
      input ready, done, result
  );

  modport core(
      input start, n_log2, a, k, lsize, chan_half, cons_entry, rnti, rnti_mask, et_enable, pbch,
      input uci, abort,
      output ready, done, result
  );
endinterface
