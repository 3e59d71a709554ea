#!/usr/bin/env python3
"""Rate-recovery cases for the atl_rrec testbench, with expected channel memory contents."""

import argparse
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrPBCHPRBS, nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from atl_model import coreset, polar, receiver, tables  # noqa: E402

REPEAT, PUNCTURE, SHORTEN = 0, 1, 2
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
SUBBLOCK_PERM = [int(p) for p in subblock_interleaving(np.arange(32))]


def ceil_log2(value):
    return int(value - 1).bit_length()


def rm_params(k, e):
    log2_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (log2_e - 1)) and 16 * k < 9 * e:
        n1 = log2_e - 1
    else:
        n1 = log2_e
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, 9), 5)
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
    elif mode == PUNCTURE:
        y[size - e :] = s
    else:
        y[:e] = s
        y[e:] = LLR_MAX
    d = np.zeros(size, dtype=np.int64)
    sub = size // 32
    for n in range(size):
        d[SUBBLOCK_PERM[32 * n // size] * sub + n % sub] = y[n]
    return n_log2, mode, s, d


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
    cases = [c for c in cases if (1 << c["n_log2"]) <= args.n_max]

    mismatches = sum(not model_check(case) for case in cases)
    if mismatches:
        print(f"gen_cases: {mismatches} cases differ from the reference model", file=sys.stderr)
        return 1

    # The named DCI cases, and only they, hold geometries that the model rejects
    misplaced = [index for index, case in enumerate(cases) if not case["pbch"]
                 and model_coreset(case["geo"]).valid_geometry() == bool(case["name"])]
    if misplaced:
        print(f"gen_cases: cases {misplaced} have the wrong geometry validity", file=sys.stderr)
        return 1

    write_cases(cases, args.out)
    outside = sum(bool(case["name"]) and not case["pbch"] for case in cases)
    pbch = sum(case["pbch"] for case in cases)
    print(f"gen_cases: {len(cases)} cases, {pbch} PBCH, {outside} outside the specification, "
          "all agreeing with the reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
