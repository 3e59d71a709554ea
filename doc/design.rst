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

Every output of the block except ``qactive`` comes from flops with a synchronous reset and
has no path from ``rst_n`` or any other input, because such a path cannot meet both its setup
and its hold at the block boundary once each port delay carries the skew allowance (see Clock
model).
``pready``, ``irq``, ``s_axis_tready`` and the AXI valid and ready outputs of ``atl_out`` are
not gated with ``rst_n``. ``pready`` is low while ``atl_pwr`` shows the Q-channel stopped
(``stopped``), and an access is performed only with ``pready`` high. ``pslverr`` comes from an
error flop that ``atl_regs`` sets in the setup phase and in every waiting access phase of an
access that names no register, and it is shown only with ``pready``. The value of each output
in reset is given in the Reset section of the interface specification.

``qactive`` is the OR of its flop with ``psel`` and ``s_axis_tvalid``, which gives the rule of
the interface specification, Q-channel. The SDC makes the two paths false paths (see Port
budgets).

Most flops of ``atl_regs`` take their reset from registers of ``rst_n`` rather than from the
port, because the reset port's share of the period leaves too little for a buffer tree to them.
Each copy carries a keep attribute, so synthesis keeps it apart and it drives a bounded tree.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
     - Copies of ``rst_n``
   * - Slot contexts
     - about 1,400
     - 2, one per context
   * - Next-slot registers
     - 711
     - 4, by word index
   * - ``CNT_START_REFUSED``, ``CNT_HALF_REFUSED``, ``CNT_TABLE_OVERRUN``
     - 48
     - 1

A group on a copy is cleared at the edge after each edge that samples ``rst_n`` low. That is
one edge later than the rest of the unit, and for a reset of one edge the group holds its old
values in the first cycle after reset. This cannot be seen at the ports:

- No access is performed and no start is accepted before the group is cleared, because the APB
  access is gated with ``alive``, which is low until the edge that ends reset. A next-slot write
  whose access phase meets the edge that starts reset is not gated with ``rst_n`` and is cleared
  at the next edge.
- An access whose setup phase is the first cycle after reset takes its read data in that
  cycle. The read select shows the reset value of a next-slot word or moved counter while its
  copy of ``rst_n`` is low.
- The three counters count only refused and truncated starts, which need an access. Every
  counter of an event input stays on ``rst_n``, because an event in the first cycle after reset
  is counted at the edge that ends it.
- The scheduler, the rate recovery and the register file's own half lookups read a context only
  for a slot that a start has written, and every flag that names such a slot is reset directly.

The flops that must hold their reset values from the first edge stay on ``rst_n`` (about 290).
These are the APB decode, error and read data registers, the start flags and sequence number,
the control bit, the interrupt status, enable and output, the copies of the status FIFO level
and pop, and the twelve event counters. ``alive`` is itself a register of ``rst_n`` with a keep
attribute, so ``pready`` does not wait for the reset trees of the copies.

Job pipeline
------------

``atl_sched`` owns the pipeline. A job is one unique candidate of the slot and passes three
stages, each holding at most one job:

- Prepare. ``atl_rrec`` and ``atl_cons`` take the job through separate handshakes and work in
  parallel. Rate recovery fills the channel half that the decoding job does not read, and
  construction returns a cache entry. Each ready comes straight from a flop of its unit, set
  for the cycles in which the unit is idle and low in the first cycle after reset. The
  scheduler offers no job under a cancel or in that first cycle. Neither unit takes a job in
  reset, and construction also refuses one under a cancel.
- Decode. ``atl_core`` decodes from the channel half and the cache entry. A job that fails at
  L = 2 and meets the escalation rule is decoded again at L = 8 from the same inputs.
- Report. The scheduler walks the job's entries, one record per cycle, and ``atl_out`` writes
  each record and pushes a status word on its write response. A record leaves the write queue
  as two beats, and each beat is registered with its valid and last before the port.

The scheduler derives the channel-half owner and the cache locks from its stage
registers, so a prepared job's entry is never replaced. A slot is released only when every
entry, enabled PBCH job and UCI job has its record, every write response is back and no
preparation for the slot is running.

Slot starts wait in ``atl_regs`` until the scheduler shows the context busy. The register
file tells the power unit that a start waits (``start_waiting``, from its pending flags), and
the power unit counts that as scheduler activity, so the scheduler clock comes on for it
whatever happens after the APB access. The flag goes to the power unit directly and not
through the scheduler's busy flag, so no input of the scheduler reaches an output toward the
power unit.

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

The found map has one bit per store CCE (128 bits), and every RNTI has a 4-bit saturating
found count. A found job marks the map and counts by the rules of the interface
specification, Search order, merging and early stop. The map and the counts belong to the
head slot and are cleared at its release.

Records are written by one walker that takes a job from the decoder, the preparation stage
or dispatch, in that priority, and writes one record per member per cycle. A decoded entry
reports ``FOUND`` only when the winning RNTI is in its own mask. The walker counts the
records of the head slot for the release.

Each context counts its budget from the edge that takes its start. The count stops in the
cycle in which the release fires, not when the last record is handed over, because the slot
ends only with its last write response, and it stays stopped until the context's busy flag
drops. The release condition must hold for two cycles, so with the last write response as the
last condition the release fires in the second cycle after the edge that takes it. This is
the slot end of the budget rule in the interface specification, Search order, merging and
early stop, and the budget event comes at least one cycle ahead of ``slot_done``. The budget
of the other context counts on through the release.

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

Dispatch reads the macro one cycle ahead of the candidate register. The entries are kept in
the macro and not in flops, because the path from ``head_q`` through a 64-way read of a table
in flops and the CORESET base add to the candidate CCE register does not fit the cycle at
575 MHz. That path starts at the macro output instead. The macro read adds a cycle to each
dispatch, which is hidden behind the decode, except once per slot. The slot and
single-candidate latencies are in the project overview, Measured results.

``CAND_MAX`` sets the table depth per context, so that the unit fits one layout run. The
block uses 64. A reduced build is for layout only and must not be given a table longer than
``CAND_MAX``. Most of the unit's flops are the per-entry arrays above, which scale with
``CAND_MAX``. At ``CAND_MAX`` = 32 the unit is still over the 40,000 cells of one layout run,
so the layout size is 16. At that size ``make synth synth-report SYN_TOP=atl_sched_syn
SYN_PARAMS="CAND_MAX=16"`` mapped the unit with its UCI jobs to 38,492 cells and the macro on
``eba4b8f``.

PBCH jobs
~~~~~~~~~

A PBCH job is the DCI code of ``A = 32`` at AL 8 with another CRC rule, so it runs through the
same three stages and the decoder core, the construction unit and the power unit are
unchanged. It shares a construction cache entry with a DCI of ``A = 32`` at AL 8. What
differs is where the job comes from, its gather and scrambling offset, its CRC rule and its
record.

- Scheduler. ``atl_sched_pbch`` holds one registered PBCH candidate of the head slot. It takes
  PBCH 0 and then PBCH 1 from the slot context, skips disabled ones at once, and decides
  ``INVALID`` (first store CCE above 120), ``LLR_MISSING`` and ``BUDGET`` in that order, as
  for a table entry. Dispatch of table jobs waits until the slot's PBCH jobs have left for
  preparation or for their records, but the PBCH jobs do not wait for the descriptor fetch.
  A PBCH job gets the fields of a DCI job at AL 8 (``a`` = 32, ``k`` = 56, ``e`` = 864,
  N = 512 with repetition), with ``c_init`` = N_ID^cell, ``entry`` = p and an empty RNTI
  mask. It never reads or marks the found map and never counts toward an expected count. Its
  escalation goes through the power unit as a job at AL 8 whose only entry has the
  register's list size, so it escalates only from L = 2, against the L = 2 threshold of AL 8.
- Written map. The LLR store marks a CCE written only after its six word writes, up to about
  seven cycles after a start that the packet still belongs to. The PBCH candidate therefore
  reads the written map ``PBCH_SETTLE`` = 8 cycles after the start reaches the scheduler.
  Table jobs get this margin from the descriptor fetch. A slot without an enabled PBCH job
  does not wait. The scheduler proofs run with ``PBCH_SETTLE`` = 1, because their written map
  is a free input.
