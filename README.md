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
make energy        # both energy figures, over all ALs and per AL, at the top level and in the model
make energy-distributions  # capture point and metric distributions of failed L = 2 decodes
make test-top-etinv TB_ETINV_COUNT=1000  # the early-termination invariant on 1,000 pairs
make synth         # OpenROAD flow synthesis, SYN_TOP and SYN_PARAMS select a unit and its size
make synth-report  # cells, flops, macros, area and slow-corner slack per unit of that netlist
make pnr           # layout of every run in syn/pnr_plan.txt (make pnr-unit runs one)
make gate-synth gate-reset gate-test  # the synthesized netlist in Icarus with the cell models
make planted       # deliberate test bugs that the checker twins must catch (dv/planted.tsv)
```

`JOBS` (every core by default) sets the parallel jobs of `make mutants` and of the Verilator
builds, so pass `JOBS=2` on a shared machine. `make print-tests` lists the targets of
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
register map of the interface specification.

py3gpp 0.6.0 is the newest release served. It supplies the reliability sequence, the CRC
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
| Multi-candidate slots against the model | 64 candidates, zero to four DCIs | every record equal, review cases R2, R3, R7 and S1 included | `make test-top-multi` |
| Merges at full descriptor rate | | jobs of 3 to 12 back-to-back entries from a memory without wait states, every record equal to the model | `make test-top-mergerate`, `make test-sched` |
| Early termination never changes a successful result | invariant | 1,000 candidate pairs (334 noise-only, 333 at BLER 1e-2, 333 at BLER 1e-3), every list size, escalation on, no pair differs and every record equals the model, 36 pairs per CI run | `make test-top-etinv TB_ETINV_COUNT=1000` |
| Requests that meet on one address or resource | outcome given for each | back-to-back starts, starts with both contexts busy, RNTI writes during a decode, beats for a sealed half, descriptor errors inside jobs, Q-channel requests against starts under both policies, budgets across the slot end and the Q-channel stop, and reset with beats held, each checked against the specification or the model, 12,025 checks | `make test-top-meet` |
| Escalated job stopped by the budget | record fields specified | stops at 2%, 50% and 95% of the second decode and 33 budgets across the end of the first decode, every record equal to the model | `make test-top-budget` |
| Reset in mid-decode | each reset alone, in mid-traffic, access in the first cycle after it | resets in the tree walk of an L = 8 decode, in an escalated second decode and in a Q-channel drain, each followed by a stream beat and an APB access in the first cycle and a slot equal to the model | `make test-top-midreset`, `make test-top-reset` |
| Core against the model | | 213 decodes per CI run, 1,545 in the full set, every step equal | `make test-core CORE_COUNT=56` |
| BLER at the float peer's 1e-2 SNR, A = 40, AL 1 | at most 1.5e-2 | 1.26e-2 | `make accuracy` |
| Same, A = 40, AL 4 | at most 1.5e-2 | 1.17e-2 | `make accuracy` |
| Same, A = 100, AL 8 | at most 1.5e-2 | 9.9e-3 | `make accuracy` |
| Noise-only SC-datapath enabled cycles against a full decode | at most 50% | 41.8% over all ALs (1,000 candidates, 328 escalated). Per AL alone (200 each), 8.3%, 48.0%, 53.0%, 49.8% and 49.7% for AL 1, 2, 4, 8 and 16, so AL 4 alone is over 50% | `make energy` |
| Escalation to L = 8 at the BLER 1e-3 SNR, A = 40 AL 1, A = 40 AL 4, A = 100 AL 8 | at most 10% | 0, 0 and 0 of 1,000 | `make energy` |
| Scheduler records and path-memory ownership | proved | 7 of 7 proofs pass: core ownership unbounded with PDR at L_MAX = 4, N_MAX = 32 and at L_MAX = 2, N_MAX = 64, scheduler safety bounded at depth 17 (four entries) and 19 (two entries), progress at depth 21 (one entry), covers of both | `make formal` |
| Line and branch coverage per unit | 90% each | every unit at or above 94.4% of lines and 95.6% of branches, 153 of 154 cover-point bins hit | `make coverage` |
| Mutants | 30 rows, each killed or proved equivalent, at most two waived | 30 rows: 26 killed, 3 proved equivalent with eqy (rows 2, 21 and 30), 1 waived (row 12) | `make mutants` |
| Full-size synthesis, L_MAX = 8, N_MAX = 512, slow corner, before placement | 575 MHz | met: 656,662 cells, 77,851 flops, 10 SRAM and register-file macros, 94,450 um2, worst setup slack +151.0 ps (+187.6 ps register to register), on the tree before the last changes listed under Synthesis and layout | `make synth synth-report SYN_PARAMS="L_MAX=8 N_MAX=512"` |
| Layout of each run of the layout plan | every net routed, no DRC violation, no negative slack at WC and BC | `atl_path` at L_MAX = 8 and `atl_regs` pass, `atl_out` and `atl_llrbuf` stop in clock tree synthesis, `atl_cons` not finished, five runs not made (see Synthesis and layout) | `make pnr`, `make pnr-unit SYN_TOP=... SYN_PARAMS=...` |
| Gate level, full-size netlist | one slot equal to the model, control outputs known after reset from X | pass on the same full-size netlist: no X or Z on a control output in 529 samples over 272 cycles after reset from X, one AL 4 candidate (A = 140, N = 512, L = 8) decoded in 1,471 cycles with its record equal to the model's | `make gate-synth gate-reset gate-test` |
| CI | about 30 minutes on eight cores | 31 minutes (1,870 s) on eight cores shared with a layout run, 42 checks passed, 0 failed, 135 minutes of CPU time | `.ci/run` |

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
testbench, and every escalation decision there matched the model. `make energy` also holds
each AL alone to 50%, which the requirements do not ask. AL 4 misses that at the top level
(53.0%) and AL 8 in the model (50.6%), so the target fails. More than 40% of the AL 1 noise
metrics are 0, so AL 1 never escalates. At the BLER 1e-3 points escalation fires on none of
the 19 AL 1 failures that L = 8 decodes, on 5 of 33 at AL 4 and on 34 of 49 at AL 8. At the
float peer's 1e-2 SNR, list size 2 with escalation gives BLER 0.0595, 0.0750 and 0.0352
against 0.0126, 0.0117 and 0.0099 at L = 8. The figures of `make energy` were measured
before the thresholds of jobs that start at L = 4 were added. Its slots start every job at
L = 2 and so use only the first set, but it has not run again since. `make
energy-distributions` was last run at the single threshold used before.

## Synthesis and layout

`make synth` maps `atl_top` module by module, because the final ABC pass of the flat netlist
did not finish within an hour. `make synth-report` then times the netlist with OpenSTA at
the slow corner, data pins only, and prints counts, area and the worst path of every unit.
The full-size run (`make gate-synth`, then `make synth-report SYN_PARAMS="L_MAX=8
N_MAX=512"`, 2.3 hours on a loaded machine) gave 656,662 cells, 77,851 flops, 10 macros and
94,450 um2, with every path met before placement. The worst path runs from the APB enable
to `pslverr` (+151.0 ps, both ports at the logic share), the worst register-to-register
path from `head_q` of `atl_sched` to the decode cycle counter (+187.6 ps). The SC datapath
is at +416.8 ps, the path manager at +512.8 ps and the CRC unit at +536.0 ps. This run was
made on the tree before four later changes: the SC controller reads the CRC unit's check
state in place of its idle output, the escalation compare selects one of
ten thresholds by the job's AL and list size, the scheduler checks the CORESET duration and
bundle size, and the register map holds the thresholds. Each adds at most a few gates
beside flops, and none has been timed at full size.

