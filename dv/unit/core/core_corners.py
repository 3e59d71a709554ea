import argparse
import dataclasses
import sys

import numpy as np

from atl_model import decoder, stimulus, vectors

PM_CEILING = 4095
BATCH = 64
STEPS = 40


def early_info_code(code):
    # Three information leaves right after leaf 0 fill the list while every child survives,
    # and the long frozen run behind them drives the wrong paths' metrics up.
    late = code.info[code.info > 3][-(code.k - 3):]
    info = np.concatenate([np.array([1, 2, 3]), late])
    frozen = np.ones(code.size, dtype=code.frozen.dtype)
    frozen[info] = 0
    return dataclasses.replace(code, frozen=frozen, info=info)


def decode(code, chans, lsize, rntis, mask, et=0):
    count = len(chans)
    return decoder.decode(chans, [code] * count, np.full(count, lsize),
                          np.array([rntis] * count), np.full(count, mask), trace=True,
                          early_termination=np.full(count, bool(et)))


def climb(rng, code, lsize, rntis, mask):
    """Random channel LLRs, changed eight at a time while the largest metric does not drop."""
    chan = rng.integers(50, 128, size=code.size) * rng.choice([-1, 1], size=code.size, p=[0.4, 0.6])
    best = decode(code, chan[None], lsize, rntis, mask).trace["pm"].max()
    for _ in range(STEPS):
        if best >= PM_CEILING:
            return chan
        trial = np.repeat(chan[None], BATCH, axis=0)
        for row in trial:
            row[rng.integers(0, code.size, size=8)] = rng.integers(-127, 128, size=8)
        score = decode(code, trial, lsize, rntis, mask).trace["pm"].max(axis=(0, 2))
        pick = int(score.argmax())
        if score[pick] >= best:
            chan, best = trial[pick], score[pick]
    return None


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    written = 0
    with open(args.out, "w") as out:
        out.write(f"# core vectors with metrics at {PM_CEILING}, seed {args.seed}\n")
        for attempt in range(4 * args.count):
            if written == args.count:
                break
            code = early_info_code(stimulus.pick_code(rng, 9, a="min"))
            rntis = stimulus.random_rntis(rng)
            mask = int(rng.integers(1, 256))
            lsize = 8
            et = int(rng.integers(0, 2))
            chan = climb(rng, code, lsize, rntis, mask)
            if chan is None:
                continue
            result = decode(code, chan[None], lsize, rntis, mask, et)
            vectors.write_core_case(out, 1000 + attempt, code, chan, lsize, et, rntis, mask,
                                    result, result.trace, 0)
            written += 1
    if written < args.count:
        print(f"only {written} of {args.count} cases reach pm {PM_CEILING}", file=sys.stderr)
        return 1
    print(f"wrote {written} cases reaching pm {PM_CEILING} to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
