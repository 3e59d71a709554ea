Antlia-SCL verification
=======================

We verify the block against one bit-exact, transaction-level reference model, written in Python
from the interface specification alone. Unit testbenches cover the units that are hardest to
reach from the ports, and a module-based SystemVerilog testbench drives the top level through
bus-functional models. Expected values come from the model or from an independent
implementation in the testbench, never from the design. Every run uses fixed seeds, has
assertions on, stops on a cycle watchdog and ends with an ``N passed, N failed`` line.

Reference model
---------------

The ``atl_model`` package (``dv/model``) encodes DCIs, maps them onto CORESET REGs and decodes
them with the exact arithmetic of the specification, batched across codewords with NumPy. A slow
path-by-path decoder checks the batched one step by step, fast nodes included.

py3gpp 0.6.0 supplies the reliability sequence, the CRC and sub-block interleaver patterns,
CRC24C with the RNTI mask and the Gold sequence, from which ``scripts/gen_tables.py`` writes the
table package of the RTL. Its encoder and rate matcher, correct only for N = 512 with
repetition, produce the AL 8 and 16 stimulus and check the model's own 3GPP TS 38.212 encoder,
which produces the AL 1, 2 and 4 stimulus. py3gpp has no DCI function and its decoder is plain
SC, so the floating-point CA-SCL peer is the model's own at L = 8 (exact f and log-likelihood
metrics), decoding leaf by leaf without fast nodes.

PBCH jobs follow the same rules in the model, with the store-order gather, descrambling from
c(864v), the magnitude floor, the PBCH CRC rule and the payload recovery of the specification.
The PBCH stimulus comes from py3gpp's ``nrBCH`` and ``nrPBCH`` for ``L_max`` 4 and 8. The
model's own encoder of 3GPP TS 38.212 section 7.1 (``atl_model.bch``) covers ``L_max`` 64 and
nonzero values of the three bits after the half-frame bit, and it equals ``nrBCH`` wherever
both apply. The model's payload recovery is written separately from that encoder, from the
specification's three steps, and agrees with ``nrBCHDecode`` at ``L_max`` 8. No outside
reference covers ``L_max`` 64 or the three extra bits, so only the model's own round trip
checks those.

Unit tests
----------

``make test`` runs the targets that ``make print-tests`` lists, and CI runs the same set. The
unit targets are described here and the top-level ones under Top level and Energy.
``make test-model-slow`` runs the model tests marked slow, which ``test-model`` leaves out.

- ``test-model`` checks the encoder against py3gpp at AL 8 and 16, the CRC round trip, the
  distributed-CRC order for every A from 12 to 140 (py3gpp's interleaver pattern against
  CRC24C columns found by polynomial division and checked against ``nrCRCEncode``, with a
  negative control that moves one CRC bit ahead of its payload), the REG mapping example, rate-matching boundaries, early
  termination on and off, metric normalization at AL 16, record packing, merging and the found
  map, fast-node classes, the CORESET geometry rules, the escalation rule with its per-AL and
  L = 4 thresholds, and the records of a budget stop in an escalated job, against py3gpp, the
  scalar decoder and the specification's examples. For PBCH it checks ``encode_bch`` against
  ``nrBCH`` on 224 random cases (N_ID^cell 0, 1 and 1007, every SFN and half-frame value), the
  recovery against ``nrBCHDecode``, the LLR signs against ``nrPBCHPRBS`` at every v, decodes of
  clean codewords, all-zero LLRs below the reset floor (which decode ``FOUND`` without it), the
  PBCH CRC rule against ``nrCRCDecode`` and the records and counters of PBCH slots. A wrong G
  and a wrong M each fail the ``nrBCH`` comparison.
- ``tables-check`` requires the committed table package to equal a fresh generation from py3gpp.
- ``test-cons`` checks the frozen map, fast-node class words and interleaver sequence of all 589
  valid (A, AL) pairs against model construction, with hits, misses, evictions under locks,
  invalidate and cancel, and the clock-gate and synchronizer wrappers.
- ``test-rrec`` checks the channel memory against an independent Python rate recovery,
  cross-checked with the model, for every AL, saturated inputs, AL 16, the puncturing and
  shortening boundary, missing CCEs, and cancel and reset mid-job. The random cases use only
  CORESET geometries that the scheduler accepts (the CCE count a multiple of the duration, the
  interleaver shift index at most 274, and every other rule of the Descriptors section of the
  interface specification). Rejected geometries are named directed cases, each stating that it
  lies outside the specification. Builds at N_MAX = 256, 128 and 64 take the cases whose code
  fits, and N_MAX = 64 is the size at which the rate recovery core is laid out. At N_MAX = 64
  every case is a UCI job, and no dropped job fits. 38 PBCH cases cover every v
  at N_ID^cell 0, 1007, 1023 and a random value, first store CCEs 0, 120 and random, all-zero,
  saturated and all-31 inputs, the floor at, above and below the sum, a missing CCE, cancel and
  reset mid-job. Their expected channel LLRs and sums come from ``nrPBCHPRBS`` and the
  generator's own gather. UCI jobs take theirs from the model's ``uci.recover``, after its
  channel order and rounding are checked against the generator's own.

  The generator counts each run of LLRs that the fill takes at once (a REG word of a DCI or
  PBCH job, a row of an 18 x 18 tile of a UCI job) by its first code position modulo 32 and its
  length, and marks a run that wraps past the end of y in repetition. It adds UCI jobs, the one
  with the most new runs first, until every run that some valid job of each code size and mode
  can produce has been seen at N up to the build's N_MAX, and it writes no case file when one
  is missing. A DCI word can only start at an even position, and all 16 are reached at
  N = 512. Further UCI cases cover:

  - the largest E of every w at every N, with random saturated LLRs, all +31, all -31 and
    rounding ties, which includes E = 8,192 at N = 256 (w = 5) and at N = 512 (w = 4)
  - E at a triangle number, one above and one below it, and with a last row of one cell, for T
    from 6 (the smallest) to 128, multiples of 18 included
  - back-to-back repetition jobs in alternating halves that take every ordered pair of distinct
    w, with a DCI and a PBCH job among them
  - jobs dropped by cancel (3 to 700 cycles in) or by reset, each followed in the same half by
    a job of another kind, w or size, which starts within four cycles of the cancel

  While a job fills, the testbench reads the other half every cycle, one group on port a and
  another on port b, and in the chain every group of that half's code must be read on both
  ports before ``rrec_done``. After ``rrec_done`` it reads every group of the new half on both
  ports. Every read is compared with the model on every entry of the code. Each job must give
  exactly one ``rrec_done`` and a dropped job none, the magnitude sum is checked on every job
  with all CCEs written, and a UCI job fails when it takes more than 1,100 cycles from
  acceptance to ``rrec_done``, the target at E = 8,192. The four builds run 751, 467, 211 and
  77 cases.

  Before the cases, the testbench forces the idle unit's control state to the one code that no
  state uses, with the checkers off, and the unit must be idle again within eight cycles. Every
  case after it then shows that the unit works as before.
- ``test-llrbuf`` checks saturation, every malformed packet kind, sealing and release, gaps,
  back-pressure, reset mid-packet, a beat in the first cycle after reset and a read at the edge
  that starts a one-edge reset against a behavioural store.
- ``test-path`` compares every survivor map and metric with a plain sort of the 2L keys, over
  random metric and fork steps per list size, costs up to 2,048 and 4,095, ties, metrics held at
  4095 and offsets at 65535, and checks the step and fork cycle counts.
- ``test-crc`` checks found, RNTI index, payload, first failing commit and escalation metric
  against py3gpp CRC vectors and a bit-serial reference, for every A from 12 to 140 at L_MAX = 8
  and 2, with the information bits split into node commits of 1 to 16 bits, clones, bit errors,
  several RNTIs, and back-to-back commits and maps. In every cycle with ``check_idle`` high and
  no map or commit, the fail flag is checked against the first failing commit and the escalation
  flag against the fail flag. Of the 400 decodes at L_MAX = 8, the escalation metric is a growth
  from a passed check in 143 and from zero in 29, and it is refused for an RNTI-only failure in
  46 and for a saturated metric in 3. The test fails when no compared decode refuses an
  escalation on RNTI bits or on saturation. 100 PBCH decodes, expected from ``nrCRCEncode``
  with no leading ones, include the all-zero word (found) and a word with an RNTI XORed into
  CRC bits 8 to 23 (not found), and about a third carry a stray RNTI mask.
- ``test-psum`` checks the partial sums read for g after random maps and node commits of every
  size, at L_MAX = 8 and 2, against per-path copies of every stage array.
- ``test-regs`` writes its header table at build time from every macro of ``sw/atl_regs.h``.
  Each register offset, field position and width and each value must equal the one parsed
  from the specification's register map, descriptor, record, status code and interrupt
  tables, and no macro or specification entry may be left unmatched. The testbench then
  checks every register at its offset from reset against that register map (reset value,
  writable bits, read-only, W1C and counter behaviour), with an error response on every
  other word address. Every header field lies inside 32 bits, agrees with its mask and overlaps no
  other field of its register, and no two registers share an offset. Start refusals, the copy
  into the slot context, counters and causes, the status FIFO and reset in mid-access are
  checked with the header's offsets and field positions, and so are the PBCH job registers, the
  floor's reset value, a write right after ``SLOT_START`` that must reach only the next slot,
  ``CNT_PBCH_FOUND`` and the ``PBCH_FOUND`` cause. Both budget events in one cycle must add
  two to ``CNT_BUDGET``, also one below and at saturation and against a clearing write.
- ``test-out``, ``test-pwr`` and ``test-sched`` check record layout and write errors, the status
  FIFO, the escalation table, path enables that follow the core's live set and end with its
  walk, the Q-channel at random phases, fetch bursts, validation, merging, decode order, the
  found map, early stop, escalation re-decode and slot release against independent testbench
  code. The scheduler runs on a gated clock that restarts up to four cycles late, so slot starts
  must wait for it. Directed cases cover two slot starts waiting at once, a Q-channel request
  withdrawn in the drain, an early stop after the first job, descriptors on an empty CORESET,
  budget stops that cancel a running preparation with the decoder idle or aborted, and budgets
  that run out while the last write response is held for 200 cycles, placed to the cycle
  around the slot end in both contexts. Two slots whose budgets run out at one edge, before
  and at the last counted edge of the first slot, must raise a budget event for each context
  at that edge. Jobs that
  start at L = 2 and L = 4 meet threshold fields that differ and reverse the outcome, with three
  escalations and three refusals on each field, and the first decision of each of three queued
  slots with different thresholds must follow its own slot.
