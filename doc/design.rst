Antlia-SCL design notes
=======================

The block decodes one PDCCH candidate at a time through a three-stage job pipeline, while
the LLR store fills the next slot's half and the scheduler fetches the next table. These
notes describe the units as built. The port-level behaviour is in the interface
specification, which the reference model and the tests follow.

Clocking and reset
------------------

There is one clock and one synchronous, active-low reset. ``atl_regs``, ``atl_pwr`` and the
clock gates run on the free clock. Every other unit runs on a clock gated by
``atl_clkgate``, whose enable comes from ``atl_pwr``. All enables are high in reset, because a
synchronous reset needs the clock. The only asynchronous input is ``qreq_n``, which passes
``atl_sync2`` before use.

Job pipeline
------------

``atl_sched`` owns the pipeline. A job is one unique candidate of the slot and passes three
stages, each holding at most one job:

- Prepare. ``atl_rrec`` and ``atl_cons`` take the job through separate handshakes and work in
  parallel. Rate recovery fills the channel half that the decoding job does not read, and
  construction returns a cache entry.
- Decode. ``atl_core`` decodes from the channel half and the cache entry. A job that fails at
  L = 2 and meets the escalation rule is decoded again at L = 8 from the same inputs.
- Report. The scheduler walks the job's entries, one record per cycle, and ``atl_out`` writes
  each record and pushes a status word on its write response.

The scheduler derives the channel-half owner and the cache locks from its stage
registers, so a prepared job's entry is never replaced. A slot is released only when every
entry has its record, every write response is back and no preparation for the slot is
running.

Slot starts wait in ``atl_regs`` until the scheduler shows the context busy. A waiting start
also counts as scheduler activity, so the scheduler clock comes on for it whatever the power
unit does after the APB access.

Scheduling
~~~~~~~~~~

Each validated descriptor is compared in one cycle with the first entry of every job of its
slot, on CORESET, first CCE, AL, A and ``c_init``. The 51-bit keys of every context are kept
in flops for this 64-way match, and the whole entry is written once into the candidate
macro (see below). In the next
cycle the entry either joins the job it matched, right behind the job's first entry in a
member chain, or starts a new job and is appended to the list of its AL. The job summary next
to the first entry holds the union of the RNTI masks, the largest starting list size and
whether any entry starts at L = 2. Invalid and descriptor-error entries go to a list of their
own and never match. The compare forwards the entry in the link stage, so copies in
consecutive beats merge too. The second context's table is fetched and merged while the
first slot decodes.

Dispatch begins only when the slot's last descriptor has left the link stage. It walks the
bad list, then the AL lists from AL 16 down, so jobs leave in descending AL and table order
of their first entry. Each step reads the job's first entry from the macro, and the entry
reaches the candidate register one cycle later, so dispatch takes at most one job every two
cycles. At dispatch a job whose CCEs are not all in the written map reports
``LLR_MISSING``. A job that overlaps the found map, or meets a stopped slot, reports
``SKIPPED``, but only once every earlier job is decided, because an earlier job can still end
in a budget stop. The same check is repeated when a prepared job would enter the decoder,
which is the moment its turn comes.

A found job marks its store CCEs in the slot's 128-bit found map, an AL 16 job only its first
eight, and adds one to the 4-bit saturating count of its winning RNTI. The slot is stopped
when some expected count is nonzero and every nonzero one is met. The map and the counts
belong to the head slot and are cleared at its release.

Records are written by one walker that takes a job from the decoder, the preparation stage
or dispatch, in that priority, and writes one record per member per cycle. A decoded entry
reports ``FOUND`` only when the winning RNTI is in its own mask. The walker counts the
records of the head slot for the release.

Candidate memory
~~~~~~~~~~~~~~~~

The validated entries of both contexts sit in one ``fakeram7_128x64`` macro behind
``atl_ram_1p``, at address context x ``CAND_MAX`` + entry. An entry is 64 bits and is
written once, when its descriptor leaves validation. The one port is shared by the
descriptor writes of the fetching context and the dispatch reads of the head context. A
write wins, and dispatch waits for the next free cycle. A read and a write of the same
context never compete, because dispatch starts only after the context's last write.