- Rate recovery. A PBCH job is gathered as an AL 8, one-symbol, non-interleaved CORESET whose
  base is the first store CCE, so the CORESET registers are not read. The starting Gold
  states are registered ahead of the fill. For a PBCH job they are ``GOLD_X1_PBCH[v]`` and the
  XOR of the columns ``GOLD_X2_PBCH[31v + c]`` over the set bits of N_ID^cell, the state after
  1600 + 864v steps, so the generator never steps through the offset. The eighteen
  magnitudes of each word are registered off the store data, summed in a balanced tree and
  accumulated in 16 bits beside the fill, which adds no latency. The floor flag compares the
  sum with the floor latched at accept. A PBCH job takes 66 cycles. For a DCI job the sum
  covers its E LLRs and the floor flag stays low.
- CRC unit. The PBCH flag is registered at start. The remainder starts at zero, every CRC
  bit clears the pass flag on a mismatch, the RNTI mask is cleared at start and a path passes
  on its flag alone, so the winner reports RNTI index 0. The core passes the flag from the
  decode request to the CRC unit, because the SC controller has no use for it.
- Records. The scheduler writes PBCH job p at row 64 + p, with the decoded bits d(0) to
  d(31), the magnitude sum and the job's N_ID^cell and ``L_max`` class beside the record.
  ``atl_out_pbch`` undoes the payload scrambling and the interleaver of a ``FOUND`` PBCH record
  as a constant network. The scrambling bits c(0) to c(115) are the generated x1 part XOR the
  column of every set bit of N_ID^cell. Each of the 32 positions then selects its bit by
  ``L_max`` class and v' (an 8-way select), and a fixed permutation gives the payload order.
  The selections are computed at elaboration from ``PBCH_G``. The recovery drives only the data
  input of the write queue, never ``res.ready``.

The constant tables (``GOLD_X1_PBCH``, ``GOLD_X2_PBCH``, ``PBCH_SCRAMBLE_X1``,
``PBCH_SCRAMBLE_COL`` and ``PBCH_G``) are written into ``atl_tables_pkg`` by
``scripts/gen_tables.py`` from py3gpp's Gold sequence. ``PBCH_G`` is the pattern of 3GPP TS
38.212 Table 7.1.1-1, typed into the generator and checked by the model tests against
py3gpp's ``nrBCH``.

UCI jobs in the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~

A UCI job runs through the same three stages as a PBCH job. The scheduler fetches and checks
its descriptor, holds the job until its turn and writes its record. The scheduler is split
into the modules below, so that ``atl_sched`` itself keeps only the slot contexts, the
budget, the job and record selects and the release.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``atl_sched_fetch``
     - Descriptor reads of both tables and validation of candidate descriptors
   * - ``atl_sched_table``
     - Candidate macro, merge keys, job summaries and dispatch lists
   * - ``atl_sched_dispatch``
     - Walk of the dispatch lists and the table candidate
   * - ``atl_sched_pbch``
     - PBCH candidate and the settling of the written map
   * - ``atl_sched_uci``
     - UCI descriptor checks, UCI job state of both contexts and the UCI candidate
   * - ``atl_sched_prep``
     - Preparation handshakes with rate recovery and construction
   * - ``atl_sched_dec``
     - Decode, escalation, found map and early stop
   * - ``atl_sched_report``
     - Record walk

We handle UCI jobs as follows:

- Fetch. Each context reads its UCI table first and then its candidate table, each with its
  own issue and receive counters, under the same burst rules. A beat goes to the UCI checks
  while the UCI receive counter of its context is below the UCI count, and to the candidate
  validation after that.
- Checks. The first register stage takes K, n_PC, the range of A, ``E <= 8192`` and the CCE
  run. The run is checked as ``E + 108 x first_cce <= 13824``, which is
  ``first_cce + ceil(E/108) <= 128`` without a divider. The second stage takes N from
  ``rm_params_nmax`` with ``n_max`` = 10 and checks ``E >= K + n_PC`` and N below 1024. The
  INVALID pulse of a candidate descriptor is delayed by one cycle into the same stage as the
  UCI pulse, so the two never meet.
- Job state. The outcome (checked, INVALID or DESC_ERROR) and the descriptor fields (first
  CCE, E, A, list size) take 33 bits, kept in flops for 16 jobs per context beside the
  candidate table, with one bit per job that marks its descriptor as checked. K, N and the
  mode are taken again for the candidate, because keeping them for every job cost 2,454
  cells in the synthesis of Candidate memory (``eba4b8f`` against its parent). UCI jobs never
  enter the merge keys, the found map or the expected counts.
- Dispatch. The UCI candidate takes the head slot's jobs in UCI table order, once the PBCH
  jobs have left and the job's own descriptor is checked, and not before the written map has
  settled (``PBCH_SETTLE``). One cycle after the load it reads the written map over the job's
  CCEs, a mask of 76 constant compares on E shifted by the first CCE, registers K, N and the
  mode, and decides ``DESC_ERROR``, ``INVALID``, ``LLR_MISSING`` and ``BUDGET`` in that
  order. Table dispatch waits until the UCI jobs have left as well.
- Decode. A UCI job starts at the list size of its descriptor. The decode stage never
  escalates it, whatever the power unit answers, and the job reaches the power unit with its
  L = 2 flag low.
- Records. UCI job u is written at row 66 + u with the UCI flag and the 18-bit magnitude sum.
  The walker counts the head slot's UCI records, and the slot is released only when the count
  equals the slot's UCI count.

PBCH and UCI jobs carry a zero CCE window in the preparation and decode registers.

The checks, the job state and the UCI candidate are registered on both sides. The
preparation load and the record select take a PBCH or UCI job from one select ahead of the
table candidate, so the table candidate's paths gain only an OR of two flops on the select.
The descriptor request selects between the UCI and candidate table addresses and counts,
which adds a multiplexer behind the address adders.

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
     - Slot contexts, descriptor fetch and validation, merging, PBCH and UCI jobs, job
       pipeline, found map and early stop, records, budget
     - One ``fakeram7_128x64`` macro for the entries of both contexts. Per context the
       merge keys, job summaries, member chains, list links and 16 UCI jobs in flops
   * - ``atl_rrec``
     - REG order rebuild, PBCH and UCI gather, UCI channel deinterleaver, descrambling, LLR
       magnitude sum, rate recovery, sub-block deinterleaving
     - Two N_MAX x 11-bit channel halves in flops, one array per decoder group. Two 18 x 18
       tiles and eighteen kept REG words in flops
   * - ``atl_cons``
     - Construction cache of four entries keyed by (link, K, E)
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
     - Per-path payload bits, remainder, pass flag, RNTI mask, parity register, final check
     - Flops
   * - ``atl_out``
     - Record writes, up to four outstanding, PBCH payload recovery, status FIFO
     - 128-word status FIFO in flops, with one spare slot that keeps ``STATUS_POP`` off its
       write enables and a head register that drives ``stat_data``
   * - ``atl_pwr``
     - Clock enables, list size and escalation decisions, Q-channel
     - Flops

Every array is at most 4,096 bits, with two exceptions. The LLR store and the candidate
entries sit in one-port macros behind ``atl_ram_1p``. The construction cache entries sit in
register-file macros behind ``atl_ram_1r1w``, which has a read and a write port, because a
build writes one entry while the decoder reads another. The channel halves of ``atl_rrec``
(11,264 bits at full size) stay in flops, because the fill writes eighteen entries per cycle,
and are split into one array of 352 bits per decoder group.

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
The listing, ranking and read order are placed in ``atl_rrec_gather``, and the magnitude sum
in ``atl_rrec_sum``.

The channel halves are written eighteen entries per cycle and read two groups at a time, so
they stay in flops. Each decoder group of sixteen entries of both halves is its own array of
352 bits. The bundle ranking holds 48 positions and indices (720 bits) and needs every entry
at once.

The fill stage ``atl_rrec_fill`` is split into four modules, so that a hierarchical synthesis
reports each group on its own:

- ``atl_rrec_fill_window`` descrambles the word and places its eighteen lanes on 32 window
  slots by y position modulo 32, with the two 32-position blocks that the slots fall in.
  Each slot indexes the lanes directly. A rotation of the lanes by the first slot in five
  fixed steps mapped to slightly more cells.
- ``atl_rrec_fill_select`` gives every channel entry the slot of its own y position for
  each of the five code sizes, and takes the one of the job's N.
- ``atl_rrec_fill_store`` holds the entries of both halves with their initial value and
  combining adders.
- ``atl_rrec_fill_read`` is the decoder read port with the rounding shift.

