import numpy as np
import py3gpp

from atl_model import polar, tables

PM_MAX = 4095
METRIC_MAX = 65535


def f_scalar(a, b):
    magnitude = min(abs(a), abs(b))
    return -magnitude if (a < 0) != (b < 0) else magnitude


def g_scalar(a, b, u):
    return max(-127, min(127, b - a if u else b + a))


def node_input(alpha, first, size, decided):
    """LLRs at the root of a node, recomputed from the channel and the path's earlier bits."""
    if len(alpha) == size:
        return list(alpha)
    half = len(alpha) // 2
    left, right = alpha[:half], alpha[half:]
    if first < half:
        return node_input([f_scalar(a, b) for a, b in zip(left, right)], first, size,
                          decided[:half])
    beta = polar.polar_transform(decided[:half])
    child = [g_scalar(a, b, int(u)) for a, b, u in zip(left, right, beta)]
    return node_input(child, first - half, size, decided[half:])


def transform(bits):
    """u G over a list, the same in both directions."""
    if len(bits) == 1:
        return list(bits)
    half = len(bits) // 2
    left = transform(bits[:half])
    right = transform(bits[half:])
    return [x ^ y for x, y in zip(left, right)] + right


def node_class(frozen):
    size = len(frozen)
    if size == 1:
        return "frozen" if frozen[0] else "info"
    if all(frozen):
        return "rate0"
    if not any(frozen):
        return "rate1"
    if all(frozen[:-1]) and not frozen[-1]:
        return "rep"
    if size >= 4 and frozen[0] and not any(frozen[1:]):
        return "spc"
    return None


def walk(frozen, first, size, fast, pc=frozenset()):
    """Leaves and classified nodes in decoding order, the largest node first. A node that
    holds a PC leaf is split down to its leaves."""
    if size == 1 and first in pc:
        return [(first, 1, "pc")]
    holds_pc = any(first <= leaf < first + size for leaf in pc)
    if size == 1 or (fast and size <= 16 and not holds_pc):
        kind = node_class(frozen[first : first + size])
        if kind is not None:
            return [(first, size, kind)]
    half = size // 2
    return walk(frozen, first, half, fast, pc) + walk(frozen, first + half, half, fast, pc)


