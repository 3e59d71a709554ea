#!/usr/bin/env python3
import argparse
import math
import os
import sys
from fractions import Fraction

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

A_MIN = 12
A_MAX = 140
CRC_LEN = 24
K_MAX = A_MAX + CRC_LEN
N_MAX_LOG2 = 9
UCI_N_MAX_LOG2 = 10
UCI_E_MAX = 8192
UCI_PC_K_MAX = 25
UCI_PC_COUNT = 3
UCI_WM_GAP = 192
UCI_SEED = 5150
N_MIN_LOG2 = 5
LLRS_PER_CCE = 108
FROZEN_WORDS = 32
WORD_BITS = 16

MODE_REPEAT = 0
MODE_PUNCTURE = 1
MODE_SHORTEN = 2


def ceil_log2(x):
    return (x - 1).bit_length()


def rate_match(k, e, n_max=N_MAX_LOG2):
    # 3GPP TS 38.212 sections 5.3.1 and 5.4.1.1
    log2_e = ceil_log2(e)
    if 8 * e <= 9 * 2 ** (log2_e - 1) and 16 * k < 9 * e:
        n1 = log2_e - 1
    else:
        n1 = log2_e
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, n_max), N_MIN_LOG2)
    size = 1 << n
    if e >= size:
        mode = MODE_REPEAT
    elif 16 * k <= 7 * e:
        mode = MODE_PUNCTURE
    else:
        mode = MODE_SHORTEN
    return n, mode


def pre_frozen_set(size, mode, e):
    pattern = [int(j) for j in subblock_interleaving(np.arange(size))]
    pre_frozen = set()
    if mode == MODE_PUNCTURE:
        pre_frozen.update(pattern[n] for n in range(size - e))
        if 4 * e >= 3 * size:
            low = math.ceil(Fraction(3 * size, 4) - Fraction(e, 2))
        else:
            low = math.ceil(Fraction(9 * size, 16) - Fraction(e, 4))
        pre_frozen.update(range(low))
    elif mode == MODE_SHORTEN:
        pre_frozen.update(pattern[n] for n in range(e, size))
    return pre_frozen


def construct(k, e):
    """Frozen flags (1 = frozen) and the interleaver sequence, 3GPP TS 38.212 section 5.3.1."""
    n_log2, mode = rate_match(k, e)
    size = 1 << n_log2
    sequence = [int(q) for q in frozen_pos_table if q < size]
    pre_frozen = pre_frozen_set(size, mode, e)
    candidates = [q for q in sequence if q not in pre_frozen]
    if len(candidates) < k:
        raise ValueError(f"K = {k}, E = {e}: only {len(candidates)} positions left")
    info = set(candidates[len(candidates) - k:])
    frozen = [0 if position in info else 1 for position in range(1 << N_MAX_LOG2)]
    pi = [int(p) for p in polar_precode_interleave(k)]
    return n_log2, mode, frozen, pi


def uci_params(a, e):
    """K, n_PC, n_wm, n and mode of a UCI code, None when the job is INVALID."""
    k = a + (6 if a <= 19 else 11)
    n_pc = UCI_PC_COUNT if k <= UCI_PC_K_MAX else 0
    n_wm = 1 if n_pc and e - k + 3 > UCI_WM_GAP else 0
    n_log2, mode = rate_match(k, e, UCI_N_MAX_LOG2)
    if not A_MIN <= a <= A_MAX or e > UCI_E_MAX or e < k + n_pc or n_log2 == UCI_N_MAX_LOG2:
        return None
    return k, n_pc, n_wm, n_log2, mode


def uci_construct(a, e):
    """Frozen and PC flags of a UCI code (3GPP TS 38.212 section 5.3.1.2 with PC bits)."""
    k, n_pc, n_wm, n_log2, mode = uci_params(a, e)
    size = 1 << n_log2
    pre_frozen = pre_frozen_set(size, mode, e)
    by_reliability = [int(q) for q in reversed(frozen_pos_table) if q < size]
    kept = [q for q in by_reliability if q not in pre_frozen][:k + n_pc]
    if len(kept) < k + n_pc:
        raise ValueError(f"UCI A = {a}, E = {e}: only {len(kept)} positions left")
    pc = set(kept[k + n_wm:])
    if n_wm:
        # min() keeps the first, so the most reliable, on a tie
        pc.add(min(kept[:k], key=lambda q: bin(q).count("1")))
    frozen = [0 if q in kept and q not in pc else 1 for q in range(1 << N_MAX_LOG2)]
    pc_flags = [1 if q in pc else 0 for q in range(1 << N_MAX_LOG2)]
    return frozen, pc_flags


