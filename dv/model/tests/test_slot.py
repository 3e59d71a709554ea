import numpy as np

from atl_model import coreset, polar, slot, stimulus, vectors


def test_reg_mapping_example():
    geometry = coreset.Coreset(0, 8, 1, 2, True, 2, 0)
    assert [geometry.bundle_map(x) for x in range(3)] == [0, 12, 1]
    assert geometry.cce_regs(0) == [0, 1, 24, 25, 2, 3]


def test_non_interleaved_two_symbols_order():
    geometry = coreset.Coreset(0, 4, 2, 6, False, 2, 0)
    assert geometry.candidate_regs(0, 2) == [0, 2, 4, 6, 8, 10, 1, 3, 5, 7, 9, 11]


def test_demapper_and_gather_agree():
    rng = np.random.default_rng(31)
    checked = 0
    for _ in range(120):
        geometry = vectors.random_geometry(rng, 1, max_cces=32)
        al = 1 << int(rng.integers(0, 5))
        if al > geometry.cce_count:
            continue
        first = int(rng.integers(0, geometry.cce_count - al + 1))
        grid = coreset.ResourceGrid(geometry, rng)
        llrs = rng.integers(-31, 32, 108 * al)
        grid.place(first, al, llrs)
        store = slot.LlrStore()
        for cce in range(geometry.cce_count):
            store.write(0, geometry.store_base + cce, grid.packet(cce))
        assert np.array_equal(coreset.gather(geometry, store.values[0], first, al), llrs)
        checked += 1
    assert checked > 50


def test_record_field_positions():
    payload = np.zeros(140, dtype=np.uint8)
    payload[[0, 77, 139]] = 1
    record = slot.Record(entry=45, status=slot.FOUND, a=140, seq=0xA5, payload=payload,
                         rnti_idx=6, escalated=1, lsize=3, metric=0xBEEF, rnti=0xC0DE)
    value = record.pack()

    def bits(high, low):
        return (value >> low) & ((1 << (high - low + 1)) - 1)

    assert bits(139, 0) == (1 << 0) | (1 << 77) | (1 << 139)
    assert bits(143, 140) == 0
    assert bits(147, 144) == 1
    assert bits(150, 148) == 6
    assert bits(151, 151) == 1
    assert bits(153, 152) == 3
    assert bits(159, 154) == 45
    assert bits(175, 160) == 0xBEEF
    assert bits(191, 176) == 0
    assert bits(199, 192) == 140
    assert bits(207, 200) == 0
    assert bits(215, 208) == 0xA5
    assert bits(223, 216) == 0
    assert bits(239, 224) == 0xC0DE
    assert bits(255, 240) == 0
    assert (slot.RECORD_COMPARE_MASK >> 176) & 0xFFFF == 0
    assert (slot.RECORD_COMPARE_MASK >> 160) & 0xFFFF == 0xFFFF


def test_descriptor_field_positions():
    descriptor = slot.Descriptor(3, 0x55, 4, 0x8C, 0x7FFFFFFF, 0x81, 0xF)
    value = descriptor.pack()
    assert value & 0x3 == 3
    assert (value >> 8) & 0x7F == 0x55
    assert (value >> 16) & 0x7 == 4
    assert (value >> 24) & 0xFF == 0x8C
    assert (value >> 32) & 0x7FFFFFFF == 0x7FFFFFFF
    assert (value >> 64) & 0xFF == 0x81
    assert (value >> 72) & 0xF == 0xF
    assert value >> 76 == 0


# SLOT BUILDER

def build_slot(rng, geometry, dcis, entries, expected=None, ss_lsize=None, esc=0, et=0,
               threshold=0):
    """dcis: (first CCE, AL code, A, c_init, RNTI index); entries: Descriptor list."""
    config = slot.SlotConfig()
    config.rnti = [0x1000 + 17 * k for k in range(8)]
    config.coresets = [geometry] + [coreset.Coreset()] * 3
    config.table_count = len(entries)
    config.expected = expected or [0] * 8
    config.ss_lsize = ss_lsize or [0] * 16
    config.esc, config.et, config.esc_threshold = esc, et, [threshold] * slot.AL_COUNT
    config.esc_threshold_l4 = [threshold] * slot.AL_COUNT
    grid = coreset.ResourceGrid(geometry, rng, noise=2.0)
    payloads = []
    for first, al_code, a, c_init, rnti_index in dcis:
        code = polar.construct(a, 108 << al_code)
        payload = stimulus.random_payload(rng, a)
        tx = stimulus.make_llrs(code, payload, config.rnti[rnti_index], c_init, rng,
                                kind="noiseless")
        grid.place(first, 1 << al_code, tx.llrs)
        payloads.append(payload)
    store = slot.LlrStore()
    for cce in range(geometry.cce_count):
        store.write(0, geometry.store_base + cce, grid.packet(cce))
    return config, entries, store, payloads


