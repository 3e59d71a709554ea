import os
import re

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "atl_tables_pkg.sv")

# CRC24C generator of 3GPP TS 38.212 section 5.1
CRC24C = sum(1 << p for p in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))
SEED = 20240


def parse_package():
    with open(PACKAGE, encoding="ascii") as handle:
        text = handle.read()
    tables = {}
    for match in re.finditer(r"localparam logic \[(\d+):0\] (\w+)\[(\d+)\] = '\{(.*?)\};", text, re.S):
        width, name, count, body = int(match[1]) + 1, match[2], int(match[3]), match[4]
        values = [int(v.split("'h")[1], 16) for v in body.replace("\n", " ").split(",")]
        assert len(values) == count, name
        assert all(v < (1 << width) for v in values), name
        tables[name] = values
    scalar = re.search(r"localparam logic \[30:0\] GOLD_X1_1600 = 31'h([0-9a-f]+);", text)
    tables["GOLD_X1_1600"] = int(scalar[1], 16)
    return tables


@pytest.fixture(scope="module")
def tables():
    return parse_package()


def remainder(exponent):
    value = 1 << exponent
    for bit in range(exponent, 23, -1):
        if value >> bit & 1:
            value ^= CRC24C << (bit - 24)
    return value


def lfsr(state, taps, steps):
    bits = [state >> i & 1 for i in range(31)]
    for n in range(steps):
        bits.append(sum(bits[n + t] for t in taps) % 2)
    return bits


def test_reliability(tables):
    sequence, rank = tables["REL_SEQ"], tables["REL_RANK"]
    assert sorted(sequence) == list(range(512))
    assert sequence[:10] == [0, 1, 2, 4, 8, 16, 32, 3, 5, 64]
    assert sequence[-1] == 511
    assert all(sequence[rank[p]] == p for p in range(512))


def test_crc_interleaver(tables):
    pattern = tables["CRC_IL_PATTERN"]
    assert sorted(pattern) == list(range(164))
    assert pattern[:8] == [0, 2, 4, 7, 9, 14, 19, 20]
    assert pattern[-1] == 163


@pytest.mark.parametrize("size", [32, 64, 128, 256, 512])
def test_subblock_orientation(tables, size):
    perm = tables["SUBBLOCK_PERM"]
    block = size // 32
    formula = [perm[n // block] * block + n % block for n in range(size)]
    assert formula == [int(j) for j in subblock_interleaving(np.arange(size))]


def test_crc_columns(tables):
    assert tables["CRC_COL"] == [remainder(d + 24) for d in range(140)]
    expected = []
    for a in range(141):
        value = 0
        for m in range(24):
            value ^= remainder(a + 47 - m)
        expected.append(value)
    assert tables["CRC_INIT"] == expected


def test_crc_matches_encoder(tables):
    rng = np.random.default_rng(SEED)
    for a in (12, 13, 40, 99, 140):
        for _ in range(20):
            payload = rng.integers(0, 2, a)
            block = np.concatenate([np.ones(24, dtype=int), payload])
            coded = nrCRCEncode(block, "24C").flatten()[-24:]
            value = tables["CRC_INIT"][a]
            for i, bit in enumerate(payload):
                if bit:
                    value ^= tables["CRC_COL"][a - 1 - i]
            # Remainder bit r is the coefficient of x^(23 - r)
            assert [value >> (23 - r) & 1 for r in range(24)] == [int(b) for b in coded]


def test_gold(tables):
    x1 = lfsr(1, (0, 3), 1600)
    assert tables["GOLD_X1_1600"] == sum(x1[1600 + i] << i for i in range(31))
    for column in range(31):
        x2 = lfsr(1 << column, (0, 1, 2, 3), 1600)
        assert tables["GOLD_X2_ADV"][column] == sum(x2[1600 + i] << i for i in range(31))

    rng = np.random.default_rng(SEED)
    for c_init in [0, 1, (1 << 31) - 1] + [int(v) for v in rng.integers(0, 1 << 31, 20)]:
        x2_state = 0
        for column in range(31):
            if c_init >> column & 1:
                x2_state ^= tables["GOLD_X2_ADV"][column]
        state = tables["GOLD_X1_1600"] ^ x2_state
        assert [state >> i & 1 for i in range(31)] == [int(c) for c in nrPRBS(c_init, 31)]