class ScalarDecoder:
    """One codeword, one path at a time, following the decoding rules literally."""

    def __init__(self, chan, code, lsize, rntis, rnti_mask, et=False, fast=True,
                 node_end_crc=True, uci_width=0, pc=()):
        self.chan = [int(value) for value in chan]
        self.frozen = [bool(value) for value in code.frozen]
        self.a = code.a
        self.lsize = lsize
        self.rntis = rntis
        self.et = et
        self.fast = fast
        self.node_end_crc = node_end_crc
        self.uci_width = uci_width
        self.pc = frozenset(int(leaf) for leaf in pc)
        if uci_width:
            rnti_mask = 1
        self.coded = {int(position): int(code.pi[j]) for j, position in enumerate(code.info)}
        self.remainders = [int(value) for value in tables.monomial_remainders()]
        start = 0
        for exponent in range(code.a + 24, code.a + 48):
            start ^= self.remainders[exponent]
        # reg is the shifting register y0 .. y4 of TS 38.212 section 5.3.1.2
        self.paths = {0: dict(u=[], pm=0, rem=start, flag=True, mask=rnti_mask,
                              payload=[0] * 140, reg=[0] * 5)}
        self.offset = 0
        self.trace = []
        self.esc = None
        self.check_metric = 0

    # STEPS

    def metric(self, penalties):
        dmin = min(penalties.values())
        for slot, path in self.paths.items():
            path["pm"] = min(path["pm"] + penalties[slot] - dmin, PM_MAX)
        self.offset = min(self.offset + dmin, METRIC_MAX)
        return {slot: slot for slot in self.paths}, {slot: 0 for slot in self.paths}

    def fork(self, costs, hards):
        """Survivors of a fork; returns parents, bits and child indices by slot."""
        children = []
        for slot, path in self.paths.items():
            children.append((path["pm"], slot, 0, hards[slot]))
            children.append((min(path["pm"] + costs[slot], PM_MAX), slot, 1, 1 - hards[slot]))
        children.sort(key=lambda child: (child[0], child[1], child[2]))
        by_parent = {}
        for child in children[: self.lsize]:
            by_parent.setdefault(child[1], []).append(child)
        placed = {}
        for parent_slot, kids in by_parent.items():
            placed[parent_slot] = (parent_slot, min(kids, key=lambda child: child[2]))
        free = [slot for slot in range(8) if slot not in by_parent]
        for parent_slot in sorted(by_parent):
            kids = by_parent[parent_slot]
            if len(kids) == 2:
                placed[free.pop(0)] = (parent_slot, kids[1])
        smallest = min(kid[0] for _, kid in placed.values())
        self.offset = min(self.offset + smallest, METRIC_MAX)
        rebuilt = {}
        for slot, (parent_slot, kid) in placed.items():
            source = self.paths[parent_slot]
            path = dict(source, u=list(source["u"]), payload=list(source["payload"]),
                        reg=list(source["reg"]))
            if "beta" in source:
                path["beta"] = list(source["beta"])
            path["pm"] = kid[0] - smallest
            rebuilt[slot] = path
        self.paths = rebuilt
        parents = {slot: placed[slot][0] for slot in placed}
        bits = {slot: placed[slot][1][3] for slot in placed}
        childs = {slot: placed[slot][1][2] for slot in placed}
        return parents, bits, childs

    def record(self, kind, first, size, parents, bits):
        passing = any(path["flag"] and path["mask"] for path in self.paths.values())
        self.trace.append(dict(
            kind=kind, leaf=first, size=size, live=sorted(self.paths),
            parent={slot: parents[slot] for slot in self.paths},
            bits={slot: bits[slot] for slot in self.paths},
            pm={slot: path["pm"] for slot, path in self.paths.items()},
            offset=self.offset, passing=passing,
        ))

    # CRC STATE

    def payload_bit(self, path, index, bit):
        path["payload"][index] = bit
        if bit:
            path["rem"] ^= self.remainders[self.a + 23 - index]

    def crc_bit(self, path, index, bit):
        r = index - self.a
        if self.uci_width:
            block = np.array(path["payload"][: self.a], dtype=np.int64)
            coded = py3gpp.nrCRCEncode(block, str(self.uci_width)).reshape(-1)
            path["flag"] = path["flag"] and bit == int(coded[index])
            return
        expected = (path["rem"] >> (23 - r)) & 1
        if r < 8:
            path["flag"] = path["flag"] and bit == expected
        else:
            for k in range(8):
                rnti_bit = (self.rntis[k] >> (23 - r)) & 1
                if bit != expected ^ rnti_bit:
                    path["mask"] &= ~(1 << k)

    def commit(self, first, size):
        """Append every path's node bits and update its CRC state; True when the decode stops."""
        leaves = [leaf for leaf in range(first, first + size) if not self.frozen[leaf]]
        for path in self.paths.values():
            path["u"] += transform(path.pop("beta")) if "beta" in path else [0] * size
            for leaf in range(first, first + size):
                register = path["reg"]
                register[:] = register[1:] + register[:1]
                if leaf in self.pc:
                    assert path["u"][leaf] == register[0]
                elif not self.frozen[leaf]:
                    register[0] ^= path["u"][leaf]
            decided = {leaf: path["u"][leaf] for leaf in leaves}
            if self.node_end_crc:
                for leaf in leaves:
                    if self.coded[leaf] < self.a:
                        self.payload_bit(path, self.coded[leaf], decided[leaf])
                for leaf in leaves:
                    if self.coded[leaf] >= self.a:
                        self.crc_bit(path, self.coded[leaf], decided[leaf])
            else:
                for leaf in leaves:
                    if self.coded[leaf] < self.a:
                        self.payload_bit(path, self.coded[leaf], decided[leaf])
                    else:
                        self.crc_bit(path, self.coded[leaf], decided[leaf])
        if self.esc is None and any(self.coded[leaf] >= self.a for leaf in leaves):
            slot = min(self.paths, key=lambda s: (self.paths[s]["pm"], s))
            best = self.paths[slot]
            absolute = min(self.offset + best["pm"], METRIC_MAX)
            if any(path["flag"] and path["mask"] for path in self.paths.values()):
                self.check_metric = absolute
            else:
                refused = best["flag"] or absolute == METRIC_MAX
                value = METRIC_MAX if refused else max(absolute - self.check_metric, 0)
                self.esc = (first + size - 1, len(self.trace), value)
                return self.et
        return False

    # NODES

    def node(self, first, size, kind):
        """Steps of one leaf or node; True when the decode stops after it."""
        inputs = {slot: node_input(self.chan, first, size, path["u"])
                  for slot, path in self.paths.items()}
        view = {}
        for slot, alpha in inputs.items():
            magnitudes = [abs(value) for value in alpha]
            order = sorted(range(size), key=lambda i: (magnitudes[i], i))
            view[slot] = dict(h=[1 if value < 0 else 0 for value in alpha], mag=magnitudes,
                              order=order)

        if kind == "pc":
            values = {slot: path["reg"][1] for slot, path in self.paths.items()}
            penalties = {slot: view[slot]["mag"][0] if values[slot] != view[slot]["h"][0] else 0
                         for slot in view}
            parents, bits = self.metric(penalties)
            for slot, path in self.paths.items():
                path["beta"] = [values[slot]]
            stop = self.commit(first, size)
            self.record("metric", first, size, parents, bits)
            return stop

        if kind in ("frozen", "rate0"):
            penalties = {slot: sum(v["mag"][i] for i in range(size) if v["h"][i])
                         for slot, v in view.items()}
            parents, bits = self.metric(penalties)
            for path in self.paths.values():
                path["beta"] = [0] * size
            stop = self.commit(first, size)
            self.record("metric", first, size, parents, bits)
            return stop

        if kind == "info":
            costs = {slot: view[slot]["mag"][0] for slot in view}
            hards = {slot: view[slot]["h"][0] for slot in view}
            parents, bits, _ = self.fork(costs, hards)
            view = {slot: view[parents[slot]] for slot in self.paths}
            for slot, path in self.paths.items():
                path["beta"] = [bits[slot]]
            stop = self.commit(first, size)
            self.record("fork", first, size, parents, bits)
            return stop

        if kind == "rep":
            sums = {}
            for slot, v in view.items():
                z = sum(v["mag"][i] for i in range(size) if v["h"][i])
                o = sum(v["mag"][i] for i in range(size) if inputs[slot][i] > 0)
                sums[slot] = (z, o)
            parents, bits = self.metric({slot: min(z, o) for slot, (z, o) in sums.items()})
            self.record("metric", first, size, parents, bits)
            costs = {slot: abs(z - o) for slot, (z, o) in sums.items()}
            hards = {slot: 1 if o < z else 0 for slot, (z, o) in sums.items()}
            parents, bits, _ = self.fork(costs, hards)
            for slot, path in self.paths.items():
                path["beta"] = [bits[slot]] * size
            stop = self.commit(first, size)
            self.record("fork", first, size, parents, bits)
            return stop

        for slot, path in self.paths.items():
            path["beta"] = list(view[slot]["h"])
        if kind == "rate1":
            positions = range(0, min(self.lsize - 1, size))
        else:
            positions = range(1, min(self.lsize, size))
            penalties = {}
            for slot, path in self.paths.items():
                v = view[slot]
                parity = sum(v["h"]) & 1
                penalties[slot] = parity * v["mag"][v["order"][0]]
                path["beta"][v["order"][0]] ^= parity
            parents, bits = self.metric(penalties)
            self.record("metric", first, size, parents, bits)
        for t in positions:
            costs, hards = {}, {}
            for slot, path in self.paths.items():
                v = view[slot]
                weakest = v["order"][0]
                position = v["order"][t]
                hards[slot] = v["h"][position]
                if kind == "rate1":
                    costs[slot] = v["mag"][position]
                elif path["beta"][weakest] == v["h"][weakest]:
                    costs[slot] = v["mag"][position] + v["mag"][weakest]
                else:
                    costs[slot] = v["mag"][position] - v["mag"][weakest]
            parents, bits, childs = self.fork(costs, hards)
            view = {slot: view[parents[slot]] for slot in self.paths}
            for slot, path in self.paths.items():
                v = view[slot]
                path["beta"][v["order"][t]] = bits[slot]
                if kind == "spc" and childs[slot]:
                    path["beta"][v["order"][0]] ^= 1
            stop = False
            if t == positions[-1]:
                stop = self.commit(first, size)
            self.record("fork", first, size, parents, bits)
        return stop

    def run(self):
        for first, size, kind in walk(self.frozen, 0, len(self.frozen), self.fast, self.pc):
            if self.node(first, size, kind):
                break
        passing = [(path["pm"], slot) for slot, path in self.paths.items()
                   if path["flag"] and path["mask"]]
        if passing:
            pm, slot = min(passing)
            mask = self.paths[slot]["mask"]
            rnti_idx = (mask & -mask).bit_length() - 1
            return dict(found=True, rnti_idx=rnti_idx, payload=self.paths[slot]["payload"],
                        metric=min(self.offset + pm, METRIC_MAX), esc=self.esc,
                        trace=self.trace)
        return dict(found=False, rnti_idx=0, payload=[0] * 140, metric=self.esc[2], esc=self.esc,
                    trace=self.trace)


def decode_scalar(chan, code, lsize, rntis, rnti_mask, et=False, fast=True, node_end_crc=True,
                  uci_width=0, pc=()):
    return ScalarDecoder(chan, code, lsize, rntis, rnti_mask, et, fast, node_end_crc, uci_width,
                         pc).run()
