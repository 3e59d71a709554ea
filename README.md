# Antlia-SCL

Antlia-SCL is a 5G NR downlink control (PDCCH) blind decoder. It decodes the candidates of a
slot with CRC-aided successive-cancellation list decoding at list size 2, 4 or 8 for polar
codes up to N = 512, checks every candidate against up to eight RNTIs, and writes one
result record per candidate over AXI. It targets ASAP7 at 575 MHz on one clock.

```
               APB4                          AXI4 master (128 bit)
                 |                          ^ descriptors   | records
            +----v-----+   slot contexts   +---------+      |
  irq <-----| atl_regs |------------------>|atl_sched|------+----------+
            +----------+                   +----+----+                 |
                                     job        |  decode              |  result
  AXI4-Stream  +-----------+  REG words  +------v---+   +-----------+  |  +---------+
  LLRs ------->|atl_llrbuf |------------>| atl_rrec |-->| atl_core  |--+->| atl_out |--> AXI
  (per CCE)    | 2 halves  |             | channel  |   | atl_sc    |     | status  |
               +-----------+             | memory   |   | atl_path  |     | FIFO    |
                                         +----------+   | atl_psum  |     +---------+
                                         +----------+   | atl_crc   |
                                         | atl_cons |-->|           |
                                         | 4-entry  |   +-----------+
                                         | cache    |
                                         +----------+
  Q-channel <---> atl_pwr (clock enables, list size, escalation, drain)
```

## Features

- APB4 registers with two shadowed slot contexts, so the next slot is programmed while the
  current one decodes. Error counters, interrupt causes and a 64-entry status FIFO.
- LLR store of 2 x 128 CCEs at 6 bits per LLR in ASAP7 SRAM macros, filled over
  AXI4-Stream while the other half is decoded. The stream ready comes from flops.
- Descriptor fetch over AXI4 in bursts that never cross 4 KB, with validation of every
  descriptor and one 32-byte record per table entry. The validated entries of both slot
  contexts sit in one SRAM macro, and the fields that merging changes stay in flops.
- Merging of identical candidates across search spaces in one CAM compare per descriptor,
  so one decode serves all their RNTIs. Decoding starts once the table is merged and runs in
  descending AL, with a found map (an AL 16 DCI marks its first eight CCEs), an early stop on
  the expected DCI counts, a cycle budget and a table overrun flag.
- Rate recovery that rebuilds the 3GPP TS 38.211 REG order for interleaved and
  multi-symbol CORESETs, Gold-sequence descrambling, repetition combining, puncturing and
  shortening, and sub-block deinterleaving.
- Code construction per (K, E) in 45 cycles into a four-entry cache held in register-file
  macros, with the fast-node classes of every tree node of up to 16 leaves.
- SCL decoding with eight datapaths of sixteen processing elements, pointer-based lazy
  copy of path memories, rate-0, rate-1, repetition and single-parity-check nodes of up to
  16 leaves, a bitonic 2L-to-L selection, per-path distributed CRC checks taken a node at a
  time with early termination, and escalation from L = 2 to L = 8 on the growth of the best
  metric since the last passing CRC check.
- Clock enables per unit and per SC path, following the list members the decode holds and
  dropped when the tree walk ends, and the Q-channel with drain before acceptance.

The interface is specified in `doc/interface.rst`. The design is described in
`doc/design.rst`, the verification in `doc/verification.rst` and the design review in
`doc/design_review.rst`.

## Building and testing

```
make lint          # Verilator -Wall and slang on the full build and the reduced L_MAX = 2 build
make elab          # Yosys reads the whole design: no unintended latch, loop, undriven or multiply driven net
make test          # model, unit and top-level tests
make coverage      # line, branch and cover-point coverage of the CI test set, per unit
make formal        # SymbiYosys proofs of the scheduler and the decoder core (FORMAL_JOBS at a time)
make mutants       # the mutant table, each row on a copy of the tree
make accuracy      # bit-exact model against the floating-point CA-SCL peer (about ten minutes)
make energy        # both energy figures at the top level and in the model (about ten minutes)
make energy-distributions  # capture point and metric distributions of failed L = 2 decodes
make test-top-etinv TB_ETINV_COUNT=1000  # the early-termination invariant on 1,000 pairs
make synth         # OpenROAD flow synthesis, SYN_TOP and SYN_PARAMS select a unit and its size
make synth-report  # cells, flops, macros, area and slow-corner slack per unit of that netlist
make pnr           # layout of every run in syn/pnr_plan.txt (make pnr-unit runs one)
make gate-synth gate-reset gate-test  # the synthesized netlist in Icarus with the cell models
```

