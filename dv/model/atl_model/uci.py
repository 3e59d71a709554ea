from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import decoder, polar, receiver, tables

A_MIN = 12
A_MAX = 140
CRC_SHORT_A_MAX = 19
CRC_SHORT = 6
CRC_LONG = 11
E_MAX = 8192
N_MAX_LOG2 = 10
PC_K_MAX = 25
PC_COUNT = 3
WM_GAP = 192
PC_REG_WIDTH = decoder.PC_REG_WIDTH
LLR_SUM_WIDTH = 18
LLRS_PER_CCE = 108


# CODE PARAMETERS

def crc_width(a):
    return CRC_SHORT if int(a) <= CRC_SHORT_A_MAX else CRC_LONG


@dataclass(frozen=True)
class UciCode:
    a: int
    e: int
    k: int
    crc_width: int
    n_pc: int
    n_wm: int
    n_log2: int
    mode: int
    invalid: bool
    reason: str = ""  # first rule that makes the job INVALID, empty when valid

    @property
    def size(self):
        return 1 << self.n_log2

    @property
    def cces(self):
        return -(-self.e // LLRS_PER_CCE)


def code_params(a, e):
    a, e = int(a), int(e)
    width = crc_width(a)
    k = a + width
    n_pc = PC_COUNT if k <= PC_K_MAX else 0
    n_wm = int(n_pc > 0 and e - k + 3 > WM_GAP)
    n_log2, mode = polar.rm_params(k, max(e, 2), N_MAX_LOG2)  # E of 0 or 1 is INVALID anyway

    # Rules in the order of the specification's list
    if not A_MIN <= a <= A_MAX:
        reason = "A outside 12 to 140"
    elif e > E_MAX:
        reason = "E above 8192"
    elif e < k + n_pc:
        reason = "E below K + n_PC"
    elif n_log2 == N_MAX_LOG2:
        reason = "N = 1024"
    else:
        reason = ""
    return UciCode(a, e, k, width, n_pc, n_wm, n_log2, mode, bool(reason), reason)


# CRC

def attach_crc(payload):
    """c = payload followed by the CRC6 or CRC11 bits, computed from zero with no mask."""
    payload = np.atleast_2d(np.asarray(payload, dtype=np.uint8))
    a = payload.shape[1]
    width = crc_width(a)
    matrix = tables.uci_crc_generator(a, width)
    crc = (payload.astype(np.int64) @ matrix.astype(np.int64)) & 1
    return np.concatenate([payload, crc.astype(np.uint8)], axis=1)


# CONSTRUCTION

@dataclass(frozen=True)
class UciConstruction:
    frozen: np.ndarray  # N flags, every position without an information bit, PC included
    pc: np.ndarray  # N flags of the PC positions
    info: np.ndarray  # K information positions, increasing; c(j) goes to info[j]
    weight: int = -1  # the minimum-weight PC position, -1 without one


@lru_cache(maxsize=None)
def _construction(a, e):
    code = code_params(a, e)
    if code.invalid and code.reason != "N = 1024":
        raise ValueError(f"no construction for A={a} E={e}: {code.reason}")
    size = code.size
    pattern = tables.subblock_pattern(size)

    # Pre-frozen set
    prefrozen = np.zeros(size, dtype=bool)
    if code.mode == polar.PUNCTURE:
        prefrozen[pattern[: size - e]] = True
        if e >= 3 * size // 4:
            limit = 3 * size // 4 - e // 2
        else:
            limit = 9 * size // 16 - e // 4
        prefrozen[: max(limit, 0)] = True
    elif code.mode == polar.SHORTEN:
        prefrozen[pattern[e:]] = True

    # K + n_PC most reliable outside the pre-frozen set, most reliable first
    order = tables.reliability(size)[::-1]
    kept = order[~prefrozen[order]][: code.k + code.n_pc]
    if kept.size < code.k + code.n_pc:
        raise ValueError(f"K + n_PC = {code.k + code.n_pc} does not fit N={size} E={e}")

    # PC positions
    pc = np.zeros(size, dtype=bool)
    pc[kept[code.k + code.n_wm :]] = True
    weight = -1
    if code.n_wm:
        candidates = kept[: code.k]
        ones = np.array([bin(int(index)).count("1") for index in candidates])
        weight = int(candidates[np.flatnonzero(ones == ones.min())[0]])
        pc[weight] = True

    frozen = np.ones(size, dtype=bool)
    frozen[kept] = False
    frozen[pc] = True
    info = np.flatnonzero(~frozen)
    for array in (frozen, pc, info):
        array.setflags(write=False)
    return UciConstruction(frozen, pc, info, weight)


def construction(code):
    return _construction(code.a, code.e)


# ENCODER

def pc_precode(c, cons):
    """Leaf bits u with the PC bits, the five-bit register held in place: leaf n reads and
    toggles R((n + 1) mod 5)."""
    c = np.atleast_2d(np.asarray(c, dtype=np.uint8))
    batch = c.shape[0]
    size = cons.frozen.size
    u = np.zeros((batch, size), dtype=np.uint8)
    register = np.zeros((batch, PC_REG_WIDTH), dtype=np.uint8)
    info_rank = np.full(size, -1)
    info_rank[cons.info] = np.arange(cons.info.size)
    for leaf in np.flatnonzero(~cons.frozen | cons.pc):
        tap = (leaf + 1) % PC_REG_WIDTH
        if cons.pc[leaf]:
            u[:, leaf] = register[:, tap]
        else:
            u[:, leaf] = c[:, info_rank[leaf]]
            register[:, tap] ^= u[:, leaf]
    return u


def rate_match(code, x):
    """Sub-block interleaving and bit selection, e(0) .. e(E-1) ahead of the channel
    interleaver."""
    size, e = code.size, code.e
    y = np.asarray(x)[..., tables.subblock_pattern(size)]
    if e >= size:
        return y[..., np.arange(e) % size]
    if code.mode == polar.PUNCTURE:
        return y[..., size - e :]
    return y[..., :e]


@lru_cache(maxsize=None)
def _channel_order(e):
    e = int(e)
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    row, column = np.triu_indices(side)
    column = column - row  # cells (i, j) with j < T - i
    position = row * side - row * (row - 1) // 2 + column
    by_column = np.lexsort((row, column))
    position = position[by_column]
    order = position[position < e].astype(np.int64)
    order.setflags(write=False)
    return order


def channel_order(e):
    """Position q of the rate-matched sequence that the k-th stream LLR carries."""
    return _channel_order(int(e))


def encode(payload, e):
    """Channel bits of a batch of payloads, in channel-interleaver output order."""
    payload = np.atleast_2d(np.asarray(payload, dtype=np.uint8))
    code = code_params(payload.shape[1], e)
    if code.invalid:
        raise ValueError(f"A={code.a} E={code.e}: {code.reason}")
    u = pc_precode(attach_crc(payload), construction(code))
    selected = rate_match(code, polar.polar_transform(u))
    return selected[..., channel_order(code.e)].astype(np.uint8)


# RATE RECOVERY

def llr_sum(llrs):
    return np.abs(np.atleast_2d(np.asarray(llrs, dtype=np.int64))).sum(axis=1)


def repeat_shift(e, size):
    """Bits dropped from a UCI repetition sum: ceil(log2(ceil(E / N)))."""
    rounds = -(-e // size)
    return (rounds - 1).bit_length()


def round_shift(total, shift):
    """Sum rounded to shift fewer bits, halves upwards, so it stays within +-31."""
    if shift == 0:
        return total
    return (total + (1 << (shift - 1))) >> shift


def recover(llrs, code):
    """Channel LLRs d(0) .. d(N-1) and the LLR magnitude sum from the stream-order LLRs.

    The LLRs pass the 6-bit store saturation first, as in the block.
    """
    r = receiver.saturate_store(np.atleast_2d(llrs))
    batch, e = r.shape
    if e != code.e:
        raise ValueError(f"{e} LLRs for E={code.e}")
    size = code.size
    s = np.empty_like(r)
    s[:, channel_order(e)] = r

    if e >= size:
        rounds = -(-e // size)
        padded = np.zeros((batch, rounds * size), dtype=np.int64)
        padded[:, :e] = s
        y = round_shift(padded.reshape(batch, rounds, size).sum(axis=1), repeat_shift(e, size))
    elif code.mode == polar.PUNCTURE:
        y = np.zeros((batch, size), dtype=np.int64)
        y[:, size - e :] = s
    else:
        y = np.full((batch, size), tables.LLR_MAX, dtype=np.int64)
        y[:, :e] = s

    d = np.zeros_like(y)
    d[:, tables.subblock_pattern(size)] = y
    return d, np.abs(r).sum(axis=1)


def float_recover(llrs, code, shortened=1e3):
    """Floating-point rate recovery for the peer, with no saturation."""
    r = np.atleast_2d(np.asarray(llrs, dtype=np.float64))
    batch, e = r.shape
    size = code.size
    s = np.empty_like(r)
    s[:, channel_order(e)] = r
    if e >= size:
        rounds = -(-e // size)
        padded = np.zeros((batch, rounds * size))
        padded[:, :e] = s
        y = padded.reshape(batch, rounds, size).sum(axis=1)
    elif code.mode == polar.PUNCTURE:
        y = np.zeros((batch, size))
        y[:, size - e :] = s
    else:
        y = np.full((batch, size), shortened)
        y[:, :e] = s
    d = np.zeros_like(y)
    d[:, tables.subblock_pattern(size)] = y
    return d


# DECODER

def decode_channels(channels, codes, lsize, early_termination=False, trace=False):
    """Bit-exact decode of recovered channel LLRs, one UciCode per row, one N per call."""
    channels = np.atleast_2d(np.asarray(channels))
    count = channels.shape[0]
    if len({code.size for code in codes}) != 1:
        raise ValueError("one mother code size per call")
    constructions = [construction(code) for code in codes]
    frozen = np.stack([cons.frozen for cons in constructions])
    pc = np.stack([cons.pc for cons in constructions])
    coded = np.full(frozen.shape, -1, dtype=np.int64)
    for row, cons in enumerate(constructions):
        coded[row, cons.info] = np.arange(cons.info.size)
    a = np.array([code.a for code in codes])
    width = np.array([code.crc_width for code in codes])
    lsize = np.broadcast_to(np.asarray(lsize), (count,))
    rnti = np.zeros((count, decoder.SLOTS), dtype=np.int64)
    list_decoder = decoder.ListDecoder(
        channels, frozen, coded, a, lsize, rnti, np.ones(count, dtype=np.int64), trace=trace,
        early_termination=early_termination, uci_crc=width, pc=pc)
    return list_decoder.run()


def decode(llrs, a, e, lsize, early_termination=False, trace=False):
    code = code_params(a, e)
    if code.invalid:
        raise ValueError(f"A={code.a} E={code.e}: {code.reason}")
    channels, _ = recover(llrs, code)
    return decode_channels(channels, [code] * channels.shape[0], lsize, early_termination,
                           trace)
