# Antlia-SCL

Antlia-SCL is a 5G NR downlink control (PDCCH) blind decoder. It decodes the candidates of a
slot with CRC-aided successive-cancellation list decoding at list size 2, 4 or 8 for polar
codes up to N = 512, checks every candidate against up to eight RNTIs, and writes one
result record per table entry over AXI. It targets ASAP7 at 575 MHz on one clock.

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
  metric since the last passing CRC check, against a threshold per AL and starting list
  size.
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
make coverage      # the CI test set built and run with COVERAGE=1, then make coverage-report
make coverage-report  # line, branch and cover-point coverage per unit from the tests' data
make formal        # SymbiYosys proofs of the scheduler and the decoder core (FORMAL_JOBS at a time)
make mutants       # the mutant table, each row on a copy of the tree
make accuracy      # bit-exact model against the floating-point CA-SCL peer (about five minutes)
make energy        # both energy figures at the top level and in the model, per AL for information
make energy-distributions  # capture point and metric distributions of failed L = 2 decodes
make test-top-etinv TB_ETINV_COUNT=1000  # the early-termination invariant on 1,000 pairs
make synth         # OpenROAD flow synthesis, SYN_TOP and SYN_PARAMS select a unit and its size
make synth-report  # cells, flops, macros, area and slow-corner slack per unit of that netlist
make pnr           # layout of every run in syn/pnr_plan.txt (make pnr-unit runs one)
make gate-synth gate-reset gate-test  # the synthesized netlist in Icarus with the cell models
make planted       # deliberate test bugs that the checker twins must catch (dv/planted.tsv)
```

`JOBS` (every core by default) sets the parallel jobs of `make mutants` and of the top-level
testbench build, so pass `JOBS=2` on a shared machine. `make print-tests` lists the targets of
`make test`. Results are written under `build/`, for example `build/model/accuracy.txt`,
`build/energy/`, `build/cov/report.txt` and `build/pnr/<run>.txt`.

The tests need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy and Python
3.11 with numpy 2.4.6, scipy 1.17.1, py3gpp 0.6.0 and pytest 8.3.4, and
`verilator_coverage` for coverage. `make elab`, `make mutants`, `make synth`,
`make synth-report`, `make pnr`, `make pnr-unit` and the gate-level targets need `FLOW_HOME`
to point at the OpenROAD flow, for the ASAP7 macro views. The gate-level targets need Icarus
Verilog. CI runs `.ci/run`, which is meant for the CI container because it calls apt-get and
pip. It installs the Python packages and ccache and runs lint, elab, every test target,
coverage, the formal proofs and the mutants, and ends with the `N passed, N failed` line. The
tests build and run once with coverage (`COVERAGE=1`) and coverage merges the data they
wrote. Every check, proof and mutant row is a job, and the jobs run one per core, longest
first. Checks listed in `dv/known_failures.txt` are reported but do not fail the run.

Software sees the block through `sw/atl_regs.h`, whose offsets and fields follow the
register map of the interface specification. `make test-regs` checks it against the RTL.

py3gpp 0.6.0 is the newest release on PyPI. It supplies the reliability sequence, the CRC
and sub-block interleaver patterns, CRC24C with the RNTI mask and the Gold sequence, which
`scripts/gen_tables.py` turns into `rtl/pkg/atl_tables_pkg.sv`. Its polar encoder and rate
matcher are correct only for N = 512 with repetition, so they produce the AL 8 and AL 16
stimulus and the model's own 3GPP TS 38.212 encoder produces AL 1, 2 and 4, checked against
py3gpp on every AL 8 and 16 case. py3gpp has no DCI function and its decoder is plain SC, so
the floating-point peer is the model's own CA-SCL at L = 8 (exact f and log-likelihood
metrics).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Single candidate, N = 512, K = 164, L = 8, descriptor fetch to result | 1,400 cycles | 1,337 cycles | `make test-latency-target` |
| Decode alone, N = 512, K = 164, L = 8 | | 1,189 cycles | `make test-core` |
| 64 candidates at N = 512, L = 8, no early termination, first fetch to last record | 95,000 cycles | 77,059 cycles | `make test-top-slot64` |
| Fork at L = 2, 4, 8 | at most 5 cycles at L = 8 | 3, 4, 5 cycles | `make test-path` |
| Construction cache miss | about 100 cycles | 45 cycles | `make test-cons` |
| Bit-exact against the model, single candidates | 2,000 codewords | 2,000 slots (every AL, A from 12 to 140, random list size, early termination and escalation) with every record equal, 200 per CI run | `make test-top-bitexact TB_COUNT=2000` |
| Multi-candidate slots against the model | 64 candidates, zero to four DCIs | every record and every event counter equal, review cases R2, R3, R7 and S1 and the CORESET geometry rules included, 8,761 checks | `make test-top-multi` |
| Merges at full descriptor rate | | jobs of 3 to 12 back-to-back entries from a memory without wait states, every record equal to the model | `make test-top-mergerate`, `make test-sched` |
| Early termination never changes a successful result | invariant | 1,000 candidate pairs (334 noise-only, 333 at BLER 1e-2, 333 at BLER 1e-3), every list size, escalation on, no pair differs and every record equals the model, 36 pairs per CI run | `make test-top-etinv TB_ETINV_COUNT=1000` |
| Requests that meet on one address or resource | outcome given for each | back-to-back starts, starts with both contexts busy, RNTI writes during a decode, beats for a sealed half, descriptor errors inside jobs, Q-channel requests against starts under both policies, budgets across the slot end and the Q-channel stop, and reset with beats held, each checked against the specification or the model, 12,025 checks | `make test-top-meet` |
| Escalated job stopped by the budget | record fields specified | stops at 2%, 50% and 95% of the second decode and 33 budgets across the end of the first decode, every record equal to the model | `make test-top-budget` |
| Reset in mid-decode | each reset alone, in mid-traffic, access in the first cycle after it | resets in the tree walk of an L = 8 decode, in an escalated second decode and in a Q-channel drain, each followed by a stream beat and an APB access in the first cycle and a slot equal to the model | `make test-top-midreset`, `make test-top-reset` |
| Core against the model | | 213 decodes per CI run, 1,545 in the full set, every step equal | `make test-core CORE_COUNT=56` |
| BLER at the float peer's 1e-2 SNR, A = 40, AL 1 | at most 1.5e-2 | 1.26e-2 | `make accuracy` |
| Same, A = 40, AL 4 | at most 1.5e-2 | 1.17e-2 | `make accuracy` |
| Same, A = 100, AL 8 | at most 1.5e-2 | 9.9e-3 | `make accuracy` |
| Noise-only SC-datapath enabled cycles against a full decode | at most 50% | 41.8% over all ALs at the top level (1,000 candidates, 328 escalated), 39.4% in the model (5,000 candidates) | `make energy` |
| Escalation to L = 8 at the BLER 1e-3 SNR, A = 40 AL 1, A = 40 AL 4, A = 100 AL 8 | at most 10% | 0, 0 and 0 of 1,000 at the top level, 0, 5 and 34 of 20,000 in the model | `make energy` |
| Scheduler records and path-memory ownership | proved | 7 of 7 proofs pass: core ownership unbounded with PDR at L_MAX = 4, N_MAX = 32 and at L_MAX = 2, N_MAX = 64, scheduler safety bounded at depth 17 (four entries) and 19 (two entries), progress at depth 21 (one entry), covers of both | `make formal` |
| Line and branch coverage per unit | 90% each | every unit at or above 94.4% of lines and 95.6% of branches, 163 of 164 cover-point bins hit | `make coverage` |
| Mutants | 30 rows, each killed or proved equivalent, at most two waived | 30 rows: 26 killed, 3 proved equivalent with eqy (rows 2, 21 and 30), 1 waived (row 12) | `make mutants` |
| Full-size synthesis, L_MAX = 8, N_MAX = 512, slow corner, before placement | 575 MHz | met on the tree before the last RTL change: 663,465 cells, 78,277 flops, 10 SRAM and register-file macros, 95,123.7 um2, worst slack +20.1 ps (`psel` to `pslverr`), +169.0 ps register to register | `make gate-synth`, `make synth-report SYN_PARAMS="L_MAX=8 N_MAX=512"` |
| Layout of each run of the layout plan | every net routed, no DRC violation, no negative slack at WC and BC | All made with the earlier port clock figures, so all must be made again. `atl_psum` passed. `atl_regs` misses WC setup by 8.6 ps on the tree before the last RTL change. `atl_path` misses WC setup by 19.9 ps, before the split of `leaf_valid`. The other runs were stopped before they finished (see Synthesis and layout) | `make pnr`, `make pnr-unit SYN_TOP=... SYN_PARAMS=...` |
| Gate level, full-size netlist | one slot equal to the model, control outputs known after reset from X | pass on the full-size netlist of the tree before the last RTL change: no X or Z on a control output in 529 samples over 272 cycles after reset from X, one AL 4 candidate (A = 140, N = 512, L = 8) decoded in 1,483 cycles with its record equal to the model's | `make gate-synth gate-reset gate-test` |
| CI | about 30 minutes on eight cores | 24 minutes (1,427 s) on eight cores, 43 checks passed, 0 failed | `.ci/run` |

The accuracy figures come from the bit-exact model, with fast nodes, on 4,000 codewords per
point. The RTL matches the model on every vector tested, but the accuracy run itself does
not simulate the RTL. `make accuracy` gave the same three figures in 255 s on the tree
before the thresholds per AL, which do not touch the L = 8 decode.

Both energy figures use one escalation threshold per AL (`NS_ESC_THRESHOLD[a]`, bits 15:0),
0, 6, 14, 25 and 47 for AL 1 to 16, which `make energy-threshold` derives from the model as
the 40th percentile of each AL's noise-only L = 2 escalation metrics. Merged jobs that start
at L = 4 use a second set (bits 31:16), 0, 3, 6, 10 and 25, from the L = 4 metrics of the
same candidates. The escalation metric is the growth of the best metric since the last
passing CRC check. The noise figure counts the power unit's path enables in the top-level
testbench, and every escalation decision there matched the model. `make energy` passes or
fails on the two figures of the requirements and prints the noise figure of each AL beside
them for information: 8.3%, 48.0%, 53.0%, 49.8% and 49.7% for AL 1 to 16 at the top level
(200 candidates each) and 7.2%, 43.5%, 49.4%, 50.6% and 46.5% in the model. More than 40% of
the AL 1 noise metrics are 0, so AL 1 never escalates. At the BLER 1e-3 points escalation
fires on none of the 19 AL 1 failures that L = 8 decodes, on 5 of 33 at AL 4 and on 34 of 49
at AL 8. At the float peer's 1e-2 SNR, list size 2 with escalation gives BLER 0.0595, 0.0750
and 0.0352 against 0.0126, 0.0117 and 0.0099 at L = 8. `make energy` took 28 minutes on
three cores of a shared machine, and `make energy-distributions` ran on the same derived
thresholds (escalated share of failed L = 2 noise decodes 0.322).

## Synthesis and layout

`make synth` maps `atl_top` module by module, because the final ABC pass of the flat netlist
did not finish within an hour. `make synth-report` then times the netlist with OpenSTA at
the slow corner, data pins only, and prints counts, area and the worst path of every unit.
The last full-size run, on the tree before the last RTL change (`make gate-synth`, 119
minutes on a machine shared with layout runs, then
`make synth-report SYN_PARAMS="L_MAX=8 N_MAX=512"`, 17 minutes) gave
663,465 cells, 78,277 flops, 22 clock gates and 10 macros in 95,123.7 um2. Every path meets
575 MHz at the slow corner before placement, with the earlier port clock figures (88.8 ps,
152.8 ps and 246.6 ps). The worst is +20.1 ps, from `psel` through the
access decode to `pslverr`, a port path of the block with 40% of the period outside it at
each end. Between registers the worst is +169.0 ps, from `head_q` of `atl_sched` into its
candidate table macro. The SC datapath is at +453.3 ps, the partial sums at +426.7 ps, the
CRC unit at +503.3 ps, the path manager at +544.2 ps and rate recovery at +387.7 ps.

The SDC (`syn/constraint.sdc`) gives every port of the block and of each unit wrapper a
minimum and a maximum delay. The maximum delays compose across units:

- A port that meets a flop in the unit on the other side, with no gate between, takes 10%
  of the period outside the unit. A hold mux or reset gate in front of a single flop counts
  as part of the flop, because ASAP7 has neither enable nor synchronous-reset flops, but an
  enable of a register bank does not.
- A net between two units with logic at both ends takes 50% at each end, or a split that
  the SDC lists with its reason. A split gives the sender's output one share and every
  receiver's input the rest of the period, so the two ends of a net add up to the
  period. Twenty-two nets are split, each toward the end with a flop or a few gates
  behind its port.
- A port of the block (APB, stream, AXI, interrupt, Q-channel and reset) takes 40%, because
  it faces the SoC interconnect. The Q-channel request is asynchronous and a false path.

Every port delay is referred to a virtual clock of the core period whose source latency
stands for a flop on another unit's clock tree. Inputs are launched early at the smallest
and late at the largest clock insertion delay measured in the routed unit layouts, and
outputs are captured for setup at the smallest slow-corner figure. The figures in the SDC
are 77.0 ps (smallest, fast corner) and 129.5 ps (smallest, slow corner), both from the
routed `atl_path` layout at L_MAX = 8, and 246.6 ps (largest, slow corner) from a routed
`atl_llrbuf` layout made under the previous port clocks, read at the register clock pins
with extracted parasitics (`make pnr-unit`, printed by `scripts/pnr_report.py`). The
`atl_path` figures came last and are below the 88.8 ps and 152.8 ps that every other layout
in the table was made with, so those runs must be made again. This is a modelling fix and
not an easing. The clock arrival of
the driving and the capturing flop was left out before, and every share still counts from
these latencies, so a path from an input port to an output port of a unit also carries the
117.1 ps between the largest tree and the smallest slow-corner tree. The hold of a net is
checked once, at the receiving unit's input, so outputs are captured at the smallest
insertion delay for hold, by a minimum output delay of 52.5 ps. Capturing them at the largest
one would ask every output of a unit on a small tree to hold its data for the whole spread
between the trees, which the receiver's input check already covers. Timing repair in clock
tree synthesis and global routing may insert as many buffers as the unit has instances
(`syn/hold_repair.tcl`), where the flow stops at 20%, because a unit with wide input buses
needs hold buffers on nearly every flop fed from a port (see the known issues).

Every array over 4,096 bits is an ASAP7 macro behind a RAM wrapper, except the channel
memory of `atl_rrec` (18 writes per cycle), and every unit over 40,000 cells has elaboration
parameters for a reduced size. `make pnr` lays out each run of the layout plan
(`syn/pnr_plan.txt`) from one `syn/config.mk` and one `syn/constraint.sdc`, and
`scripts/pnr_report.py` prints cells, macros, area, routed nets, router DRC violations, the
worst setup and hold slack and the clock insertion delay at WC and BC, run time and peak
memory, and fails the run on any miss. Every reduced size of the layout plan is under 40,000
cells, `atl_sc` only just. The reduced runs leave out what only the full size has: the L = 8
crossbar and six of the eight datapaths of `atl_sc` (the run has two at N = 128), six of the
eight path states of the CRC unit, half the paths and half the partial-sum store of
`atl_psum`, the N = 512 channel memory of `atl_rrec` (N = 128 in the run) and 48 of the 64
candidate entries of `atl_sched`. Those parts are timed only in the full-size run, before
placement.

Every run in the table was made with the earlier port clock figures (88.8 ps, 152.8 ps and
246.6 ps) and before the split of `leaf_valid`. The `atl_psum` and `atl_regs` runs also
started before the split of `chan_en` and the higher buffer limit. Neither unit has that
port, and neither run reached the old limit of 40%.

| Unit | Cells (`make synth synth-report SYN_TOP=...`) | Worst slow-corner slack before placement, earlier port clock figures | Layout run | Layout result (`make pnr-unit`) |
|---|---|---|---|---|
| `atl_regs` | 10,559 | +71.4 ps, `psel` to `pslverr` (+46.7 ps before the error flag got its own flop) | whole | failed at WC setup -8.6 ps, `penable` to `pslverr` (hold +41.1 ps, BC +104.5 ps and +11.6 ps, 13,597 nets routed, no DRC violation, 2.40 h), on the tree before the error flag got its own flop |
| `atl_out` with its status FIFO | 10,685 | +103.5 ps | whole | not passed: the first attempt stopped in clock tree synthesis at the flow's buffer limit (4,521 hold buffers, hold +14.0 ps against the 20 ps repair margin). The second passed clock tree synthesis with 5,200 hold buffers (setup +5.3 ps, hold +20.0 ps with placement parasitics) and was stopped in global routing to free memory |
| `atl_llrbuf` | 6,963 and 6 SRAM macros | +459.6 ps | whole | not passed: the first attempt stopped in clock tree synthesis at the buffer limit (3,665 hold buffers, hold -50.7 ps). The second passed clock tree synthesis with 4,801 hold buffers and global routing at setup +6.4 ps (`s_axis_tready`) and hold +19.6 ps with global-route parasitics, and was stopped in detailed routing to free memory |
| `atl_path` | 14,492 at L_MAX = 8 | +128.9 ps | whole, L_MAX = 8 | failed at WC setup -19.9 ps, `leaf_valid` into the sort keys (hold +46.8 ps, BC +293.1 ps and +7.9 ps, 14,195 nets routed, no DRC violation, 3.11 h), before `leaf_valid` was split 53% to 47% toward the path manager |
| `atl_cons` | 19,081 and 3 register-file macros | +166.0 ps | whole | not passed: passed clock tree synthesis (3,978 hold buffers, setup +28.3 ps, hold +20.0 ps with placement parasitics), stopped in global routing to free memory |
| `atl_sched` | 27,570 and 1 SRAM macro at CAND_MAX = 16 | +41.9 ps, `head_q` to the escalation thresholds | CAND_MAX = 16 | not passed: stopped in placement to free memory |
| `atl_crc` | 24,983 at L_MAX = 2 | +148.0 ps | L_MAX = 2 | not passed: stopped at the end of clock tree synthesis, after hold repair with 2,549 buffers, to free memory |
| `atl_psum` | 10,612 at L_MAX = 4, N_MAX = 256 | +130.8 ps | L_MAX = 4, N_MAX = 256 | pass: setup +29.8 ps and hold +22.4 ps at WC, +114.3 ps and +18.9 ps at BC, 11,742 nets routed, no DRC violation, 2.08 h |
| `atl_rrec` | 33,554 at N_MAX = 128 | +167.9 ps | N_MAX = 128 | not passed: stopped at the end of clock tree synthesis, after hold repair with 7,326 buffers, to free memory |
| `atl_sc` with its memories, elements and node datapath | 38,190 at L_MAX = 2, N_MAX = 128 | +147.8 ps | L_MAX = 2, N_MAX = 128 | not passed: passed placement, stopped in global routing to free memory. Its clock tree synthesis ran at the old buffer limit and left setup -7.1 ps and hold -16.5 ps with placement parasitics |

The synthesis report times data pins only, so the paths from `rst_n` are not in the
second column. Each reset-gated ready or valid output (`pready`, `irq`, `s_axis_tready`, the
AXI valid and ready outputs of `atl_out`, `rrec_ready` and `res_ready`) and `stat_pop` has a
path from `rst_n` through one or two gates, which the layouts time after the reset is
buffered.

The gate-level targets simulate the synthesized `atl_top` in Icarus with the ASAP7 cell
models and our macro models. `make gate-reset` started every flop and net at X, held reset
for 8 cycles and then found no X or Z on any control output in 529 samples over 272 cycles,
with an ID read and an IRQ_ENABLE write and read. `make gate-test` decoded one AL 4
candidate at N = 512 and L = 8 in 1,483 cycles with its record equal to the model's. The
netlist built in 228 s, the reset check took 166 s and the test 799 s on a loaded machine.

The full-size synthesis, its timing report and both gate-level checks ran on the tree just
before the last RTL change, which gives the decode error of `atl_regs` a flop of its own for
`pslverr` (one flop in a 663,465-cell netlist). They have not been run again since. The unit
run of the changed `atl_regs` (`make synth synth-report SYN_TOP=atl_regs_syn`) gives
10,559 cells and +71.4 ps from `psel` to `pslverr`, against +46.7 ps before.

## Release status

This is not release 1.0. Between main and the release stand:

- `make pnr` on the whole layout plan with this SDC. Every run so far was made with the
  earlier port clock figures, which the `atl_path` run has since lowered, so all ten must
  be made again. Under the earlier figures `atl_psum` passed, `atl_regs` missed WC setup by
  8.6 ps on `pslverr` (since addressed in the RTL) and `atl_path` by 19.9 ps on
  `leaf_valid` (since split toward the path manager in the SDC). The second attempts of
  `atl_out` and `atl_llrbuf` got through clock tree synthesis with their hold repaired and
  were stopped in routing. `atl_cons` and `atl_sc` were stopped in global routing and
  `atl_crc`, `atl_rrec` and `atl_sched` before it. Every stop was made to free memory for
  the other runs (see the layout table).
- `make gate-synth`, the full-size `make synth-report` and the gate-level checks on the tree
  that lands. They passed on the tree before the last RTL change, with the earlier port
  clock figures.
- The open review rows of the escalation rule (E6, E7 and E8), listed below.

The RTL is feature complete, and `.ci/run` passes on this tree.

## Known issues

- Of the ten runs of the layout plan only `atl_psum` passed, and it was made with the
  earlier port clock figures, so it must be made again. `atl_regs` routed with no DRC
  violation but missed WC setup by 8.6 ps on `pslverr`, before the RTL change that gives
  the decode error its own flop. `atl_path` routed with no DRC violation but missed WC setup
  by 19.9 ps on `leaf_valid`, before the SDC split that net toward the path manager. A
  detailed routing here takes 4 to 7 GB, and the machine (24 GB) held about four of them
  beside the full-size synthesis and `.ci/run`, so the other runs were stopped at the stages
  the layout table gives. None of them has had a second attempt under this SDC.
- Some port paths of the units cross with little time left under the SDC, because a port of
  the block or a split net leaves only the rest of the period inside the unit. The reset
  gates the ready and valid outputs that the interface specification holds low while
  `rst_n` is low (`pready`, `irq`, `s_axis_tready`, the AXI valid and ready outputs of
  `atl_out`, and inside the block `rrec_ready` and `res_ready`), and `pslverr` follows
  `psel` and `penable` in the access cycle. With 40% of the period outside the block at both
  ends, these paths keep 180.7 ps for the input buffer, one or two gates and the output
  buffer (204 ps under the figures the layouts were made with). The same holds for `slot_start`, the pending start flops of `atl_regs` masked by
  the scheduler's busy flags, and for the RNTI list wired through the SC controller from the
  scheduler to the CRC unit (145.9 ps). `pslverr` now comes from a decode error flop through
  one AND gate, but the whole path cannot move behind a register without an APB wait state,
  and the reset gates cannot without breaking the reset rule of the specification.
- The power unit is not laid out alone. Its path enables are made from the SC controller's
  live and busy outputs and go back into the SC controller and the partial sums, and those
  gates and wires get no unit budget. They are timed only in the full-size run before
  placement.
- The port clocks carry the spread between the smallest and the largest unit clock tree into
  every port path: 117.1 ps from the largest slow-corner tree (246.6 ps, `atl_llrbuf`, whose
  flops are balanced against its six SRAM macros) to the smallest (129.5 ps, `atl_path`). A
  later run that measures a smaller insertion delay than 77.0 ps at the fast corner or
  129.5 ps at the slow corner, or a larger one than 246.6 ps, moves the figures again, and
  the runs made with the old ones must be made again. OpenSTA applies one source latency to
  both corners, so the slow-corner hold check of every flop fed from a port starts from the
  fast corner's 77.0 ps, at least 52.5 ps before any unit's slow-corner tree. Hold repair
  therefore buffers nearly every such flop (5,200 hold buffers in `atl_out` and 4,801 in
  `atl_llrbuf`, where the first attempts stopped at the flow's limit), and
  `syn/hold_repair.tcl` lets it insert as many buffers as the unit has instances.
- The noise-only figure meets its target over all ALs (41.8%), but AL 4 alone is at 53.0%
  at the top level and AL 8 alone at 50.6% in the model (review row E7). The requirements
  set no figure per AL, so `make energy` prints these for information only. AL 1 never
  escalates, because its threshold is 0, and list size 2 there gives BLER 0.0595 at the float
  peer's 1e-2 SNR against 0.0126 at L = 8. At the BLER 1e-3 points escalation fires on 5 of
  the 33 AL 4 failures that L = 8 decodes and on 34 of 49 at AL 8. Two review rows stay open:
  a first CRC check that fails at once gives the whole metric (E6), and a candidate of another
  DCI size on a real DCI's CCEs escalates in about half the cases (E8).
- Since the candidate entries moved into a macro, the scheduler dispatches at most one job
  every two cycles, and the progress bound of its proof grew from 13 to 14 cycles. The
  64-candidate slot takes 3 cycles more than before.
- The construction cache answers the decoder's reads from flops one cycle after the address
  only when each sequence is read in order from address 0, one step at a time, on one entry.
  `atl_sc` and `atl_crc` read that way and an assertion in `atl_cons` checks it, but the core
  unit testbench uses its own cache model, so the order is checked in the construction unit
  test and at the top level only.
- The scheduler proofs are bounded (depth 17 at four entries, 19 at two, progress at depth
  21 with one entry) and do not reach the end of a four-entry slot of decoded entries. PDR
  did not converge on the scheduler. `formal-sched-reach` has a wall-clock time-out of
  1,200 s in `dv/formal/sched.sby`, so `.ci/run` runs it at a higher priority. It passed in
  627 s in the CI run of this tree.
- `make planted` stops the tests on planted faults for the twins `a_idle_slots`,
  `a_map_gap` and `a_record_head_busy`. `a_map_gap` fires first only on a fault outside the
  path manager, and `a_record_head_busy` only at the top level.
- The node cover bin `spc_2` is never hit, because single-parity-check nodes start at four
  leaves and a two-leaf node with its first leaf frozen is a repetition node.
- The interface specification lists `arvalid` and `rready` among the outputs that are low
  until reset ends. Both come from flops with a synchronous reset, so they are low from the
  first edge that samples `rst_n` low, not in the cycle before it. The top-level port
  checker takes the same reading.
- The rate recovery unit test draws some CORESET geometries whose CCE count is not a
  multiple of the duration, which the scheduler now rejects, so those cases exercise rate
  recovery on input the block never gives it.
- Each gate-level run decodes one candidate. No multi-candidate slot, error, Q-channel
  handshake or reset under traffic has run on a netlist.
- `make test-regs` compiles `sw/atl_regs.h` into the register testbench and reaches every
  register through the header's offsets and field positions. The descriptor and record bit
  positions, the entry status codes and the list-size codes of the header were compared with
  the specification by reading only. The testbench lists the header's macros in a C table by
  hand, so a register added to the header is not checked until it gets a row there.
- One mutant is waived as an unobservable reset value (row 12 of `dv/mutants.tsv`), and three
  are proved equivalent with eqy during `make mutants` (rows 2, 21 and 30). The eqy proof of
  row 30 joins the bits of each net of `atl_psum` into one partition (281 partitions) and is
  the longest step of the mutant run.
- `.ci/run` has not been timed on two cores. From the 135 minutes of CPU time it used on
  eight cores on an earlier tree we estimate about 70 minutes on two idle cores.
