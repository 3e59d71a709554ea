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
also counts as scheduler activity, so the scheduler clock comes on for it and the start no
longer depends on the power unit keeping that clock on after an APB access.

Scheduling
~~~~~~~~~~

Each validated descriptor is compared in one cycle with the first entry of every job of its
slot, on CORESET, first CCE, AL, A and ``c_init``. The table is in flops, so the compare is a
64-way key match on the stored entries (a CAM without a separate key store). In the next
cycle the entry either joins the job it matched, right behind the job's first entry in a
member chain, or starts a new job and is appended to the list of its AL. The job summary next
to the first entry holds the union of the RNTI masks, the largest starting list size and
whether any entry starts at L = 2. Invalid and descriptor-error entries go to a list of their
own and never match. The compare forwards the entry in the link stage, so copies in
consecutive beats merge too. The second context's table is fetched and merged while the
first slot decodes.

Dispatch begins only when the slot's last descriptor has left the link stage. It walks the
bad list, then the AL lists from AL 16 down, so jobs leave in descending AL and table order
of their first entry. At dispatch a job whose CCEs are not all in the written map reports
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
     - Per context a 64 x 64-bit candidate table, job summaries, member chains and list
       links in flops
   * - ``atl_rrec``
     - REG order rebuild, descrambling, rate recovery, sub-block deinterleaving
     - Two 512 x 8-bit channel halves in flops
   * - ``atl_cons``
     - Construction cache of four entries keyed by (K, E)
     - Per entry a 512-bit frozen map, 1,440 bits of node classes and a 1,344-bit
       interleaver store in flops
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

Every array is at most 4,096 bits except the LLR store, which sits in macros behind
``atl_ram_1p``. The construction cache keeps its interleaver store in flops because a build
writes one entry while the decoder reads another, which a one-port macro cannot do.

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
element input multiplexer to the write. The worst path of the block is now -44.5 ps in
``atl_path``. It starts at the survivor-map flop of the path manager, passes the CRC commit
and the CRC unit's fail flag to the step issue of ``atl_sc`` and ends in the path manager's
sorter. It crosses three units and is not fixed yet.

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
``done`` and ``result.aborted`` as before.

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
again, and ``ready`` high, ``n + 2`` cycles later. A commit with a CRC bit keeps the unit
busy for three more cycles while the escalation metric is reduced from the metrics taken at
the commit.

With fast nodes the N = 512, K = 164, L = 8 decode of the core test takes 1,189 cycles, down
from about 2,560 with leaves only. Its 119 forks take six cycles each from step to step, about
710 in all. An information node adds six cycles from its last map to its first step: the
commit, the two cycles of the g operation that computes the next node input, the two pipeline
stages of the node datapath and the step. Rate-0 nodes mostly overlap the walk.

Power
~~~~~

Unit enables follow the activity of the unit and of the units that feed it. A path enable
clocks one slot's SC datapath and partial sums. It is high while the slot holds a list
member, so a slot is not clocked before the forks reach it, after it is killed or between
decodes. Slot 0 is enabled for the whole decode, and the core starts its walk once slot 0
has its clock. The other enables come combinationally from the path manager's live
register, because a new clone's partial sums are written in the survivor-map cycle in which
the register first shows the clone. In the first cycle of a decode the register still holds
the previous decode's list, so only slot 0 is enabled there.

After the last leaf, or after an early stop, the live slots stay enabled until the result is
out. This is the CRC unit's final check, a few cycles per decode, because the power unit sees
no end-of-walk signal from the core.

The LLR store macros are selected only in cycles that read or write them, one macro row per
access. The stream ready comes from flops. A head register and a skid register take the
beats, and a beat keeps the filling state of its half from the cycle it was taken, so the
sealing rules are those of a sink that checks the half at the port.

The Q-channel drain holds new fetches, preparations and stream beats, waits for the
scheduler's drained signal for two cycles, accepts and invalidates the construction cache.
The deny policy refuses a request while a slot is pending.