A UCI job is gathered from ``ceil(E/108)`` store CCEs from its first CCE. The written-map
check takes a mask with bit m set for 108m < E, formed from the registered E in the check
cycle, which needs no division. The check ends at a flop, and ``tile_start`` and the
initialization of the channel fill come from that flop in the next cycle, because the mask,
the shift by the first CCE and the reduction over the written map leave too little of the
period for the tile's start logic. The LLRs are not descrambled. ``atl_rrec_tile`` undoes the
channel interleaver through 18 x 18 tiles of the triangle, and its read data side with the
kept words and the tile buffer is placed in ``atl_rrec_tile_buffer``. A column of the triangle
is a run of consecutive stream LLRs, and its part inside a tile lies in at most two
consecutive REG words. A row holds consecutive positions of e. Each tile row therefore enters
the bit-selection recovery with its own starting position and lane count, where a DCI word
takes the running position.

- Setup. T comes from a seven-step binary search over a constant table of triangle numbers,
  and a four-step search over the same table gives the number m of empty rows at the end.
  The searches and the two steps between them read the table once a cycle, so one read port
  serves them all. The last row R = T - 1 - m holds c cells and every row above it is full.
  Column j then holds min(R + 1, T - j) cells below c and min(R, T - j) from c on. Setup
  takes 14 cycles.
- Walk. The tiles are taken in bands of eighteen columns from the left, and within a band
  from the top. The stream start of a column is kept as a REG word and an offset in it. On
  the first tile of a band it is stepped by the column length, held in the same form, with
  adders and compares only. Later tiles take the length of their column from one register,
  which the walk loads with the next column's length by the rule above, and a new tile with
  the length of the band's first column. Only the word and the offset are kept per column,
  and the read address does not wait for the rule. The tile checker compares the register
  with the rule at every step of a later tile.
- Fill. A tile fills one column per cycle. The REG word holding the end of a column's run
  also holds the start of its run in the next tile. It is kept for each of the eighteen
  columns, and later tiles read one word per column or none. A run that starts in a kept
  word has an offset of at least 1, so lane 0 is not kept. On the first tile of a band a
  column whose run starts inside a word takes two reads, and the first word waits in the
  column's kept word. Each word is registered as it arrives, because the read data port
  leaves no time for the shift. The two words are then shifted by the run's offset into the
  tile column, through five levels of two-way selects.
- Drain. A tile drains one row per cycle while the next one fills. Both share one 18 x 18
  buffer, and the tiles take two slots in turn. A slot 0 tile is written by columns and
  drained by rows, and a slot 1 tile is written by rows and drained by columns. A tile
  starts only when the tile two before it has drained, and the drain then never waits, so
  line b of a tile is written no earlier than the drain reads line b of the tile before
  it. The tile checker asserts this. The row's position in e is a running sum of the row
  lengths.
- Sum. The magnitude sum takes the drained rows, which hold each LLR once, and not the
  store words, some of which are read twice.

In ``make test-rrec`` a job of E = 8,192 (T = 128, 35 tiles) reads 583 REG words and takes
820 cycles from its acceptance to ``rrec_done``. The target is 1,100 cycles, and the test
fails a job of E = 8,192 that takes longer.

The tile drives its store read request and address from its own flops, because the column
walk behind them takes most of the period. The core takes them at the flop share (see Port
budgets) and registers them again toward the store, so a read's data arrives three cycles
after the walk step that issues it. The step fields travel with the read through four
pipeline stages and meet the registered data word.

The store address and half registers load on every cycle, the tile's address in the tile
state and the gather's otherwise, with no hold select and no select on the tile's request.
The store reads them only with a request. The checker asserts that the tile requests only in
the tile state and that every request carries the address of its source from the cycle
before. ``rrec_busy`` comes from its own flop, which takes the controller's next state in the
same way as ``rrec_ready``.

Repetition is combined at every N from 32 to 512, with up to 32 terms at N = 256. The tiles
deliver the repeats of a position out of e order, and a sum that is rounded or saturated
before it is complete depends on that order. Every entry therefore keeps its exact sum, which
needs 11 bits at N = 256, and adds its new term to its own stored value. Eighteen consecutive
positions never meet the same entry, since N is at least 32, and consecutive rows are combined
in consecutive cycles from the registered values.

At N_MAX = 512 the entries from 256 up are reached only by N = 512 codes. E is at most 8,192,
so such an entry sums at most 16 terms and a rounding offset of 8, which fits 10 bits. These
entries are held in 10 bits and sign-extended toward the read port, and the checker asserts
on every clock of a half that their adder outputs fit 10 bits. Builds with N_MAX below 512
keep 11 bits in every entry.

Each channel half has its own ``atl_clkgate``. The fill half is clocked in the cycle after
``init`` and in every cycle with a valid combine stage, and a half is never clocked while the
decoder reads it. In a clocked cycle every entry of the half takes its adder's output, so its
flops need no hold multiplexer, which ASAP7 builds from gates because it has no enable
flops. The enables come from flops.

The adder of an entry takes one AND-OR of three terms as its first operand and the new term,
or zero, as its second:

- In the cycle after ``init``, the initial value and zero.
- An entry that the combine stage hits takes its stored value and the term in repetition,
  and zero and the term otherwise.
- Any other entry of the half takes its stored value and zero, so it keeps its value.

Separate selects for the half, for repetition and for initialization would cost a
multiplexer per bit each. With the half clocks ``make synth synth-report SYN_TOP=atl_rrec_syn
SYN_PARAMS="N_MAX=512"`` mapped the unit to 131,869 cells, against 149,852 with a hold
multiplexer on every entry flop.

Every entry has its own adder. A combiner per window slot needs only 32 adders, but each must
read the old value of its target entry in the fill half. Over the five sizes a slot can
target 21 to 29 entries at N_MAX = 512 and 5 to 7 at N_MAX = 128, so the read is an AND-OR
of 816 entry terms of 11 bits for each half at N_MAX = 512 (200 at N_MAX = 128). That is
about as large as the adders it replaces, and it would put a wide select ahead of the adder
in the write path.

A UCI repetition sum is rounded by w bits when the decoder reads it, and we fold the rounding
into the fill and the read:

- Every entry of the half starts at 2^(w-1) instead of 0, so the stored value is the sum
  plus the rounding offset, and the read is an arithmetic shift right by w.
- w is taken as ceil(log2 E) - n, which equals ceil(log2(ceil(E/N))) for E >= N and needs
  no division. It is formed from the job registers in the cycle after acceptance.
- w is held per channel half, one-hot, and set when the half is initialized. The decoder
  reads one half while the other fills with a job that can have another w, so the shift
  takes the w of the half being read.
- DCI and PBCH jobs and UCI jobs that puncture or shorten have w = 0.

The read port selects the group in both halves and then takes the half and its w together
as one of twelve fixed shifts. The one-hot w of each half is a register, and the half select
settles while the group select is still running, so the shift adds one AND-OR level after
the group select. A shifter per half after the group select does not fit the
``chan_addr_a`` budget. Taking the half first on every entry, ahead of the group select, is
larger, because synthesis already folds the half into the decoded terms of the group select
and the half select then costs a multiplexer per stored bit.

The port keeps the low byte with no clamp. A rounded UCI value is within +-31, and a DCI or
PBCH sum has at most four terms of +-31, so it never passes 124. The checker asserts on
every read of an initialized half that the shifted value fits +-127, and that a UCI
repetition value is within +-31.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``N_MAX``
     - 512
     - Largest code length, a power of two up to 512. Each channel half has N_MAX entries.

A build with N_MAX below 512 takes only jobs with N up to N_MAX. It exists so that the unit
can be laid out, and ``make test-rrec`` runs it at N_MAX = 256, 128 and 64 on the cases it can
take.

Area
^^^^

The unit maps as follows at N_MAX = 512 (``make synth synth-report SYN_TOP=atl_rrec_syn
SYN_PARAMS="N_MAX=512"``, and with ``SYN_HIER=1`` for the groups):

.. list-table::
   :header-rows: 1

   * - Group
     - Cells, N_MAX = 512
     - Flops
   * - Channel entries (``atl_rrec_fill_store``)
     - 54,219
     - 10,762
   * - Read port (``atl_rrec_fill_read``)
     - 25,421
     - 268
   * - Window stage (``atl_rrec_fill_window``)
     - 7,400
     - 645
   * - Per-entry selection (``atl_rrec_fill_select``)
     - 7,233
     - 5
   * - Tile buffer, run shifter and kept words (``atl_rrec_tile_buffer``)
     - 24,800
     - 3,997
   * - Tile walk and setup (``atl_rrec_tile``)
     - 4,394
     - 517
   * - Gather (``atl_rrec_gather``)
     - 7,747
     - 876
   * - Magnitude sum (``atl_rrec_sum``)
     - 1,272
     - 138
   * - Job control and store requests (``atl_rrec_core``)
     - 4,814
     - 138
   * - Total with modules kept
     - 137,303
     - 17,346
   * - Total, flat
     - 119,073
     - 17,336

