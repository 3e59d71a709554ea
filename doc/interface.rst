Antlia-SCL interface specification
==================================

Antlia-SCL decodes the PDCCH candidates of a slot with CRC-aided successive-cancellation
list decoding and writes one result record per candidate. Software loads the LLRs of the
slot's CCEs over an AXI4-Stream port, programs the slot through APB registers, places a
table of candidate descriptors in memory and writes ``SLOT_START``. The block fetches the
descriptors, decodes every candidate and writes the records back over AXI. A slot can also
carry up to two PBCH jobs, programmed in registers, which decode the PBCH of an SS/PBCH block
from the same LLR store (see PBCH jobs), and up to sixteen UCI jobs from a UCI table in
memory, which decode uplink control information (see UCI jobs).

This document gives everything that is seen at the ports. A testbench and a reference
model can be written from it alone.

Ports
-----

The block has one clock and one synchronous, active-low reset. Every port except
``qreq_n`` is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - LLR stream handshake
   * - ``s_axis_tdata``
     - in
     - 128
     - Sixteen LLRs
   * - ``s_axis_tkeep``
     - in
     - 16
     - Byte keep
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a CCE
   * - ``s_axis_tuser``
     - in
     - 8
     - ``{half, store CCE}``
   * - ``m_axi_aw*``
     - out/in
     - 
     - Write address: ``awvalid``, ``awready``, ``awid[3:0]``, ``awaddr[39:0]``, ``awlen[7:0]``,
       ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``
   * - ``m_axi_w*``
     - out/in
     - 
     - Write data: ``wvalid``, ``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - Write response: ``bvalid``, ``bready``, ``bid[3:0]``, ``bresp[1:0]``
   * - ``m_axi_ar*``
     - out/in
     - 
     - Read address: ``arvalid``, ``arready``, ``arid[3:0]``, ``araddr[39:0]``, ``arlen[7:0]``,
       ``arsize[2:0]``, ``arburst[1:0]``, ``arcache[3:0]``, ``arprot[2:0]``
   * - ``m_axi_r*``
     - in/out
     - 
     - Read data: ``rvalid``, ``rready``, ``rid[3:0]``, ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``qreq_n``
     - in
     - 1
     - Q-channel request, asynchronous
   * - ``qaccept_n``, ``qdeny``
     - out
     - 1
     - Q-channel response
   * - ``qactive``
     - out
     - 1
     - Q-channel activity, raised by ``psel`` and ``s_axis_tvalid`` without a clock edge

Every AXI transaction uses ID 0, ``awsize``/``arsize`` 4 (16 bytes), ``INCR`` bursts,
``cache`` ``4'b0011`` and ``prot`` ``3'b000``. Write strobes are all ones. An error response
is ``SLVERR`` or ``DECERR`` (``resp[1]`` set). ``EXOKAY`` is taken as ``OKAY``.

The top module ``atl_top`` has two elaboration parameters, ``L_MAX`` (largest list size) and
``N_MAX`` (largest mother code length). The block is delivered at ``L_MAX`` = 8 and
``N_MAX`` = 512, and everything in this document assumes those values. Smaller values exist
only to lay out and test parts of the design at a reduced size, and such a build does not
decode every candidate this document allows.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. Reset starts at the first rising edge that
samples ``rst_n`` low and ends at the first rising edge that samples it high. No output of the
block has a path from ``rst_n``, and only ``qactive`` has a path from other inputs (``psel``
and ``s_axis_tvalid``, see Q-channel). Every other output is a flop or a function of flops
alone, and the flops behind the control outputs have a synchronous reset. An output
therefore keeps its previous value until reset starts (after power-up that value is unknown),
and from then until reset ends it holds the value below, also in a cycle in which ``rst_n`` is
already high but not yet sampled.

.. list-table::
   :header-rows: 1

   * - Port
     - From the edge that starts reset until it ends
   * - ``pready``, ``pslverr``, ``irq``, ``s_axis_tready``, ``arvalid``, ``rready``,
       ``awvalid``, ``wvalid``, ``wlast``, ``bready``, ``qaccept_n``, ``qdeny``
     - Low
   * - ``qactive``
     - High only while ``psel`` or ``s_axis_tvalid`` is high
   * - ``prdata``, ``araddr``, ``arlen``
     - Zero
   * - ``awaddr``, ``wdata``
     - Not reset
   * - ``awid``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``wstrb``,
       ``arid``, ``arsize``, ``arburst``, ``arcache``, ``arprot``
     - Constant at all times

The AXI address and data fields and ``wlast`` have a meaning only while their valid is high,
and ``prdata`` and ``pslverr`` only in an access phase with ``pready`` high.

No port accepts a transfer while the logic behind it is in reset, because every ready is low
from the edge that starts reset until the edge that ends it. A handshake that completes at the
edge that starts reset (an APB access phase with ``pready`` high, a stream beat, a read beat,
a write response or an address or data beat taken by the subordinate) is lost, because reset
wins over every other event at that edge. The AXI subordinate is reset with the block, so it
drops the same transfers. No transfer is started in reset.

Reset is the Q-channel device reset, so the block leaves it in Q_STOPPED. The state then
follows ``qreq_n`` through the two-flop synchronizer, which reads as a request in reset:

- With ``qreq_n`` high at the edge that ends reset, ``qaccept_n``, ``pready`` and
  ``s_axis_tready`` stay low in the cycle that starts at that edge and in the next, and rise
  at the second edge after it (Q_EXIT, then Q_RUN).
- With ``qreq_n`` low, the block stays in Q_STOPPED with no drain, and those outputs stay low
  until ``qreq_n`` rises (see Q-channel).

An APB access presented in the first cycle after reset therefore waits with ``pready`` low and
is performed once the block runs, and a stream beat waits likewise. ``rready`` is high from the
cycle that starts at the edge that ends reset. ``arvalid``, ``awvalid``, ``wvalid``, ``bready``,
``qdeny`` and ``irq`` are still low in that cycle, because nothing can be pending yet.

Reset clears every register to the value in the register map, both slot contexts, both LLR
store written maps, the stream beats held for a sealed half, the status FIFO, the
construction cache and every counter. A reset during traffic abandons every slot and every
AXI transaction, so the AXI subordinate must be reset with the block. A packet cut by the
reset is dropped. If the stream source is not reset with the block, the beats of that packet
that follow reset form a packet of their own, whose ``tlast`` comes early, so
``CNT_STREAM_ERR`` counts it. There is one clock domain, so there is no partial reset.

LLR stream
----------

One packet carries one CCE of one LLR store half. It has seven beats of sixteen signed 8-bit
LLRs, LLR ``i`` of a beat in ``tdata[8i+7:8i]``. Beats 0 to 5 carry sixteen LLRs with
``tkeep = 16'hffff``, and beat 6 carries twelve with ``tkeep = 16'h0fff`` and ``tlast`` high.
``tuser[6:0]`` is the store CCE and ``tuser[7]`` the half. A positive LLR favours bit 0.

The 108 LLRs of a packet are the CCE's six REGs, eighteen LLRs per REG. Word ``w`` (0 to 5) of
the CCE with CORESET index ``j`` is REG ``(w mod B)`` of REG bundle ``f(6j/B + floor(w/B))``,
where ``B`` is the bundle size and ``f`` the CCE-to-REG mapping of 3GPP TS 38.211 section
7.3.2.2. The eighteen LLRs of a REG are its nine data resource elements in increasing
subcarrier order, two LLRs each (the bits ``b(2i)`` and ``b(2i+1)`` of the QPSK symbol).
The store CCE of CORESET CCE ``j`` is the CORESET's store base plus ``j``.