Every array over 4,096 bits is an ASAP7 macro behind a RAM wrapper, except the channel
memory of `atl_rrec` (18 writes per cycle), and every unit over 40,000 cells has elaboration
parameters for a reduced size. `make pnr` lays out each run of the layout plan
(`syn/pnr_plan.txt`) from one `syn/config.mk` and one `syn/constraint.sdc`, and
`scripts/pnr_report.py` prints cells, macros, area, routed nets, router DRC violations, the
worst setup and hold slack at WC and BC, run time and peak memory, and fails the run on any
miss. The SDC gives every port of a unit wrapper a minimum and a maximum delay. A port that
meets a flop in the unit on the other side, with no gate between, takes 10% of the period,
every other port 40%, and the reasons are in the SDC. Every reduced size of the layout plan
is under 40,000 cells, `atl_sc` only just.

| Unit | Cells (`make synth synth-report SYN_TOP=...`) | Slow-corner slack before placement | Layout run | Layout result (`make pnr-unit`) |
|---|---|---|---|---|
| `atl_regs` | 8,467 | +152.5 ps | whole | pass: 11,592 nets routed, no DRC violation, WC setup +4.9 ps, hold +69.7 ps, BC setup +156.8 ps, hold +18.2 ps, 1.50 h, 4.6 GB |
| `atl_out` with its status FIFO | 10,685 | +510.5 ps | whole | fails in clock tree synthesis, see the known issues |
| `atl_llrbuf` | 6,963 and 6 SRAM macros | +633.5 ps | whole | fails in clock tree synthesis, see the known issues |
| `atl_path` | 14,492 | +168.0 ps | whole, L_MAX = 8 | pass: 15,068 nets routed, no DRC violation, WC setup +27.4 ps, hold +87.4 ps, BC setup +531.3 ps, hold +19.3 ps, 1.03 h, 7.0 GB |
| `atl_cons` | 19,081 and 3 register-file macros | +196.5 ps | whole | started, through clock tree synthesis and hold repair, not finished when these notes were written |
| `atl_sched` | 72,589 and 1 SRAM macro at full size, 27,081 at CAND_MAX = 16 | +178.4 ps at CAND_MAX = 16 | CAND_MAX = 16 | not run |
| `atl_crc` | 70,435 at full size, 24,983 at L_MAX = 2 | +115.7 ps at L_MAX = 2 | L_MAX = 2 | not run |
| `atl_psum` | 57,034 at full size, 10,612 at L_MAX = 4, N_MAX = 256 | +261.7 ps at the reduced size | L_MAX = 4, N_MAX = 256 | not run |
| `atl_rrec` | 85,884 at full size, 33,834 at N_MAX = 128 | +473.7 ps at N_MAX = 128 | N_MAX = 128 | not run |
| `atl_sc` with its memories, elements and node datapath | about 320,000 at full size, 38,190 at L_MAX = 2, N_MAX = 128 | +196.7 ps at the reduced size | L_MAX = 2, N_MAX = 128 | not run |

