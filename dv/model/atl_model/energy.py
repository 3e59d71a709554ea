"""Escalation threshold, energy figures and the top-level energy cases.

Noise-only candidates carry Gaussian noise at the stream scaling of Es/N0 =
stimulus.reference_snr(code), the level at which a codeword of that code is near its decoding
threshold. The escalation metric is the growth of the best metric from the last passed CRC check
to the first failed one. The threshold rule, for each AL and for jobs starting at L = 2 and at
L = 4: the 40th percentile of the escalation metrics of that AL's noise-only candidates decoded
at that list size, so at most about 40% of them escalate.
The model has no cycle timing, so its energy figure counts path-leaves (live paths summed over
the leaves decoded) instead of enabled cycles.
"""

import argparse
import io
import sys

import numpy as np

from . import accuracy, channel, coreset, decoder, polar, receiver, slot, stimulus, tables, vectors

POINTS = ((40, 1), (40, 4), (100, 8))
TARGET_BLER = 1e-3
NOISE_PERCENTILE = 40.0
RATIO_TARGET = 0.50
SHARE_TARGET = 0.10
SNR_STEP = 0.25
CHUNK = 1000


def point_name(a, al):
    return f"a{a}_al{al}"


def al_code_of(code):
    return (code.e // 108).bit_length() - 1


def candidate_thresholds(codes, thresholds):
    """The threshold of each candidate's AL."""
    return np.array([thresholds[al_code_of(code)] for code in codes], dtype=np.int64)


def noise_sigma(code):
    return np.sqrt(0.5 * 10.0 ** (-stimulus.reference_snr(code) / 10.0))


def noise_codes(rng, count):
    """(AL, A) of noise-only candidates: every AL in turn, A uniform over its range."""
    codes = []
    for index in range(count):
        al_code = index % 5
        a_max = min(tables.A_MAX, (108 << al_code) - tables.CRC_WIDTH)
        a = int(rng.integers(tables.A_MIN, a_max + 1))
        codes.append((al_code, a))
    return codes


# BATCHED DECODES

def decode_batch(chans, codes, lsize, rntis, masks, early, trace=False):
    """One decode per codeword through the model's decoder, grouped by code size."""
    count = len(codes)
    lsize = np.broadcast_to(np.asarray(lsize), (count,))
    early = np.broadcast_to(np.asarray(early), (count,))
    if not trace:
        return decoder.decode_grouped(chans, codes, lsize, rntis, masks, early_termination=early)
    found = np.zeros(count, dtype=bool)
    metric = np.zeros(count, dtype=np.int64)
    path_leaves = np.zeros(count, dtype=np.int64)
    sizes = np.array([code.size for code in codes])
    for size in np.unique(sizes):
        members = np.flatnonzero(sizes == size)
        for start in range(0, members.size, CHUNK):
            part = members[start : start + CHUNK]
            result = decoder.decode(np.stack([chans[i] for i in part]), [codes[i] for i in part],
                                    lsize[part], np.asarray(rntis)[part], np.asarray(masks)[part],
                                    trace=True, early_termination=early[part])
            live = result.trace["live"].sum(axis=2)  # leaves x codewords
            last = np.where(early[part] & result.esc_valid, result.stop_leaf, size - 1)
            decoded = np.arange(size)[:, None] <= last[None, :]
            path_leaves[part] = (live * decoded).sum(axis=0)
            found[part] = result.found
            metric[part] = result.metric
    return found, metric, path_leaves


def escalates(found, metric, threshold):
    """Escalation of a job that starts at L = 2 with escalation enabled."""
    return ~found & (metric < threshold)


def noise_batch(rng, count):
    codes = [polar.construct(a, 108 << al_code) for al_code, a in noise_codes(rng, count)]
    chans = []
    for code in codes:
        stream = channel.quantize(noise_sigma(code) * rng.standard_normal(code.e))
        chans.append(receiver.rate_recover(code, receiver.saturate_store(stream)))
    rntis = np.stack([stimulus.random_rntis(rng) for _ in codes])
    masks = rng.integers(1, 256, len(codes))
    return codes, chans, rntis, masks


def noise_figure(rng, count, thresholds, start=2):
    """Path-leaf ratio of noise-only candidates starting at the given list size against the full
    decode, with the escalation of each, and the AL code of each."""
    codes, chans, rntis, masks = noise_batch(rng, count)
    found, metric, start_leaves = decode_batch(chans, codes, start, rntis, masks, True,
                                               trace=True)
    escalated = escalates(found, metric, candidate_thresholds(codes, thresholds))
    up = np.flatnonzero(escalated)
    extra = np.zeros(len(codes), dtype=np.int64)
    if up.size:
        _, _, leaves = decode_batch([chans[i] for i in up], [codes[i] for i in up], 8, rntis[up],
                                    masks[up], True, trace=True)
        extra[up] = leaves
    _, _, full_leaves = decode_batch(chans, codes, 8, rntis, masks, False, trace=True)
    ratio = (start_leaves + extra) / full_leaves
    return ratio, escalated, np.array([al_code_of(code) for code in codes])


def noise_metrics(rng, count):
    """Escalation metrics of the failed noise-only decodes at L = 2 and at L = 4, with their
    AL codes, on the same candidates."""
    codes, chans, rntis, masks = noise_batch(rng, count)
    al_codes = np.array([al_code_of(code) for code in codes])
    metrics = {}
    for start in (2, 4):
        result = decode_batch(chans, codes, start, rntis, masks, True)
        metrics[start] = (result.metric[~result.found], al_codes[~result.found])
    return metrics


def codeword_batch(code, count, snr, rng, threshold, split=False):
    """Block errors and escalations at L = 2 start with escalation, on fresh codewords.

    With split, also the L = 2 failures, those that L = 8 decodes, and the escalated ones
    among them."""
    payloads, rntis, fixed, _ = accuracy.transmit_batch(code, count, snr, rng)
    table = np.zeros((count, decoder.SLOTS), dtype=np.int64)
    table[:, 0] = rntis
    masks = np.ones(count, dtype=np.int64)
    codes = [code] * count
    first = decode_batch(list(fixed), codes, 2, table, masks, True)
    escalated = escalates(first.found, first.metric, threshold)
    found = first.found.copy()
    payload = first.payload.copy()
    up = np.flatnonzero(escalated)
    if up.size:
        second = decode_batch([fixed[i] for i in up], [code] * up.size, 8, table[up], masks[up],
                              True)
        found[up] = second.found
        payload[up] = second.payload
    good = found & (payload[:, : code.a] == payloads).all(axis=1)
    if not split:
        return int((~good).sum()), int(escalated.sum())
    failed = np.flatnonzero(~first.found)
    rescued = np.zeros(count, dtype=bool)
    if failed.size:
        full = decode_batch([fixed[i] for i in failed], [code] * failed.size, 8, table[failed],
                            masks[failed], False)
        rescued[failed] = full.found & (full.payload[:, : code.a] == payloads[failed]).all(axis=1)
    return (int((~good).sum()), int(escalated.sum()), int(failed.size), int(rescued.sum()),
            int((rescued & escalated).sum()))


def bler_snr(code, count, seed, threshold, log):
    """Es/N0 at which L = 2 start with escalation gives BLER 1e-3, log-linear between steps."""
    cache = {}

    def bler(snr):
        key = round(snr, 3)
        if key not in cache:
            rng = np.random.default_rng(seed + int(round(snr * 100)))
            errors = escalated = 0
            for start in range(0, count, CHUNK):
                part = min(CHUNK, count - start)
                more_errors, more_escalated = codeword_batch(code, part, snr, rng, threshold)
                errors += more_errors
                escalated += more_escalated
            cache[key] = errors / count
            log(f"  A={code.a:3d} E={code.e:4d} Es/N0 {snr:6.2f} dB  BLER {cache[key]:.5f}  "
                f"escalated {escalated / count:.5f}")
        return cache[key]

    snr = round((stimulus.reference_snr(code) + 1.0) / SNR_STEP) * SNR_STEP
    while bler(snr) < TARGET_BLER:
        snr -= SNR_STEP
    while bler(snr + SNR_STEP) >= TARGET_BLER:
        snr += SNR_STEP
    floor = 0.5 / count
    low, high = np.log10(bler(snr)), np.log10(max(bler(snr + SNR_STEP), floor))
    return snr + SNR_STEP * (low - np.log10(TARGET_BLER)) / (low - high)


# DISTRIBUTIONS

def capture_points(codes, result):
    """Leaf, information bit and CRC check count at each capture, the capture's own included."""
    leaf = result.stop_leaf
    info = np.zeros(len(codes), dtype=np.int64)
    check = np.zeros(len(codes), dtype=np.int64)
    for index, code in enumerate(codes):
        decoded = np.arange(code.size) <= leaf[index]
        coded = np.full(code.size, -1)
        coded[code.info] = code.pi
        info[index] = (decoded & ~code.frozen).sum()
        check[index] = (decoded & (coded >= code.a)).sum()
    return leaf, info, check


def saturated_batch(rng, count):
    """AL 16 candidates whose stream LLRs all sit at the limit with random signs."""
    codes = [polar.construct(int(rng.integers(tables.A_MIN, tables.A_MAX + 1)), 108 * 16)
             for _ in range(count)]
    chans = [receiver.rate_recover(code, receiver.saturate_store(
        rng.choice([-tables.LLR_MAX, tables.LLR_MAX], code.e))) for code in codes]
    rntis = np.stack([stimulus.random_rntis(rng) for _ in codes])
    return codes, chans, rntis, rng.integers(1, 256, count)


def spread(values):
    if values.size == 0:
        return "-"
    low, middle, high = np.percentile(values, [10, 50, 90])
    return f"{low:.0f}/{middle:.0f}/{high:.0f}"


def population_line(name, codes, result, threshold, chosen=None):
    """One row of the distribution table over the failed decodes of a population."""
    failed = ~result.found if chosen is None else chosen
    leaf, info, check = capture_points(codes, result)
    refused = result.esc_metric >= tables.METRIC_MAX
    kept = failed & ~refused
    escalated = failed & escalates(result.found, result.metric,
                                   candidate_thresholds(codes, threshold))
    share = escalated.sum() / max(failed.sum(), 1)
    return (f"{name:22s} {failed.sum():6d} {spread(leaf[failed]):>12s} {spread(info[failed]):>10s} "
            f"{spread(check[failed]):>9s} {spread(result.esc_best[failed]):>14s} "
            f"{spread(result.esc_metric[kept]):>12s} {refused[failed].mean() if failed.any() else 0:7.3f} "
            f"{share:9.3f}")


def candidate_measures(codes, chans, result, chosen):
    """Escalation measures of the chosen decodes, refused ones at infinity."""
    _, info, check = capture_points(codes, result)
    magnitude = np.array([np.abs(np.asarray(chan)).sum() for chan in chans], dtype=np.float64)
    best = result.esc_best.astype(np.float64)
    refused = result.esc_metric >= tables.METRIC_MAX
    measures = {
        "best metric": best,
        "per information bit": best / np.maximum(info, 1),
        "per CRC check": best / np.maximum(check, 1),
        "relative to channel |LLR| sum": best / np.maximum(magnitude, 1),
        "growth since last passed check": result.esc_metric.astype(np.float64),
    }
    return {name: np.where(refused, np.inf, value)[chosen] for name, value in measures.items()}


MEASURE_NOISE_SHARE = 40.0


def measure_table(noise, points):
    """Share of each point's L = 2 failures that L = 8 decodes, below the noise percentile."""
    names = [point_name(a, al) for a, al in POINTS]
    lines = [f"share of the L = 2 failures that L = 8 decodes under a bound that "
             f"{MEASURE_NOISE_SHARE:g}% of noise falls under",
             f"{'measure':32s} " + " ".join(f"{name:>10s}" for name in names)]
    for measure, values in noise.items():
        bound = np.percentile(values[np.isfinite(values)], MEASURE_NOISE_SHARE)
        shares = [np.mean(points[name][measure] < bound) if points[name][measure].size
                  else float("nan") for name in names]
        lines.append(f"{measure:32s} " + " ".join(f"{share:10.2f}" for share in shares))
    return lines


def distributions(args):
    threshold, _, snrs = read_derived(args.derived)
    if args.threshold is not None:
        threshold = [args.threshold] * slot.AL_COUNT
    rng = np.random.default_rng(args.seed)
    lines = [f"thresholds {threshold_text(threshold)}, Es/N0 offset {args.offset:+.2f} dB from the BLER 1e-3 points",
             "capture leaf, information bit, CRC check, best metric and escalation metric as "
             "10th/50th/90th percentiles over the failed L = 2 decodes",
             f"{'population':22s} {'failed':>6s} {'leaf':>12s} {'info bit':>10s} {'check':>9s} "
             f"{'best metric':>14s} {'esc. metric':>12s} {'refused':>7s} {'escalated':>9s}"]
    codes, chans, rntis, masks = noise_batch(rng, args.noise)
    result = decode_batch(chans, codes, 2, rntis, masks, True)
    lines.append(population_line("noise", codes, result, threshold))
    noise_measures = candidate_measures(codes, chans, result, ~result.found)
    point_measures = {}
    al_of = np.array([code.e // 108 for code in codes])
    for al in (1, 2, 4, 8, 16):
        lines.append(population_line(f"  noise AL {al}", codes, result, threshold,
                                     ~result.found & (al_of == al)))
    codes, chans, rntis, masks = saturated_batch(rng, args.saturated)
    result = decode_batch(chans, codes, 2, rntis, masks, True)
    lines.append(population_line("all-saturated AL 16", codes, result, threshold))
    for a, al in POINTS:
        name = point_name(a, al)
        code = polar.construct(a, 108 * al)
        count = args.codewords
        payloads, sent, fixed, _ = accuracy.transmit_batch(code, count, snrs[name] + args.offset,
                                                           rng)
        table = np.zeros((count, decoder.SLOTS), dtype=np.int64)
        table[:, 0] = sent
        masks = np.ones(count, dtype=np.int64)
        codes = [code] * count
        start = decode_batch(list(fixed), codes, 2, table, masks, True)
        full = decode_batch(list(fixed), codes, 8, table, masks, False)
        right = full.found & (full.payload[:, :a] == payloads).all(axis=1)
        lines.append(population_line(f"{name} L = 2 failed", codes, start, threshold))
        lines.append(population_line(f"  L = 8 decodes", codes, start, threshold,
                                     ~start.found & right))
        point_measures[name] = candidate_measures(codes, list(fixed), start,
                                                  ~start.found & right)
        table[:, 0] = (sent + rng.integers(1, 0xFFEF, count) - 1) % 0xFFEF + 1
        other = decode_batch(list(fixed), codes, 2, table, masks, True)
        lines.append(population_line(f"{name} other RNTI", codes, other, threshold))
    lines += [""] + measure_table(noise_measures, point_measures)
    print("\n".join(lines))
    if args.out:
        with open(args.out, "w") as out:
            out.write("\n".join(lines) + "\n")


# DERIVATION

def threshold_text(thresholds):
    return ", ".join(f"AL {1 << al_code} {value}" for al_code, value in enumerate(thresholds))


def derive(args):
    log = lambda line: print(line, flush=True)
    rng = np.random.default_rng(args.seed)
    metrics = noise_metrics(rng, args.noise)
    thresholds = {}
    lines = []
    for start, key in ((2, "threshold"), (4, "threshold_l4")):
        values, al_codes = metrics[start]
        thresholds[start] = []
        for al_code in range(slot.AL_COUNT):
            own = values[al_codes == al_code]
            threshold = int(np.floor(np.percentile(own, NOISE_PERCENTILE)))
            log(f"AL {1 << al_code} from L = {start}: threshold {threshold}, "
                f"{NOISE_PERCENTILE:g}th percentile of {own.size} noise-only escalation metrics")
            thresholds[start].append(threshold)
            lines.append(f"{key} al{1 << al_code} {threshold}")
    thresholds = thresholds[2]
    for number, (a, al) in enumerate(POINTS):
        code = polar.construct(a, 108 * al)
        snr = bler_snr(code, args.bler_count, args.seed + 1000 * (number + 1),
                       thresholds[al_code_of(code)], log)
        log(f"{point_name(a, al)}: BLER 1e-3 at Es/N0 {snr:.3f} dB")
        lines.append(f"snr {point_name(a, al)} {snr:.3f}")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


def read_derived(path):
    """Thresholds by AL code for jobs starting at L = 2 and at L = 4, and the BLER 1e-3 Es/N0
    of each point."""
    names = [f"al{1 << al_code}" for al_code in range(slot.AL_COUNT)]
    found = {"threshold": {}, "threshold_l4": {}}
    snrs = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] in found and len(words) == 3:
                found[words[0]][words[1]] = int(words[2])
            elif words and words[0] == "snr":
                snrs[words[1]] = float(words[2])
    if any(sorted(table) != sorted(names) for table in found.values()) or len(snrs) != len(POINTS):
        raise ValueError(f"{path} does not hold both thresholds for every AL and "
                         f"{len(POINTS)} operating points")
    return ([found["threshold"][name] for name in names],
            [found["threshold_l4"][name] for name in names], snrs)


# MODEL FIGURES

def check_text(ok):
    return "passed" if ok else "FAILED"


def figures(args):
    thresholds, thresholds_l4, snrs = read_derived(args.derived)
    rng = np.random.default_rng(args.seed)
    lines = []
    checks = []

    # Noise-only, all ALs together
    ratio, escalated, al_codes = noise_figure(rng, args.noise, thresholds)
    if ratio.size:
        ok = ratio.mean() <= RATIO_TARGET
        lines.append(f"noise, all ALs: {ratio.size} candidates, mean path-leaf ratio "
                     f"{ratio.mean():.4f} (target {RATIO_TARGET:.2f}), escalated "
                     f"{escalated.mean():.4f}, {check_text(ok)}")
    else:
        ok = False
        lines.append("noise, all ALs: no candidates, FAILED")
    checks.append(ok)

    # Each AL alone is reported, the requirement is on all ALs together
    for al_code in range(slot.AL_COUNT):
        own = al_codes == al_code
        figure = (f"mean path-leaf ratio {ratio[own].mean():.4f}, escalated "
                  f"{escalated[own].mean():.4f}" if own.any() else "no figure")
        lines.append(f"noise AL {1 << al_code} (information, not a check): {own.sum()} "
                     f"candidates, {figure}")

    # Escalation at each operating point
    for a, al in POINTS:
        code = polar.construct(a, 108 * al)
        name = point_name(a, al)
        threshold = thresholds[al_code_of(code)]
        totals = np.zeros(5, dtype=np.int64)
        for start in range(0, args.codewords, CHUNK):
            part = min(CHUNK, args.codewords - start)
            totals += codeword_batch(code, part, snrs[name], rng, threshold, split=True)
        errors, escalated, lost, rescued, rescued_escalated = (int(value) for value in totals)
        if args.codewords > 0:
            share = escalated / args.codewords
            ok = share <= SHARE_TARGET
            lines.append(f"{name}: {args.codewords} codewords at Es/N0 {snrs[name]:.3f} dB, "
                         f"BLER {errors / args.codewords:.5f}, escalated {escalated}, share "
                         f"{share:.4f} (target {SHARE_TARGET:.2f}), {check_text(ok)}")
        else:
            ok = False
            lines.append(f"{name}: no codewords, FAILED")
        checks.append(ok)
        lines.append(f"{name}: {lost} L = 2 failures, {escalated} escalated; L = 8 decodes "
                     f"{rescued} of them, {rescued_escalated} escalated")

    # Jobs that start at L = 4 and escalate for an L = 2 entry, beside the targets
    ratio, escalated, al_codes = noise_figure(rng, args.noise, thresholds_l4, start=4)
    for al_code in range(slot.AL_COUNT):
        own = al_codes == al_code
        if not own.any():
            continue
        lines.append(f"noise from L = 4, AL {1 << al_code}: {own.sum()} candidates, mean "
                     f"path-leaf ratio {ratio[own].mean():.4f}, escalated "
                     f"{escalated[own].mean():.4f}")
    lines.append(f"thresholds {threshold_text(thresholds)}")
    lines.append(f"thresholds from L = 4 {threshold_text(thresholds_l4)}")
    lines.append(f"{sum(checks)} passed, {len(checks) - sum(checks)} failed")
    print("\n".join(lines))
    if args.out:
        with open(args.out, "w") as out:
            out.write("\n".join(lines) + "\n")
    return all(checks)


# LIST SIZE 2 WITH ESCALATION AGAINST L = 8

def bler(args):
    """BLER of list size 2 with escalation at the float peer's 1e-2 point of make accuracy."""
    thresholds, _, _ = read_derived(args.derived)
    lines = []
    for number, (a, al) in enumerate(POINTS):
        code = polar.construct(a, 108 * al)
        target, fixed = accuracy.measure(code, args.count, args.accuracy_seed,
                                         log=lambda line: print(line, flush=True))
        counts = {}
        for label, value in (("escalation", thresholds[al_code_of(code)]), ("alone", 0)):
            rng = np.random.default_rng(args.seed + number)
            errors = 0
            for start in range(0, args.count, CHUNK):
                part = min(CHUNK, args.count - start)
                errors += codeword_batch(code, part, target, rng, value)[0]
            counts[label] = errors / args.count
        lines.append(f"{point_name(a, al)}: float peer BLER 1e-2 at Es/N0 {target:.3f} dB, "
                     f"L = 8 {fixed:.4f}, L = 2 with escalation {counts['escalation']:.4f}, "
                     f"L = 2 alone {counts['alone']:.4f} ({args.count} codewords each)")
    lines.append(f"thresholds {threshold_text(thresholds)}")
    print("\n".join(lines))
    if args.out:
        with open(args.out, "w") as out:
            out.write("\n".join(lines) + "\n")


# TOP-LEVEL CASES

def candidate_slot(rng, al_code, a, lsize, et, esc, threshold, snr, codeword, kind="awgn",
                   other=False):
    """One candidate alone in a CORESET of its own size, every search space at one list size.

    With other, the DCI carries an RNTI outside the slot's table."""
    al = 1 << al_code
    geometry = vectors.random_geometry(rng, al, max_cces=al, store_base=0)
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.et = et
    config.esc = esc
    config.esc_threshold, config.esc_threshold_l4 = (list(values) for values in threshold)
    config.ss_lsize = [slot.LSIZE_CODES[lsize]] * 16
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [geometry] + [vectors.random_geometry(rng, 1) for _ in range(3)]
    config.table_count = 1
    mask = int(rng.integers(1, 256))
    code = polar.construct(a, 108 * al)
    c_init = int(rng.integers(0, 1 << 31))
    grid = coreset.ResourceGrid(geometry, rng, noise=vectors.background_noise(snr))
    if codeword:
        members = [k for k in range(8) if (mask >> k) & 1]
        rnti = config.rnti[int(rng.choice(members))]
        if other:
            rnti = int(rng.choice(np.setdiff1d(np.arange(1, 0xFFF0), config.rnti)))
        payload = stimulus.random_payload(rng, a)
        grid.place(0, al, vectors.transmit(rng, code, payload, rnti, c_init, kind, snr))
    packets = [(config.half, geometry.store_base + cce, grid.packet(cce))
               for cce in range(geometry.cce_count)]
    descriptor = slot.Descriptor(0, 0, al_code, a, c_init, mask, int(rng.integers(0, 16)))
    return vectors.finish_case(rng, config, [descriptor], packets)


def cases(args):
    threshold_l2, threshold_l4, snrs = read_derived(args.derived)
    threshold = (threshold_l2, threshold_l4)
    rng = np.random.default_rng(args.seed)
    entries = []  # (case, set, candidate)
    for candidate, (al_code, a) in enumerate(noise_codes(rng, args.noise)):
        code = polar.construct(a, 108 << al_code)
        snr = stimulus.reference_snr(code)
        state = rng.bit_generator.state
        start = candidate_slot(rng, al_code, a, 2, 1, 1, threshold, snr, False)
        rng.bit_generator.state = state
        full = candidate_slot(rng, al_code, a, 8, 0, 0, threshold, snr, False)
        entries.append((start, "noise", candidate))
        entries.append((full, "full", candidate))
    for a, al in POINTS:
        name = point_name(a, al)
        for candidate in range(args.codewords):
            case = candidate_slot(rng, al.bit_length() - 1, a, 2, 1, 1, threshold, snrs[name],
                                  True)
            entries.append((case, name, candidate))

    # Escalation checks without a target: other-RNTI DCIs and all-saturated AL 16 noise
    for a, al in POINTS:
        name = point_name(a, al)
        for candidate in range(args.other):
            case = candidate_slot(rng, al.bit_length() - 1, a, 2, 1, 1, threshold, snrs[name],
                                  True, other=True)
            entries.append((case, f"other_{name}", candidate))
    for candidate in range(args.saturated):
        a = int(rng.integers(tables.A_MIN, tables.A_MAX + 1))
        case = candidate_slot(rng, 4, a, 2, 1, 1, threshold, None, True, kind="noise")
        entries.append((case, "saturated", candidate))

    for number, (case, _, _) in enumerate(entries):
        case.config.seq = (number + 1) & 0xFF
    stores = []
    for case, _, _ in entries:
        store = slot.LlrStore()
        for half, cce, llrs in case.packets:
            store.write(half, cce, llrs)
        stores.append((case.config, case.descriptors, store))
    records = slot.run_slots(stores)

    predicted = [int(slot_records[0].escalated) for slot_records in records]
    counts = {}
    with open(args.out, "w") as out:
        out.write(f"# Generated by python3 -m atl_model.energy cases, thresholds "
                  f"{threshold_text(threshold_l2)}, from L = 4 {threshold_text(threshold_l4)}\n")
        for number, ((case, name, candidate), slot_records) in enumerate(zip(entries, records)):
            text = io.StringIO()
            vectors.write_slot(text, number, case, slot_records)
            body = text.getvalue()
            assert body.endswith("end\n")
            out.write(body[: -len("end\n")])
            out.write(f"energy {name} {candidate} {predicted[number]}\nend\n")
            total, escalated = counts.get(name, (0, 0))
            counts[name] = (total + 1, escalated + predicted[number])
    summary = ", ".join(f"{name} {escalated}/{total} escalated"
                        for name, (total, escalated) in counts.items())
    print(f"wrote {len(entries)} slots to {args.out}, thresholds {threshold_text(threshold_l2)}: "
          f"{summary}")


# COMMAND LINE

def main(argv=None):
    parser = argparse.ArgumentParser(prog="atl_model.energy")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("derive", help="threshold and BLER 1e-3 operating points")
    command.add_argument("--out", required=True)
    command.add_argument("--noise", type=int, default=5000)
    command.add_argument("--bler-count", type=int, default=20000)
    command.add_argument("--seed", type=int, default=7)
    command.set_defaults(handler=derive)

    command = commands.add_parser("figures", help="both energy figures from the model")
    command.add_argument("--derived", required=True)
    command.add_argument("--out")
    command.add_argument("--noise", type=int, default=5000)
    command.add_argument("--codewords", type=int, default=20000)
    command.add_argument("--seed", type=int, default=11)
    command.set_defaults(handler=figures)

    command = commands.add_parser("cases", help="top-level energy slots")
    command.add_argument("--derived", required=True)
    command.add_argument("--out", required=True)
    command.add_argument("--noise", type=int, default=1000)
    command.add_argument("--codewords", type=int, default=1000)
    command.add_argument("--other", type=int, default=200)
    command.add_argument("--saturated", type=int, default=200)
    command.add_argument("--seed", type=int, default=3)
    command.set_defaults(handler=cases)

    command = commands.add_parser("bler", help="list size 2 with escalation at the 1e-2 point")
    command.add_argument("--derived", required=True)
    command.add_argument("--out")
    command.add_argument("--count", type=int, default=4000)
    command.add_argument("--accuracy-seed", type=int, default=2024)
    command.add_argument("--seed", type=int, default=17)
    command.set_defaults(handler=bler)

    command = commands.add_parser("distributions",
                                  help="capture point and metrics of failed L = 2 decodes")
    command.add_argument("--derived", required=True)
    command.add_argument("--out")
    command.add_argument("--threshold", type=int)
    command.add_argument("--offset", type=float, default=0.0,
                         help="Es/N0 offset from the BLER 1e-3 points, for more failures")
    command.add_argument("--noise", type=int, default=2000)
    command.add_argument("--saturated", type=int, default=200)
    command.add_argument("--codewords", type=int, default=20000)
    command.add_argument("--seed", type=int, default=13)
    command.set_defaults(handler=distributions)

    args = parser.parse_args(argv)
    return 0 if args.handler(args) is not False else 1


if __name__ == "__main__":
    sys.exit(main())