- ``test-out`` also sends 56 PBCH records (both ``L_max`` classes, every v', N_ID^cell 0, 1,
  1007, 1023 and three random values) whose expected payloads come from a generator checked
  against ``nrBCH`` and ``nrBCHDecode``, the same words as records of another status and as DCI
  records, which keep their payload, and checks the status word's PBCH bit and both found
  events. ``test-sched`` adds nine PBCH cases: PBCH jobs alone with a table count of 0, PBCH 1
  alone, both on the same CCEs and ahead of the table jobs, beside the found map and the early
  stop, ``INVALID`` and ``LLR_MISSING`` jobs and their events, the floor, escalation from L = 2
  against the AL 8 threshold, budget stops in a PBCH decode and its escalated decode, and the
  power hold.
- Slow partners run with every checker bound. ``test-out`` writes a record whose response comes
  4,500 cycles late and records held by ``awready`` and then ``wready`` low for 6,000 cycles.
  ``test-sched`` holds ``arready`` low for 20,000 cycles from a slot start and delays every
  write response of the next slot by 17,000 cycles. It also refuses every record for 20 to
  400 cycles from the start of 40 slots whose PBCH job 0 has an unwritten CCE, so that its
  ``LLR_MISSING`` record waits at the writer while PBCH job 1, UCI jobs and table jobs go on.

``test-regs``, ``test-llrbuf`` and ``test-out`` check the reset rule of the interface
specification at the units' own ports. Every ready, valid, ``pslverr`` and ``irq`` must be low
from the edge that starts reset until the edge that ends it, and ``pready`` and
``s_axis_tready`` high in the cycle after. A handshake at the edge that starts reset (an APB
write, a stream beat that ends a packet, a record offered to the result writer) must leave no
trace, and ``pslverr`` may be high only in the access phase after a setup phase to an unmapped
address.

Decoder core
~~~~~~~~~~~~

``test-core`` builds the core at L_MAX = 8 and N_MAX = 512 with the checkers of the SC
controller, the partial sums, the path manager and the CRC unit bound. It compares every step's
survivor map and live metrics and the final result with the model's core vectors:

- ``CORE_COUNT`` random codewords (8 by default) for every N from 32 to 512 at L = 2, 4 and 8,
  and ``CORE_COUNT`` codes with a planted node structure.
- PDCCH (A, AL) pairs, a spread by default and every pair when ``CORE_COUNT`` is 24 or more.
- Eight decodes each of saturated and all-zero stream LLRs, channel LLRs at full scale and at
  zero, metrics held at 4095, and the smallest and largest K.
- Four decodes of the metric-ceiling channels with early termination on and off.

The sets cover nodes of every class and size, early termination on and off, and aborts.
``make test-core CORE_COUNT=56`` runs the full set. The decode counts of the CI set and of the
full set are in the Measured results section of the project overview.
``test-core-small`` builds the same testbench and checkers at L_MAX = 4 and N_MAX = 256, the
size at which the partial sums are laid out, and decodes ``CORE_COUNT`` random codewords for
every N from 32 to 256 at L = 2 and 4.

Top level
---------

The top-level testbench reads case files written by ``atl_model.vectors top`` and
``atl_model.topcases``. A scoreboard compares every record with the model's, and checkers watch
the AXI, Q-channel and other ports. The port checker requires APB accesses without wait states
while ``qaccept_n`` is high, ``pready`` and ``s_axis_tready`` low while it is low, ``qactive``
high in the cycle after ``psel`` or ``s_axis_tvalid``, known read data and ``pslverr``, and no
unknown control output outside reset. From the edge that starts reset until the edge that ends
it, every output must hold the value that the Reset section of the interface specification
gives (control outputs and ``qaccept_n`` low, ``qactive`` equal to ``psel`` OR
``s_axis_tvalid``, ``prdata``, ``araddr`` and ``arlen`` zero). An APB read and a stream beat
in the first cycle after a reset released with ``qreq_n`` high must see one and two cycles of
wait, because the block passes Q_EXIT.

The Q-channel model in the testbench is a power controller. It can stop ``clk`` (held low)
while the channel is in Q_STOPPED, and it can wake the block when ``qactive`` rises: 40 ns
later it restarts the clock and raises ``qreq_n``. ``free_clk`` keeps running for partners on
a clock of their own.

- ``test-top-bitexact`` runs ``TB_COUNT`` single-candidate slots (200 by default).
  Each slot draws the list size (2, 4 or 8 in every search space, or a random mix), early
  termination and escalation, with a threshold of 0 (never met), 65535 (met by every failed
  decode whose metric is not refused) or a random value.
- ``test-top-latency``, ``-reset``, ``-errors``, ``-registers`` and ``-qchannel`` check the
  single-candidate latency, reset in mid-traffic, error handling, the registers and the
  Q-channel. ``test-latency-target`` fails when that latency is above 1,400 cycles.
- ``test-top-qwake`` stops the clock five cycles after an idle acceptance and presents the
  setup phase of an ``ID`` read, then also a stream beat, each for 20 ns. ``qactive`` must be
  high and ``pready`` low at every nanosecond with no clock edge, and after the controller's
  wake the read returns ``ID`` and the packet is taken. A ``SLOT_START`` written with the clock
  stopped must start exactly one slot, with ``qactive`` high from the setup phase on, and a
  write from a requester on ``free_clk`` must see ``pready`` low until the return to run and
  then read back. It then checks ``qactive`` without a break around a ``SLOT_START`` in run,
  and the Q-channel device reset: ``qaccept_n`` and ``qdeny`` low in reset, released with
  ``qreq_n`` high (Q_EXIT, run from the second edge), with ``qreq_n`` low before reset and
  after an acceptance (Q_STOPPED with no drain until ``qreq_n`` rises), and with ``qreq_n``
  raised in reset, each once alone and once with a write and a stream beat in the first cycle
  after reset. ``test-top-qwake-l2`` runs the same test on a testbench built at L_MAX = 2.
- ``test-top-merge`` requires one decode for four copies of a candidate, from the record cycles
  and write responses.
- ``test-top-slot64`` decodes a table of 64 AL 8 candidates at N = 512 and L = 8 without early
  termination and fails above 95,000 cycles from the first descriptor read to the last write
  response.
- ``test-top-multi`` runs multi-candidate slots with a job dispatched before a later descriptor
  merges into it, one DCI counted twice toward the early stop, a merged job whose L = 2 entry
  must escalate, an AL 8 DCI that also decodes at AL 16, random slots, slots on both contexts
  and a budget stop in mid-slot checked against the decode order. Every event counter is read
  against the model's counts after reset, after each slot and pair, after a clearing write and
  after the budget stop.
- ``test-top-escslots`` queues slots with escalation settings that differ (thresholds above and
  below the first decode's metric, and escalation off) in four orders, on jobs that start at
  L = 2 and L = 4, with the field a job must not use set to the opposite outcome. Two sweeps
  move the second ``SLOT_START`` cycle by cycle across the first slot's last record and its end.
  Records, status words and every counter are compared after each slot.
- ``test-top-budget`` stops a slot by its budget before any decode. It then times an AL 8 or 16
  decode at L = 8 and sets the budget to end half way through it, where the record must report
  ``BUDGET`` with the list size of the aborted decode and fewer cycles than the whole decode,
  ``CNT_BUDGET`` must count the slot and the ``BUDGET`` cause must be raised. Last, it stops an
  AL 2, A = 40 candidate that escalates from L = 2 and is found at L = 8. Budgets that end 2%,
  50% and 95% of the way through the second decode must give the model's record (``BUDGET``,
  list size 8, escalated flag set, metric zero), two decoder starts and cycles between those of
  the first decode and the whole job. A sweep of 33 budgets, one cycle apart around the end of
  the first decode, must stop at least one job in its first decode (list size 2, no flag) and at
  least one between its decodes, where the decoder started once and the record still shows the
  escalation. ``CNT_BUDGET`` must count every slot and ``CNT_ESCALATED`` every job whose record
  shows the flag.

PBCH jobs
~~~~~~~~~

Every PBCH slot is checked against the model on every record, status word and all 15 counters,
and the ``DCI_FOUND`` and ``PBCH_FOUND`` causes must each be set exactly when a ``FOUND`` record
of that kind exists.

- ``test-top-pbch`` runs bit-exact PBCH slots from ``atl_model.vectors top --kind pbch``: one or
  two PBCH jobs per slot, sometimes beside DCI candidates, over every v, both ``L_max``
  classes, N_ID^cell over 0 to 1007 with both ends and 1023, random BCCH-BCH messages, every
  value of the two SFN bits and the half-frame bit, random list sizes, early termination on and
  off and escalation on, at SNRs that give both outcomes. CI runs 40 codewords.
  ``make test-top-pbch TB_PBCH_COUNT=500`` runs at least 500, and the Measured results section
  of the project overview gives its job and slot counts. Of its jobs, 326 are ``FOUND``, 121
  decoded ``NOT_FOUND``, 36 below the floor, 13 ``INVALID``, 18 ``LLR_MISSING`` and 21
  escalated.
- ``test-top-pbchcases`` runs the directed cases: release 1.0 tables with random data in every
  reserved descriptor bit and PBCH jobs disabled (review row PB1), all-zero, near-zero and
  all-saturated inputs with the floor at reset and programmed (PB3), every v against every
  value of the two SFN bits at both ``L_max`` classes (PB4), a found PBCH beside a found DCI for
  RNTI index 0 with the status words checked (PB5), a budget stop in a PBCH decode, a Q-channel
  request in mid-PBCH decode, a reset in mid-PBCH decode with an APB access and a stream beat in
  the first cycle after it, PBCH registers written while their slot decodes, ``INVALID`` and
  ``LLR_MISSING`` jobs, PBCH 1 alone, a table count of 0 with a PBCH job and no descriptor read,
  and PBCH jobs on a CORESET's CCEs and on each other's CCEs. The generator fails when the
  model does not give the outcome a case relies on.
- ``test-top-slot64-pbch`` decodes the 64-candidate table of ``test-top-slot64`` with both
  PBCH jobs enabled (review row PB2). The 66 status words fit the 128-word FIFO, so none may be
  missing and ``CNT_FIFO_OVERFLOW`` must read 0. Its cycle figure is printed
  beside the 95,000-cycle target of the table alone and does not gate the target.
- ``test-latency-pbch`` measures one PBCH job at L = 8 after a reset, with an empty
  construction cache, from the edge that completes the ``SLOT_START`` write to its record's
  write response, and fails above 1,400 cycles.

UCI jobs
~~~~~~~~

Every UCI slot runs alone on an idle block and is checked against the model on every record,
status word and all 15 counters. The ``DCI_FOUND``, ``PBCH_FOUND`` and ``UCI_FOUND`` causes must
each be set exactly when a ``FOUND`` record of that kind exists, and ``TABLE_OVERRUN`` exactly
when the table count or the UCI count was truncated. The memory model logs every read burst. In
each slot the log must read every UCI descriptor up to the clamped count exactly once, all of
them before the first candidate descriptor, every candidate descriptor exactly once, nothing
outside the two tables, and no burst over 16 beats or across 4 KB. A slot whose two tables
share addresses is left to its records.

