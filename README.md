# Antlia-SCL

Antlia-SCL is a 5G NR downlink control (PDCCH) blind decoder. It decodes the candidates of a
slot with CRC-aided successive-cancellation list decoding at list size 2, 4 or 8 for polar
codes up to N = 512, checks every candidate against up to eight RNTIs, and writes one
result record per table entry over AXI. It also decodes up to two PBCH jobs per slot and
reports the 32-bit PBCH payload. It targets ASAP7 at 575 MHz on one clock.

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
  one decodes), error counters, interrupt causes and a 64-entry status FIFO.
- LLR store of 2 x 128 CCEs at 6 bits per LLR in ASAP7 SRAM macros, filled over AXI4-Stream
  while the other half is decoded, with the stream ready from flops.
- Descriptor fetch over AXI4 in bursts that never cross 4 KB, with validation of every
  descriptor and one 32-byte record per table entry. The validated entries of both slot
  contexts sit in one SRAM macro, and the fields that merging changes stay in flops.
- Merging of identical candidates across search spaces in one CAM compare per descriptor, so
  one decode serves all their RNTIs. Decoding starts once the table is merged and runs in
  descending AL, with a found map (an AL 16 DCI marks its first eight CCEs), an early stop on
  the expected DCI counts, a cycle budget and a table overrun flag.
- Rate recovery that rebuilds the 3GPP TS 38.211 REG order for interleaved and multi-symbol
  CORESETs, Gold-sequence descrambling, repetition combining, puncturing and shortening, and
  sub-block deinterleaving.
- Code construction per (K, E) in 45 cycles into a four-entry cache held in register-file
  macros, with the fast-node classes of every tree node of up to 16 leaves.
- SCL decoding with eight datapaths of sixteen processing elements, pointer-based lazy copy of
  path memories, rate-0, rate-1, repetition and single-parity-check nodes of up to 16 leaves, a
  bitonic 2L-to-L selection, per-path distributed CRC checks taken a node at a time with early
  termination, and escalation from L = 2 or 4 to L = 8 on the growth of the best metric since the
  last passing CRC check, against a threshold per AL and starting list size.
- Clock enables per unit and per SC path, following the list members the decode holds and
  dropped when the tree walk ends, and the Q-channel with drain before acceptance.
- Every output of the block is a flop or a function of flops, with no path from an input, so
  the block boundary is timed from registers at both ends.
- PBCH decoding (3GPP TS 38.212 section 7.1) of up to two PBCH jobs per slot, programmed in
  next-slot registers so that release 1.0 descriptors keep their meaning. A PBCH job is
  gathered from eight store CCEs, descrambled from c(864v) by a constant jump of the Gold
  sequence, decoded ahead of the table jobs with the PBCH CRC rule, and skipped as
  `NOT_FOUND` when its LLR magnitude sum is below a programmable floor. Its record, at rows 64
  and 65 of the result area, carries the payload before interleaving and scrambling, the
  magnitude sum and a PBCH flag, which the status word also carries. Found PBCHs have their own
  interrupt cause and counter.

The interface specification, the design notes, the verification notes and the design
review are in `doc/`.

## Building and testing

