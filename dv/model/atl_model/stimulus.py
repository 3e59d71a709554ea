from dataclasses import dataclass

import numpy as np

from . import channel, polar, tables

CODE_SIZES = (128, 256, 512)


@dataclass
class Transmission:
    code: polar.Code
    payload: np.ndarray
    rnti: int
    c_init: int
    llrs: np.ndarray  # E stream LLRs, 8 bits, candidate order
    snr_db: float


def random_payload(rng, a):
    return rng.integers(0, 2, a).astype(np.uint8)


def reference_snr(code):
    """Es/N0 near the decoding threshold of a code, a rough centre for random noise."""
    return 1.5 + 10.0 * np.log10(2.0 * code.k / code.e)


def coded_bits(code, payload, rnti):
    return polar.encode(code, polar.crc_attach(payload, rnti))


def make_llrs(code, payload, rnti, c_init, rng, snr_db=None, kind="awgn", flip_rate=0.0,
              coded=None):
    """Stream LLRs of one candidate after scrambling and QPSK."""
    if coded is None:
        coded = coded_bits(code, payload, rnti)
    bits = channel.scramble(coded, c_init)
    if kind == "awgn":
        received, _ = channel.qpsk_awgn(bits, snr_db, rng)
        llrs = channel.quantize(received)
    elif kind == "noiseless":
        llrs = np.where(bits != 0, -channel.NOISELESS_LLR, channel.NOISELESS_LLR).astype(np.int64)
    elif kind == "saturated":
        signs = bits ^ (rng.random(bits.shape) < flip_rate)
        llrs = np.where(signs != 0, -tables.LLR_MAX, tables.LLR_MAX).astype(np.int64)
    elif kind == "noise":
        llrs = rng.choice([-tables.LLR_MAX, tables.LLR_MAX], size=bits.shape).astype(np.int64)
    elif kind == "zero":
        llrs = np.zeros(bits.shape, dtype=np.int64)
    else:
        raise ValueError(kind)
    return Transmission(code, payload, int(rnti), int(c_init), llrs, snr_db)


def random_rntis(rng):
    return [int(value) for value in rng.choice(np.arange(1, 0xFFF0), size=8, replace=False)]


def pick_code(rng, n_log2=None, a=None, al=None):
    """Random (A, E) whose mother code has the given size. PDCCH sizes first, else any E."""
    for _ in range(10000):
        if al is not None:
            e = 108 * al
        elif n_log2 in (None, 7, 8, 9) and rng.random() < 0.8:
            e = 108 * int(rng.choice([1, 2, 4, 8, 16] if n_log2 is None else
                                    {7: [1], 8: [2], 9: [4, 8, 16]}[n_log2]))
        else:
            e = int(rng.integers(36, 1729))
        a_max = min(tables.A_MAX, e - tables.CRC_WIDTH)
        if a_max < tables.A_MIN:
            continue
        if a == "min":
            a_value = tables.A_MIN
        elif a == "max":
            a_value = a_max
        elif a is None:
            a_value = int(rng.integers(tables.A_MIN, a_max + 1))
        else:
            a_value = int(a)
            if a_value > a_max:
                continue
        size_log2, _ = polar.rm_params(a_value + tables.CRC_WIDTH, e)
        if n_log2 is not None and size_log2 != n_log2:
            continue
        try:
            return polar.construct(a_value, e)
        except ValueError:
            continue
    raise ValueError(f"no code with n_log2={n_log2} a={a}")


# CODES WITH PLANTED NODES

SMALL_A = (4, 8)  # N = 32 holds at most 32 information bits, so A stays below A_MIN there


def payload_range(size):
    if size < 64:
        return SMALL_A
    return tables.A_MIN, min(tables.A_MAX, size - tables.CRC_WIDTH)


