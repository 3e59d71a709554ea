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
N_MIN_LOG2 = 5
LLRS_PER_CCE = 108
FROZEN_WORDS = 32
WORD_BITS = 16

MODE_REPEAT = 0
MODE_PUNCTURE = 1
MODE_SHORTEN = 2


def ceil_log2(x):
    return (x - 1).bit_length()


def rate_match(k, e):
    # 3GPP TS 38.212 sections 5.3.1 and 5.4.1.1
    log2_e = ceil_log2(e)
    if 8 * e <= 9 * 2 ** (log2_e - 1) and 16 * k < 9 * e:
        n1 = log2_e - 1
    else:
        n1 = log2_e
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, N_MAX_LOG2), N_MIN_LOG2)
    size = 1 << n
    if e >= size:
        mode = MODE_REPEAT
    elif 16 * k <= 7 * e:
        mode = MODE_PUNCTURE
    else:
        mode = MODE_SHORTEN
    return n, mode


def construct(k, e):
    """Frozen flags (1 = frozen) and the interleaver sequence, 3GPP TS 38.212 section 5.3.1."""
    n_log2, mode = rate_match(k, e)
    size = 1 << n_log2
    sequence = [int(q) for q in frozen_pos_table if q < size]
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

    candidates = [q for q in sequence if q not in pre_frozen]
    if len(candidates) < k:
        raise ValueError(f"K = {k}, E = {e}: only {len(candidates)} positions left")
    info = set(candidates[len(candidates) - k:])
    frozen = [0 if position in info else 1 for position in range(1 << N_MAX_LOG2)]
    pi = [int(p) for p in polar_precode_interleave(k)]
    return n_log2, mode, frozen, pi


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
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