- ``test-top-uci`` runs bit-exact slots from ``atl_model.vectors top --kind uci`` until
  ``TB_UCI_COUNT`` UCI codewords (500 in CI) are placed, 1 to 16 jobs a slot on disjoint store
  CCEs. The codes start with the corners: A = 19 and 20 (CRC6 and CRC11), K = 25 at E = 214
  and 215 (without and with the weight bit), the smallest E at K = 18, 25 and 31, E = 8,192 at
  N = 256 and 512, and K = 64 at E = 8,192. Three codes follow for every rate-matching mode at
  every N, and a pair at the edge between puncturing and shortening (E = ceil(16K/7) and one
  less, at one N) for each N from 64 to 512. Random codes with A from 12 to 140 and E up to
  8,192 fill the rest. The channel is AWGN from 3 dB below to 3 dB above the code's reference
  Es/N0, with 8% of the jobs on noise alone and 4% saturated. About 15% of the slots also hold
  a PBCH job, 10% hold DCI candidates and 5% have a UCI table that crosses 4 KB. The list size
  and early termination are drawn per job and per slot.
- ``test-top-ucicases`` runs the directed slots of ``atl_model.topcases ucicases`` (table
  below). The generator fails when the model does not give the outcome a slot relies on, and
  the rate-matching rule that the generators aim with must agree with the model's
  ``uci.code_params`` for every job.
- ``test-top-latency-uci`` measures one UCI job with A = 140, E = 576 at L = 8 after a reset,
  with an empty construction cache, from the edge that completes the ``SLOT_START`` write to its
  record's write response, and fails above 1,400 cycles. Its name starts with ``test-top-`` so
  that ``.ci/run`` starts it after the testbench build, as it does the other top-level tests.

N = 32 has no puncturing, because K is at least 18 and puncturing needs 16K <= 7E, so E above
32. Every other mode exists at every N from 32 to 512.

.. list-table::
   :header-rows: 1

   * - Review row
     - Slots
     - What must hold
   * - U1
     - ``u1_edges``, ``u1_largest_n256``, ``u1_largest_n512``
     - K = 18 with E = 33 (N = 32), K = 31 with E = 70, K = 40 with E = 140, and the largest E of
       every N (36, 72, 144 and 8,192 twice) decode ``FOUND`` with the payload sent
   * - U2
     - ``u2_k18``, ``u2_k25``, ``u2_k31``
     - E = K + n_PC - 1 is ``INVALID`` with its CCEs written, and E = K + n_PC decodes
       ``FOUND``, at K = 18, 25 and 31
   * - U3
     - ``u3_n256``, ``u3_n512``
     - E = 5N + 1 and E = 8,192 with saturated codeword LLRs of both signs decode ``FOUND``,
       beside jobs whose LLRs are all +127 or all -127
   * - U4
     - ``u4_count17``, ``u4_count255``, ``u4_both_truncated``
     - 16 records, one ``CNT_TABLE_OVERRUN`` count and the cause, no descriptor past the
       sixteenth read, and one count when the table count of 65 is truncated too
   * - U5
     - ``u5_full``
     - 64 candidates, both PBCH jobs and 16 UCI jobs. After the slot end ``STATUS[15:8]`` reads
       one word per record, one drain through ``STATUS_POP`` gives every word once,
       ``CNT_FIFO_OVERFLOW`` stays 0, and every record equals the model's

The other directed slots are:

- ``uci_desc_error``: read errors on UCI descriptors 0, 5 and 9 of 16, in a table that crosses
  4 KB after descriptor 5, so that descriptor 9 is in the second burst.
- ``uci_invalid``: A of 11, 141 and 0, E of 8,193 and 16,383, N = 1,024 (A = 60, E = 600), E
  below K and a run of CCEs past 127, some with their CCEs written and some without, beside a
  job that decodes.
- ``uci_llr_missing``: a CCE missing inside one job and at the end of another.
- ``uci_count0``: a UCI count of 0 with a UCI table in memory beside a table job.
- ``uci_overlap``: UCI jobs on a PBCH job's CCEs, on a candidate's CCEs and two on the same CCEs.
- ``uci_budget``: a budget half way through UCI 0, measured from a whole run of the slot. UCI 0
  must report ``BUDGET`` with its list size and fewer cycles than the whole decode, UCI 1
  ``BUDGET`` undecoded, ``CNT_BUDGET`` one and the cause set.
- ``uci_qchannel``: a request a third into UCI 0, denied with ``CTRL[0] = 1`` and accepted after
  a drain with ``CTRL[0] = 0``. Both runs must give the model's records.
- ``uci_reset``: resets at the UCI descriptor burst, half way from the last descriptor beat to
  the decode start, at 30, 60 and 90% of the decode and at the record's write address. After
  each, an APB read of ``ID`` and a stream beat come in the first cycle after reset, the
  registers (the UCI table registers included) and counters must read their reset values, and
  the slot runs again in full against the model.

The UCI job counts of ``test-top-uci`` and the result of ``test-top-ucicases`` are in the
Measured results section of the project overview. At seed 1 on ``1a3142e`` these runs gave
the following check counts:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``test-top-uci``
     - 7,589 passed, 0 failed
   * - ``test-top-pbch``
     - 1,166 passed, 0 failed
   * - ``test-top-bitexact``
     - 2,800 passed, 0 failed

Early-termination invariant
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-top-etinv`` decodes every candidate twice, in two single-candidate slots that differ
only in ``SLOT_CFG[1]``. The candidates take turns in three kinds:

- Noise-only candidates of every AL, with A drawn over its range, at the code's reference Es/N0.
- Codewords at the Es/N0 where the model gives BLER 1e-2, from the accuracy search with 400
  codewords per step.
- Codewords at the Es/N0 where the model, starting at L = 2 with escalation, gives BLER 1e-3,
  from the energy derivation at 500 noise-only candidates and 2,000 codewords per step.

The codewords use the three accuracy codes (A = 40 at AL 1 and 4, A = 100 at AL 8). The list
size cycles through 2, 4, 8 and 2, and escalation is on with the derived threshold, 65535 or a
random value. Each pair must agree in the status, escalated flag and list size of every record
and in every field but the cycles of a FOUND record, and both slots are checked against the
model. The test takes the escalation rule only from the model's records, and the generator fails
when those records break the invariant. CI runs 36 pairs, and
``make test-top-etinv TB_ETINV_COUNT=1000`` runs 1,000. ``TB_ETINV_PBCH_COUNT`` (12 by default)
PBCH pairs follow, on noise and on codewords near the decoding threshold, and then
``TB_ETINV_UCI_COUNT`` (12 by default) UCI pairs, one job a slot with A and E drawn at random
(E up to 1,200), on noise and on codewords from 3 dB below to 0.5 dB above the code's reference
Es/N0. A found UCI record must be the same in both modes. The result of the 1,000-pair run is
in the Measured results section of the project overview.

Resets in mid-decode
~~~~~~~~~~~~~~~~~~~~

