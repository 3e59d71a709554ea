from dataclasses import dataclass, field

import numpy as np

from . import tables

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
    stop_leaf: np.ndarray  # leaf of the first check with no passing path, else N - 1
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


def leaf_codes(codes):
    """Per-leaf CRC-coded index c(Pi(j)) for information leaves, -1 for frozen leaves."""
    size = codes[0].size
    table = np.full((len(codes), size), -1, dtype=np.int64)
    for row, code in enumerate(codes):
        table[row, code.info] = code.pi
    return table


class ListDecoder:
    """Bit-exact SC list decoder over a batch of codewords with one mother code size."""

    f_node = staticmethod(f_node)
    g_node = staticmethod(g_node)
    channel_type = np.int16

    def __init__(self, channel, frozen, coded_index, a, lsize, rnti, rnti_mask, trace=False,
                 early_termination=None):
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
        remainders = tables.monomial_remainders()
        for row in range(batch):
            constant = 0
            for exponent in range(self.a[row] + 24, self.a[row] + 48):
                constant ^= int(remainders[exponent])
            self.remainder[row, :] = constant
        self.flag = np.ones((batch, SLOTS), dtype=bool)
        self.mask = np.broadcast_to(self.rnti_mask[:, None], (batch, SLOTS)).copy()
        self.payload = np.zeros((batch, SLOTS, tables.A_MAX), dtype=np.uint8)
        self.esc_valid = np.zeros(batch, dtype=bool)
        self.esc_metric = np.zeros(batch, dtype=np.int64)
        self.stop_leaf = np.full(batch, self.size - 1, dtype=np.int64)
        self.stopped = np.zeros(batch, dtype=bool)
        self.pending_stop = np.zeros(0, dtype=np.int64)
        self.rnti_bits = (self.rnti[:, :, None] >> (15 - np.arange(16))[None, None, :]) & 1
        if self.trace:
            shape = (self.size, batch, SLOTS)
            self.trace_data = {
                "live": np.zeros(shape, dtype=bool),
                "parent": np.zeros(shape, dtype=np.int64),
                "bits": np.zeros(shape, dtype=np.uint8),
                "pm": np.zeros(shape, dtype=np.int64),
                "offset": np.zeros((self.size, batch), dtype=np.int64),
                "passing": np.zeros((self.size, batch), dtype=bool),
            }

    def _permute(self, parent, leaf):
        own = np.arange(self.batch * SLOTS)
        source = (np.arange(self.batch)[:, None] * SLOTS + parent).reshape(-1)
        moved = source != own
        if not moved.any():
            return
        target = own[moved]
        source = source[moved]

        def copy_rows(array):
            if not array.flags.c_contiguous:
                array = array.copy()
            rows = array.reshape(self.batch * SLOTS, -1)
            rows[target] = rows[source]
            return array

        for level in range(1, self.n_log2 + 1):
            if (leaf >> (level - 1)) & 1:
                self.left_sums[level - 1] = copy_rows(self.left_sums[level - 1])
            else:
                self.llr[level] = copy_rows(self.llr[level])
        self.remainder = copy_rows(self.remainder)
        self.flag = copy_rows(self.flag)
        self.mask = copy_rows(self.mask)
        self.payload = copy_rows(self.payload)

    # LEAF

    def _leaf(self, leaf):
        if not self.stopped.any():
            self._decide(leaf)
            return

        # A terminated decode keeps its path list as it was at the failing check
        rows = self.stopped.copy()
        saved = [self.live, self.pm, self.offset, self.flag.copy(), self.mask.copy()]
        self._decide(leaf)
        self.live = np.where(rows[:, None], saved[0], self.live)
        self.pm = np.where(rows[:, None], saved[1], self.pm)
        self.offset = np.where(rows, saved[2], self.offset)
        self.flag = np.where(rows[:, None], saved[3], self.flag)
        self.mask = np.where(rows[:, None], saved[4], self.mask)

    def _decide(self, leaf):
        lam = self.llr[0][:, :, 0].astype(np.int64)
        live = self.live
        frozen = self.frozen[:, leaf]
        magnitude = np.abs(lam)
        hard = (lam < 0).astype(np.uint8)

        # Frozen leaf
        penalty = np.where(lam < 0, magnitude, 0)
        dmin = np.where(live, penalty, 1 << 30).min(axis=1)
        pm_frozen = np.where(live, np.minimum(self.pm + penalty - dmin[:, None], tables.PM_MAX), 0)
        offset_frozen = np.minimum(self.offset + dmin, tables.METRIC_MAX)

        if frozen.all():
            self.pm = pm_frozen
            self.offset = offset_frozen
            bits = np.zeros_like(hard)
            parent = np.broadcast_to(SLOT_INDEX, live.shape)
            self._finish_leaf(leaf, parent, bits)
            return

        # Information leaf, children 2p + c
        metric0 = self.pm
        metric1 = np.minimum(self.pm + magnitude, tables.PM_MAX)
        metrics = np.stack([metric0, metric1], axis=2).reshape(self.batch, 2 * SLOTS)
        dead = np.repeat(~live, 2, axis=1)
        children = np.arange(2 * SLOTS)
        keys = (dead.astype(np.int64) << DEAD_SHIFT) | (metrics << METRIC_SHIFT) | children
        order = np.argsort(keys, axis=1, kind="stable")
        rank = np.empty_like(order)
        np.put_along_axis(rank, order, np.broadcast_to(children, order.shape), axis=1)
        survive = (rank < self.lsize[:, None]) & ~dead
        parent_info, bits_info, pm_info, live_info = assign_slots(
            survive, hard, metric0, metric1
        )

        # Normalization
        smallest = np.where(live_info, pm_info, 1 << 30).min(axis=1)
        pm_info = np.where(live_info, pm_info - smallest[:, None], 0)
        offset_info = np.minimum(self.offset + smallest, tables.METRIC_MAX)

        frozen_column = frozen[:, None]
        self.live = np.where(frozen_column, live, live_info)
        self.pm = np.where(frozen_column, pm_frozen, pm_info)
        self.offset = np.where(frozen, offset_frozen, offset_info)
        parent = np.where(frozen_column, SLOT_INDEX, parent_info)
        bits = np.where(frozen_column, 0, bits_info).astype(np.uint8)
        self._permute(parent, leaf)
        self._crc(leaf, bits, frozen)
        self._finish_leaf(leaf, parent, bits)

    def _crc(self, leaf, bits, frozen):
        coded = self.coded_index[:, leaf]
        payload_leaf = ~frozen & (coded < self.a)
        crc_leaf = ~frozen & (coded >= self.a)
        rows = np.flatnonzero(payload_leaf)
        if rows.size:
            remainders = tables.monomial_remainders()
            contribution = remainders[self.a[rows] + 23 - coded[rows]]
            self.remainder[rows] ^= np.where(bits[rows] != 0, contribution[:, None], 0)
            self.payload[rows, :, coded[rows]] = bits[rows]
        rows = np.flatnonzero(crc_leaf)
        if rows.size == 0:
            return
        crc_bit = coded[rows] - self.a[rows]
        decided = bits[rows].astype(np.int64)
        expected = (self.remainder[rows] >> (23 - crc_bit)[:, None]) & 1
        low = crc_bit < 8
        flag_ok = decided == expected
        self.flag[rows] &= np.where(low[:, None], flag_ok, True)
        rnti_position = np.clip(crc_bit - 8, 0, 15)
        rnti_bit = self.rnti_bits[rows, :, rnti_position]  # rows x 8 RNTIs
        match = decided[:, :, None] == (expected[:, :, None] ^ rnti_bit[:, None, :])
        keep_mask = (match.astype(np.int64) << np.arange(SLOTS)).sum(axis=2)
        self.mask[rows] &= np.where(low[:, None], 0xFF, keep_mask)

        passing = self.flag[rows] & (self.mask[rows] != 0) & self.live[rows]
        newly = ~passing.any(axis=1) & ~self.esc_valid[rows]
        if newly.any():
            hit = rows[newly]
            absolute = np.minimum(self.offset[hit, None] + self.pm[hit], tables.METRIC_MAX)
            self.esc_metric[hit] = np.where(self.live[hit], absolute, 1 << 30).min(axis=1)
            self.esc_valid[hit] = True
            self.stop_leaf[hit] = leaf
            self.pending_stop = hit[self.early_termination[hit]]

    def _finish_leaf(self, leaf, parent, bits):
        self.sums[0] = bits[:, :, None]
        if self.pending_stop.size:
            self.stopped[self.pending_stop] = True
            self.pending_stop = self.pending_stop[:0]
        if self.trace:
            live = self.live
            self.trace_data["live"][leaf] = live
            self.trace_data["parent"][leaf] = np.where(live, parent, 0)
            self.trace_data["bits"][leaf] = np.where(live, bits, 0)
            self.trace_data["pm"][leaf] = np.where(live, self.pm, 0)
            self.trace_data["offset"][leaf] = self.offset
            self.trace_data["passing"][leaf] = (self.flag & (self.mask != 0) & live).any(axis=1)

    # TREE WALK

    def _node(self, level, first_leaf):
        if level == 0:
            self._leaf(first_leaf)
            return
        half = 1 << (level - 1)
        alpha = self.llr[level]
        self.llr[level - 1] = self.f_node(alpha[..., :half], alpha[..., half:])
        self._node(level - 1, first_leaf)
        self.left_sums[level - 1] = self.sums[level - 1]

        alpha = self.llr[level]
        self.llr[level - 1] = self.g_node(
            alpha[..., :half], alpha[..., half:], self.left_sums[level - 1]
        )
        self._node(level - 1, first_leaf + half)
        right = self.sums[level - 1]
        self.sums[level] = np.concatenate([self.left_sums[level - 1] ^ right, right], axis=2)

    def run(self):
        self._reset()
        self._node(self.n_log2, 0)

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
        )
        if self.trace:
            result.trace = self.trace_data
        return result