What is read in parallel, or changed by a merge, stays in flops, one copy per context:

.. list-table::
   :header-rows: 1

   * - Array
     - Per context
     - Read by
   * - Merge keys
     - 64 x 51 bits
     - The compare stage, all 64 at once
   * - Job summaries (mask union, list size, L = 2 flag)
     - 64 x 11 bits
     - The link stage, updated in the cycle it is read
   * - Member chains, list links, heads and tails
     - 64 x 13 bits and 6 x 12 bits
     - The link stage, dispatch and the record walker
   * - Own RNTI mask of each entry
     - 64 x 8 bits
     - The record walker, one entry per cycle

The job summary must not live in a one-port macro. Copies of one candidate in consecutive
beats would read the same word before the previous merge has written it back, and lose an
RNTI. In flops, the link stage reads and writes the summary in one cycle, and the compare
stage forwards the entry in the link stage, so any run of copies merges into one job.

Dispatch reads the macro one cycle ahead of the candidate register. With the table in
flops, the path from ``head_q`` through the 64-way table read and the CORESET base add to
the candidate CCE register missed 575 MHz by 13.8 ps. It now starts at the macro output.
The extra cycle is
hidden behind the decode, except once per slot. ``make test-top-slot64`` gives 77,059
cycles (77,056 before) and ``make test-latency-target`` 1,337 cycles (1,336 before).

``CAND_MAX`` sets the table depth per context, so that the unit fits one layout run. The
block uses 64. A reduced build is for layout only and must not be given a table longer than
``CAND_MAX``. We ran ``make synth synth-report SYN_TOP=atl_sched_syn`` (with
``SYN_PARAMS="CAND_MAX=16"`` for the reduced size). Slacks are at the slow corner before
placement, and the ``head_q`` path was read from the same netlist with ``report_checks``.

.. list-table::
   :header-rows: 1

   * - Figure
     - CAND_MAX = 64
     - CAND_MAX = 16
   * - Cells
     - 72,589
     - 27,081
   * - Flops
     - 12,535
     - 4,421
   * - Macros
     - 1
     - 1
   * - Worst slack, register to register
     - +628.5 ps
     - +661.9 ps
   * - Worst slack, with inputs and outputs at 40% of the period
     - +106.4 ps
     - +114.4 ps
   * - ``head_q`` to the candidate CCE register
     - +786.6 ps
     - +792.8 ps

With the table in flops the unit mapped to 91,442 cells. Most of the remaining flops are the
per-entry arrays above, which scale with ``CAND_MAX``. At ``CAND_MAX`` = 32 the unit maps to
43,433 cells, still over the 40,000 of one layout run, so the layout size is 16.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Storage
   * - ``atl_regs``
     - APB4 registers, next-slot registers, two slot contexts, counters, causes
     - Flops
   * - ``atl_llrbuf``
     - Stream input, 6-bit saturation, REG word assembly, sealing and written maps
     - Three ``fakeram_256x128`` macros per half
   * - ``atl_sched``
     - Slot contexts, descriptor fetch and validation, merging, job pipeline, found map and
       early stop, records, budget
     - One ``fakeram7_128x64`` macro for the entries of both contexts. Per context the
       merge keys, job summaries, member chains and list links in flops
   * - ``atl_rrec``
     - REG order rebuild, descrambling, rate recovery, sub-block deinterleaving
     - Two N_MAX x 8-bit channel halves in flops (512 entries at full size)
   * - ``atl_cons``
     - Construction cache of four entries keyed by (K, E)
     - Frozen maps and node classes in two ``fakeregfile_64x64`` macros, interleaver
       sequences in one ``fakeregfile_128x64``, tags and the first chunk and word of every
       entry in flops
   * - ``atl_sc``
     - Tree-walk controller, sixteen f/g elements per path, stage memories, crossbar,
       fast-node datapath
     - Per path 511 x 8 bits in flops
   * - ``atl_path``
     - Step metrics, normalization, 2L-to-L selection, slot map
     - Flops
   * - ``atl_psum``
     - Partial sums per path and stage with pointer rows
     - Per path 511 bits in flops
   * - ``atl_crc``
     - Per-path payload bits, remainder, pass flag, RNTI mask, final check
     - Flops
   * - ``atl_out``
     - Record writes, up to four outstanding, status FIFO
     - 64 x 32-bit FIFO in flops
   * - ``atl_pwr``
     - Clock enables, list size and escalation decisions, Q-channel
     - Flops