Forks cannot be seen at the ports, so ``make test-top-midreset`` places each reset by its cycle
offset from the start of a decode. The memory, stream and APB models add no wait states or gaps,
so a slot repeats with the same timing. A measuring run gives the decode start (the first record
address minus that record's cycles field, counted from the last descriptor beat) and length.
Each slot is measured twice and the second run counts, because every reset run finds its code in
the construction cache. The resets fall at these offsets from the decode start, plus 0 to 4
cycles from the seed so that they meet different cycles of a fork:

- Tree walk at 30, 45, 60, 75 and 90% of an L = 8 decode at N = 512 (A = 140, AL 8, early
  termination off), where most forks lie in the second half.
- Escalated decode at 15, 40, 65 and 90% of the second decode, with the same L = 2 candidate
  measured with escalation off and on.
- Q-channel drain in a slot of four AL 8 jobs at L = 8. The request comes a third into the first
  job and the reset 2, 25 and 50% of that job later, while ``qaccept_n`` must still be high.

The test fails when no path enable is on at a reset inside a decode. After each reset an APB
read of ``ID`` and a stream beat come in the first cycle, the Q-channel outputs, registers and
counters must be at their reset values (the Reset and Q-channel sections of the interface
specification), and the interrupted slot runs again in full against the model. The test also
checks a deny with ``CTRL[0] = 1`` and a drain with ``CTRL[0] = 0`` in mid-decode of the same
slot.

Merges at full descriptor rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-top-mergerate`` runs five slots from a memory without wait states:

- Jobs of 3, 5, 4, 8 and 3 entries at the table start, across the first 16-entry burst and at
  the end of a 64-entry table, with near misses in between (the AL 8 job's CCEs under another
  ``c_init``, and invalid entries).
- 64 entries in eight jobs of eight.
- Seven jobs of 3 to 7 entries, all back to back.
- Jobs of 12 and 9 entries, in which the RNTIs repeat after eight entries.
- A noise-only job of three entries at L = 2 whose escalation metric equals the threshold, which
  must stay at L = 2, and a lone noise-only job of the same AL with a lower metric, which must
  escalate.

In the first four slots each entry of a job lists one RNTI and the DCI carries the RNTI of the
middle entry, so that entry alone reports ``FOUND``. Every record is checked against the model,
and the entries of a job must report the same cycles and have their write responses within one
decode.

Requests that meet
~~~~~~~~~~~~~~~~~~

``make test-top-meet`` drives two requests onto one address or resource and checks the outcome
that the Requests that meet section of the interface specification gives. The decoded slots come
from ``atl_model.topcases meet``, the other expectations from the register map and the
descriptor rules, and every run repeats with the same timing. The directed cases are:

- Two ``SLOT_START`` writes back to back, a start without ``pstrb[0]``, and a change of half
  with a start followed by a start on each half while both contexts are busy.
- The next slot's registers written while a slot decodes, its RNTIs last, ``SLOT_START`` right
  behind them and junk in the next transfers. The second slot moves the AL 8 DCI to another RNTI
  index, drops the AL 4 DCI's RNTI and changes list size and early termination.
- A slot whose half is rewritten while it is sealed, with two beats taken, the stream held and
  the next slot seeing only the new packets.
- Descriptor errors on the first entry of a job, on the only entry listing the DCI's RNTI and on
  the first beat of the second burst, with every response turned to ``DECERR`` or ``EXOKAY`` at
  the block's inputs and one record write failing.
- Q-channel requests with a start pending under both ``CTRL[0]`` settings, register writes
  while stopped that wait for the controller's wake, a start during a drain, a request
  withdrawn during a drain that a descriptor read holds open, and a budget that runs out while
  stopped.
- Reset with both contexts busy and two beats held, followed by the register reset values and a
  start on each half.

Where the meeting cycle cannot be placed from the ports, one request moves a cycle at a time
across the other. Each run is checked against the rule for the order that the ports show,
nothing may be lost or counted twice, and the outcome must change once. The sweeps cannot tell
on which side of the crossing the meeting cycle itself falls, because the latency from a port
event to a cause, a counter or the FIFO is not specified. At seed 1 they give:

- A packet racing the start that seals its half (start moved over ten cycles) belongs to the
  slot when its last beat is taken up to one cycle after the start's edge, and to the next fill
  from two cycles on.
- With a W1C of ``STREAM_ERR`` and a clear of ``CNT_STREAM_ERR`` moved over 21 cycles across the
  error of a packet without ``tlast``, the cause survives a W1C issued one cycle later than the
  last clear that the count survives. That is the specified order if the error moves both at one
  edge, because the cause wins its meeting and the clear wins the other.
- With a ``STATUS_POP`` of a full FIFO moved from 19 cycles before to 41 cycles after the write
  response of one more record, pops up to the response edge leave room for the word, and later
  pops find it dropped and counted.
- With the budget moved by one cycle over the last 60 of a three-job slot whose last write
  response comes 2,106 cycles after the start, the last ``BUDGET`` record comes with a budget of
  2,094 cycles and the slot is counted up to 2,107 cycles, so for 13 budgets the slot is
  counted with no record changed. The test requires the count for every budget up to one cycle
  after the response edge and for no later one.
- A second start on the half of an empty slot, moved over 24 cycles, is accepted from two cycles
  after the first.

The check count of the run is in the Measured results section of the project overview.

Slow subordinates and the budget at the slot end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AXI bounds no latency, so the block must finish a slot under any legal subordinate with the
checkers bound. ``make test-top-slowaxi`` runs the slots of ``atl_model.topcases slow`` on a
memory model whose ready and valid signals can be held back:

- One AL 2 candidate with write responses 4,500 cycles late, with ``awready`` or ``wready``
  low for 6,000 cycles, with ``arready`` low for 20,000 cycles and with read data 20,000 cycles
  late.
- A slot of four candidates, both PBCH jobs and two UCI jobs with random ready and latency, write
  responses 4,100 to 4,500 cycles late and ``arready`` and each R beat held back 4,200 cycles,
  then again with ``awready`` and ``wready`` held 4,200 cycles too.
- Four AL 16 candidates at L = 8 with ``rst_n`` low for one edge at six points 20 to 160 cycles
  after the start, while the first job is gathered, and one-edge resets while a write response
  is outstanding and while ``arready`` is held low.

After each reset an APB read of ``ID`` and a stream beat come in the first cycle, the registers
and counters must read their reset values, and the slot runs again. Every slot is compared with
the model on every record, status word, counter and on ``IRQ_STATUS``.

``make test-top-slowbudget`` places the budget by the port timing of the slot. Write responses
come 200 cycles after the write. Each slot (one AL 2 candidate, the mixed slot above and the four
AL 16 candidates) runs twice without a budget, and the second run gives the cycles from the
accepted start to the last record's last W beat and to the last write response. Budgets that
run out 30 cycles after the last record, half way to the response and 30 cycles before it must
count the slot and raise ``BUDGET`` with every record as the model gives it. A budget that runs
out 30 cycles after the last response must not. The budget then moves by one cycle from four
cycles before the edge of the last response to four after it. The slot ends at its release
decision two cycles after that edge, so budgets up to one cycle after the edge must be counted
and later ones must not. The model writes each slot twice, once with the counts and causes of a
budget that ran out before the slot end, and every run checks that the timing repeated.

``make test-top-budgetpair`` runs the two slots of ``atl_model.topcases budgetpair`` on both
contexts. The first has eleven entries, PBCH job 0 and a UCI job on half 0, and the second has
four entries, PBCH job 1 and a UCI job on half 1. The second start is accepted 300 cycles after
the first and waits behind it. The testbench takes the edge of each accepted start from the APB
ports and sets the second budget so that it runs out ``d`` cycles after the first, for ``d``
from -3 to 3, while the first slot still decodes. The first budgets are 700, 850 and 1,000
cycles and one half and three quarters of the first slot's length without a budget. One more
sweep swaps the halves, with a first budget of a third of that length and the second start a
sixth of it after the first. Counters and causes are cleared before every pair. ``CNT_BUDGET``
must count each slot whose budget ran out by one cycle after the edge of its last write
response, which is both slots in every run, and ``BUDGET`` must be raised. ``SLOT_DONE``, the
other counters, the records and the status words must be those of the model. The model does
not time the decoder, so it writes each slot whole and once per budget stop the specification
allows (before each job, in its first decode, and in its second when the job escalates), and
the records seen must equal one of those outcomes in full.

Register reset and the status FIFO head
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both tests take the reset values and writable bits from the register map and the decoded slots
from ``atl_model.topcases slow``. Every access after a reset has its setup phase in the first
cycle after it, and the rest follow back to back. With ``qreq_n`` high that access must
complete at the third edge after reset with one wait state. With ``qreq_n`` low through reset
and raised 6 to 40 cycles later, it must wait until the block runs.

``make test-top-resetregs`` sets every writable register to a value other than its reset
value, reads them back, resets the block and reads every register against the register map:

- Each of the 57 registers is read first after each of six resets: one, two and 37 edges, each
  with ``qreq_n`` high and with ``qreq_n`` low.
- The same six resets then hit a block with every cause set, both contexts busy and both halves
  sealed, the FIFO full after dropped words, and every counter above zero except
  ``CNT_START_REFUSED``, which the registers cannot reach, and ``CNT_ESCALATED``.
- ``SLOT_START`` as the first access after reset must start one slot of reset values, which
  ends without an AXI request and raises ``SLOT_DONE`` alone.
- A case slot then runs with only the registers that differ from reset written, the first in
  the first cycle after reset and its packets beside them. The programmed values left behind
  (a budget of 64 to 400 cycles, ``NS_SLOT_CFG`` naming half 1 with early termination and
  escalation, enabled PBCH jobs, a floor of 65535, a UCI count) would each change the records,
  counters or causes that the model gives.
- A write whose setup phase is sampled by the edge that ends reset, or by the last edge of
  reset, must complete at the third edge after reset with two or three wait states and take
  effect, and a ``SLOT_START`` written that way starts a slot of reset values.

``make test-top-statusfifo`` keeps the record addresses in the order of their write responses.
Every word read from ``STATUS_POP`` must be the next one in that order, with the entry, status,
RNTI index, PBCH and UCI bits of the model's record and the slot's sequence number. Once the
block is quiet, ``STATUS[15:8]`` must equal the words pushed less those read and dropped. When
``STATUS`` and ``STATUS_POP`` alternate back to back, a ``STATUS`` read that shows a word makes
the next pop valid, and the level plus the words read never falls and never exceeds the write
responses seen. The cases are:

- A pop moved over 36 cycles from the write address of one record answered 20 cycles after its
  data, with back-to-back pops after it, with no, one or two words held and with ``STATUS``
  reads between the pops. With none held the first pop must read empty up to one point and the
  word from there on.
- Back-to-back pops from the start of the mixed slot and of the four AL 16 candidates on a
  memory with random latency, and of 64 invalid entries pending beside the mixed slot.
- A pop that waits in Q_STOPPED with five words held, once with the clock running and once with
  the clock stopped until the controller's wake, and back-to-back pops through a drain in the
  AL 16 slot. The waiting pop must return the head and remove exactly one word.
- A pop moved over 36 cycles across the acceptance of a drain that waits for the write response
  of one record, the FIFO empty before it. A pop that waits in Q_STOPPED reads the FIFO as it
  stood in the cycle before its completing access phase, after the drain, so it must return the
  record's word.
- A full FIFO (level 128) that drops the eight words of the mixed slot, 127 words and two
  records of which the second is dropped, back-to-back pops from full while 64 records push,
  and a pop moved over 17 cycles across the push of one more record. Words read and words
  counted by ``CNT_FIFO_OVERFLOW`` must add up to the records written.
- Resets of one, two and 37 edges with ``qreq_n`` high and low while the FIFO holds 1, 70 or
  128 words, and a one-edge reset moved over 17 cycles across a push. The FIFO must read empty
  at the first access after reset, and later slots give only their own words.

At seed 1 on ``9eebc5c`` the sweeps place pops on both sides of each push:

- After a push into an empty FIFO the first pop reads the word from a gap of 22 cycles on.
- The read of the last held word completes from 20 cycles before to 15 cycles after the new
  word's write response (18 before to 17 after with two words held).
- In the drain sweep, the pops at gaps 23 to 35 wait in Q_STOPPED. The drain through the AL 16
  slot is accepted after two of its four write responses.
- The full FIFO drops the extra word for pops at gaps of 21 cycles and more.

The check counts of ``test-top-resetregs`` and ``test-top-statusfifo`` are in the Measured
results section of the project overview.

Accuracy
--------

``make accuracy`` runs the model alone, without the RTL, on three DCI codes and the PBCH code at
L = 8, and ``make accuracy-pbch`` on the PBCH code alone. For each it
finds the Es/N0 where the floating-point peer has BLER 1e-2, in steps of 0.25 dB with log-linear
interpolation, and the bit-exact BLER there must be at most 1.5e-2. Both decoders take the same
4,000 codewords per step.

.. table:: Accuracy, ``make accuracy``

   =============  =================  ==============
   Code           Peer at BLER 1e-2  Bit-exact BLER
   =============  =================  ==============
   A = 40, AL 1   3.06 dB            0.0126
   A = 40, AL 4   -4.30 dB           0.0117
   A = 100, AL 8  -4.35 dB           0.0099
   PBCH           -7.98 dB           0.0121
   =============  =================  ==============

The PBCH point draws N_ID^cell, v, the ``L_max`` class and the store position at random, uses
the floor at its reset value and counts a codeword as correct when the recovered payload equals
the one sent. Its float peer checks the PBCH CRC with no leading ones and no RNTI. The crossing
is interpolated between -8.00 dB (float 0.0107) and -7.75 dB (0.0050), where 4,000 codewords
leave a spread of about 15%.

Energy
------

The top-level testbench counts SC-datapath enabled cycles as the sum of the power unit's path
enables over a slot, and a decode on every rise of the slot 0 enable. Each energy slot holds one
candidate, so a slot with two decodes escalated, and every slot's decode count must equal the
model's. We measure two figures with one threshold per AL:

- Noise-only candidates of every AL, with A drawn over its range, carry Gaussian noise at the
  stream scaling of the code's reference Es/N0 (``stimulus.reference_snr``). Each is decoded
  starting at L = 2 with early termination and escalation, and again at L = 8 without early
  termination. The mean of the per-candidate ratio of enabled cycles over all noise-only
  candidates must be at most 0.50.
- Codewords at the Es/N0 where the model, starting at L = 2 with escalation, gives BLER 1e-3,
  for A = 40 at AL 1 and 4 and A = 100 at AL 8. The share of escalated candidates must be at
  most 0.10 at each of the three points.

Each AL's threshold is the 40th percentile of the model's L = 2 escalation metrics of that AL's
1,000 noise-only candidates, so at most about 40% of them escalate. Jobs that start at L = 4 and
escalate for a merged L = 2 entry have a second threshold per AL, the 40th percentile of the
L = 4 metrics of the same candidates. ``make energy-threshold`` computes both sets and the three
operating points (20,000 codewords per Es/N0 step of 0.25 dB, log-linear between steps).

``make energy`` then runs 1,000 noise-only candidates and 1,000 codewords per point through the
top level, and fails when it sees fewer noise-only pairs or codewords or when a figure has no
candidates. 200 other-RNTI DCIs per point and 200 all-saturated AL 16 noise candidates are
checked against the model without a target. The model gives both figures on 5,000 noise-only
candidates and 20,000 codewords per point, counting live paths summed over the decoded leaves
because it has no cycle timing. The target passes or fails on the four checks at the top level
and in the model and on the decode counts. The figure of each AL alone, and in the model that of
jobs that start at L = 4, are printed as information. The top-level energy slots never start at
L = 4 with an L = 2 entry, so the L = 4 thresholds reach the top level only in
``test-top-multi``, at random values.

``make test-energy`` in CI derives its own thresholds from smaller sets and runs 20 noise-only
candidates, 12 codewords per point, 6 other-RNTI DCIs per point and 12 all-saturated candidates,
with the same top-level checks and at least one candidate per set.

``make energy-threshold`` gives these thresholds:

.. table:: Escalation thresholds, ``make energy-threshold``

   =================  ====  ====  ====  ====  =====
   Jobs               AL 1  AL 2  AL 4  AL 8  AL 16
   =================  ====  ====  ====  ====  =====
   Start at L = 2     0     6     14    25    47
   Start at L = 4     0     3     6     10    25
   =================  ====  ====  ====  ====  =====

More than 40% of the AL 1 noise metrics are 0, so the AL 1 threshold is 0 and AL 1 never
escalates. The BLER 1e-3 points of list size 2 with escalation are 4.614 dB (A = 40, AL 1),
-2.707 dB (A = 40, AL 4) and -3.294 dB (A = 100, AL 8).

The two figures of the target, at the top level and in the model, are in the Measured results
section of the project overview. The information figures per AL are these:

.. table:: Noise-only figure per AL, ``make energy``

   =====  ===============  ====================
   AL     Top level        Model
   =====  ===============  ====================
   1      0.083 (200, 0)   0.072 (1,000, 0%)
   2      0.480 (200, 86)  0.435 (1,000, 39.8%)
   4      0.530 (200, 85)  0.494 (1,000, 39.7%)
   8      0.498 (200, 79)  0.506 (1,000, 40.9%)
   16     0.497 (200, 78)  0.465 (1,000, 36.0%)
   =====  ===============  ====================

The figures are mean ratios to a full decode, with the candidates and the escalated ones in
parentheses, and the model's are in path-leaves. The noise-only slots take 2,489 path cycles on
average, against 5,289 for the full decodes. One of the 600 other-RNTI DCIs escalates (at AL 8)
and 52 of the 200 all-saturated AL 16 candidates do, as the model predicts. In the model, jobs
that start at L = 4 on noise spend 0.246, 0.644, 0.718, 0.734 and 0.747 of a full decode for
AL 1 to 16, with 0%, 40.1%, 39.4%, 40.8% and 42.0% escalated.

At each BLER 1e-3 point the model also counts the L = 2 failures, those of them that L = 8
decodes and, of these, those that escalate. The last two columns give the BLER at the Es/N0
where the floating-point peer has BLER 1e-2 (see Accuracy).

.. table:: Failures and BLER at the operating points, model, ``make energy``

   =============  ==============  =======  =========  ==========  ======
   Point          L = 2 failures  L = 8    Escalated  L = 2 with  L = 2
                  at BLER 1e-3    decodes             escalation  alone
   =============  ==============  =======  =========  ==========  ======
   A = 40, AL 1   20              19       0          0.0595      0.0595
   A = 40, AL 4   33              33       5          0.0750      0.0875
   A = 100, AL 8  49              49       34         0.0352      0.0830
   =============  ==============  =======  =========  ==========  ======

``make energy-distributions`` runs on the same thresholds and operating points with 2,000
noise-only candidates, 200 all-saturated AL 16 candidates and 20,000 codewords per point, and
gives the share of failed L = 2 decodes that escalate. It has no target. Its failure counts
differ from those of ``make energy``, because it draws its own codewords.

.. table:: Escalation of failed L = 2 decodes, ``make energy-distributions``

   ==========================================================  ==========================  =================================
   Population                                                  Failed at L = 2             Escalated
   ==========================================================  ==========================  =================================
   Noise-only, all ALs                                         2,000                       32.2%
   Noise-only, AL 1, 2, 4, 8 and 16                            400 each                    0%, 41.2%, 43.8%, 38.3% and 37.5%
   All-saturated AL 16                                         200                         26.0%
   A = 40, AL 1, failures that L = 8 decodes                   25                          0%
   A = 40, AL 4, failures that L = 8 decodes                   40                          22.5%
   A = 100, AL 8, failures that L = 8 decodes                  75                          64.0%
   Other-RNTI DCIs, A = 40 AL 1, A = 40 AL 4 and A = 100 AL 8  20,000, 19,999 and 20,000   0%, 0.1% and 0.4%
   ==========================================================  ==========================  =================================

Formal
------

SymbiYosys proves at small sizes that the scheduler gives exactly one record per entry and that
no live path writes a path memory another live path owns, and at full size that the result
writer puts every record on AXI exactly once. ``make formal`` runs every proof,
``FORMAL_JOBS`` at a time (2 by default), and fails if any proof fails. Only a PASS counts, and
a proof that is undecided at its 20-minute limit times out and fails. ``make print-formal``
lists the 13 proofs, and ``.ci/run`` runs every one of them as a job of its own. Their result
is in the Measured results section of the project overview.

.. table:: Formal proofs, ``make formal``

   ============================  ==============================  ======================  =========
   Target                        Size                            Engine                  Depth
   ============================  ==============================  ======================  =========
   ``formal-sched-safe``         4 entries, 2 UCI jobs           smtbmc bitwuzla         17
   ``formal-sched-safe_two``     2 entries, 1 UCI job            smtbmc bitwuzla         19
   ``formal-sched-live``         1 entry, 1 UCI job, prompt      smtbmc bitwuzla         21
   ``formal-sched-live_uci``     no entry, 2 UCI jobs, prompt    smtbmc bitwuzla         21
   ``formal-sched-reach``        2 entries, 1 UCI job, prompt    smtbmc bitwuzla, cover  24
   ``formal-core-prove_l4_n32``  L_MAX 4, N_MAX 32               abc pdr                 unbounded
   ``formal-core-prove_l2_n64``  L_MAX 2, N_MAX 64               abc pdr                 unbounded
   ``formal-core-reach``         L_MAX 4, N_MAX 32               smtbmc bitwuzla, cover  30
   ``formal-out-safe``           full size                       smtbmc bitwuzla         unbounded
   ``formal-out-live``           full size, stalls of 2 cycles   smtbmc bitwuzla         unbounded
   ``formal-out-live_free``      full size, any stalls           smtbmc bitwuzla         30
   ``formal-out-reach``          full size                       smtbmc bitwuzla, cover  40
   ``formal-out-reach_fair``     full size, stalls of 2 cycles   smtbmc bitwuzla, cover  30
   ============================  ==============================  ======================  =========

The scheduler sizes are the largest table count (``TableCountMax``) and UCI count
(``UciCountMax``) of a slot. Both PBCH jobs of a slot are free in every scheduler proof.

Scheduler
~~~~~~~~~

The scheduler harness drives ``atl_sched`` through its ports only, with free responders that
keep the rules of the specification:

- Slot starts follow the register rules. A start takes the lower free context and is shown until
  its context is busy, with at most ``TableCountMax`` entries per table and at most
  ``UciCountMax`` UCI jobs.
- The AXI subordinate answers bursts in order, with any data and any response.
- Rate recovery, construction and the decoder each take one job at a time and end it with one
  done pulse or drop it on a cancel. Results, escalation and list sizes are free.
- The result writer keeps up to three records in flight until their write responses.

The safety properties hold in every cycle. Every record belongs to an entry of the head slot's
table and no entry gets two records (``a_record_once``, ``a_record_in_table``), records are
written only while the head slot is busy (``a_record_head_busy``), slots end in start order
(``a_release_in_order``) and a slot ends only with one record for every entry, every enabled
PBCH job and every UCI job of its count (``a_release_complete``). PBCH records go only to rows
64 and 65 and UCI records only to rows 66 to 81, never twice. The head slot is kept from the
slot ports alone. The PBCH job registers of each slot are free, and the harness runs the
scheduler with ``PBCH_SETTLE`` = 1, because its written map is a free input, so that PBCH and
UCI records fall within the depths.

Progress is checked with rate recovery, construction and the decoder prompt (answering in every
cycle in which they are waited on) and no power hold. The AXI subordinate and the result writer
stay free, because the specification bounds neither. A busy head slot must see a handshake on
one of the scheduler's ports (a descriptor, a preparation request or done pulse, a decode start
or end, a record or its release) within ``GapCyclesMax`` own cycles (``a_head_progress``), and a
head slot with every record taken must end within ``ReleaseCyclesMax`` = 6 own cycles
(``a_release_prompt``). A cycle is not counted while the scheduler waits on the subordinate (an
address refused, or a burst owed data) or on the writer (a record refused, or a write response
owed once the head slot has every record). A job escalates at most once and every entry gets
one record, so this bounds the slot.

