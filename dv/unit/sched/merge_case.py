"""Back-to-back merge slot for the scheduler unit test, with the model's job masks and records.

The testbench's stand-in decoder answers every job from the plan of its first entry, so the
model's slot rules are run here on the same answers.
"""
import argparse
import random

import numpy as np

from atl_model import coreset, slot

COUNT = 40
THRESHOLD = 1000
# Search-space list size codes: 0 decodes as L = 8, 1 is L = 2, 2 is L = 4, 3 is L = 8
SS_LSIZE = [0, 2, 1, 2, 3, 2, 2, 1, 3, 0, 2, 1, 2, 3, 1, 0]


def good_filler(rng, c_init):
    al = rng.randint(0, 3)
    first = rng.randint(0, (8 >> al) - 1) << al
    a = rng.randint(12, min(140, (108 << al) - 24))
    return slot.Descriptor(3, first, al, a, c_init, rng.randint(1, 255), rng.randint(0, 15))


def build(rng):
    descriptors = [good_filler(rng, 0x100 + entry) for entry in range(COUNT)]
    plans = [dict(found_from=4, rnti_idx=0, metric=rng.randint(0, 3000),
                  esc_metric=rng.randint(1200, 2000)) for _ in range(COUNT)]
    runs = []

    def merge_run(entries, coreset_index, first, al, a, c_init, masks, spaces, plan):
        for entry, mask, space in zip(entries, masks, spaces):
            descriptors[entry] = slot.Descriptor(coreset_index, first, al, a, c_init, mask, space)
        plans[entries[0]].update(plan)
        runs.append(entries)

    # Three entries of one common search-space candidate merge into entry 2
    merge_run([2, 3, 4], 0, 0, 3, 60, 0x1234567, [0x01, 0x02, 0x04], [0, 0, 0],
              dict(found_from=1, rnti_idx=1))
    # Four entries, one of them at L = 2, so the L = 4 job escalates and is found at L = 8
    merge_run([8, 9, 10, 11], 0, 8, 3, 100, 0x2345678, [0x10, 0x20, 0x40, 0x80], [1, 2, 3, 5],
              dict(found_from=3, rnti_idx=6, esc_metric=300))
    # Four entries across the burst boundary after entry 15, found for entry 16 alone
    merge_run([14, 15, 16, 17], 0, 16, 2, 40, 0x3456789, [0x03, 0x0C, 0x30, 0xC0],
              [4, 4, 6, 7], dict(found_from=2, rnti_idx=4))
    # Five entries at AL 16, found at the job's list size for the last entry's RNTI
    merge_run([30, 31, 32, 33, 34], 1, 0, 4, 140, 0x4567890, [0x01, 0x02, 0x04, 0x08, 0x80],
              [8, 9, 10, 11, 12], dict(found_from=1, rnti_idx=7))
    # Two candidates whose entries alternate, so each merge skips one beat
    for entry, mask in zip((35, 37, 39), (0x01, 0x04, 0x10)):
        descriptors[entry] = slot.Descriptor(2, 0, 1, 30, 0x5678901, mask, 13)
    for entry, mask in zip((36, 38), (0x40, 0x80)):
        descriptors[entry] = slot.Descriptor(2, 2, 1, 30, 0x5678901, mask, 14)
    plans[35].update(found_from=4, esc_metric=500)
    plans[36].update(found_from=1, rnti_idx=6)
    runs.append([35, 36, 37, 38, 39])

    for plan, descriptor in zip(plans, descriptors):
        plan["payload"] = rng.getrandbits(descriptor.a)
    return descriptors, plans, runs


def outcome(plan, descriptor, lsize):
    found = slot.LSIZE_CODES[lsize] >= plan["found_from"]
    bits = np.array([(plan["payload"] >> index) & 1 for index in range(descriptor.a)])
    return dict(found=found, rnti_idx=plan["rnti_idx"] if found else 0, payload=bits,
                metric=plan["metric"] if found else plan["esc_metric"], esc_valid=not found,
                esc_metric=plan["esc_metric"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    descriptors, plans, runs = build(rng)
    config = slot.SlotConfig()
    config.esc = 1
    config.esc_threshold = [THRESHOLD] * slot.AL_COUNT
    config.esc_threshold_l4 = [THRESHOLD] * slot.AL_COUNT
    config.ss_lsize = SS_LSIZE
    config.rnti = [rng.randint(1, 0xFFFF) for _ in range(8)]
    config.coresets = [coreset.Coreset(0, 48), coreset.Coreset(48, 36), coreset.Coreset(84, 36),
                       coreset.Coreset(120, 8)]
    config.table_count = COUNT
    store = slot.LlrStore()
    store.written[config.half] = True

    statuses, jobs = slot.build_jobs(config, descriptors, store)
    results = {}
    for job, lsize in slot.decode_requests(config, jobs):
        leader = job.entries[0]
        results[(id(job), lsize)] = outcome(plans[leader], descriptors[leader], lsize)
    records = slot.finish_slot(config, descriptors, statuses, jobs, results)

    with open(args.out, "w") as handle:
        handle.write(f"count {COUNT}\n")
        handle.write(f"threshold {THRESHOLD}\n")
        handle.write("rnti " + " ".join(f"{value:04x}" for value in config.rnti) + "\n")
        handle.write("ss_lsize " + " ".join(str(code) for code in SS_LSIZE) + "\n")
        for geometry in config.coresets:
            handle.write(f"coreset {geometry.store_base} {geometry.cce_count}\n")
        for entry, (descriptor, plan) in enumerate(zip(descriptors, plans)):
            handle.write(
                f"entry {entry} {descriptor.coreset} {descriptor.first_cce} {descriptor.al} "
                f"{descriptor.a} {descriptor.c_init:08x} {descriptor.rnti_mask:02x} "
                f"{descriptor.ss} {plan['found_from']} {plan['rnti_idx']} {plan['metric']} "
                f"{plan['esc_metric']} {plan['payload']:035x}\n")
        for run in runs:
            handle.write(f"run {run[0]} {run[-1]}\n")
        for job in jobs:
            handle.write(f"job {job.entries[0]} {job.mask:02x} {slot.LSIZE_CODES[job.lsize]} "
                         f"{int(job.escalate)}\n")
        for entry in range(COUNT):
            record = records[entry]
            payload = 0
            if record.payload is not None:
                for index in np.flatnonzero(record.payload):
                    payload |= 1 << int(index)
            handle.write(f"record {entry} {record.status} {record.rnti_idx} {record.escalated} "
                         f"{record.lsize} {record.metric} {record.rnti:04x} {payload:035x}\n")
        handle.write("end\n")


if __name__ == "__main__":
    main()