The `atl_crc` and `atl_sc` figures are of this tree. The others, and the layouts, are of the
tree before the escalation thresholds per AL and the CORESET checks, which add registers to
`atl_regs` and a few gates to `atl_sched`. The `atl_regs` layout also ran with the SDC
before the per-port lists, in which every port of the unit took the logic share. The lists
lower only the maximum delay of fifteen of its inputs.

The gate-level targets simulate the synthesized `atl_top` in Icarus with the ASAP7 cell
models and our macro models, on the full-size netlist above. `make gate-reset` started every
flop and net at X, held reset for 8 cycles and then found no X or Z on any control output in
529 samples over 272 cycles, with an ID read and an IRQ_ENABLE write and read. `make
gate-test` decoded one AL 4 candidate (A = 140, N = 512, L = 8) in 1,471 cycles with its
record equal to the model's. The netlist built in 3 minutes, the reset check took 3 and the
test 15 minutes on a loaded machine.

## Release status

This is not yet release 1.0. Between main and the release stand `make pnr` for every run of
the layout plan (the SDC's minimum port delays stop two runs in clock tree synthesis, one run
had not finished and five have not been made), a full-size timing run of this tree, and the escalation rule's per-AL
energy figure and open review rows, all listed below.

## Known issues

- `make pnr` has laid out two of the ten runs of the layout plan. `atl_out` and
  `atl_llrbuf` stop in clock tree synthesis, where hold repair reaches the flow's buffer limit
  (1,987 and 1,459 endpoints, worst -122.8 ps and -250.1 ps, 2,253 and 1,834 buffers
  inserted). The endpoints are flops fed from input ports, such as the AXI write response into
  the result-error flag of `atl_out` and the slot start into the sealed flags of `atl_llrbuf`.
  The SDC's minimum input delay (2% of the period) stands for the clock-to-output delay of the
  driving flop but leaves out that flop's clock insertion delay, while the capturing flop's
  clock arrives after the unit's own tree. A virtual clock with a source latency equal to
  the insertion delay would model a driver on the same tree, but it loosens hold at the ports,
  so the constraint is unchanged. The `atl_cons` run got through clock tree synthesis and
  had not finished routing when these notes were written. `atl_sched`, `atl_crc`,
  `atl_psum`, `atl_rrec` and `atl_sc` have not been laid out.