The tests need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy and Python
3.11 with numpy 2.4.6, scipy 1.17.1, py3gpp 0.6.0 and pytest 8.3.4. `make elab`,
`make mutants`, `make synth` and `make pnr` need `FLOW_HOME` to point at the OpenROAD
flow, for the ASAP7 macro views. The gate-level targets need Icarus Verilog. CI runs
`.ci/run`, which installs the Python packages and runs lint, elab, every test target,
coverage, the formal proofs and the mutants, and ends with the `N passed, N failed` line.
Checks listed in `dv/known_failures.txt` are reported but do not fail the run.

py3gpp 0.6.0 is the newest release served. It supplies the reliability sequence, the CRC
and sub-block interleaver patterns, CRC24C with the RNTI mask and the Gold sequence, which
`scripts/gen_tables.py` turns into `rtl/pkg/atl_tables_pkg.sv`. Its polar encoder and rate
matcher are correct only for N = 512 with repetition, so they produce the AL 8 and AL 16
stimulus and the model's own 3GPP TS 38.212 encoder produces AL 1, 2 and 4, checked against
py3gpp on every AL 8 and 16 case. py3gpp has no DCI function and its decoder is plain SC, so
the floating-point peer is the model's own CA-SCL at L = 8 (exact f and log-likelihood
metrics). sionna was not installed, to keep CI light.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Single candidate, N = 512, K = 164, L = 8, descriptor fetch to result | 1,400 cycles | 1,336 cycles | `make test-latency-target` |
| Decode alone, N = 512, K = 164, L = 8 | | 1,189 cycles | `make test-core` |
| 64 candidates at N = 512, L = 8, no early termination, first fetch to last record | 95,000 cycles | 77,056 cycles | `make test-top-slot64` |
| Fork at L = 2, 4, 8 | at most 5 cycles at L = 8 | 3, 4, 5 cycles | `make test-path` |
| Construction cache miss | about 100 cycles | 45 cycles | `make test-cons` |
| Bit-exact against the model, single candidates | 2,000 codewords | 2,000 slots (every AL, A from 12 to 140, random list size, early termination and escalation) with every record equal; 200 per CI run | `make test-top-bitexact TB_COUNT=2000` |
| Multi-candidate slots against the model | | every record equal, review cases R2, R3, R7 and S1 included | `make test-top-multi` |
| Core against the model | | 213 decodes per CI run, 1,545 in the full set, every step equal | `make test-core CORE_COUNT=56` |
| BLER at the float peer's 1e-2 SNR, A = 40, AL 1 | at most 1.5e-2 | 1.26e-2 | `make accuracy` |
| Same, A = 40, AL 4 | at most 1.5e-2 | 1.17e-2 | `make accuracy` |
| Same, A = 100, AL 8 | at most 1.5e-2 | 0.99e-2 | `make accuracy` |
| Scheduler records and path-memory ownership | proved | 6 of 9 proofs pass (scheduler safety at depth 20 and 22, scheduler covers, core ownership unbounded at two sizes, core covers) | `make formal` |
| Noise-only SC-datapath enabled cycles against a full decode | at most 50% | 14.1% (1,000 candidates) | `make energy` |
| Escalation to L = 8 at the BLER 1e-3 SNR, A = 40 AL 1, A = 40 AL 4, A = 100 AL 8 | at most 10% | 0 of 1,000 at each point | `make energy` |
| Full-size synthesis, L_MAX = 8, N_MAX = 512, slow corner, before placement | 575 MHz | 754,562 cells, 90,390 flops, 6 SRAM macros, 104,568 um2, worst setup slack -28.4 ps | `make synth synth-report` |

The accuracy figures come from the bit-exact model, with fast nodes, on 4,000 codewords per
point. The RTL matches the model on every vector tested, but the accuracy run itself does
not simulate the RTL. Both energy figures use the escalation threshold 1 (`NS_ESC_THRESHOLD`),
which `make energy-threshold` derives from the model as the 5th percentile of the noise-only
L = 2 metrics. The noise figure counts the power unit's path enables in the top-level
testbench, and every escalation decision there matched the model.

## Synthesis and layout plan

