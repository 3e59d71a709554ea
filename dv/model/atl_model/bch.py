from functools import lru_cache

import numpy as np
import py3gpp

from . import channel, polar, tables

PBCH_A = 32
PBCH_E = 864
PBCH_CCES = 8
LLRS_PER_CCE = 108
PHASES = 8
MIB_BITS = 24
STORE_CCE_MAX = 127

# Pattern G of 3GPP TS 38.212 Table 7.1.1-1
G = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
     9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)

# Payload bit classes of 3GPP TS 38.212 section 7.1.1
SFN_MSB_BITS = range(1, 7)  # six SFN MSBs inside the BCCH-BCH message
SFN_LSB_BITS = range(24, 28)
HRF_BIT = 28
EXTRA_BITS = range(29, 32)
SFN_FIRST, HRF_INDEX, EXTRA_FIRST, OTHER_FIRST = 0, 10, 11, 14

# Payload scrambling of 3GPP TS 38.212 section 7.1.2
SFN_3RD_LSB_INDEX = 7
SFN_2ND_LSB_INDEX = 8
M_SHORT = PBCH_A - 3  # L_max 4 or 8
M_LONG = PBCH_A - 6  # L_max 64
EXCLUDED_SHORT = (7, 8, 10)  # indices into G
EXCLUDED_LONG = (7, 8, 10, 11, 12, 13)
SCRAMBLE_BITS = 116


# GOLD SEQUENCE

GOLD_BASIS_LENGTH = PBCH_E * PHASES
CINIT_WIDTH = 31


