#!/usr/bin/env python3

import argparse
import random
import sys

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.helper import polar_precode_interleave

CRC_WIDTH = 24
FLAG_BITS = 8
PM_MAX = 4095
METRIC_MAX = 65535
RNTI_NUM = 8
SLOTS = 8
NODE_MAX = 16
A_MIN = 12
A_MAX = 140
MAP_SPACING = 3

JOB_KINDS = ("clean", "clean", "error", "lost", "other_rnti", "noise", "partial")
# A "masked" PBCH word carries an RNTI in CRC bits 8 to 23, which a DCI check would take as
# masked bits; "zero" is the all-zero word, whose PBCH CRC is zero
PBCH_KINDS = ("clean", "error", "masked", "lost", "zero", "noise", "partial", "clean")
PBCH_A = 32
PBCH_EVERY = 4  # one PBCH job after every fourth DCI job
# UCI jobs take the 6-bit CRC up to A = 19 and the 11-bit one above, with no RNTI and no
# interleaver. The first ones sit at both sides of that edge and at both ends of A, each once
# clean and once damaged.
UCI_KINDS = ("clean", "error", "lost", "noise", "partial", "zero", "clean")
UCI_EDGES = ((19, "clean"), (20, "clean"), (12, "clean"), (140, "clean"),
             (19, "error"), (20, "error"), (12, "noise"), (140, "error"))
UCI_EDGE_SIZES = (12, 19, 20, 140)
UCI_EVERY = 4  # one UCI job after every fourth DCI job, two after the PBCH ones
UCI_SHORT_A_MAX = 19
PC_WIDTH = 5
NODE_MAX_LOG2 = 4

# Escalation metric kinds as the testbench reads them, and the refusals the run must reach
ESC_TOKENS = {None: "none", "growth": "growth", "growth from 0": "growth_from_0",
              "refused on RNTI bits": "refused_rnti", "saturated": "refused_saturated"}
REFUSALS = ("refused on RNTI bits", "saturated")

_crc_cache = {}


def crc_bits(payload, rnti):
    """The 24 CRC bits of a payload, MSB first, after the RNTI mask."""
    key = (tuple(payload), rnti)
    if key not in _crc_cache:
        block = np.array([1] * CRC_WIDTH + list(payload), dtype=int)
        coded = nrCRCEncode(block, "24C", rnti).flatten()
        _crc_cache[key] = [int(b) for b in coded[-CRC_WIDTH:]]
    return _crc_cache[key]


def pbch_crc_bits(payload):
    """The 24 CRC bits of a PBCH payload, MSB first: CRC24C with no leading ones and no mask."""
    key = ("pbch", tuple(payload))
    if key not in _crc_cache:
        coded = nrCRCEncode(np.array(payload, dtype=int), "24C").flatten()
        _crc_cache[key] = [int(b) for b in coded[-CRC_WIDTH:]]
    return _crc_cache[key]


def uci_crc_bits(payload):
    """The 6 or 11 CRC bits of a UCI payload, MSB first, from zero and with no mask."""
    key = ("uci", tuple(payload))
    if key not in _crc_cache:
        poly = "6" if len(payload) <= UCI_SHORT_A_MAX else "11"
        width = int(poly)
        coded = nrCRCEncode(np.array(payload, dtype=int), poly).flatten()
        _crc_cache[key] = [int(b) for b in coded[-width:]]
    return _crc_cache[key]


def rnti_bit(rnti, index):
    """Bit of an RNTI counted from its MSB."""
    return (rnti >> (15 - index)) & 1


class Path:
    def __init__(self, a, mask, pbch=False, uci=False):
        self.payload = [0] * a
        self.flag = 1
        self.mask = mask
        self.pbch = pbch
        self.uci = uci
        self.pc = 0  # parity register, bit j toggled by information leaves n = j - 1 mod 5

    def clone(self):
        other = Path(0, self.mask, self.pbch, self.uci)
        other.payload = list(self.payload)
        other.flag = self.flag
        other.pc = self.pc
        return other

    def passes(self):
        return self.flag == 1 and (self.pbch or self.uci or self.mask != 0)


def absorb(path, bit, position, a, rntis):
    """Apply one information bit; the partial remainder uses the payload bits seen so far."""
    if position < a:
        path.payload[position] = bit
        return
    r = position - a
    if path.uci:
        if bit != uci_crc_bits(path.payload)[r]:
            path.flag = 0
        return
    if path.pbch:
        if bit != pbch_crc_bits(path.payload)[r]:
            path.flag = 0
        return
    expected = crc_bits(path.payload, 0)[r]
    if r < FLAG_BITS:
        if bit != expected:
            path.flag = 0
    else:
        for k in range(RNTI_NUM):
            if (path.mask >> k) & 1 and bit != expected ^ rnti_bit(rntis[k], r - FLAG_BITS):
                path.mask &= ~(1 << k)