def split_pc(words, pc):
    """A node that holds a PC leaf is never classified: its class field is set to split."""
    result = []
    for group, word in enumerate(words):
        leaves = pc[group * WORD_BITS:(group + 1) * WORD_BITS]
        shift = 0
        word = int(word)
        for level in range(1, 5):
            size = 1 << level
            for node in range(WORD_BITS // size):
                if any(leaves[node * size:(node + 1) * size]):
                    word &= ~(0b111 << shift)
                shift += 3
        result.append(word)
    return result


def uci_cases():
    """(A, E) pairs of UCI jobs: the edges of every rule and a random sample."""
    rng = np.random.default_rng(UCI_SEED)
    picks = set()
    for a in range(A_MIN, A_MAX + 1):
        k = a + (6 if a <= 19 else 11)
        n_pc = UCI_PC_COUNT if k <= UCI_PC_K_MAX else 0
        edges = {k + n_pc, k + n_pc + 1, -(-16 * k // 7), -(-16 * k // 7) - 1,
                 k + UCI_WM_GAP - 3, k + UCI_WM_GAP - 2, UCI_E_MAX, 576, 577}
        for log2 in range(N_MIN_LOG2, N_MAX_LOG2 + 1):
            edges.update({(1 << log2) - 1, 1 << log2, (1 << log2) + 1, 9 << (log2 - 3)})
        # The E of every aggregation level, to meet DCI entries of the same K and E
        edges.update(LLRS_PER_CCE << al_code for al_code in range(5))
        edges.update(int(e) for e in rng.integers(k + n_pc, UCI_E_MAX + 1, 3))
        edges.update(int(e) for e in rng.integers(k + n_pc, 8 * k, 3))
        picks.update((a, e) for e in edges if 1 <= e <= UCI_E_MAX)
    return sorted((a, e) for a, e in picks if uci_params(a, e) is not None)


def model_uci():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    sys.path.insert(0, os.path.join(root, "dv", "model"))
    from atl_model import decoder, uci
    return uci, decoder


def model_class_words(decoder, code, cons):
    """Node words from the classes that the model decoder walks with, PC leaves included."""
    size = code.size
    coded = np.full((1, size), -1, dtype=np.int64)
    coded[0, cons.info] = np.arange(cons.info.size)
    walker = decoder.ListDecoder(
        np.zeros((1, size), dtype=np.int16), cons.frozen[None, :], coded, [code.a], [8],
        np.zeros((1, decoder.SLOTS), dtype=np.int64), [1], uci_crc=[code.crc_width],
        pc=cons.pc[None, :])
    words = []
    for group in range(size // WORD_BITS):
        word = 0
        shift = 0
        for level in range(1, 5):
            per_group = WORD_BITS >> level
            for node in range(per_group):
                word |= int(walker.classes[level][0, group * per_group + node]) << shift
                shift += 3
        words.append(word)
    return words


def write_uci(path, node_words):
    """UCI constructions and node classes from the reference model, cross-checked with the
    local ones."""
    uci, decoder = model_uci()
    lines = []
    mismatches = 0
    seen_sizes = set()
    seen_modes = set()
    seen_weight = set()
    split_cases = 0  # a PC leaf turns a fast node into a split
    for a, e in uci_cases():
        code = uci.code_params(a, e)
        local = uci_params(a, e)
        if code.invalid or (code.k, code.n_pc, code.n_wm, code.n_log2, code.mode) != local:
            print(f"UCI A = {a}, E = {e}: model parameters {code} differ from {local}")
            mismatches += 1
            continue
        cons = uci.construction(code)
        size = code.size
        frozen = [int(f) for f in cons.frozen] + [1] * ((1 << N_MAX_LOG2) - size)
        pc = [int(f) for f in cons.pc] + [0] * ((1 << N_MAX_LOG2) - size)
        if (frozen, pc) != uci_construct(a, e):
            print(f"UCI A = {a}, E = {e}: reference model and local construction differ")
            mismatches += 1
        assert sum(1 for bit in frozen if bit == 0) == code.k
        assert sum(pc) == code.n_pc and all(f for f, p in zip(frozen, pc) if p)
        assert list(cons.info) == [q for q in range(size) if not frozen[q]]
        seen_sizes.add(code.n_log2)
        seen_modes.add(code.mode)
        if code.n_pc:
            seen_weight.add(code.n_wm)
        plain = [int(w) for w in node_words(np.array(frozen[:size]))]
        classes = model_class_words(decoder, code, cons)
        if classes != split_pc(plain, pc[:size]):
            print(f"UCI A = {a}, E = {e}: model and local node classes differ")
            mismatches += 1
        split_cases += int(classes != plain)
        classes += [0] * (FROZEN_WORDS - len(classes))
        fields = [a, code.k, e, code.n_log2, code.mode, code.n_pc, code.n_wm]
        # c(j) goes to the j-th information position, so the sequence is the identity
        pi = list(range(code.k)) + [0] * (K_MAX - code.k)
        lines.append(" ".join(str(f) for f in fields) + " "
                     + " ".join(f"{w:04x}" for w in frozen_words(frozen)) + " "
                     + " ".join(f"{w:04x}" for w in frozen_words(pc)) + " "
                     + " ".join(f"{w:012x}" for w in classes) + " "
                     + " ".join(str(p) for p in pi))
    missing = []
    if seen_sizes != set(range(N_MIN_LOG2, N_MAX_LOG2 + 1)):
        missing.append(f"code sizes {sorted(seen_sizes)}")
    if seen_modes != {MODE_REPEAT, MODE_PUNCTURE, MODE_SHORTEN}:
        missing.append(f"modes {sorted(seen_modes)}")
    if seen_weight != {0, 1}:
        missing.append(f"weight bit {sorted(seen_weight)}")
    if split_cases == 0:
        missing.append("fast nodes over PC leaves")
    for name in missing:
        print(f"UCI cases miss part of the {name}")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(lines)}\n")
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} UCI construction cases written to {path} from the reference model, "
          f"{mismatches} differences from the local construction and classes, "
          f"{split_cases} with a fast node split by a PC leaf")
    return mismatches + len(missing)


