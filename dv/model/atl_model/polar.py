from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import tables

REPEAT = 0
PUNCTURE = 1
SHORTEN = 2
MODE_NAMES = {REPEAT: "repeat", PUNCTURE: "puncture", SHORTEN: "shorten"}


def ceil_log2(value):
    return int(value - 1).bit_length()


def rm_params(k, e, n_max=tables.N_MAX_LOG2):
    """Mother code log2 size and rate-matching mode, 3GPP TS 38.212 section 5.3.1."""
    log2_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (log2_e - 1)) and 16 * k < 9 * e:
        n1 = log2_e - 1
    else:
        n1 = log2_e
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, n_max), 5)
    size = 1 << n
    if e >= size:
        mode = REPEAT
    elif 16 * k <= 7 * e:
        mode = PUNCTURE
    else:
        mode = SHORTEN
    return n, mode


@dataclass(frozen=True)
class Code:
    a: int
    k: int
    e: int
    n_log2: int
    mode: int
    frozen: np.ndarray  # N flags, 1 = frozen
    info: np.ndarray  # information positions, increasing
    pi: np.ndarray  # CRC interleaver, K entries

    @property
    def size(self):
        return 1 << self.n_log2


@lru_cache(maxsize=None)
def construct(a, e, n_log2=None):
    k = a + tables.CRC_WIDTH
    n_rm, mode = rm_params(k, e)
    if n_log2 is None:
        n_log2 = n_rm
    size = 1 << n_log2
    pattern = tables.subblock_pattern(size)

    # Pre-frozen set
    prefrozen = np.zeros(size, dtype=bool)
    if e < size:
        if mode == PUNCTURE:
            prefrozen[pattern[: size - e]] = True
            if e >= 3 * size // 4:
                limit = 3 * size // 4 - e // 2
            else:
                limit = 9 * size // 16 - e // 4
            prefrozen[: max(limit, 0)] = True
        else:
            prefrozen[pattern[e:]] = True

    # Most reliable K outside the pre-frozen set
    order = tables.reliability(size)[::-1]
    chosen = [index for index in order if not prefrozen[index]][:k]
    if len(chosen) < k:
        raise ValueError(f"K={k} does not fit N={size} E={e}")
    frozen = np.ones(size, dtype=np.uint8)
    frozen[chosen] = 0
    info = np.flatnonzero(frozen == 0)
    pi = tables.crc_interleaver(k)
    for array in (frozen, info, pi):
        array.setflags(write=False)
    return Code(a, k, e, n_log2, mode, frozen, info, pi)


# ENCODER

def crc_attach(payload, rnti):
    """Payload followed by CRC24C over 24 ones and the payload, RNTI on the last 16 bits."""
    payload = np.asarray(payload, dtype=np.uint8)
    block = np.concatenate([np.ones(tables.CRC_WIDTH, dtype=np.uint8), payload])
    crc = tables.crc24c(block, int(rnti))
    crc_bits = ((crc >> (23 - np.arange(tables.CRC_WIDTH))) & 1).astype(np.uint8)
    return np.concatenate([payload, crc_bits])


def crc_attach_batch(payloads, rntis):
    """Matrix form of crc_attach for a batch of equal-size payloads."""
    payloads = np.asarray(payloads, dtype=np.uint8)
    matrix, constant, _, _ = tables.crc_generator(payloads.shape[1])
    crc = (payloads.astype(np.int64) @ matrix.astype(np.int64)) & 1
    crc ^= constant[None, :]
    rnti = np.asarray(rntis, dtype=np.int64)
    crc[:, 8:] ^= (rnti[:, None] >> (15 - np.arange(16))[None, :]) & 1
    return np.concatenate([payloads, crc.astype(np.uint8)], axis=1)


def polar_transform(u):
    """x = u G_N over the last axis."""
    x = np.array(u, dtype=np.uint8, copy=True)
    size = x.shape[-1]
    half = 1
    while half < size:
        view = x.reshape(x.shape[:-1] + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return x


def polar_encode(code, c):
    c = np.asarray(c, dtype=np.uint8)
    u = np.zeros(c.shape[:-1] + (code.size,), dtype=np.uint8)
    u[..., code.info] = c[..., code.pi]
    return polar_transform(u)


def rate_match(code, x):
    size = code.size
    y = np.asarray(x)[..., tables.subblock_pattern(size)]
    e = code.e
    if e >= size:
        return y[..., np.arange(e) % size]
    if code.mode == PUNCTURE:
        return y[..., size - e :]
    return y[..., :e]


def encode(code, c):
    return rate_match(code, polar_encode(code, c))


def encode_py3gpp(code, c):
    """py3gpp encoder and rate matcher, correct only for N = 512 with E >= 512."""
    import py3gpp

    if code.size != 512 or code.e < 512:
        raise ValueError("py3gpp encodes only N = 512 with repetition")
    encoded = py3gpp.nrPolarEncode(np.asarray(c, dtype=np.int64), code.e, nmax=9, iil=True)
    return np.asarray(py3gpp.nrRateMatchPolar(encoded, code.k, code.e), dtype=np.uint8)