def gold_generator(c_init, length):
    """c(0) .. c(length - 1) of 3GPP TS 38.211 section 5.2.1, 28 steps at a time.

    Each x(n + 31) needs only x(n + 3) and x(n), so 28 new bits follow from bits already
    computed and the generator needs no bit-serial loop.
    """
    total = length + 1600
    blocks = -(-(total - 31) // 28)
    x1 = np.zeros(31 + 28 * blocks, dtype=np.uint8)
    x2 = np.zeros_like(x1)
    x1[0] = 1
    x2[:31] = (int(c_init) >> np.arange(31)) & 1
    for start in range(31, x1.size, 28):
        n = np.arange(start - 31, start - 3)
        x1[start : start + 28] = x1[n + 3] ^ x1[n]
        x2[start : start + 28] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return (x1[1600:total] ^ x2[1600:total]).astype(np.uint8)


@lru_cache(maxsize=None)
def gold_basis():
    """The sequence for c_init = 0 and the change caused by each c_init bit."""
    zero = gold_generator(0, GOLD_BASIS_LENGTH)
    rows = np.stack([gold_generator(1 << bit, GOLD_BASIS_LENGTH) ^ zero
                     for bit in range(CINIT_WIDTH)])
    return zero, rows


def gold_sequence(c_init, length):
    """c(0) .. c(length - 1), composed from the basis because c is affine in c_init."""
    if length > GOLD_BASIS_LENGTH:
        return gold_generator(c_init, length)
    zero, rows = gold_basis()
    bits = ((int(c_init) >> np.arange(CINIT_WIDTH)) & 1).astype(bool)
    sequence = zero[:length] ^ np.bitwise_xor.reduce(rows[bits, :length], axis=0, initial=0)
    return sequence.astype(np.uint8)


@lru_cache(maxsize=2048)
def _pbch_sequence(cell_id):
    sequence = gold_sequence(cell_id, PBCH_E * PHASES)
    sequence.setflags(write=False)
    return sequence


def pbch_sequence(cell_id, v):
    """c(i + 864v) for i = 0 .. 863, c_init = N_ID^cell (3GPP TS 38.211 section 7.3.3.1)."""
    return _pbch_sequence(int(cell_id))[PBCH_E * v : PBCH_E * (v + 1)]


# PAYLOAD

def _bits(value, width):
    """A bit vector from an int (MSB first) or from a sequence of bits."""
    if np.ndim(value) == 0:
        return ((int(value) >> np.arange(width - 1, -1, -1)) & 1).astype(np.uint8)
    bits = np.asarray(value, dtype=np.uint8).reshape(-1)
    if bits.size != width:
        raise ValueError(f"expected {width} bits, got {bits.size}")
    return bits & 1


def build_payload(mib24, sfn, hrf, extra3):
    """The 32-bit payload of 3GPP TS 38.212 section 7.1.1, bit i in element i.

    mib24 is the BCCH-BCH message as it is sent (its bits 1 to 6 are the SFN MSBs). Only the
    four LSBs of sfn are used. extra3 is three bits, or an int whose MSB goes to bit 29.
    """
    payload = np.zeros(PBCH_A, dtype=np.uint8)
    payload[:MIB_BITS] = _bits(mib24, MIB_BITS)
    payload[24:28] = _bits(int(sfn) & 0xF, 4)
    payload[HRF_BIT] = int(hrf) & 1
    payload[29:32] = _bits(extra3, 3)
    return payload


def interleave(payload32):
    """a' of 3GPP TS 38.212 section 7.1.1, a'(G(j)) = payload bit i."""
    payload = np.asarray(payload32, dtype=np.uint8)
    interleaved = np.zeros(PBCH_A, dtype=np.uint8)
    j_sfn, j_extra, j_other = SFN_FIRST, EXTRA_FIRST, OTHER_FIRST
    for i in range(PBCH_A):
        if i in SFN_MSB_BITS or i in SFN_LSB_BITS:
            interleaved[G[j_sfn]] = payload[i]
            j_sfn += 1
        elif i == HRF_BIT:
            interleaved[G[HRF_INDEX]] = payload[i]
        elif i in EXTRA_BITS:
            interleaved[G[j_extra]] = payload[i]
            j_extra += 1
        else:
            interleaved[G[j_other]] = payload[i]
            j_other += 1
    return interleaved


def scramble_payload(interleaved, cell_id, lmax):
    """a'' of 3GPP TS 38.212 section 7.1.2."""
    a = np.asarray(interleaved, dtype=np.uint8)
    long_class = int(lmax) == 64
    m = M_LONG if long_class else M_SHORT
    excluded = {G[index] for index in (EXCLUDED_LONG if long_class else EXCLUDED_SHORT)}
    v = 2 * int(a[G[SFN_3RD_LSB_INDEX]]) + int(a[G[SFN_2ND_LSB_INDEX]])
    c = gold_sequence(cell_id, SCRAMBLE_BITS)
    s = np.zeros(PBCH_A, dtype=np.uint8)
    j = 0
    for i in range(PBCH_A):
        if i not in excluded:
            s[i] = c[j + v * m]
            j += 1
    return a ^ s


def crc_attach(bits):
    """CRC24C with no leading ones and no mask (3GPP TS 38.212 section 7.1.3)."""
    bits = np.asarray(bits, dtype=np.uint8)
    crc = tables.crc24c(bits)
    crc_bits = ((crc >> (23 - np.arange(tables.CRC_WIDTH))) & 1).astype(np.uint8)
    return np.concatenate([bits, crc_bits])


def pbch_code():
    return polar.construct(PBCH_A, PBCH_E)


# ENCODER

def encode_bch(payload32, cell_id, lmax):
    """864 coded bits of 3GPP TS 38.212 sections 7.1.1 to 7.1.5."""
    if int(lmax) not in (4, 8, 64):
        raise ValueError(f"L_max {lmax}")
    scrambled = scramble_payload(interleave(payload32), cell_id, lmax)
    return polar.encode(pbch_code(), crc_attach(scrambled)).astype(np.uint8)


def py3gpp_bch(mib24, sfn, hrf, lmax, cell_id):
    """864 coded bits from py3gpp nrBCH, which leaves the three extra bits at zero."""
    if int(lmax) not in (4, 8):
        raise ValueError("py3gpp nrBCH covers L_max 4 and 8 only")
    message = _bits(mib24, MIB_BITS).astype(np.int64)
    coded = py3gpp.nrBCH(message, int(sfn), int(hrf), int(lmax), 0, int(cell_id))
    return np.asarray(coded, dtype=np.uint8).reshape(-1)


def recover_payload(d32, cell_id, lmax64):
    """Payload from the decoded bits d(0) .. d(31), as the specification's PBCH jobs undo it."""
    d = np.asarray(d32, dtype=np.uint8).reshape(-1)[:PBCH_A]
    c = gold_sequence(cell_id, SCRAMBLE_BITS)

    # Phase from the unscrambled SFN bits
    v = 2 * int(d[G[7]]) + int(d[G[8]])

    # Descrambling
    m = 26 if lmax64 else 29
    excluded = {G[7], G[8], G[10]}
    if lmax64:
        excluded |= {G[11], G[12], G[13]}
    a = d.copy()
    j = 0
    for i in range(PBCH_A):
        if i in excluded:
            continue
        a[i] ^= c[j + v * m]
        j += 1

    # Deinterleaving
    order = list(range(1, 7)) + list(range(24, 28)) + [28, 29, 30, 31] + [0] + list(range(7, 24))
    payload = np.zeros(PBCH_A, dtype=np.uint8)
    for index, bit in enumerate(order):
        payload[bit] = a[G[index]]
    return payload


# CHANNEL

def pbch_llrs(rng, coded864, cell_id, v, snr_db=None, kind="awgn"):
    """864 stream LLRs of a PBCH in 38.211 bit order, positive for bit 0.

    The symbols come from py3gpp nrPBCH. It refuses N_ID^cell above 1007, which the block
    accepts, so those identities use nrPBCHPRBS and nrSymbolModulate directly.
    """
    coded = np.asarray(coded864, dtype=np.int64).reshape(-1)
    if coded.size != PBCH_E:
        raise ValueError("a PBCH codeword has 864 bits")
    if kind == "zero":
        return np.zeros(PBCH_E, dtype=np.int64)
    if int(cell_id) <= 1007:
        symbols = np.asarray(py3gpp.nrPBCH(int(cell_id), int(v), coded)).reshape(-1)
    else:
        sent = coded ^ np.asarray(py3gpp.nrPBCHPRBS(int(cell_id), int(v), PBCH_E), dtype=np.int64)
        symbols = np.asarray(py3gpp.nrSymbolModulate(sent, "QPSK")).reshape(-1)
    components = np.empty(PBCH_E)
    components[0::2] = symbols.real
    components[1::2] = symbols.imag
    sign = np.where(components < 0, -1, 1)
    if kind == "awgn":
        if snr_db is not None:
            sigma = np.sqrt(0.5 * 10.0 ** (-snr_db / 10.0))
            components = components + sigma * rng.standard_normal(PBCH_E)
        return channel.quantize(components)
    if kind == "near_zero":
        return sign * rng.integers(0, 2, PBCH_E)
    if kind == "saturated":
        return sign * tables.LLR_MAX
    raise ValueError(kind)


def pbch_packets(half, first_cce, llrs):
    """Eight stream packets (half, store CCE, 108 LLRs), LLR 108m + t at position t of packet m."""
    llrs = np.asarray(llrs, dtype=np.int64).reshape(-1)
    if llrs.size != PBCH_E:
        raise ValueError("a PBCH has 864 LLRs")
    if not 0 <= int(first_cce) <= STORE_CCE_MAX - PBCH_CCES + 1:
        raise ValueError(f"store CCEs {first_cce} to {first_cce + PBCH_CCES - 1} do not exist")
    return [(int(half), int(first_cce) + m, llrs[LLRS_PER_CCE * m : LLRS_PER_CCE * (m + 1)].copy())
            for m in range(PBCH_CCES)]