Every array is at most 4,096 bits, with three exceptions. The LLR store and the candidate
entries sit in one-port macros behind ``atl_ram_1p``. The construction cache entries sit in
register-file macros behind ``atl_ram_1r1w``, which has a read and a write port, because a
build writes one entry while the decoder reads another. The channel halves of ``atl_rrec``
(8,192 bits at full size) stay in flops, because the fill writes eighteen entries per cycle.

LLR store
~~~~~~~~~

A packet's 108 LLRs are held until its ``tlast`` is checked and then written as six REG words.
So a malformed packet never touches the store. A half is either filling or sealed. Reads
come only from sealed halves and writes only go to the filling half, so a macro never sees
a read and a write in one cycle. A packet whose ``tlast`` is taken in the cycle of the start
that seals its half is still written in the next few cycles, and reads of that half take
priority over those writes.

Rate recovery
~~~~~~~~~~~~~

The unit lists the candidate's REG bundles, computes each bundle's position with the
CCE-to-REG interleaver incrementally, and ranks the bundles with parallel compares. It then
reads one REG word per cycle in the order of 3GPP TS 38.211 section 7.3.2.5. The Gold
sequence starts from a state advanced 1600 steps by a constant GF(2) matrix and steps
eighteen bits per cycle. A job takes 5 cycles of setup, one cycle per bundle, 6 x AL reads
and about four cycles to drain, which is 17 to 19 cycles at AL 1 and 122 to 154 at AL 16.

The channel halves are the unit's only array over 4,096 bits. They are written eighteen
entries per cycle and read two groups at a time, so they stay in flops. The bundle ranking
holds 48 positions and indices (720 bits) and needs every entry at once.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``N_MAX``
     - 512
     - Largest code length, a power of two up to 512. Each channel half has N_MAX entries.

A build with N_MAX below 512 takes only jobs with N up to N_MAX. It exists so that the unit
can be laid out alone (``atl_rrec_syn``), and ``make test-rrec`` runs it at N_MAX = 256 and
128 on the cases it can take. Synthesized alone at the slow corner before placement
(``make synth synth-report SYN_TOP=atl_rrec_syn SYN_PARAMS="N_MAX=..."``), the unit fits one
layout run of 40,000 cells only at N_MAX = 128:

.. list-table::
   :header-rows: 1

   * - N_MAX
     - Cells
     - Flops
     - Worst slack, register to register
   * - 512
     - 85,884
     - 10,033
     - 317.9 ps
   * - 256
     - 50,962
     - 5,918
     - 365.6 ps
   * - 128
     - 33,834
     - 3,859
     - 478.9 ps

Code construction
~~~~~~~~~~~~~~~~~

A hit answers in two cycles. A miss rebuilds the least recently used unlocked entry in 45
cycles. The first pass scans the reliability sequence 32 entries per cycle from the
reliable end and counts the usable positions, the second writes the frozen map 32 positions
per cycle by comparing ranks with the threshold found, and the interleaver compaction runs
beside them.

The fast-node classes of both sixteen-leaf groups of a map write are derived from the written
bits in the same cycle and stored beside them, one 45-bit word per group. Every node of 2 to 16
leaves is marked with its class, so a node and its children can all be marked, and the walk
takes the largest. A frozen map read returns the class word of its group in the same cycle, so
the build time is unchanged.

The entries sit in three register-file macros with one read and one write port, so a build
writes one entry while the decoder reads another:

- Each of the two groups of a map chunk has its own ``fakeregfile_64x64``. A word holds the
  group's sixteen map bits and its class word (61 bits), and a row holds one chunk of one
  entry. A build still writes one chunk per cycle.
- The interleaver sequence is in one ``fakeregfile_128x64``, eight values per word and 32
  rows per entry, of which 21 are used.