The flat netlist has 2 clock gates and 17,185.7 um2, and its worst slow-corner path before
placement is +104.8 ps, from ``chan_addr_a`` into the read port's output register. The
channel entries and the read port are two thirds of the unit, and both scale with N_MAX. The
tile deinterleaver does not, so no reduced N_MAX of the whole unit fits one layout run, and
the layout plan lays the unit out as two runs (see Layout plan).

Code construction
~~~~~~~~~~~~~~~~~

A hit answers in two cycles. A miss rebuilds the least recently used unlocked entry in 45
cycles. The key holds the link direction with K and the 14-bit E, and a UCI entry never
serves a DCI or PBCH job of the same K and E, or the reverse. The first pass scans the
reliability sequence 32 entries per cycle from the reliable end and counts the usable
positions, the second writes the frozen map 32 positions per cycle by comparing ranks with the
threshold found, and the interleaver compaction runs beside them.

The fast-node classes of both sixteen-leaf groups of a map write are derived from the written
bits in the same cycle and stored beside them, one 45-bit word per group. Every node of 2 to 16
leaves is marked with its class, so a node and its children can all be marked, and the walk
takes the largest. A frozen map read returns the class word of its group in the same cycle,
and the classes add no cycle to the build.

The entries sit in three register-file macros with one read and one write port, so a build
writes one entry while the decoder reads another:

- Each of the two groups of a map chunk has its own ``fakeregfile_64x64``. A word holds the
  group's sixteen map bits and its class word (61 bits), and a row holds one chunk of one
  entry. A build writes one chunk per cycle.
- The interleaver sequence is in one ``fakeregfile_128x64``, eight values per word and 32
  rows per entry, of which 21 are used.

A macro answers one cycle after the address, as a flop array would, but its data arrives late
in the cycle. The frozen read data drives the walk control of ``atl_sc`` directly, so the store
answers every read from flops instead. The decoder reads the frozen map from group 0 upwards
and the interleaver sequence from value 0 upwards, one step at a time, and the store relies
on that order. The first chunk and the first interleaver word of every entry are copied into
flops (744 bits) as they are written. When a read enters a chunk or a word, the store fetches
the next one in the following cycle, so it is held in flops, or is on the macro output, by
the time the decoder can reach it. A chunk holds two groups, so reads in consecutive cycles
are covered. A read that breaks this order would return wrong data, and the checker flags it,
as well as a macro read of the row being written.

The entry of the read port comes from the scheduler through the SC controller and takes half
the period outside the unit, so the store does not select on it directly. It registers the
entry every cycle and selects the first chunk, the first interleaver word and the PC positions
on that copy. A new entry must therefore be presented a cycle before the first read on it. The
scheduler loads the entry with the job, so it is in place by the cycle of the decoder's start
at the latest, and the first frozen read comes a cycle after the start and the first
interleaver read two cycles after it. No cycle is added. The checker asserts that the copy
equals the entry in every cycle with a read (``a_entry_settled``).

``cons_ready`` and ``cons_busy`` each come from their own flop, loaded from the controller's
next state, as ``rrec_ready`` and ``rrec_busy`` do in the rate recovery. The busy output has a
quarter of the period inside the unit (the split of ``cons_busy``, see Port budgets) and keeps
the skew allowance in its minimum delay toward the power unit, so its hold buffers do not fit
behind gates after the state flops. The checker asserts that busy equals the state out of
idle (``a_busy_is_state``).

Synthesized alone on ``bffe420``, before the busy flop (``make synth synth-report
SYN_TOP=atl_cons_syn``), the unit mapped to 27,876 cells with 3,125 flops and the three
macros, with 798 ps of register-to-register slack at the slow corner.

UCI entries
^^^^^^^^^^^

A UCI build takes the job's N and mode as they come (the scheduler applies ``n_max = 10``) and
uses the downlink pre-frozen set. We find the PC positions beside the first pass, so a UCI
build takes the same 45 cycles with or without PC bits:

- ``atl_cons_pc`` follows the scan with three stages. It numbers the usable positions in scan
  order, records the ranks of positions K + 1 to K + 3, and keeps the lightest row (fewest
  ones in the index) among the first K, the earlier one on a tie. Its last stage ends in the
  cycle in which the threshold is chosen, and the checker asserts that it is empty then.
- With PC bits (K up to 25) the threshold of the map pass is the rank of position K + 3.
  Positions K + 2 and K + 3 are PC. So is position K + 1, or the lightest row when
  ``n_wm = 1``, in which case position K + 1 carries information.
- The map pass compares the rank of each position with the three PC ranks. A PC leaf is
  written as frozen, and every class field over it is forced to ``NODE_SPLIT`` before the class
  word is stored.
- The three PC positions of an entry are kept in flops with a flag (112 bits for the cache) and
  decoded into ``pc_data`` on each frozen read. The class macros have only three spare bits per
  word, so a second map does not fit beside the first.
- The interleaver sequence of a UCI entry is the identity. It goes through the same packing as
  the downlink pattern, so the read port does not change.

``make test-cons`` checks 3,358 UCI constructions from the reference model against the frozen,
PC and class words and the sequence read back, beside the 589 DCI constructions. They cover
every N from 32 to 512, the three modes, both sides of the puncturing and shortening rule and
of the weight-bit rule for K = 18 and 25, and 308 codes in which a PC leaf splits a fast
node. Pairs of DCI and UCI jobs with equal K and E are checked to use separate entries.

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
cost no cycle.

Each processing element takes its inputs from the single-cycle read, the channel or the
pipeline registers. This select is registered once for every four elements of a path, in
copies that synthesis keeps apart, so that no single flop drives every input bit ahead of the
g adders. The checker asserts that every copy follows the pipeline's valid flag and the
channel read (``a_input_selects``).

The step issue of ``atl_sc`` reads the CRC unit's ``check_idle``, which comes from flops. A
step issues only with no step in flight and no commit pending, so no map or commit reaches
the CRC unit in its cycle. An idle that also followed the map and the commit would form a path
from the survivor-map flop of ``atl_path`` through the CRC commit and the CRC unit's idle to
the step issue of ``atl_sc`` and on to the path manager's sorter, which does not fit one cycle
at full size.

The end of the decode reads the same flag. The CRC unit has no other idle output, because one
that followed the commit strobe would run from ``atl_sc`` through the CRC unit and back, port
to port in both unit netlists. ``atl_sc`` takes the CRC unit as settled when ``check_idle`` is
high, no map arrives and no commit is pending. The commit strobe is raised only while a commit
is pending, so the CRC unit's own busy term for it adds nothing here. The final state waits for
it and the final request carries it. The SC checker asserts that no map or commit reaches the
CRC unit in the cycle of an early-termination step (``a_step_crc_idle``) or of the final
request (``a_final_crc_idle``).

Before it computes a child of at most sixteen leaves, the walk looks up the child's class in
the node word of the current group. A leaf or a classified node stops the descent.

In the cycle of a read the walk stands on the first leaf of the new group, with a child of
stage four or more, so only the class of the whole group is taken from the read data. A
single-cycle f operation never starts in that cycle, and it takes its child from the stored
word alone. When the word is stored, one fast-node flag and one rate-0 flag per node are
registered with it, and the flags of the nodes over the walk leaf are selected by the one-hot
stage select of the single-cycle read. The commit strobe of a rate-0 node then starts at SC
flops, without the read data or the class decode in its path. The checker asserts where reads
fall (``a_read_group_start``, ``a_direct_after_read``) and that the flags follow the stored
word (``a_node_flags``, ``a_direct_flags``).

The operation that computes the input of a node or leaf also hands the f or g outputs of
every path to ``atl_sc_node``, so the node input is never read back. The node datapath is a
pipeline of three registered stages:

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
stages are evaluated two at a time on groups of four keys from their six pairwise compares.
Normalization takes the smallest live parent metric, which equals the smallest survivor metric
because that survivor is some parent's child 0.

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
metric relies on.

The N = 512, K = 164, L = 8 decode of the core test (``make test-core``) takes 1,189 cycles.
Its 119 forks take six cycles each from step to step, about 710 in all. An information node
adds six cycles from its last map to its first step: the commit, the two cycles of the g
operation that computes the next node input, the two pipeline stages of the node datapath and
the step. Rate-0 nodes mostly overlap the walk.