def frozen_words(frozen):
    words = []
    for w in range(FROZEN_WORDS):
        bits = frozen[w * WORD_BITS:(w + 1) * WORD_BITS]
        words.append(sum(bit << i for i, bit in enumerate(bits)))
    return words


def cases():
    for al_code in range(5):
        e = LLRS_PER_CCE << al_code
        for a in range(A_MIN, A_MAX + 1):
            k = a + CRC_LEN
            if k <= e:
                yield a, al_code, k, e


def model_construct():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    sys.path.insert(0, os.path.join(root, "dv", "model"))
    try:
        from atl_model import polar
    except ImportError as error:
        print(f"reference model not importable ({error}), using the local construction alone")
        return None
    return polar.construct


def model_node_words():
    """The model's node classification, which the test needs: a missing model fails the run."""
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    sys.path.insert(0, os.path.join(root, "dv", "model"))
    from atl_model.fastnode import node_words
    return node_words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--uci", required=True, help="UCI vector file")
    args = parser.parse_args()
    reference = model_construct()
    node_words = model_node_words()
    lines = []
    mismatches = 0
    for a, al_code, k, e in cases():
        n_log2, mode, frozen, pi = construct(k, e)
        if reference is not None:
            code = reference(a, e)
            model_frozen = [int(f) for f in code.frozen] + [1] * ((1 << N_MAX_LOG2) - code.size)
            model_pi = [int(p) for p in code.pi]
            if (code.n_log2, code.mode, model_frozen, model_pi) != (n_log2, mode, frozen, pi):
                print(f"A = {a}, AL code {al_code}: reference model and local construction differ")
                mismatches += 1
                n_log2, mode, frozen, pi = code.n_log2, code.mode, model_frozen, model_pi
        assert len(pi) == k and sorted(pi) == list(range(k))
        assert sum(1 for bit in frozen if bit == 0) == k
        fields = [a, al_code, k, e, n_log2, mode]
        words = " ".join(f"{w:04x}" for w in frozen_words(frozen))
        # Classes of the code's own N/16 groups, padded to 32 words that the test skips
        classes = [int(w) for w in node_words(np.array(frozen[:1 << n_log2]))]
        classes += [0] * (FROZEN_WORDS - len(classes))
        words += " " + " ".join(f"{w:012x}" for w in classes)
        padded = pi + [0] * (K_MAX - k)
        lines.append(" ".join(str(f) for f in fields) + " " + words + " "
                     + " ".join(str(p) for p in padded))
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(f"{len(lines)}\n")
        handle.write("\n".join(lines) + "\n")
    if reference is not None:
        source = f"reference model, {mismatches} differences from the local construction"
    else:
        source = "local construction"
    print(f"{len(lines)} construction cases written to {args.output} from the {source}")
    uci_failures = write_uci(args.uci, node_words)
    return 1 if mismatches or uci_failures else 0


if __name__ == "__main__":
    sys.exit(main())
