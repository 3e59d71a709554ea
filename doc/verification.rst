Antlia-SCL verification
=======================

We verify against one bit-exact, transaction-level reference model, written in Python from
the interface specification by engineers who did not read the RTL. Unit testbenches cover
the units that are hardest to reach from the ports, and a module-based SystemVerilog
testbench drives the top level through bus-functional models. Expected values come from
the model or from an independent implementation in the testbench, never from the design.
Every run uses fixed seeds, has assertions on, ends with an ``N passed, N failed`` line and
stops on a cycle watchdog.

Reference model
---------------

The ``atl_model`` package (``dv/model``) encodes DCIs, maps them onto CORESET REGs and
decodes them with the exact arithmetic of the specification, batched across codewords with
NumPy. py3gpp 0.6.0 supplies the reliability sequence, the CRC and sub-block interleaver
patterns, CRC24C and the Gold sequence. Its encoder and rate matcher are correct only for
N = 512 with repetition, so they produce the AL 8 and 16 stimulus and check the model's own
3GPP TS 38.212 encoder, which produces the AL 1, 2 and 4 stimulus. py3gpp's decoder is plain
SC, so the floating-point CA-SCL peer for the accuracy figures is the model's own (exact f
and log-likelihood metrics) and decodes leaf by leaf without fast nodes. A slow
path-by-path decoder checks the batched one step by step, fast nodes included.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Expected values from
   * - ``test-model``
     - Encoder against py3gpp at AL 8 and 16, CRC round trip, distributed-CRC order for
       every K, REG mapping example, rate-matching boundaries, early termination on and
       off, metric normalization at AL 16, record packing, merging and the found map
     - py3gpp, the scalar decoder, the specification's examples
   * - ``tables-check``
     - The committed table package equals a fresh generation from py3gpp
     - py3gpp
   * - ``test-cons``
     - Frozen map, fast-node class words and interleaver sequence for all 589 valid (A, AL)
       pairs, hits, misses, evictions under locks, invalidate and cancel, clock-gate and
       synchronizer wrappers
     - Model construction and node classes
   * - ``test-rrec``
     - Channel memory for every AL and CORESET geometry, saturated inputs, AL 16, the
       puncturing and shortening boundary, missing CCEs, cancel, reset mid-job
     - Independent Python rate recovery, cross-checked with the model
   * - ``test-llrbuf``
     - Saturation, every malformed packet kind, sealing and release, gaps, back-pressure,
       reset mid-packet and a beat in the first cycle after reset
     - Behavioural store in the testbench
   * - ``test-path``
     - Every survivor map and metric over random metric and fork steps per list size, costs
       up to 2,048 and 4,095, ties, metrics held at 4095 and offsets at 65535, step and fork
       cycle counts
     - A plain sort of the 2L keys in the testbench
   * - ``test-crc``
     - Found, RNTI index, payload, first failing commit and escalation metric for every A
       from 12 to 140, with the information bits split into node commits of 1 to 16 bits,
       clones, bit errors, several RNTIs, back-to-back commits and maps
     - py3gpp CRC vectors and a bit-serial reference
   * - ``test-psum``
     - Partial sums read for g after random maps and node commits of every size, at L_MAX = 8
       and 2
     - Per-path copies of every stage array in the testbench
   * - ``test-core``
     - Every step's survivor map, live metrics and the final result of 213 decodes at N = 32
       to 512 and L = 2, 4 and 8, with nodes of every class and size, saturated and all-zero
       LLRs, smallest and largest K, metrics at 4095, early termination on and off, aborts
     - Model core vectors
   * - ``test-regs``, ``test-out``, ``test-pwr``, ``test-sched``
     - Registers and refusals, record layout and write errors, escalation table and
       Q-channel at random phases, fetch bursts, validation, merging, decode order, found
       map, early stop, escalation re-decode and slot release. The scheduler runs on a gated
       clock that restarts up to four cycles late, so slot starts must wait for it.
     - Independent testbench code
   * - ``test-top-*``
     - Top level through the ports: bit-exact single candidates, latency, reset in
       mid-traffic, error handling, registers, Q-channel, merge (one decode for four copies,
       from the record cycles and write responses), budget, and multi-candidate slots
       (review cases R2, R3, R7 and S1, random slots, slots on both contexts and a budget
       stop in mid-slot checked against the decode order)
     - Model case files
   * - ``test-energy``
     - Enabled path cycles of noise-only candidates against full decodes, escalation share at
       the BLER 1e-3 operating points, every escalation against the model
     - Model case files and threshold