def planted_frozen(rng, size, k):
    """A frozen map with K information leaves, built from nodes of random class and size."""
    share = k / size
    frozen = np.ones(size, dtype=np.uint8)
    weights = np.array([1.0 - share, share, 0.25, 0.25])

    def fill(first, span):
        if 2 <= span <= 16 and rng.random() < 0.5:
            choices = 4 if span >= 4 else 3
            pattern = int(rng.choice(choices, p=weights[:choices] / weights[:choices].sum()))
            block = [np.ones(span), np.zeros(span), np.r_[np.ones(span - 1), 0],
                     np.r_[1, np.zeros(span - 1)]][pattern]
            frozen[first : first + span] = block
            return
        if span == 1:
            frozen[first] = rng.random() >= share
            return
        fill(first, span // 2)
        fill(first + span // 2, span // 2)

    fill(0, size)

    # Exactly K information leaves
    info = np.flatnonzero(frozen == 0)
    if info.size > k:
        frozen[rng.choice(info, info.size - k, replace=False)] = 1
    elif info.size < k:
        spare = np.flatnonzero(frozen == 1)
        frozen[rng.choice(spare, k - info.size, replace=False)] = 0
    return frozen


def planted_code(rng, n_log2, a=None):
    """A code of 2^n_log2 leaves outside the 3GPP construction, with nodes of every class."""
    size = 1 << n_log2
    low, high = payload_range(size)
    if a == "min":
        a = low
    elif a == "max":
        a = high
    elif a is None:
        a = int(rng.integers(low, high + 1))
    k = a + tables.CRC_WIDTH
    frozen = planted_frozen(rng, size, k)
    info = np.flatnonzero(frozen == 0)
    pi = tables.crc_interleaver(k)
    for array in (frozen, info):
        array.setflags(write=False)
    return polar.Code(a, k, size, n_log2, polar.REPEAT, frozen, info, pi)


# UCI STIMULUS

UCI_E_MAX = 8192
UCI_N_MAX_LOG2 = 10
UCI_PC_K_MAX = 25
UCI_WM_GAP = 192


def uci_crc_width(a):
    return 6 if a <= 19 else 11


def uci_rate_matching(a, e):
    """(n_log2, mode, n_pc, n_wm) of a UCI code from the uplink rule, written from the
    specification apart from the model, so that the generators can aim at a mode and N."""
    k = a + uci_crc_width(a)
    n_pc = 3 if k <= UCI_PC_K_MAX else 0
    n_wm = int(n_pc == 3 and e - k + 3 > UCI_WM_GAP)
    ceil_e = int(np.ceil(np.log2(e)))
    if 8 * e <= 9 * 2 ** (ceil_e - 1) and 16 * k < 9 * e:
        n1 = ceil_e - 1
    else:
        n1 = ceil_e
    n2 = int(np.ceil(np.log2(8 * k)))
    n_log2 = max(min(n1, n2, UCI_N_MAX_LOG2), 5)
    size = 1 << n_log2
    if e >= size:
        mode = "repetition"
    elif 16 * k <= 7 * e:
        mode = "puncturing"
    else:
        mode = "shortening"
    return n_log2, mode, n_pc, n_wm


def uci_valid(a, e):
    if not 12 <= a <= 140 or e > UCI_E_MAX:
        return False
    n_log2, _, n_pc, _ = uci_rate_matching(a, e)
    return e >= a + uci_crc_width(a) + n_pc and n_log2 < UCI_N_MAX_LOG2


def uci_cces(e):
    return -(-e // 108)


def uci_stream(rng, bits, kind="awgn", snr_db=None):
    """Stream LLRs of the E coded bits of one UCI job, already in channel-interleaver order."""
    bits = np.asarray(bits, dtype=np.uint8)
    if kind == "awgn":
        received, _ = channel.qpsk_awgn(bits, snr_db, rng)
        return channel.quantize(received)
    if kind == "noiseless":
        return np.where(bits != 0, -channel.NOISELESS_LLR, channel.NOISELESS_LLR).astype(np.int64)
    if kind == "saturated":
        return np.where(bits != 0, -tables.LLR_MAX, tables.LLR_MAX).astype(np.int64)
    if kind == "positive":
        return np.full(bits.shape, tables.LLR_MAX, dtype=np.int64)
    if kind == "negative":
        return np.full(bits.shape, -tables.LLR_MAX, dtype=np.int64)
    if kind == "noise":
        return np.clip(np.rint(rng.normal(0.0, 10.0, bits.shape)), -tables.LLR_MAX,
                       tables.LLR_MAX).astype(np.int64)
    if kind == "zero":
        return np.zeros(bits.shape, dtype=np.int64)
    raise ValueError(kind)


def uci_packets(rng, half, first_cce, llrs):
    """Packets (half, store CCE, 108 LLRs) of one UCI job. LLR 108m + t goes to position t of
    packet m, and the rest of the last packet carries junk that the block must ignore."""
    llrs = np.asarray(llrs, dtype=np.int64).reshape(-1)
    count = uci_cces(llrs.size)
    padded = rng.integers(-128, 128, 108 * count)
    padded[: llrs.size] = llrs
    return [(int(half), int(first_cce) + m, padded[108 * m : 108 * (m + 1)].copy())
            for m in range(count)]


def uci_reference_snr(a, e):
    k = a + uci_crc_width(a)
    return 1.5 + 10.0 * np.log10(2.0 * k / e)
