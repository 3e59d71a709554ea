import argparse
import sys

import numpy as np

from atl_model import decoder, vectors

PM_CEILING = 4095
LSIZE = 8


def decode(code, chans, rntis, masks, ets):
    count = len(chans)
    return decoder.decode(np.stack(chans), [code] * count, np.full(count, LSIZE),
                          np.array(rntis), np.array(masks), trace=True,
                          early_termination=np.array(ets, dtype=bool))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    # The evolved channels of the sat4095 set, here with early termination on and off. A
    # frozen run behind three early forks no longer reaches the ceiling, because a rate-0
    # node charges its whole run in one step.
    rng = np.random.default_rng(args.seed)
    candidates = vectors.high_metric_cases(rng, 4 * args.count, LSIZE)
    ets = [int(value) for value in rng.integers(0, 2, len(candidates))]
    code = candidates[0][0]
    result = decode(code, [case[1] for case in candidates], [case[2] for case in candidates],
                    [case[3] for case in candidates], ets)
    reached = np.flatnonzero(result.trace["pm"].max(axis=(0, 2)) >= PM_CEILING)
    written = 0
    with open(args.out, "w") as out:
        out.write(f"# core vectors with metrics at {PM_CEILING}, seed {args.seed}\n")
        for column in reached[: args.count]:
            _, chan, rntis, mask = candidates[column]
            vectors.write_core_case(out, 1000 + int(column), code, chan, LSIZE, ets[column],
                                    rntis, mask, result, result.trace, int(column))
            written += 1
    if written < args.count:
        print(f"only {written} of {args.count} cases reach pm {PM_CEILING}", file=sys.stderr)
        return 1
    print(f"wrote {written} cases reaching pm {PM_CEILING} to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