``make test-top-slot64`` decodes a table of 64 AL 8 candidates at N = 512 and L = 8 without
early termination and fails above 95,000 cycles from the first descriptor read to the last
write response.

``make test-core CORE_COUNT=56`` runs the full 1,545-decode set and ``make test-top-bitexact
TB_COUNT=2000`` the full 2,000-codeword set. CI runs the smaller default sets. The bit-exact
slots draw per slot the list size (2, 4 or 8 in every search space, or a random mix), early
termination and escalation, with a threshold of 0 (never met), 65535 (met by every failed
decode) or a random value.

Energy
------

The top-level testbench counts SC-datapath enabled cycles as the sum of the power unit's
path enables over a slot, and a decode on every rise of the slot 0 enable. Each energy slot
holds one candidate, so a slot with two decodes escalated. The model predicts every
escalation, and the testbench fails on any slot whose decode count differs.

We measure two figures with one threshold:

- Noise-only candidates of every AL, with A drawn over its range, carry Gaussian noise at the
  stream scaling of the code's reference Es/N0 (``stimulus.reference_snr``). Each is decoded
  starting at L = 2 with early termination and escalation, and again at L = 8 without early
  termination. The figure is the mean of the per-candidate ratio of enabled cycles, and must
  be at most 0.50.
- Codewords at the Es/N0 where the model, starting at L = 2 with escalation, gives BLER 1e-3,
  for A = 40 at AL 1 and 4 and A = 100 at AL 8. The share of escalated candidates must be at
  most 0.10 at each point.

The threshold is the 5th percentile of the model's L = 2 metrics of 5,000 noise-only
candidates, so about 5% of them escalate. ``make energy-threshold`` computes it and the three
operating points (20,000 codewords per Es/N0 step of 0.25 dB, log-linear between steps).
``make energy`` then runs 1,000 noise-only candidates and 1,000 codewords per point through
the top level, and the model gives both figures on 5,000 noise-only candidates and 20,000
codewords per point. The model has no cycle timing, so its noise figure counts live paths
summed over the decoded leaves. ``make test-energy`` in CI derives its own threshold from
smaller sets and runs 20 noise-only candidates and 12 codewords per point.

Results of ``make energy`` at threshold 1, with fast nodes:

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Top level
     - Model
   * - Noise-only, mean ratio to a full decode
     - at most 0.50
     - 0.141 (1,000 candidates, 25 escalated)
     - 0.146 in path-leaves (5,000 candidates)
   * - Escalation share, A = 40, AL 1, Es/N0 4.61 dB
     - at most 0.10
     - 0 of 1,000
     - 0 of 20,000
   * - Same, A = 40, AL 4, Es/N0 -2.68 dB
     - at most 0.10
     - 0 of 1,000
     - 0 of 20,000
   * - Same, A = 100, AL 8, Es/N0 -2.98 dB
     - at most 0.10
     - 0 of 1,000
     - 0 of 20,000

Every escalation of the 5,000 top-level slots matched the model. The threshold lets almost
no failed codeword escalate, because noise-only metrics lie below those of failed codewords
at the same Es/N0 and grow with N, so escalation does not lower the BLER at these points.

Mutants
-------

``dv/mutants.tsv`` holds 30 one-line faults drawn with ``shuf`` over every unit, half on
control lines, each with the test that must catch it. ``make mutants`` applies each row to a
copy of the tree and runs that test. A row that no longer elaborates is reported, and a
timeout is no kill. A survivor needs a new test or an equivalence proof. Up to two may be
waived with a reason in ``dv/mutant_waivers.tsv``. A row whose line has gone leaves the table, and
``scripts/mutants.py draw`` adds a replacement row for the same unit. A row whose line moved
or was renamed follows it.

Formal
------

SymbiYosys proves at small sizes that the scheduler gives exactly one record per entry and
that no live path writes a path memory another live path owns. ``make formal`` runs the
proofs, two at a time:

- Scheduler safety with at most four entries, bounded at depth 20, and with at most two
  entries at depth 22. Liveness (a descriptor, record or release at least every 24 cycles
  while a slot is busy) with two entries and prompt responders, bounded at depth 32.
