import argparse
import copy
import sys

import numpy as np

from atl_model import coreset, polar, slot, stimulus, vectors
from atl_model.topcases import records_of

GEOMETRY = coreset.Coreset(0, 16, 1, 6, False, 2, 0)
SS_L2 = 0
SS_L4 = 1
DCI_RNTI = 2  # RNTI index of the AL 8 DCI
METRIC_MAX = 32767  # so that twice the metric still fits a threshold field
BATCH = 32

# Table entries as (first CCE, AL code, A, c_init, RNTI mask, search space). The AL 2
# candidate is listed under both search spaces, so its job starts at L = 4 and escalates on
# the L = 4 field. Every other job starts at L = 2.
ENTRIES = [
    (8, 2, 40, 4141, 0x3C, SS_L2),
    (0, 3, 60, 6060, 0x0F, SS_L2),
    (12, 1, 30, 3030, 0xC3, SS_L4),
    (14, 0, 20, 2020, 0x55, SS_L2),
    (12, 1, 30, 3030, 0x18, SS_L2),
]
L4_AL_CODE = 1
DCI_ENTRY = 1


def candidate(rng):
    """The table over noise, with the AL 8 DCI near its decoding threshold."""
    config = slot.SlotConfig()
    config.et = 1
    config.esc = 1
    config.ss_lsize = [slot.LSIZE_CODES[8]] * 16
    config.ss_lsize[SS_L2] = slot.LSIZE_CODES[2]
    config.ss_lsize[SS_L4] = slot.LSIZE_CODES[4]
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [GEOMETRY] + [coreset.Coreset()] * 3
    config.table_count = len(ENTRIES)
    descriptors = [slot.Descriptor(0, first, al_code, a, c_init, mask, ss)
                   for first, al_code, a, c_init, mask, ss in ENTRIES]

    first, al_code, a, c_init, _, _ = ENTRIES[DCI_ENTRY]
    code = polar.construct(a, 108 << al_code)
    snr = stimulus.reference_snr(code) + float(rng.uniform(-2.5, 0.0))
    grid = coreset.ResourceGrid(GEOMETRY, rng, noise=vectors.background_noise(snr))
    payload = stimulus.random_payload(rng, a)
    rnti = config.rnti[DCI_RNTI]
    grid.place(first, 1 << al_code, vectors.transmit(rng, code, payload, rnti, c_init, "awgn", snr))
    packets = [(config.half, cce, grid.packet(cce)) for cce in range(GEOMETRY.cce_count)]
    case = vectors.finish_case(rng, config, descriptors, packets)
    case.sent = [(rnti, payload)]
    return case


def with_thresholds(case, esc, low_field, high_field):
    changed = copy.deepcopy(case)
    changed.config.esc = esc
    changed.config.esc_threshold = list(low_field)
    changed.config.esc_threshold_l4 = list(high_field)
    return changed


def job_entries():
    """First entry of every job, by AL code."""
    jobs = {}
    for entry, (_, al_code, _, _, _, _) in enumerate(ENTRIES):
        jobs.setdefault(al_code, entry)
    return jobs


def search(rng, log):
    """A table whose first decodes all fail with a usable escalation metric, and whose AL 8
    DCI is found once it escalates."""
    jobs = job_entries()
    everything = [0xFFFF] * slot.AL_COUNT
    for attempt in range(20):
        cases = [candidate(rng) for _ in range(BATCH)]
        single = records_of([with_thresholds(case, 0, everything, everything) for case in cases])
        escalated = records_of([with_thresholds(case, 1, everything, everything)
                                for case in cases])
        for index, (case, first, both) in enumerate(zip(cases, single, escalated)):
            metrics = {al_code: first[entry].metric for al_code, entry in jobs.items()}
            if any(record.status != slot.NOT_FOUND for record in first.values()):
                continue
            if not all(1 <= metric <= METRIC_MAX for metric in metrics.values()):
                continue
            if not all(record.escalated for record in both.values()):
                continue
            if both[DCI_ENTRY].status != slot.FOUND:
                continue
            log(f"table found after {attempt * BATCH + index + 1} tries, "
                f"first-decode metrics by AL code {metrics}")
            return case, metrics
    raise ValueError("no table with every job between its thresholds")


def settings(metrics):
    """High and low thresholds. Each job's own field lies on one side of its metric and the
    field it must not use on the other, so a field mix-up flips the decision too."""
    high = ([0] * slot.AL_COUNT, [0] * slot.AL_COUNT)
    low = ([0] * slot.AL_COUNT, [0] * slot.AL_COUNT)
    for al_code, metric in metrics.items():
        own = 1 if al_code == L4_AL_CODE else 0
        high[own][al_code] = 2 * metric
        high[1 - own][al_code] = 0
        low[own][al_code] = metric // 2
        low[1 - own][al_code] = 0xFFFF
    return high, low


def placed(rng, case):
    fresh = vectors.finish_case(rng, case.config, case.descriptors, case.packets)
    fresh.sent = case.sent
    return fresh


def generate(args):
    log = lambda line: print(line, flush=True)
    rng = np.random.default_rng(args.seed)
    base, metrics = search(rng, log)
    high, low = settings(metrics)
    cases = {
        "esc_high": placed(rng, with_thresholds(base, 1, *high)),
        "esc_low": placed(rng, with_thresholds(base, 1, *low)),
        "esc_off": placed(rng, with_thresholds(base, 0, *high)),
    }
    names = list(cases)
    for number, name in enumerate(names):
        cases[name].config.seq = number + 1
    records = dict(zip(names, records_of([cases[name] for name in names])))

    # Every job must flip between the high and the low settings, and again when a slot takes
    # the other slot's settings or the other field
    jobs = job_entries()
    outcome = {name: {entry: (records[name][entry].status, records[name][entry].escalated)
                      for entry in jobs.values()} for name in names}
    for entry in jobs.values():
        if not (outcome["esc_high"][entry][1] and not outcome["esc_low"][entry][1]
                and not outcome["esc_off"][entry][1]):
            raise ValueError(f"entry {entry}: escalation {outcome} does not follow the settings")
    swapped = records_of([with_thresholds(cases["esc_high"], 1, high[1], high[0]),
                          with_thresholds(cases["esc_low"], 1, low[1], low[0])])
    for name, field_records in zip(("esc_high", "esc_low"), swapped):
        for entry in jobs.values():
            if field_records[entry].escalated == records[name][entry].escalated:
                raise ValueError(f"{name} entry {entry}: the other field gives the same decision")
    if records["esc_high"][DCI_ENTRY].status != slot.FOUND:
        raise ValueError("the AL 8 DCI is not found after escalation")

    with open(args.out, "w") as out:
        out.write(f"# Generated by dv/tb/atl_tb_escslots.py {args.command_line}\n")
        for name in names:
            counts = vectors.slot_counts(cases[name], records[name])
            vectors.write_slot(out, name, cases[name], records[name], counts)
    for name in names:
        statuses = [records[name][entry].status for entry in sorted(records[name])]
        flags = [records[name][entry].escalated for entry in sorted(records[name])]
        log(f"{name}: statuses {statuses}, escalated {flags}")
    log(f"thresholds by AL code, high {high}, low {low}")
    log(f"wrote {len(names)} slots to {args.out}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="atl_tb_escslots")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    if argv is None:
        argv = sys.argv[1:]
    args = parser.parse_args(argv)
    kept = [word for index, word in enumerate(argv)
            if word != "--out" and (index == 0 or argv[index - 1] != "--out")]
    args.command_line = " ".join(kept)
    generate(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