`make synth` maps `atl_top` module by module, because the final ABC pass of the flat netlist
did not finish within an hour. `make synth-report` then times the netlist with OpenSTA at
the slow corner, data pins only, and prints counts, area and the worst path of every unit.
All units meet 575 MHz before placement except two paths, listed below. The same run on
the design before the fast nodes gave 568,130 cells, 76,176 flops, 81,868 um2 and a worst
slack of -709.3 ps, on the g loop through the partial-sum read. Unit runs at the
slow corner give +661.6 ps register to register for `atl_path` at L_MAX = 8, +392.5 ps for
`atl_sc` at L_MAX = 2 and +566.0 ps for `atl_crc` at L_MAX = 8. Unit wrappers in
`syn/atl_syn_units.sv` let the flow take one decoder unit at a chosen size
(`make synth synth-report SYN_TOP=atl_sc_syn SYN_PARAMS="L_MAX=2 N_MAX=256"`).

The block is far over the 40,000 cells that one layout run takes, so `make pnr` will lay it
out unit by unit from `syn/config.mk` and `syn/constraint.sdc`:

| Unit | Cells at full size | Layout run |
|---|---|---|
| `atl_regs` | 8,518 | whole |
| `atl_out` with its status FIFO | 10,576 | whole |
| `atl_llrbuf` | 6,894 and 6 SRAM macros | whole |
| `atl_path` | 15,866 | whole, L_MAX = 8 |
| `atl_crc` | 72,515 | reduced L_MAX |
| `atl_psum` | 57,034 | L_MAX = 4, N_MAX = 256 |
| `atl_sc` with its memories, elements and node datapath | about 320,000 (70,652 at L_MAX = 2) | L_MAX = 2, N_MAX = 256 |
| `atl_rrec` | 84,544 | over the limit at its only size |
| `atl_sched` | 91,442 | over the limit at its only size |
| `atl_cons` | 87,169 | over the limit at its only size |

The channel memory of `atl_rrec`, the candidate tables of `atl_sched` and the construction
cache entries of `atl_cons` are flops, and they make these three units too large. They must
move into SRAM macros, or be laid out past the limit, before `make pnr` can take them.

## Known issues

- The full-size netlist misses 575 MHz before placement on two paths. In `atl_sc` the
  single-cycle f operation (read select of the stage arrays, path crossbar, processing
  element, write) misses by 28.4 ps from the `rd_active` control flop. In `atl_sched` the
  path from `head_q` to the candidate CCE register misses by 13.8 ps. Registering the g
  operation took the core from -709.3 ps to -28.4 ps. The f loop and the scheduler path are
  not yet pipelined, because a further cycle on every f operation would cost about 100
  cycles of latency, and the read select can instead be decoded a cycle early.
- `make pnr` does not exist yet, and the layout plan above leaves `atl_rrec`, `atl_sched` and
  `atl_cons` over 40,000 cells.
- The escalation threshold that meets both energy targets is 1, at which escalation almost
  never fires (25 of 1,000 noise-only candidates and no codeword at the three operating
  points). Noise-only candidates fail their first CRC check earlier than failed codewords,
  so their escalation metric is lower, and no threshold on that metric separates them. The
  rule as specified therefore gives no BLER gain from escalation, and it needs a review.
- After the last leaf or an early stop, the live paths stay clocked for the few cycles of
  the final CRC check.
- `make formal` is not part of the per-landing CI. The core's exclusive-write, node-input and
  partial-sum read properties are proved unbounded with PDR, but the two bounded core proofs
  (`formal-core-bmc_l4_n32` to depth 36, `formal-core-bmc_l2_n64` to depth 48) no longer
  finish in practical time with the node datapath and fail. They found no counterexample
  through steps 29 and 36. The scheduler proofs are bounded (depth 20 and 22 with at most
  four and two entries). The scheduler progress proof (`formal-sched-live`, depth 32) hit its
  40-minute limit at step 29 on a loaded machine, with no counterexample, and counts as a
  failure.
- At unit level with 40 percent I/O budgets, the frozen read data of `atl_sc` reaches its
  read enable in 605 ps (-307.6 ps), and `atl_crc` misses from `commit` to `idle` (-139.1 ps)
  and from `commit_count` to the RNTI masks (-33.6 ps). In the block these inputs come from
  flops, and the full-size run meets in both units.
- Coverage is not measured.
- One mutant is waived as an unobservable reset value (row 12 of `dv/mutants.tsv`), and three
  are proved equivalent with eqy during `make mutants` (rows 2, 21 and 30). The eqy proof of
  row 30 splits `atl_psum` into about 16,600 one-bit partitions and is the longest step of CI.
  A full `.ci/run` took 24 minutes on eight cores, shared with two formal proofs, and is
  estimated at 65 to 70 minutes on two cores, most of it in that proof.
