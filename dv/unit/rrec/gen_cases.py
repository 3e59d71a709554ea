#!/usr/bin/env python3
"""Rate-recovery cases for the atl_rrec testbench, with expected channel memory contents.

The UCI cases take their expected channel LLRs and magnitude sums from the reference model's
uci.recover(), after checking its channel_order() and recover() against the functions below.
"""

import argparse
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np
from py3gpp import nrPBCHPRBS, nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from atl_model import coreset, polar, receiver, tables  # noqa: E402

REPEAT, PUNCTURE, SHORTEN = 0, 1, 2
MODE_NAMES = {REPEAT: "repetition", PUNCTURE: "puncturing", SHORTEN: "shortening"}
CH_LLR_MAX = 31
LLR_MAX = 127
STORE_CCES = 128
LLR_SUM_MAX = (1 << 16) - 1
PBCH_A = 32
PBCH_E = 864
PBCH_CCES = 8
PBCH_FLOOR_RESET = 864
CELL_ID_MAX = 1023
AL_CODES = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}
LLRS_PER_CCE = 108
UCI_A_MIN, UCI_A_MAX = 12, 140
UCI_E_MAX = 8192
UCI_N_MAX_LOG2 = 9  # the block's largest code, N = 1024 is INVALID
PREP_CYCLES_TARGET = 1100  # acceptance to rrec_done at E = 8,192
WINDOW = 32  # code positions of one window
LANES = 18  # LLRs of a REG word and of a tile row
ROUNDING_MAX = 5
SUBBLOCK_PERM = [int(p) for p in subblock_interleaving(np.arange(32))]


def ceil_log2(value):
    return int(value - 1).bit_length()


def rm_params(k, e, n_max=9):
    log2_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (log2_e - 1)) and 16 * k < 9 * e:
        n1 = log2_e - 1
    else:
        n1 = log2_e
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, n_max), 5)
    if e >= (1 << n):
        return n, REPEAT
    if 16 * k <= 7 * e:
        return n, PUNCTURE
    return n, SHORTEN


def bundle_map(geo):
    """f(x) of 3GPP TS 38.211 section 7.3.2.2 and the bundle size."""
    if not geo["interleaved"]:
        return 6, lambda x: x
    bundle, rows = geo["bundle"], geo["r"]
    count = 6 * geo["cce_count"] // bundle
    columns = count // rows

    def mapping(x):
        c, r = divmod(x, rows)
        return (r * columns + c + geo["shift"]) % count

    return bundle, mapping