A macro answers one cycle after the address, like the flops did, but its data arrives late in
the cycle. The frozen read data drives the walk control of ``atl_sc`` directly, so the store
answers every read from flops instead. The decoder reads the frozen map from group 0 upwards
and the interleaver sequence from value 0 upwards, one step at a time, and the store relies
on that order. The first chunk and the first interleaver word of every entry are copied into
flops (744 bits) as they are written. When a read enters a chunk or a word, the store fetches
the next one in the following cycle, so it is held in flops, or is on the macro output, by
the time the decoder can reach it. A chunk holds two groups, so reads in consecutive cycles
are covered. A read that breaks this order would return wrong data, and the checker flags it,
as well as a macro read of the row being written.

Synthesized alone at the slow corner before placement (``make synth synth-report
SYN_TOP=atl_cons_syn``), the unit maps to 19,081 cells, 2,530 of them flops, and the three
macros, with 970.2 ps of register-to-register slack.

Decoder core
~~~~~~~~~~~~

``atl_sc`` walks the tree with one operation at a time for all live paths, f or g at a
stage. An f operation of at most sixteen outputs is a single-cycle read, compute and write on
the flop stage memories. A g operation registers its LLR and partial-sum reads and computes in
the next cycle, because the partial-sum crossbar and the g adders do not fit one cycle at
L_MAX = 8. Wider stages are split into sixteen-output beats. Each path reads
through its row of stage pointers and the path crossbar and writes only its own arrays. A
clone copies its parent's pointer row and no data.

The single-cycle f operation is the tightest loop of the core, so its read selects come
straight from flops. Every cycle the controller decodes the walk stage of the next cycle into
a one-hot select of the stages of up to sixteen outputs, and each path's next pointer row at
that stage into a one-hot select of the array owner. The checker asserts that these flops
always equal the decode of the current stage and pointer rows. The stages of up to sixteen
outputs have a read and a crossbar of their own, which feed the processing elements directly
and the pipeline registers of a g operation. The read of the wider stages, with its chunk
select, has a second crossbar that feeds only the pipeline registers. The f loop is then
select flop, stage multiplexer, crossbar, processing element and write. The registered selects
cost no cycle, and the core test and the latency figures are unchanged.

Setup slack before placement at the slow corner, 575 MHz:

.. list-table::
   :header-rows: 1

   * - Run
     - Loop
     - Before
     - Now
   * - ``make synth synth-report SYN_TOP=atl_sc_syn SYN_PARAMS="L_MAX=2 N_MAX=256"``
     - worst register to register
     - +392.5 ps
     - +607.3 ps
   * - ``make synth synth-report`` (full size)
     - worst ``atl_sc`` path
     - -28.4 ps (f loop)
     - +408.7 ps (node datapath)

In the same full-size netlist the f loop itself has +435.8 ps, from ``pipe_valid`` through the
element input multiplexer to the write. The worst path of that netlist was -44.5 ps in
``atl_path``. It started at the survivor-map flop of the path manager, passed the CRC commit
and the CRC unit's idle to the step issue of ``atl_sc`` and ended in the path manager's
sorter. The step issue now reads the CRC unit's ``check_idle``, which comes from flops. A
step issues only with no step in flight and no commit pending, so no map or commit reaches
the CRC unit in its cycle. The full-size figures above were taken on the netlist before this
change.

The end of the decode reads the same flag. The CRC unit has no other idle output, because one
that followed the commit strobe took it from ``atl_sc`` through the CRC unit and back, port to
port in both unit netlists. ``atl_sc`` takes the CRC unit as settled when ``check_idle`` is
high, no map arrives and no commit is pending. The commit strobe is raised only while a commit
is pending, so the CRC unit's own busy term for it adds nothing here. The final state waits for
it and the final request carries it. The SC checker asserts that no map or commit reaches the
CRC unit in the cycle of an early-termination step (``a_step_crc_idle``) or of the final
request (``a_final_crc_idle``).

The unit runs below were made before and after this change, at the slow corner.

