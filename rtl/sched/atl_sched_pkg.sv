// Candidate table entry and validation rules of the scheduler.
package atl_sched_pkg;
  import atl_pkg::*;

  // Entry outcome known at fetch time
  typedef enum logic [1:0] {
    CAND_OK         = 2'd0,
    CAND_INVALID    = 2'd1,
    CAND_DESC_ERROR = 2'd2
  } cand_state_e;

  // One table entry, 64 bits, one word of the candidate macro
  typedef struct packed {
    logic bad;  // INVALID or DESC_ERROR
    logic [2:0] al;  // al_e when good, 1 for DESC_ERROR when bad
    logic [CoresetWidth-1:0] coreset;
    cce_t first_cce;
    a_t a;
    cinit_t c_init;
    rnti_mask_t rnti_mask;
    logic [SsWidth-1:0] ss;
  } cand_t;


  // UCI JOBS
  // Outcome of a UCI descriptor known at fetch time, as for a table entry
  typedef struct packed {
    cand_state_e state;
    cce_t first_cce;
    e_t e;
    a_t a;  // zero after a descriptor error
    lsize_e lsize;  // code 0 already taken as L = 8
  } uci_job_t;

  // The job's CCEs end by CCE 127, first_cce + ceil(E / 108) <= 128 with no divider
  function automatic logic uci_cces_fit(cce_t first_cce, e_t e);
    return 15'(e) + 15'(LlrsPerCce) * 15'(first_cce) <= 15'(LlrsPerCce * StoreCces);
  endfunction

  // Store CCEs of a UCI job: CCE m is used when 108m < E
  function automatic logic [StoreCces-1:0] uci_cce_window(cce_t first_cce, e_t e);
    logic [UciCceMax-1:0] cces;
    for (int m = 0; m < UciCceMax; m++) cces[m] = e > e_t'(LlrsPerCce * m);
    return StoreCces'(cces) << first_cce;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the checks read only some fields of their arguments
  // Dispatch lists: bad entries first, then AL 16 down to AL 1
  localparam int unsigned ListNum = 6;
  localparam int unsigned ListWidth = 3;

  typedef logic [ListWidth-1:0] list_t;

  function automatic list_t cand_list(cand_t cand);
    if (cand.bad) return '0;
    return list_t'(5) - list_t'(cand.al);
  endfunction

  // Merge key: CORESET, first CCE, AL, A and c_init
  typedef struct packed {
    logic [CoresetWidth-1:0] coreset;
    cce_t first_cce;
    logic [2:0] al;
    a_t a;
    cinit_t c_init;
  } key_t;

  function automatic key_t key_of(cand_t cand);
    key_t key;
    key.coreset = cand.coreset;
    key.first_cce = cand.first_cce;
    key.al = cand.al;
    key.a = cand.a;
    key.c_init = cand.c_init;
    return key;
  endfunction

  // Job summary kept with the first entry of each job
  typedef struct packed {
    rnti_mask_t rnti_mask;  // union over the entries
    lsize_e lsize;  // largest starting list size over the entries
    logic starts_at_2;  // some entry starts at L = 2
  } job_sum_t;

  function automatic lsize_e lsize_of(lsize_e code);
    return code == LSIZE_8_RSVD ? LSIZE_8 : code;
  endfunction

  // Store CCEs of a candidate, one bit per CCE
  function automatic logic [StoreCces-1:0] cce_window(cce_t store_cce, logic [2:0] al);
    logic [(1 << MaxAlLog2)-1:0] cces;
    for (int i = 0; i < (1 << MaxAlLog2); i++) cces[i] = i < (1 << al);
    return StoreCces'(cces) << store_cce;
  endfunction

  function automatic cand_state_e cand_state(cand_t cand);
    if (!cand.bad) return CAND_OK;
    if (cand.al == 3'd1) return CAND_DESC_ERROR;
    return CAND_INVALID;
  endfunction

  // x mod 3 == 0, from the alternating bit sums because 2^i mod 3 is 1 or 2
  function automatic logic multiple_of_3(logic [7:0] x);
    logic [2:0] even_sum;
    logic [2:0] odd_sum;
    even_sum = 3'(x[0]) + 3'(x[2]) + 3'(x[4]) + 3'(x[6]);
    odd_sum  = 3'(x[1]) + 3'(x[3]) + 3'(x[5]) + 3'(x[7]);
    return even_sum == odd_sum || even_sum == odd_sum + 3'd3 || odd_sum == even_sum + 3'd3;
  endfunction

  // 6 x cce_count is a multiple of bundle x R, for B and R from {2, 3, 6}
  function automatic logic interleaver_fits(logic [7:0] cce_count, logic [2:0] bundle,
                                            logic [2:0] r);
    logic need_2;
    logic need_3;
    logic legal;
    legal = (bundle == 3'd2 || bundle == 3'd3 || bundle == 3'd6) &&
        (r == 3'd2 || r == 3'd3 || r == 3'd6);
    // B x R is 4, 6, 9, 12, 18 or 36, and 6 x n covers one factor 2 and one factor 3 already
    need_2 = bundle == 3'd2 && r == 3'd2 || bundle == 3'd6 && r == 3'd6 ||
        bundle == 3'd2 && r == 3'd6 || bundle == 3'd6 && r == 3'd2;
    need_3 = bundle == 3'd3 && r == 3'd3 || bundle == 3'd6 && r == 3'd6 ||
        bundle == 3'd3 && r == 3'd6 || bundle == 3'd6 && r == 3'd3;
    return legal && (!need_2 || !cce_count[0]) && (!need_3 || multiple_of_3(cce_count));
  endfunction

  // REG bundle size of an interleaved CORESET, 2 or 6 at one symbol, else the duration or 6
  function automatic logic bundle_allowed(logic [1:0] duration, logic [2:0] bundle);
    if (duration == 2'd1) return bundle == 3'd2 || bundle == 3'd6;
    return bundle == 3'(duration) || bundle == 3'd6;
  endfunction

  // A CORESET spans a multiple of six resource blocks in each of its symbols
  function automatic logic cces_fill_symbols(logic [7:0] cce_count, logic [1:0] duration);
    case (duration)
      2'd2: return !cce_count[0];
      2'd3: return multiple_of_3(cce_count);
      default: return 1'b1;
    endcase
  endfunction

  // Descriptor checks against the slot's CORESET geometry
  function automatic logic desc_invalid(desc_t desc, coreset_t geom);
    logic [8:0] k;
    logic [11:0] e;
    logic [8:0] last_cce;
    logic [8:0] store_end;
    logic bad;
    k = 9'(desc.a) + 9'(CrcWidth);
    e = 12'(LlrsPerCce) << desc.al;
    last_cce = 9'(desc.first_cce) + (9'd1 << desc.al);
    store_end = 9'(geom.store_base) + 9'(geom.cce_count);
    bad = !al_valid(desc.al);
    bad |= desc.a < a_t'(AMin) || desc.a > a_t'(AMax);
    bad |= 12'(k) > e;
    bad |= desc.rnti_mask == '0;
    bad |= last_cce > 9'(geom.cce_count);
    bad |= geom.cce_count == '0;
    bad |= store_end > 9'(StoreCces);
    bad |= geom.duration == 2'd0;
    bad |= !cces_fill_symbols(geom.cce_count, geom.duration);
    bad |= geom.interleaved && geom.shift > 9'(ShiftMax);
    bad |= geom.interleaved && !bundle_allowed(geom.duration, geom.bundle);
    bad |= geom.interleaved && !interleaver_fits(geom.cce_count, geom.bundle, geom.r);
    return bad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