def assign_slots(survivors, size):
    """Slot rule: child 0 keeps the parent's slot, clones fill the lowest free slots."""
    keep = {p for (p, c) in survivors if c == 0}
    clones = sorted(p for (p, c) in survivors if c == 1)
    free = [s for s in range(size) if s not in keep]
    placement = {p: (p, 0) for p in keep}
    for p, s in zip(clones, free):
        placement[s] = (p, 1)
    return placement


def node_size(rng, left):
    """Information bits of one node: single leaves and full sixteen-bit nodes are common."""
    roll = rng.random()
    if roll < 0.2:
        size = 1
    elif roll < 0.35:
        size = NODE_MAX
    else:
        size = rng.randrange(2, NODE_MAX)
    return min(size, left)


def node_bits(rng, target, start, count, mode):
    """Bits a path commits for one node: the sent bits, a few flipped, or random."""
    bits = []
    for w in range(count):
        if mode == "random":
            bits.append(rng.randrange(2))
        elif mode == "flipped":
            bits.append(target[start + w] ^ (1 if rng.random() < 0.08 else 0))
        else:
            bits.append(target[start + w])
    return bits


def space_events(rng, events):
    """Idle cycles after each event; maps stay MAP_SPACING cycles apart."""
    for event in events:
        event["gap"] = 0
    # Parity checks take no cycle
    events = [event for event in events if event["tag"] != "P"]
    for event in events:
        event["gap"] = rng.choice([0, 0, 1, 2, 3, 6])
    last_map = None
    cycle = 0
    for index, event in enumerate(events):
        if event["tag"] == "M":
            if last_map is not None and cycle - last_map < MAP_SPACING:
                events[index - 1]["gap"] += MAP_SPACING - (cycle - last_map)
                cycle = last_map + MAP_SPACING
            last_map = cycle
        cycle += 1 + event["gap"]