Each scheduler proof starts from reset, so depth D covers every trace of D cycles. The first
slot can start at step 2 and its first descriptor arrives at step 5 at the earliest. Both
64-entry candidate tables are unrolled in every step, so the depths are the largest that finish
well inside the time-out.

- ``formal-sched-safe`` covers the fetch, validation and merging of a four-entry table, empty
  slots, slots of invalid entries and the overlap of both contexts.
- ``formal-sched-safe_two`` covers complete slots of two entries.
- ``formal-sched-live`` (``GapCyclesMax`` = 14) covers every gap that starts by step 6, the
  cycle after the first descriptor can arrive. The bound allows for the cycle that the read of
  the candidate macro adds to dispatch.
- ``formal-sched-live_uci`` (``GapCyclesMax`` = 10) checks the same progress on slots with no
  table entry and up to two UCI jobs.
- ``formal-sched-reach`` reaches a full two-entry slot (``c_full_slot``), two ended slots
  (``c_two_slots``), a gap of 12 cycles, two below the bound (``c_gap_near``), a slot with
  a PBCH record (``c_pbch_slot``, at step 15), the end of a slot with UCI jobs
  (``c_uci_slot``) and the decode start of a UCI job (``c_uci_decode``).

Core
~~~~

The core harness holds the SC controller, its node datapath and the partial-sum unit. The path
manager and the CRC unit are replaced by free inputs within their interfaces:

- A metric step is answered by the identity map. A fork step is answered by any list of one to L
  slots whose parents were live, at least three cycles after the previous map.
- The CRC unit's ready, check_idle, fail and result inputs are free.
- The frozen map is free, and the node classes read with it come from ``atl_cons_node``.
- The decode parameters are held from the start to the result, with N from 32 to N_MAX.

The harness tracks which array holds each path's data from the survivor maps and write strobes,
not from the pointer rows. Every information map, including the forks inside a node, gives each
new path its parent's arrays, and an LLR write makes the written stage the path's own. A node
commit makes the commit stage of every live slot its own and reads the left sums of the stages
from the node's size up to the commit stage.

.. table:: Core properties

   =========================  ====================================================================================
   Property                   Meaning
   =========================  ====================================================================================
   ``a_llr_write_exclusive``  No path writes an LLR array that another live path still owns.
   ``a_llr_read_owned``       An f or g operation reads the LLRs that the path owns, intact.
   ``a_node_owned``           Every slot of an information node steps on its origin's input, which is the intact
                              array the slot owns at the node stage.
   ``a_ps_write_exclusive``   A commit writes the partial sums of exactly the live slots.
   ``a_ps_commit_apart``      A commit never comes in a map cycle.
   ``a_ps_write_stage``       A commit writes a stage below the size of the arrays.
   ``a_ps_commit_owned``      A commit reads intact owned left sums at every stage it combines.
   ``a_ps_read_owned``        A g operation reads the partial sums that the path owns, intact.
   =========================  ====================================================================================

PDR proves all eight unbounded at both sizes. It does not close the read, commit and range
checks on their own, so each is proved together with a stronger form that holds in every cycle
of a decode:

- The pointer rows of the LLR arrays and of the partial sums equal the harness's owners.
- Every LLR stage from the walk's operation stage to n - 1 is intact for every live path.
- Every stage whose left sums a later commit combines is intact for every live path. These
  stages follow from the commits alone, because a writing commit clears the stages it combines
  and sets its own.
- The walk stays inside the code (leaf index below N, operation stage from 1 to n, node stage at
  most the operation stage), so a commit that writes completes a stage below n.
- ``a_node_owned`` holds from the node's capture to its last map, with no LLR write in that
  time.

The covers of ``formal-core-reach`` reach a second fork, an LLR read through another slot's
array, a commit that combines another slot's left sums, a fork after the first step of a node
with a clone in the last slot, a node commit that combines left sums above the node's stage and
the end of a decode.

Result writer
~~~~~~~~~~~~~

The result writer harness drives ``atl_out`` through its ports, with the package sizes of the
block:

- Records come from a free source, with any address, payload and tail in any cycle.
- The AXI subordinate takes addresses and data beats in any cycle. A burst's beats may be taken
  before its address, as AXI4 allows. A write response, with any code and ID 0, is given in
  order and only for a burst whose address and second beat were both taken, and it is held
  until taken.
- The status FIFO is popped in any cycle in which it is not empty.
- Reset is held in the first cycle and may come again at any edge. The subordinate is reset with
  the writer.

The harness counts the records taken, the addresses taken, the bursts whose second beat was
taken and the write responses, each modulo 16. One record, chosen freely as it is taken, is
followed through the channels, and its place in the order of records names its address, its
burst and its response.

.. table:: Result writer properties

   =====================  ===================================================================================
   Property               Meaning
   =====================  ===================================================================================
   ``a_aw_stable``        An address shown and not taken is shown again with the same ``awaddr``.
   ``a_aw_fields``        Every address has ID 0, ``awlen`` 1, ``awsize`` 4, ``INCR``, cache ``4'b0011``,
                          prot 0 and its low five bits zero.
   ``a_w_stable``         A beat shown and not taken is shown again with the same data and ``wlast``.
   ``a_w_strobes``        Every beat has all strobes set.
   ``a_w_two_beats``      ``wlast`` is high on every second beat since reset and low on the others.
   ``a_aw_counted``       An address is shown only for a record taken and not yet addressed, and at most
                          four records are owed one.
   ``a_w_counted``        A beat is shown only for a record taken whose burst is not complete, and at most
                          four records are owed one.
   ``a_b_counted``        ``bready`` is high only while a record waits for its response, and at most four
                          records are in flight.
   ``a_idle_exact``       ``res.idle`` is high exactly when every record taken has its response.
   ``a_aw_address``       The followed record's address is its own, with the low five bits cleared.
   ``a_w_data``           Its two beats carry it in the layout of the Results table of the specification.
   ``a_status_counted``   Every response pushes one status word, unless the FIFO is full and not popped in
                          that cycle (the FIFO level is checked against that count).
   ``a_response_events``  ``FIFO_OVERFLOW`` and ``RESULT_ERR`` pulse in the cycle after such a response.
   ``a_found_events``     The followed record's response raises ``DCI_FOUND`` or ``PBCH_FOUND`` by its
                          status and PBCH flag.
   ``a_response_bound``   The followed record's response is taken within 7 own cycles of the record.
   ``a_intake_bound``     A record offered waits at most 3 own cycles to be taken.
   =====================  ===================================================================================

Together these give each record exactly one burst: no address or beat runs ahead of the
records, the order gives each burst its record's address and data, and every record's
response, which needs its address and its second beat, arrives within the bound. The recovered
payload in bits 31:0 of a found PBCH record is not compared, because ``a_pbch_payload`` checks it
by encoding it again in simulation.

Both proofs are k-induction, at depth 12 for ``formal-out-safe`` and 24 for ``formal-out-live``.
Induction needs four more assertions that read the writer's internals, and they have no twin.
``a_queues_match`` ties the levels and pointers of the address, data and response queues and the
beat register to the counts, and ``a_track_held`` places the followed record's address, beats
and status in those queues. PDR did not finish the safety proof in 10 minutes without them.
``a_status_ptrs`` ties the status FIFO's write pointer to its read pointer and level, and
``a_status_head`` requires ``stat_data`` to equal the word at the read pointer, so the safety
proof shows that the head register gives the read select's word.

The two bounds count only the writer's own cycles. A cycle is not counted while the subordinate
refuses an address or a beat, or owes the response of the oldest record in flight, whose
address and second beat it has taken. AXI bounds none of these waits, so the bounds hold for a
subordinate of any latency. Induction closes only with the stalls bounded, so
``formal-out-live`` assumes a fair subordinate, which takes an address or a beat and gives a due
response at most ``StallMax`` = 2 cycles after it could. ``formal-out-live_free`` checks the same
bounds to depth 30 with no such assumption. Both bounds are the smallest that hold. A bound of 6
or 2 fails, and ``formal-out-reach_fair`` reaches each bound less one (``c_response_near`` and
``c_intake_near``). ``formal-out-reach`` reaches four records
in flight (``c_four_in_flight``), a data burst two ahead of the addresses (``c_w_ahead``), a found
PBCH record's response (``c_tracked_answered``), a response after a reset that dropped records
in flight (``c_after_reset``) and the wrap of the counts (``c_wrap``, at step 36).

Simulation twins
~~~~~~~~~~~~~~~~

Every proved property is also a concurrent assertion in a unit checker, in the proof's own form
and under its own name, and runs in every unit and top-level test that binds the checker. The
scheduler's twins are in ``atl_sched_chk``. Those of the core are in ``atl_sc_chk``
(``a_llr_write_exclusive``, ``a_llr_read_owned``, ``a_node_owned`` and ``a_ps_write_stage``) and
in ``atl_psum_chk`` (the other four, with ``a_ps_commit_apart`` named ``a_commit_not_in_map``).
Those of the result writer are in ``atl_out_chk``, except ``a_queues_match`` and
``a_track_held``, and the checker and the harness take the expected record and its byte mask
from the same functions in ``atl_out_chk_pkg``. The twins use neither ``or``, ``within`` nor
``[->N]``, which Verilator accepts without checking. They differ from the proofs in these places:

- ``a_record_head_busy`` and ``a_release_in_order`` keep the slot order from the slot ports.
- ``a_head_progress`` and ``a_release_prompt`` allow 16,384 own cycles, over ten times the
  latency target of one N = 512 decode, because the testbenches' models of rate recovery,
  construction and the decoder are slower than the proof's.
- ``a_head_progress`` is cleared while the power unit holds the scheduler.
- ``a_aw_address``, ``a_w_data`` and ``a_found_events`` check every record, from a ring of the
  records in flight, where the proof follows one record of its choice.
- ``a_response_bound`` is checked on the oldest record in flight, which bounds the others
  because responses come in order.

The checkers are bound in every simulation, so their assertions must hold for every input that
the specification allows. The AXI subordinates, the stream source, the APB requester and the
Q-channel controller may wait as long as they like, so a bound on the block's progress counts
only the cycles in which the block is not waiting on one of them. A reset may last one edge, so
a property that looks back a cycle (``$past``, ``$rose``, ``$fell``, ``$stable``) is off in the
cycle after reset, through a flop of ``rst_n`` in the checker or ``$past(rst_n)``.

The core harness assumes the survivor-map rules of the path manager, and ``atl_path_chk``
asserts them: the map kinds, live parents and list sizes above, and ``a_map_gap`` and
``a_idle_slots`` for the map spacing and the slots that are not live.

``dv/planted.tsv`` holds one deliberate fault for each of ``a_idle_slots`` (``test-path``),
``a_map_gap`` (``test-core``) and ``a_record_head_busy`` (``test-top-mergerate``), and one in
``atl_out`` for each of the eleven result writer twins from ``a_aw_counted`` to
``a_intake_bound`` in the table above (``test-out``), and one in the scheduler that lets a
table job be fetched while a PBCH job is open, for ``a_pbch_or_table_candidate``
(``test-top-pbchcases``).
``make planted`` (not in CI) applies each row to a copy of the tree and passes only when that
test fails first on the named assertion. A fault in the path manager that breaks the map spacing
stops on ``a_map_latency`` or ``a_surv_after_step`` first, so the ``a_map_gap`` row starts a
decode in the SC controller on a map cycle. ``test-sched`` starts its next slot before a stray
record arrives and so stops on ``a_release_in_order``, which is why the ``a_record_head_busy``
row runs at the top level.

Mutants
-------

``dv/mutants.tsv`` holds 53 one-line faults, each with the test that must catch it:

- Rows 1 to 33, 30 rows drawn with ``shuf`` over every unit, half on control lines.
- Rows 35 to 40, drawn with ``scripts/mutants.py draw --since`` on the lines that PBCH decoding
  added, three on control lines.
- Rows 41 and 42, drawn the same way on the registered write data beats of the result writer,
  one on a control line.
- Rows 43 to 52, nine rows drawn the same way on the lines that UCI decoding added, over seven
  units and four on control lines.
- Rows 54 to 60, six rows drawn the same way on the rate recovery lines that its area reduction
  changed or moved, three on control lines.

The number of a row that has left the table is not used again. ``make mutants`` applies each row
of the units listed in ``dv/mutant_units.txt`` (all eleven) to a copy of the tree and runs that
test, ``JOBS`` rows at a time. A row that no longer elaborates in Verilator or slang, whose line
is gone or whose test times out fails, because none of these is a kill. A survivor needs a new
test or an equivalence proof. Up to two rows may be waived with a reason in
``dv/mutant_waivers.tsv``, which holds two (rows 12 and 38), and ``make mutants`` fails at once
when that table holds more. The result of ``make mutants`` is in the Measured results section
of the project overview.

Five rows need a note:

- Row 38 adds an eleventh pass over the 10-bit N_ID^cell in the payload recovery. The extra bit
  reads X, on which the ``if`` takes no branch, so no simulation can see it, and eqy cannot
  prove it equivalent, because synthesis may resolve the X either way. It is waived.
- Row 44 sets the reset value of the scheduler's UCI check stage to 1, which writes a stale job
  and can raise a spurious ``INVALID``. ``a_uci_check_follows_desc`` of the scheduler checker
  catches it in ``test-sched``.
- Row 48 runs the loop that splits node classes over PC leaves one step past the eight classes
  of a stage, which writes no class, and eqy proves it equivalent.
- Row 57 sends the unused state code of the rate recovery's control state to itself instead of
  idle, which only a forced state can show, and the unit test's unused-state case kills it.
- Row 59 runs the magnitude sum's last adder level one step past its two octet sums, a write
  with no target, and eqy proves it equivalent.

An equivalence proof runs only on a row that its test did not kill. It runs eqy with the ``sat``
strategy at depth 5 on the unit's instance in the original tree against the same instance in the
mutated copy, and needs ``FLOW_HOME`` for the macro views. ``dv/mutant_equivalent.tsv`` names
the instance for rows 2, 21, 23, 30, 48 and 59 and can give eqy ``collect`` lines. Row 23 is
killed by its test, so its proof does not run. Row 30 joins the bits of each net (``join *``),
because eqy by default proves every bit on its own and splits ``atl_psum`` into far too many
partitions.

The runner finds a moved line by the row's old text, taking the copy nearest the table's line
number. A row whose line has gone is replaced by ``scripts/mutants.py draw`` with one for the
same unit, and a row whose line was edited is moved to the new text or replaced by hand.

Coverage
--------

We measure line and branch coverage of the design RTL with Verilator (``--coverage-line``) and
the covergroups (``--coverage-user``) over every test of ``make test`` that simulates.
``test-model``, ``tables-check`` and ``test-latency-target`` (which only reads the figure of
``test-top-latency``) are left out. With ``COVERAGE=1`` every test builds its testbench with
both options into ``build/cov`` and each simulation writes its own data file, with assertions
on. ``make coverage`` runs those tests (``COV_JOBS`` at a time) and then
``make coverage-report``, which CI calls after running its tests that way.

A test that fails leaves no data file, and the report fails when any test of the set has none,
so a failing run is never counted. ``verilator_coverage`` merges the data files and writes
annotated sources to ``build/cov/annotated``. ``scripts/coverage_report.py`` prints one row per
folder of ``rtl`` and every covergroup bin as hit or missed, lists every missed line, branch and
bin in ``build/cov/report.txt``, and fails on a missing or unreadable data file and when a unit
is below 90% of its lines or 90% of its branches.

