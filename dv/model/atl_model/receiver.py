import numpy as np

from . import polar, tables


def saturate_store(llrs):
    return np.clip(np.asarray(llrs, dtype=np.int64), -tables.CH_LLR_MAX, tables.CH_LLR_MAX)


def descramble(stored, c_init):
    stored = np.asarray(stored, dtype=np.int64)
    sequence = tables.gold(c_init, stored.shape[-1])
    return np.where(sequence != 0, -stored, stored)


def pbch_gather(store_half, first_cce, cces):
    """r(108m + t) is LLR t of store CCE first + m, the CCEs read in store order."""
    return np.asarray(store_half[first_cce : first_cce + cces], dtype=np.int64).reshape(-1)


def pbch_descramble(stored, cell_id, phase):
    """r(i) negated where c(i + Ev) = 1, c_init = N_ID^cell (3GPP TS 38.211 section 7.3.3.1)."""
    stored = np.asarray(stored, dtype=np.int64)
    length = stored.shape[-1]
    sequence = tables.gold_window(cell_id, length * phase, length)
    return np.where(sequence != 0, -stored, stored)


def llr_magnitude_sum(stored):
    return int(np.abs(np.asarray(stored, dtype=np.int64)).sum())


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