For example, a one-symbol CORESET of 48 REGs with ``B = 2``, ``R = 2`` and shift 0 has
``f(0) = 0``, ``f(1) = 12`` and ``f(2) = 1``. CCE 0 is sent as REGs 0, 1, 24, 25, 2 and 3.

A PBCH uses eight consecutive store CCEs of a half, and a UCI job ``ceil(E / 108)`` of them
(see UCI jobs). The PBCH's 864 LLRs are in the bit order of
3GPP TS 38.211 section 7.4.3.1.3 (the 432 QPSK symbols on the data resource elements of the
SS/PBCH block's symbols 1 to 3, subcarrier first, two LLRs per symbol). LLR ``108m + t`` of a
PBCH or UCI job is sent at position ``t`` of packet ``m``, to store CCE ``first + m``, where
``first`` is the job's first store CCE and position ``t`` is LLR ``t mod 18`` of word
``floor(t / 18)``. A UCI job has LLRs 0 to ``E - 1``, and the rest of its last packet is
ignored. The packets are ordinary packets in every other respect.

Each LLR is saturated to 6 bits (symmetric, -31 to +31) and stored. ``s_axis_tready`` comes
from flops and never depends on the beat presented. A steady stream to a filling half is
taken at one beat per cycle. The block holds up to two beats that it cannot store yet, so a
beat for a sealed half and the beat after it are taken and held, and later beats wait with
``s_axis_tready`` low, whatever half they name. The held beats are stored in order once the
half is released. A CCE may be written again while its half fills, and the last packet wins.

A packet belongs to one fill of its half, whole. A packet whose last beat is taken at or
before the edge that completes the ``SLOT_START`` write sealing its half belongs to the slot
started. One whose last beat is taken two or more cycles after that edge is stored after the
half is released, in its next fill, and the slot sees none of it. A last beat taken one
cycle after the edge may go either way.

A packet is malformed when ``tlast`` comes on a beat other than beat 6, ``tlast`` is missing on
beat 6, ``tkeep`` differs from the value above, or ``tuser`` changes inside the packet. A
malformed packet is dropped whole, its CCE is left as it was, ``CNT_STREAM_ERR`` counts it and
the ``STREAM_ERR`` cause is raised. When ``tlast`` is missing, the packet ends after beat 6
and the next beat starts a new packet. When ``tlast`` comes early, the packet ends with that
beat. When ``tuser`` changes, the packet still ends on its ``tlast``.

Slots
-----

Software writes the next-slot registers and then ``SLOT_START``. An accepted start copies
the next-slot registers into a free slot context, seals the named LLR half and increments the
slot sequence number, which is carried into every record and status word of the slot. The
next-slot registers may be rewritten at once, and the change reaches only later slots. An
RNTI written while a slot decodes therefore never affects that slot. A slot is pending from
its accepted start until it ends.

A start is refused in the following cases, checked in this order:

1. The named half is sealed. ``CNT_HALF_REFUSED`` counts it and ``HALF_REFUSED`` is raised.
2. Both slot contexts are busy. ``CNT_START_REFUSED`` counts it and ``TABLE_OVERRUN`` is raised.

A refused start changes nothing else. Each busy context holds its own sealed half, so with
both contexts busy every start names a sealed half and is refused by the first rule. The
second rule and its counter guard the context state and are not reached through the
registers. A table count over 64 is accepted as 64,
``CNT_TABLE_OVERRUN`` counts it and ``TABLE_OVERRUN`` is raised.

The block fetches the slot's descriptors from the table address, 16 bytes each, in ``INCR``
bursts of at most 16 beats that never cross a 4 KB boundary, with at most two read bursts
outstanding on the port, over both tables and both slots. Slots are processed in the order
they were started. Slots end in the order they were started. The slot ends when every
entry, every enabled PBCH job and every UCI job of the slot's count has its record written and
its write response received, and no preparation for the
slot is still reading its LLR half. Then the context and the half are released, the half's
written map is cleared and ``SLOT_DONE`` is raised. A slot with a table count of 0 fetches no descriptor. With
no PBCH job enabled and a UCI count of 0 it ends without any AXI traffic, and otherwise it
writes the PBCH and UCI records alone.

Descriptors
-----------

A descriptor is 16 bytes, one AXI beat, little endian. Entry ``i`` is at table address
``+ 16i``. The low four bits of the table address are taken as zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``coreset``
     - CORESET index
   * - 14:8
     - ``first_cce``
     - First CCE of the candidate inside the CORESET
   * - 18:16
     - ``al``
     - Aggregation level code, 0 to 4 for AL 1, 2, 4, 8 and 16
   * - 31:24
     - ``a``
     - Payload size A
   * - 62:32
     - ``c_init``
     - Scrambling initialization of 3GPP TS 38.211 section 7.3.2.3
   * - 71:64
     - ``rnti_mask``
     - RNTIs of the slot's table to check
   * - 75:72
     - ``ss``
     - Search space, selects the starting list size
   * - others
     - reserved
     - Ignored

An entry is ``INVALID`` and is not decoded when any of the following holds: ``al`` above 4,
``a`` outside 12 to 140, ``K = A + 24`` above ``E = 108 x AL``, ``rnti_mask`` zero,
``first_cce + AL`` above the CORESET's CCE count, or a CORESET geometry that 3GPP TS 38.211
section 7.3.2.2 does not allow. The geometry is invalid when the duration is outside 1 to 3,
the CCE count is zero or not a multiple of the duration, or the store range ends above CCE
128. The CCE count must be a multiple of the duration because a CORESET spans a multiple of
six resource blocks in every symbol. An interleaved CORESET is also invalid when ``R`` is not
2, 3 or 6, ``B`` is not 2 or 6 at duration 1 or not the duration or 6 at durations 2 and 3,
``6 x CCE count`` is not a multiple of ``B x R``, or the shift index is above 274. A
non-interleaved CORESET ignores its bundle size, ``R`` and shift fields.

The geometry is the slot's copy of ``NS_CORESET_GEOM``. The registers hold any value and
``SLOT_START`` does not check it, so an invalid geometry makes every entry of the slot that
names that CORESET ``INVALID`` and leaves the entries on the other CORESETs as they are.

An entry whose store CCEs are not all written in the slot's half is ``LLR_MISSING`` and is
not decoded. A descriptor beat returned with an error response makes its entry
``DESC_ERROR``.

PBCH jobs
---------

The two registers ``NS_PBCH_JOB[p]`` (p = 0 and 1) are next-slot registers. ``SLOT_START``
copies them, and ``NS_PBCH_FLOOR``, into the slot context with the others. An enabled PBCH job
decodes the PBCH code of 3GPP TS 38.212 section 7.1 from eight store CCEs of the slot's half,
starting at its first store CCE. Its record is written at result address ``+ 32 x (64 + p)``.
A disabled PBCH job has no record. PBCH jobs use no table entry, so the table keeps its 64
entries for PDCCH candidates, and the descriptor format is unchanged.

The code has ``A = 32``, ``K = 56``, ``E = 864`` and ``N = 512`` with repetition, which is the
code of a DCI with ``A = 32`` at AL 8 apart from the CRC (see CRC checks).

An enabled PBCH job is ``INVALID`` and is not decoded when its first store CCE is above 120,
so that its eight CCEs would run past CCE 127. It is ``LLR_MISSING`` and is not decoded when
any of its eight store CCEs is not written in the slot's half. These outcomes and ``BUDGET``
are decided in that order, as for a table entry. N_ID^cell is used as written,
also above 1007, and ``v`` takes every value from 0 to 7 whatever the ``L_max`` class.

The LLRs of a PBCH job go through the steps of the next section with these changes:

- Gather. ``r(i)`` for ``i = 108m + t`` is LLR ``t`` of store CCE ``first + m``, so the eight
  CCEs are read in store order, word by word.
- Descrambling. ``r(i)`` is negated wherever ``c(i + 864v) = 1``, where ``c`` is the Gold
  sequence of 3GPP TS 38.211 section 5.2.1 with ``c_init`` = N_ID^cell (section 7.3.3.1).
- Magnitude sum. The job's LLR magnitude sum is the sum of ``|r(i)|`` over the 864 stored
  LLRs, from 0 to 26,784. When it is below the slot's ``NS_PBCH_FLOOR``, the job is not
  decoded and reports ``NOT_FOUND``. All-zero LLRs would otherwise decode to the all-zero
  word, whose PBCH CRC is zero. The floor resets to 864, so all-zero input is never decoded.
  The outcome of a job below the floor is fixed once its rate recovery ends, so a budget
  that runs out after that point leaves it ``NOT_FOUND``.
- Rate recovery, code construction and decoding as for any job with ``K = 56`` and
  ``E = 864``.
- CRC checks by the PBCH rule, escalation as for a job at AL 8 (see the sections below).

A found PBCH job reports the payload before interleaving (see Results). The decoded bits
``d(0)`` to ``d(31)`` are the scrambled, interleaved payload ``a'`` of 3GPP TS 38.212 sections
7.1.1 and 7.1.2, and the block undoes both steps. With ``G`` the pattern of Table 7.1.1-1:

1. ``v' = 2 d(G(7)) + d(G(8))``, from the third and second LSBs of the SFN, which are not
   scrambled.
2. ``M = 29`` for the ``L_max`` class 4 or 8 and ``M = 26`` for class 64. The excluded
   positions are ``G(7)``, ``G(8)`` and ``G(10)``, and also ``G(11)``, ``G(12)`` and ``G(13)``
   for class 64. For ``i`` from 0 to 31, ``a(i) = d(i)`` at an excluded position, and
   otherwise ``a(i) = d(i) XOR c(j + v'M)``, where ``j`` counts the positions below ``i`` that
   are not excluded and ``c`` is the Gold sequence with ``c_init`` = N_ID^cell. At most
   ``c(0)`` to ``c(115)`` are used.
3. Payload bit ``i`` is ``a(G(J(i)))``. ``J`` numbers the SFN bits ``i`` = 1 to 6 and 24 to 27
   from 0 to 9 in that order, the half-frame bit ``i = 28`` as 10, ``i`` = 29 to 31 as 11 to
   13, and the other bits ``i`` = 0 and 7 to 23 from 14 to 31 in increasing order.

Payload bit ``i`` is therefore the ``i``-th bit of the 32-bit payload of section 7.1.1: the
24-bit BCCH-BCH message in bits 0 to 23, the four LSBs of the SFN (fourth LSB first) in bits
24 to 27, the half-frame bit in bit 28, and bits 29 to 31.

UCI jobs
--------

A UCI job decodes uplink control information coded with the polar code of 3GPP TS 38.212
sections 6.3.1.2 to 6.3.1.4, from the LLRs of one PUCCH or PUSCH occasion. Software writes one
descriptor per job into a UCI table in memory and programs its address and count in
``NS_UCI_ADDR_LO``, ``NS_UCI_ADDR_HI`` and ``NS_UCI_COUNT``, which ``SLOT_START`` copies into the
slot context with the other next-slot registers. A count above 16 is taken as 16,
``CNT_TABLE_OVERRUN`` counts the start and ``TABLE_OVERRUN`` is raised. A start whose table
count and UCI count are both truncated is counted once. The record of UCI job ``u`` (0 to 15) is
written at result address ``+ 32 x (66 + u)``. UCI jobs use no table entry, so the candidate
table and its descriptor format are unchanged.

The UCI table is read like the candidate table, 16 bytes per descriptor at UCI table address
``+ 16u``, in ``INCR`` bursts of at most 16 beats that never cross a 4 KB boundary, and it is
read before the candidate table of the same slot. The low four bits of the UCI table address
are taken as zero. A slot with a UCI count of 0 reads no UCI descriptor.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 6:0
     - ``first_cce``
     - First store CCE of the job in the slot's half
   * - 21:8
     - ``e``
     - Number of LLRs ``E``
   * - 31:24
     - ``a``
     - Payload size ``A``
   * - 33:32
     - ``lsize``
     - List size, 1, 2, 3 for L = 2, 4, 8; 0 means 8
   * - others
     - reserved
     - Ignored

The code of a job follows from ``A`` and ``E``:

- The CRC has ``L_CRC = 6`` bits for ``A`` up to 19 and ``L_CRC = 11`` bits from 20
  (3GPP TS 38.212 section 5.1, polynomials ``D^6 + D^5 + 1`` and
  ``D^11 + D^10 + D^9 + D^5 + 1``), and ``K = A + L_CRC``, 18 to 151.
- ``n_PC = 3`` parity-check (PC) bits for ``K`` up to 25 and none above (``K`` from 26 to 30
  cannot occur). With ``n_PC = 3``, ``n_wm = 1`` when ``E - K + 3 > 192`` and 0 otherwise.
- ``N = 2^n`` and the rate-matching mode follow the rule of Rate recovery with ``n_max = 10``.

A job is ``INVALID`` and is not decoded when any of the following holds: ``a`` outside 12 to
140, ``e`` above 8,192, ``e`` below ``K + n_PC``, ``N = 1024``, or
``first_cce + ceil(E / 108)`` above 128. ``N = 1024`` occurs exactly for ``K`` above 64 with
``E`` above 576, and such a code is outside the decoder's range. Below ``K + n_PC`` no
construction exists. A job is ``LLR_MISSING`` and is not decoded when any of its store CCEs
``first_cce`` to ``first_cce + ceil(E / 108) - 1`` is not written in the slot's half. A
descriptor beat returned with an error response makes its job ``DESC_ERROR``. These outcomes
and ``BUDGET`` are decided in the order ``DESC_ERROR``, ``INVALID``, ``LLR_MISSING``,
``BUDGET``, as for a table entry.

The LLRs of a UCI job arrive in the order of the channel interleaver's output and already
descrambled, placed in packets as the LLR stream section gives. The job's LLRs go through the
steps of the next section with these changes:

- Gather. ``r(i)`` for ``i = 108m + t`` is LLR ``t`` of store CCE ``first_cce + m``, for ``i``
  from 0 to ``E - 1``.
- No descrambling. ``s'(i) = r(i)``.
- Channel deinterleaving (3GPP TS 38.212 section 5.4.1.3). ``T`` is the smallest integer with
  ``T(T + 1)/2 >= E`` (128 at ``E = 8,192``). The cells of the triangle are ``(i, j)`` with
  ``0 <= i < T`` and ``0 <= j < T - i``, and cell ``(i, j)`` holds position
  ``q = iT - i(i - 1)/2 + j`` of the rate-matched sequence when ``q < E`` and is empty
  otherwise. Taking the cells column by column (``j`` from 0, and ``i`` from 0 within a
  column) and skipping the empty ones, ``r(k)`` belongs to the ``k``-th cell, and the
  deinterleaved sequence is ``s(q) = r(k)``.
- Magnitude sum. The job's LLR magnitude sum is the sum of ``|r(i)|`` over its ``E`` LLRs,
  from 0 to 253,952.
- Rate recovery with ``n_max = 10``, code construction with PC bits, decoding with PC leaves
  and CRC checks by the UCI rule (see the sections below).

Candidate processing
--------------------

Every valid candidate with all its CCEs written is decoded. Its LLRs go through the steps
below, which the reference model follows exactly.

Gather
~~~~~~

The candidate's REGs are the six REGs of each of its AL CCEs, found with the mapping above.
REG ``rho`` of the CORESET lies in resource block ``floor(rho / D)`` and symbol ``rho mod D``,
where ``D`` is the duration, because REGs are numbered time first. The candidate's REGs are
read in increasing symbol, and within a symbol in increasing resource block, which is the
order of 3GPP TS 38.211 section 7.3.2.5. Each contributes its eighteen LLRs in stored order.
This gives ``E = 108 x AL`` LLRs ``r(0)`` to ``r(E-1)``, each a 6-bit value.

For a non-interleaved CORESET ``f(x) = x`` and ``B = 6``. For an interleaved one,
``f(x) = (rC + c + n_shift) mod (6 x CCE count / B)`` with ``x = cR + r``, ``r`` from 0 to
``R - 1``, and ``C = 6 x CCE count / (B x R)``.

Descrambling
~~~~~~~~~~~~

The Gold sequence ``c(i)`` of 3GPP TS 38.211 section 5.2.1 with the descriptor's ``c_init``
negates ``r(i)`` wherever ``c(i) = 1``. The result is widened to 8 bits, ``s(i)``.

Rate recovery
~~~~~~~~~~~~~

``K = A + 24``, ``E = 108 x AL`` and the mother code size ``N = 2^n`` follow 3GPP TS 38.212
section 5.3.1 with ``n_max = 9`` (``n_max = 10`` for a UCI job)::

    n1 = ceil(log2 E) - 1   if 8E <= 9 x 2^(ceil(log2 E) - 1) and 16K < 9E
    n1 = ceil(log2 E)       otherwise
    n2 = ceil(log2 8K)
    n  = max(min(n1, n2, n_max), 5)

The mode is repetition when ``E >= N``, puncturing when ``E < N`` and ``16K <= 7E``, and
shortening otherwise. A vector ``y(0)`` to ``y(N-1)`` of 8-bit values is built:

- Repetition: ``y(n)`` is the exact sum of ``s(i)`` over every ``i`` with ``i mod N = n``.
  A DCI or PBCH sum has at most four terms and is used as it is. A UCI sum has up to
  ``r = ceil(E / N)`` terms (32 at ``N = 256`` and ``E = 8,192``) and is rounded to ``w``
  fewer bits, ``y(n) = floor((sum + 2^(w-1)) / 2^w)`` with ``w = ceil(log2 r)`` (no change
  for ``w = 0``), so ``y`` stays within +-31. Since the sum is exact before it is rounded,
  the order of the terms does not matter.
- Puncturing: ``y(n) = 0`` for ``n < N - E`` and ``y(i + N - E) = s(i)``.
- Shortening: ``y(i) = s(i)`` for ``i < E`` and ``y(n) = +127`` for ``n >= E``.

Sub-block deinterleaving of 3GPP TS 38.212 section 5.4.1.1 then gives the channel LLRs
``d(J(n)) = y(n)`` with ``J(n) = P(floor(32n / N)) x N/32 + (n mod N/32)``. There is no
coded-bit interleaver in the downlink, and the channel interleaver of a UCI job is undone
before this step (see UCI jobs).

Code construction
~~~~~~~~~~~~~~~~~

The information set follows 3GPP TS 38.212 section 5.3.1.2 with ``n_PC = 0``. The reliability
sequence restricted to indices below ``N`` is scanned from the most reliable end, and the
first ``K`` indices outside the pre-frozen set are the information positions. The
pre-frozen set is empty for repetition. For puncturing it holds ``J(n)`` for ``n < N - E``
and the indices below ``T``, with ``T = 3N/4 - floor(E/2)`` when ``E >= 3N/4`` and
``T = 9N/16 - floor(E/4)`` otherwise. For shortening it holds ``J(n)`` for ``n >= E``.

For a UCI job the first ``K + n_PC`` indices outside the pre-frozen set, in the same scan,
are kept. The ``n_PC - n_wm`` least reliable of them are PC positions. When ``n_wm = 1``, the
position with the fewest ones in its binary index among the ``K`` most reliable of them is a
PC position too, the most reliable one on a tie. The other ``K`` are the information
positions, and the ``j``-th information position in increasing index order carries
``c(j)``, because there is no CRC interleaver in the uplink. ``c`` is the payload followed by
the ``L_CRC`` CRC bits, computed from zero over the payload with no mask.

The CRC-coded block ``c(0)`` to ``c(K-1)`` of a DCI is the payload ``a(0)`` to ``a(A-1)``
followed by the 24 CRC bits. The CRC is CRC24C over 24 ones followed by the payload, with the ones then
removed, and its last 16 bits are XORed with the RNTI, MSB first (3GPP TS 38.212 section
7.3.2). The downlink CRC interleaver ``Pi`` is taken from the 164-entry pattern of section
5.3.1.1 by keeping, in order, the entries not below ``164 - K`` and subtracting ``164 - K``.
The ``j``-th information position in increasing index order carries ``c(Pi(j))``.

Decoding
~~~~~~~~

The decoder is SC list decoding over the tree of ``G_N``, leaves in increasing index order,
with list size ``L`` of 2, 4 or 8. All arithmetic below is exact and the model reproduces it
bit for bit.

Each live path holds LLRs and partial sums. At a node of size ``2^s`` with input LLRs
``alpha``, the left child gets ``f(alpha(i), alpha(i + 2^(s-1)))`` and, once the left child's
partial sums ``beta_l`` are known, the right child gets
``g(alpha(i), alpha(i + 2^(s-1)), beta_l(i))``. The node's partial sums are
``[beta_l XOR beta_r, beta_r]``. The root's input is ``d``.

- ``f(a, b)`` has magnitude ``min(|a|, |b|)`` and is negative when exactly one of ``a`` and
  ``b`` is negative.
- ``g(a, b, u)`` is ``b + a`` when ``u = 0`` and ``b - a`` when ``u = 1``, saturated to +-127.

Each path has a slot from 0 to ``L - 1`` and a relative metric ``pm`` of 12 bits. The decoder
also holds one offset of 16 bits that saturates at 65535. A decode starts with only slot 0
live, ``pm = 0`` and offset 0.

The tree is decoded in steps, and every step acts on all live paths at once. There are two
kinds:

- Metric step. Each live path gets a penalty ``d``. With ``dmin`` the smallest penalty over
  the live paths, each path's metric becomes ``min(pm + d - dmin, 4095)`` and ``dmin`` is
  added to the offset. Slots, bits and path states do not change.
- Fork step. Each live path ``p`` gets a cost ``d`` and a bit ``b``. It offers two children.
  Child ``c = 0`` takes ``b`` with metric ``pm``. Child ``c = 1`` takes the other bit with
  metric ``min(pm + d, 4095)``. Every child gets the key ``{dead, metric, p, c}``, where
  ``dead`` is 1 for the children of slots that are not live. The ``L`` children with the
  smallest keys, compared as unsigned numbers in that field order, survive if they are not
  dead. So ``min(L, 2 x live)`` paths survive.
- Slots after a fork. A parent with one surviving child keeps it in its own slot. A parent
  with two keeps child 0 in its slot, and the child 1 clones take the lowest free slots in
  increasing order of parent slot. A free slot is one whose parent has no surviving child or
  which was not live. A child starts from a copy of its parent's state.
- Normalization after a fork. The smallest surviving metric is subtracted from every
  surviving metric and added to the offset.

A path's absolute metric is ``min(offset + pm, 65535)``.

A frozen leaf with LLR ``lambda`` is a metric step with ``d = |lambda|`` when ``lambda < 0``
and 0 otherwise, and decides bit 0. An information leaf is a fork step with ``d = |lambda|``
and ``b = 1`` when ``lambda < 0``, else 0.

In a UCI job with PC bits each path also holds a five-bit parity register ``R``, zero at the
start, and a clone starts from a copy of its parent's register. An information leaf at index
``n`` whose path decides bit 1 inverts ``R((n + 1) mod 5)``, also when the leaf is part of a
fast node. A PC leaf at index ``n`` decides, for each path, the value
``v = R((n + 1) mod 5)``. It is a metric step with ``d = |lambda|`` when ``v`` differs from
the hard decision of ``lambda`` (1 when ``lambda < 0``) and 0 otherwise. This is the parity
rule of 3GPP TS 38.212 section 5.3.1.2 with the register held in place instead of shifted.

Fast nodes
~~~~~~~~~~

The walk does not descend into a node of 2 to 16 leaves whose frozen leaves form one of the
patterns below. It decodes such a node in a few steps from its input LLRs ``alpha(0)`` to
``alpha(Nv - 1)``, where ``Nv = 2^s`` is the node size. At every node root of at most 16
leaves the walk checks the pattern before it computes the children, so the largest such
node is taken.

.. list-table::
   :header-rows: 1

   * - Class
     - Frozen leaves of the node
     - Sizes
   * - Rate-0
     - All
     - 2 to 16
   * - Rate-1
     - None
     - 2 to 16
   * - Repetition
     - All but the last
     - 2 to 16
   * - Single parity check (SPC)
     - Only the first
     - 4 to 16

A node decides its partial sums ``beta(0)`` to ``beta(Nv - 1)`` directly, in the codeword
domain. For each live path, ``h(i)`` is 1 when ``alpha(i) < 0`` and 0 otherwise, and
``|alpha(i)|`` is the magnitude. The reliability order of a path lists the positions
``0`` to ``Nv - 1`` by increasing ``|alpha(i)|``, ties to the lower position, and ``m(t)`` is
its entry ``t``. A clone takes its parent's ``beta``, order and magnitudes, because it shares
its parent's node input. ``L`` is the list size of the decode.

- Rate-0. ``beta`` is all zero. One metric step with ``d`` the sum of ``|alpha(i)|`` over
  ``alpha(i) < 0``.
- Rate-1. ``beta`` starts at ``h``. Then ``T = min(L - 1, Nv)`` fork steps, ``t = 0`` to
  ``T - 1``, on position ``m(t)`` with ``d = |alpha(m(t))|`` and ``b = h(m(t))``. Each child
  sets ``beta(m(t))`` to its bit.
- Repetition. With ``z`` the sum of ``|alpha(i)|`` over ``alpha(i) < 0`` and ``o`` the sum
  over ``alpha(i) > 0``, one metric step with ``d = min(z, o)``, then one fork step with
  ``b = 1`` when ``o < z``, else 0, and ``d = |z - o|``. Each child sets all of ``beta`` to its
  bit.
- SPC. ``beta`` starts at ``h``. With ``q`` the XOR of all ``h(i)``, one metric step with
  ``d = q x |alpha(m(0))|``, which also inverts ``beta(m(0))`` when ``q = 1``. Then
  ``T = min(L, Nv) - 1`` fork steps, ``t = 1`` to ``T``, on position ``m(t)`` with
  ``b = h(m(t))`` and ``d = |alpha(m(t))| + |alpha(m(0))|`` while ``beta(m(0)) = h(m(0))``,
  else ``d = |alpha(m(t))| - |alpha(m(0))|``. Child 1 inverts both ``beta(m(t))`` and
  ``beta(m(0))``.

The node's leaf bits are ``u = beta x G_Nv``, which is the same transform as the one from
``u`` to ``beta`` (for ``Nv = 2``, ``u(0) = beta(0) XOR beta(1)`` and ``u(1) = beta(1)``).
Rate-0, repetition and SPC nodes give 0 on their frozen leaves by construction.

A node that holds a PC leaf is never classified, so PC leaves are always decoded one by one.
Node sizes are at most 16 because every classified node then fits one read of the path
memories. A single leaf that is no part of a classified node is decoded as above.

CRC checks
~~~~~~~~~~

Each path keeps its decoded payload bits, a 24-bit remainder, a pass flag and an RNTI mask.
The remainder starts at the contribution of the 24 leading ones for this ``A``, and each
payload bit ``a(i) = 1`` adds (XOR) the remainder of ``x^(A + 23 - i)``. The flag starts at 1
and the mask at the descriptor's ``rnti_mask`` (after merging, the union).

The information bits of a leaf or node reach the CRC state together, after its last step.
First every payload bit among them updates the payload and the remainder. Then every CRC
bit ``r`` among them (``Pi(j) = A + r``) is compared with remainder bit ``r`` (bit ``r`` is the
coefficient of ``x^(23 - r)``). For ``r < 8`` a mismatch clears the flag. For ``r >= 8`` each
RNTI ``k`` stays in the mask only if the bit equals remainder bit ``r`` XOR bit ``r - 8`` of
RNTI ``k`` counted from its MSB. The interleaver of 3GPP TS 38.212 section 5.3.1.1 places
every CRC bit after all payload bits that it depends on, so this gives the same state as a
bit-by-bit update in decoding order. A path passes while its flag is 1 and its mask is not
zero.

A PBCH job uses the PBCH rule. Its remainder starts at zero, because the PBCH CRC has no
leading ones, and every CRC bit ``r`` from 0 to 23 is compared with remainder bit ``r``. A
mismatch clears the flag, the RNTI mask plays no part, and a path passes while its flag is 1.
Everything else in this section applies to it unchanged, and its winner reports RNTI index 0.

A UCI job uses the UCI rule. Its remainder of ``L_CRC`` bits starts at zero, each payload bit
``a(i) = 1`` adds the remainder of ``x^(A + L_CRC - 1 - i)`` modulo the job's CRC polynomial,
and every CRC bit ``r`` from 0 to ``L_CRC - 1`` (``c(A + r)``) is compared with remainder bit
``r``, the coefficient of ``x^(L_CRC - 1 - r)``. A mismatch clears the flag, the RNTI mask
plays no part, a path passes while its flag is 1 and the winner reports RNTI index 0. Because
the information bits are in payload order, the checks fall in the last ``L_CRC`` information
bits.

After each leaf or node with a CRC bit, the best path is the live path with the smallest
``pm``, ties to the lower slot. While some live path passes, the check metric is set
to the best path's absolute metric. It starts at 0.

The first time a leaf or node with a CRC bit leaves no live path passing, the escalation
metric is captured from the best path after that leaf or node:

- 65535 when the best path's flag is still 1, because it failed only on RNTI-masked bits and
  is most likely a DCI for another RNTI.
- 65535 when the best path's absolute metric is 65535.
- Otherwise the best path's absolute metric minus the check metric, floored at 0.

When early termination is enabled for the slot, the decode stops there. Otherwise it goes on
to the last leaf. Either way the capture is taken at the same leaf or node.

After the last leaf the passing paths are the candidates. The winner is the passing path
with the smallest ``pm``, ties to the lower slot, and its RNTI is the lowest index in its
mask. The record then reports ``FOUND`` with the winner's payload, RNTI index and absolute
metric. With no passing path the job is not found and the record carries the escalation
metric, which is therefore the same with early termination on or off.

List size and escalation
~~~~~~~~~~~~~~~~~~~~~~~~

The starting list size of a job is the list size of its search space, from the slot's
copy of ``NS_SS_LSIZE``. When a job is not found at ``L < 8``, escalation is enabled in the slot,
the search space starts at ``L = 2`` and the escalation metric is strictly below the slot's
threshold for the job's AL and starting list size, the job is decoded again at ``L = 8`` from
the same LLRs. The thresholds are in ``NS_ESC_THRESHOLD[a]`` for AL ``2^a``, one field for jobs
that start at ``L = 2`` and one for jobs that start at ``L = 4`` and escalate for a merged
entry whose search space starts at ``L = 2``. The second decode gives the record, which then
shows list size 8 and the escalated flag.

A PBCH job starts at the list size in its ``NS_PBCH_JOB`` register and is treated as a job at
AL 8 whose only entry has that list size. It escalates when it is not found, escalation is
enabled in the slot, its list size is 2 and its escalation metric is below the L = 2 field of
``NS_ESC_THRESHOLD[3]``. A PBCH job that starts at L = 4 or 8 never escalates. A UCI job
decodes at the list size of its descriptor and never escalates.

The escalation metric is the growth of the best metric from the last passing CRC check to the
first failing one. It is small when the paths left after the failing check fit the LLRs about
as well as the paths that passed the check before, and it grows with the leaves decoded
between the two checks. A job whose escalation metric
is 65535 never escalates, whatever the threshold.

The escalation decision does not depend on the cycle budget. When the budget runs out after
the first decode of a job has ended, a job that does not escalate reports that decode's
outcome. A job that escalates reports ``BUDGET`` from its second decode, whether the budget
ran out before that decode started or during it, and ``CNT_ESCALATED`` counts it.

Search order, merging and early stop
------------------------------------

Entries with the same CORESET, first CCE, AL, A and ``c_init`` are one job. The job checks the union
of their RNTI masks, starts at the largest list size among their search spaces, and
escalates when any of them starts at ``L = 2``. Each of its entries reports ``FOUND`` when the
winning RNTI is in the entry's own mask and ``NOT_FOUND`` otherwise. Invalid entries,
``LLR_MISSING`` entries and entries with a descriptor error never merge. When one descriptor
read of a set of copies fails, the other copies form the job without that entry's RNTI mask
and search space.

The enabled PBCH jobs of a slot are decoded first, PBCH 0 before PBCH 1, and they do not wait
for the descriptors. The UCI jobs follow in UCI table order, each once its own descriptor has
arrived. A slot's first table job is decoded only after its last descriptor beat has arrived
and after the slot's PBCH and UCI jobs. Table jobs are decoded in descending AL, and in table
order of their first entry within an AL.

UCI jobs never merge, never mark or read the found map, count toward no RNTI's expected DCI
count and are never ``SKIPPED``. PBCH jobs never merge with a table job or with each other,
never mark or read the found map, and count toward no RNTI's expected DCI count. They are
never ``SKIPPED``.

PBCH and UCI jobs may share store CCEs with each other and with a CORESET, and each then
decodes from the same stored LLRs:

- Both PBCH jobs on the same store CCEs are each decoded and get their own record.
- A PBCH job may overlap a CORESET's CCEs, and neither changes the other's record.
- A UCI job may overlap the store CCEs of a PBCH job, a CORESET or another UCI job.

A found DCI marks its CCEs in the slot's found map, except that an AL 16 job marks only its
first eight CCEs, because an AL 8 DCI repeated over them decodes at AL 16 too. A job whose
CCEs overlap the map when its turn comes is not decoded and its entries report ``SKIPPED``.

Each job adds one to the found count of its winning RNTI only. When at least one RNTI has a
nonzero expected count and every such RNTI has reached it, the slot stops, and the entries
not yet decoded report ``SKIPPED``.

When the budget is nonzero and that many cycles have passed since the slot's start was
accepted, the job in the decoder is aborted and it and every entry, PBCH job and UCI job not
yet decoded report ``BUDGET``. ``CNT_BUDGET`` counts the slot and ``BUDGET`` is raised. Cycles spent stopped by
the Q-channel count too, so a budget can run out while the block is stopped. Its records are
then written after the return to run. A budget that runs out before the slot ends counts the
slot and raises ``BUDGET`` even when every job has already been decoded or skipped, and then
no record changes. For this rule the slot ends when its release is decided, which is two
cycles after the edge that takes the last write response when nothing else holds the slot.
A counted budget therefore sets ``BUDGET`` in ``IRQ_STATUS`` at least one cycle before
``SLOT_DONE``, and a budget that runs out at the decision or later raises nothing.

Results
-------

Every table entry gets exactly one record of 32 bytes at result address ``+ 32 x entry``,
every enabled PBCH job ``p`` one at result address ``+ 32 x (64 + p)`` and every UCI job ``u``
of the slot's count one at result address ``+ 32 x (66 + u)``, each written as one burst of two
beats. The low five bits of the result address are taken as
zero. Records may be written in any order. A ``DESC_ERROR`` record carries zero in every field but
``status``, ``entry``, ``seq`` and, for a UCI job, ``uci``. Entries found ``INVALID``, ``LLR_MISSING`` or ``DESC_ERROR``
keep that status when the budget runs out.

A ``BUDGET`` record carries zero ``payload``, ``rnti_idx``, ``metric`` and ``rnti``. The
entries of the job that the budget stopped in the decoder carry the list size of the decode
that was stopped, which is 8 with the ``escalated`` flag set when the job had escalated, and
the cycles from the job's first decode start to the stop. Entries not yet decoded carry zero
list size, flag and cycles.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 139:0
     - ``payload``
     - ``a(i)`` in bit ``i`` when found, else zero
   * - 140
     - ``pbch``
     - The record of a PBCH job
   * - 141
     - ``uci``
     - The record of a UCI job
   * - 143:142
     - reserved
     - Zero
   * - 147:144
     - ``status``
     - Outcome, below
   * - 150:148
     - ``rnti_idx``
     - Winning RNTI index when found, else zero
   * - 151
     - ``escalated``
     - The job escalated to L = 8 (also set on entries of that job reporting ``NOT_FOUND``,
       and on ``BUDGET`` entries of a job stopped in its second decode)
   * - 153:152
     - ``lsize``
     - List size of the decode that gave the result (1, 2, 3 for L = 2, 4, 8), zero when
       not decoded
   * - 159:154
     - ``entry``
     - Table entry index, or p of PBCH job p, or u of UCI job u
   * - 175:160
     - ``metric``
     - Metric of the job's decode: the winner's absolute metric when the job found a DCI,
       else its escalation metric. Zero when not decoded.
   * - 191:176
     - ``cycles``
     - Cycles from the job's first decode start to its result, saturating, zero when not
       decoded
   * - 199:192
     - ``a``
     - Payload size of the entry
   * - 215:208
     - ``seq``
     - Slot sequence number
   * - 217:216
     - ``llr_sum_hi``
     - Bits 17:16 of the LLR magnitude sum of a UCI job, as for ``llr_sum``
   * - 239:224
     - ``rnti``
     - Winning RNTI value when found, else zero
   * - 255:240
     - ``llr_sum``
     - LLR magnitude sum (bits 15:0) of a PBCH or UCI job reporting ``FOUND`` or
       ``NOT_FOUND``, else zero
   * - others
     - reserved
     - Zero

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - ``NOT_FOUND``
     - Decoded, no RNTI of the entry passed
   * - 1
     - ``FOUND``
     - Decoded, the winning RNTI is in the entry's mask
   * - 2
     - ``SKIPPED``
     - Not decoded, the slot stopped early or the candidate overlaps a found DCI
   * - 3
     - ``BUDGET``
     - Aborted or not decoded because the cycle budget ran out
   * - 4
     - ``INVALID``
     - Descriptor invalid
   * - 5
     - ``LLR_MISSING``
     - A CCE of the candidate was not written
   * - 6
     - ``DESC_ERROR``
     - The descriptor read returned an error

A PBCH record has ``pbch`` set, ``entry`` = ``p``, ``a`` = 32, and zero ``rnti_idx`` and
``rnti``. When found, ``payload`` bits 31:0 hold the recovered payload (see PBCH jobs) and bits
139:32 are zero. Its other fields follow the rules above, so a job below the floor reports
``NOT_FOUND`` with its ``llr_sum`` and zero ``lsize``, ``escalated``, ``metric`` and ``cycles``.

A UCI record has ``uci`` set, ``entry`` = ``u``, ``a`` = ``A`` and zero ``pbch``, ``rnti_idx``,
``rnti`` and ``escalated``. It reports ``FOUND`` when every CRC bit of the winner matches and
``NOT_FOUND`` otherwise, with ``payload`` bits ``A - 1`` to 0 when found, the metric as for a
DCI (the winner's absolute metric when found, else the escalation metric), and the LLR
magnitude sum in ``llr_sum_hi`` and ``llr_sum``, so software can take its own DTX decision.
A UCI job with a descriptor error carries zero ``a``, as every ``DESC_ERROR`` record.

``DCI_FOUND`` and ``CNT_DCI_FOUND`` follow the write response of a ``FOUND`` DCI record,
``PBCH_FOUND`` and ``CNT_PBCH_FOUND`` that of a ``FOUND`` PBCH record, and ``UCI_FOUND`` and
``CNT_UCI_FOUND`` that of a ``FOUND`` UCI record, whether that response is an error or not.
After a record's write response, a status word is pushed into the 128-entry status FIFO:
``[5:0]`` entry, ``[9:6]`` status, ``[12:10]`` RNTI index, ``[13]`` PBCH, ``[14]`` UCI,
``[23:16]`` slot sequence and ``[31]`` valid. A slot of 64 entries, two PBCH jobs and 16 UCI
jobs pushes 82 words, so software that drains the FIFO once per slot never loses one. A word that finds the FIFO full is dropped, ``CNT_FIFO_OVERFLOW`` counts it and
``FIFO_OVERFLOW`` is raised. The record is written regardless. A record whose write returns
an error response is not retried. ``CNT_RESULT_ERR`` counts it, ``RESULT_ERR`` is raised and
its status word is still pushed.

Registers
---------

Registers are 32 bits wide at word addresses. A transfer has no wait states while the block
runs (see Q-channel). ``pstrb`` selects the bytes written, also for the W1C bits of
``IRQ_STATUS`` and the start bit of ``SLOT_START``. Reserved bits read as zero. A
write to a read-only register is ignored without error, and a write to ``STATUS_POP``
removes nothing. An access to an address not listed, or not a multiple of four, returns
``pslverr`` and reads zero.

The first accepted start gets sequence number 1. The context keeps the table address with
its low four bits cleared and the result address with its low five bits cleared. Any write
to a counter clears it, whatever ``pstrb`` holds.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x41544C01
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` Q-channel policy: 0 drains and accepts, 1 denies while work is pending
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - ``[1:0]`` context busy, ``[3:2]`` half sealed, ``[4]`` decoder busy, ``[15:8]`` status
       FIFO level (0 to 128), ``[23:16]`` sequence of the last accepted start
   * - 0x00C
     - ``SLOT_START``
     - WO
     - 
     - Writing ``[0] = 1`` with ``pstrb[0]`` set requests a slot start. Reads return zero.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - One bit per cause, below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One bit per cause
   * - 0x018
     - ``STATUS_POP``
     - RO
     - 
     - Reading returns the oldest status word and removes it. An empty FIFO reads zero. A
       read returns the FIFO as it stood in the cycle before its completing access phase
       (the setup phase while the block runs), and a word pushed after that stays for the
       next read.
   * - 0x100
     - ``NS_TABLE_ADDR_LO``
     - RW
     - 0
     - Table address ``[31:0]``
   * - 0x104
     - ``NS_TABLE_ADDR_HI``
     - RW
     - 0
     - Table address ``[39:32]`` in ``[7:0]``
   * - 0x108
     - ``NS_TABLE_COUNT``
     - RW
     - 0
     - ``[7:0]`` number of entries
   * - 0x10C
     - ``NS_RESULT_ADDR_LO``
     - RW
     - 0
     - Result address ``[31:0]``
   * - 0x110
     - ``NS_RESULT_ADDR_HI``
     - RW
     - 0
     - Result address ``[39:32]`` in ``[7:0]``
   * - 0x114
     - ``NS_SLOT_CFG``
     - RW
     - 0
     - ``[0]`` LLR half, ``[1]`` early termination, ``[2]`` escalation
   * - 0x11C
     - ``NS_BUDGET``
     - RW
     - 0
     - ``[23:0]`` cycle budget from ``SLOT_START``, 0 for none
   * - 0x120
     - ``NS_SS_LSIZE``
     - RW
     - 0
     - Two bits per search space ``s`` in ``[2s+1:2s]``: 1, 2, 3 for L = 2, 4, 8; 0 means 8
   * - 0x124 + 4a
     - ``NS_ESC_THRESHOLD[a]``
     - RW
     - 0
     - Escalation thresholds of AL ``2^a``, compared with the escalation metric of a job at
       that AL: ``[15:0]`` for jobs that start at L = 2, ``[31:16]`` for jobs that start at
       L = 4. a from 0 to 4
   * - 0x140 + 4k
     - ``NS_RNTI[k]``
     - RW
     - 0
     - ``[15:0]`` RNTI ``k``, ``[27:24]`` expected DCI count, k from 0 to 7
   * - 0x180 + 8c
     - ``NS_CORESET_GEOM[c]``
     - RW
     - 0
     - ``[6:0]`` store base CCE, ``[15:8]`` CCE count, ``[17:16]`` duration, ``[22:20]`` bundle
       size, ``[24]`` interleaved, ``[30:28]`` R, c from 0 to 3
   * - 0x184 + 8c
     - ``NS_CORESET_SHIFT[c]``
     - RW
     - 0
     - ``[8:0]`` shift index
   * - 0x1A0 + 4p
     - ``NS_PBCH_JOB[p]``
     - RW
     - 0
     - ``[0]`` enable, ``[2:1]`` list size (1, 2, 3 for L = 2, 4, 8; 0 means 8), ``[3]``
       ``L_max`` class (0 for 4 or 8, 1 for 64), ``[6:4]`` scrambling phase ``v``, ``[14:8]``
       first store CCE, ``[25:16]`` N_ID^cell, p from 0 to 1
   * - 0x1A8
     - ``NS_PBCH_FLOOR``
     - RW
     - 0x360
     - ``[15:0]`` smallest LLR magnitude sum of a PBCH job that is decoded
   * - 0x1AC
     - ``NS_UCI_ADDR_LO``
     - RW
     - 0
     - UCI table address ``[31:0]``
   * - 0x1B0
     - ``NS_UCI_ADDR_HI``
     - RW
     - 0
     - UCI table address ``[39:32]`` in ``[7:0]``
   * - 0x1B4
     - ``NS_UCI_COUNT``
     - RW
     - 0
     - ``[7:0]`` number of UCI jobs
   * - 0x200 to 0x238
     - Counters
     - RW
     - 0
     - 16-bit saturating, any write clears

The counters are, in address order from 0x200: ``CNT_STREAM_ERR``, ``CNT_START_REFUSED``,
``CNT_HALF_REFUSED``, ``CNT_TABLE_OVERRUN``, ``CNT_DESC_ERR``, ``CNT_INVALID``,
``CNT_LLR_MISSING``, ``CNT_RESULT_ERR``, ``CNT_FIFO_OVERFLOW``, ``CNT_BUDGET``,
``CNT_ESCALATED``, ``CNT_DCI_FOUND`` (one per ``FOUND`` DCI record), ``CNT_SLOTS_DONE``,
``CNT_PBCH_FOUND`` (one per ``FOUND`` PBCH record) and ``CNT_UCI_FOUND`` (one per ``FOUND``
UCI record). ``CNT_DESC_ERR`` counts descriptor beats with an error response, of either
table, ``CNT_INVALID`` and ``CNT_LLR_MISSING`` count entries, PBCH jobs and UCI jobs, ``CNT_ESCALATED`` counts jobs that escalated to L = 8 (one
per merged job, whatever its number of entries, and also when the budget stopped the second
decode) and ``CNT_BUDGET`` counts slots whose budget
ran out.

Interrupts
----------

``irq`` is the OR of ``IRQ_STATUS AND IRQ_ENABLE``. It follows a cause event or a register
write within two cycles. A cause sets its bit whether or not it
is enabled, and writing 1 clears it. When a cause event and a clearing write meet in one
cycle, the bit stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised when
   * - 0
     - ``SLOT_DONE``
     - A slot ended
   * - 1
     - ``DCI_FOUND``
     - A ``FOUND`` DCI record was written
   * - 2
     - ``STATUS_AVAIL``
     - A status word was pushed
   * - 3
     - ``STREAM_ERR``
     - A malformed packet was dropped
   * - 4
     - ``TABLE_OVERRUN``
     - A start was refused with both contexts busy, or a table or UCI count was truncated
   * - 5
     - ``HALF_REFUSED``
     - A start named a sealed half
   * - 6
     - ``DESC_ERR``
     - A descriptor read returned an error
   * - 7
     - ``RESULT_ERR``
     - A record write returned an error
   * - 8
     - ``FIFO_OVERFLOW``
     - A status word was dropped
   * - 9
     - ``BUDGET``
     - A slot's cycle budget ran out
   * - 10
     - ``PBCH_FOUND``
     - A ``FOUND`` PBCH record was written
   * - 11
     - ``UCI_FOUND``
     - A ``FOUND`` UCI record was written

Requests that meet
------------------

Only one APB transfer completes per two cycles, so two register accesses never meet in one
cycle. The outcome of every other meeting is below.

- A next-slot register write and ``SLOT_START`` in consecutive transfers: the start copies the
  value written before it. A next-slot write in the transfer right after ``SLOT_START``
  reaches only later slots.
- Next-slot register writes, the RNTI table included, while a slot is pending: the slot keeps
  the copy taken at its start.
- Two ``SLOT_START`` writes in consecutive transfers: the first is decided before the second.
  With ``NS_SLOT_CFG`` unchanged the second names the half that the first sealed and is
  refused with ``HALF_REFUSED``.
- ``SLOT_START`` with both contexts busy: see Slots.
- ``SLOT_START`` and a slot end in one cycle: the end is applied first, so a context or half
  freed in that cycle is available to the start.
- Stream beats and ``SLOT_START`` sealing their half: the packet belongs to the slot when its
  last beat is taken by the edge that completes the write, and to the next fill when it is
  taken two or more cycles later (see LLR stream). Software must not start a slot before its
  LLRs are sent.
- Stream beats for a sealed half: the first two are taken and held, the stream then waits
  until the half is released, and the packets land in the next fill.
- A descriptor error on one of a set of copies: that entry reports ``DESC_ERROR`` and the
  other copies form the job without it.
- Two records of one slot, or records of two pending slots: the order of record writes and
  of status words is free.
- A cause event and a W1C write to its bit: the bit stays set.
- A counter increment and a clearing write in one cycle: the counter reads 0 afterwards and
  the event is lost.
- Status FIFO push and ``STATUS_POP`` read in one cycle: both happen, also when the FIFO is
  full, so no word is dropped. A pop of an empty FIFO reads zero and changes nothing.
- A Q-channel request and ``SLOT_START``: see Q-channel.
- The budget and a Q-channel stop: the budget counts on. The budget and the slot end: a budget
  that runs out after the last job but before the slot ends counts the slot and changes no
  record (see Search order, merging and early stop).
- ``NS_PBCH_JOB`` or ``NS_PBCH_FLOOR`` written while a slot is pending: like every next-slot
  register, the write reaches only later slots, also when the slot's PBCH job is decoding.
- Jobs on shared store CCEs (PBCH jobs, UCI jobs and CORESETs): see Search order, merging
  and early stop.
- A UCI count above 16 (see UCI jobs) and a descriptor error among the first 16 UCI
  descriptors: the job with the error reports ``DESC_ERROR`` and no descriptor past the
  sixteenth is read.
- A UCI job that is ``INVALID`` and has unwritten CCEs reports ``INVALID``. One that is
  ``LLR_MISSING`` when the budget runs out reports ``LLR_MISSING``.
- The UCI table and the candidate table at overlapping addresses: each descriptor is read
  for its own table and interpreted in that table's format.
- Reset and anything else: reset wins (see Reset).

Q-channel
---------

``qreq_n`` is asynchronous and passes a two-flop synchronizer before use. ``qaccept_n`` and
``qdeny`` come from flops. ``qactive`` is high while ``psel`` or ``s_axis_tvalid`` is high,
with no clock edge needed, because the controller may stop the clock in Q_STOPPED and only
``qactive`` can ask for it back. It is also high in the cycle after either was high, and
while any slot is pending. For a slot started by ``SLOT_START``, ``qactive`` is high without a
break from the transfer's setup phase until the slot ends. A request that finds nothing
pending is accepted under either policy.

With ``CTRL[0] = 0`` a request is accepted after a drain. No new job is prepared and no
descriptor is fetched, the job in the decoder and the prepared job are decoded and their
records written, outstanding AXI transactions complete and the stream is held off. Then
``qaccept_n`` falls. The construction cache is invalidated on acceptance. All other state is
kept. While stopped, from the edge at which ``qaccept_n`` falls to the edge at which it
rises, ``s_axis_tready`` and ``pready`` stay low. ``pready`` is low only while ``qaccept_n`` is
low, which includes the cycles after reset (see Reset). A register access or a stream beat that
meets Q_STOPPED raises ``qactive`` and waits. A waiting access is performed once, in the
access phase that completes after the return to run, and a read returns the register as it
stood in the cycle before that phase. When ``qreq_n`` rises, ``qaccept_n`` rises and work
resumes. The Q-channel protocol keeps
``qreq_n`` low until the request is accepted or denied. If ``qreq_n`` rises during the drain
anyway, the drain ends without an acceptance, the construction cache is kept and work
resumes. With ``CTRL[0] = 1`` a request
that finds a slot pending, or sees one become pending before it is accepted, is denied
with ``qdeny``, which falls after ``qreq_n`` rises.

A descriptor read whose address is already presented when the drain begins is completed
before the acceptance, because AXI does not allow ``arvalid`` to be withdrawn. Its entries
are not prepared. ``SLOT_START`` is decided by the usual rules during a drain, and ``STATUS``
and the counters show the outcome at once. An accepted slot stays pending without AXI traffic
until the return to run. A ``SLOT_START`` write that meets Q_STOPPED waits like any access.
Under ``CTRL[0] = 1``, a start that completes in the last cycles of a drain can still be
pending at the acceptance, so a request and a start close together may give either
outcome. Software changes
``CTRL[0]`` only while ``qreq_n`` is high and the channel runs. A request that meets a change
gets the outcome of one of the two policies.