A UCI decode (``dec.uci``) changes the CRC rule and adds PC leaves. The core passes the flag to
``atl_crc`` and to ``atl_sc``. The path manager and the partial sums work as for a DCI.

``atl_crc`` keeps the UCI remainder in the low 6 or 11 bits of the remainder register, with
the CRC6 and CRC11 columns of the generated table package. The remainder starts at zero and
the RNTI mask is cleared at the start, so every CRC bit goes to the pass flag and the winner
reports RNTI index 0. The window, the partial checks and early termination work as for a DCI.

Each slot of ``atl_crc`` also holds a five-bit parity register. We hold the register in place
instead of shifting it, so an information leaf ``n`` toggles bit ``(n + 1) mod 5`` and a PC
leaf ``n`` reads that same bit. The register is copied on every information map and updated
by the node commit, like the remainder, and it stays at zero outside UCI decodes. The commit
carries these extra signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``commit_leaf_bits``
     - SC to CRC
     - The node's information bits in leaf order, zero on frozen leaves
   * - ``commit_phase``
     - SC to CRC
     - ``(n + 1) mod 5`` of the node's first leaf ``n``
   * - ``pc_reg``
     - CRC to SC
     - Parity register of every slot, from flops

The CRC unit folds the sixteen leaf bits into five groups by position mod 5 and rotates the
groups by the phase. The SC controller keeps the phase of the walk leaf in a flop that is
updated when the walk advances. The leaf index is folded on 16 = 1 mod 5, which takes two
small adders and no divider.

``atl_sc`` walks a PC leaf as an information leaf. It clears the PC bits from the frozen word
as the word is stored, so the leaf goes through the node datapath and the walk holds until its
partial sum is committed. A DCI decode can take the class of a whole group from the read data
in the cycle of the read. A UCI decode waits one cycle for the stored word, to keep the PC map
off the path from the construction read register to the commit strobe.

In the node datapath the PC leaf loads its step only when no CRC commit is owed
(``pc_ready``), because the commit of the node before it can toggle the bit that it reads:

- A PC leaf ``m`` right after an information node that holds leaf ``m - 5`` reads a bit that
  the node's commit may still have to toggle.
- That commit waits for ``crc.ready``, which can stay low for up to eighteen cycles after a
  commit of sixteen bits, longer than the walk takes to reach the PC leaf.

The step is a metric step with cost ``|lambda|`` on the slots whose parity bit differs from
the hard decision, and that bit is the leaf's partial sum. A PC leaf has no information bit,
so it owes no CRC commit. Because it holds the walk like an information leaf, a PC leaf takes
a few cycles more than a frozen leaf, which overlaps the walk. DCI and PBCH decodes never see
a PC leaf, so the PC logic adds no step or cycle to them.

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

The Q-channel drain holds new fetches, preparations and stream beats, waits two cycles for
the drained signal, accepts and invalidates the construction cache. The drained signal is the
scheduler's own flag (no fetch, job or record in flight) joined at the power unit's input
with the result writer's idle flag and the busy flags of rate recovery and construction.
The deny policy refuses a request while a slot is pending. The ``stopped`` flag is the inverse
of the ``qaccept_n`` flop.

Reset puts the channel in Q_STOPPED with ``hold`` high, and the ``qreq_n`` synchronizer resets
to a request, so the state leaves Q_STOPPED only once ``qreq_n`` has been seen high through
it. The ``qactive`` flop also takes ``start_waiting``, so ``qactive`` stays high between a
``SLOT_START`` transfer and the scheduler taking the slot.

Escalation
~~~~~~~~~~

The escalation rule is that of the interface specification, List size and escalation, and
the CRC unit forms the escalation metric as its CRC checks section defines it. The scheduler
passes the decoding job's AL and the head slot's thresholds to the power unit, which selects
the threshold of that AL and starting list size and compares. Both come from registers, so the
select adds a multiplexer of 16 bits in front of the compare and no pipeline stage. The power
unit selects the L = 4 threshold when the decode that has just ended ran at L = 4.

The scheduler takes the decision whether or not the budget has run out. An escalating job
whose budget has run out goes back to the start state of its second decode, which reports
``BUDGET`` without starting the decoder, so the record shows list size 8 and the escalated
flag, and the escalation pulse has already reached ``CNT_ESCALATED``.

The thresholds are derived from the model's noise-only decodes by ``make energy-threshold``,
and ``make energy`` checks the energy and escalation figures of the requirements. The rule of
the derivation, the thresholds, the figures and the failure counts at the operating points
are in the verification notes, Energy.

Each AL has its own threshold, because a single threshold for every AL would let most AL 1
noise escalate, as short codes fail with small growth, while AL 16 noise would escalate far
less often. A job that starts at L = 4 escalates only for a merged entry whose search space
starts at L = 2. Its failing L = 4 decode keeps more paths, and on the same noise its growth
is smaller than at L = 2, so such jobs have a threshold of their own. The escalation figure
has a wide margin, but escalation reaches none of the AL 1 failures that L = 8 would decode
and few of those at AL 4.

We chose the measure from the model's distributions of failed L = 2 decodes (``make
energy-distributions``). The best metric at the first failing check is lower on noise than on
failed codewords of the same size, and lowest on the small codes, so no threshold on it
escalates the failed codewords of N = 512 without escalating most noise. At N = 512 the
failing L = 2 decodes are captured late in the tree, within the first few CRC checks, so a
bound per leaf, information bit or CRC check moves too little to separate them.

We also compared the best metric relative to the channel LLR magnitude sum and the growth
since the last passing check, each at a bound that 40% of the noise-only candidates fall
under. No measure reaches most AL 4 failures. At that Es/N0 the correct path of an AL 4
codeword fits its LLRs barely better than the best path through noise does, and the paths
left after losing it fit worse. The measure relative to the channel LLR magnitude sum does
better than the growth at AL 1 and AL 8, but it needs a sum from rate recovery carried through
the job pipeline to the compare. The growth is formed inside the CRC unit from the metrics it
already takes, so we use it. The refusal of RNTI-only failures removes almost every other-RNTI
DCI. No all-saturated candidate reaches a saturated metric, because at N = 512 a decode adds
at most 127 per leaf.

The shares of failed L = 2 decodes that escalate on the derived thresholds (``make
energy-distributions``) are in the verification notes, Energy. All-saturated candidates
escalate less often than AL 16 noise, and almost no other-RNTI DCI escalates.

Implementation notes
--------------------

Synthesis
~~~~~~~~~

``make synth`` runs the synthesis step of the OpenROAD flow on ``SYN_TOP`` at the size that
``SYN_PARAMS`` gives. A unit is synthesized through its wrapper (``atl_regs_syn`` and so on)
and mapped flat, except for ``atl_load_reg``, the head register of the status FIFO. It is kept
as a module of its own, because ABC maps without input arrival times and would otherwise fold
the late ``stat_pop`` load enable into the read select in front of the register. ``atl_top``
is mapped module by module, because the final ABC pass does not get through the flat netlist
of the whole block within an hour. ABC maps without a delay target (see the project overview,
Known issues). ``make synth-report`` times the netlist with OpenSTA at the slow corner
under the same SDC and prints the cells, flops, macros, area and worst path of every unit.
With ``SYN_HIER=1`` a unit wrapper is mapped with every module kept, in a work folder of its
own, and the report adds the cells, flops and area of each module instance.

The report times data pins only, so the paths from ``rst_n`` into the units are not in it.
They are timed in the layouts, once the reset is buffered.

At full size (``make gate-synth GATE_SYN_CORES=2``, then ``make synth-report
SYN_PARAMS="L_MAX=8 N_MAX=512"``) the block mapped on ``d0b20b2`` to 756,483 cells with 90,342
flops, 24 clock gates and 10 macros in 108,278 um2, in 39 minutes on two cores. Every path met
575 MHz at the slow corner before placement, with the port drive and load. The worst slack was
+331.8 ps, inside the scheduler, and the worst per unit were:

.. list-table::
   :header-rows: 1

   * - Endpoints in
     - Worst slack (ps)
   * - scheduler
     - 331.8
   * - result writer
     - 368.2
   * - SC controller
     - 396.6
   * - partial sums
     - 426.5
   * - rate recovery
     - 435.5
   * - registers
     - 446.9
   * - CRC unit
     - 487.8
   * - path manager
     - 624.8
   * - block outputs
     - 650.7
   * - LLR store
     - 654.6
   * - construction
     - 672.8
   * - clock-gate enables
     - 681.2 or more
   * - power unit
     - 760.4