- The `atl_regs` layout passed with +4.9 ps of setup slack at WC after routing, so its APB
  paths have little margin. The `atl_path` run passed on its second attempt, after the hold repair margin of 20 ps
  (`HOLD_SLACK_MARGIN` in `syn/config.mk`). The first missed BC hold by 1.6 ps on three
  register-to-register paths and ran with the step costs at the flop share, which the SDC now
  gives only to ports that meet a flop. The fork loop keeps +27.4 ps at WC after routing.
- 575 MHz at full size is shown before placement on the tree before the last changes (see
  Synthesis and layout), not on this tree. A port whose other side is logic takes 40% of the
  period at both ends, so a unit that meets its budgets does not show that a path across two
  units meets; only the full-size run does.
- With a threshold per AL the noise-only figure is 41.8% over all ALs, but 53.0% for AL 4
  alone at the top level and 50.6% for AL 8 alone in the model, so `make energy` fails its
  per-AL check (review row E7). AL 1 never escalates, because its threshold is 0, and list
  size 2 there gives BLER 0.0595 at the float peer's 1e-2 SNR against 0.0126 at L = 8. At the
  BLER 1e-3 points escalation fires on 5 of the 33 AL 4 failures that L = 8 decodes and on 34
  of 49 at AL 8. Two review rows stay open: a first CRC check that fails at once gives the
  whole metric (E6), and a candidate of another DCI size on a real DCI's CCEs escalates in
  about half the cases (E8). `make energy` has not run again since the thresholds of jobs that
  start at L = 4 were added.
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
  435 s in the CI run of this tree.
- `make planted` stops the tests on planted faults for the twins `a_idle_slots`,
  `a_map_gap` and `a_record_head_busy`. `a_map_gap` fires first only on a fault outside the
  path manager, and `a_record_head_busy` only at the top level.
- The node cover bin `spc_2` is never hit, because single-parity-check nodes start at four
  leaves and a two-leaf node with its first leaf frozen is a repetition node.
- The gate-level checks ran on the full-size netlist of the tree before the last changes,
  like the timing run. Each gate-level run decodes one candidate. No multi-candidate slot,
  error, Q-channel handshake or reset under traffic has run on a netlist.
- The scheduler rejects the CORESET geometries that the interface specification lists.
  Geometries that 3GPP TS 38.211 also forbids but the specification does not list (a shift
  above 274, a CCE count that is not a multiple of the duration) are decoded as given.
- `sw/atl_regs.h` was compared with the register map of the specification by reading. No
  test compiles it against the RTL.
- One mutant is waived as an unobservable reset value (row 12 of `dv/mutants.tsv`), and three
  are proved equivalent with eqy during `make mutants` (rows 2, 21 and 30). The eqy proof of
  row 30 joins the bits of each net of `atl_psum` into one partition (281 partitions) and is
  the longest step of the mutant run.
- `.ci/run` has not been timed on two cores. From its 135 minutes of CPU time on eight cores
  we estimate about 70 minutes on two idle cores.
