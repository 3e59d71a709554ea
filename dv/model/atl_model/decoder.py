from dataclasses import dataclass, field

import numpy as np

from . import fastnode, tables

SLOTS = 8
SLOT_INDEX = np.arange(SLOTS)
DEAD_SHIFT = 16
METRIC_SHIFT = 4


@dataclass
class DecodeResult:
    found: np.ndarray
    rnti_idx: np.ndarray
    payload: np.ndarray  # batch x 140, a(i) in column i
    metric: np.ndarray
    esc_valid: np.ndarray
    esc_metric: np.ndarray
    stop_leaf: np.ndarray  # last leaf of the first check with no passing path, else N - 1
    esc_flag: np.ndarray = None  # pass flag of the best live path at that check
    esc_best: np.ndarray = None  # metric of that path
    steps: np.ndarray = None  # steps taken, fewer after an early stop
    stop_step: np.ndarray = None  # last step of that check, else the last step
    trace: dict = field(default_factory=dict)


def f_node(left, right):
    magnitude = np.minimum(np.abs(left), np.abs(right))
    return np.where((left < 0) ^ (right < 0), -magnitude, magnitude)


def g_node(left, right, beta):
    total = np.where(beta != 0, right - left, right + left)
    return np.clip(total, -tables.LLR_MAX, tables.LLR_MAX)


def assign_slots(survive, hard, metric0, metric1):
    """Slot, bit and metric of every surviving child; survive holds children 2p + c."""
    keep0 = survive[:, 0::2]
    keep1 = survive[:, 1::2]
    kept = keep0 | keep1
    twice = keep0 & keep1
    free = ~kept

    # Clones to the lowest free slots, in parent order
    clone_rank = np.cumsum(twice, axis=1) - 1
    free_rank = np.cumsum(free, axis=1) - 1
    match = free[:, :, None] & twice[:, None, :] & (free_rank[:, :, None] == clone_rank[:, None, :])
    cloned = match.any(axis=2)
    clone_parent = match.argmax(axis=2)

    parent = np.where(kept, SLOT_INDEX, np.where(cloned, clone_parent, SLOT_INDEX))
    hard_parent = np.take_along_axis(hard, parent, axis=1)
    metric1_parent = np.take_along_axis(metric1, parent, axis=1)
    bits = np.where(kept, np.where(keep0, hard, 1 - hard), np.where(cloned, 1 - hard_parent, 0))
    metric = np.where(kept, np.where(keep0, metric0, metric1), np.where(cloned, metric1_parent, 0))
    return parent, bits.astype(np.uint8), metric, kept | cloned


