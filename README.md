# Antlia-SCL

Antlia-SCL is a 5G NR downlink control (PDCCH) blind decoder. It decodes the candidates of a
slot with CRC-aided successive-cancellation list decoding at list size 2, 4 or 8 for polar
codes up to N = 512, checks every candidate against up to eight RNTIs, and writes one
result record per table entry over AXI. It also decodes up to two PBCH jobs per slot and
reports the 32-bit PBCH payload, and up to sixteen UCI jobs per slot, which decode the
uplink control information of 3GPP TS 38.212 section 6.3.1 from a UCI table in memory. It
targets ASAP7 at 575 MHz on one clock.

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

- APB4 registers with two shadowed slot contexts (the next slot is programmed while the current
  one decodes), error counters, interrupt causes and a 128-entry status FIFO.
- LLR store of 2 x 128 CCEs at 6 bits per LLR in ASAP7 SRAM macros, filled over AXI4-Stream
  while the other half is decoded, with the stream ready from flops.
- Descriptor fetch over AXI4 in bursts that never cross 4 KB, with validation of every
  descriptor and one 32-byte record per table entry. The validated entries of both slot
  contexts sit in one SRAM macro, and the fields that merging changes stay in flops.
- Merging of identical candidates across search spaces in one CAM compare per descriptor, so
  one decode serves all their RNTIs. Decoding starts once the table is merged and runs in
  descending AL, with a found map, an early stop on the expected DCI counts, a cycle budget and
  a table overrun flag.
- Rate recovery that rebuilds the 3GPP TS 38.211 REG order for interleaved and multi-symbol
  CORESETs, Gold-sequence descrambling, repetition combining, puncturing and shortening, and
  sub-block deinterleaving.
- Code construction per (K, E) into a four-entry cache held in register-file macros, with the
  fast-node classes of every tree node of up to 16 leaves.
- SCL decoding with eight datapaths of sixteen processing elements, pointer-based lazy copy of
  path memories, rate-0, rate-1, repetition and single-parity-check nodes of up to 16 leaves, a
  bitonic 2L-to-L selection, per-path distributed CRC checks taken a node at a time with early
  termination, and escalation from L = 2 or 4 to L = 8 on the growth of the best metric since the
  last passing CRC check, against a threshold per AL and starting list size.
- Clock enables per unit and per SC path, following the list members the decode holds and
  dropped when the tree walk ends, and the Q-channel with drain before acceptance. Reset is
  the Q-channel device reset, and a register access or stream beat that meets Q_STOPPED
  raises `qactive` without a clock edge and waits until the block runs again.
- Every output of the block except `qactive` is a flop or a function of flops, with no path
  from an input, so the block boundary is timed from registers at both ends.
- PBCH decoding (3GPP TS 38.212 section 7.1) of up to two PBCH jobs per slot, programmed in
  next-slot registers so that release 1.0 descriptors keep their meaning. A PBCH job is
  gathered from eight store CCEs, descrambled from c(864v) by a constant jump of the Gold
  sequence, decoded ahead of the table jobs with the PBCH CRC rule, and skipped as
  `NOT_FOUND` when its LLR magnitude sum is below a programmable floor. Its record, at rows 64
  and 65 of the result area, carries the payload before interleaving and scrambling, the
  magnitude sum and a PBCH flag, which the status word also carries. Found PBCHs have their own
  interrupt cause and counter.
- UCI decoding (3GPP TS 38.212 sections 6.3.1.2 to 6.3.1.4) of up to sixteen jobs per slot,
  for A from 12 to 140 and E up to 8,192. The jobs come from a UCI table in memory whose
  address and count are next-slot registers, so release 1.0 and 1.1 software and descriptors
  keep their meaning. Each descriptor is validated as it arrives, and the jobs are decoded
  after the PBCH jobs and ahead of the table jobs. Rate recovery gathers the job's store CCEs,
  undoes the triangular channel interleaver through 18 x 18 tiles, and combines repetitions at
  every N from 32 to 512 in exact sums that are rounded when the decoder reads them. The
  construction places the parity-check (PC) bits with the weight bit, and the decoder gives
  PC leaves the value of each path's five-bit parity register. The CRC6 and CRC11 checks feed
  the early termination. The record, at rows 66 to 81 of the result area, carries the
  payload, the metric, the 18-bit LLR magnitude sum and a UCI flag, which the status word also
  carries. Found UCIs have their own interrupt cause and counter.