.. list-table::
   :header-rows: 1

   * - Run
     - Figure
     - Before
     - Now
   * - ``make synth synth-report SYN_TOP=atl_crc_syn SYN_PARAMS="L_MAX=2"``
     - worst path
     - -79.9 ps (``ctl_commit`` to ``ctl_idle``)
     - +115.7 ps (``ctl_a`` to the interleaver window)
   * -
     - cells
     - 25,584
     - 24,983
   * - ``make synth synth-report SYN_TOP=atl_sc_syn SYN_PARAMS="L_MAX=2 N_MAX=128"``
     - worst path
     - +221.0 ps (``crc_check_idle`` to ``leaf_valid``)
     - +196.7 ps (the same ports)
   * -
     - worst register to register
     - +580.4 ps
     - +473.1 ps (node datapath)
   * -
     - cells
     - 39,293
     - 38,190

The step issue and the node datapath of ``atl_sc`` are not changed, so their differences
between the two runs come from the mapping.

Before it computes a child of at most sixteen leaves, the walk looks up the child's class in
the node word of the current group. A leaf or a classified node stops the descent. The
operation that computes its input also hands the f or g outputs of every path to
``atl_sc_node``, so the node input is never read back. The node datapath is a pipeline of
three registered stages:

- Input. The outputs of the operation, sixteen LLRs per path.
- Magnitudes. ``|alpha|``, the signs ``h`` and group sums of four magnitudes for ``z`` and ``o``.
- Order. The rank matrix of 120 pairwise compares per path (ties to the lower position), the
  rank of each position, ``m(0)`` from the rows without a smaller entry, ``z``, ``o`` and the
  parity. This stage loads the first step of the node.

A leaf is a node of size one, rate-0 when frozen and rate-1 otherwise, and takes the same
pipeline. Every later step is formed in the cycle of the previous map from the per-origin
lookups of ``m(t)`` and ``m(t + 1)``, which are registered from the ranks every cycle, and goes
out in the next cycle. Each slot keeps ``beta``, its origin (the slot whose node input it
descends from) and for SPC whether ``beta(m(0))`` still equals ``h(m(0))``. A fork map copies
this state from the parent and applies the child's bit. No node data moves between paths.

A rate-0 node or frozen leaf commits zero partial sums in the cycle of its operation, or in
the next cycle without a map, and the walk goes on while its metric step waits. An
information node holds the walk until its last map. The cycle after that map commits its
``beta`` to ``atl_psum``, registers ``u = beta x G`` and moves the walk to the g operation at
the parent. The CRC commit follows from the next cycle on, while ``crc.ready`` is high. No step
leaves while a CRC commit is owed, so the CRC unit takes every node's bits before the next
map. With early termination,
steps also wait for the CRC unit to be idle.

``dec.abort`` is registered at the port and taken at the next operation boundary, with
``done`` and ``result.aborted``.

``atl_path`` answers a metric step in two cycles and a fork in 3, 4 and 5 cycles at L = 2, 4
and 8. Both take the per-slot costs and hard bits of the step, so the controller forms every
penalty. The smallest live cost of a metric step comes from a min tree, two levels in the step
cycle and one in the next, ahead of the subtraction. The bitonic network needs no comparator
in its first stage, because child 0 never loses to child 1 of the same parent. The following
stages are evaluated two at a time on groups of four keys from their six pairwise compares. Normalization takes the smallest live
parent metric, which equals the smallest survivor metric because that survivor is some
parent's child 0.

``atl_psum`` copies a slot's pointer row from its parent on every information map, so a clone
shares every stored left sum of its parent. A node commit arrives after the node's last map.
Each live slot combines the node's partial sums with the left sums that its row points at,
from the node's stage up to the stage that the commit completes, writes the result into its
own array of that stage and points its row entry there. All live slots write at once, so a
shared array is never overwritten while another path still reads it.

``atl_crc`` copies each slot's state from its parent on every information survivor map and
takes the information bits of a leaf or fast node in one commit of up to sixteen bits. In the
commit cycle every live slot sets its payload bits and XORs their remainder columns into its
remainder, and then compares each CRC bit of the commit with the updated remainder. The
interleaver entries come from a window of sixteen, which reads one entry per cycle from the
construction cache and decodes it on arrival into the payload position, the remainder
column, the remainder bit to compare and the RNTI bits. Reads in flight count against the
window, so a commit never meets an append. After a commit of ``n`` bits the window is full
again, and ``ready`` high, ``n + 2`` cycles later.

