import numpy as np

from . import decoder, polar, tables, uci


def boxplus(left, right):
    sign = np.where((left < 0) ^ (right < 0), -1.0, 1.0)
    magnitude = np.minimum(np.abs(left), np.abs(right))
    correction = np.log1p(np.exp(-np.abs(left + right))) - np.log1p(np.exp(-np.abs(left - right)))
    return sign * magnitude + correction


def g_float(left, right, beta):
    return np.where(beta != 0, right - left, right + left)


class FloatListDecoder(decoder.ListDecoder):
    """Floating-point CA-SCL with exact f and log-likelihood path metrics, leaf by leaf."""

    f_node = staticmethod(boxplus)
    g_node = staticmethod(g_float)
    channel_type = np.float64
    fast_nodes = False
    plain_crc = False  # CRC24C with no leading ones and no RNTI, as on the PBCH

    def _reset(self):
        super()._reset()
        self.pm = np.zeros((self.batch, decoder.SLOTS))
        self.payload = np.zeros((self.batch, decoder.SLOTS, tables.K_MAX), dtype=np.uint8)

    def _leaf(self, leaf, rows):
        lam = self.llr[0][:, :, 0]
        live = self.live
        frozen = self.frozen[:, leaf]
        magnitude = np.abs(lam)
        hard = (lam < 0).astype(np.uint8)

        # A PC leaf is frozen to the path's parity value instead of 0
        tap = (leaf + 1) % uci.PC_REG_WIDTH
        value = np.where(self.pc[:, leaf, None], (self.register >> tap) & 1, 0).astype(np.uint8)
        signed = np.where(value != 0, -lam, lam)
        pm_frozen = np.where(live, self.pm + np.logaddexp(0.0, -signed), 0.0)
        if frozen.all():
            self.pm = pm_frozen
            self.sums[0] = value[:, :, None]
            return

        # Fork
        metric0 = self.pm + np.logaddexp(0.0, -magnitude)
        metric1 = metric0 + magnitude
        metrics = np.stack([metric0, metric1], axis=2).reshape(self.batch, 2 * decoder.SLOTS)
        dead = np.repeat(~live, 2, axis=1)
        metrics = np.where(dead, np.inf, metrics)
        order = np.argsort(metrics, axis=1, kind="stable")
        rank = np.empty_like(order)
        children = np.arange(2 * decoder.SLOTS)
        np.put_along_axis(rank, order, np.broadcast_to(children, order.shape), axis=1)
        survive = (rank < self.lsize[:, None]) & ~dead
        parent, bits, pm_info, live_info = decoder.assign_slots(survive, hard, metric0, metric1)

        frozen_column = frozen[:, None]
        self.live = np.where(frozen_column, live, live_info)
        self.pm = np.where(frozen_column, pm_frozen, pm_info)
        parent = np.where(frozen_column, decoder.SLOT_INDEX, parent)
        bits = np.where(frozen_column, 0, bits).astype(np.uint8)
        self._permute(parent, 0, leaf)
        self.register ^= (bits.astype(np.int64) & ~frozen_column) << tap
        bits = np.where(frozen_column, value, bits).astype(np.uint8)
        rows = np.flatnonzero(~frozen)
        self.payload[rows, :, self.coded_index[rows, leaf]] = bits[rows]
        self.sums[0] = bits[:, :, None]

    def run(self):
        self._reset()
        self._node(self.n_log2, 0, np.ones(self.batch, dtype=bool))

        # CRC-aided choice among the final list
        passing = np.zeros((self.batch, decoder.SLOTS), dtype=bool)
        for a in np.unique(self.a[self.uci]):
            rows = np.flatnonzero((self.a == a) & self.uci)
            k = a + uci.crc_width(a)
            blocks = self.payload[rows, :, :k].reshape(-1, k)
            match = (uci.attach_crc(blocks[:, :a]) == blocks).all(axis=1)
            passing[rows] = match.reshape(rows.size, decoder.SLOTS) & self.live[rows]
        for a in np.unique(self.a[~self.uci]):
            rows = np.flatnonzero((self.a == a) & ~self.uci)
            blocks = self.payload[rows, :, : a + tables.CRC_WIDTH].reshape(-1, a + tables.CRC_WIDTH)
            rntis = np.repeat(self.rnti[rows, 0], decoder.SLOTS)
            if self.plain_crc:
                expected = plain_crc_attach(blocks[:, :a])
            else:
                expected = polar.crc_attach_batch(blocks[:, :a], rntis)
            match = (expected == blocks).all(axis=1).reshape(rows.size, decoder.SLOTS)
            passing[rows] = match & self.live[rows]
        found = passing.any(axis=1)
        winner = np.where(passing, self.pm, np.inf).argmin(axis=1)
        payload = self.payload[np.arange(self.batch), winner, : tables.A_MAX]
        return found, np.where(found[:, None], payload, 0)


def decode_float_uci(channel, codes, lsize):
    """Float CA-SCL with PC leaves over a batch of UCI codes with one mother code size."""
    constructions = [uci.construction(code) for code in codes]
    frozen = np.stack([cons.frozen for cons in constructions])
    coded = np.full(frozen.shape, -1, dtype=np.int64)
    for row, cons in enumerate(constructions):
        coded[row, cons.info] = np.arange(cons.info.size)
    count = len(codes)
    peer = FloatListDecoder(channel, frozen, coded, np.array([code.a for code in codes]), lsize,
                            np.zeros((count, decoder.SLOTS), dtype=np.int64),
                            np.ones(count, dtype=np.int64),
                            uci_crc=[code.crc_width for code in codes],
                            pc=np.stack([cons.pc for cons in constructions]))
    return peer.run()


def plain_crc_attach(payloads):
    """Payloads followed by CRC24C over the payload alone."""
    payloads = np.asarray(payloads, dtype=np.uint8)
    matrix, _, _, _ = tables.crc_generator(payloads.shape[1])
    crc = (payloads.astype(np.int64) @ matrix.astype(np.int64)) & 1
    return np.concatenate([payloads, crc.astype(np.uint8)], axis=1)


def decode_float(channel, codes, lsize, rnti, plain_crc=False):
    """Float CA-SCL over a batch with one mother code size; one RNTI per codeword.

    With plain_crc the final list is checked by the PBCH CRC and the RNTIs are ignored.
    """
    frozen = np.stack([code.frozen for code in codes])
    a_values = np.array([code.a for code in codes])
    coded = decoder.leaf_codes(codes)
    rnti = np.asarray(rnti, dtype=np.int64)
    table = np.zeros((len(codes), decoder.SLOTS), dtype=np.int64)
    table[:, 0] = rnti
    peer = FloatListDecoder(channel, frozen, coded, a_values, lsize, table, np.ones(len(codes)))
    peer.plain_crc = plain_crc
    return peer.run()
