Design review
=============

The architecture was reviewed before design work, independently of the design and from the
requirements and the plan alone. A second review of the plan followed. Each row below is a
fault that the review showed with a concrete case, the fix we made, and the test or run that
covers it. The rule is in the interface specification and the case is in the
verification notes.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An interleaved or multi-symbol CORESET spreads a candidate's bits over its CCEs in
       frequency-first order, so reading CCEs in index order loses the DCI.
     - high
     - The store keeps one REG per word, the CORESET geometry is in the slot registers and
       rate recovery rebuilds the order of 3GPP TS 38.211 section 7.3.2.5.
     - ``make test-rrec`` (every geometry), ``make test-model`` (mapping example),
       ``make test-top-bitexact`` (interleaved and multi-symbol CORESETs)
   * - R2
     - A job dispatched before a later descriptor merges into it misses that entry's RNTI.
     - high
     - The slot's first job leaves only after the last descriptor beat has passed the merge
       stage.
     - ``make test-sched`` (copy behind entry 40 of 48), ``make test-top-multi`` (a copy in
       entry 63 holds the only matching RNTI), ``a_dispatch_merged`` in the scheduler checker
   * - R3
     - One DCI counted twice toward the early stop (AL 8 copy of an AL 16 DCI, or a merged
       candidate), and a slot with all expected counts zero stopped at once.
     - high
     - One count per job for the winning RNTI, a found map, no stop unless some expected
       count is nonzero.
     - ``make test-sched`` (early stop with merged copies, zero counts),
       ``make test-top-multi`` (AL 8 copy of an AL 16 DCI and a merged candidate with two and
       three expected, and with none)
   * - R4
     - A Q-channel accept invalidates the construction entry of the prepared job.
     - high
     - Nothing new is prepared after the request, and the drain decodes both the running and
       the prepared job before acceptance.
     - ``make test-sched`` (hold with one job decoding and one prepared),
       ``make test-pwr``, ``make test-top-qchannel`` (request during a decode)
   * - R5
     - Escalation depended on whether early termination was on.
     - high
     - The escalation metric is captured at the first CRC check that fails on every live
       path, in both modes, as the growth of the best metric since the last passing check
       (row E1). A not-found record carries that metric.
     - ``make test-core`` (early termination on and off), ``make test-model``
   * - R6
     - Two slot contexts sealing one LLR half let the stream write a half being decoded.
     - medium
     - A start that names a sealed half is refused, counted and raised as a cause.
     - ``make test-regs``, ``make test-llrbuf``, ``make test-top-errors``
   * - R7
     - Merging to the largest list size removed the escalation of an L = 2 entry.
     - medium
     - A failed job escalates when any of its entries starts at L = 2.
     - ``make test-sched`` (L = 4 job escalated for its L = 2 entry), ``make test-top-multi``
       (merged L = 4 and L = 2 entries, found only at L = 8)
   * - R8
     - A fork with seven compare-exchange stages takes nine cycles and breaks the latency
       budget.
     - high
     - The first stage needs no comparator and each later pair of stages is one cycle on
       groups of four keys, so a fork takes at most five cycles at L = 8.
     - ``make test-path`` (forks of 3, 4 and 5 cycles at L = 2, 4 and 8, also for the flip
       steps of fast nodes). ``make synth synth-report SYN_TOP=atl_path_syn
       SYN_PARAMS="L_MAX=8 N_MAX=512"``: +661.6 ps register to register at the slow corner.
   * - R9
     - Without fast nodes the single-candidate latency target is out of reach.
     - medium
     - Rate-0, rate-1, repetition and SPC nodes of up to 16 leaves are decoded as units, with
       each flip step on the existing selection network. The N = 512, K = 164, L = 8 decode
       takes 1,189 cycles (119 forks at six cycles from step to step), down from about 2,560.
     - ``make test-latency-target`` (1,337 cycles from descriptor fetch to result),
       ``make test-core``
   * - R10
     - The energy target depends on the starting list size.
     - medium
     - The energy conditions are fixed (empty candidates start at L = 2, a full decode is L = 8
       without early termination, one set of thresholds for both figures). Path enables
       follow the live list members. Each AL has its own threshold, the 40th percentile of the
       model's noise-only L = 2 escalation metrics of that AL (rows E1 and E7).
     - ``make energy`` passes on both figures. Noise-only over all ALs, 41.75% at the top
       level and 39.43% in the model (target 50%). Escalation on 0, 0 and 0 of 1,000
       codewords at the three points at the top level, and 0, 5 and 34 of 20,000 in the
       model (target 10%).
   * - R11
     - The decoder core exceeds the layout size even unit by unit.
     - medium
     - ``L_MAX`` and ``N_MAX`` are elaboration parameters. The full size is synthesized and
       the layout runs at a reduced ``L_MAX``.
     - ``make lint`` (both builds), ``make test-core-small`` (the core at L_MAX = 4,
       N_MAX = 256, run by hand and not part of ``make test``). ``make gate-synth`` at full
       size: 663,465 cells. ``atl_sc`` is 38,190 cells at L_MAX = 2, N_MAX = 128, the size of
       its layout run.
   * - P1
     - py3gpp encodes and rate-matches correctly only for N = 512 with repetition, has no DCI
       function and decodes with plain SC.
     - medium
     - py3gpp supplies the tables, CRC, Gold sequence and the AL 8 and 16 stimulus. The model
       package has its own 38.212 encoder for AL 1, 2 and 4 and its own floating-point CA-SCL
       peer.
     - ``make test-model`` (encoder cross-check at AL 8 and 16)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An AL 8 DCI also decodes at AL 16, and marking all sixteen CCEs found skips a real DCI
       in the upper eight.
     - high
     - A found AL 16 job marks only its first eight CCEs.
     - ``make test-sched`` (AL 8 on CCEs 8 to 15 decoded, on CCEs 0 to 7 skipped),
       ``make test-top-multi`` (AL 4 DCI on CCEs 12 to 15 found after the AL 16 job),
       ``a_mark_eight_at_most``
   * - S2
     - At AL 16 with strong LLRs every metric saturates at 4095 and the list degenerates.
     - high
     - Metrics are normalized after every leaf (frozen leaves subtract the smallest penalty,
       forks the smallest survivor metric) and the amount taken out is kept in a 16-bit
       offset.
     - ``make test-path``, ``make test-core`` (metrics at 4095), ``make test-model`` (the
       review's AL 16 case decodes the same with and without the 12-bit ceiling)
   * - S3
     - The REG order inside an interleaved CCE packet could be read two ways.
     - high
     - The specification gives the order by formula with a worked example.
     - ``make test-model`` (example), ``make test-rrec``
   * - S4
     - A slot could end, and its half reopen, while rate recovery still read it for a
       cancelled job.
     - high
     - A slot ends only when no preparation for it is running, and a budget stop cancels
       the preparation. An early stop on the expected DCI counts lets a running preparation
       finish and reports its job ``SKIPPED``.
     - ``make test-sched`` (``case_cancel_release``: budget stops while a preparation runs,
       with the decoder idle or aborted and the preparation's busy held up to 60 cycles)
   * - S5
     - ``qreq_n`` was treated as synchronous to the clock it stops.
     - medium
     - ``qreq_n`` passes a two-flop synchronizer, the Q-channel outputs come from flops and
       the port is a false path in the constraints.
     - ``make test-pwr`` (requests at random phases), ``make test-top-qchannel``

PBCH review
-----------

PBCH decoding changed the architecture, so the PBCH plan got the same independent review, of
the requirements and the whole plan. The standard's facts in
the plan (K = 56, E = 864, N = 512 with repetition, the pattern G, the excluded positions,
M and the offset 864v) were checked against py3gpp.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PB1
     - A descriptor kind field for PBCH breaks release 1.0 tables. A driver may leave stale
       data in reserved descriptor bits, so a common search-space descriptor with a stale
       kind bit would decode as a PBCH and lose the SI-RNTI DCI that release 1.0 finds.
     - high
     - PBCH jobs are programmed in next-slot registers, and the descriptor format is
       unchanged.
     - ``make test-top-pbchcases`` (release 1.0 tables with random data in every reserved
       descriptor bit and PBCH jobs disabled, every record equal to the model)
   * - PB2
     - PBCH entries take table capacity. An SS/PBCH slot with 64 PDCCH candidates needs 65
       entries, so one candidate gets no record, and a PBCH in a slot of its own holds off the
       next slot's stream.
     - medium
     - Up to two PBCH jobs per slot from registers, with records at the result address plus
       32 x (64 + p).
     - ``make test-top-slot64-pbch`` (64 candidates and both PBCH jobs, every record equal to
       the model, with the slot's cycle figure)
   * - PB3
     - All-zero LLRs report a found MIB. 864 zero LLRs decode to the all-zero word at metric
       0, whose PBCH CRC is zero, so the job reports ``FOUND`` like a clean PBCH.
     - medium
     - Rate recovery sums the LLR magnitudes, the record carries the sum, and a PBCH job
       whose sum is below ``NS_PBCH_FLOOR`` (reset 864) is not decoded and reports
       ``NOT_FOUND``.
     - ``make test-top-pbchcases`` (all-zero, near-zero and all-saturated inputs, floor at
       reset and programmed), ``make test-rrec``, ``make test-model``
   * - PB4
     - No unit produced the payload scrambling bits. Rate recovery jumps straight to
       c(864v), so for v above 0 it never produces c(0) to c(115), and the plan's window of
       119 bits was also too long.
     - low
     - ``atl_out`` maps N_ID^cell to c(0) to c(115) through a constant GF(2) map.
     - ``make test-top-pbchcases`` (every v against every value of the two SFN bits at both
       ``L_max`` classes), ``make test-out``
   * - PB5
     - The status word did not mark a PBCH. A found PBCH pushed the same word as a DCI found
       for RNTI index 0, so a driver counting DCIs from the FIFO miscounts.
     - low
     - A PBCH bit in the status word (bit 13), as in the record.
     - ``make test-top-pbchcases`` (a found PBCH and a found DCI for RNTI index 0, status
       words checked against the model), ``make test-regs``

UCI review
----------

UCI decoding changed the architecture again, so its plan got the same independent review, of
the requirements and the plan with its uplink control section.
Row U7 was not found by the review. The accuracy run of the bit-exact model found it after
the plan's datapath was built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - The plan had repetition only at N = 256 and 512. K = 18 with E = 33 gives N = 32 with
       one repeated LLR, K = 31 with E = 70 gives N = 64 and K = 40 with E = 140 gives N = 128,
       and 1,004 valid pairs below N = 256 repeat.
     - high
     - Repetition combining at every N from 32 to 512, in the RTL and in the model's encoder.
     - ``make test-top-ucicases`` (slots ``u1_edges``, ``u1_largest_n256`` and
       ``u1_largest_n512``), ``make test-rrec``, ``make test-model``
   * - U2
     - K = 18 with E = 18 to 20 passes "E at least K", but K + 3 positions cannot be placed in
       E free positions, so the construction has no threshold and the decoder hangs or decodes
       garbage.
     - medium
     - A UCI job with E below K + n_PC reports ``INVALID``.
     - ``make test-top-ucicases`` (slots ``u2_k18``, ``u2_k25`` and ``u2_k31``),
       ``make test-sched``
   * - U3
     - At N = 256 and E = 8,192 a position gets 32 terms, and the tiles deliver them out of e
       order, so sequential adds saturating at +-127 give another value than the model's
       (terms of -31, -31 and thirty of +31 give 96 in tile order against 65 in e order).
     - medium
     - The channel memory accumulates without saturation in 11 bits and the value is reduced
       only when the decoder reads it, so DCI and PBCH results are unchanged.
     - ``make test-top-ucicases`` (slots ``u3_n256`` and ``u3_n512``), ``make test-rrec``
   * - U4
     - A UCI count of 17 fetched 16 jobs, but the slot waited for a record of job 16.
     - low
     - The count is clamped to 16 in the slot context, with ``TABLE_OVERRUN``.
     - ``make test-top-ucicases`` (slots ``u4_count17``, ``u4_count255`` and
       ``u4_both_truncated``), ``make test-regs``
   * - U5
     - 64 entries, two PBCH jobs and 16 UCI jobs push 82 words into a 64-word status FIFO,
       which release 1.0 software drains once per slot.
     - low
     - The FIFO holds 128 words.
     - ``make test-top-ucicases`` (slot ``u5_full``), ``make test-out``
   * - U6
     - py3gpp's construction ignores puncturing and shortening, so its ``nrPolarEncode`` is a
       valid cross-check only at N = 512 with E at least 512.
     - low
     - The cross-check is limited to those cases, and the model's own encoder is checked
       against a scalar reference written from 3GPP TS 38.212 elsewhere.
     - ``make test-model`` (the UCI encoder tests name the cases compared with py3gpp)
   * - U7
     - With the repetition sum only clamped to +-127, A = 40 with E = 2,000 lost to
       saturation in the decoder's 8-bit ``g``, because about four large LLRs are summed per
       position. The bit-exact model gave BLER 8.78e-2 where the floating-point peer gives
       1e-2.
     - high
     - A UCI repetition sum is rounded by ``ceil(log2(ceil(E / N)))`` bits when the decoder
       reads it, which keeps every channel LLR within +-31.
     - ``make accuracy-uci`` (outside CI), ``make test-rrec``, ``make test-model``

Code review
-----------

The built escalation rule was reviewed against the energy figures. An independent review
then read the changed rule in the specification and worked cases through the model (rows E6
to E12). Row E5 comes from the review of the memory changes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - With the best live metric at the first failing check as the measure, an empty
       candidate fails early with a small metric. The only threshold that met both energy
       figures was 1, at which no codeword of 1,000 escalated at any BLER 1e-3 point.
     - high
     - The escalation metric is the growth of the best metric since the last passing CRC
       check, with the refusals of E3 and E4. The threshold is the 40th percentile of the
       model's noise-only L = 2 escalation metrics, taken per AL (row E7).
     - ``make energy``: noise-only 41.75% over all ALs (target 50%) with 328 of 1,000
       escalated, and escalation on 0, 0 and 0 of 1,000 codewords at the three points
       (target 10%). In the model, escalation fires on none of the 19 AL 1 failures that
       L = 8 decodes, on 5 of 33 at AL 4 and on 34 of 49 at AL 8, so the rule still misses
       most failures at two of the three points. ``make energy-distributions`` gives shares
       of 0.000, 0.225 and 0.640 on its own 25, 40 and 75 such failures.
   * - E2
     - A bound that grows per leaf is almost a fixed threshold at N = 512, because every
       capture lies between about leaf 415 and 511.
     - high
     - The measure was chosen from the model's distributions of capture point and metric. A
       bound per leaf, information bit or CRC check, and the metric relative to the channel
       LLR magnitude sum, were compared with the growth. None reaches most AL 4 failures.
     - ``make energy-distributions`` (the tables in the design notes, section Escalation)
   * - E3
     - A DCI for another RNTI of the same size passes the eight unmasked CRC bits at L = 2,
       fails on the first masked bit and escalates, and fails again at L = 8.
     - medium
     - When the best path at the first failing check still has its flag set, the escalation
       metric is 65535 and the job never escalates. In the distributions taken at the
       earlier single threshold, 99.8% of the other-RNTI DCIs at AL 4 and AL 8 were refused,
       and 98.8% at AL 1.
     - ``make test-crc`` (RNTI-only failures), ``make test-model``, ``make test-energy`` and
       ``make energy`` (other-RNTI slots, every decode count against the model).
       ``make energy-distributions``: 0.000, 0.001 and 0.004 of the other-RNTI DCIs
       escalate at A = 40 AL 1, A = 40 AL 4 and A = 100 AL 8.
   * - E4
     - A metric saturated at its maximum compares below a large bound.
     - medium
     - A saturated best metric gives 65535 and never escalates. The growth has no bound to
       pass the maximum, and at N = 512 a decode adds at most 127 per leaf, so all-saturated
       noise reaches best metrics of 3,600 to 6,100 and escalates through the growth rule.
     - ``make test-crc`` (saturated offsets), ``make test-energy`` and ``make energy``
       (all-saturated AL 16 slots, every decode count against the model).
       ``make energy-distributions``: 0.260 of the all-saturated AL 16 failures escalate,
       against 0.375 for AL 16 noise.
   * - E5
     - Entries 2, 3 and 4 are copies of one common search-space candidate and merge into
       entry 2. With the job summary in a one-port macro, entry 3 reads entry 2's word in one
       cycle and writes it two cycles later, entry 4 reads the stale word in between and
       writes it back, and entry 3's RNTI leaves the job mask.
     - high
     - The fields that a merge changes (the union of the RNTI masks, the list size and the
       L = 2 flag) and the member chains stay in flops, one copy per slot context, and are
       updated in the cycle they are read. The macro holds only the validated entries, each
       written once.
     - ``make test-sched`` (runs of three, four and five copies in consecutive descriptor
       beats from a memory without wait states, two of them across a burst boundary, and
       two interleaved jobs, with job masks and records checked against the model)
   * - E6
     - When the first CRC check already fails, the check metric is still 0 and the escalation
       metric is the whole accumulated metric (median 497 at AL 4 and 661 at AL 8). This
       holds for 19% of the AL 4 and 10% of the AL 8 failures that L = 8 decodes, and they
       can never escalate at a threshold that meets the noise figure.
     - medium
     - None yet. A reference other than 0 for the first check, such as the best metric at the
       last information leaf before it, is the proposed fix.
     - Not covered. Listed in the known issues.
   * - E7
     - One threshold serves every AL. At threshold 7, 82.5% of AL 1 noise-only candidates
       escalate, and a slot of AL 1 empty candidates spends 0.678 of a full decode (0.502 at
       AL 2). The 0.473 figure meets 0.50 only over the mix of ALs in the energy slots.
     - medium
     - Each AL has its own threshold (``NS_ESC_THRESHOLD[a]``), the 40th percentile of the
       model's L = 2 escalation metrics of that AL's noise: 0, 6, 14, 25 and 47 for AL 1 to
       16. More than 40% of the AL 1 noise metrics are 0, so AL 1 never escalates. The
       requirements set the noise figure over all ALs only, and ``make energy`` checks that
       figure and prints the figure of each AL as information.
     - ``make test-pwr`` (the job's AL against thresholds on the other ALs that reverse the
       outcome), ``make test-regs``, ``make test-top-registers``. ``make energy`` passes on
       the figure over all ALs, 41.75% at the top level and 39.43% in the model (target
       50%). Per AL, as information, the top level gives 8.3%, 48.0%, 53.0%, 49.8% and
       49.7% for AL 1 to 16 (200 candidates each) and the model 7.2%, 43.5%, 49.4%, 50.6%
       and 46.5%. AL 4 alone at the top level and AL 8 alone in the model are still above
       50%. A slot of empty candidates of one of those ALs can therefore spend more than half
       of a full decode, and that part of the row stays open. ``make energy-distributions``
       gives escalated shares of 0.000, 0.412, 0.438, 0.383 and 0.375 of the failed L = 2
       noise decodes for AL 1 to 16.
   * - E8
     - A candidate of another DCI size on the CCEs of a real DCI (an A = 44 entry over an
       A = 40 AL 4 DCI at the BLER 1e-3 point) fails, escalates in 48% of cases and fails
       again at L = 8. With A = 41 it escalates in 53%, at AL 1 in 89%.
     - medium
     - None yet. Running the escalated decodes after the first pass of the same AL and
       skipping those that overlap the found map is the proposed fix.
     - Not covered. Listed in the known issues.
   * - E9
     - A budget stop during the L = 8 second decode leaves the record's escalated flag,
       metric and cycle count and the ``CNT_ESCALATED`` count unspecified.
     - medium
     - The escalation decision ignores the budget. A job stopped in its second decode, or
       before that decode starts, reports ``BUDGET`` with list size 8, the escalated flag,
       metric zero and the cycles from its first decode start to the stop, and
       ``CNT_ESCALATED`` counts it. A stop in the first decode gives that decode's list size
       and no flag.
     - ``make test-top-budget`` (budgets ending 2%, 50% and 95% into the second decode of an
       escalated AL 2 job, and a sweep that stops it in the first decode and between the
       decodes, records from the model), ``make test-model``
   * - E10
     - A job whose entries start at L = 2 and L = 4 runs at L = 4 and escalates (row R7)
       against a threshold derived from L = 2 metrics. On noise such jobs escalate in 27%
       (AL 16) to 90% (AL 1) of cases and spend 0.61 to 0.91 of a full decode.
     - low
     - Jobs that start at L = 4 have their own threshold per AL in ``[31:16]`` of
       ``NS_ESC_THRESHOLD[a]``, the 40th percentile of the model's L = 4 escalation metrics of
       that AL's noise: 0, 3, 6, 10 and 25 for AL 1 to 16. On noise such jobs now escalate in
       0% (AL 1) and 39% to 42% (AL 2 to 16) of cases and spend 0.25 and 0.64 to 0.75 of a full
       decode in path-leaves. No target applies to them.
     - ``make test-pwr`` (list size and AL against thresholds that reverse the outcome),
       ``make test-sched`` (``case_threshold_by_lsize``: fields that differ by list size and
       reverse the outcome, three escalations and three refusals on each), ``make test-model``,
       ``make test-top-multi`` (merged jobs at random thresholds). Figures from the model
       steps of ``make energy``; the top-level energy slots never start at L = 4.
   * - E11
     - The refusal of a saturated metric never fires in a real decode, because a leaf adds
       at most 127 and a decode at N = 512 at most 65,024.
     - low
     - Kept as a guard. All-saturated noise escalates through the growth rule like other
       noise.
     - ``make test-crc`` forces saturated offsets, ``make energy`` runs all-saturated AL 16
       slots against the model
   * - E12
     - The verification notes and the README still described the old rule and its
       threshold of 1.
     - low
     - Both now describe the growth rule and the thresholds per AL from
       ``make energy-threshold``.
     - Read against the derived threshold file
   * - E13
     - A CORESET of duration 0, or an interleaved one whose bundle size the duration does not
       allow (B = 3 at durations 1 and 2, B = 2 at duration 3), passed descriptor validation
       and reached rate recovery, whose assertions forbid it. The model accepted it too.
     - high
     - The scheduler checks every geometry rule of the specification in the cycle of the
       interleaver check, so every entry on such a CORESET reports ``INVALID``. The model
       applies the same rules. The interface specification (section Descriptors) now also
       makes a CORESET invalid when its CCE count is not a multiple of its duration, and an
       interleaved CORESET invalid when its shift index is above 274. The scheduler and the
       model reject both.
     - ``make test-sched`` (48 CORESETs, each rule with a passing neighbour),
       ``make test-model``, ``make test-top-multi`` (a slot with CORESETs of duration 0 and
       of a forbidden bundle size among good ones, and two slots with CORESETs that break the
       CCE count or the shift rule beside valid ones). The cases of the two new rules fail on the tree
       before the change.

Timing constraints
------------------

The unit layouts and the per-unit synthesis reports were checked against the port budgets
of the SDC. The rows below are the faults they showed in the constraints.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A port with logic on the other side took 40% of the period at both ends, so two units
       that each met their budgets could need 120% of the period on one net between them.
     - high
     - A net between units with logic at both ends takes half the period at each end, or a
       split that the SDC writes as the sender's share and the rest of the period at every
       receiver. Ports of the block keep 40%. Every unit of the layout plan meets these
       budgets in synthesis, the worst by +41.9 ps (``atl_sched``).
     - ``make synth-report`` for every unit of the layout plan and at full size,
       ``make pnr-unit``
   * - T2
     - The minimum input delay stood for the driving flop's clock-to-output delay alone,
       while the capturing flop's clock arrived after the unit's own tree, so hold repair
       reached the flow's buffer limit and stopped the ``atl_out`` and ``atl_llrbuf`` layouts
       in clock tree synthesis.
     - high
     - Port delays are referred to virtual clocks whose latencies are the smallest and
       largest clock insertion delays measured in the unit layouts. The hold of a net is
       checked at its receiver. The early latency is a fast-corner figure that OpenSTA also
       applies at the slow corner, where every unit's own tree is at least 52.5 ps later, so
       timing repair may insert as many buffers as the unit has instances. Superseded by row
       T4.
     - ``make pnr-unit SYN_TOP=atl_out_syn`` and ``SYN_TOP=atl_llrbuf_syn`` get through clock
       tree synthesis with hold repaired (5,200 and 4,801 hold buffers). Neither has been
       routed under this SDC yet.
   * - T3
     - The SC controller's ``chan_en`` took the flop share, although it is the enable of
       every rate recovery output register and fans out to their hold muxes. The two ends of
       that net added up to 60% of the period.
     - medium
     - ``chan_en`` is split, 40% outside the SC controller and 60% outside rate recovery.
       The SDC now says that a hold mux or reset gate in front of a single flop counts as
       part of the flop, and that an enable of a register bank does not.
     - ``make pnr-unit SYN_TOP=atl_rrec_syn SYN_PARAMS=N_MAX=128`` under the reference-pin
       SDC got through global routing at +2.4 ps WC setup and was stopped in detailed routing
       to free memory, so the split has not been routed to the end.
   * - T4
     - Port delays referred to virtual clocks with measured insertion delays took one source
       latency for both corners, so the slow-corner hold check of every flop fed from a port
       started from the fast corner's figure, and every new measured tree moved the figures
       of every earlier run.
     - high
     - Every port delay is referred to the clock arrival at a reference register clock pin
       of the unit's own tree (``-reference_pin``), which OpenSTA evaluates at each corner,
       with a 60 ps skew allowance that the assembled block's clock tree must hold. The
       reference is the first flop by instance name that captures a data input other than
       ``rst_n`` and ``qreq_n``. The SRAM and register-file macros are registers to OpenSTA
       and are skipped by their ``is_memory`` property, and the SDC stops when it finds no
       flop. ``scripts/pnr_report.py`` prints the pin with its arrival beside the earliest and
       latest flop clock arrival at both corners.
     - ``make pnr-unit`` of every run in the table of layout runs in the design notes. Each
       report gives the reference pin and its arrival at both corners inside the range of the
       unit's flop clock arrivals. The first ``atl_regs`` run showed the pin's propagated
       arrival (113.1 ps at BC, 199.6 ps at WC) in its worst hold and setup paths after clock
       tree synthesis.
   * - T5
     - With the allowance also in the minimum output delay of an output toward another
       laid-out unit, both ends of one net would carry it, and the sending run would pad
       every output bit by about 80 ps at the fast corner.
     - medium
     - Hold of a net between two laid-out units is checked once, at the receiving input,
       unless the net goes to the power unit. An output toward another laid-out unit asks
       only for the clock to output that the receiver assumes (the clock uncertainty less 2%
       of the period, 15.2 ps). Outputs of the block and outputs to the power unit keep the
       allowance, so the hold of a net into the power unit, which has a layout run of its
       own, is checked at both ends. The power unit's clock enables keep it too, because
       their clock gates sit in ``atl_top`` outside every run.
     - The layout runs in the table of the design notes, which meet hold at both corners
       with these minimum output delays.
   * - T6
     - A path from an input straight to an output toward another laid-out unit, such as
       ``dec_rnti`` to ``crc_rnti`` in ``atl_sc``, refers both ends to one pin. Its hold needs
       135 ps of delay where setup allows 143 ps, and ``slot_start``, ``stat_pop``,
       ``res_ready`` and ``crc_a`` are in the same position.
     - high
     - Those paths are not hold checked in the unit run (``set_false_path -hold`` from the
       data inputs to the outputs toward other laid-out units), because the receiver's input
       check covers the whole net. Their setup is checked as before.
     - The ``atl_regs`` run, where ``stat_pop`` and ``slot_start`` are such paths and setup
       is met. ``atl_sc``, with ``dec_rnti`` to ``crc_rnti``, has not been laid out under this
       SDC.
   * - T7
     - A latency left on the core clock would be added to every reference-pin input before
       clock tree synthesis, where the capturing flop gets the ideal network latency, so
       floorplan repair and placement would see every input 129.5 ps too early.
     - medium
     - The SDC sets no latency on ``clk``.
     - The SDC. The reference pin's arrival before clock tree synthesis is the ideal
       clock edge, as the ``atl_regs`` floorplan and placement reports show.
   * - T8
     - For an output delay OpenSTA reads the reference arrival in the data path's own early
       or late analysis, so the output checks are a few picoseconds optimistic against a
       strict early-late split.
     - low
     - Accepted and stated in the SDC and the design notes. No timing derate is set in the
       unit runs.
     - Not covered by a check.
   * - T9
     - A path from an input of the block to an output of the block takes 40% of the period
       and the allowance at both ends, which leaves 177.8 ps inside the unit for setup, while
       its hold at the block boundary needs about 135 ps at the fast corner. The first
       ``atl_regs`` and ``atl_out`` runs under the reference-pin SDC left ``psel`` and
       ``penable`` to ``pslverr`` and ``rst_n`` to ``pready``, ``irq``, ``m_axi_awvalid``,
       ``m_axi_wvalid`` and ``m_axi_bready`` at -73.2 to -86.1 ps of hold after clock tree
       synthesis.
     - high
     - No output of the block has a path from an input of the block. ``pready``, ``irq``,
       ``s_axis_tready`` and the AXI valid and ready outputs lost their ``rst_n`` gate, and
       ``pslverr`` comes from an error flop loaded in the setup phase and in an access phase
       that waits for the end of reset. A handshake at the edge that starts reset is lost,
       which the Reset section of the interface specification now states.
     - ``make test-regs``, ``make test-llrbuf``, ``make test-out``,
       ``make test-top-reset``, ``make test-top-midreset`` and the top-level port checker,
       against the Reset section. The second ``atl_out`` run and the later ``atl_regs`` and
       ``atl_llrbuf`` runs pass. A Yosys search of ``atl_top`` at L_MAX = 2, N_MAX = 128 found
       no path from an input to an output, and found the nine paths on the tree before the
       change. That search was run once and is not a make target.
   * - T10
     - An output toward the power unit keeps the allowance (row T5), so a path from a unit
       input to such an output has the same conflict as row T9. The first ``atl_sched`` run
       under the reference-pin SDC ended global routing at -82.2 ps of hold on
       ``pwr_sched_busy`` (from ``slot_start``) and about -55 ps on ``drained`` (from
       ``res_idle`` and the busy flags of rate recovery and construction).
     - high
     - The register file sends ``start_waiting`` from its pending flags to the power unit,
       which counts it as scheduler activity, and the scheduler's busy flag no longer
       includes the start. The scheduler's ``drained`` covers its own fetch, jobs and records,
       and the other idle flags are joined at the power unit's input, by a gate of
       ``atl_top`` that the power unit's layout run holds.
     - ``make test-pwr`` (a waiting start keeps five enables on, ``a_waiting_start_clocked``),
       ``make test-sched`` (the drain case with the new ``drained``), ``make test-top-qchannel``.
       The later ``atl_sched`` runs no longer fail hold on these outputs (row T13).
   * - T11
     - A late input that also feeds a flop directly gets its hold buffers on the shared input
       net, ahead of every other load. ``leaf_valid`` (53% of the period outside the path
       manager) passed three hold buffers and then the enable of all 272 sort key registers,
       and the ``atl_path`` run failed WC setup by 14.9 ps.
     - medium
     - The sort keys load in every idle cycle ahead of an information leaf, whatever the step
       valid, because only the sort phases after a fork read them. The step valid still
       starts the fork and loads the child metrics.
     - ``make test-path``, ``make test-core``, and the ``atl_path`` run at L_MAX = 8, which
       passes at +140.9 ps WC setup.
   * - T12
     - The same happens to ``res_ready`` in the scheduler, whose record registers all load on
       it. The second ``atl_sched`` run ended global routing at -10.4 ps WC setup on that path,
       while the result writer's run had 797 ps of slack on the output.
     - medium
     - The split of ``res_ready`` moved from 33% to 45% outside the result writer, toward the
       end with the fan-out. ``res_ready`` now comes from the result writer's queue flags
       alone, since the reset gate left it.
     - The ``atl_out`` run at the new split passes at +15.0 ps WC setup. The
       ``atl_sched`` run at the new split fails on another path (row T13).
   * - T13
     - The escalation thresholds go to the power unit as a select of the head context's slot
       registers (``slot_ctx``, a unit input) by ``head_q``. Those outputs keep the allowance,
       so hold repair puts about 200 ps of buffers after the select, on the path from
       ``head_q`` as well. The third ``atl_sched`` run ended global routing at -13.8 ps WC
       setup from ``head_q`` to ``esc_esc_threshold_l4``.
     - medium
     - The decode stage drives the escalation enable and both threshold sets to the power unit
       from flops loaded every cycle from the head context. The head context is static while
       the decode stage holds a job, and a decision comes at least eight scheduler cycles
       after a change of head, so the lag of one cycle never reaches a decision.
     - ``a_esc_settings_live`` (the power unit's settings equal the head context's whenever
       the decode stage holds a job with a decision flag), the three-slot threshold case of
       ``make test-sched``, ``make test-top-escslots``, and the fifth ``atl_sched`` layout
       run, which passes at +1.1 ps WC setup (the fourth stopped in global routing on pin
       congestion, and the fifth runs at 40% core utilization).
   * - T14
     - The commit count comes from an SC controller flop at 10% of the period outside the CRC
       unit, and the CRC unit built the commit's valid mask from it ahead of the remainder
       update, the CRC bit compare and the RNTI mask. With the hold buffers on the input, the
       first ``atl_crc`` run at L_MAX = 2 ended at -15.6 ps WC setup from
       ``ctl_commit_count[1]`` to ``mask_q[11]``.
     - medium
     - The CRC bits are compared with a remainder that takes every payload bit held in the
       window. A payload bit placed behind a CRC bit never flips that bit's remainder bit, so
       the compare is unchanged, and the count only gates the stored remainder, the payload
       and the final AND of the compare.
     - ``make test-crc`` (bits past the count are random), ``make test-core``,
       ``make test-top-bitexact``, and the second ``atl_crc`` run, which passes at +18.4 ps
       WC setup. ``make test-model`` checks the ordering for every A from 12 to 140
       (``test_crc_dependency.py``), with py3gpp's interleaver pattern and CRC24C columns
       found by polynomial division and checked against ``nrCRCEncode``, and a negative
       control shows that the check reports a CRC bit moved ahead of its payload.
   * - T15
     - The decode start from the scheduler cleared the SC controller's whole result register,
       so it reached about 200 flops through hold buffers and an enable tree. The first
       ``atl_sc`` run at L_MAX = 2, N_MAX = 128 ended at -14.8 ps WC setup from ``dec_start``
       to ``result[180]``.
     - medium
     - The result is read only with done, and every field but the unused cycle count is
       written at the end of each decode, so a start no longer clears it.
     - ``make test-core``, ``make test-core-small``, ``make test-top-bitexact``,
       ``make test-top-budget``, ``make test-top-midreset``. The second ``atl_sc`` run no
       longer has this path among its failing ones and fails on row T16.
   * - T16
     - The node class word from the construction read register (``cons_node_data``, 10% of
       the period outside the SC controller) is used in the cycle it arrives, and reaches the
       partial-sum commit (``ps_commit``, split with 45% of the period outside) through the
       node logic and the hold buffers that its flop loads need. The second ``atl_sc`` run
       ended global routing at -14.7 ps WC setup on that path.
     - medium
     - The split of ``ps_commit`` moves from 45% to 43% of the period outside the SC
       controller, toward the partial-sum end, which had +50.6 ps of WC setup slack on that
       input in its layout run. The two ends still add up to the period, and the RTL is
       unchanged.
     - The third ``atl_sc`` run, which passes at +14.8 ps WC setup, and the ``atl_psum`` run
       made again under the moved split.
   * - T17
     - The gate-level simulation of the full-size netlist from X (``make gate-test``, one AL 4
       candidate at N = 512 and L = 8, A = 140) writes no record. Each commit of the partial
       sums reads the stored left sums of the stages below a fast node, which the node select
       then drops. In the netlist that select became a term of the form ``s & ~s``, so the
       never-written stage 0 and 1 sums of slot 0, read for its clone in slot 4 after the list
       grew to eight paths (cycle 326), went into slot 4's stage 6 sums as X. They reached the
       path's node input (cycle 335), the path manager, the CRC unit and the decoder result,
       and ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` were X from cycle 1,397.
       Every RTL decode is bit-exact with the model, because the dropped value never matters.
     - high
     - The partial sums of the stages below a fast node (15 bits per path) are cleared in
       reset, when every path clock runs. Clearing the information bits past the commit count
       in the SC node was tried first, left the X unchanged and was taken out again.
     - ``make gate-test`` on the full-size netlist with the fix, ``make test-psum``,
       ``make test-core``, ``make test-top-bitexact``
   * - T18
     - The pin placer put each of the scheduler wrapper's 2,810 port bits on the free slot
       nearest its logic, so they crowded one corner of the die, and the global route
       overflowed there by 2,465 tracks at 40% core utilization and by 5,749 at 35%. With the
       pins spread, the route was clean, but the run ended at -0.4 ps of BC hold from the
       fetched entry register (``entry_data[18]``) to the candidate macro's write data. Hold
       repair had met its 20 ps margin at global routing, and detailed routing took 20.5 ps
       from that path.
     - high
     - The scheduler run places its pins three tracks apart, which fills 2,810 of the 2,908
       places on the four edges, and its global route has no overflow. Repairing hold to
       35 ps took the WC setup slack at global routing from +1.6 to -14.0 ps, because the new
       hold buffers sat on setup paths, so that setting was taken out again. The candidate
       macro's write data is now zero outside a write, and that gate adds about 30 ps at BC to
       each path from the entry flops. The run then passes at +0.4 ps of BC hold, still on a
       write data pin of the macro, whose clock arrives about 10 ps before the entry flops'
       and whose Liberty view asks for 50 ps of hold. The SDC is unchanged. The scheduler
       run repairs hold with a 40 ps margin (``HOLD_SLACK_MARGIN``), where the other runs
       keep 20 ps, because the macro's write data lost 23 ps of hold between global and
       detailed routing, which a 20 ps margin does not cover.
     - The five ``atl_sched`` runs of this tree, the last of which is the row in the layout
       table of the design notes. ``make test-sched`` and the full-size gate-level runs with
       the gate in place.
   * - T19
     - The gate-level simulation of the full-size netlist from X (``make gate-test`` with a
       DCI candidate and a PBCH job) reads X in bit 1 of ``CNT_START_REFUSED``,
       ``CNT_HALF_REFUSED`` and ``CNT_TABLE_OVERRUN``. Synthesis folded the reset of those
       counter bits into the next-state logic, whose D input in reset is the AND of the bit
       and its inverse. That is 0 in silicon but stays X in a simulation that starts from X,
       also after a clearing write. Both records and every other counter equal the model's.
     - medium
     - Each counter takes its next value from a kept net (``counter_next``), so synthesis
       keeps that net whole and ends the flop input in its reset gate. Folding the clearing
       write into the synchronous reset instead was tried in a synthesis of the register file
       alone, where a three-valued evaluation of the netlist through reset left three other
       counter bits X. ``make gate-reset`` now reads every register of the map after reset and
       requires its specified reset value with no X or Z. On the netlist with the fault it
       fails on exactly these three counters. State that no register shows is still checked
       only through the outputs and the records.
     - ``make gate-reset`` and ``make gate-test`` on the full-size netlist with the fix, and
       ``make gate-reset`` on the earlier netlist, where it fails. ``make test-regs``.

Port review
-----------

The block was checked at its ports against the AMBA Low Power Interface, the AXI and APB
protocols and the interface specification, with the checkers bound, and the layout
constraints were read against the assembled block. Rows P1 to P10 are the faults found.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An idle block is accepted into Q_STOPPED and the controller stops ``clk``. A register
       access or a stream beat then never raises ``qactive``, because its flop samples
       ``psel`` and ``s_axis_tvalid`` only on a clock edge, so the controller never restores
       the clock. ``pready`` stays high from its flop, so an APB requester on a running clock
       completes a transfer that the block never performs.
     - high
     - ``qactive`` is the OR of its flop with ``psel`` and ``s_axis_tvalid``, and the flop
       also takes a waiting slot start, so a started slot keeps ``qactive`` high without a
       break. ``pready`` is low from the acceptance edge until the return to run, and a
       waiting access is performed once after it. The two new input to output paths are
       named in the elaboration check and are false paths in the SDC, because the controller
       synchronizes ``qactive``.
     - ``make test-pwr``, ``make test-regs``, ``make test-top-qwake`` and
       ``make test-top-qwake-l2`` (the clock stopped in Q_STOPPED, then an access and a
       stream beat), ``make elab``
   * - P2
     - In the Q-channel device reset the device drives QACCEPTn and QDENY low. The block
       reset ``qaccept_n`` to 1 and its state to run, and with ``qreq_n`` held low through
       reset it drained and accepted again after reset. A controller that removed the clock
       after the release saw Q_REQUEST, where QREQn may not rise.
     - high
     - Reset holds the channel in Q_STOPPED with ``qaccept_n`` and ``qdeny`` low. The
       ``qreq_n`` synchronizer resets to a request, so the block leaves Q_STOPPED only after
       it has seen ``qreq_n`` high.
     - ``make test-pwr``, ``make test-regs``, ``make test-top-qwake`` (reset with ``qreq_n``
       high, low, and after an acceptance)
   * - P3
     - One AL 2 candidate whose write response comes 200 cycles after its write, with
       ``NS_BUDGET`` = 384. The budget runs out after the record is handed to the result
       writer and before its write response, so before the slot ends, but ``CNT_BUDGET``
       stayed 0, because the budget stopped counting once every record had been handed over.
     - medium
     - A budget counts until its slot's release is decided, which the interface
       specification now names as the end of the slot for this rule.
     - ``make test-sched`` (one job, a slot of ten entries with both PBCH jobs and two UCI
       jobs, and two contexts), ``make test-top-slowbudget``
   * - P4
     - The checkers bounded waits on partners that the block does not control. A record
       write answered 4,500 cycles late, ``awready`` or ``wready`` low for 6,000 cycles, or
       ``arready`` low for 20,000 cycles stopped the simulation on an assertion, while the
       block finished with every record right.
     - medium
     - The progress bounds of the result writer and the scheduler count only the cycles in
       which no subordinate holds the unit, in the checkers and in their formal twins, whose
       subordinates are free to stall. The scheduler's PBCH order checks count a PBCH job as
       passed once the record walk loads its record, so a record that the result writer
       holds back does not make a later job look early.
     - ``make test-out``, ``make test-sched`` (PBCH records held by the result writer),
       ``make test-top-slowaxi``, ``make formal``
   * - P5
     - A reset of one edge while the rate recovery gathers a job from the LLR store stopped
       the simulation on ``a_rvalid_latency``, which compares ``rd_rvalid`` with
       ``$past(rd_req)`` and so looked back across the reset.
     - medium
     - No property that looks back across cycles spans a reset. Each is disabled in the
       cycle after reset ends, in every checker.
     - ``make test-llrbuf``, ``make test-top-slowaxi`` (resets of one edge 20 to 160 cycles
       after the start)
   * - P6
     - The layout runs were timed with ideal input drivers and unloaded outputs, so units that
       met their budgets alone need not meet them assembled.
     - medium
     - Every data input of a unit run and of the block is driven by a ``BUFx2`` and every
       output carries two flop D pins and 50 um of wire, for the maximum delays.
     - The layout runs of this SDC in the design notes
   * - P7
     - Under the new drive and load the result writer's run failed WC setup by 11.3 ps, from
       ``stat_pop`` through the write enable of the full status FIFO into its 128 words. With
       that path gone, the next run was 8.0 ps short at global routing on the 129-word read
       select into ``stat_data``.
     - medium
     - The status FIFO has a spare slot, so the write pointer never names a held word and
       the pop reaches only the pointers. ``stat_data`` comes from a head register loaded from
       the slot past the read pointer, so the read select ends at a flop and the register file
       takes ``stat_data`` at the flop share.
     - ``make test-out``, ``make formal-out-safe`` (``a_status_head``), the ``atl_out`` runs in
       the design notes
   * - P8
     - The register run failed WC setup by 20.4 ps from ``rst_n``, a port of the block at 40%
       of the period, through a buffer chain into about 1,500 slot-context flops. With the
       contexts moved, it was 8.1 ps short at global routing into the next-slot registers.
     - medium
     - The slot contexts, the next-slot registers and the three counters that only APB
       accesses move take their reset from registered copies of ``rst_n``, kept apart in
       synthesis. While a copy is low the read select returns the reset value.
     - ``make test-regs`` (resets of one to three edges, every word read at the earliest
       access), ``make test-top-reset``, ``make test-top-qwake``, the ``atl_regs`` run
   * - P9
     - Under the new drive and load one control flop or input with a wide fan-out missed in
       four more runs, each through a chain of placement buffers: ``pipe_valid`` into the PE
       input selects (SC controller, -7.3 ps at global routing), the commit input into the
       CRC unit's rank and window enables (-16.8 ps), the construction ready into the
       scheduler's request flags (-5.4 ps at global routing) and the written-map check into
       ``tile_start`` (rate recovery core, -21.5 ps at global routing).
     - medium
     - The PE select is two kept flops per four PEs. The ranks load while the final request
       waits and the window loads in every cycle. Each ready is a flop in its unit, so the
       scheduler takes it at the flop share. ``tile_start`` is registered in the core.
     - ``make test-core``, ``make test-crc``, ``make test-cons``, ``make test-sched``,
       ``make test-rrec``, the layout runs in the design notes
   * - P10
     - On the full-size netlist the gate-level record test hung with the result writer's write
       channel at X. The fill window's values and the tile's row index had no reset and fed
       logic of the form v | ~v, which stays X in a simulation from X. A channel store clear
       kept one LLR at X, and from there the path metrics, the CRC result and the result
       writer's clock enable.
     - medium
     - Both registers are reset. The record test fails once the control outputs stay unknown
       for 256 cycles and prints its progress.
     - ``make gate-synth gate-reset gate-test``
   * - P11
     - When the budgets of both slot contexts ran out in one cycle, the scheduler raised one
       budget event for both and ``CNT_BUDGET`` counted one slot for two. Every record was
       right. The case needs the first slot still decoding and the second waiting behind it.
     - medium
     - The budget event carries one bit per context, flopped from each context's expiry as
       before, and the counters add a step that is the number of bits for ``CNT_BUDGET``. The
       other event inputs have one source per cycle, and the scheduler checker asserts that
       the two sources of ``INVALID`` that share the descriptor stage never meet.
     - ``make test-sched``, ``make test-regs``, ``make test-top-budgetpair`` (the second
       budget running out from three cycles before to three after the first, six pairs)
   * - P12
     - Under the new drive and load four more runs missed. At global routing the
       construction was 3.1 ps short of WC setup from ``rd_entry`` into the entry read
       select, the SC controller 14.2 ps short from ``cons_node_data`` through the commit
       decode into ``ps_commit``, and the rate recovery core 18.0 ps short of hold from
       ``tile_addr`` into the store address register. The scheduler run on the RTL with one
       budget event per context failed BC hold by 3.2 ps from a descriptor field into the
       candidate macro's write data.
     - medium
     - The construction store selects on a registered copy of the entry. The SC controller
       takes the child of a direct operation from node flags stored with the node word. The
       tile deinterleaver drives its store request and address from its own flops, so the
       core takes ``tile_req`` and ``tile_addr`` at the flop share and loads the store
       address through one select by its state. ``rrec_busy`` is a flop. The construction run
       then failed BC hold by 9.6 ps on ``cons_busy``, which is a flop too. A tile read
       leaves a cycle after the column walk issues it, and the tile's step pipeline has one
       more stage to meet the data, so a UCI job takes more cycles of preparation. Every
       other fix is cycle-exact at the block's ports. The construction and SC controller
       runs pass, and the core run still fails BC hold. A copy of the descriptor beat for
       the macro's write data made the scheduler's miss 7.8 ps and was removed again (see
       the layout runs in the design notes).
     - ``make test-cons``, ``make test-core``, ``make test-rrec``, ``make test-sched``
       (``a_entry_settled``, ``a_busy_is_state``, ``a_node_flags``, ``a_direct_flags`` and
       the core's request source assertions, each shown to fire on a planted copy), the
       layout runs in the design notes. ``make test-rrec`` prepares a UCI job of E = 8,192
       in 820 cycles (target 1,100).