A commit with a CRC bit also takes every slot's ``pm``, liveness and pass flag, and the
offset, into a min tree of two registered levels. The offset travels beside the tree, because
the next commit can come two cycles later. A third stage picks the best path and registers
its offset minus the check metric, and a fourth forms the best metric, its growth and the
refusal, so no stage chains two adders. A passing check writes the best metric into the check
metric. The first failing check writes the escalation metric, 65535 when the best path's flag
is still set or its metric is saturated. Such a commit keeps the unit busy for four more
cycles. A checker asserts that two commits are at least two cycles apart, which the check
metric relies on. ``make synth synth-report SYN_TOP=atl_crc_syn SYN_PARAMS="L_MAX=8"`` gives
70,435 cells and +545.3 ps register to register at the slow corner, on the commit path and not
through the check stages.

With fast nodes the N = 512, K = 164, L = 8 decode of the core test (``make test-core``)
takes 1,189 cycles, down from about 2,560 with leaves only. Its 119 forks take six cycles each
from step to step, about 710 in all. An information node adds six cycles from its last map to
its first step: the commit, the two cycles of the g operation that computes the next node
input, the two pipeline stages of the node datapath and the step. Rate-0 nodes mostly overlap
the walk.

Power
~~~~~

Unit enables follow the activity of the unit and of the units that feed it. A path enable
clocks one slot's SC datapath and partial sums. It is high while the slot holds a list
member with SC work left, so a slot is not clocked before the forks reach it, after it is
killed, during the final CRC check or between decodes. The enables come combinationally from
the core's live set (``core_live``), because a new clone's partial sums are written in the
survivor-map cycle in which the path manager's live register first shows the clone. The core
shows slot 0 live from the start of the walk, and no slot once it has left the walk for the
final check (after the last leaf, or after an early stop once the operations in flight have
drained). The core starts its walk once slot 0 has its clock. In the first cycle of a decode
the live register still holds the previous decode's list, so only slot 0 is enabled there.

The LLR store macros are selected only in cycles that read or write them, one macro row per
access. The stream ready comes from flops. A head register and a skid register take the
beats, and a beat keeps the filling state of its half from the cycle it was taken, so the
sealing rules are those of a sink that checks the half at the port.

The Q-channel drain holds new fetches, preparations and stream beats, waits for the
scheduler's drained signal for two cycles, accepts and invalidates the construction cache.
The deny policy refuses a request while a slot is pending.

Escalation
~~~~~~~~~~

A job that fails at L = 2 is decoded again at L = 8 when its escalation metric is below the
slot's threshold for the job's AL. The escalation metric is taken at the first CRC check that
no live path passes, the same leaf or node with early termination on or off. It is the growth
of the best metric since the last passing check, and 65535 (never below the threshold) when
the best path failed only on RNTI-masked bits or its metric is saturated. The CRC unit forms
it. The scheduler passes the decoding job's AL and the head slot's thresholds to the power
unit, which selects the threshold of that AL and starting list size and compares. Both come
from registers, so the select adds a multiplexer of 16 bits in front of the compare and no
pipeline stage.

Each threshold is the 40th percentile of the model's L = 2 escalation metrics of that AL's
noise-only candidates (``make energy-threshold``). A single threshold let AL 1 noise escalate
in 82.5% of cases, because short codes fail with small growth, while AL 16 noise escalated far
less often. The derivation gives 0, 6, 14, 25 and 47 for AL 1 to 16. More than 40% of the
AL 1 noise metrics are 0, so the AL 1 threshold is 0 and AL 1 jobs never escalate.

A job that starts at L = 4 escalates only for a merged entry whose search space starts at
L = 2. Its failing L = 4 decode keeps more paths, so on the same noise its growth is smaller
than at L = 2, and an L = 2 threshold let such jobs escalate far more often. These jobs have
their own threshold per AL in the upper half of the same register, derived in the same way
from the L = 4 decodes of the same noise-only candidates (0, 3, 6, 10 and 25 for AL 1 to
16). The power unit selects it when the decode that has just ended ran at L = 4.