def polar_transform(bits):
    """bits G over the last axis, the same transform in both directions."""
    out = np.array(bits, dtype=np.uint8, copy=True)
    size = out.shape[-1]
    half = 1
    while half < size:
        view = out.reshape(out.shape[:-1] + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return out


def leaf_codes(codes):
    """Per-leaf CRC-coded index c(Pi(j)) for information leaves, -1 for frozen leaves."""
    size = codes[0].size
    table = np.full((len(codes), size), -1, dtype=np.int64)
    for row, code in enumerate(codes):
        table[row, code.info] = code.pi
    return table


PC_REG_WIDTH = 5
METRIC_STEP = 0
FORK_STEP = 1
FAR = 1 << 30


class ListDecoder:
    """Bit-exact SC list decoder with fast nodes over a batch with one mother code size."""

    f_node = staticmethod(f_node)
    g_node = staticmethod(g_node)
    channel_type = np.int16
    fast_nodes = True
    node_end_crc = True  # False updates the CRC state bit by bit in decoding order

    def __init__(self, channel, frozen, coded_index, a, lsize, rnti, rnti_mask, trace=False,
                 early_termination=None, fast_nodes=None, node_end_crc=None, pbch=None,
                 uci_crc=None, pc=None):
        if fast_nodes is not None:
            self.fast_nodes = fast_nodes
        if node_end_crc is not None:
            self.node_end_crc = node_end_crc
        self.channel = np.asarray(channel, dtype=self.channel_type)
        self.batch, self.size = self.channel.shape
        self.n_log2 = self.size.bit_length() - 1
        self.frozen = np.asarray(frozen, dtype=bool)
        self.coded_index = np.asarray(coded_index, dtype=np.int64)
        self.a = np.asarray(a, dtype=np.int64)
        self.lsize = np.asarray(lsize, dtype=np.int64)
        self.rnti = np.asarray(rnti, dtype=np.int64).reshape(self.batch, SLOTS)
        self.rnti_mask = np.asarray(rnti_mask, dtype=np.int64)
        self.trace = trace
        if early_termination is None:
            early_termination = np.zeros(self.batch, dtype=bool)
        self.early_termination = np.broadcast_to(np.asarray(early_termination, dtype=bool),
                                                 (self.batch,))
        if pbch is None:
            pbch = np.zeros(self.batch, dtype=bool)
        self.pbch = np.broadcast_to(np.asarray(pbch, dtype=bool), (self.batch,))

        # UCI rows: CRC6 or CRC11 from zero, and PC leaves, which are also in the frozen map
        if uci_crc is None:
            uci_crc = np.zeros(self.batch, dtype=np.int64)
        self.uci_crc = np.broadcast_to(np.asarray(uci_crc, dtype=np.int64), (self.batch,))
        self.uci = self.uci_crc > 0
        self.has_uci = bool(self.uci.any())
        self.crc_width = np.where(self.uci, self.uci_crc, tables.CRC_WIDTH)
        if pc is None:
            pc = np.zeros(self.frozen.shape, dtype=bool)
        self.pc = np.asarray(pc, dtype=bool)
        self.has_pc = bool(self.pc.any())

        self.classes = {}
        if self.fast_nodes:
            for level in range(1, min(fastnode.NODE_MAX_LOG2, self.n_log2) + 1):
                classes = fastnode.node_classes(self.frozen, level)
                holds_pc = self.pc.reshape(self.batch, -1, 1 << level).any(axis=2)
                self.classes[level] = np.where(holds_pc, fastnode.SPLIT, classes)

    # PATH STATE

    def _reset(self):
        batch = self.batch
        self.llr = [None] * (self.n_log2 + 1)
        self.llr[self.n_log2] = np.broadcast_to(
            self.channel[:, None, :], (batch, SLOTS, self.size)
        ).copy()
        self.left_sums = [None] * self.n_log2
        self.sums = [None] * (self.n_log2 + 1)
        self.live = np.zeros((batch, SLOTS), dtype=bool)
        self.live[:, 0] = True
        self.pm = np.zeros((batch, SLOTS), dtype=np.int64)
        self.offset = np.zeros(batch, dtype=np.int64)
        self.remainder = np.zeros((batch, SLOTS), dtype=np.int64)
        for a in np.unique(self.a):
            leading = (self.a == a) & ~self.pbch & ~self.uci
            self.remainder[leading] = tables.crc_generator(int(a))[3]
        self.flag = np.ones((batch, SLOTS), dtype=bool)
        self.register = np.zeros((batch, SLOTS), dtype=np.int64)  # PC register, bit i = R(i)
        # A PBCH or UCI row has no RNTI, so its mask holds RNTI index 0 alone and never changes
        mask = np.where(self.pbch | self.uci, 1, self.rnti_mask)
        self.mask = np.broadcast_to(mask[:, None], (batch, SLOTS)).copy()
        self.payload = np.zeros((batch, SLOTS, tables.A_MAX), dtype=np.uint8)
        self.esc_valid = np.zeros(batch, dtype=bool)
        self.esc_metric = np.zeros(batch, dtype=np.int64)
        self.esc_flag = np.zeros(batch, dtype=bool)
        self.esc_best = np.zeros(batch, dtype=np.int64)
        self.check_metric = np.zeros(batch, dtype=np.int64)  # best metric at the last passed check
        self.stop_leaf = np.full(batch, self.size - 1, dtype=np.int64)
        self.stopped = np.zeros(batch, dtype=bool)
        self.steps = np.zeros(batch, dtype=np.int64)
        self.stop_step = np.full(batch, -1, dtype=np.int64)
        self.rnti_bits = (self.rnti[:, :, None] >> (15 - np.arange(16))[None, None, :]) & 1
        if self.trace:
            shape = (self.size, batch, SLOTS)
            self.trace_data = {
                "kind": np.zeros((self.size, batch), dtype=np.int64),
                "leaf": np.zeros((self.size, batch), dtype=np.int64),  # first leaf of the node
                "level": np.zeros((self.size, batch), dtype=np.int64),  # log2 of the node size
                "end": np.zeros((self.size, batch), dtype=bool),  # last step of the node
                "live": np.zeros(shape, dtype=bool),
                "parent": np.zeros(shape, dtype=np.int64),
                "bits": np.zeros(shape, dtype=np.uint8),
                "pm": np.zeros(shape, dtype=np.int64),
                "offset": np.zeros((self.size, batch), dtype=np.int64),
                "passing": np.zeros((self.size, batch), dtype=bool),
                "flag": np.zeros(shape, dtype=bool),
                "mask": np.zeros(shape, dtype=np.int64),
                "beta": np.zeros(shape, dtype=np.int64),  # node partial sums, bit i = beta(i)
                "u": np.zeros(shape, dtype=np.int64),  # node leaf bits, bit i = leaf + i
            }

    def _permute(self, parent, level, first_leaf, extra=()):
        """Copy every path state that a node at level and first_leaf still needs."""
        own = np.arange(self.batch * SLOTS)
        source = (np.arange(self.batch)[:, None] * SLOTS + parent).reshape(-1)
        moved = source != own
        if not moved.any():
            return list(extra)
        target = own[moved]
        source = source[moved]

        def copy_rows(array):
            if not array.flags.c_contiguous:
                array = array.copy()
            rows = array.reshape(self.batch * SLOTS, -1)
            rows[target] = rows[source]
            return array

        for above in range(level + 1, self.n_log2 + 1):
            if (first_leaf >> (above - 1)) & 1:
                self.left_sums[above - 1] = copy_rows(self.left_sums[above - 1])
            else:
                self.llr[above] = copy_rows(self.llr[above])
        self.remainder = copy_rows(self.remainder)
        self.register = copy_rows(self.register)
        self.flag = copy_rows(self.flag)
        self.mask = copy_rows(self.mask)
        self.payload = copy_rows(self.payload)
        return [copy_rows(array) for array in extra]

    # STEPS

    def _metric_step(self, rows, penalty):
        live = self.live
        dmin = np.where(live, penalty, FAR).min(axis=1)
        pm = np.where(live, np.minimum(self.pm + penalty - dmin[:, None], tables.PM_MAX), 0)
        offset = np.minimum(self.offset + dmin, tables.METRIC_MAX)
        self.pm = np.where(rows[:, None], pm, self.pm)
        self.offset = np.where(rows, offset, self.offset)

    def _fork_step(self, rows, cost, hard, level, first_leaf, extra=()):
        """Returns parent, bit and child index of every slot, and the permuted extra arrays."""
        live = self.live
        hard = hard.astype(np.uint8)
        metric0 = self.pm
        metric1 = np.minimum(self.pm + cost, tables.PM_MAX)
        metrics = np.stack([metric0, metric1], axis=2).reshape(self.batch, 2 * SLOTS)
        dead = np.repeat(~live, 2, axis=1)
        children = np.arange(2 * SLOTS)
        keys = (dead.astype(np.int64) << DEAD_SHIFT) | (metrics << METRIC_SHIFT) | children
        order = np.argsort(keys, axis=1, kind="stable")
        rank = np.empty_like(order)
        np.put_along_axis(rank, order, np.broadcast_to(children, order.shape), axis=1)
        survive = (rank < self.lsize[:, None]) & ~dead
        parent, bits, pm, live_after = assign_slots(survive, hard, metric0, metric1)
        child = (bits ^ np.take_along_axis(hard, parent, axis=1)) & live_after

        # Normalization
        smallest = np.where(live_after, pm, FAR).min(axis=1)
        pm = np.where(live_after, pm - smallest[:, None], 0)
        offset = np.minimum(self.offset + smallest, tables.METRIC_MAX)

        column = rows[:, None]
        self.live = np.where(column, live_after, live)
        self.pm = np.where(column, pm, self.pm)
        self.offset = np.where(rows, offset, self.offset)
        parent = np.where(column, parent, SLOT_INDEX)
        bits = np.where(column, bits, 0).astype(np.uint8)
        child = np.where(column, child, 0).astype(np.uint8)
        extra = self._permute(parent, level, first_leaf, extra)
        return parent, bits, child, extra

    def _record(self, rows, kind, level, first_leaf, parent, bits, end, beta=None, u=None):
        index = np.flatnonzero(rows)
        if self.trace and index.size:
            step = self.steps[index]
            data = self.trace_data
            live = self.live[index]
            data["kind"][step, index] = kind
            data["leaf"][step, index] = first_leaf
            data["level"][step, index] = level
            data["end"][step, index] = end if np.isscalar(end) else end[index]
            data["live"][step, index] = live
            data["parent"][step, index] = np.where(live, parent[index], 0)
            data["bits"][step, index] = np.where(live, bits[index], 0)
            data["pm"][step, index] = np.where(live, self.pm[index], 0)
            data["offset"][step, index] = self.offset[index]
            data["flag"][step, index] = self.flag[index] & live
            data["mask"][step, index] = np.where(live, self.mask[index], 0)
            passing = self.flag[index] & (self.mask[index] != 0) & live
            data["passing"][step, index] = passing.any(axis=1)
            if beta is not None:
                weights = 1 << np.arange(beta.shape[2])
                ending = (end if np.isscalar(end) else end[index])
                ending = np.broadcast_to(ending, index.shape)[:, None]
                packed_beta = (beta[index].astype(np.int64) * weights).sum(axis=2)
                packed_u = (u[index].astype(np.int64) * weights).sum(axis=2)
                data["beta"][step, index] = np.where(ending & live, packed_beta, 0)
                data["u"][step, index] = np.where(ending & live, packed_u, 0)
        self.steps[index] += 1

    # CRC STATE

    def _commit(self, rows, first_leaf, u):
        """Information bits of a leaf or node to the CRC state of the rows that end it."""
        size = u.shape[2]
        leaves = range(first_leaf, first_leaf + size)
        frozen = self.frozen[:, first_leaf : first_leaf + size]
        coded = self.coded_index[:, first_leaf : first_leaf + size]
        info = rows[:, None] & ~frozen
        if not info.any():
            return

        # PC register, R((n + 1) mod 5) toggled by every information bit 1
        if self.has_pc:
            for offset, leaf in enumerate(leaves):
                toggle = info[:, offset, None] & (u[:, :, offset] != 0)
                self.register ^= toggle.astype(np.int64) << ((leaf + 1) % PC_REG_WIDTH)
        if self.node_end_crc:
            for offset, _ in enumerate(leaves):
                self._payload_bit(info[:, offset], coded[:, offset], u[:, :, offset])
            for offset, _ in enumerate(leaves):
                self._crc_bit(info[:, offset], coded[:, offset], u[:, :, offset])
        else:
            for offset, _ in enumerate(leaves):
                self._payload_bit(info[:, offset], coded[:, offset], u[:, :, offset])
                self._crc_bit(info[:, offset], coded[:, offset], u[:, :, offset])

        # Escalation and early termination
        checked = (info & (coded >= self.a[:, None])).any(axis=1)
        if not checked.any():
            return
        passing = self.flag & (self.mask != 0) & self.live
        absolute = np.minimum(self.offset[:, None] + self.pm, tables.METRIC_MAX)
        best = np.where(self.live, self.pm * SLOTS + SLOT_INDEX, FAR).argmin(axis=1)
        rows_all = np.arange(self.batch)
        best_metric = absolute[rows_all, best]
        passed = checked & passing.any(axis=1) & ~self.esc_valid
        self.check_metric = np.where(passed, best_metric, self.check_metric)
        newly = checked & ~passing.any(axis=1) & ~self.esc_valid
        if newly.any():
            hit = np.flatnonzero(newly)
            flag = self.flag[hit, best[hit]]
            saturated = best_metric[hit] >= tables.METRIC_MAX
            growth = np.maximum(best_metric[hit] - self.check_metric[hit], 0)
            self.esc_best[hit] = best_metric[hit]
            self.esc_flag[hit] = flag
            self.esc_metric[hit] = np.where(flag | saturated, tables.METRIC_MAX, growth)
            self.esc_valid[hit] = True
            self.stop_leaf[hit] = first_leaf + size - 1
            self.stop_step[hit] = self.steps[hit]
            self.stopped[hit[self.early_termination[hit]]] = True

    def _payload_bit(self, rows, coded, bits):
        rows = np.flatnonzero(rows & (coded < self.a))
        if rows.size == 0:
            return
        remainders = tables.monomial_remainders()
        contribution = remainders[self.a[rows] + 23 - coded[rows]]
        for width in np.unique(self.uci_crc[rows]) if self.has_uci else ():
            if width:
                group = self.uci_crc[rows] == width
                table = tables.uci_monomial_remainders(int(width))
                contribution[group] = table[self.a[rows[group]] + width - 1 - coded[rows[group]]]
        self.remainder[rows] ^= np.where(bits[rows] != 0, contribution[:, None], 0)
        self.payload[rows, :, coded[rows]] = bits[rows]

    def _crc_bit(self, rows, coded, bits):
        rows = np.flatnonzero(rows & (coded >= self.a))
        if rows.size == 0:
            return
        crc_bit = coded[rows] - self.a[rows]
        decided = bits[rows].astype(np.int64)
        shift = self.crc_width[rows] - 1 - crc_bit
        expected = (self.remainder[rows] >> shift[:, None]) & 1
        low = (crc_bit < 8) | self.pbch[rows] | self.uci[rows]
        self.flag[rows] &= np.where(low[:, None], decided == expected, True)
        rnti_position = np.clip(crc_bit - 8, 0, 15)
        rnti_bit = self.rnti_bits[rows, :, rnti_position]  # rows x 8 RNTIs
        match = decided[:, :, None] == (expected[:, :, None] ^ rnti_bit[:, None, :])
        keep_mask = (match.astype(np.int64) << np.arange(SLOTS)).sum(axis=2)
        self.mask[rows] &= np.where(low[:, None], 0xFF, keep_mask)

    # LEAF

    def _leaf(self, leaf, rows):
        lam = self.llr[0][:, :, 0].astype(np.int64)
        pc = rows & self.pc[:, leaf]
        frozen = rows & self.frozen[:, leaf] & ~pc
        info = rows & ~self.frozen[:, leaf]
        identity = np.broadcast_to(SLOT_INDEX, self.live.shape)
        zero = np.zeros((self.batch, SLOTS), dtype=np.uint8)
        if frozen.any():
            self._metric_step(frozen, np.where(lam < 0, -lam, 0))
            self._record(frozen, METRIC_STEP, 0, leaf, identity, zero, True)
        bits = zero
        if pc.any():
            value = (self.register >> ((leaf + 1) % PC_REG_WIDTH)) & 1
            self._metric_step(pc, np.where(value != (lam < 0), np.abs(lam), 0))
            self._record(pc, METRIC_STEP, 0, leaf, identity, zero, True)
            bits = np.where(pc[:, None], value, 0).astype(np.uint8)
        if info.any():
            parent, forked, _, _ = self._fork_step(info, np.abs(lam), lam < 0, 0, leaf)
            bits = np.where(info[:, None], forked, bits).astype(np.uint8)
            self._commit(info, leaf, bits[:, :, None])
            self._record(info, FORK_STEP, 0, leaf, parent, bits, True)
        self.sums[0] = bits[:, :, None]

    # FAST NODES

    def _fast(self, level, first_leaf, rows, classes):
        """Decode the rows' classified nodes as units and return their partial sums."""
        size = 1 << level
        alpha = self.llr[level].astype(np.int64)
        hard = (alpha < 0).astype(np.uint8)
        magnitude = np.abs(alpha)
        order = np.argsort(magnitude, axis=2, kind="stable")
        beta = np.zeros_like(hard)
        identity = np.broadcast_to(SLOT_INDEX, self.live.shape)
        zero = np.zeros((self.batch, SLOTS), dtype=np.uint8)
        negative = (magnitude * hard).sum(axis=2)
        positive = (magnitude * (alpha > 0)).sum(axis=2)
        lsize = self.lsize

        def ending(last_rows, beta):
            u = polar_transform(beta)
            self._commit(last_rows, first_leaf, u)
            return u

        # Rate-0
        group = rows & (classes == fastnode.RATE0)
        if group.any():
            self._metric_step(group, negative)
            self._record(group, METRIC_STEP, level, first_leaf, identity, zero, True,
                         beta, beta)

        # Repetition
        group = rows & (classes == fastnode.REP)
        if group.any():
            self._metric_step(group, np.minimum(negative, positive))
            self._record(group, METRIC_STEP, level, first_leaf, identity, zero, False)
            state = [hard, magnitude, order, beta]
            parent, bits, _, state = self._fork_step(
                group, np.abs(negative - positive), positive < negative, level, first_leaf,
                state)
            hard, magnitude, order, beta = state
            beta = np.where(group[:, None, None], bits[:, :, None], beta).astype(np.uint8)
            u = ending(group, beta)
            self._record(group, FORK_STEP, level, first_leaf, parent, bits, True, beta, u)

        # Rate-1 and SPC share the flips along the reliability order
        rate1 = rows & (classes == fastnode.RATE1)
        spc = rows & (classes == fastnode.SPC)
        group = rate1 | spc
        if group.any():
            beta = np.where(group[:, None, None], hard, beta).astype(np.uint8)
            first = order[:, :, 0]
            parity = np.bitwise_xor.reduce(hard, axis=2)
            if spc.any():
                weakest = np.take_along_axis(magnitude, first[:, :, None], axis=2)[:, :, 0]
                self._metric_step(spc, parity * weakest)
                flip = (spc[:, None] & (parity != 0)).astype(np.uint8)
                np.put_along_axis(
                    beta, first[:, :, None],
                    np.take_along_axis(beta, first[:, :, None], axis=2) ^ flip[:, :, None],
                    axis=2)
                self._record(spc, METRIC_STEP, level, first_leaf, identity, zero, False)
            forks = np.where(rate1, np.minimum(lsize - 1, size), np.minimum(lsize, size) - 1)
            steps = np.where(group, forks, 0)
            for t in range(int(steps.max())):
                active = group & (t < steps)
                position = np.where(rate1[:, None], order[:, :, min(t, size - 1)],
                                    order[:, :, min(t + 1, size - 1)])
                first = order[:, :, 0]
                mag_t = np.take_along_axis(magnitude, position[:, :, None], axis=2)[:, :, 0]
                mag_0 = np.take_along_axis(magnitude, first[:, :, None], axis=2)[:, :, 0]
                hard_t = np.take_along_axis(hard, position[:, :, None], axis=2)[:, :, 0]
                hard_0 = np.take_along_axis(hard, first[:, :, None], axis=2)[:, :, 0]
                beta_0 = np.take_along_axis(beta, first[:, :, None], axis=2)[:, :, 0]
                spc_cost = np.where(beta_0 == hard_0, mag_t + mag_0, mag_t - mag_0)
                cost = np.where(rate1[:, None], mag_t, spc_cost)
                state = [hard, magnitude, order, beta]
                parent, bits, child, state = self._fork_step(
                    active, cost, hard_t, level, first_leaf, state)
                hard, magnitude, order, beta = state

                # Child 1 flips its position, and for SPC also the weakest position
                position = np.where(rate1[:, None], order[:, :, min(t, size - 1)],
                                    order[:, :, min(t + 1, size - 1)])
                first = order[:, :, 0]
                flip = child & active[:, None]
                np.put_along_axis(
                    beta, position[:, :, None],
                    np.take_along_axis(beta, position[:, :, None], axis=2) ^ flip[:, :, None],
                    axis=2)
                flip0 = flip & spc[:, None]
                np.put_along_axis(
                    beta, first[:, :, None],
                    np.take_along_axis(beta, first[:, :, None], axis=2) ^ flip0[:, :, None],
                    axis=2)
                last_rows = active & (t == steps - 1)
                u = ending(last_rows, beta)
                self._record(active, FORK_STEP, level, first_leaf, parent, bits, last_rows,
                             beta, u)
        return beta

    # TREE WALK

    def _node(self, level, first_leaf, todo):
        todo = todo & ~self.stopped
        size = 1 << level
        if not todo.any():
            self.sums[level] = np.zeros((self.batch, SLOTS, size), dtype=np.uint8)
            return
        if level == 0:
            self._leaf(first_leaf, todo)
            return
        here = np.zeros(self.batch, dtype=bool)
        if level in self.classes:
            classes = self.classes[level][:, first_leaf >> level]
            here = todo & (classes != fastnode.SPLIT)
            if here.any():
                beta = self._fast(level, first_leaf, here, classes)
        rest = todo & ~here
        if not rest.any():
            self.sums[level] = beta
            return

        half = size // 2
        alpha = self.llr[level]
        self.llr[level - 1] = self.f_node(alpha[..., :half], alpha[..., half:])
        self._node(level - 1, first_leaf, rest)
        self.left_sums[level - 1] = self.sums[level - 1]

        alpha = self.llr[level]
        self.llr[level - 1] = self.g_node(
            alpha[..., :half], alpha[..., half:], self.left_sums[level - 1]
        )
        self._node(level - 1, first_leaf + half, rest)
        right = self.sums[level - 1]
        sums = np.concatenate([self.left_sums[level - 1] ^ right, right], axis=2)
        if here.any():
            sums = np.where(here[:, None, None], beta, sums)
        self.sums[level] = sums

    def run(self):
        self._reset()
        self._node(self.n_log2, 0, np.ones(self.batch, dtype=bool))

        # Final check
        passing = self.flag & (self.mask != 0) & self.live
        found = passing.any(axis=1)
        keys = np.where(passing, self.pm * SLOTS + SLOT_INDEX, 1 << 40)
        winner = keys.argmin(axis=1)
        rows = np.arange(self.batch)
        winner_mask = self.mask[rows, winner]
        lowest = winner_mask & -winner_mask
        rnti_idx = np.where(found, np.log2(np.maximum(lowest, 1)).astype(np.int64), 0)
        payload = np.where(found[:, None], self.payload[rows, winner], 0).astype(np.uint8)
        winner_metric = np.minimum(self.offset + self.pm[rows, winner], tables.METRIC_MAX)
        metric = np.where(found, winner_metric, self.esc_metric)
        result = DecodeResult(
            found=found,
            rnti_idx=rnti_idx,
            payload=payload,
            metric=metric,
            esc_valid=self.esc_valid.copy(),
            esc_metric=np.where(self.esc_valid, self.esc_metric, 0),
            stop_leaf=self.stop_leaf.copy(),
            esc_flag=self.esc_valid & self.esc_flag,
            esc_best=np.where(self.esc_valid, self.esc_best, 0),
            steps=self.steps.copy(),
            stop_step=np.where(self.esc_valid, self.stop_step, self.steps - 1),
        )
        if self.trace:
            result.trace = self.trace_data
        return result


def decode(channel, codes, lsize, rnti, rnti_mask, trace=False, early_termination=None,
           fast_nodes=None, node_end_crc=None, pbch=None):
    """Decode a batch with one mother code size, one Code per codeword. Rows flagged in pbch
    take the PBCH CRC rule."""
    frozen = np.stack([code.frozen for code in codes])
    a_values = np.array([code.a for code in codes])
    coded = leaf_codes(codes)
    decoder = ListDecoder(channel, frozen, coded, a_values, lsize, rnti, rnti_mask, trace,
                          early_termination, fast_nodes, node_end_crc, pbch)
    return decoder.run()


def decode_grouped(channels, codes, lsize, rnti, rnti_mask, chunk=1024, early_termination=False,
                   pbch=False):
    """Decode codewords of mixed sizes, grouping them by N, and return per-codeword results."""
    count = len(codes)
    lsize = np.broadcast_to(np.asarray(lsize), (count,))
    rnti = np.asarray(rnti).reshape(count, SLOTS)
    rnti_mask = np.broadcast_to(np.asarray(rnti_mask), (count,))
    early_termination = np.broadcast_to(np.asarray(early_termination), (count,))
    pbch = np.broadcast_to(np.asarray(pbch, dtype=bool), (count,))
    found = np.zeros(count, dtype=bool)
    rnti_idx = np.zeros(count, dtype=np.int64)
    payload = np.zeros((count, tables.A_MAX), dtype=np.uint8)
    metric = np.zeros(count, dtype=np.int64)
    esc_valid = np.zeros(count, dtype=bool)
    esc_metric = np.zeros(count, dtype=np.int64)
    stop_leaf = np.zeros(count, dtype=np.int64)
    esc_flag = np.zeros(count, dtype=bool)
    esc_best = np.zeros(count, dtype=np.int64)
    sizes = np.array([code.size for code in codes])
    for size in np.unique(sizes):
        members = np.flatnonzero(sizes == size)
        for start in range(0, members.size, chunk):
            part = members[start : start + chunk]
            channel = np.stack([np.asarray(channels[i]) for i in part])
            result = decode(channel, [codes[i] for i in part], lsize[part], rnti[part],
                            rnti_mask[part], early_termination=early_termination[part],
                            pbch=pbch[part])
            found[part] = result.found
            rnti_idx[part] = result.rnti_idx
            payload[part] = result.payload
            metric[part] = result.metric
            esc_valid[part] = result.esc_valid
            esc_metric[part] = result.esc_metric
            stop_leaf[part] = result.stop_leaf
            esc_flag[part] = result.esc_flag
            esc_best[part] = result.esc_best
    return DecodeResult(found, rnti_idx, payload, metric, esc_valid, esc_metric, stop_leaf,
                        esc_flag, esc_best)