def node_leaves(rng, count, next_leaf):
    """First leaf and information leaves of a node with count information bits."""
    level = max(count - 1, 0).bit_length()
    if level < NODE_MAX_LOG2 and rng.random() < 0.3:
        level += 1
    size = 1 << level
    first = -(-next_leaf // size) * size + size * rng.choice([0, 0, 0, 1, 2])
    places = sorted(rng.sample(range(size), count))
    return first, places, first + size


def make_job(rng, a, size, kind, early_stop, pbch=False, uci=False):
    k_len = a + (len(uci_crc_bits([0] * a)) if uci else CRC_WIDTH)
    pi = list(range(k_len)) if uci else [int(x) for x in polar_precode_interleave(k_len)]
    rntis = [rng.randrange(1 << 16) for _ in range(RNTI_NUM)]
    mask = rng.randrange(1, 1 << RNTI_NUM)
    if uci:
        # The scheduler sends no mask for a UCI job either, and a stale one must play no part
        if rng.random() < 0.5:
            mask = 0
        true_index = 0
        payload = [0] * a if kind == "zero" else [rng.randrange(2) for _ in range(a)]
        coded = payload + uci_crc_bits(payload)
    elif pbch:
        # The scheduler sends no mask for a PBCH, and a stale one must play no part
        if rng.random() < 0.7:
            mask = 0
        true_index = 0
        payload = [0] * a if kind == "zero" else [rng.randrange(2) for _ in range(a)]
        coded = payload + pbch_crc_bits(payload)
        if kind == "masked":
            rnti = rng.randrange(1, 1 << 16)
            for r in range(FLAG_BITS, CRC_WIDTH):
                coded[a + r] ^= rnti_bit(rnti, r - FLAG_BITS)
    else:
        true_index = rng.choice([k for k in range(RNTI_NUM) if (mask >> k) & 1])
        if rng.random() < 0.15:
            # a duplicate RNTI at a lower index must win
            low = rng.randrange(RNTI_NUM)
            rntis[low] = rntis[true_index]
            mask |= 1 << low
        payload = [rng.randrange(2) for _ in range(a)]
        sent_rnti = rntis[true_index]
        if kind == "other_rnti":
            outside = [k for k in range(RNTI_NUM) if not (mask >> k) & 1]
            sent_rnti = rntis[rng.choice(outside)] if outside else rntis[true_index] ^ 0x0101
        coded = payload + crc_bits(payload, sent_rnti)
    target = [coded[p] for p in pi]
    if kind == "noise":
        target = [rng.randrange(2) for _ in range(k_len)]
    if kind == "error":
        target[rng.randrange(k_len)] ^= 1

    groups = []
    j = 0
    while j < k_len:
        count = node_size(rng, k_len - j)
        groups.append((j, count))
        j += count
    lost_node = rng.randrange(len(groups)) if kind == "lost" else None
    # A partial job asks for the result early, while several paths still pass
    stop_node = rng.randrange(1, len(groups)) if kind == "partial" else len(groups)

    paths = {0: Path(a, 0 if pbch or uci else mask, pbch, uci)}
    next_leaf = 0
    guided = 0
    offset = 0
    events = []
    commits = 0
    first_fail = -1
    esc_metric = 0
    check_metric = 0
    esc_kind = None
    pm = [0] * SLOTS

    def add_map(info, live, parent):
        nonlocal offset
        step = rng.choice([0, 0, 5, 60, 400])
        if rng.random() < 0.01:
            step = rng.randrange(20000, 70000)
        offset = min(offset + step, METRIC_MAX)
        ties = rng.random() < 0.25
        for s in range(SLOTS):
            if s not in live:
                pm[s] = 0
            elif ties:
                pm[s] = rng.choice([0, 0, 1])
            else:
                pm[s] = PM_MAX if rng.random() < 0.05 else rng.randrange(PM_MAX + 1)
        if live:
            pm[rng.choice(sorted(live))] = 0
        # Fork bits no longer reach the CRC state, so they are random
        bits = [rng.randrange(2) for _ in range(SLOTS)]
        events.append({"tag": "M", "info": info, "live": sorted(live), "parent": list(parent),
                       "bits": bits, "pm": list(pm), "offset": offset})
        if uci:
            events.append(parity_event())

    def parity_event():
        return {"tag": "P", "live": sorted(paths), "pc": [paths[s].pc if s in paths else 0
                                                          for s in range(SLOTS)]}

    for node, (start, count) in enumerate(groups[:stop_node]):
        for _ in range(rng.choice([0, 0, 1, 2])):
            add_map(0, set(paths), list(range(SLOTS)))

        # Forks of the node; children are scored so that child 1 never ranks below child 0
        for _ in range(rng.choice([1, 1, 2, 3])):
            scored = []
            for p in sorted(paths):
                if p == guided:
                    base = 2.0 if node == lost_node else -1.0
                else:
                    base = rng.random()
                scored.append((base, p, 0))
                scored.append((base + rng.random(), p, 1))
            scored.sort()
            survivors = [(p, c) for (_, p, c) in scored[:min(size, 2 * len(paths))]]
            placement = assign_slots(survivors, size)
            parent = list(range(SLOTS))
            new_paths = {}
            new_guided = None
            for s, (p, c) in placement.items():
                parent[s] = p
                new_paths[s] = paths[p].clone()
                if p == guided and c == 0:
                    new_guided = s
            paths = new_paths
            guided = new_guided
            add_map(1, set(paths), parent)

        # The node's commit, applied bit by bit in decoding order. A UCI node also places its
        # information bits on leaves, which toggle the parity registers.
        slot_bits = []
        leaf_words = []
        phase = 0
        if uci:
            first, places, next_leaf = node_leaves(rng, count, next_leaf)
            phase = (first + 1) % PC_WIDTH
        has_crc = any(p >= a for p in pi[start:start + count])
        for s in range(SLOTS):
            leaf_word = 0
            if s in paths:
                if s == guided:
                    mode = "sent"
                else:
                    mode = rng.choice(["random", "random", "flipped", "flipped", "sent"])
                bits = node_bits(rng, target, start, count, mode)
                for w, bit in enumerate(bits):
                    absorb(paths[s], bit, pi[start + w], a, rntis)
                    if uci and bit:
                        leaf_word |= 1 << places[w]
                        paths[s].pc ^= 1 << ((first + places[w] + 1) % PC_WIDTH)
            else:
                bits = [rng.randrange(2) for _ in range(count)]
                if uci:
                    leaf_word = rng.randrange(1 << NODE_MAX)
            # Bits past the count and bits of dead slots are noise the unit must ignore
            word = sum(b << w for w, b in enumerate(bits))
            word |= rng.randrange(1 << NODE_MAX) & ~((1 << count) - 1)
            slot_bits.append(word)
            leaf_words.append(leaf_word)
        events.append({"tag": "C", "count": count, "bits": slot_bits, "phase": phase,
                       "leaf_bits": leaf_words})
        events.append(parity_event())
        commits += 1

        if has_crc and first_fail < 0:
            best = min(paths, key=lambda s: (pm[s], s))
            best_metric = min(offset + pm[best], METRIC_MAX)
            if any(x.passes() for x in paths.values()):
                check_metric = best_metric
            else:
                first_fail = commits - 1
                if paths[best].flag or best_metric == METRIC_MAX:
                    esc_metric = METRIC_MAX
                    esc_kind = "refused on RNTI bits" if paths[best].flag else "saturated"
                else:
                    esc_metric = max(best_metric - check_metric, 0)
                    esc_kind = "growth" if check_metric > 0 else "growth from 0"
                if early_stop:
                    break

    # The partial checks must let the sent codeword through with its own RNTI, and a PBCH word
    # with an RNTI in its CRC must fail on those bits alone
    if kind in ("clean", "zero") and guided is not None and stop_node == len(groups):
        survivor = paths[guided]
        if not survivor.passes() or not (pbch or uci or (survivor.mask >> true_index) & 1):
            raise RuntimeError("reference rejects a clean codeword at A = %d" % a)
    if kind == "masked" and guided is not None and paths[guided].passes():
        raise RuntimeError("reference passes a PBCH word with masked CRC bits")

    passing = [s for s in sorted(paths) if paths[s].passes()]
    if passing:
        winner = min(passing, key=lambda s: (pm[s], s))
        found = 1
        win_mask = paths[winner].mask
        rnti_idx = 0 if pbch or uci else min(k for k in range(RNTI_NUM) if (win_mask >> k) & 1)
        result_payload = sum(b << i for i, b in enumerate(paths[winner].payload))
        metric = min(offset + pm[winner], METRIC_MAX)
    else:
        found = 0
        rnti_idx = 0
        result_payload = 0
        metric = esc_metric
    space_events(rng, events)
    return {
        "a": a,
        "k": k_len,
        "mask": mask,
        "rntis": rntis,
        "pi": pi,
        "events": events,
        "found": found,
        "rnti_idx": rnti_idx,
        "payload": result_payload,
        "metric": metric,
        "esc_valid": 1 if first_fail >= 0 else 0,
        "esc_metric": esc_metric,
        "first_fail": first_fail,
        "esc_kind": esc_kind,
        "kind": kind,
        "pbch": pbch,
        "uci": uci,
    }


def write_job(out, job):
    out.write("J %d %d %x %d %d %s %s\n" % (job["a"], job["k"], job["mask"], int(job["pbch"]),
                                            int(job["uci"]),
                                            " ".join("%x" % r for r in job["rntis"]),
                                            job["kind"]))
    out.write("I %s\n" % " ".join(str(p) for p in job["pi"]))
    steps = [event for event in job["events"] if event["tag"] != "P"]
    for event in job["events"]:
        last = 1 if steps and event is steps[-1] else 0
        if event["tag"] == "P":
            out.write("P %x %s\n" % (sum(1 << s for s in event["live"]),
                                     " ".join("%x" % value for value in event["pc"])))
        elif event["tag"] == "M":
            live_bits = sum(1 << s for s in event["live"])
            bit_word = sum(b << s for s, b in enumerate(event["bits"]))
            out.write("M %d %x %s %x %s %d %d %d\n" % (
                event["info"], live_bits, " ".join(str(p) for p in event["parent"]), bit_word,
                " ".join(str(m) for m in event["pm"]), event["offset"], event["gap"], last))
        else:
            out.write("C %d %s %d %s %d %d\n" % (event["count"],
                                                 " ".join("%x" % b for b in event["bits"]),
                                                 event.get("phase", 0),
                                                 " ".join("%x" % b for b in
                                                          event.get("leaf_bits", [0] * SLOTS)),
                                                 event["gap"], last))
    out.write("E %d %d %x %d %d %d %d %s\n" % (job["found"], job["rnti_idx"], job["payload"],
                                              job["metric"], job["esc_valid"], job["esc_metric"],
                                              job["first_fail"], ESC_TOKENS[job["esc_kind"]]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=400)
    parser.add_argument("--l-max", type=int, default=8)
    args = parser.parse_args()

    # PBCH and UCI jobs draw from their own generators, so the DCI jobs stay those of the seed
    rng = random.Random(args.seed)
    pbch_rng = random.Random(args.seed + 1)
    uci_rng = random.Random(args.seed + 2)
    sizes = [s for s in (2, 4, 8) if s <= args.l_max]
    lengths = list(range(A_MIN, A_MAX + 1))
    counts = {}
    node_counts = {}
    pbch_jobs = 0
    uci_jobs = 0
    with open(args.out, "w") as out:
        for n in range(args.jobs):
            a = lengths[n] if n < len(lengths) else rng.randrange(A_MIN, A_MAX + 1)
            kind = JOB_KINDS[n % len(JOB_KINDS)]
            jobs = [make_job(rng, a, rng.choice(sizes), kind, rng.random() < 0.5)]
            if n % PBCH_EVERY == PBCH_EVERY - 1:
                kind = PBCH_KINDS[pbch_jobs % len(PBCH_KINDS)]
                jobs.append(make_job(pbch_rng, PBCH_A, pbch_rng.choice(sizes), kind,
                                     pbch_rng.random() < 0.5, pbch=True))
                pbch_jobs += 1
            if n % UCI_EVERY == 1:
                kind = UCI_KINDS[uci_jobs % len(UCI_KINDS)]
                if uci_jobs < len(UCI_EDGES):
                    uci_a, kind = UCI_EDGES[uci_jobs]
                elif uci_rng.random() < 0.5:
                    uci_a = uci_rng.randrange(A_MIN, 31)
                else:
                    uci_a = uci_rng.randrange(A_MIN, A_MAX + 1)
                jobs.append(make_job(uci_rng, uci_a, uci_rng.choice(sizes), kind,
                                     uci_rng.random() < 0.5, uci=True))
                uci_jobs += 1
            for job in jobs:
                write_job(out, job)
                prefix = "PBCH " if job["pbch"] else "UCI " if job["uci"] else ""
                label = prefix + ("found" if job["found"] else "not found")
                counts[label] = counts.get(label, 0) + 1
                if job["uci"]:
                    outcome = "found" if job["found"] else "not found"
                    label = "UCI CRC%d %s" % (job["k"] - job["a"], outcome)
                    counts[label] = counts.get(label, 0) + 1
                    if job["a"] in UCI_EDGE_SIZES:
                        label = "UCI A=%d %s" % (job["a"], outcome)
                        counts[label] = counts.get(label, 0) + 1
                if job["pbch"]:
                    label = "PBCH %s %s" % (job["kind"], "found" if job["found"] else "not found")
                    counts[label] = counts.get(label, 0) + 1
                    if job["mask"]:
                        counts["PBCH with a mask"] = counts.get("PBCH with a mask", 0) + 1
                if job["first_fail"] >= 0:
                    label = prefix + "failing check"
                    counts[label] = counts.get(label, 0) + 1
                    escalation = prefix + "escalation " + job["esc_kind"]
                    counts[escalation] = counts.get(escalation, 0) + 1
                for event in job["events"]:
                    if event["tag"] == "C":
                        node_counts[event["count"]] = node_counts.get(event["count"], 0) + 1
    print("crc vectors: %d DCI, %d PBCH and %d UCI jobs, %s" % (
        args.jobs, pbch_jobs, uci_jobs, ", ".join(
        "%d %s" % (v, k) for k, v in sorted(counts.items()))))
    print("commits by size: %s" % " ".join(
        "%d:%d" % (size, node_counts[size]) for size in sorted(node_counts)))
    missing = [kind for kind in REFUSALS if not counts.get("escalation " + kind)]
    if missing:
        sys.exit("crc vectors: no escalation %s" % " and none ".join(missing))
    # PBCH cases the run must reach
    needed = ("PBCH clean found", "PBCH zero found", "PBCH masked not found",
              "PBCH escalation growth", "PBCH with a mask")
    missing = [label for label in needed if not counts.get(label)]
    if missing:
        sys.exit("crc vectors: no %s" % ", no ".join(missing))
    # UCI cases the run must reach
    needed = ("UCI CRC6 found", "UCI CRC6 not found", "UCI CRC11 found", "UCI CRC11 not found",
              "UCI escalation growth")
    needed += tuple("UCI A=%d %s" % (a, outcome) for a in UCI_EDGE_SIZES
                    for outcome in ("found", "not found"))
    missing = [label for label in needed if not counts.get(label)]
    if missing:
        sys.exit("crc vectors: no %s" % ", no ".join(missing))


if __name__ == "__main__":
    main()