The scheduler takes the decision whether or not the budget has run out. An escalating job
whose budget has run out goes back to the start state of its second decode, which reports
``BUDGET`` without starting the decoder, so the record shows list size 8 and the escalated
flag, and the escalation pulse has already reached ``CNT_ESCALATED``.

``make energy`` passes or fails on the two figures of the requirements, each taken at the top
level and in the model. Both pass on the derived thresholds. The noise-only figure is the
mean ratio of a noise-only candidate's SC-datapath enabled cycles to those of its full
decode, over every AL. The escalation figure is the share of codewords that escalate at each
BLER 1e-3 point. The noise figure of each AL alone is printed beside the check as
information, because the requirements set no figure per AL.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Top level
     - Model
   * - Noise-only, every AL
     - at most 50%
     - 41.75% (1,000 candidates, 328 escalated)
     - 39.43% (5,000 candidates)
   * - Noise-only, AL 1 alone
     - none
     - 8.3% (200 candidates, none escalated)
     - 7.2%
   * - Noise-only, AL 2 alone
     - none
     - 48.0% (200, 86 escalated)
     - 43.5%
   * - Noise-only, AL 4 alone
     - none
     - 53.0% (200, 85 escalated)
     - 49.4%
   * - Noise-only, AL 8 alone
     - none
     - 49.8% (200, 79 escalated)
     - 50.6%
   * - Noise-only, AL 16 alone
     - none
     - 49.7% (200, 78 escalated)
     - 46.5%
   * - Escalated, A = 40, AL 1
     - at most 10%
     - 0 of 1,000
     - 0 of 20,000
   * - Escalated, A = 40, AL 4
     - at most 10%
     - 0 of 1,000
     - 5 of 20,000
   * - Escalated, A = 100, AL 8
     - at most 10%
     - 0 of 1,000
     - 34 of 20,000

AL 4 alone at the top level and AL 8 alone in the model are above 50%, which no requirement
checks.

The escalation figure has a wide margin, but escalation reaches none of the AL 1 failures that
L = 8 would decode and few of those at AL 4. The model steps of ``make energy`` count, at each
BLER 1e-3 point, the failed L = 2 decodes that L = 8 decodes and how many of them escalate.
They also give the BLER at the Es/N0 where the model's floating-point CA-SCL peer has BLER
1e-2.

.. list-table::
   :header-rows: 1

   * - Point
     - L = 2 failures that L = 8 decodes
     - Of those, escalated
     - BLER at the peer's 1e-2 point, L = 8
     - L = 2 with escalation
     - L = 2 alone
   * - A = 40, AL 1
     - 19
     - 0
     - 0.0126
     - 0.0595
     - 0.0595
   * - A = 40, AL 4
     - 33
     - 5
     - 0.0117
     - 0.0750
     - 0.0875
   * - A = 100, AL 8
     - 49
     - 34
     - 0.0099
     - 0.0352
     - 0.0830

We chose the measure from the model's distributions (``make energy-distributions``). The
best metric at the first failing check, used before, is lower on noise than on failed
codewords of the same size, and lowest on the small codes, so no threshold on it escalates
the failed codewords of N = 512 without escalating most noise. At N = 512 the failing L = 2
decodes are captured between about leaf 415 and 511, within the first eight CRC checks, so a
bound per leaf, information bit or CRC check moves too little to separate them.

The distributions below come from a run of ``make energy-distributions`` at the single
threshold 7 used before the thresholds were split by AL, at the BLER 1e-3 points of that rule,
with 2,000 noise-only candidates, 200 all-saturated AL 16 candidates and 20,000 codewords per
point. Ranges are the 10th, 50th and 90th percentiles over the failed L = 2 decodes. The
escalated shares of that run no longer apply and are left out.