- Core ownership at L_MAX = 4, N_MAX = 32 and L_MAX = 2, N_MAX = 64, in the table below.

The core harness holds the SC controller, its node datapath and the partial-sum unit. The
path manager and the CRC unit are replaced by free inputs within their interfaces:

- A metric step is answered by the identity map. A fork step is answered by any list of one
  to L slots whose parents were live, at least three cycles after the previous map.
- The CRC unit's ready, idle, fail and result inputs are free.
- The frozen map is free, and the node classes read with it come from ``atl_cons_node``.
- The decode parameters are held from the start to the result, with N from 32 to N_MAX.

The harness tracks which array holds each path's data from the survivor maps and write
strobes, not from the pointer rows. Every information map, including the forks inside a node,
gives each new path its parent's arrays. An LLR write makes the written stage the path's own.
A node commit makes the commit stage of every live slot its own and reads the left sums of
the stages from the node's size up to the commit stage.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``a_llr_write_exclusive``
     - No path writes an LLR array that another live path still owns.
     - PDR, unbounded
   * - ``a_node_owned``
     - Every slot of an information node steps on its origin's input, which is the intact
       array the slot owns at the node stage.
     - PDR, unbounded
   * - ``a_ps_write_exclusive``
     - A commit writes the partial sums of exactly the live slots.
     - PDR, unbounded
   * - ``a_ps_commit_apart``
     - A commit never comes in a map cycle.
     - PDR, unbounded
   * - ``a_ps_read_owned``
     - A g operation reads the partial sums that the path owns, intact.
     - PDR, unbounded
   * - ``a_llr_read_owned``
     - An f or g operation reads the LLRs that the path owns, intact.
     - BMC
   * - ``a_ps_commit_owned``
     - A commit reads intact owned left sums at every stage it combines.
     - BMC
   * - ``a_ps_write_stage``
     - A commit writes a stage below the size of the arrays.
     - BMC

``a_node_owned`` is checked in every cycle from the node's capture to its last map, together
with the absence of LLR writes in that time, because PDR closes this stronger form in seconds
and does not close the check at the steps alone. Its twin in ``dv/formal`` checks the steps.

Results of the core proofs:

.. list-table::
   :header-rows: 1

   * - Target
     - Engine
     - Depth
     - Result
     - Time
   * - ``formal-core-prove_l4_n32``
     - abc pdr
     - unbounded
     - PASS
     - 16 s
   * - ``formal-core-prove_l2_n64``
     - abc pdr
     - unbounded
     - PASS
     - 5 s
   * - ``formal-core-bmc_l4_n32``
     - smtbmc bitwuzla
     - 36
     - not finished, no failure through step 29
     - stopped after 14 min
   * - ``formal-core-bmc_l2_n64``
     - smtbmc bitwuzla
     - 48
     - not finished, no failure through step 36
     - stopped after 13 min
   * - ``formal-core-reach``
     - smtbmc bitwuzla, cover
     - 30
     - PASS, every cover by step 17
     - 75 s

The covers reach a second fork, an LLR read through another slot's array, a commit that
combines another slot's left sums, a fork after the first step of a node with a clone in the
last slot, a node commit that combines left sums above the node's stage and the end of a
decode.

The unit checkers carry most properties as concurrent assertions. The twins of scheduler
progress, node input ownership and partial-sum write exclusivity are in ``dv/formal`` and
are not yet in the checkers.

Gate-level checks
-----------------

We simulate the synthesized netlist of ``atl_top`` in Icarus with the ASAP7 cell models of
the flow (the RVT files and ``empty.v`` under ``$FLOW_HOME/platforms/asap7/verilog/stdcell``)
and with every SRAM macro model in ``rtl/lib`` (``atl_fake*.sv``). The top-level testbench
needs Verilator classes and does not take the UDP cell models, so a plain testbench in
``dv/gate`` drives APB, the LLR stream and an AXI memory. It reads the case files of the
top-level testbench, written by ``atl_model.vectors top``. The targets are run by hand and
are not part of ``make test`` or CI:

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``gate-synth``
     - ``make synth`` of ``atl_top`` at ``GATE_PARAMS`` (default ``L_MAX=8 N_MAX=512``) on
       ``GATE_SYN_CORES`` cores (default 2), then counts the cells and macros of the netlist
   * - ``gate-build``
     - Compiles the testbench, the netlist and the models with ``iverilog -g2012``. It fails
       when the netlist, a cell model or a macro model is missing, or when the netlist or a
       macro model contains an ``initial`` statement.
   * - ``gate-reset``
     - Starts from X and checks the control outputs after reset
   * - ``gate-test``
     - Decodes one single-candidate slot and compares its record with the model's