def decode(channel, codes, lsize, rnti, rnti_mask, trace=False, early_termination=None):
    """Decode a batch with one mother code size, one Code per codeword."""
    frozen = np.stack([code.frozen for code in codes])
    a_values = np.array([code.a for code in codes])
    coded = leaf_codes(codes)
    decoder = ListDecoder(channel, frozen, coded, a_values, lsize, rnti, rnti_mask, trace,
                          early_termination)
    return decoder.run()


def decode_grouped(channels, codes, lsize, rnti, rnti_mask, chunk=1024, early_termination=False):
    """Decode codewords of mixed sizes, grouping them by N, and return per-codeword results."""
    count = len(codes)
    lsize = np.broadcast_to(np.asarray(lsize), (count,))
    rnti = np.asarray(rnti).reshape(count, SLOTS)
    rnti_mask = np.broadcast_to(np.asarray(rnti_mask), (count,))
    early_termination = np.broadcast_to(np.asarray(early_termination), (count,))
    found = np.zeros(count, dtype=bool)
    rnti_idx = np.zeros(count, dtype=np.int64)
    payload = np.zeros((count, tables.A_MAX), dtype=np.uint8)
    metric = np.zeros(count, dtype=np.int64)
    esc_valid = np.zeros(count, dtype=bool)
    esc_metric = np.zeros(count, dtype=np.int64)
    stop_leaf = np.zeros(count, dtype=np.int64)
    sizes = np.array([code.size for code in codes])
    for size in np.unique(sizes):
        members = np.flatnonzero(sizes == size)
        for start in range(0, members.size, chunk):
            part = members[start : start + chunk]
            channel = np.stack([np.asarray(channels[i]) for i in part])
            result = decode(channel, [codes[i] for i in part], lsize[part], rnti[part],
                            rnti_mask[part], early_termination=early_termination[part])
            found[part] = result.found
            rnti_idx[part] = result.rnti_idx
            payload[part] = result.payload
            metric[part] = result.metric
            esc_valid[part] = result.esc_valid
            esc_metric[part] = result.esc_metric
            stop_leaf[part] = result.stop_leaf
    return DecodeResult(found, rnti_idx, payload, metric, esc_valid, esc_metric, stop_leaf)