.. list-table::
   :header-rows: 1

   * - Population
     - Failed at L = 2
     - Capture leaf
     - Information bit
     - CRC check
     - Best metric
     - Escalation metric
     - Refused
   * - Noise, every AL
     - 2,000
     - 79/439/495
     - 20/55/104
     - 1/2/9
     - 6/326/1,648
     - 0/12/490
     - 0.003
   * - All-saturated noise, AL 16
     - 200
     - 415/479/495
     - 20/57/106
     - 1/2/8
     - 3,571/4,762/6,123
     - 0/234/5,354
     - 0
   * - A = 40, AL 1, 4.16 dB
     - 119 (L = 8 decodes 114)
     - 76/95/95
     - 36/53/53
     - 2/13/13
     - 8/13/20
     - 0/2/8
     - 0
   * - A = 40, AL 4, -2.70 dB
     - 38 (38)
     - 447/495/495
     - 23/48/48
     - 1/8/8
     - 401/495/559
     - 5/29/369
     - 0
   * - A = 100, AL 8, -3.08 dB
     - 34 (34)
     - 445/495/495
     - 65/108/108
     - 1/8/8
     - 441/504/601
     - 0/15/385
     - 0
   * - Other-RNTI DCI, A = 40, AL 1
     - 20,000
     - 95/95/95
     - 53/53/53
     - 13/13/13
     - 2/5/10
     - 0/0/5
     - 0.988
   * - Other-RNTI DCI, A = 40, AL 4
     - 19,999
     - 511/511/511
     - 64/64/64
     - 24/24/24
     - 269/316/367
     - 0/26/295
     - 0.998
   * - Other-RNTI DCI, A = 100, AL 8
     - 20,000
     - 511/511/511
     - 124/124/124
     - 24/24/24
     - 310/368/431
     - 0/4/52
     - 0.998

The same run compares the measures at a bound that 40% of the noise-only candidates fall
under. The figures are the share of the L = 2 failures that L = 8 decodes which fall under it.

.. list-table::
   :header-rows: 1

   * - Measure
     - A = 40, AL 1
     - A = 40, AL 4
     - A = 100, AL 8
   * - Best metric
     - 1.00
     - 0.00
     - 0.00
   * - Best metric per information bit
     - 1.00
     - 0.00
     - 0.00
   * - Best metric per CRC check
     - 1.00
     - 0.11
     - 0.06
   * - Best metric relative to the channel LLR magnitude sum
     - 1.00
     - 0.00
     - 0.82
   * - Growth since the last passing check
     - 0.82
     - 0.13
     - 0.35

No measure reaches most AL 4 failures. At that Es/N0 the correct path of an AL 4 codeword
fits its LLRs barely better than the best path through noise does, and the paths left after
losing it fit worse. The measure relative to the channel LLR magnitude sum does better at
AL 1 and AL 8, but it needs a sum from rate recovery carried through the job pipeline to the
compare. The growth is formed inside the CRC unit from the metrics it already takes, so we
use it. The refusal of RNTI-only failures removes almost every other-RNTI DCI. No
all-saturated candidate reaches a saturated metric, because at N = 512 a decode adds at most
127 per leaf.

On the derived thresholds and BLER 1e-3 points, ``make energy-distributions`` gives the
following shares of the failed L = 2 decodes that escalate. Its failure counts differ from
those of ``make energy`` because it draws its own codewords.

.. list-table::
   :header-rows: 1

   * - Population
     - Escalated
   * - Noise, every AL
     - 0.322
   * - Noise, AL 1
     - 0.000
   * - Noise, AL 2
     - 0.412
   * - Noise, AL 4
     - 0.438
   * - Noise, AL 8
     - 0.383
   * - Noise, AL 16
     - 0.375
   * - All-saturated noise, AL 16
     - 0.260
   * - A = 40, AL 1, the 25 failures that L = 8 decodes
     - 0.000
   * - A = 40, AL 4, the 40 failures that L = 8 decodes
     - 0.225
   * - A = 100, AL 8, the 75 failures that L = 8 decodes
     - 0.640
   * - Other-RNTI DCI, A = 40, AL 1
     - 0.000
   * - Other-RNTI DCI, A = 40, AL 4
     - 0.001
   * - Other-RNTI DCI, A = 100, AL 8
     - 0.004

All-saturated candidates escalate less often than AL 16 noise, and almost no other-RNTI DCI
escalates.