Nothing in the simulation has an initial value. Every flop, clock-gate latch and macro word
starts at X, and only the testbench drives the ports. ``gate-reset`` holds ``rst_n`` low for
eight cycles, releases it and then samples ``pready``, ``pslverr``, ``s_axis_tready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``,
``irq``, ``qaccept_n``, ``qdeny`` and ``qactive`` a quarter period after every clock edge for
264 cycles (529 samples). One X or Z fails the test. In that time it also reads ``ID`` and
writes and reads back ``IRQ_ENABLE``. The same sampling runs through ``gate-test``. We checked that
``gate-reset`` fails on a copy of the netlist in which ``atl_regs`` never sees the reset
(``irq``, ``m_axi_arvalid`` and ``qactive`` go to X).

``gate-test`` generates 12 single-candidate slots (seed 1, list size ``GATE_LSIZE``, early
termination and escalation off) and takes the first one at AL code ``GATE_AL`` whose record
the model expects as found. It streams the slot's LLR packets, writes its registers with
``SLOT_START`` last, serves the descriptor read and takes the record write. The record must
be one two-beat burst to the slot's result address and equal the model's record under the
mask of the top-level testbench, with sequence number 1. ``CNT_SLOTS_DONE`` must then read 1.
Every run ends with an ``N passed, N failed`` line, stops on a cycle watchdog, and the make
target adds a wall-clock limit (``GATE_TIMEOUT``, one hour).

We ran the checks on two netlists. The full-size one, the default, is ``atl_top`` at
L_MAX = 8 and N_MAX = 512 with an AL 4 candidate (A = 140, N = 512, L = 8). The reduced one
is ``atl_top`` at L_MAX = 2 and N_MAX = 256 (``GATE_PARAMS="L_MAX=2 N_MAX=256" GATE_AL=1
GATE_LSIZE=2``) with an AL 2 candidate (A = 70, N = 256, L = 2). Times were taken on a shared machine with a
load of about 28, and the ranges of the reduced netlist are over two runs:

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
     - Time
   * - ``gate-synth``
     - reduced
     - 372,409 cells and 6 ``fakeram_256x128`` macros, 57,208 um2 (flow synthesis report)
     - 29 min on 2 cores, timed on the ``make synth`` run that ``gate-synth`` wraps
   * - ``gate-synth``
     - full size
     - PASS, 754,556 cells and 6 ``fakeram_256x128`` macros, 104,568 um2
     - 74 min on 2 cores
   * - ``gate-build``
     - reduced
     - compiled with no error
     - 106 to 183 s
   * - ``gate-build``
     - full size
     - compiled with no error
     - 112 s
   * - ``gate-reset``
     - reduced
     - PASS, 3 passed, 0 failed, no X or Z in 529 samples
     - 99 to 155 s
   * - ``gate-reset``
     - full size
     - PASS, 3 passed, 0 failed, no X or Z in 529 samples
     - 101 s
   * - ``gate-test``
     - reduced
     - PASS, 8 passed, 0 failed, record equal to the model's, 613 cycles
     - 191 to 238 s
   * - ``gate-test``
     - full size
     - PASS, 8 passed, 0 failed, record equal to the model's, 1,470 cycles
     - 516 s

The full-size netlist simulates well within an hour, so it is the reference run. The reset
and record tests found no design problem at either size. Each run decodes one candidate,
and no multi-candidate slot, error case or Q-channel handshake has been run on a netlist.

Not yet covered
---------------

- The bounded core proofs no longer reach depth 36 and 48 in a practical time with the node
  datapath. At L_MAX = 4 each step past step 25 takes several minutes with bitwuzla. Both
  targets fail until they finish or the three bounded properties are closed with PDR.
- The scheduler progress proof (``formal-sched-live``, depth 32) reached step 29 before its
  40-minute limit on a loaded machine, without a counterexample, and fails. The safety
  proofs and the covers of the scheduler pass.
- Line and branch coverage, and the cover points of this plan, are not measured yet.
- Escalation is measured, but at the one threshold that serves both energy figures it
  almost never fires, so its effect on the BLER is not shown.
