import numpy as np
import pytest
from py3gpp.helper import polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode

CRC_WIDTH = 24
# Exponents of g(x) for CRC24C, 3GPP TS 38.212 section 5.1
CRC24C_EXPONENTS = (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0)
A_VALUES = range(12, 141)


def monomial_remainder(e):
    """x^e mod g(x) by long division; entry r is the coefficient of x^(23 - r), CRC bit r."""
    coefficients = [0] * max(e + 1, CRC_WIDTH)
    coefficients[e] = 1
    for degree in range(e, CRC_WIDTH - 1, -1):
        if coefficients[degree]:
            for exponent in CRC24C_EXPONENTS:
                coefficients[degree - CRC_WIDTH + exponent] ^= 1
    return np.array([coefficients[CRC_WIDTH - 1 - r] for r in range(CRC_WIDTH)], dtype=np.uint8)


def dependency(a):
    """24 x A matrix, one where CRC bit r depends on payload bit a(i).

    a(i) is the coefficient of x^(A - 1 - i) in the message, so its column is x^(A + 23 - i)
    mod g(x); the 24 leading ones of the DCI CRC only add a constant.
    """
    return np.stack([monomial_remainder(a + 23 - i) for i in range(a)], axis=1)


def order_violations(pattern, a):
    """(r, i) for every CRC bit r placed ahead of a payload bit a(i) that it depends on."""
    k = a + CRC_WIDTH
    pattern = np.asarray(pattern)
    assert sorted(pattern.tolist()) == list(range(k))
    position = np.empty(k, dtype=np.int64)
    position[pattern] = np.arange(k)  # pattern[j] is the block bit decoded j-th
    depends = dependency(a)
    return [(r, i) for r in range(CRC_WIDTH) for i in range(a)
            if depends[r, i] and position[a + r] < position[i]]


def crc_bits(block):
    return nrCRCEncode(np.asarray(block, dtype=int), "24C").reshape(-1)[-CRC_WIDTH:]


def test_independent_columns_match_nrcrcencode():
    rng = np.random.default_rng(38212)
    ones = np.ones(CRC_WIDTH, dtype=int)
    for a in (12, 77, 140):
        depends = dependency(a)
        for i in (0, 1, a // 2, a - 2, a - 1):
            single = np.zeros(a, dtype=int)
            single[i] = 1
            assert np.array_equal(crc_bits(single), depends[:, i]), (a, i)
        # With the leading ones, a payload adds the XOR of its columns to a constant
        payload = rng.integers(0, 2, a)
        constant = crc_bits(np.concatenate([ones, np.zeros(a, dtype=int)]))
        expected = constant ^ (depends @ payload % 2).astype(constant.dtype)
        assert np.array_equal(crc_bits(np.concatenate([ones, payload])), expected), a


@pytest.mark.parametrize("a", A_VALUES)
def test_interleaver_places_crc_behind_its_payload(a):
    depends = dependency(a)
    assert depends.any(axis=1).all()  # no CRC bit is free of payload, so the check bites
    assert order_violations(polar_precode_interleave(a + CRC_WIDTH), a) == []


def crc_bit_moved_ahead(a, r):
    """The pattern with CRC bit r moved just ahead of the last payload bit it depends on."""
    pattern = list(polar_precode_interleave(a + CRC_WIDTH))
    position = {bit: j for j, bit in enumerate(pattern)}
    last = max(np.flatnonzero(dependency(a)[r]), key=lambda i: position[i])
    pattern.remove(a + r)
    pattern.insert(position[last], a + r)
    return np.array(pattern), int(last)


@pytest.mark.parametrize("a, r", [(12, 0), (12, 23), (64, 7), (100, 15), (140, 0), (140, 23)])
def test_checker_reports_crc_bit_moved_ahead_of_its_payload(a, r):
    pattern, last = crc_bit_moved_ahead(a, r)
    violations = order_violations(pattern, a)
    assert (r, last) in violations
    assert {bit for bit, _ in violations} == {r}
