import numpy as np

from . import polar, tables


def saturate_store(llrs):
    return np.clip(np.asarray(llrs, dtype=np.int64), -tables.CH_LLR_MAX, tables.CH_LLR_MAX)


def descramble(stored, c_init):
    stored = np.asarray(stored, dtype=np.int64)
    sequence = tables.gold(c_init, stored.shape[-1])
    return np.where(sequence != 0, -stored, stored)


def rate_recover(code, s):
    """8-bit channel LLRs d(0) .. d(N-1) from the E descrambled LLRs."""
    s = np.asarray(s, dtype=np.int64)
    size, e = code.size, code.e
    y = np.zeros(s.shape[:-1] + (size,), dtype=np.int64)
    if e >= size:
        for start in range(0, e, size):
            chunk = s[..., start : start + size]
            y[..., : chunk.shape[-1]] = np.clip(
                y[..., : chunk.shape[-1]] + chunk, -tables.LLR_MAX, tables.LLR_MAX
            )
    elif code.mode == polar.PUNCTURE:
        y[..., size - e :] = s
    else:
        y[..., :e] = s
        y[..., e:] = tables.LLR_MAX
    d = np.zeros_like(y)
    d[..., tables.subblock_pattern(size)] = y
    return d


def float_rate_recover(code, s, shortened=1e3):
    """Floating-point rate recovery for the peer, with no saturation."""
    s = np.asarray(s, dtype=np.float64)
    size, e = code.size, code.e
    y = np.zeros(s.shape[:-1] + (size,))
    if e >= size:
        for start in range(0, e, size):
            chunk = s[..., start : start + size]
            y[..., : chunk.shape[-1]] += chunk
    elif code.mode == polar.PUNCTURE:
        y[..., size - e :] = s
    else:
        y[..., :e] = s
        y[..., e:] = shortened
    d = np.zeros_like(y)
    d[..., tables.subblock_pattern(size)] = y
    return d