```
make lint          # Verilator -Wall and slang on the full build and the reduced L_MAX = 2 build
make elab          # Yosys reads the whole design: no unintended latch, loop, undriven or multiply driven net, no input-to-output path
make test          # model, unit and top-level tests, with the core also at L_MAX = 4, N_MAX = 256
make coverage      # the CI test set built and run with COVERAGE=1, then make coverage-report
make coverage-report  # line, branch and cover-point coverage per unit from the tests' data
make formal        # SymbiYosys proofs of the scheduler, the decoder core and the result writer (FORMAL_JOBS at a time)
make mutants       # the mutant table, each row on a copy of the tree
make accuracy      # bit-exact model against the floating-point CA-SCL peer, DCI and PBCH (about seven minutes)
make accuracy-pbch # the PBCH point alone (about three minutes)
make energy        # both energy figures at the top level and in the model, per AL for information
make energy-distributions  # the share of failed L = 2 decodes that escalate, per population
make test-top-etinv TB_ETINV_COUNT=1000  # the early-termination invariant on 1,000 pairs
make test-top-pbch TB_PBCH_COUNT=500     # at least 500 PBCH codewords against the model
make synth         # OpenROAD flow synthesis of SYN_TOP (atl_top or a wrapper such as atl_sc_syn) at SYN_PARAMS
make synth-report  # cells, flops, macros, area and slow-corner slack per unit of that netlist
make pnr           # layout of every run in syn/pnr_plan.txt (make pnr-unit runs one)
make gate-synth gate-reset gate-test  # the synthesized netlist in Icarus with the cell models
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
| Single candidate, N = 512, K = 164, L = 8, descriptor fetch to result | 1,400 cycles | 1,337 cycles | `make test-latency-target` |
| Decode alone, N = 512, K = 164, L = 8 | | 1,189 cycles | `make test-core` |
| 64 candidates at N = 512, L = 8, no early termination, first fetch to last record | 95,000 cycles | 77,059 cycles | `make test-top-slot64` |
| The same 64 candidates with both PBCH jobs, first fetch to last record | reported beside 95,000 | 78,297 cycles, every record equal to the model | `make test-top-slot64-pbch` |
| One PBCH job at L = 8, `SLOT_START` on an idle block to its record | 1,400 cycles | 767 cycles | `make test-latency-pbch` |
| Fork at L = 2, 4, 8 | at most 5 cycles at L = 8 | 3, 4, 5 cycles | `make test-path` |
| Construction cache miss | about 100 cycles | 45 cycles | `make test-cons` |
| Bit-exact against the model, single candidates | 2,000 codewords | 2,000 slots, every record equal (every AL, A from 12 to 140, random list size, early termination and escalation), 200 per CI run | `make test-top-bitexact TB_COUNT=2000` |
| Multi-candidate slots against the model | 64 candidates, zero to four DCIs | 8,761 checks, every record and event counter equal | `make test-top-multi` |
| Bit-exact PBCH against the model | at least 500 codewords | 514 PBCH jobs in 309 slots (every v, both L_max classes, N_ID^cell 0 to 1007 and 1023), every record, status word and counter equal, 40 codewords per CI run | `make test-top-pbch TB_PBCH_COUNT=500` |
| PBCH directed cases | review rows PB1 to PB5, budget, Q-channel, reset, INVALID, LLR_MISSING, table count 0 | 3,344 checks against the model | `make test-top-pbchcases` |
| Merges at full descriptor rate | | jobs of 3 to 12 back-to-back entries, every record equal to the model | `make test-top-mergerate`, `make test-sched` |
| Early termination never changes a successful result | invariant | no difference in 1,012 candidate pairs (1,000 DCI pairs, noise-only, BLER 1e-2 and 1e-3, and 12 PBCH pairs, 31,018 checks) on `4819651`, whose RTL is this tree's, 36 DCI and 12 PBCH pairs per CI run | `make test-top-etinv TB_ETINV_COUNT=1000` |
| Requests that meet on one address or resource | outcome given for each | 12,025 checks against the specification or the model | `make test-top-meet` |
| Escalated job stopped by the budget | record fields specified | stops at 2%, 50% and 95% of the second decode and 33 budgets across the first, every record equal to the model | `make test-top-budget` |
| Reset in mid-decode | each reset alone, in mid-traffic, access in the first cycle after it | resets in an L = 8 tree walk, an escalated decode and a Q-channel drain, each slot equal to the model | `make test-top-midreset`, `make test-top-reset` |
| Core against the model | | 213 decodes per CI run, 1,545 in the full set, every step equal | `make test-core CORE_COUNT=56` |
| BLER at the float peer's 1e-2 SNR, A = 40, AL 1 | at most 1.5e-2 | 1.26e-2 | `make accuracy` |
| Same, A = 40, AL 4 | at most 1.5e-2 | 1.17e-2 | `make accuracy` |
| Same, A = 100, AL 8 | at most 1.5e-2 | 9.9e-3 | `make accuracy` |
| Same, PBCH (A = 32, K = 56, E = 864) | at most 1.5e-2 | 1.21e-2 at -7.98 dB | `make accuracy`, `make accuracy-pbch` |
| Noise-only SC-datapath enabled cycles against a full decode | at most 50% | 41.8% at the top level (1,000 candidates), 39.4% in the model (5,000), over all ALs | `make energy` |
| Escalation to L = 8 at the BLER 1e-3 SNR, A = 40 AL 1, A = 40 AL 4, A = 100 AL 8 | at most 10% | 0, 0 and 0 of 1,000 at the top level, 0, 5 and 34 of 20,000 in the model | `make energy` |
| Scheduler records, path-memory ownership and result writer AXI writes | proved | 11 of 11 proofs pass: core ownership and the four result writer proofs unbounded, scheduler safety to depth 17 and 19 and progress to depth 21, with both PBCH jobs of a slot in the scheduler proofs | `make formal` |
| Line and branch coverage per unit | 90% each | at least 94.7% of lines and 95.6% of branches in every unit, 188 of 189 cover-point bins hit (every PBCH bin) | `make coverage` |
| Mutants | 30 rows, 6 on the PBCH lines and 2 on the registered write data beats, each killed or proved equivalent, at most two waived | 33 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Full-size synthesis, L_MAX = 8, N_MAX = 512, slow corner, before placement | 575 MHz | met, worst slack +290.9 ps (679,898 cells, 10 macros) on `191a547`, whose synthesized RTL and SDC are this tree's | `make gate-synth`, `make synth-report SYN_PARAMS="L_MAX=8 N_MAX=512"` |
| Layout of each run of the layout plan | every net routed, no DRC violation, no negative slack at WC and BC | 10 of 10 pass on this tree's RTL, each with every net routed and no DRC violation, WC setup and BC hold in ps: `atl_path` (+140.9, +17.5), `atl_regs` (+10.2, +17.1), `atl_out` (+4.2, +18.3), `atl_llrbuf` (+129.2, +8.0), `atl_cons` (+15.3, +14.5), `atl_rrec` (+24.8, +13.4), `atl_sched` (+11.3, +0.4), `atl_crc` (+8.1, +12.4), `atl_psum` (+7.9, +11.3), `atl_sc` (+13.7, +13.6). Commits and SDC hashes are in the design notes | `make pnr`, `make pnr-unit SYN_TOP=... SYN_PARAMS=...` |
| Gate level, full-size netlist | one slot with a DCI candidate and a PBCH job equal to the model, reset from X | on the netlist of `191a547`, whose synthesized RTL is this tree's, with this tree's testbench: `gate-reset` passes (every register reads its specified reset value with no X or Z, and no X or Z in 847 samples of the control outputs). `gate-test` passes, 25 checks: both records (AL 4 at N = 512, L = 8, and the PBCH job), both bursts and every counter equal the model's | `make gate-synth gate-reset gate-test` |
| CI | about 30 minutes on eight cores | 14 minutes (847 s) on eight cores, 49 checks passed, 0 failed, on `353ede2`. On two cores 42 minutes (2,545 s), 49 passed, 0 failed, on `c284db1`, whose code is that of `353ede2` but for one comment (later commits change documents only) | `.ci/run` |

The accuracy figures come from the bit-exact model on 4,000 codewords per point. The accuracy
run does not simulate the RTL, which matches the model on every vector tested.

## Release status

This tree is release 1.1: release 1.0 with PBCH decoding. PBCH decoding is complete in the
RTL, the model and the tests, and `.ci/run` passes. Every run of the layout plan passes on
this tree's RTL, the full-size synthesis meets 575 MHz before placement, and on the full-size
netlist `gate-reset` passes from X and `gate-test` decodes a DCI candidate beside a PBCH job
with both records equal to the model's. The figures are in the table above, and the layout
runs with their commits and SDC hashes in the design notes.

The energy and early-termination figures above were measured on `4819651`, whose RTL is this
tree's. The accuracy figures come from the bit-exact model, whose decoder is unchanged since
they were measured on `f62385f`. The open escalation review rows E6, E7 and E8 are weaknesses
of the escalation rule, listed below with their figures.

## Known issues

- The `atl_sched` layout (CAND_MAX = 16) passes BC hold by only 0.4 ps, on a write data pin of the candidate macro. The macro's clock arrives about 10 ps before the entry flops', and its Liberty view asks for 50 ps of hold. In the run before, detailed routing took 20.5 ps from such a path after hold repair had met its 20 ps margin at global routing. The write data is gated by the write enable, which added about 30 ps to each path (review row T18). The assembled block's clock tree decides this margin, and no run checks it.
- Synthesis may fold a synchronous reset into next-state logic that reads the flop's own output in both polarities, which a gate-level simulation from X never resolves (review row T19). The counters now take their next value from a kept net, and `gate-reset` reads every register after reset, but state that no register, output or record shows is not checked from X on the netlist.
- A PBCH job carries the CCE window of the table job before it (X after reset) in the scheduler's preparation and decode registers. Every user of that window masks it with the PBCH flag, so no outcome changes, but a gate-level PBCH run from reset reads an X window there.
- Each gate-level run decodes one DCI candidate and at most one PBCH job, so no multi-candidate slot, error, Q-channel handshake or reset under traffic has run on a netlist.
- A PBCH job reads the LLR store's written map eight cycles after its slot starts (`PBCH_SETTLE`), because the store marks a CCE written only after its six word writes. The scheduler proofs run with a wait of one cycle, because their written map is a free input.
- The `formal-sched-reach` proof takes about 13 minutes with PBCH jobs (10 before), against its 20-minute limit.
- Only the model's own round trip checks the PBCH payload recovery at `L_max` 64 and with nonzero values of the three bits after the half-frame bit, because py3gpp's `nrBCH` leaves those bits at zero and its `nrBCHDecode` assumes `L_max` 8.
- The CRC does not cover the `L_max` class, so a PBCH job programmed with the wrong class still reports `FOUND`, with a payload descrambled with the wrong M.
- `atl_sched.sv` has grown to about 700 lines with the PBCH wiring, past the guide of about 600 for one module.
- `atl_llrbuf` needs the hold-repair buffer limit of `syn/hold_repair.tcl`, because its 3,802 hold buffers pass the flow's 20% of the instances.
- The 60 ps skew allowance of the port delays is a requirement on the assembled block's clock tree, which no run checks, because the block is laid out unit by unit.
- ABC maps without a delay target, because the SDC gives the clock period through a Tcl variable, where the flow does not find it. A fix changes every netlist and layout run.
- A first CRC check that fails at once gives the whole metric, so 19% of the AL 4 and 10% of the AL 8 failures that L = 8 decodes cannot escalate under the derived thresholds (review row E6).
- The noise-only figure meets its target over all ALs but is 53.0% for AL 4 alone at the top level and 50.6% for AL 8 alone in the model, which no requirement checks (review row E7).
- A candidate of another DCI size on the CCEs of a real DCI escalates in about half the cases (48% at A = 44 over an A = 40 AL 4 DCI) and fails again at L = 8 (review row E8).
- The power unit is never laid out alone, so its path-enable gates between the SC controller and the partial sums get no unit budget and are timed only in the full-size run.
- The scheduler dispatches at most one job every two cycles, because each dispatch reads the candidate macro, and the progress bound of its proof is 14 cycles.
- The construction cache answers from flops only for reads in order from address 0, and the core testbench models the cache, so only `make test-cons` and the top-level tests check the order.
- The scheduler proofs are bounded (depth 17, 19 and 21), because PDR does not converge on the scheduler, and do not reach the end of a four-entry slot.
- Of the planted-fault twins, `a_map_gap` fires first only on a fault outside the path manager and `a_record_head_busy` only at the top level.
- The node cover bin `spc_2` is never hit, because single-parity-check nodes start at four leaves.
- The CRC compare reads the information bits of the window past the commit, which are not reset, and relies on the interleaver order to keep them from every compared remainder bit (`make test-model` checks that order).
- The register test links the header's field names to the register map's words for them through a list in its table script, so a field added to the specification fails the test until it gets a name there.
- Mutant row 12 is waived as an unobservable reset value, and row 38 as a read past the end of N_ID^cell that no simulation can see and eqy cannot prove. Rows 2, 21 and 30 are proved equivalent.