def gather_addresses(geo, first_cce, al):
    """Store word addresses of the candidate's REGs in mapping order."""
    bundle, mapping = bundle_map(geo)
    duration = geo["duration"]
    regs = []
    for j in range(first_cce, first_cce + al):
        for w in range(6):
            rho = bundle * mapping(6 * j // bundle + w // bundle) + w % bundle
            regs.append((rho % duration, rho // duration, (geo["store_base"] + j) * 6 + w))
    regs.sort()
    return [address for _, _, address in regs]


def recover(r, c, k):
    """Descrambling by c, rate recovery and sub-block deinterleaving."""
    e = len(r)
    n_log2, mode = rm_params(k, e)
    size = 1 << n_log2
    s = np.where(np.asarray(c, dtype=np.int64) != 0, -r, r)
    y = np.zeros(size, dtype=np.int64)
    if mode == REPEAT:
        for i in range(e):
            y[i % size] = np.clip(y[i % size] + s[i], -LLR_MAX, LLR_MAX)
    return n_log2, mode, s, select_and_deinterleave(y, s, mode)


def select_and_deinterleave(y, s, mode):
    """Punctured or shortened positions around s in y, then sub-block deinterleaving."""
    e = len(s)
    size = len(y)
    if mode == PUNCTURE:
        y[size - e :] = s
    elif mode == SHORTEN:
        y[:e] = s
        y[e:] = LLR_MAX
    d = np.zeros(size, dtype=np.int64)
    sub = size // 32
    for n in range(size):
        d[SUBBLOCK_PERM[32 * n // size] * sub + n % sub] = y[n]
    return d


def model_coreset(geo):
    return coreset.Coreset(geo["store_base"], geo["cce_count"], geo["duration"], geo["bundle"],
                           geo["interleaved"], geo["r"], geo["shift"])


def model_check(case):
    """Compare with the reference model's gather, descrambling and rate recovery."""
    store = np.zeros((STORE_CCES, 6, 18), dtype=np.int64)
    for address, word in zip(case["addresses"], case["words"]):
        store[divmod(address, 6)] = word
    if case["pbch"]:
        # The PBCH gather equals that of a one-symbol non-interleaved CORESET at its first CCE
        geo = coreset.Coreset(case["first_cce"], PBCH_CCES, 1, 6, False, 2, 0)
        gathered = coreset.gather(geo, store, 0, PBCH_CCES)
    else:
        gathered = coreset.gather(model_coreset(case["geo"]), store, case["first_cce"],
                                  case["al"])
    if not np.array_equal(gathered, case["r"]):
        return False
    if case["pbch"]:
        offset = PBCH_E * case["phase"]
        sequence = tables.gold(case["c_init"], offset + PBCH_E)[offset:]
        descrambled = np.where(sequence != 0, -case["r"], case["r"])
    else:
        descrambled = receiver.descramble(case["r"], case["c_init"])
    if not np.array_equal(descrambled, case["s"]):
        return False
    code = polar.construct(case["a"], case["e"])
    return np.array_equal(receiver.rate_recover(code, case["s"]), case["d"])


def random_geometry(rng, duration=None, interleaved=None, bundle=None):
    duration = duration or int(rng.integers(1, 4))
    interleaved = bool(rng.integers(0, 2)) if interleaved is None else interleaved
    bundle = bundle or int(rng.choice([3, 6] if duration == 3 else [2, 6]))
    rows = int(rng.choice([2, 3, 6]))
    while True:
        cce_count = duration * int(rng.integers(1, STORE_CCES // duration + 1))
        if not interleaved or (6 * cce_count) % (bundle * rows) == 0:
            break
    return {
        "store_base": int(rng.integers(0, STORE_CCES - cce_count + 1)),
        "cce_count": cce_count,
        "duration": duration,
        "bundle": bundle if interleaved else int(rng.choice([2, 3, 6])),
        "interleaved": interleaved,
        "r": rows if interleaved else int(rng.integers(0, 8)),
        "shift": int(rng.integers(0, 275)),
    }


def fit_geometry(rng, al, **kwargs):
    while True:
        geo = random_geometry(rng, **kwargs)
        if geo["cce_count"] >= al:
            return geo


# CORESETs outside the specification, which the scheduler marks INVALID, so the block never
# gives them to rate recovery. They check rate recovery alone. Each has a CCE count that is
# not a multiple of its duration and keeps every other geometry rule.
OUTSIDE_SPEC = [
    # name, geometry, ALs
    ("outside-spec-d2-cce25", {"store_base": 90, "cce_count": 25, "duration": 2, "bundle": 6,
                               "interleaved": False, "r": 0, "shift": 0}, [1, 16]),
    ("outside-spec-d3-cce40", {"store_base": 3, "cce_count": 40, "duration": 3, "bundle": 6,
                               "interleaved": False, "r": 0, "shift": 0}, [1, 8]),
    ("outside-spec-d2-b2-cce33", {"store_base": 17, "cce_count": 33, "duration": 2, "bundle": 2,
                                  "interleaved": True, "r": 3, "shift": 274}, [1, 4]),
    ("outside-spec-d2-b6-cce45", {"store_base": 0, "cce_count": 45, "duration": 2, "bundle": 6,
                                  "interleaved": True, "r": 3, "shift": 131}, [1, 16]),
    ("outside-spec-d3-b3-cce64", {"store_base": 64, "cce_count": 64, "duration": 3, "bundle": 3,
                                  "interleaved": True, "r": 2, "shift": 7}, [1, 2]),
    ("outside-spec-d3-b6-cce20", {"store_base": 108, "cce_count": 20, "duration": 3,
                                  "bundle": 6, "interleaved": True, "r": 2, "shift": 250},
     [1, 8]),
]


def make_case(rng, geo, al, a, saturated=False, missing=False, cancel=0, name=""):
    """A cancel above zero abandons the job after that many cycles, below zero resets it."""
    e = 108 * al
    k = a + 24
    if rng.integers(0, 2):
        first_cce = int(rng.integers(0, geo["cce_count"] // al)) * al
    else:
        first_cce = int(rng.integers(0, geo["cce_count"] - al + 1))
    addresses = gather_addresses(geo, first_cce, al)
    if saturated:
        words = rng.choice([-CH_LLR_MAX, CH_LLR_MAX], size=(len(addresses), 18))
    else:
        words = rng.integers(-CH_LLR_MAX, CH_LLR_MAX + 1, size=(len(addresses), 18))
    c_init = int(rng.integers(0, 1 << 31))
    n_log2, mode, s, d = recover(words.reshape(-1), nrPRBS(c_init, e), k)
    return {
        "name": name,
        "pbch": False,
        "phase": 0,
        "geo": geo,
        "half": int(rng.integers(0, 2)),
        "first_cce": first_cce,
        "al": al,
        "a": a,
        "k": k,
        "e": e,
        "n_log2": n_log2,
        "mode": mode,
        "c_init": c_init,
        "missing": missing,
        "cancel": cancel,
        "addresses": addresses,
        "words": words,
        "r": words.reshape(-1),
        "s": s,
        "d": d,
    }


def make_pbch_case(rng, phase, cell_id, first_cce, llrs="random", floor="random",
                   missing=False, cancel=0, name=""):
    """PBCH job on store CCEs first_cce to first_cce + 7, read in store order.

    The floor is "at", "above" or "below" the sum, a number, or random.
    """
    addresses = [(first_cce + m) * 6 + w for m in range(PBCH_CCES) for w in range(6)]
    shape = (len(addresses), 18)
    if llrs == "zero":
        words = np.zeros(shape, dtype=np.int64)
    elif llrs == "saturated":
        words = rng.choice([-CH_LLR_MAX, CH_LLR_MAX], size=shape)
    elif llrs == "positive":
        words = np.full(shape, CH_LLR_MAX, dtype=np.int64)
    elif llrs == "negative":
        words = np.full(shape, -CH_LLR_MAX, dtype=np.int64)
    else:
        words = rng.integers(-CH_LLR_MAX, CH_LLR_MAX + 1, size=shape)
    r = words.reshape(-1)

    # c(i + 864v) of 3GPP TS 38.211 section 7.3.3.1, taken two ways
    sequence = np.asarray(nrPBCHPRBS(cell_id, phase, PBCH_E), dtype=np.int64)
    offset = PBCH_E * phase
    if not np.array_equal(sequence, np.asarray(nrPRBS(cell_id, offset + PBCH_E))[offset:]):
        raise RuntimeError("nrPBCHPRBS and nrPRBS disagree")
    n_log2, mode, s, d = recover(r, sequence, PBCH_A + 24)

    llr_sum = int(np.abs(r).sum())
    if floor == "at":
        floor = llr_sum
    elif floor == "above":
        floor = llr_sum + 1
    elif floor == "below":
        floor = max(llr_sum - 1, 0)
    elif floor == "random":
        floor = int(rng.integers(0, LLR_SUM_MAX + 1))
    return {
        "name": name,
        "pbch": True,
        "phase": phase,
        "floor": floor,
        "llr_sum": 0 if missing else llr_sum,
        "below": (not missing) and llr_sum < floor,
        "geo": random_geometry(rng),  # the slot's CORESET, which the job must not use
        "half": int(rng.integers(0, 2)),
        "first_cce": first_cce,
        "al": 8,
        "a": PBCH_A,
        "k": PBCH_A + 24,
        "e": PBCH_E,
        "n_log2": n_log2,
        "mode": mode,
        "c_init": cell_id,
        "missing": missing,
        "cancel": cancel,
        "addresses": addresses,
        "words": words,
        "r": r,
        "s": s,
        "d": d,
    }


def add_sums(rng, cases):
    """Sum and floor of the DCI cases, whose below-floor flag stays low whatever the floor."""
    for case in cases:
        case["llr_sum"] = 0 if case["missing"] else int(np.abs(case["r"]).sum())
        case["floor"] = int(rng.integers(0, LLR_SUM_MAX + 1))
        case["below"] = False


def build_pbch_cases(rng):
    cases = []
    firsts = [0, STORE_CCES - PBCH_CCES]
    relations = ["at", "above", "below", "random"]

    # Every phase at N_ID^cell 0, 1007 and a random one
    for phase in range(8):
        for index, cell_id in enumerate([0, 1007, int(rng.integers(1, 1007))]):
            choice = (phase + index) % 3
            first = firsts[choice] if choice < 2 else int(rng.integers(1, 120))
            cases.append(make_pbch_case(rng, phase, cell_id, first,
                                        floor=relations[(3 * phase + index) % 4],
                                        name=f"pbch-v{phase}-id{cell_id}"))

    # N_ID^cell above 1007 is taken as written
    cases.append(make_pbch_case(rng, 5, CELL_ID_MAX, 77, name="pbch-v5-id1023"))

    # All-zero input, with the floor at reset, zero and one
    for phase, floor in [(0, PBCH_FLOOR_RESET), (3, 0), (7, 1)]:
        first = int(rng.choice(firsts))
        cases.append(make_pbch_case(rng, phase, int(rng.integers(0, 1008)), first, llrs="zero",
                                    floor=floor, name=f"pbch-zero-floor{floor}"))

    # Saturated input, the sum at its largest
    for llrs, floor in [("saturated", "at"), ("saturated", "above"), ("positive", "below"),
                        ("negative", LLR_SUM_MAX), ("saturated", PBCH_FLOOR_RESET)]:
        cases.append(make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                                    int(rng.integers(0, 121)), llrs=llrs, floor=floor,
                                    name=f"pbch-{llrs}"))

    # Unwritten CCE, abandoned preparation and reset mid-job
    for first in firsts:
        cases.append(make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                                    first, missing=True, name="pbch-missing"))
    for cancel in [2, 25, -20]:
        cases.append(make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                                    int(rng.integers(0, 121)), cancel=cancel,
                                    name="pbch-cancel" if cancel > 0 else "pbch-reset"))
    return cases


def mixed_cases(rng, pbch_cases):
    """DCI jobs between PBCH jobs, so that neither kind leaves state behind for the other."""
    mixed = []
    for index, case in enumerate(pbch_cases):
        mixed.append(case)
        if index % 4 == 3:
            al = int(rng.choice([1, 8, 16]))
            dci = make_case(rng, fit_geometry(rng, al), al, random_a(rng, al))
            add_sums(rng, [dci])
            mixed.append(dci)
    return mixed


def random_a(rng, al):
    return int(rng.integers(12, min(140, 108 * al - 24) + 1))


def build_cases(rng, count):
    cases = []

    # Corner cases
    for a, al in [(23, 1), (24, 1), (70, 2), (71, 2), (12, 1), (84, 1), (140, 2), (140, 16),
                  (12, 16), (140, 8), (12, 8), (100, 4)]:
        cases.append(make_case(rng, fit_geometry(rng, al), al, a))
    for al in [1, 2, 4, 8, 16]:
        cases.append(make_case(rng, fit_geometry(rng, al), al, random_a(rng, al), saturated=True))

    # Every duration and bundle size, interleaved or not, at every AL
    for duration in [1, 2, 3]:
        for bundle in [None, 3 if duration == 3 else 2, 6]:
            for al in [1, 2, 4, 8, 16]:
                geo = fit_geometry(rng, al, duration=duration, interleaved=bundle is not None,
                                   bundle=bundle)
                cases.append(make_case(rng, geo, al, random_a(rng, al)))

    # Unwritten CCE and abandoned preparations
    for al in [1, 4, 16]:
        cases.append(make_case(rng, fit_geometry(rng, al), al, random_a(rng, al), missing=True))
    for delay in [1, 3, 8, 40]:
        al = 8
        cases.append(make_case(rng, fit_geometry(rng, al), al, random_a(rng, al), cancel=delay))

    # Reset during a preparation, the same job following in the first cycle after reset
    for delay in [2, 30]:
        al = 16
        cases.append(make_case(rng, fit_geometry(rng, al), al, random_a(rng, al), cancel=-delay))

    while len(cases) < count:
        al = int(rng.choice([1, 2, 4, 8, 16]))
        cases.append(make_case(rng, fit_geometry(rng, al), al, random_a(rng, al)))

    # Outside the specification, rate recovery alone
    for name, geo, levels in OUTSIDE_SPEC:
        for al in levels:
            cases.append(make_case(rng, dict(geo), al, random_a(rng, al), name=name))
    return cases


# UCI JOBS
def uci_k(a):
    return a + (6 if a <= 19 else 11)


def uci_pc(k):
    return 3 if k <= 25 else 0


def uci_valid(a, e):
    k = uci_k(a)
    return UCI_A_MIN <= a <= UCI_A_MAX and k + uci_pc(k) <= e <= UCI_E_MAX \
        and rm_params(k, e, 10)[0] <= UCI_N_MAX_LOG2


def triangle_side(e):
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    return side


def channel_order(e):
    """Position q in e of the k-th stream LLR, by the cells of the triangle column by column."""
    side = triangle_side(e)
    order = []
    for j in range(side):
        for i in range(side - j):
            q = i * side - i * (i - 1) // 2 + j
            if q < e:
                order.append(q)
    return np.array(order, dtype=np.int64)


def repetition_rounding(e, size):
    """Bits w dropped from a UCI repetition sum, the least w with E <= 2^w N."""
    w = 0
    while e > size << w:
        w += 1
    return w


def uci_recover(r, k):
    """Channel deinterleaving, exact repetition sums rounded once, sub-block deinterleaving."""
    e = len(r)
    n_log2, mode = rm_params(k, e, 10)
    size = 1 << n_log2
    s = np.zeros(e, dtype=np.int64)
    s[channel_order(e)] = r
    y = np.zeros(size, dtype=np.int64)
    if mode == REPEAT:
        np.add.at(y, np.arange(e) % size, s)
        w = repetition_rounding(e, size)
        if w > 0:
            y = np.array([(int(v) + (1 << (w - 1))) // (1 << w) for v in y], dtype=np.int64)
    return n_log2, mode, s, select_and_deinterleave(y, s, mode)


def model_mode(value):
    """The model's mode as one of ours, whether it is kept as a number or a name."""
    if isinstance(value, str):
        for mode, name in MODE_NAMES.items():
            if value.lower().startswith(name[:5]):
                return mode
        raise ValueError(f"unknown rate-matching mode {value!r}")
    return int(value)


def uci_model_expect(case):
    """Expected channel LLRs and sum from the model, after the cross-checks against ours."""
    from atl_model import uci  # noqa: PLC0415

    code = uci.code_params(case["a"], case["e"])
    if code.invalid or code.k != case["k"] or code.n_log2 != case["n_log2"] \
            or model_mode(code.mode) != case["mode"]:
        return f"code parameters {code}"
    if not np.array_equal(np.asarray(uci.channel_order(case["e"])), channel_order(case["e"])):
        return "channel_order"
    d, llr_sum = uci.recover(case["r"][None, :], code)
    d = np.asarray(d, dtype=np.int64)[0]
    llr_sum = int(np.asarray(llr_sum)[0])
    if not np.array_equal(d, case["d"]):
        return "recover() channel LLRs"
    if llr_sum != int(np.abs(case["r"]).sum()):
        return "recover() magnitude sum"
    case["d"] = d
    case["model_sum"] = llr_sum
    return ""


def make_uci_case(rng, a, e, llrs="random", missing=False, cancel=0, first_cce=None,
                  limit=PREP_CYCLES_TARGET, name=""):
    """UCI job on ceil(E/108) store CCEs from first_cce, LLR 108m + t in packet m at t.

    llrs is "random", "saturated" (both signs), "positive", "negative" or "halves" (-1, 0 and
    +1, so that many sums land on a rounding tie).
    """
    if not uci_valid(a, e):
        raise ValueError(f"A {a} with E {e} is not a UCI job the block decodes")
    k = uci_k(a)
    cces = -(-e // LLRS_PER_CCE)
    if first_cce is None:
        first_cce = int(rng.integers(0, STORE_CCES - cces + 1))
    if llrs == "saturated":
        r = rng.choice([-CH_LLR_MAX, CH_LLR_MAX], size=e)
    elif llrs == "positive":
        r = np.full(e, CH_LLR_MAX, dtype=np.int64)
    elif llrs == "negative":
        r = np.full(e, -CH_LLR_MAX, dtype=np.int64)
    elif llrs == "halves":
        r = rng.choice([-1, 0, 1], size=e)
    else:
        r = rng.integers(-CH_LLR_MAX, CH_LLR_MAX + 1, size=e)
    r = np.asarray(r, dtype=np.int64)

    # The tail of the last packet holds random values that the job must ignore
    packed = rng.integers(-CH_LLR_MAX, CH_LLR_MAX + 1, size=cces * LLRS_PER_CCE)
    packed[:e] = r
    words = packed.reshape(-1, 18)
    addresses = [first_cce * 6 + w for w in range(len(words))]
    n_log2, mode, s, d = uci_recover(r, k)
    return {
        "name": name or f"uci-a{a}-e{e}",
        "pbch": False,
        "uci": True,
        "phase": 0,
        "floor": int(rng.integers(0, LLR_SUM_MAX + 1)),
        "llr_sum": 0 if missing else int(np.abs(r).sum()),
        "below": False,
        "limit": limit,
        "geo": random_geometry(rng),  # the slot's CORESET, which the job must not use
        "half": int(rng.integers(0, 2)),
        "first_cce": first_cce,
        "al": int(rng.choice([1, 2, 4, 8, 16])),
        "a": a,
        "k": k,
        "e": e,
        "n_log2": n_log2,
        "mode": mode,
        "c_init": int(rng.integers(0, 1 << 31)),  # zero from the scheduler, ignored
        "missing": missing,
        "cancel": cancel,
        "addresses": addresses,
        "words": words,
        "r": r,
        "s": s,
        "d": d,
    }


@lru_cache(maxsize=None)
def uci_pairs():
    """Every valid (A, E) by (n, mode), and the largest E of each n."""
    by_code = {}
    largest = {}
    for a in range(UCI_A_MIN, UCI_A_MAX + 1):
        k = uci_k(a)
        for e in range(k + uci_pc(k), UCI_E_MAX + 1):
            n_log2, mode = rm_params(k, e, 10)
            if n_log2 > UCI_N_MAX_LOG2:
                continue
            by_code.setdefault((n_log2, mode), []).append((a, e))
            if e >= largest.get(n_log2, (0, 0))[1]:
                largest[n_log2] = (a, e)
    return by_code, largest


def build_uci_cases(rng):
    cases = []
    by_code, largest = uci_pairs()

    # Every mode that occurs at every N, two pairs each, and the largest E of each N
    for (n_log2, mode), pairs in sorted(by_code.items()):
        for index in rng.choice(len(pairs), size=min(2, len(pairs)), replace=False):
            a, e = pairs[int(index)]
            cases.append(make_uci_case(rng, a, e, name=f"uci-n{1 << n_log2}-{MODE_NAMES[mode]}"))
    for n_log2, (a, e) in sorted(largest.items()):
        cases.append(make_uci_case(rng, a, e, name=f"uci-n{1 << n_log2}-largest-e{e}"))

    # Repetition at N = 32, 64 and 128
    for a, e in [(12, 33), (20, 70), (29, 140)]:
        cases.append(make_uci_case(rng, a, e, name=f"uci-small-repetition-a{a}-e{e}"))

    # Saturated LLRs with at least six terms per position, where the order of the sum matters
    for a, e in [(16, 5 * 256 + 1), (20, 8192), (12, 8192), (40, 5 * 512 + 1), (50, 8192)]:
        for llrs in ["saturated", "positive", "negative"]:
            cases.append(make_uci_case(rng, a, e, llrs=llrs, name=f"uci-{llrs}-a{a}-e{e}"))

    # Repetition rounding at every w, with r a power of two and one above it
    for a, e in [(12, 256), (12, 512), (12, 1024), (12, 1025), (16, 2048), (16, 2049), (20, 4096),
                 (20, 4097)]:
        for llrs in ["random", "halves"]:
            cases.append(make_uci_case(rng, a, e, llrs=llrs, name=f"uci-round-{llrs}-a{a}-e{e}"))

    # Preparation time of the largest job, at N = 256 and 512, at both ends of the store
    for a, first in [(20, 0), (40, 128 - 76), (33, 17), (13, 31)]:
        cases.append(make_uci_case(rng, a, UCI_E_MAX, first_cce=first, limit=PREP_CYCLES_TARGET,
                                   name=f"uci-prep-a{a}-e8192"))

    # E around multiples of 108 and of a triangle row, the smallest E of a few A
    for a, e in [(12, 21), (12, 108), (12, 109), (19, 216), (20, 215), (140, 151), (50, 8191),
                 (14, 23), (26, 37), (100, 576), (140, 576)]:
        cases.append(make_uci_case(rng, a, e, name=f"uci-edge-a{a}-e{e}"))

    # Unwritten CCE, abandoned preparation and reset mid-job
    for a, e in [(12, 40), (40, 8192), (100, 300)]:
        cases.append(make_uci_case(rng, a, e, missing=True, name="uci-missing"))
    for cancel in [3, 40, 400, -30]:
        cases.append(make_uci_case(rng, 30, 6000, cancel=cancel,
                                   name="uci-cancel" if cancel > 0 else "uci-reset"))

    # Random valid jobs, with DCI jobs between them
    mixed = []
    for index, case in enumerate(cases):
        mixed.append(case)
        if index % 6 == 5:
            al = int(rng.choice([1, 8, 16]))
            dci = make_case(rng, fit_geometry(rng, al), al, random_a(rng, al))
            add_sums(rng, [dci])
            mixed.append(dci)
    while len(mixed) < len(cases) + 60:
        a = int(rng.integers(UCI_A_MIN, UCI_A_MAX + 1))
        e = int(rng.integers(uci_k(a) + uci_pc(uci_k(a)), UCI_E_MAX + 1))
        if uci_valid(a, e):
            mixed.append(make_uci_case(rng, a, e, name="uci-random"))
    return mixed


# WINDOW, TILE AND ROUNDING CASES
# A bin is a run of LLRs that enters rate recovery at once, a REG word of a DCI or PBCH job or a
# tile row of a UCI job, by its first position in y modulo 32 and its length. One more bin marks
# a run that wraps past the end of y in repetition.
BIN_LENGTHS = LANES + 1
BIN_COUNT = WINDOW * BIN_LENGTHS + 1
WRAP_BIN = BIN_COUNT - 1
ABANDON_LATE = 700  # cycles into a job of E = 8,192, before its rrec_done


@lru_cache(maxsize=None)
def tile_rows(e):
    """First position in e and length of every row of the 18 x 18 tiles, in bands of columns."""
    side = triangle_side(e)
    row = np.arange(side)
    first = row * side - row * (row - 1) // 2
    starts, lengths = [], []
    for band in range(0, side, LANES):
        rows = row[: side - band]
        start = first[rows] + band
        length = np.minimum(np.minimum(LANES, side - rows - band), e - start)
        starts.append(start[length > 0])
        lengths.append(length[length > 0])
    return np.concatenate(starts), np.concatenate(lengths)


def run_bins(mode, size, e, starts, lengths):
    if mode == REPEAT:
        position = starts % size
    elif mode == PUNCTURE:
        position = starts + size - e
    else:
        position = starts
    bins = np.zeros(BIN_COUNT, dtype=bool)
    bins[(position % WINDOW) * BIN_LENGTHS + lengths] = True
    bins[WRAP_BIN] = mode == REPEAT and bool(np.any(position + lengths > size))
    return bins


def code_bins(uci, mode, size, e):
    if uci:
        return run_bins(mode, size, e, *tile_rows(e))
    starts = np.arange(0, e, LANES)
    return run_bins(mode, size, e, starts, np.full(len(starts), LANES))


def code_key(case):
    return ("UCI" if case.get("uci") else "DCI/PBCH", 1 << case["n_log2"], case["mode"])


def covered_bins(cases):
    """Bins of the jobs that fill their half, by code."""
    covered = {}
    for case in cases:
        if case["missing"] or case.get("abandon", 0):
            continue
        key = code_key(case)
        bins = code_bins(case.get("uci"), case["mode"], key[1], case["e"])
        covered[key] = covered.get(key, np.zeros(BIN_COUNT, dtype=bool)) | bins
    return covered


def reachable_bins(n_max):
    """Every bin that some valid job of each code can produce, at N up to n_max."""
    reachable = {}
    for al in AL_CODES:
        e = LLRS_PER_CCE * al
        for a in range(12, min(140, e - 24) + 1):
            n_log2, mode = rm_params(a + 24, e)
            key = ("DCI/PBCH", 1 << n_log2, mode)
            if key[1] <= n_max and key not in reachable:
                reachable[key] = code_bins(False, mode, key[1], e)
    for (n_log2, mode), pairs in uci_pairs()[0].items():
        if (1 << n_log2) <= n_max:
            bins = np.zeros(BIN_COUNT, dtype=bool)
            for e in sorted({e for _, e in pairs}):
                bins |= code_bins(True, mode, 1 << n_log2, e)
            reachable[("UCI", 1 << n_log2, mode)] = bins
    return reachable


def window_cases(rng, cases, n_max):
    """UCI jobs that reach the bins left, the job with the most new bins first."""
    covered = covered_bins(cases)
    added = []
    for (n_log2, mode), pairs in sorted(uci_pairs()[0].items()):
        size = 1 << n_log2
        if size > n_max:
            continue
        payloads = {}
        for a, e in pairs:
            payloads.setdefault(e, []).append(a)
        lengths = sorted(payloads)
        table = np.array([code_bins(True, mode, size, e) for e in lengths])
        have = covered.get(("UCI", size, mode), np.zeros(BIN_COUNT, dtype=bool)).copy()
        while True:
            gain = (table & ~have).sum(axis=1)
            if gain.max() == 0:
                break
            choice = int(rng.choice(np.flatnonzero(gain == gain.max())))
            e = lengths[choice]
            a = int(rng.choice(payloads[e]))
            added.append(make_uci_case(rng, a, e, name=f"uci-window-n{size}-{MODE_NAMES[mode]}"))
            have |= table[choice]
    return added


def repetition_pairs(n_max, smallest=32):
    """Valid (A, E) of UCI repetition by w, at N from smallest to n_max."""
    by_rounding = {}
    for (n_log2, mode), pairs in sorted(uci_pairs()[0].items()):
        if mode == REPEAT and smallest <= (1 << n_log2) <= n_max:
            for a, e in pairs:
                w = repetition_rounding(e, 1 << n_log2)
                by_rounding.setdefault(w, []).append((a, e, 1 << n_log2))
    return by_rounding


def rounding_cases(rng, n_max):
    """The largest E of every w at every N, saturated of both signs and on rounding ties."""
    largest = {}
    for w, pairs in repetition_pairs(n_max).items():
        for a, e, size in pairs:
            best = largest.setdefault((size, w), [0, []])
            if e > best[0]:
                best[:] = [e, []]
            if e == best[0]:
                best[1].append(a)
    cases = []
    for (size, w), (e, payloads) in sorted(largest.items()):
        for llrs in ["saturated", "positive", "negative", "halves"]:
            a = int(rng.choice(payloads))
            cases.append(make_uci_case(rng, a, e, llrs=llrs, name=f"uci-w{w}-n{size}-{llrs}"))
    return cases


def triangle_cases(rng, n_max):
    """E at a triangle number, one above, with a last row of one cell, for T from 6 to 128."""
    lengths = set()
    for side in [6, 7, 17, 18, 19, 20, 35, 36, 37, 54, 55, 90, 91, 126, 127, 128]:
        low = side * (side - 1) // 2 + 1
        high = min(side * (side + 1) // 2, UCI_E_MAX)
        row = np.arange(side)
        single = [int(q) + 1 for q in row * side - row * (row - 1) // 2 if low <= q + 1 <= high]
        lengths |= {low, high, high - 1, min(single), max(single)}
    cases = []
    for e in sorted(lengths):
        payloads = [a for a in range(UCI_A_MIN, UCI_A_MAX + 1)
                    if uci_valid(a, e) and (1 << rm_params(uci_k(a), e, 10)[0]) <= n_max]
        if payloads:
            a = int(rng.choice(payloads))
            cases.append(make_uci_case(rng, a, e, name=f"uci-triangle-t{triangle_side(e)}-e{e}"))
    return cases


def pair_walk(values):
    """A walk that takes every ordered pair of distinct values once (Hierholzer)."""
    unused = {v: [u for u in values if u != v] for v in values}
    stack, walk = [values[0]], []
    while stack:
        if unused[stack[-1]]:
            stack.append(unused[stack[-1]].pop())
        else:
            walk.append(stack.pop())
    return walk[::-1]


def rounding_chain(rng, n_max):
    """Back-to-back UCI repetition jobs, each w after every other w, a DCI and a PBCH job among
    them. Each job after the first must see the other half read in full during its fill."""
    by_rounding = repetition_pairs(n_max, smallest=min(256, n_max))
    cases = []
    for w in pair_walk(sorted(by_rounding)):
        a, e, size = by_rounding[w][int(rng.integers(len(by_rounding[w])))]
        cases.append(make_uci_case(rng, a, e, name=f"uci-chain-w{w}-n{size}"))
        if n_max >= 512 and w == ROUNDING_MAX and not any(c["pbch"] for c in cases):
            cases.append(make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                                        int(rng.integers(0, 121)), name="pbch-chain"))
        if n_max >= 512 and w == ROUNDING_MAX - 1 and not any(c["al"] == 16 for c in cases
                                                              if not c.get("uci")):
            dci = make_case(rng, fit_geometry(rng, 16), 16, random_a(rng, 16))
            add_sums(rng, [dci])
            cases.append(dci)
    for case in cases[1:]:
        case["full_read"] = True
    return cases


def abandon_cases(rng, n_max):
    """Preparations dropped part way by cancel or by reset, each followed by a clean job of
    another kind, w or N in the same half."""
    def uci(a, e):
        return lambda: make_uci_case(rng, a, e)

    def dci(al):
        def make():
            case = make_case(rng, fit_geometry(rng, al), al, random_a(rng, al))
            add_sums(rng, [case])
            return case
        return make

    def pbch():
        return make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                              int(rng.integers(0, 121)))

    plan = [
        (uci(12, 8192), 3, uci(40, 1000)),
        (uci(20, 8192), 200, dci(1)),
        (uci(12, 8192), ABANDON_LATE, uci(12, 25)),
        (uci(50, 8192), 500, uci(12, 1000)),
        (dci(16), 60, uci(16, 2000)),
        (pbch, 30, uci(30, 600)),
        (uci(12, 50), 10, dci(1)),
        (uci(12, 130), 20, uci(12, 32)),
        (uci(12, 8192), -400, uci(12, 256)),
        (dci(8), -20, uci(16, 2000)),
        (uci(12, 100), -15, dci(1)),
    ]
    cases = []
    for first, cycles, second in plan:
        pair = [first(), second()]
        if all((1 << case["n_log2"]) <= n_max for case in pair):
            pair[0]["abandon"] = cycles
            if pair[0].get("uci") or pair[0]["pbch"]:
                pair[0]["name"] = "abandon-" + ("uci" if pair[0].get("uci") else "pbch")
            cases += pair
    return cases


# DROPS THROUGH THE TILE WALK
# Cycles from the job's acceptance to the cancel or reset, through the setup, the first reads,
# the tile changes and the last reads of each walk. Cancels take every cycle. Resets take every
# second or third cycle of the long walks, which still meets every read phase because the reads
# come in runs, and the testbench fails a build whose drops miss one.
DROP_SWEEPS = [
    # A, E, cancels, resets
    (12, 64, range(12, 46), range(12, 40)),
    (12, 8192, list(range(12, 200)) + list(range(780, 818)),
     list(range(12, 200, 3)) + list(range(780, 818, 2))),
    (30, 6000, list(range(40, 70)) + list(range(585, 630)), range(585, 630, 2)),
]
FOLLOW_E_MAX = 1500  # keeps the clean jobs after the drops short


def follow_case(rng, n_max, index):
    """A clean job for after a drop, mostly UCI, a DCI or PBCH job now and then where it fits."""
    if index % 10 == 3 and n_max >= 512:
        return make_pbch_case(rng, int(rng.integers(0, 8)), int(rng.integers(0, 1008)),
                              int(rng.integers(0, 121)))
    if index % 10 == 7 and n_max >= 128:
        al = int(rng.choice([1, 2]))
        dci = make_case(rng, fit_geometry(rng, al), al, random_a(rng, al))
        if (1 << dci["n_log2"]) <= n_max:
            add_sums(rng, [dci])
            return dci
    codes = sorted(key for key in uci_pairs()[0] if (1 << key[0]) <= n_max)
    pairs = [(a, e) for a, e in uci_pairs()[0][codes[int(rng.integers(len(codes)))]]
             if e <= FOLLOW_E_MAX]
    a, e = pairs[int(rng.integers(len(pairs)))]
    return make_uci_case(rng, a, e)


def drop_sweep_cases(rng, n_max):
    """UCI jobs dropped through their tile walk, each followed in the same half by a clean job
    in the first cycle that the interface allows. A reset lasts one edge or three."""
    cases = []
    for a, e, cancels, resets in DROP_SWEEPS:
        if (1 << rm_params(uci_k(a), e, 10)[0]) > n_max:
            continue
        drops = [(cycles, 3) for cycles in cancels]
        drops += [(-cycles, 1 + 2 * (index % 2)) for index, cycles in enumerate(resets)]
        for cycles, edges in drops:
            dropped = make_uci_case(rng, a, e, name=f"drop-uci-e{e}")
            dropped.update(abandon=cycles, at_once=True, reset_edges=edges)
            cases += [dropped, follow_case(rng, n_max, len(cases) // 2)]
    return cases


def check_coverage(cases, n_max):
    """Names of the codes whose reachable bins the cases leave out, with the number left."""
    covered = covered_bins(cases)
    short = []
    for key, bins in sorted(reachable_bins(n_max).items()):
        left = int((bins & ~covered.get(key, np.zeros(BIN_COUNT, dtype=bool))).sum())
        if left:
            short.append(f"{key[0]} N {key[1]} {MODE_NAMES[key[2]]}: {left} bins")
    rounding = set(repetition_pairs(n_max))
    seen = {repetition_rounding(c["e"], 1 << c["n_log2"]) for c in cases
            if c.get("uci") and c["mode"] == REPEAT and not c["missing"]}
    if rounding - seen:
        short.append(f"w {sorted(rounding - seen)}")
    return short


def write_cases(cases, path):
    with open(path, "w") as out:
        out.write(f"# {len(cases)} cases\n")
        for index, case in enumerate(cases):
            geo = case["geo"]
            out.write(f"case {index} {case['name']}".rstrip() + "\n")
            out.write(
                f"geo {geo['store_base']} {geo['cce_count']} {geo['duration']} {geo['bundle']} "
                f"{int(geo['interleaved'])} {geo['r']} {geo['shift']}\n"
            )
            out.write(
                f"job {case['half']} {case['first_cce']} {AL_CODES[case['al']]} {case['a']} "
                f"{case['k']} {case['e']} {case['n_log2']} {case['mode']} {case['c_init']} "
                f"{int(case['missing'])} {case['cancel']}\n"
            )
            out.write(
                f"pbch {int(case['pbch'])} {case['phase']} {case['floor']} {case['llr_sum']} "
                f"{int(case['below'])}\n"
            )
            out.write(f"uci {int(case.get('uci', False))} {case.get('limit', 0)}\n")
            out.write(f"flow {case.get('abandon', 0)} {int(case.get('full_read', False))} "
                      f"{int(case.get('at_once', False))} {case.get('reset_edges', 3)}\n")
            out.write(f"words {len(case['addresses'])}\n")
            for address, word in zip(case["addresses"], case["words"]):
                out.write(f"{address} " + " ".join(str(int(v)) for v in word) + "\n")
            out.write(f"chan {len(case['d'])} " + " ".join(str(int(v)) for v in case["d"]) + "\n")
        out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=135)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--n-max", type=int, default=512, help="largest code of the build")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cases = build_cases(rng, args.count)

    # A second generator, so the cases above stay those of the DCI-only unit
    pbch_rng = np.random.default_rng(args.seed + 1)
    add_sums(pbch_rng, cases)
    cases += mixed_cases(pbch_rng, build_pbch_cases(pbch_rng))

    # A third generator for the UCI jobs and the DCI jobs between them
    uci_rng = np.random.default_rng(args.seed + 2)
    cases += build_uci_cases(uci_rng)
    cases = [c for c in cases if (1 << c["n_log2"]) <= args.n_max]

    # A fourth generator for the window, tile and rounding cases, which follow the build's N_MAX
    extra_rng = np.random.default_rng(args.seed + 3)
    cases += rounding_cases(extra_rng, args.n_max)
    cases += triangle_cases(extra_rng, args.n_max)
    cases += rounding_chain(extra_rng, args.n_max)
    cases += abandon_cases(extra_rng, args.n_max)
    cases += window_cases(extra_rng, cases, args.n_max)

    # A fifth generator for the drops through the tile walk
    drop_rng = np.random.default_rng(args.seed + 4)
    cases += drop_sweep_cases(drop_rng, args.n_max)

    downlink = [case for case in cases if not case.get("uci")]
    mismatches = sum(not model_check(case) for case in downlink)
    if mismatches:
        print(f"gen_cases: {mismatches} cases differ from the reference model", file=sys.stderr)
        return 1
    for case in cases:
        if case.get("uci"):
            problem = uci_model_expect(case)
            if problem:
                print(f"gen_cases: {case['name']} (A {case['a']}, E {case['e']}) differs from the "
                      f"reference model in {problem}", file=sys.stderr)
                return 1

    # The named DCI cases, and only they, hold geometries that the model rejects
    misplaced = [index for index, case in enumerate(downlink) if not case["pbch"]
                 and model_coreset(case["geo"]).valid_geometry() == bool(case["name"])]
    if misplaced:
        print(f"gen_cases: cases {misplaced} have the wrong geometry validity", file=sys.stderr)
        return 1

    short = check_coverage(cases, args.n_max)
    if short:
        print(f"gen_cases: bins not reached, {'; '.join(short)}", file=sys.stderr)
        return 1

    write_cases(cases, args.out)
    outside = sum(bool(case["name"]) and not case["pbch"] for case in downlink)
    pbch = sum(case["pbch"] for case in cases)
    uci_count = len(cases) - len(downlink)
    print(f"gen_cases: {len(cases)} cases, {pbch} PBCH, {uci_count} UCI, {outside} outside the "
          "specification, all agreeing with the reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
