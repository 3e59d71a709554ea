#!/usr/bin/env python3
import argparse
import random
import sys

import numpy as np
from py3gpp.nrBCH import nrBCH
from py3gpp.nrBCHDecode import nrBCHDecode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS

A = 32
MIB_BITS = 24
# Pattern G of 3GPP TS 38.212 Table 7.1.1-1
G = [16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
     9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31]
SFN_THIRD_LSB = 25  # payload bits
SFN_SECOND_LSB = 26
GOLD_NC = 1600
CELL_IDS = (0, 1, 1007, 1023)  # 1008 to 1023 are used as written


def gold(c_init, length):
    """c(0) to c(length - 1) of 3GPP TS 38.211 section 5.2.1."""
    total = GOLD_NC + length + 31
    x1 = [0] * total
    x2 = [0] * total
    x1[0] = 1
    for n in range(31):
        x2[n] = (c_init >> n) & 1
    for n in range(total - 31):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return [x1[n + GOLD_NC] ^ x2[n + GOLD_NC] for n in range(length)]


def interleaver_entry(i):
    """J(i): SFN bits 1 to 6 and 24 to 27, the half-frame bit, bits 29 to 31, then the rest."""
    if 1 <= i <= 6:
        return i - 1
    if 24 <= i <= 27:
        return i - 18
    if i == 28:
        return 10
    if 29 <= i <= 31:
        return i - 18
    if i == 0:
        return 14
    return i + 8


def excluded(position, lmax64):
    entries = [7, 8, 10] + ([11, 12, 13] if lmax64 else [])
    return position in [G[e] for e in entries]


def encode(payload, cell_id, lmax64):
    """The word d of 3GPP TS 38.212 sections 7.1.1 and 7.1.2 for a payload, bit i in index i."""
    interleaved = [0] * A
    for i in range(A):
        interleaved[G[interleaver_entry(i)]] = payload[i]
    span = 26 if lmax64 else 29
    phase = 2 * payload[SFN_THIRD_LSB] + payload[SFN_SECOND_LSB]
    sequence = gold(cell_id, A + 3 * span)
    word = list(interleaved)
    j = 0
    for i in range(A):
        if not excluded(i, lmax64):
            word[i] ^= sequence[j + phase * span]
            j += 1
    return word


def to_int(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


def check_gold():
    for cell_id in CELL_IDS + (321,):
        reference = [int(b) for b in nrPBCHPRBS(cell_id, 0, 116)]
        if gold(cell_id, 116) != reference:
            sys.exit("pbch vectors: Gold sequence differs from nrPBCHPRBS at N_ID %d" % cell_id)


def check_against_py3gpp(rng, count):
    """The encoder's d equals the decoded nrBCH word, and nrBCHDecode recovers L_max 8."""
    for n in range(count):
        lmax64 = n % 2 == 1
        cell_id = CELL_IDS[n % len(CELL_IDS)] if n < 8 else rng.randrange(1008)
        sfn = n % 16 if n < 16 else rng.randrange(16)
        half_frame = rng.randrange(2)
        mib = [rng.randrange(2) for _ in range(MIB_BITS)]
        payload = mib + [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1, half_frame,
                         0, 0, 0]
        coded = nrBCH(np.array(mib), sfn, half_frame, 64 if lmax64 else 8, 0, cell_id)
        decoded = nrBCHDecode(1.0 - 2.0 * coded.astype(float), 8, 8, cell_id)
        word, crc_error = [int(b) for b in decoded[0]], int(np.asarray(decoded[1]).flatten()[0])
        if crc_error != 0 or word != encode(payload, cell_id, lmax64):
            sys.exit("pbch vectors: encoder differs from nrBCH (N_ID %d, SFN %d, L_max %d)"
                     % (cell_id, sfn, 64 if lmax64 else 8))
        if not lmax64:
            recovered = ([int(b) for b in decoded[2]] + [int(b) for b in decoded[3]]
                         + [int(decoded[4])])
            if recovered != payload[:29]:
                sys.exit("pbch vectors: nrBCHDecode disagrees at N_ID %d, SFN %d"
                         % (cell_id, sfn))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--random-cells", type=int, default=3)
    parser.add_argument("--py3gpp-checks", type=int, default=16)
    args = parser.parse_args()

    # The encoder must agree with py3gpp before it gives any vector
    rng = random.Random(args.seed)
    check_gold()
    check_against_py3gpp(rng, args.py3gpp_checks)

    cells = list(CELL_IDS) + [rng.randrange(1024) for _ in range(args.random_cells)]
    vectors = 0
    with open(args.out, "w") as out:
        for lmax64 in (0, 1):
            for phase in range(4):
                for cell_id in cells:
                    payload = [rng.randrange(2) for _ in range(A)]
                    payload[SFN_THIRD_LSB] = phase >> 1
                    payload[SFN_SECOND_LSB] = phase & 1
                    word = encode(payload, cell_id, lmax64)
                    out.write("P %d %d %08x %08x\n" % (cell_id, lmax64, to_int(word),
                                                       to_int(payload)))
                    vectors += 1
    print("pbch vectors: %d, %d checked against py3gpp" % (vectors, args.py3gpp_checks))


if __name__ == "__main__":
    main()
