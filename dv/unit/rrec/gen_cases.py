#!/usr/bin/env python3
"""Rate-recovery cases for the atl_rrec testbench, with expected channel memory contents."""

import argparse
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from atl_model import coreset, polar, receiver  # noqa: E402

REPEAT, PUNCTURE, SHORTEN = 0, 1, 2
CH_LLR_MAX = 31
LLR_MAX = 127
STORE_CCES = 128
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


def recover(r, c_init, k):
    e = len(r)
    n_log2, mode = rm_params(k, e)
    size = 1 << n_log2
    c = nrPRBS(c_init, e).astype(np.int64)
    s = np.where(c != 0, -r, r)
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
    gathered = coreset.gather(model_coreset(case["geo"]), store, case["first_cce"], case["al"])
    if not np.array_equal(gathered, case["r"]):
        return False
    if not np.array_equal(receiver.descramble(case["r"], case["c_init"]), case["s"]):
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
    n_log2, mode, s, d = recover(words.reshape(-1), c_init, k)
    return {
        "name": name,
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
    cases = [c for c in build_cases(rng, args.count) if (1 << c["n_log2"]) <= args.n_max]

    mismatches = sum(not model_check(case) for case in cases)
    if mismatches:
        print(f"gen_cases: {mismatches} cases differ from the reference model", file=sys.stderr)
        return 1

    # The named cases, and only they, hold geometries that the model rejects
    misplaced = [index for index, case in enumerate(cases)
                 if model_coreset(case["geo"]).valid_geometry() == bool(case["name"])]
    if misplaced:
        print(f"gen_cases: cases {misplaced} have the wrong geometry validity", file=sys.stderr)
        return 1

    write_cases(cases, args.out)
    outside = sum(bool(case["name"]) for case in cases)
    print(f"gen_cases: {len(cases)} cases, {outside} of them outside the specification, "
          "all agreeing with the reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