Port budgets
~~~~~~~~~~~~

Each unit is laid out alone, so ``syn/constraint.sdc`` gives every port of the block and of
each unit wrapper a minimum and a maximum delay. A maximum delay is the share of the 1,739 ps
period spent outside the unit, and the shares compose across units:

- A port that meets a flop in the unit on the other side, with no gate between, takes 10%. A
  hold mux or reset gate in front of a single flop counts as part of the flop, because ASAP7
  has neither enable nor synchronous-reset flops. An enable that fans out to a register bank
  does not.
- A net between two units with logic at both ends takes 50% at each end.
- Twenty-nine nets are split unevenly, each listed in the SDC with its reason. The sender's
  output takes its share and every receiver's input the rest of the period, so the two ends
  of a net add up to the period. The end that gives up time has a few gates or a wire behind
  its port.
- A port of the block (APB, stream, AXI, interrupt, Q-channel and reset) takes 40%, because
  it faces the SoC interconnect. The Q-channel request is asynchronous and is a false path,
  and so are the paths from ``psel`` and ``s_axis_tvalid`` to ``qactive``, which the power
  controller synchronizes.

The power unit's ports take the budgets of the nets they meet:

- The escalation fields and thresholds and the policy bit come from registers and take the
  flop share. The ports of the block that reach the unit (``rst_n``, ``qreq_n``,
  ``s_axis_tvalid``, ``psel`` and the three Q-channel outputs) take the top share.
- The SC controller's live set and busy flag leave it at 35% of the period. The path enables
  take 45% outside the power unit, so they reach the SC controller at 55% and leave it toward
  the partial sums at 75%. The power unit has 20% of the period from the live set and 15% from
  the reset port, and the wire through the SC controller 20%.
- The busy flags of the result writer, construction and rate recovery reach the power unit as
  further receivers of their splits.
- The six clock enables drive the clock gates of ``atl_top``, which lie outside every run,
  and take 15% of the period outside the unit. That covers the wire, the gate's setup and the
  insertion delay of the gated tree below the gate, by which the gate's clock runs ahead of
  the unit's registers. The enables keep the skew allowance in their minimum delay (see Clock
  model), so the unit needs the rest of the period for the hold buffers behind the busy flags
  that it joins.

Every minimum input delay is 2% of the period, the fast-corner clock to output of the driving
flop, less the skew allowance below.

Every data input of a unit run and of the block is driven by a ``BUFx2`` (the platform's own
driver for mapping), and every output carries 9.7 fF, two flop D pins and 50 um of signal wire
at the platform's wire capacitance. Both apply to the maximum delays only. The minimum input
delay already counts the driving flop's fast clock to output, and an ideal driver and an
unloaded output give the earliest arrivals, so the hold checks keep their harder case.

No output of the block has a path from an input of the block, apart from the two asynchronous
paths from ``psel`` and ``s_axis_tvalid`` to ``qactive``, and ``make elab`` fails on any other.
Such a path would take 40% of the period and the allowance at each end, which leaves 178 ps
inside the unit for setup, while its hold at the block boundary needs about 135 ps of delay at
the fast corner. Every other output therefore comes from flops (see Clocking and reset).

Clock model
~~~~~~~~~~~

Every port delay is referred to the clock arrival at one register clock pin of the unit's own
tree, the reference register (``set_input_delay`` and ``set_output_delay`` with
``-reference_pin``). OpenSTA evaluates that arrival at each corner. The pin stands for a flop
of the neighbouring unit on the assembled block's one balanced clock tree. This is a change
in the model of the launching and capturing clock and not an easing, because every share
still counts from the clock edge at that pin.

The reference register is the first flop by instance name of those that capture a data input
other than ``rst_n`` and ``qreq_n`` with no register between. Synthesis gives these names and
resizing keeps them, and ``write_sdc`` carries the chosen pin into every later stage. The SRAM
and register-file macros are skipped, because their clock pins do not stand for a flop. The
constraint file prints the chosen pin when it is read.

Every port delay carries a skew allowance of 60 ps in the direction that makes its check
harder. Maximum input and output delays are 60 ps later, and minimum input delays 60 ps
earlier. The allowance is a requirement on integration. The assembled block's clock tree must
hold the skew to 60 ps, at both corners, between every register of a unit and the reference
register of each unit it exchanges data with.

Hold of a net between two laid-out units is checked once, at the receiving unit's input,
which launches 60 ps early with only the 2% clock to output. An output to another laid-out
unit therefore gets a minimum output delay of the clock uncertainty less 2% of the period,
which asks only for the clock to output that the receiver assumes. Outputs of the block keep
the allowance, and so do the power unit's clock enables, whose clock gates sit in ``atl_top``
outside every run. Outputs to the power unit keep it too, so their hold is checked at both
ends. A path from an input straight to an output
toward another laid-out unit is not hold checked in the unit run, because both ends refer to
one pin and the receiver's check covers the whole net.

The core clock has no latency. Before clock tree synthesis OpenSTA gives a port referred to a
pin its source latency and the capturing flop the ideal network latency, so a latency set on
the clock would reach only the ports and make the early stages optimistic. For an output delay
OpenSTA reads the reference arrival in the data path's own early or late analysis, which is a
few picoseconds optimistic against a strict early-late split. No timing derate is set in the
unit runs.

The clock uncertainty stays at 50 ps and the hold repair margin (``HOLD_SLACK_MARGIN``) at
20 ps. Timing repair in clock tree synthesis and before global routing may insert as many
buffers as the unit has instances (``syn/hold_repair.tcl``), where the flow stops at 20%. The
limit only stops a run, so a run whose hold buffers stay under 20% comes out the same either
way. In the first table of Layout runs the hold buffers of the LLR store, scheduler, result
writer, register and tile deinterleaver runs are more than 20% of their cells, and those of
every other run less.

Layout plan
~~~~~~~~~~~

Every unit over 40,000 cells has elaboration parameters for a reduced size. ``make pnr`` lays
out each run of the layout plan (``syn/pnr_plan.txt``) one after the other from one
``syn/config.mk`` and one ``syn/constraint.sdc``, and ``make pnr-unit`` runs one of them.
``scripts/pnr_report.py`` prints the cells, macros, area, routed nets, router DRC violations,
the worst setup and hold slack and the clock insertion delay at WC and BC, the run time and
the peak memory, and fails the run on any miss. Each slack is the smallest of three figures:
the corner timed alone, both corners timed in one session as the flow does, and the worst
path that the flow's final report gives for that corner, if any.

The rate recovery does not fit one run at any N_MAX (see Rate recovery), because its tile
deinterleaver does not shrink with N_MAX. We therefore lay it out as two runs.
``atl_rrec_tile_syn`` holds ``atl_rrec_tile`` at full size, and ``atl_rrec_core_syn`` holds
``atl_rrec_core``, which is the rest of the unit (job control, gather, magnitude sum and fill
stage with the channel memory), at N_MAX = 64. ``atl_rrec`` only wires the two together.
The nets between them are budgeted like any other nets between units (see Port budgets), and
the tile takes the cancel and the store read data and valid straight from the ports of
``atl_rrec``. Synthesized flat before placement on ``ea1383c`` (``make synth synth-report
SYN_TOP=...``), where the tile's read request and address still left it through gates, the
two runs were:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Area (um2)
     - Worst slack, slow corner (ps)
   * - ``atl_rrec_tile_syn``
     - 31,558
     - 4,522
     - 4,240.4
     - +217.7 (``read_addr`` port)
   * - ``atl_rrec_core_syn`` ``N_MAX=64``
     - 31,028
     - 3,458
     - 4,129.2
     - +84.4 (``rrec_busy`` port)

The power unit is laid out whole in ``atl_pwr_syn``. The run also holds the two gates of
``atl_top`` that form its inputs ``slot_pending``, the OR of the scheduler's slot context busy
flags, and ``drained``, the AND of the scheduler's drained flag, the result writer's idle flag
and the inverted busy flags of rate recovery and construction. The six clock gates that its
enables drive stay in ``atl_top``.

The reduced runs leave out what only the full size has:

- the L = 8 crossbar and six of the eight datapaths of ``atl_sc`` (the run has two, at
  N = 128),
- six of the eight path states of ``atl_crc``,
- half the paths and half the partial-sum store of ``atl_psum``,
- the channel entries of ``atl_rrec_core`` above N = 64 with their adders, which are 448 of
  the 512 entries of each half, and with them 28 of the 32 read groups of each half in the
  group select of both read ports, 14 of the 16 window blocks of the fill, and the entry
  selects of the three code sizes from N = 128 to 512,