def test_merged_candidates():
    rng = np.random.default_rng(32)
    geometry = coreset.Coreset(4, 16, 1, 6, True, 2, 3)
    c_init = 12345
    entries = [
        slot.Descriptor(0, 8, 2, 40, c_init, 0x01, ss=0),
        slot.Descriptor(0, 8, 2, 40, c_init, 0x04, ss=1),
        slot.Descriptor(0, 8, 2, 40, c_init + 1, 0x04, ss=1),
    ]
    config, entries, store, payloads = build_slot(
        rng, geometry, [(8, 2, 40, c_init, 2)], entries, ss_lsize=[1, 2] + [0] * 14
    )
    statuses, jobs = slot.build_jobs(config, entries, store)
    assert not statuses
    assert [job.entries for job in jobs] == [[0, 1], [2]]
    assert jobs[0].mask == 0x05 and jobs[0].lsize == 4 and jobs[0].escalate
    records = slot.run_slots([(config, entries, store)])[0]
    assert records[0].status == slot.NOT_FOUND
    assert records[1].status == slot.FOUND
    assert records[1].rnti == config.rnti[2] and records[1].rnti_idx == 2
    assert np.array_equal(records[1].payload[:40], payloads[0])
    assert records[0].lsize == records[1].lsize == 2
    assert records[2].status == slot.SKIPPED  # its CCEs already carry a found DCI


def test_al16_marks_first_eight_cces_and_early_stop():
    rng = np.random.default_rng(33)
    geometry = coreset.Coreset(0, 32, 1, 6, False, 2, 0)
    entries = [
        slot.Descriptor(0, 12, 2, 50, 99, 0x02),  # AL 4 UL grant on CCEs 12 to 15
        slot.Descriptor(0, 0, 3, 50, 77, 0x02),  # AL 8 DL DCI on CCEs 0 to 7
        slot.Descriptor(0, 0, 4, 50, 77, 0x02),  # AL 16 over both
        slot.Descriptor(0, 4, 2, 50, 77, 0x02),  # AL 4 inside the DL DCI
        slot.Descriptor(0, 24, 0, 30, 5, 0x02),  # AL 1 left after the stop
    ]
    expected = [0, 2, 0, 0, 0, 0, 0, 0]
    config, entries, store, payloads = build_slot(
        rng, geometry, [(12, 2, 50, 99, 1), (0, 3, 50, 77, 1)], entries, expected=expected
    )
    records = slot.run_slots([(config, entries, store)])[0]
    assert records[2].status == slot.FOUND  # AL 16 decodes the repeated AL 8 DCI first
    assert records[1].status == slot.SKIPPED
    assert records[3].status == slot.SKIPPED
    assert records[0].status == slot.FOUND
    assert records[4].status == slot.SKIPPED
    assert np.array_equal(records[0].payload[:50], payloads[0])


def test_entry_checks():
    rng = np.random.default_rng(34)
    geometry = coreset.Coreset(0, 8, 1, 6, False, 2, 0)
    entries = [
        slot.Descriptor(0, 0, 5, 40, 1, 1),
        slot.Descriptor(0, 0, 0, 11, 1, 1),
        slot.Descriptor(0, 0, 0, 85, 1, 1),
        slot.Descriptor(0, 0, 0, 40, 1, 0),
        slot.Descriptor(0, 6, 2, 40, 1, 1),
        slot.Descriptor(1, 0, 0, 40, 1, 1),
        slot.Descriptor(0, 0, 0, 84, 1, 1),
    ]
    config, entries, store, _ = build_slot(rng, geometry, [], entries)
    store.written[0, 0] = False
    records = slot.run_slots([(config, entries, store)])[0]
    assert [records[k].status for k in range(7)] == [slot.INVALID] * 6 + [slot.LLR_MISSING]
    assert records[2].pack() >> 192 & 0xFF == 85


def test_early_termination_slot_records_match():
    rng = np.random.default_rng(35)
    slots = {0: [], 1: []}
    for _ in range(6):
        case = vectors.multi_slot(rng, type("Options", (), {"et": "0", "lsize": "random"}))
        case.config.esc = 1
        case.config.ss_lsize = [1] * 16
        case.config.esc_threshold = [4000] * slot.AL_COUNT
        case.config.esc_threshold_l4 = [4000] * slot.AL_COUNT
        for et in (0, 1):
            config = slot.SlotConfig(**{**case.config.__dict__, "et": et})
            store = slot.LlrStore()
            for half, cce, llrs in case.packets:
                store.write(half, cce, llrs)
            slots[et].append((config, case.descriptors, store))
    off = slot.run_slots(slots[0])
    on = slot.run_slots(slots[1])
    escalated = 0
    for records_off, records_on in zip(off, on):
        assert {k: r.pack() for k, r in records_off.items()} == {
            k: r.pack() for k, r in records_on.items()
        }
        escalated += sum(r.escalated for r in records_off.values())
    assert escalated > 0


def test_found_records_match_sent_dcis():
    rng = np.random.default_rng(36)
    options = type("Options", (), {"et": "random", "lsize": "random", "esc": 0})
    cases = [vectors.multi_slot(rng, options) for _ in range(8)]
    cases += [vectors.single_slot(rng, al_code, a, options)
              for al_code, a in [(0, 23), (0, 24), (1, 71), (2, 140), (3, 12), (4, 140)]]
    slots = []
    for case in cases:
        store = slot.LlrStore()
        for half, cce, llrs in case.packets:
            store.write(half, cce, llrs)
        slots.append((case.config, case.descriptors, store))
    found = 0
    for case, records in zip(cases, slot.run_slots(slots)):
        sent = {(rnti, tuple(int(bit) for bit in payload)) for rnti, payload in case.sent}
        for record in records.values():
            if record.status == slot.FOUND:
                payload = tuple(int(bit) for bit in record.payload[: record.a])
                assert (record.rnti, payload) in sent
                found += 1
    assert found >= 10