- Not decoded: a UCI job whose code needs N = 1024 under the uplink rule (K above 64 with E
  above 576) is outside the block's code range, and a job with E below K + n_PC has no
  construction. Both report `INVALID`.

The interface specification, the design notes, the verification notes and the design
review are in `doc/`.

## Building and testing

```
make lint          # Verilator -Wall and slang on the full build and the reduced L_MAX = 2 build
make elab          # Yosys reads the whole design: no unintended latch, loop, undriven or
                   # multiply driven net, no input-to-output path
make test          # model, unit and top-level tests, with the core also at L_MAX = 4, N_MAX = 256
make coverage      # the CI test set built and run with COVERAGE=1, then make coverage-report
make coverage-report  # line, branch and cover-point coverage per unit from the tests' data
make formal        # SymbiYosys proofs of the scheduler, the decoder core and the result
                   # writer (FORMAL_JOBS at a time)
make mutants       # the mutant table, each row on a copy of the tree
make accuracy      # bit-exact model against the floating-point CA-SCL peer, DCI and PBCH
                   # (about seven minutes)
make accuracy-pbch # the PBCH point alone (about three minutes)
make accuracy-uci  # the three UCI points (about two minutes)
make energy        # both energy figures at the top level and in the model, per AL for information
make energy-distributions  # the share of failed L = 2 decodes that escalate, per population
make test-top-etinv TB_ETINV_COUNT=1000  # the early-termination invariant on 1,000 pairs
make test-top-pbch TB_PBCH_COUNT=500     # at least 500 PBCH codewords against the model
make test-top-uci TB_UCI_COUNT=500       # UCI codewords against the model (500 in CI)
make synth         # OpenROAD flow synthesis of SYN_TOP (atl_top or a wrapper such as
                   # atl_sc_syn) at SYN_PARAMS
make synth-report  # cells, flops, macros, area and slow-corner slack per unit of that netlist
make synth synth-report SYN_HIER=1  # a unit wrapper with its modules kept, cells and flops
                                    # per instance
make pnr           # layout of every run in syn/pnr_plan.txt (make pnr-unit runs one)
make gate-synth gate-reset gate-test  # the synthesized netlist in Icarus with the cell models
make gate-rtl-reset gate-rtl-test    # the same testbench on the RTL in Verilator
make planted       # deliberate test bugs that the checker twins must catch (dv/planted.tsv)
```

`JOBS` (every core by default) sets the parallel jobs of `make mutants` and of the top-level
testbench build, so pass `JOBS=2` on a shared machine. `make print-tests` lists the targets of
`make test`, and results are written under `build/` (for example `build/pnr/<run>.txt`).
Software sees the block through `sw/atl_regs.h`.

The tests need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Python 3.11
with numpy 2.4.6, scipy 1.17.1, py3gpp 0.6.0 and pytest 8.3.4, and `verilator_coverage` for
coverage. `make elab`, `make mutants`, the synthesis, layout and gate-level targets need
`FLOW_HOME` to point at the OpenROAD flow, and the gate-level targets need Icarus Verilog.

