import numpy as np
import pytest
from test_pbch_slot import clean_cases, reference_llrs

from atl_model import channel, coreset, polar, slot, stimulus, uci, vectors

SEED = 9100


def write_job(store, first_cce, stream, rng, half=0, skip=()):
    """Packets of a UCI job: LLR 108m + t at position t of packet m, junk after the end."""
    stream = np.asarray(stream, dtype=np.int64)
    cces = -(-stream.size // 108)
    padded = rng.integers(-31, 32, 108 * cces)
    padded[: stream.size] = stream
    for m in range(cces):
        if m not in skip:
            store.write(half, first_cce + m, padded[108 * m : 108 * (m + 1)])


def sent_job(rng, a, e, snr_db=None):
    payload = rng.integers(0, 2, (1, a)).astype(np.uint8)
    bits = uci.encode(payload, e)[0]
    if snr_db is None:
        return payload[0], np.where(bits != 0, -6, 6)
    received, _ = channel.qpsk_awgn(bits, snr_db, rng)
    return payload[0], channel.quantize(received)


def run_one(config, store, descriptors=(), budget_stop=None):
    stops = None if budget_stop is None else [budget_stop]
    return slot.run_slots([(config, list(descriptors), store)], stops)[0]


# ENCODINGS

def test_uci_descriptor_fields():
    value = slot.UciDescriptor(first_cce=0x55, e=0x2ABC, a=0x8C, lsize=2).pack()
    assert value & 0x7F == 0x55 and (value >> 7) & 1 == 0
    assert (value >> 8) & 0x3FFF == 0x2ABC and (value >> 22) & 3 == 0
    assert (value >> 24) & 0xFF == 0x8C and (value >> 32) & 3 == 2
    assert value >> 34 == 0


def test_uci_record_and_status_word():
    payload = np.zeros(40, dtype=np.uint8)
    payload[[0, 39]] = 1
    record = slot.Record(15, slot.FOUND, 40, 0x21, payload=payload, lsize=3, metric=0x1234,
                         llr_sum=0x3BEEF, uci=1)
    value = record.pack()
    assert value & ((1 << 140) - 1) == (1 | 1 << 39)
    assert (value >> 140) & 1 == 0 and (value >> 141) & 1 == 1 and (value >> 142) & 3 == 0
    assert (value >> 154) & 0x3F == 15 and (value >> 192) & 0xFF == 40
    assert (value >> 160) & 0xFFFF == 0x1234
    assert (value >> 216) & 3 == 3 and (value >> 218) & 0x3F == 0
    assert value >> 240 == 0xBEEF
    word = record.status_word()
    assert word == (15 | slot.FOUND << 6 | 1 << 14 | 0x21 << 16 | 1 << 31)


def test_uci_count_clamp_and_overrun():
    config = slot.SlotConfig()
    assert config.uci_rows() == [] and not config.table_overrun()
    config.uci_count = 16
    assert config.uci_rows() == list(range(66, 82)) and not config.table_overrun()
    for count in (17, 0xFF):
        config.uci_count = count
        assert config.uci_jobs() == 16 and config.table_overrun()
    config.uci_count = 0x105  # eight bits are kept
    assert config.uci_jobs() == 5 and not config.table_overrun()
    config.uci_count, config.table_count = 3, 65
    assert config.table_overrun()  # one overrun for the start, either or both truncated
    config.uci_count = 20
    assert config.table_overrun() is True


def test_uci_table_read_before_candidate_table():
    config = slot.SlotConfig(table_addr=0x1008, table_count=2, uci_addr=0x200F, uci_count=3)
    assert config.descriptor_addresses() == [0x2000, 0x2010, 0x2020, 0x1000, 0x1010]


# JOB OUTCOMES

def outcome_slot(rng):
    """Found jobs, a noise job, and one of each outcome known before decoding."""
    store = slot.LlrStore()
    config = slot.SlotConfig()
    jobs, sent = [], {}

    def place(first_cce, a, e, lsize, stream=None, skip=()):
        payload = None
        if stream is None:
            payload, stream = sent_job(rng, a, e)
        sent[len(jobs)] = (payload, stream)
        write_job(store, first_cce, stream, rng, skip=skip)
        jobs.append(slot.UciDescriptor(first_cce, e, a, lsize))

    place(0, 12, 33, 1)  # 0: K = 18, N = 32, one repeated LLR
    place(1, 40, 2000, 0)  # 1: 19 CCEs
    place(20, 100, 480, 3)  # 2
    place(25, 19, 215, 2)  # 3: weight-bit PC
    place(28, 25, 300, 1, stream=rng.integers(-31, 32, 300))  # 4: noise
    jobs.append(slot.UciDescriptor(40, 300, 11, 1))  # 5: A below 12
    jobs.append(slot.UciDescriptor(40, 8193, 40, 1))  # 6: E above 8192
    jobs.append(slot.UciDescriptor(40, 20, 12, 1))  # 7: E below K + n_PC
    jobs.append(slot.UciDescriptor(40, 600, 60, 1))  # 8: N = 1024
    jobs.append(slot.UciDescriptor(53, 8192, 40, 1))  # 9: CCEs past 127
    place(40, 30, 300, 2, skip=(1,))  # 10: LLR_MISSING
    jobs.append(slot.UciDescriptor(43, 200, 11, 1))  # 11: INVALID ahead of LLR_MISSING
    place(46, 20, 100, 2)  # 12: DESC_ERROR ahead of a valid descriptor
    jobs.append(slot.UciDescriptor(127, 8193, 5, 1))  # 13: DESC_ERROR ahead of INVALID
    place(52, 53, 8192, 0)  # 14: the last 76 CCEs of the half
    config.uci, config.uci_count = jobs, len(jobs)
    config.uci_desc_error = {12, 13}
    return config, store, sent


def test_uci_outcomes_and_records():
    rng = np.random.default_rng(SEED)
    config, store, sent = outcome_slot(rng)
    records = run_one(config, store)
    assert sorted(records) == [66 + u for u in range(15)]
    expected = {0: slot.FOUND, 1: slot.FOUND, 2: slot.FOUND, 3: slot.FOUND, 4: slot.NOT_FOUND,
                5: slot.INVALID, 6: slot.INVALID, 7: slot.INVALID, 8: slot.INVALID,
                9: slot.INVALID, 10: slot.LLR_MISSING, 11: slot.INVALID, 12: slot.DESC_ERROR,
                13: slot.DESC_ERROR, 14: slot.FOUND}
    for u, status in expected.items():
        record = records[66 + u]
        descriptor = config.uci[u]
        assert (record.entry, record.status, record.uci, record.pbch) == (u, status, 1, 0), u
        assert record.rnti_idx == record.rnti == record.escalated == 0
        assert record.a == (0 if status == slot.DESC_ERROR else descriptor.a)
        if status in (slot.FOUND, slot.NOT_FOUND):
            stream = sent[u][1]
            assert record.llr_sum == int(np.abs(np.clip(stream, -31, 31)).sum())
            assert record.lsize == slot.LSIZE_CODES[slot.lsize_from_code(descriptor.lsize)]
            result = uci.decode(stream, descriptor.a, descriptor.e,
                                slot.lsize_from_code(descriptor.lsize))
            assert record.metric == int(result.metric[0])
        else:
            assert record.llr_sum == record.lsize == record.metric == 0
            assert record.payload is None
        if status == slot.FOUND:
            assert np.array_equal(record.payload, sent[u][0])
    assert records[66 + 14].llr_sum == 6 * 8192 and records[66 + 14].llr_sum_hi == 0
    assert records[66 + 4].payload is None and records[66 + 4].metric > 0


def test_llr_sum_above_16_bits():
    rng = np.random.default_rng(SEED + 1)
    store = slot.LlrStore()
    payload, stream = sent_job(rng, 50, 8192)
    write_job(store, 0, np.sign(stream) * 31, rng)
    config = slot.SlotConfig(uci=[slot.UciDescriptor(0, 8192, 50, 3)], uci_count=1)
    record = run_one(config, store)[66]
    assert record.status == slot.FOUND and np.array_equal(record.payload, payload)
    assert record.llr_sum == 253952 and record.llr_sum_hi == 3
    assert (record.pack() >> 216) & 3 == 3 and record.pack() >> 240 == 253952 & 0xFFFF


def test_count_above_16_gives_16_records():
    rng = np.random.default_rng(SEED + 2)
    store = slot.LlrStore()
    payload, stream = sent_job(rng, 20, 100)
    write_job(store, 3, stream, rng)
    config = slot.SlotConfig(uci=[slot.UciDescriptor(3, 100, 20, 1)] * 20, uci_count=20)
    records = run_one(config, store)
    assert sorted(records) == list(range(66, 82))
    assert all(record.status == slot.FOUND for record in records.values())
    assert [record.entry for record in records.values()] == list(range(16))


# SCHEDULING

def mixed_slot(rng):
    """Two PBCH jobs, three UCI jobs (one INVALID) and two DCI candidates, the first found
    and expected, so the slot stops after it."""
    geometry = coreset.Coreset(0, 24, 1, 6, False, 2, 0)
    config = slot.SlotConfig()
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [geometry] + [coreset.Coreset()] * 3
    config.ss_lsize = [3] * 16
    config.expected = [1] + [0] * 7
    descriptors = [slot.Descriptor(0, 0, 3, 40, 999, 0x01, 0),
                   slot.Descriptor(0, 16, 0, 20, 5, 0x01, 1)]
    config.table_count = len(descriptors)
    code = polar.construct(40, 864)
    grid = coreset.ResourceGrid(geometry, rng, noise=2.0)
    grid.place(0, 8, vectors.transmit(rng, code, rng.integers(0, 2, 40).astype(np.uint8),
                                      config.rnti[0], 999, "noiseless", None))
    store = slot.LlrStore()
    for cce in range(24):
        store.write(0, cce, grid.packet(cce))
    v, _, cell_id, _, coded, *_ = clean_cases()[0]
    llrs = reference_llrs(coded, cell_id, v)
    for m in range(8):
        store.write(0, 40 + m, llrs[108 * m : 108 * (m + 1)])
    config.pbch[0] = slot.PbchJob(1, 40, cell_id, v, 0, 3)
    config.pbch[1] = slot.PbchJob(1, 40, cell_id, v, 0, 2)

    # UCI jobs, the second on the DCI's CCEs
    sent = []
    payload, stream = sent_job(rng, 30, 400)
    write_job(store, 60, stream, rng)
    sent.append(payload)
    config.uci = [slot.UciDescriptor(60, 400, 30, 2), slot.UciDescriptor(0, 864, 20, 1),
                  slot.UciDescriptor(60, 400, 141, 1)]
    config.uci_count = 3
    return config, descriptors, store, sent


def test_uci_decoded_after_pbch_and_before_table_jobs():
    rng = np.random.default_rng(SEED + 3)
    config, descriptors, store, _ = mixed_slot(rng)
    _, jobs = slot.build_jobs(config, descriptors, store)
    order = slot.decode_order(jobs)
    assert [(job.pbch, job.uci) for job in order] == [(0, None), (1, None), (None, 0),
                                                       (None, 1), (None, None), (None, None)]
    records = run_one(config, store, descriptors)
    assert sorted(records) == [0, 1, 64, 65, 66, 67, 68]
    assert records[0].status == slot.FOUND and records[1].status == slot.SKIPPED
    assert records[66].status == slot.FOUND
    # A UCI job on the DCI's CCEs is decoded from the same LLRs and is never skipped
    assert records[67].status == slot.NOT_FOUND and records[67].lsize == 1
    assert records[68].status == slot.INVALID
    assert slot.found_counts(records) == {"DCI_FOUND": 1, "PBCH_FOUND": 2, "UCI_FOUND": 1}
    assert slot.found_cause(records[66]) == "UCI_FOUND"
    assert slot.found_cause(records[67]) is None


def test_budget_stop_positions_with_uci():
    rng = np.random.default_rng(SEED + 4)
    config, descriptors, store, _ = mixed_slot(rng)

    records = run_one(config, store, descriptors, budget_stop=(2, 1))
    assert records[64].status == records[65].status == slot.FOUND
    assert records[66].status == slot.BUDGET and records[66].lsize == 2
    assert records[66].uci == 1 and records[66].entry == 0 and records[66].llr_sum == 0
    assert records[67].status == slot.BUDGET and records[67].lsize == 0
    assert records[68].status == slot.INVALID
    assert records[0].status == records[1].status == slot.BUDGET

    records = run_one(config, store, descriptors, budget_stop=(4, 0))
    assert records[66].status == slot.FOUND and records[67].status == slot.NOT_FOUND
    assert records[0].status == slot.BUDGET

    records = run_one(config, store, descriptors, budget_stop=(0, 0))
    assert all(records[row].status == slot.BUDGET for row in (64, 65, 66, 67, 0, 1))
    with pytest.raises(ValueError):
        run_one(config, store, descriptors, budget_stop=(3, 2))


def test_uci_never_escalates_and_metric_ignores_early_termination():
    rng = np.random.default_rng(SEED + 5)
    store = slot.LlrStore()
    write_job(store, 0, rng.integers(-31, 32, 700), rng)
    config = slot.SlotConfig(uci=[slot.UciDescriptor(0, 700, 50, 1)], uci_count=1, esc=1,
                             esc_threshold=[0xFFFF] * 5, esc_threshold_l4=[0xFFFF] * 5)
    full = run_one(config, store)[66]
    config.et = 1
    early = run_one(config, store)[66]
    assert full.status == early.status == slot.NOT_FOUND
    assert full.escalated == early.escalated == 0 and full.lsize == early.lsize == 1
    assert full.metric == early.metric
    _, jobs = slot.build_jobs(config, [], store)
    assert slot.decode_requests(config, jobs) == [(jobs[0], 2)]


def test_slot_of_uci_jobs_alone():
    rng = np.random.default_rng(SEED + 6)
    store = slot.LlrStore()
    payload, stream = sent_job(rng, 14, 90, snr_db=2.0)
    write_job(store, 7, stream, rng, half=1)
    config = slot.SlotConfig(half=1, uci=[slot.UciDescriptor(7, 90, 14, 3)], uci_count=1)
    records = run_one(config, store)
    assert list(records) == [66]
    assert records[66].status == slot.FOUND and np.array_equal(records[66].payload, payload)
    config.half = 0
    assert run_one(config, store)[66].status == slot.LLR_MISSING
