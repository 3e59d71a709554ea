from functools import lru_cache

import numpy as np
import py3gpp
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

CRC_WIDTH = 24
RNTI_WIDTH = 16
K_MAX = 164
A_MIN = 12
A_MAX = 140
N_MAX_LOG2 = 9
LLR_MAX = 127
CH_LLR_MAX = 31
PM_MAX = 4095
METRIC_MAX = 65535


@lru_cache(maxsize=None)
def reliability(n):
    """Indices below n, least reliable first."""
    sequence = np.asarray(frozen_pos_table, dtype=np.int64)
    return sequence[sequence < n]


@lru_cache(maxsize=None)
def crc_interleaver(k):
    return np.asarray(polar_precode_interleave(k), dtype=np.int64)


@lru_cache(maxsize=None)
def subblock_pattern(n):
    """J(n) of the sub-block interleaver, y(n) = d(J(n))."""
    return np.asarray(subblock_interleaving(np.arange(n)), dtype=np.int64)


def crc24c(bits, mask=0):
    """CRC24C of a bit block as an int, MSB is CRC bit 0, mask XORed into the low bits."""
    block = np.asarray(bits, dtype=np.int64)
    coded = py3gpp.nrCRCEncode(block, "24C", mask).reshape(-1)
    value = 0
    for bit in coded[-CRC_WIDTH:]:
        value = (value << 1) | int(bit)
    return value


@lru_cache(maxsize=None)
def monomial_remainders():
    """x^e mod g(x) for e = 0 .. 215, as 24-bit ints with x^23 in bit 23."""
    table = np.zeros(216, dtype=np.int64)
    for exponent in range(216):
        if exponent < CRC_WIDTH:
            table[exponent] = 1 << exponent
        else:
            block = np.zeros(exponent - CRC_WIDTH + 1, dtype=np.int64)
            block[0] = 1
            table[exponent] = crc24c(block)
    return table


@lru_cache(maxsize=None)
def crc_generator(a):
    """GF(2) matrix (A x 24) and the constant of the 24 leading ones, CRC bit r in column r."""
    table = monomial_remainders()
    rows = np.array([table[a + 23 - i] for i in range(a)], dtype=np.int64)
    constant = 0
    for exponent in range(a + 24, a + 48):
        constant ^= int(table[exponent])
    shifts = 23 - np.arange(CRC_WIDTH)
    matrix = ((rows[:, None] >> shifts[None, :]) & 1).astype(np.uint8)
    constant_bits = ((constant >> shifts) & 1).astype(np.uint8)
    return matrix, constant_bits, rows, constant


UCI_CRC_NAMES = {6: "6", 11: "11"}


@lru_cache(maxsize=None)
def uci_monomial_remainders(width):
    """x^e mod g(x) of the CRC6 or CRC11 polynomial for e = 0 .. A_MAX + width - 1, as ints
    with x^(width - 1) in the top bit."""
    table = np.zeros(A_MAX + width, dtype=np.int64)
    for exponent in range(A_MAX + width):
        if exponent < width:
            table[exponent] = 1 << exponent
            continue
        block = np.zeros(exponent - width + 1, dtype=np.int64)
        block[0] = 1
        coded = py3gpp.nrCRCEncode(block, UCI_CRC_NAMES[width]).reshape(-1)
        value = 0
        for bit in coded[-width:]:
            value = (value << 1) | int(bit)
        table[exponent] = value
    return table


@lru_cache(maxsize=None)
def uci_crc_generator(a, width):
    """GF(2) matrix (A x width) of the UCI CRC from zero, CRC bit r in column r."""
    table = uci_monomial_remainders(width)
    rows = np.array([table[a + width - 1 - i] for i in range(a)], dtype=np.int64)
    shifts = width - 1 - np.arange(width)
    return ((rows[:, None] >> shifts[None, :]) & 1).astype(np.uint8)


def rnti_bits(rnti):
    return ((int(rnti) >> (15 - np.arange(RNTI_WIDTH))) & 1).astype(np.uint8)


GOLD_LENGTH = 1728
CINIT_WIDTH = 31


@lru_cache(maxsize=None)
def gold_basis():
    """nrPRBS for c_init = 0 and the change caused by each c_init bit."""
    zero = np.asarray(py3gpp.nrPRBS(0, GOLD_LENGTH), dtype=np.uint8)
    rows = [np.asarray(py3gpp.nrPRBS(1 << bit, GOLD_LENGTH), dtype=np.uint8) ^ zero
            for bit in range(CINIT_WIDTH)]
    return zero, np.stack(rows)


def gold(c_init, length):
    """Gold sequence of 3GPP TS 38.211 section 5.2.1.

    The sequence is affine in c_init, so it is composed from 32 nrPRBS runs to avoid the
    slow bit-serial generator on every candidate.
    """
    if length > GOLD_LENGTH:
        return np.asarray(py3gpp.nrPRBS(int(c_init), int(length)), dtype=np.uint8)
    zero, rows = gold_basis()
    bits = (int(c_init) >> np.arange(CINIT_WIDTH)) & 1
    sequence = zero ^ (np.bitwise_xor.reduce(rows[bits != 0], axis=0) if bits.any() else 0)
    return sequence[:length].astype(np.uint8)


PBCH_GOLD_LENGTH = 6912  # c(0) to c(864 x 8 - 1), every scrambling phase of a PBCH
CELL_ID_WIDTH = 10


@lru_cache(maxsize=None)
def pbch_gold_basis():
    zero = np.asarray(py3gpp.nrPRBS(0, PBCH_GOLD_LENGTH), dtype=np.uint8)
    rows = [np.asarray(py3gpp.nrPRBS(1 << bit, PBCH_GOLD_LENGTH), dtype=np.uint8) ^ zero
            for bit in range(CELL_ID_WIDTH)]
    return zero, np.stack(rows)


def gold_window(c_init, start, length):
    """c(start) .. c(start + length - 1) for a c_init below 2^10, as N_ID^cell is."""
    if not 0 <= int(c_init) < 1 << CELL_ID_WIDTH or start + length > PBCH_GOLD_LENGTH:
        return np.asarray(py3gpp.nrPRBS(int(c_init), int(start + length)),
                          dtype=np.uint8)[start:]
    zero, rows = pbch_gold_basis()
    bits = (int(c_init) >> np.arange(CELL_ID_WIDTH)) & 1
    sequence = zero ^ (np.bitwise_xor.reduce(rows[bits != 0], axis=0) if bits.any() else 0)
    return sequence[start : start + length].astype(np.uint8)