CI runs `.ci/run` in its container. It runs lint, elab, every test target, coverage, the
formal proofs and the mutants, one job per core, and ends with an `N passed, N failed` line.
Checks listed in `dv/known_failures.txt` are reported but do not fail the run.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Single candidate, N = 512, K = 164, L = 8, descriptor fetch to result | 1,400 cycles | 1,338 cycles | `make test-latency-target` |
| Decode alone, N = 512, K = 164, L = 8 | | 1,189 cycles | `make test-core` |
| 64 candidates at N = 512, L = 8, no early termination, first fetch to last record | 95,000 cycles | 77,060 cycles | `make test-top-slot64` |
| The same 64 candidates with both PBCH jobs, first fetch to last record | reported beside 95,000 | 78,298 cycles, every record equal to the model | `make test-top-slot64-pbch` |
| One PBCH job at L = 8, `SLOT_START` on an idle block to its record | 1,400 cycles | 768 cycles | `make test-latency-pbch` |
| Fork at L = 2, 4, 8 | at most 5 cycles at L = 8 | 3, 4, 5 cycles | `make test-path` |
| One UCI job, A = 140, E = 576 (N = 512), L = 8, `SLOT_START` on an idle block with an empty construction cache to its record | 1,400 cycles | 1,301 cycles | `make test-top-latency-uci` |
| Preparation of a UCI job with E = 8,192, acceptance to the end of rate recovery | 1,100 cycles | 804 cycles (24 jobs at N = 256 and 512) | `make test-rrec` |
| Rate recovery cells at N_MAX = 512, flat, before placement | | 119,073, 17,336 flops, 2 clock gates, worst slack +104.8 ps | `make synth synth-report SYN_TOP=atl_rrec_syn SYN_PARAMS="N_MAX=512"` |
| Construction cache miss | about 100 cycles | 45 cycles, DCI and UCI entries alike | `make test-cons` |
| Bit-exact against the model, single candidates | 2,000 codewords | 2,000 slots, every record equal (every AL, A from 12 to 140, random list size, early termination and escalation), 200 per CI run | `make test-top-bitexact TB_COUNT=2000` |
| Multi-candidate slots against the model | 64 candidates, zero to four DCIs | 8,761 checks, every record and event counter equal | `make test-top-multi` |
| Bit-exact PBCH against the model | at least 500 codewords | 514 PBCH jobs in 309 slots (every v, both L_max classes, N_ID^cell 0 to 1007 and 1023), every record, status word and counter equal, 40 codewords per CI run | `make test-top-pbch TB_PBCH_COUNT=500` |
| Bit-exact UCI against the model | at least 500 codewords | 500 UCI jobs in 72 slots (356 found) over A from 12 to 140 and E up to 8,192, every rate-matching mode at every N, both edges between puncturing and shortening, the CRC6/CRC11 edge and K = 25 with and without the weight bit, every record, status word and counter equal | `make test-top-uci` |
| UCI directed cases | review rows U1 to U5, read errors, INVALID and LLR_MISSING, budget, Q-channel, resets | 3,823 checks against the model, including the slot of 64 candidates, both PBCH jobs and 16 UCI jobs drained once (82 status words, no overflow) | `make test-top-ucicases` |
| PBCH directed cases | review rows PB1 to PB5, budget, Q-channel, reset, INVALID, LLR_MISSING, table count 0 | 3,344 checks against the model | `make test-top-pbchcases` |
| Merges at full descriptor rate | | jobs of 3 to 12 back-to-back entries, every record equal to the model | `make test-top-mergerate`, `make test-sched` |
| Early termination never changes a successful result | invariant | no difference in 1,024 candidate pairs (1,000 DCI pairs, noise-only, BLER 1e-2 and 1e-3, 12 PBCH pairs and 12 UCI pairs, 31,381 checks, 660 found) on `5775819`, whose design RTL is this tree's, 36 DCI, 12 PBCH and 12 UCI pairs per CI run | `make test-top-etinv TB_ETINV_COUNT=1000` |
| Requests that meet on one address or resource | outcome given for each | 18,546 checks against the specification or the model | `make test-top-meet` |
| Escalated job stopped by the budget | record fields specified | stops at 2%, 50% and 95% of the second decode and 33 budgets across the first, every record equal to the model | `make test-top-budget` |
| Q-channel wake with the clock stopped, and the Q-channel device reset | an access or stream beat raises `qactive` with no clock edge and waits until the return to run, reset values of the specification | 168 checks on the delivered build and 168 on the L_MAX = 2 build (an access and a stream beat with `clk` stopped, `SLOT_START` with `clk` stopped, a requester on a running clock, `qactive` through a slot start, four reset cases with an access in the first cycle after each) | `make test-top-qwake`, `make test-top-qwake-l2` |
| Slow AXI subordinates and resets of one edge | no bound on a subordinate's latency, each reset alone | 1,102 checks: write responses 4,500 cycles late, `awready`, `wready` and `arready` low for 6,000 to 20,000 cycles, read data 20,000 cycles late, and eight resets of one edge in a gather, a late response and a stalled read, every record, status word and counter equal to the model | `make test-top-slowaxi` |
| Budget up to the slot end | a budget that runs out before the slot ends is counted | 3,021 checks on three slots with write responses 200 cycles late, budgets from after the last record to past the last response, swept cycle by cycle around it | `make test-top-slowbudget` |
| Budgets of both slot contexts running out together | `CNT_BUDGET` counts every slot whose budget ran out | 9,502 checks: a slot of eleven entries, a PBCH and a UCI job decoding while a second slot waits, the second budget running out from three cycles before to three after the first at six budget pairs and with the halves swapped, every record, status word and counter equal to one of the model's outcomes | `make test-top-budgetpair` |
| Register reset values and the status FIFO head | reset values at the earliest access after every reset, status words in order under every meeting of pop and push | 40,560 checks (every register read first after six kinds of reset, dirty blocks reset, a slot of reset values) and 35,537 checks (pops against pushes, wait states, a full and overflowing FIFO, resets with words held), every record, status word and counter equal to the model | `make test-top-resetregs`, `make test-top-statusfifo` |
| Reset in mid-decode | each reset alone, in mid-traffic, access in the first cycle after it | resets in an L = 8 tree walk, an escalated decode and a Q-channel drain, each slot equal to the model | `make test-top-midreset`, `make test-top-reset` |
| Core against the model | | 213 decodes per CI run, 1,545 in the full set, every step equal | `make test-core CORE_COUNT=56` |
| BLER at the float peer's 1e-2 SNR, A = 40, AL 1 | at most 1.5e-2 | 1.26e-2 | `make accuracy` |
| Same, A = 40, AL 4 | at most 1.5e-2 | 1.17e-2 | `make accuracy` |
| Same, A = 100, AL 8 | at most 1.5e-2 | 9.9e-3 | `make accuracy` |
| Same, PBCH (A = 32, K = 56, E = 864) | at most 1.5e-2 | 1.21e-2 at -7.98 dB | `make accuracy`, `make accuracy-pbch` |
| Same, UCI A = 16, E = 432 (N = 256, PC bits with the weight bit) | at most 1.5e-2 | 9.6e-3 at -8.74 dB | `make accuracy-uci` |
| Same, UCI A = 40, E = 2,000 (N = 512, repetition) | at most 1.5e-2 | 1.09e-2 at -11.93 dB | `make accuracy-uci` |
| Same, UCI A = 100, E = 480 (N = 512, puncturing) | at most 1.5e-2 | 1.08e-2 at -2.27 dB | `make accuracy-uci` |
| Noise-only SC-datapath enabled cycles against a full decode | at most 50% | 41.8% at the top level (1,000 candidates), 39.4% in the model (5,000), over all ALs, on `5775819` | `make energy` |
| Escalation to L = 8 at the BLER 1e-3 SNR, A = 40 AL 1, A = 40 AL 4, A = 100 AL 8 | at most 10% | 0, 0 and 0 of 1,000 at the top level, 0, 5 and 34 of 20,000 in the model, on `5775819` | `make energy` |
| Scheduler records, path-memory ownership and result writer AXI writes | proved | 13 of 13 sby tasks pass. Path-memory ownership at two sizes, the result writer's safety and its progress bounds under a fair subordinate are proved unbounded, and the progress bounds hold to depth 30 under a free one. Scheduler safety holds to depth 17 and 19 and progress to depth 21 with the AXI subordinate and the result writer free, in one task of table, PBCH and UCI jobs and one of UCI jobs alone, with both PBCH jobs and up to two UCI jobs of a slot. The covers of the scheduler (to depth 24, a UCI decode and a slot end after UCI records among them), the core (depth 30) and the result writer (depth 40 and 30) are reached | `make formal` |
| Line and branch coverage per unit | 90% each | at least 97.2% of lines and 96.4% of branches in every unit, 244 of 245 cover-point bins hit (every PBCH and UCI bin), on `14eebd0` | `make coverage` |
| Mutants | 30 rows, 6 on the PBCH lines, 2 on the registered write data beats, 10 on the UCI lines and 6 on the rate recovery lines of its area reduction, each killed or proved equivalent, at most two waived | 53 rows, 9 of them on the UCI lines (row 45 left the table with its line): 46 killed, 5 proved equivalent, 2 waived, on `14eebd0` | `make mutants` |
| Full-size synthesis, L_MAX = 8, N_MAX = 512, slow corner, before placement | 575 MHz | met with the port drive and load, worst slack +331.8 ps in the scheduler (756,483 cells, 90,342 flops, 24 clock gates, 10 macros, 108,278 um2, 39 minutes on two cores) on `d0b20b2`, whose design RTL and SDC are this tree's | `make gate-synth`, `make synth-report SYN_PARAMS="L_MAX=8 N_MAX=512"` |
| Layout of each run of the layout plan | every net routed, no DRC violation, no negative slack at WC and BC | Under the port drive and load, WC setup and BC hold in ps: `atl_path` (+102.3, +17.5), `atl_llrbuf` (+98.2, +8.5), `atl_psum` (+7.8, +11.5), `atl_out` (+19.4, +17.3), `atl_regs` (+9.4, +12.9), `atl_crc` (+2.8, +10.9), `atl_rrec_tile_syn` (+129.6, +14.8), `atl_sc` (+10.5, +8.6) and `atl_cons` (+19.5, +0.5) pass. `atl_rrec_core_syn` (+4.2, -11.6) and `atl_sched` (+11.4, -3.2) fail BC hold after two attempts each. The failed earlier runs, commits and SDC hashes are in the design notes | `make pnr`, `make pnr-unit SYN_TOP=... SYN_PARAMS=...` |
| Gate level, full-size netlist | one slot with a DCI candidate, a PBCH job and a UCI job equal to the model, reset from X | On the netlist of `d0b20b2` (this tree's design RTL), `gate-reset` passes 61 checks: every control output known and all 57 registers at their reset values. `gate-test` passes 39 checks in 534 s: all three records, every status word and all 15 counters equal the model's, over 2,515 cycles. The same testbench passes on the RTL of `5d88b8a` in Verilator (`gate-rtl-reset` 61 checks, `gate-rtl-test` 39: all three records, every status word and all 15 counters equal the model's) | `make gate-synth gate-reset gate-test`, `make gate-rtl-reset gate-rtl-test` |
| CI | about 30 minutes on eight cores | 59 passed, 0 failed in 83 minutes (5,009 s) on eight cores, a clean-clone run of `14eebd0` (this tree's RTL and tests): lint, elab, every unit and top-level test including `test-top-budgetpair` and `test-top-qwake-l2`, 13 sby tasks, coverage (at least 97.2% of lines and 96.4% of branches in every unit) and 53 mutant rows (46 killed, 5 proved equivalent, 2 waived) | `.ci/run` |

The accuracy figures come from the bit-exact model on 4,000 codewords per point. The accuracy
run does not simulate the RTL, which matches the model on every vector tested.

## Release status

This tree is not a release. It is release 1.1 with UCI decoding added, complete in the RTL,
the model and the tests, with the Q-channel wake and device reset, the budget counted to the
slot end and checkers that bound no partner's latency, and `.ci/run` passes on it. Every
layout run now sees a driven input and a loaded output (see the design notes, Port budgets).
What stands between this tree and release 1.2:

- Under the port drive and load, the path, LLR store, partial-sum, result writer, register,
  CRC unit, tile deinterleaver, SC controller and construction runs pass. The scheduler and
  rate recovery core runs fail BC hold by 3.2 and 11.6 ps (see Known issues).
- The power unit is never laid out alone, so its timing, including the new `qactive` paths,
  is checked only in the full-size synthesis before placement.

## Known issues

- Release 1.2 is not signed off (see Release status). The layout figures in the design notes
  under the earlier SDC (ideal drivers, no load) no longer sign off any unit.
- The `atl_sched` run (CAND_MAX = 16) fails BC hold by 3.2 ps from a descriptor field through
  the write gate into the candidate macro's write data (review row T18), with every net routed
  and WC setup at +11.4 ps, after two attempts (see the design notes, Layout runs). Hold
  repair meets its 20 ps margin there at global routing, and detailed routing takes more than
  the margin. The macro's Liberty view asks for 50 ps of hold, so the assembled block's clock
  tree decides this margin, and no run checks it.
- The `atl_rrec_core_syn` run (N_MAX = 64) fails BC hold by 11.6 ps from the input
  `tile_addr` into the core's store address register, with every net routed and WC setup at
  +4.2 ps, after two attempts. That input has 20% of the period inside the core (the split of
  `read_addr`), so its hold buffers do not fit in its setup budget at WC. A register at the
  tile end or a split moved toward the core would change the tile deinterleaver's RTL or run.
- The testbench's APB model gives up after 64 wait states, and a wake from a stopped clock
  takes about 30 cycles in `test-top-qwake`.
- The result writer's response and intake bounds are proved unbounded only with a fair
  subordinate (see the verification notes, Formal).
- The flat ports of the unit wrappers for UCI decoding (the UCI found event, the parity register
  and commit ports between `atl_sc` and `atl_crc`, the PC map of the construction) take the
  default port share of the SDC, because listing them as flop ports would ease their
  constraint. The `atl_crc`, `atl_sc` and `atl_cons` runs pass with them.
- A PBCH or UCI job reads the written map of its CCEs no earlier than `PBCH_SETTLE` (eight)
  cycles after its slot start reaches the scheduler, because the LLR store marks a CCE written
  only after its six word writes. The scheduler proofs run with a wait of one cycle, because
  their written map is a free input (see the verification notes, Formal).
- Release 1.1 software that masks `STATUS` with 0x7F00 for the status FIFO level reads a level
  of 128 as 0. The level only reaches 128 when software leaves more than 127 words unpopped.
- The rate recovery core is laid out at N_MAX = 64, where its read port selects from 4 of the
  32 groups of each half, so the full-size read path from `chan_addr_a` is timed only in the
  synthesis before placement (the rate recovery row of Measured results). The unit test at
  N_MAX = 64 runs UCI jobs only, because no DCI or PBCH code fits that size.
- The rate recovery's channel halves are clocked through their own clock gates inside the
  unit. Their enables are not part of the power unit's clock enables, and no run other than
  the unit's own checks their skew to the rest of its clock tree.
- Synthesis may fold a synchronous reset into next-state logic that reads the flop's own
  output in both polarities, which a gate-level simulation from X never resolves (review row
  T19). The counters take their next value from a kept net (`counter_next`), and `gate-reset`
  reads every register after reset, but state that no register, output or record shows is not
  checked from X on the netlist.
- Each gate-level run decodes a single slot, so no multi-candidate slot, error case, Q-channel
  handshake or reset under traffic has run on a netlist (see the verification notes, Limits).
- `formal-sched-reach` runs against a 20-minute wall-clock time-out in its sby file, so
  `.ci/run` starts it at a higher priority. It took 720 s in the CI run of `14eebd0`.
- Only the model's own round trip checks the PBCH payload recovery at `L_max` 64 and with
  nonzero bits after the half-frame bit (see the verification notes, Reference model).
- The CRC does not cover the `L_max` class, so a PBCH job programmed with the wrong class still
  reports `FOUND`, with a payload descrambled with the wrong M.
- The hold buffers of the LLR store, scheduler, result writer, register and tile deinterleaver
  runs come to more than 20% of their cells, where the flow stops timing repair, so
  `syn/hold_repair.tcl` raises that limit for every run (`make pnr-unit`, see the design
  notes, Layout runs).
- The 60 ps skew allowance of the port delays is a requirement on the assembled block's clock
  tree, which no run checks, because the block is laid out unit by unit.
- ABC maps without a delay target, because the SDC gives the clock period through a Tcl
  variable, where the flow does not find it. A fix changes every netlist and layout run.
- A first CRC check that fails at once gives the whole metric, so 19% of the AL 4 and 10% of
  the AL 8 failures that L = 8 decodes cannot escalate under the derived thresholds (review
  row E6).
- The noise-only figure meets its target over all ALs but is 53.0% for AL 4 alone at the top
  level and 50.6% for AL 8 alone in the model (`make energy`, review row E7), which no
  requirement checks.
- A candidate of another DCI size on the CCEs of a real DCI escalates in about half the cases
  (48% at A = 44 over an A = 40 AL 4 DCI) and fails again at L = 8 (review row E8).
- The power unit is never laid out alone, so its path-enable gates between the SC controller
  and the partial sums get no unit budget and are timed only in the full-size run.
- The scheduler dispatches at most one job every two cycles, because each dispatch reads the
  candidate macro, and the progress bound of `formal-sched-live` is 14 cycles.
- The construction cache answers from flops only for reads in order from address 0, and only
  `make test-cons` and the top-level tests check that order (see the verification notes,
  Limits).
- The scheduler proofs are bounded and do not reach the end of a four-entry slot (see the
  verification notes, Limits).
- Of the planted-fault twins, `a_map_gap` fires first only on a fault outside the path manager
  and `a_record_head_busy` only at the top level (see the verification notes, Simulation
  twins).
- The node cover bin `spc_2` cannot be reached (see the verification notes, Coverage).
- The CRC compare reads the information bits of the window past the commit, which are not
  reset, and relies on the interleaver order to keep them from every compared remainder bit
  (`make test-model` checks that order).
- A field added to the specification fails the register test until its table script names it
  (see the verification notes, Limits).
- Mutant row 12 is waived as an unobservable reset value, and row 38 as a read past the end of
  N_ID^cell that no simulation can see and eqy cannot prove. Rows 2, 21, 30, 48 and 59 are
  proved equivalent, and row 57 (the rate recovery state's unused code) is killed only by
  forcing that code in the unit test.
- `.ci/run` takes well over its aim of about 30 minutes on eight cores (the CI row of Measured
  results). In the run of `14eebd0` the top-level testbench build with coverage
  (`make COVERAGE=1 build-top`) took 3,653 s beside the mutant and proof jobs, and
  `make test-top-qwake-l2` built a second top-level testbench at L_MAX = 2 in 1,351 s. Its
  time on two cores with the present tests is not measured.