- 48 of the 64 candidate entries of ``atl_sched``.

The tile deinterleaver of the rate recovery is laid out at full size. These parts, the clock
gates and the remaining wiring of ``atl_top`` are timed only in the full-size run, before
placement.

Layout runs
~~~~~~~~~~~

The tables give the figures that ``make pnr-unit SYN_TOP=... SYN_PARAMS=...`` printed for
each run of the layout plan. A run stands for its unit while the RTL it elaborates, the flow
settings that ``syn/config.mk`` gives it and the SDC that the flow wrote for it after
synthesis are unchanged, so the commit and the SDC hash of each run are given. The
scheduler's core utilization of 40% and pin spacing are set for that run alone, so the other
runs keep the settings they were made with. Slacks are in picoseconds with extracted
parasitics. The report script keeps the smallest of three slack figures and counts the hold
buffers in the final netlist, because the resizer's closing count gives only its last pass.

Only the first table is under the present SDC with the port drive and load (see Port
budgets), so only its runs can sign off a unit. A failed run stays in its table with the
commit it ran on.

- The path, LLR store, partial-sum, result writer, register, CRC unit, tile deinterleaver, SC
  controller and construction runs pass, and the RTL of each is this tree's for its unit.
- The register run of ``c89489b`` fails WC setup by 20.4 ps from ``rst_n`` through its buffer
  tree into a slot context. The slot contexts, the next-slot registers and the start counters
  take their reset from registered copies of ``rst_n`` (see Clocking and reset).
- The result writer run of ``d1aa863`` fails WC setup by 11.3 ps from ``stat_pop`` through the
  full status FIFO's write enable into its words. The FIFO's spare slot keeps the pop off the
  write enables, and its head register drives ``stat_data`` (see Units).
- The CRC unit run of ``7f55dd5`` fails WC setup by 16.8 ps, from the input ``ctl_commit``
  through its buffer tree into the rank and window load enables. The commit is kept off those
  enables from ``67b12be`` on.
- The rate recovery core run (``4bcff16``) routes every net with no violation and meets WC
  setup at +4.2 ps, but fails BC hold by 11.6 ps from the input ``tile_addr`` into the store
  address register. That input has 20% of the period inside the core under the split of
  ``read_addr``, and its minimum delay is the flop share less the skew allowance, so the hold
  buffers it needs do not fit in its setup budget at WC. A fix needs a register at the tile
  end or a split moved toward the core, which changes the tile deinterleaver's RTL or run.
- The SC controller run of ``b9ce5e7`` passes. The child of a direct operation comes from
  node flags stored with the node word, so the commit strobe ``ps_commit`` does not start at
  the construction read data (``cons_node_data``), which held the run of ``adcbd72`` 14.2 ps
  short of WC setup at global routing.
- The scheduler run (``87856f4``) routes every net with no violation and meets WC setup at
  +11.4 ps, but fails BC hold by 3.2 ps from a descriptor field of the beat register
  (``entry_data[23]``) through the write gate into the candidate macro's write data (review
  row T18). Hold repair meets its margin there at global routing, and detailed routing takes
  more than the margin. In that run the macro's clock arrives within a picosecond of the entry
  flops', and the macro's Liberty view asks for 50 ps of hold. Writing the macro from a copy
  of the beat register (``69c359f``) fails the same pins by 7.8 ps, so the scheduler keeps the
  RTL of ``87856f4``.
- The construction run of ``bffe420`` fails BC hold by 9.6 ps on the output ``cons_busy``,
  which the state flops drove through two gates to the power unit. That output keeps the skew
  allowance in its minimum delay, and its 0.75 split leaves a quarter of the period for the
  gates and their hold buffers at WC. ``cons_busy`` comes from its own flop from ``5775819``
  on, and the run on it passes.

.. list-table::
   :header-rows: 1

   * - Run
     - Reference register
     - Cells, nets, DRC
     - WC setup, hold
     - BC setup, hold
     - Hold buffers
     - Time, memory
     - Commit, SDC
     - Result
   * - ``atl_cons_syn``
     - ``u_cons.age[0][0]$_SDFFCE_PN0P_/CLK``
     - 30,288, 30,371, 0
     - 19.5, 83.1
     - 197.2, 0.5
     - 3,891
     - 0.92 h, 9.5 GB
     - ``5775819``, ``9695d3b84d15``
     - pass
   * - ``atl_sc_syn`` ``L_MAX=2 N_MAX=128``
     - ``u_sc.abort_q$_SDFF_PN0_/CLK``
     - 45,925, 46,450, 0
     - 10.5, 80.3
     - 117.1, 8.6
     - 7,011
     - 1.32 h, 12.7 GB
     - ``b9ce5e7``, ``2dca2429d54e``
     - pass
   * - ``atl_psum_syn`` ``L_MAX=4 N_MAX=256``
     - ``u_psum.g_path[0].store_high_q[100]$_DFFE_PP_/CLK``
     - 12,108, 12,139, 0
     - 7.8, 89.9
     - 177.2, 11.5
     - 1,535
     - 0.53 h, 4.2 GB
     - ``d1aa863``, ``de50036f27d4``
     - pass
   * - ``atl_path_syn`` ``L_MAX=8``
     - ``u_path.child_pm_q[0]$_DFFE_PP_/CLK``
     - 14,989, 15,049, 0
     - 102.3, 84.3
     - 452.3, 17.5
     - 1,074
     - 1.25 h, 5.5 GB
     - ``7f55dd5``, ``948a4a3b734f``
     - pass
   * - ``atl_llrbuf_syn``
     - ``u_llrbuf.assembly[0]$_DFFE_PP_/CLK``
     - 11,276, 12,037, 0
     - 98.2, 82.3
     - 416.9, 8.5
     - 3,828
     - 1.67 h, 6.7 GB
     - ``7f55dd5``, ``780a688c26e1``
     - pass
   * - ``atl_sched_syn`` ``CAND_MAX=16``
     - ``_64061_/CLK``
     - 55,289, 56,966, 0
     - 11.4, 78.8
     - 146.5, -3.2
     - 16,658
     - 1.12 h, 15.2 GB
     - ``87856f4``, ``c369ff8ac078``
     - fail, BC hold, descriptor field into the candidate macro write data (review row T18)
   * - ``atl_cons_syn``
     - ``u_cons.age[0][0]$_SDFFCE_PN0P_/CLK``
     - 30,719, 30,800, 0
     - 27.8, 77.6
     - 185.9, -9.6
     - 4,162
     - 1.16 h, 9.2 GB
     - ``bffe420``, ``9695d3b84d15``
     - fail, BC hold, ``cons_busy`` to the power unit
   * - ``atl_rrec_core_syn`` ``N_MAX=64``
     - ``u_core.geometry[0]$_SDFFCE_PP0P_/CLK``
     - 36,322, 37,014, 0
     - 4.2, 66.1
     - 132.3, -11.6
     - 5,624
     - 1.34 h, 10.3 GB
     - ``4bcff16``, ``59ec19386d22``
     - fail, BC hold, ``tile_addr`` into the store address register
   * - ``atl_sched_syn`` ``CAND_MAX=16``
     - ``_64733_/CLK``
     - 54,674, 56,345, 0
     - 23.3, 62.0
     - 151.7, -7.8
     - 15,726
     - 1.09 h, 15.0 GB
     - ``69c359f``, ``2e85e920a287``
     - fail, BC hold, write data copy into the candidate macro, copy removed again
   * - ``atl_crc_syn`` ``L_MAX=2``
     - ``u_crc.check_metric_q[0]$_SDFFE_PP0P_/CLK``
     - 28,162, 28,428, 0
     - -16.8, 81.7
     - 195.9, 16.1
     - 2,755
     - 2.11 h, 9.1 GB
     - ``7f55dd5``, ``97d991b1b640``
     - fail, WC setup, commit into the rank and window enables
   * - ``atl_out_syn``
     - ``_32796_/CLK``
     - 30,209, 30,322, 0
     - 19.4, 93.8
     - 183.4, 17.3
     - 10,392
     - 1.63 h, 8.2 GB
     - ``3be95a9``, ``f0e2f82fe999``
     - pass
   * - ``atl_regs_syn``
     - ``u_regs.apb.prdata[0]$_SDFFE_PN0P_/CLK``
     - 15,426, 15,422, 0
     - 9.4, 83.3
     - 107.3, 12.9
     - 3,479
     - 1.02 h, 4.9 GB
     - ``87856f4``, ``56bab631f86d``
     - pass
   * - ``atl_rrec_tile_syn``
     - ``u_tile.band[0]$_SDFFE_PP0P_/CLK``
     - 38,871, 38,793, 0
     - 129.6, 83.9
     - 462.4, 14.8
     - 9,708
     - 1.24 h, 10.8 GB
     - ``462da83``, ``5849da1207d9``
     - pass
   * - ``atl_crc_syn`` ``L_MAX=2``
     - ``u_crc.check_metric_q[0]$_SDFFE_PP0P_/CLK``
     - 27,820, 28,079, 0
     - 2.8, 72.8
     - 209.0, 10.9
     - 2,817
     - 2.48 h, 9.3 GB
     - ``67b12be``, ``97d991b1b640``
     - pass
   * - ``atl_out_syn``
     - ``_34738_/CLK``
     - 31,095, 31,204, 0
     - -11.3, 92.7
     - 174.5, 12.7
     - 10,320
     - 1.21 h, 7.7 GB
     - ``d1aa863``, ``e3efaedb7580``
     - fail, WC setup, before the spare slot and head register of the status FIFO
   * - ``atl_regs_syn``
     - ``u_regs.apb.prdata[0]$_SDFFE_PN0P_/CLK``
     - 15,417, 15,405, 0
     - -20.4, 79.3
     - 96.1, 15.5
     - 3,200
     - 1.20 h, 4.9 GB
     - ``c89489b``, ``c6c972cfa95e``
     - fail, WC setup, on the reset tree, before the registered resets