The checkers, the bind files and the generated table package are not measured. Verilator counts
statement blocks in procedural code, so continuous assignments, instances and package functions
have no points. A line is hit when a block over it ran in any instance, and a branch is an
``if``, ``else`` or ``?:`` arm. Case items count as lines, and the ``default`` arms of full
state cases stay counted as missed.

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` (file, line or range, reason), and a
row that matches no point fails the report. Only code that cannot run is excluded. The rows hold the
sub-block permutation functions of ``atl_rrec_fill_select``, the triangle table of ``atl_rrec_tile``
and the constant function of ``atl_out_pbch``, which are called only in ``localparam``
declarations and so run at elaboration.

Verilator 5.052 never counts a block whose only statement is ``return``, although the block
runs. We keep such blocks as missed rather than exclude them, and write functions with one exit
where that matters, as in ``ns_mask`` and ``decode`` of ``atl_regs``. The effect remains in the
``times_small`` and ``divide_by_r`` arms of ``atl_rrec``, ``node_class`` in ``atl_sc``,
``atl_cons_node``, the saturation of ``atl_llrbuf`` and the pointer wrap of ``atl_fifo``.

The figures below come from ``make coverage-report`` in the ``.ci/run`` of ``37f7c73``, on
the vectors and seeds of CI. The coverage result of the latest CI run is in the Measured
results section of the project overview.

.. table:: Line and branch coverage, ``make coverage-report`` after the CI tests

   ==================  =================  =================  ===============
   Unit                Lines              Branches           Excluded points
   ==================  =================  =================  ===============
   cons                308/309 (99.7%)    189/196 (96.4%)    0
   crc                 151/151 (100%)     93/94 (98.9%)      0
   lib                 15/15 (100%)       37/38 (97.4%)      0
   llrbuf              36/36 (100%)       54/56 (96.4%)      0
   out                 36/36 (100%)       24/24 (100%)       9
   path                182/182 (100%)     48/48 (100%)       0
   psum                27/27 (100%)       22/22 (100%)       0
   pwr                 35/36 (97.2%)      22/22 (100%)       0
   regs                156/157 (99.4%)    54/54 (100%)       0
   rrec                288/296 (97.3%)    226/226 (100%)     13
   sc                  285/292 (97.6%)    191/194 (98.5%)    0
   sched               330/330 (100%)     245/248 (98.8%)    0
   core, if, pkg, top  no points          no points
   ==================  =================  =================  ===============

Every covergroup bin is hit but ``spc_2`` of ``cg_node``. The CI set hits every bin of the
top-level covergroups, which are sampled from the records that the scoreboard matched, the case
data of the slot, ``IRQ_STATUS`` reads, the path enables and the Q-channel ports. The bin
``not_taken_failed`` of the top-level ``cg_escalation`` is reached by ``test-top-etinv`` and by
the threshold slot of ``test-top-mergerate``, and the scheduler's descriptor rules by the
directed CORESET cases of ``test-sched``. The bins include those of the four UCI covergroups
and the ``uci_found`` bin of ``cg_irq_cause``.

.. table:: Top-level covergroups

   ==================  ==============================================================  ===================================================
   Covergroup          Bins                                                            Sampled
   ==================  ==============================================================  ===================================================
   ``cg_outcome``      Every record status of the specification                        Every checked record
   ``cg_decode``       AL, list size and their cross, early termination on or off      Every decoded entry
                       crossed with found or not
   ``cg_escalation``   Taken, not taken and found, not taken and failed                Entries of jobs starting at L = 2 with escalation on
   ``cg_job``          One, two, three to eight and more entries per job, one outcome  Every decoded job
                       or found and not found in one job
   ``cg_skip``         Found map, early stop                                           Every ``SKIPPED`` record
   ``cg_slot_stop``    Expected counts met or open, budget abort in a decode or        Slots with expected counts or ``BUDGET`` records
                       before any decode
   ``cg_irq_cause``    Every interrupt cause                                           ``IRQ_STATUS`` reads
   ``cg_qchannel``     Accepted or denied, crossed with idle or mid-decode at the      Every ``qaccept_n`` fall and ``qdeny`` rise
                       request
   ``cg_reset``        Stream packet, descriptor burst, record write, tree walk,       Each reset of ``test-top-reset``,
                       escalated decode, drain                                         ``test-top-midreset`` and ``test-top-ucicases``
                                                                                       whose phase the ports and enables confirm
   ``cg_uci_code``     Rate-matching mode at each N (the 14 that exist), PC bits       Every decoded UCI record
                       (none, three without and with the weight bit), CRC6 and CRC11,
                       list size, found or not, with the crosses of the PC and CRC
                       classes and the outcome
   ``cg_uci_outcome``  Every UCI record status (``SKIPPED`` cannot occur)              Every checked UCI record
   ``cg_uci_slot``     UCI count clamped, 16 UCI jobs, UCI jobs beside a PBCH job      Every checked slot with UCI records
                       and beside table entries
   ``cg_uci_event``    Q-channel drain in a UCI decode, reset at the UCI descriptor    The directed UCI slots
                       read, before the decode, in the tree walk and at the record
                       write
   ==================  ==============================================================  ===================================================

.. table:: Unit covergroups

   ===================  =========  ====  ==========================================================================================
   Covergroup           Testbench  Bins  Result and bins
   ===================  =========  ====  ==========================================================================================
   ``cg_node``          core       18    17 hit, ``spc_2`` missed. Every node the walk stops on by class (rate-0, rate-1,
                                         repetition, single parity check) and size (2 to 16), and frozen and information leaves
   ``cg_decode``        core       19    All hit. List size 2, 4 and 8, and found, not found at the end of a full decode, early
                                         stop and abort, with the cross of list size and outcome
   ``cg_escalation``    pwr        8     All hit. Escalation taken (from L = 2 and from L = 4) and not taken, by the first
                                         condition that blocks it (disabled, no entry at L = 2, at L = 8, no metric, metric at or
                                         above the threshold)
   ``cg_qchannel``      pwr        3     All hit. Request accepted, denied at the request, denied in the drain
   ``cg_record``        sched      26    All hit. Every record status, merged and single entries, skips by the found map and by
                                         the early stop on the expected counts, escalated records, and the first validation rule
                                         broken by each invalid descriptor
   ``cg_esc_decision``  sched      8     All hit. The threshold field an escalation decision uses (jobs that start at L = 2 or at
                                         L = 4) against its outcome, with their cross
   ``cg_packet``        llrbuf     5     All hit. Good packets and every malformed kind (early ``tlast``, missing ``tlast``, wrong
                                         ``tkeep``, ``tuser`` changed within the packet)
   ===================  =========  ====  ==========================================================================================

The missed bin ``cg_node.cp_node.spc_2`` cannot be reached. The interface specification (Fast
nodes) gives single-parity-check nodes four to sixteen leaves, and a node of two leaves with
only its first leaf frozen is a repetition node.

Continuous integration
----------------------

``.ci/run`` installs the pinned Python packages, checks that Verilator, ``verilator_coverage``,
slang, Yosys, eqy, SymbiYosys and ccache are present, and runs every check as a job with its own
time-out: the top-level testbench build, each test, ``lint``, ``elab``, each formal proof, each
mutant row, the coverage report and ``test-latency-target``. Jobs start one per core, longest
first, and the time-outs allow for two cores. The top-level tests wait for the testbench build,
and the coverage report for every test. A mutant row starts only once its own test has passed,
because a kill by a failing test means nothing, and its compile reuses the test's objects
through ccache. ``formal-sched-reach`` runs at a higher priority, because the time-out in its
SymbiYosys file counts wall-clock time.

``make elab`` also searches the input cone of every output of ``atl_top`` back to its flops and
SRAM macros at the default size, and fails when an input port (``clk`` and ``rst_n`` included)
lies in one, because the port delays of the layout runs assume that no output has a path from
an input. The clock-gate latches are transparent in this search. It checks the port counts and
the number of outputs with a register in front, so an empty cone cannot pass.

The proofs and the mutant rows are reported as one ``formal`` and one ``mutants`` check, each of
which fails when any of its jobs failed or printed no status. A failed check counts unless it is
listed in ``dv/known_failures.txt``, which is empty.

Gate-level checks
-----------------

We simulate the synthesized netlist of ``atl_top`` in Icarus with the ASAP7 cell models of the
flow (the RVT files and ``empty.v`` under ``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and
every SRAM macro model in ``rtl/lib`` (``atl_fake*.sv``). The top-level testbench needs
Verilator classes and does not take the UDP cell models, so a plain testbench in ``dv/gate``
drives APB, the LLR stream and an AXI memory from case files of ``atl_model.vectors top``. The
targets are run by hand, outside ``make test`` and CI.

- ``make gate-synth`` runs ``make synth`` of ``atl_top`` at ``GATE_PARAMS`` (default
  ``L_MAX=8 N_MAX=512``) on ``GATE_SYN_CORES`` cores (default 2) and counts the cells and macros
  of the netlist. It fails when synthesis fails or leaves no netlist with a standard cell.
- ``gate-build`` compiles the testbench, the netlist and the models with ``iverilog -g2012``. It
  fails when the netlist, a cell model or a macro model is missing, when the netlist or a macro
  model holds an initial value, or when a port width of the testbench and the netlist differs.
- ``gate-reset`` starts from X, holds ``rst_n`` low for eight cycles and releases it. It then
  reads each of the 57 registers of the register map once, and each read must be free of X and
  Z and equal the reset value of the interface specification (the identifier for ``ID``, 0x360
  for ``NS_PBCH_FLOOR`` and zero for every other register, ``NS_UCI_ADDR_LO``,
  ``NS_UCI_ADDR_HI``, ``NS_UCI_COUNT`` and all 15 counters included). ``SLOT_START`` reads
  zero. ``STATUS_POP`` is read last, when the FIFO is empty, and ``STATUS`` is read once more
  after it, because a pop of the empty FIFO must change nothing. The slot contexts have no
  register of their own, so only the busy bits of ``STATUS`` show them. The test then writes all
  ones to ``IRQ_ENABLE``, which must read back 0xFFF (the 12 causes up to ``UCI_FOUND``, and
  zero in the reserved bits), waits 256 more cycles and requires ``irq`` low.
- ``gate-test`` decodes one slot of a DCI candidate, a PBCH job and a UCI job. The three
  records, the status words, ``STATUS``, ``IRQ_STATUS`` and all 15 counters must equal the
  model's.

Nothing in the simulation has an initial value. Every flop, clock-gate latch and macro word
starts at X, and only the testbench drives the ports. Both tests sample ``pready``, ``pslverr``,
``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``,
``m_axi_rready``, ``irq``, ``qaccept_n``, ``qdeny`` and ``qactive`` a quarter period after every
clock edge from the release of reset, and one X or Z fails the test.

``gate-test`` generates 12 slots with ``atl_model.vectors top --kind gate`` (seed 1). Each
holds one descriptor at AL code ``GATE_AL``, with every search space at list size
``GATE_LSIZE``, one PBCH job at L = 8 and one UCI job at list size ``GATE_LSIZE``, each on store
CCEs of its own. The UCI job has the following code:

- A from 12 to 19, so a 6-bit CRC, K from 18 to 25 and three PC bits.
- E from 256 to 768 with E - K + 3 above 192, so one of the PC bits is the weight bit.
- N = 256, so E >= N and the LLRs are repeated through the channel interleaver. Above E = 256
  the repetition sums have two or three terms and are rounded by one or two bits.

The UCI descriptor is the only one of a UCI table in the testbench memory, and the job's LLRs
are sent in channel-interleaver order to its store CCEs, LLR 108m + t at position t of packet
m, with junk after LLR E - 1 in the last packet. Early termination and escalation are off and
no RNTI expects a DCI count, so every job decodes to the end. The generator checks that a found
DCI, PBCH or UCI job carries the payload sent.

The testbench takes the first slot whose three records the model all expects as found, and
fails when there is none. It streams the LLR packets of all three jobs, writes the slot's
registers (the PBCH and UCI table registers included) with ``SLOT_START`` last, serves both
descriptor reads and answers the record writes in order. Every read must hit a descriptor the
case file loads. Each expected row (the entry, 64 or 65 for the PBCH job and 66 for the UCI
job) must get exactly one burst of two beats at result address + 32 x row, with the ID, size,
burst type, cache, prot and strobes of the specification. Its record must equal the model's
under the model's compare mask, with sequence number 1 because the slot is the first started
after reset. No other record may be written. The order of the writes is not checked, because
the specification leaves it free. After the slot the test checks the following:

- ``CNT_SLOTS_DONE`` reads 1 and every counter the model's count for the slot, ``CNT_UCI_FOUND``
  included.
- ``STATUS`` shows sequence number 1, a FIFO level of one word per record and no busy context,
  sealed half or busy decoder.
- Each pop of ``STATUS_POP`` returns the status word of one expected record, in any order, each
  word exactly once. The expected words are packed from the model's records (entry, status,
  RNTI index, the PBCH and UCI bits and sequence number 1, valid set). The next pop reads zero
  and ``STATUS`` then shows an empty FIFO.
- ``IRQ_STATUS`` holds exactly ``SLOT_DONE``, ``STATUS_AVAIL`` and the found cause of each kind
  of record the model expects as found (``DCI_FOUND``, ``PBCH_FOUND`` and ``UCI_FOUND``).

The make target adds a wall-clock limit (``GATE_TIMEOUT``, one hour). A write channel at X
never completes a burst, so the record test stops waiting for records and fails once the
control outputs have stayed unknown for 256 cycles. Both tests print a line every 1,000
cycles (``+progress=N``, 0 for none) and flush their output, because Icarus buffers it.

The default netlist is the full-size one with an AL 4 candidate (``GATE_AL=2``, N = 512, L = 8).
The reduced netlist at L_MAX = 2 and N_MAX = 256 takes
``GATE_PARAMS="L_MAX=2 N_MAX=256" GATE_AL=1 GATE_LSIZE=2 GATE_PBCH=0``, an AL 2 candidate at
N = 256 and L = 2. A PBCH needs N = 512, so ``GATE_PBCH=0`` decodes a single-candidate slot of
``--kind single`` instead, with no PBCH or UCI job. Its case file gives no counts, so only
``CNT_SLOTS_DONE`` is read, and the record, its status word, ``STATUS`` and ``IRQ_STATUS`` are
checked as above.

Testbench on the RTL
~~~~~~~~~~~~~~~~~~~~

``make gate-rtl-reset`` and ``make gate-rtl-test`` build the same testbench with the RTL of
``rtl/atl.f`` and the checkers of ``rtl/atl_chk.f`` in Verilator at the default size, with the
simulation flags of the other testbenches, and run the two tests with the case file of
``gate-test``. Icarus 13 stops on the unpacked array parameters of the table package, so it
cannot take the RTL. The targets prove the testbench before a netlist exists and stay outside
``make test`` and CI like the netlist targets. Verilator has two-state logic, so the X and Z
checks cannot fail there and only the values are checked.

At seed 1 ``gate-test`` and ``gate-rtl-test`` take slot 0 of the case file: an AL 4 candidate
at A = 73, PBCH job 1 (row 65) with v = 0 and N_ID^cell = 600 on store CCEs 25 to 32, and UCI
job 0 (row 66) with A = 19 and E = 503 at L = 8 on store CCEs 2 to 6 (K = 25, N = 256 and two
repetitions). The model expects all three found. With
``GATE_PBCH=0 GATE_AL=1 GATE_LSIZE=2`` the test takes slot 2, an AL 2 candidate at A = 70.

The results of ``gate-rtl-reset`` and ``gate-rtl-test`` are in the Measured results section of
the project overview. On ``e5ddcee`` with ``JOBS=2`` the build took 58 s, each test took under
a second, and the reduced slot passed 15 checks. Each of three changes, made on a copy of that
tree, failed a test:

- With the floor's reset value in ``atl_pkg`` changed from 864 to 865, ``gate-rtl-reset``
  failed on exactly the ``NS_PBCH_FLOOR`` read (60 passed, 1 failed).
- With the CRC6 limit of ``atl_pkg`` moved from A = 19 to A = 18, the UCI job reported
  ``NOT_FOUND`` and ``gate-rtl-test`` failed on ``CNT_UCI_FOUND``, the UCI record, its status
  word (reported both as unmatched and as missing) and ``IRQ_STATUS`` (34 passed, 5 failed).
- With the ``uci`` bit cleared in the expected UCI record of the case file, the test failed on
  that record, its status word twice and ``IRQ_STATUS`` (35 passed, 4 failed).

Netlist runs
~~~~~~~~~~~~

The results of ``gate-reset`` and ``gate-test`` on the full-size netlist are in the Measured
results section of the project overview.

Limits
------

- The scheduler proofs are bounded at depths 17 to 21, because PDR did not converge on the
  four-entry model. At four entries they do not reach the end of a slot whose entries are
  decoded, and progress is proved only on slots of at most one entry and one UCI job and on
  slots of at most two UCI jobs and no entry. Other slots are checked in simulation only, by
  the checker's assertions and their twins.
- With one threshold per AL, most of the failures at the BLER 1e-3 points that L = 8 decodes do
  not escalate at AL 1 and AL 4 (see the failures table under Energy). No measure we compared
  reaches most AL 4 failures.
- Each gate-level run decodes one DCI candidate, at most one PBCH job and at most one UCI job,
  so no multi-candidate slot, error case or Q-channel handshake is run on a netlist.
- The register test ties the header's field names to the register map's words for them
  through a list in its table script, so a field added to the specification fails the test
  until it gets a name there.
- The construction cache answers from flops only for reads in order from address 0. The core
  testbench models the cache, so only ``test-cons`` and the top-level tests check the order.