The table below holds the runs on the UCI RTL under the earlier SDC.

- The SC controller run of ``cc174b9`` passes.
- The scheduler run of ``cc174b9`` fails BC hold by 4.5 ps on the path of review row T18, from
  a fetched entry register through the write-enable gate into the candidate macro's write
  data.
- The register run of ``c326489`` fails WC setup by 2.7 ps, from ``paddr[4]`` through the
  address decode, the read select and two hold buffers into ``prdata[12]``. The read select
  is one AND-OR of every readable word under a compare of ``paddr`` with the word's constant
  address, with no range compare and no adder, and the checker asserts that ``prdata`` holds
  the word that the address decode names. That select took the path from +347.6 to +461.2 ps
  before placement (``make synth synth-report SYN_TOP=atl_regs_syn``).

.. list-table::
   :header-rows: 1

   * - Run
     - Reference register
     - Cells, nets, DRC
     - WC setup, hold
     - BC setup, hold
     - Hold buffers
     - Time, memory
     - Commit, SDC
     - Result
   * - ``atl_sc_syn`` ``L_MAX=2 N_MAX=128``
     - ``u_sc.abort_q$_SDFF_PN0_/CLK``
     - 44,670, 45,195, 0
     - 5.0, 87.3
     - 120.2, 7.1
     - 6,316
     - 1.45 h, 12.3 GB
     - ``cc174b9``, ``452779a4dbf2``
     - pass
   * - ``atl_sched_syn`` ``CAND_MAX=16``
     - ``_64327_/CLK``
     - 54,201, 55,879, 0
     - 12.4, 71.8
     - 148.9, -4.5
     - 15,488
     - 1.40 h, 14.8 GB
     - ``cc174b9``, ``6801f59c391b``
     - fail, BC hold (review row T18)
   * - ``atl_regs_syn``
     - ``u_regs.apb.prdata[0]$_SDFFE_PN0P_/CLK``
     - 15,220, 15,208, 0
     - -2.7, 83.7
     - 103.4, 16.7
     - 2,703
     - 0.57 h, 5.0 GB
     - ``c326489``, ``f0d10c65962e``
     - fail, WC setup, before the flat read select

The table below holds the runs on the release 1.1 RTL under the earlier SDC, and every run of
the release 1.1 layout plan passes on it. The ``atl_psum`` row was printed by the report
script of ``191a547`` from the results of the run on ``f87fad9``.

.. list-table::
   :header-rows: 1

   * - Run
     - Reference register
     - Cells, nets, DRC
     - WC setup, hold
     - BC setup, hold
     - Hold buffers
     - Time, memory
     - Commit, SDC
     - Result
   * - ``atl_path_syn`` ``L_MAX=8``
     - ``u_path.child_pm_q[0]$_DFFE_PP_/CLK``
     - 14,942, 15,002, 0
     - 140.9, 90.1
     - 487.1, 17.5
     - 1,010
     - 0.50 h, 5.6 GB
     - ``f87fad9``, ``8480256f77cf``
     - pass (review row T11 gives the earlier miss)
   * - ``atl_regs_syn``
     - ``u_regs.apb.prdata[0]$_SDFFE_PN0P_/CLK``
     - 14,442, 14,435, 0
     - 10.2, 81.7
     - 113.8, 17.1
     - 2,664
     - 0.45 h, 5.2 GB
     - ``05b02ad``, ``c8f0faa08aa4``
     - pass, with each counter's next value on a kept net (review row T19, and row T9 for the
       earlier miss)
   * - ``atl_out_syn``
     - ``_20050_/CLK``
     - 19,386, 19,576, 0
     - 4.2, 92.6
     - 190.4, 18.3
     - 7,202
     - 0.49 h, 5.2 GB
     - ``f62385f``, ``c8745390b46f``
     - pass, second attempt with the PBCH payload recovery and the first with each write data
       beat registered before the port (the first failed WC setup by 1.6 ps through the beat
       select)
   * - ``atl_llrbuf_syn``
     - ``u_llrbuf.assembly[0]$_DFFE_PP_/CLK``
     - 11,258, 12,014, 0
     - 129.2, 79.5
     - 418.1, 8.0
     - 3,802
     - 0.49 h, 7.2 GB
     - ``05b02ad``, ``2d417e07b451``
     - pass, with the hold buffer limit of ``syn/hold_repair.tcl``
   * - ``atl_cons_syn``
     - ``u_cons.age[0][0]$_SDFFCE_PN0P_/CLK``
     - 22,160, 22,272, 0
     - 15.3, 88.8
     - 176.2, 14.5
     - 3,918
     - 0.53 h, 7.3 GB
     - ``f87fad9``, ``b352a9eb8dbe``
     - pass
   * - ``atl_rrec_syn`` ``N_MAX=128``
     - ``u_rrec.geometry[0]$_SDFFCE_PP0P_/CLK``
     - 43,305, 43,840, 0
     - 24.8, 79.7
     - 182.3, 13.4
     - 7,022
     - 0.96 h, 11.7 GB
     - ``f62385f``, ``e098dbbea8cc``
     - pass, with the PBCH gather and descrambling
   * - ``atl_sched_syn`` ``CAND_MAX=16``
     - ``_47704_/CLK``
     - 42,773, 44,417, 0
     - 11.3, 86.1
     - 149.6, 0.4
     - 13,297
     - 0.86 h, 11.9 GB
     - ``191a547``, ``46a8889e6299``
     - pass, fifth attempt, with the pins three tracks apart and the candidate macro's write
       data gated by its write enable (review row T18)
   * - ``atl_crc_syn`` ``L_MAX=2``
     - ``u_crc.check_metric_q[0]$_SDFFE_PP0P_/CLK``
     - 27,396, 27,626, 0
     - 8.1, 81.1
     - 215.2, 12.4
     - 2,801
     - 0.82 h, 9.1 GB
     - ``3c736c3``, ``2173b77fea3d``
     - pass, with the PBCH CRC rule (review row T14 gives the earlier miss)
   * - ``atl_psum_syn`` ``L_MAX=4 N_MAX=256``
     - ``u_psum.g_path[0].store_high_q[100]$_DFFE_PP_/CLK``
     - 12,085, 12,117, 0
     - 7.9, 90.3
     - 184.9, 11.3
     - 1,569
     - 0.37 h, 4.7 GB
     - ``f87fad9``, ``55c9f16673fc``
     - pass, with ``ps_commit`` at 57% of the period outside the partial sums (review row T16) and the stages below a fast node cleared in reset (review row T17)
   * - ``atl_sc_syn`` ``L_MAX=2 N_MAX=128``
     - ``u_sc.abort_q$_SDFF_PN0_/CLK``
     - 43,899, 44,411, 0
     - 13.7, 79.3
     - 115.0, 13.6
     - 6,531
     - 1.35 h, 12.1 GB
     - ``f62385f``, ``f64633bb63da``
     - pass, with the PBCH ports of the wrapper
