import functools

import numpy as np
import py3gpp
import pytest

from atl_model import channel, decoder, polar, receiver, slot, tables, vectors

SEED = 8200
A = 32
E = 864
# Pattern G of 3GPP TS 38.212 Table 7.1.1-1
G = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
     9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)


@functools.lru_cache(maxsize=None)
def pbch_prbs(cell_id, v, length):
    return np.asarray(py3gpp.nrPBCHPRBS(cell_id, v, length), dtype=np.uint8)


# REFERENCE ENCODER
# The steps of py3gpp nrBCH, with the three bits after the half-frame bit placed too, so
# L_max 64 and nonzero extra bits are covered. It shares no code with the model.

def reference_payload(message, sfn, hrf, extra):
    payload = np.zeros(A, dtype=np.uint8)
    payload[:24] = message
    payload[24:28] = [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1]
    payload[28] = hrf
    payload[29:32] = [(extra >> 2) & 1, (extra >> 1) & 1, extra & 1]
    return payload


def reference_bch(message, sfn, hrf, extra, lmax, cell_id):
    a = np.zeros(A, dtype=np.int64)
    j_sfn, j_other = 0, 14
    for i in range(24):
        if 1 <= i <= 6:
            a[G[j_sfn]] = message[i]
            j_sfn += 1
        else:
            a[G[j_other]] = message[i]
            j_other += 1
    for offset, bit in enumerate((3, 2, 1, 0)):
        a[G[6 + offset]] = (sfn >> bit) & 1
    a[G[10]] = hrf
    for offset in range(3):
        a[G[11 + offset]] = (extra >> (2 - offset)) & 1

    m = A - 6 if lmax == 64 else A - 3
    excluded = {G[7], G[8], G[10]} | ({G[11], G[12], G[13]} if lmax == 64 else set())
    v = 2 * a[G[7]] + a[G[8]]
    sequence = pbch_prbs(cell_id, 0, 160)[v * m:]
    j = 0
    for i in range(A):
        if i not in excluded:
            a[i] ^= sequence[j]
            j += 1

    block = np.asarray(py3gpp.nrCRCEncode(a, "24C"), dtype=np.int64).reshape(-1)
    encoded = py3gpp.nrPolarEncode(block, 0, nmax=9, iil=True)
    return np.asarray(py3gpp.nrRateMatchPolar(encoded, 0, E, ibil=False), dtype=np.uint8)


def reference_llrs(coded, cell_id, v, rng=None, snr_db=None):
    """Stream LLRs after the PBCH scrambling of 3GPP TS 38.211 section 7.3.3.1 and QPSK."""
    sent = np.asarray(coded, dtype=np.uint8) ^ pbch_prbs(cell_id, v, E)
    components = (1.0 - 2.0 * sent) / np.sqrt(2.0)
    if snr_db is not None:
        sigma = np.sqrt(0.5 * 10.0 ** (-snr_db / 10.0))
        components = components + sigma * rng.standard_normal(E)
    return channel.quantize(components)


def store_with(first_cce, llrs, half=0, skip=()):
    store = slot.LlrStore()
    llrs = np.asarray(llrs, dtype=np.int64)
    for m in range(8):
        if m not in skip:
            store.write(half, first_cce + m, llrs[108 * m : 108 * (m + 1)])
    return store


def run_one(config, store, descriptors=(), budget_stop=None):
    stops = None if budget_stop is None else [budget_stop]
    return slot.run_slots([(config, list(descriptors), store)], stops)[0]


def random_message(rng, sfn):
    message = rng.integers(0, 2, 24).astype(np.uint8)
    message[1:7] = (sfn >> np.arange(9, 3, -1)) & 1
    return message


# ENCODINGS

def test_pbch_job_register_fields():
    job = slot.PbchJob(enable=1, first_cce=0x55, cell_id=0x2A7, phase=5, lmax64=1, lsize=2)
    value = job.register()
    assert value & 1 == 1
    assert (value >> 1) & 3 == 2
    assert (value >> 3) & 1 == 1
    assert (value >> 4) & 7 == 5
    assert (value >> 8) & 0x7F == 0x55
    assert (value >> 16) & 0x3FF == 0x2A7
    assert value >> 26 == 0 and (value >> 7) & 1 == 0 and (value >> 15) & 1 == 0
    assert slot.PbchJob().register() == 0
    config = slot.SlotConfig()
    assert [job.enable for job in config.pbch] == [0, 0] and config.pbch_floor == 0x360
    assert config.pbch is not slot.SlotConfig().pbch


def test_pbch_record_and_status_word():
    payload = np.zeros(A, dtype=np.uint8)
    payload[[0, 31]] = 1
    record = slot.Record(1, slot.FOUND, 32, 0x5C, payload=payload, lsize=3, metric=77, pbch=1,
                         llr_sum=0xBEEF)
    value = record.pack()
    assert value & ((1 << 140) - 1) == (1 | 1 << 31)
    assert (value >> 140) & 1 == 1 and (value >> 141) & 7 == 0
    assert (value >> 144) & 0xF == slot.FOUND
    assert (value >> 154) & 0x3F == 1 and (value >> 192) & 0xFF == 32
    assert value >> 240 == 0xBEEF
    word = record.status_word()
    assert word == (1 | slot.FOUND << 6 | 1 << 13 | 0x5C << 16 | 1 << 31)
    dci = slot.Record(1, slot.FOUND, 32, 0x5C, rnti_idx=0)
    assert dci.status_word() == word ^ 1 << 13
    assert dci.pack() >> 140 & 1 == 0 and dci.pack() >> 240 == 0


def test_release_registers_program_pbch_off():
    case = vectors.SlotCase(slot.SlotConfig(), [], [], 0x1000, 0x8000)
    writes = vectors.register_writes(case)
    assert writes[-4:] == [(0x1A0, 0), (0x1A4, 0), (0x1A8, 864), (0x00C, 1)]
    assert vectors.COUNTERS[-3:] == ("SLOTS_DONE", "PBCH_FOUND", "UCI_FOUND")


# RECEIVER STEPS

@pytest.mark.parametrize("cell_id", [0, 1007, 1023, 517])
def test_pbch_descrambling_matches_py3gpp(cell_id):
    stored = np.arange(E) % 63 - 31
    for v in range(8):
        expected = np.where(pbch_prbs(cell_id, v, E) != 0, -stored, stored)
        assert np.array_equal(receiver.pbch_descramble(stored, cell_id, v), expected)


def test_pbch_gather_in_store_order():
    store = slot.LlrStore()
    values = np.arange(E) % 61 - 30
    for m in range(8):
        store.write(1, 40 + m, values[108 * m : 108 * (m + 1)])
    assert np.array_equal(receiver.pbch_gather(store.values[1], 40, 8), values)
    assert receiver.llr_magnitude_sum(values) == int(np.abs(values).sum())


# CRC RULE

def test_pbch_crc_rule_against_py3gpp():
    """Noiseless words with correct, random and single-bit-wrong CRCs: the PBCH rule passes
    exactly the words that nrCRCDecode accepts. The DCI rule passes only the last word,
    whose CRC has the leading ones."""
    rng = np.random.default_rng(SEED)
    code = polar.construct(A, E)
    words = []
    for index in range(72):
        payload = rng.integers(0, 2, A).astype(np.int64)
        block = np.asarray(py3gpp.nrCRCEncode(payload, "24C"), dtype=np.int64).reshape(-1)
        if index % 3 == 1:
            block[A + index % 24] ^= 1  # one CRC bit, below and above bit 8
        elif index % 3 == 2:
            block[A:] = rng.integers(0, 2, 24)
        words.append(block.astype(np.uint8))
    words.append(np.asarray(polar.crc_attach(np.zeros(A), 0)))  # DCI CRC with the leading ones
    words = np.stack(words)
    chan = np.where(polar.polar_encode(code, words) != 0, -60, 60)
    count = len(words)
    rntis = np.zeros((count, 8), dtype=np.int64)
    pbch = decoder.decode(chan, [code] * count, np.full(count, 8), rntis, np.full(count, 0xFF),
                          pbch=np.ones(count, dtype=bool))
    dci = decoder.decode(chan, [code] * count, np.full(count, 8), rntis, np.full(count, 0xFF))
    accepted = np.array([
        int(np.asarray(py3gpp.nrCRCDecode(word.astype(np.int64), "24C")[1]).reshape(-1)[0]) == 0
        for word in words])
    assert accepted.sum() >= 24 and (~accepted).sum() >= 24
    assert np.array_equal(pbch.found, accepted)
    assert not accepted[-1]
    assert np.array_equal(dci.found, np.arange(count) == count - 1)
    assert (pbch.rnti_idx == 0).all()
    assert np.array_equal(pbch.payload[accepted, :A], words[accepted, :A])


def test_pbch_crc_rule_for_wrong_high_bits_with_early_stop():
    """A wrong CRC bit above bit 8 clears the PBCH flag, so the escalation capture is a
    metric growth, not the 65535 of a DCI for another RNTI."""
    code = polar.construct(A, E)
    payload = np.random.default_rng(SEED + 1).integers(0, 2, A)
    block = np.asarray(py3gpp.nrCRCEncode(payload, "24C"), dtype=np.uint8).reshape(-1)
    block[A + 20] ^= 1
    chan = np.where(polar.polar_encode(code, block[None, :]) != 0, -60, 60)
    result = decoder.decode(chan, [code], [2], np.zeros((1, 8)), [0], early_termination=[True],
                            pbch=[True])
    assert not result.found[0] and result.esc_valid[0]
    assert not result.esc_flag[0] and result.esc_metric[0] < tables.METRIC_MAX


# WHOLE JOBS

def clean_cases():
    rng = np.random.default_rng(SEED + 2)
    cases = []
    for number in range(16):
        v = number % 8
        lmax = (8, 4, 64, 64)[number % 4]
        cell_id = (0, 1007, 1023)[number % 3] if number < 6 else int(rng.integers(1, 1007))
        sfn = int(rng.integers(0, 1024))
        hrf = number // 8
        extra = 0 if number % 4 == 0 else int(rng.integers(0, 8))
        message = random_message(rng, sfn)
        coded = reference_bch(message, sfn, hrf, extra, lmax, cell_id)
        cases.append((v, lmax, cell_id, reference_payload(message, sfn, hrf, extra), coded,
                      message, sfn, hrf, extra))
    return cases


def test_reference_encoder_matches_py3gpp():
    rng = np.random.default_rng(SEED + 3)
    for lmax in (8, 64):
        for cell_id in (0, 1007):
            sfn = int(rng.integers(0, 1024))
            message = random_message(rng, sfn)
            expected = py3gpp.nrBCH(message.astype(np.int64), sfn, 1, lmax, 0, cell_id)
            assert np.array_equal(reference_bch(message, sfn, 1, 0, lmax, cell_id),
                                  np.asarray(expected, dtype=np.uint8))


def test_clean_pbch_found_with_payload():
    for index, (v, lmax, cell_id, payload, coded, *_) in enumerate(clean_cases()):
        p = index % 2
        first = (0, 40, 120)[index % 3]
        llrs = reference_llrs(coded, cell_id, v)
        config = slot.SlotConfig(half=index % 2, seq=index + 1)
        config.pbch[p] = slot.PbchJob(1, first, cell_id, v, int(lmax == 64), index % 4)
        records = run_one(config, store_with(first, llrs, half=index % 2))
        assert list(records) == [slot.pbch_row(p)]
        record = records[slot.pbch_row(p)]
        assert record.status == slot.FOUND
        assert np.array_equal(record.payload, payload)
        assert (record.entry, record.pbch, record.a, record.seq) == (p, 1, 32, index + 1)
        assert (record.rnti_idx, record.rnti, record.escalated) == (0, 0, 0)
        assert record.lsize == (3, 1, 2, 3)[index % 4]
        assert record.llr_sum == int(np.abs(np.clip(llrs, -31, 31)).sum())
        value = record.pack()
        assert (value >> 32) & ((1 << 108) - 1) == 0


def test_wrong_phase_or_class_is_not_the_payload():
    v, lmax, cell_id, payload, coded, *_ = clean_cases()[2]
    llrs = reference_llrs(coded, cell_id, v)
    config = slot.SlotConfig()
    config.pbch[0] = slot.PbchJob(1, 8, cell_id, (v + 1) % 8, 1, 3)
    config.pbch[1] = slot.PbchJob(1, 8, cell_id, v, 0, 3)
    records = run_one(config, store_with(8, llrs))
    assert records[64].status == slot.NOT_FOUND and records[64].lsize == 3
    assert records[65].status == slot.FOUND  # the CRC does not cover the class
    assert not np.array_equal(records[65].payload, payload)


def test_all_zero_llrs_below_the_reset_floor():
    """Review row PB3: without the floor, zero LLRs decode to the all-zero word, whose
    PBCH CRC is zero, and would report FOUND at metric 0."""
    config = slot.SlotConfig()
    config.pbch[0] = slot.PbchJob(1, 100, 321, 4, 0, 1)
    config.pbch[1] = slot.PbchJob(1, 100, 321, 4, 0, 1)
    config.pbch_floor = slot.PBCH_FLOOR_RESET
    store = store_with(100, np.zeros(E))
    record = run_one(config, store)[64]
    assert (record.status, record.llr_sum, record.lsize, record.metric) == (slot.NOT_FOUND, 0,
                                                                            0, 0)
    assert record.escalated == 0 and record.payload is None

    config.pbch_floor = 0
    config.esc = 1
    config.esc_threshold = [65535] * slot.AL_COUNT
    record = run_one(config, store)[64]
    assert (record.status, record.metric, record.lsize) == (slot.FOUND, 0, 1)

    # The same word with the DCI rule fails on the leading ones
    code = polar.construct(A, E)
    dci = decoder.decode(np.zeros((1, code.size)), [code], [8], np.zeros((1, 8)), [0xFF])
    assert not dci.found[0]


def test_floor_boundary():
    v, lmax, cell_id, payload, coded, *_ = clean_cases()[5]
    rng = np.random.default_rng(SEED + 4)
    llrs = reference_llrs(coded, cell_id, v, rng, snr_db=-2.0)
    total = int(np.abs(np.clip(llrs, -31, 31)).sum())
    config = slot.SlotConfig()
    config.pbch[1] = slot.PbchJob(1, 60, cell_id, v, int(lmax == 64), 3)
    store = store_with(60, llrs)
    for floor, decoded in ((total, True), (total + 1, False), (0xFFFF, False)):
        config.pbch_floor = floor
        record = run_one(config, store)[65]
        assert record.llr_sum == total
        assert (record.lsize != 0) == decoded
        assert record.status == (slot.FOUND if decoded else slot.NOT_FOUND)


def test_saturated_llr_sum_is_the_largest():
    config = slot.SlotConfig()
    config.pbch[0] = slot.PbchJob(1, 0, 5, 0, 0, 3)
    record = run_one(config, store_with(0, np.full(E, -127)))[64]
    assert record.llr_sum == 26784 and record.lsize == 3


def test_invalid_missing_and_disabled():
    llrs = np.ones(E, dtype=np.int64) * 9
    store = slot.LlrStore()
    for cce in range(128):
        store.write(0, cce, llrs[:108])
    config = slot.SlotConfig()
    config.pbch[0] = slot.PbchJob(1, 121, 17, 3, 0, 3)
    config.pbch[1] = slot.PbchJob(0, 0, 17, 3, 0, 3)
    records = run_one(config, store)
    assert list(records) == [64]
    record = records[64]
    assert (record.status, record.entry, record.pbch, record.a, record.llr_sum) == (
        slot.INVALID, 0, 1, 32, 0)

    config.pbch[0] = slot.PbchJob(1, 120, 17, 3, 0, 3)
    assert run_one(config, store)[64].status in (slot.FOUND, slot.NOT_FOUND)
    assert run_one(config, store)[64].lsize == 3

    config.pbch[1] = slot.PbchJob(1, 30, 17, 3, 0, 3)
    partial = store_with(30, llrs, skip=(7,))
    records = run_one(config, partial)
    assert records[65].status == slot.LLR_MISSING and records[65].llr_sum == 0
    assert records[64].status == slot.LLR_MISSING  # CCEs 120 to 127 of the half are empty
    counts = dict(zip(vectors.COUNTERS,
                      vectors.slot_counts(vectors.SlotCase(config, [], [], 0, 0), records)))
    assert counts["LLR_MISSING"] == 2 and counts["INVALID"] == 0


# SCHEDULING

def dci_slot(rng, pbch_first):
    """A found AL 8 DCI at CORESET CCEs 0 to 7 (store 0 to 7), an AL 1 candidate on store CCE
    16 and RNTI 0 expecting one DCI, so the slot stops after the DCI."""
    from atl_model import coreset, stimulus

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
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    grid = coreset.ResourceGrid(geometry, rng, noise=2.0)
    grid.place(0, 8, vectors.transmit(rng, code, payload, config.rnti[0], 999, "noiseless",
                                      None))
    store = slot.LlrStore()
    for cce in range(24):
        store.write(0, cce, grid.packet(cce))
    v, lmax, cell_id, pbch_payload, coded, *_ = clean_cases()[0]
    llrs = reference_llrs(coded, cell_id, v)
    for m in range(8):
        store.write(0, pbch_first + m, llrs[108 * m : 108 * (m + 1)])
    config.pbch[0] = slot.PbchJob(1, pbch_first, cell_id, v, 0, 3)
    config.pbch[1] = slot.PbchJob(1, 0, cell_id, v, 0, 2)
    return config, descriptors, store, pbch_payload


def test_pbch_neither_skipped_nor_marking():
    rng = np.random.default_rng(SEED + 5)
    config, descriptors, store, payload = dci_slot(rng, 16)
    records = run_one(config, store, descriptors)
    assert sorted(records) == [0, 1, 64, 65]
    assert records[0].status == slot.FOUND
    assert records[64].status == slot.FOUND and np.array_equal(records[64].payload, payload)
    # PBCH 1 reads the found DCI's CCEs and decodes them anyway
    assert records[65].status == slot.NOT_FOUND and records[65].lsize == 2
    # The candidate on the found PBCH's CCEs is not skipped for it, only for the early stop
    assert records[1].status == slot.SKIPPED
    config.expected = [0] * 8
    records = run_one(config, store, descriptors)
    assert records[1].status == slot.NOT_FOUND and records[1].lsize == 3
    counts = dict(zip(vectors.COUNTERS,
                      vectors.slot_counts(vectors.SlotCase(config, descriptors, [], 0, 0),
                                          records)))
    assert counts["DCI_FOUND"] == 1 and counts["PBCH_FOUND"] == 1 and counts["SLOTS_DONE"] == 1


def test_pbch_decoded_first():
    rng = np.random.default_rng(SEED + 6)
    config, descriptors, store, _ = dci_slot(rng, 16)
    statuses, jobs = slot.build_jobs(config, descriptors, store)
    order = slot.decode_order(jobs)
    assert [job.pbch for job in order] == [0, 1, None, None]
    assert order[2].al == 3 and order[3].al == 0


def test_budget_stop_positions():
    rng = np.random.default_rng(SEED + 7)
    config, descriptors, store, _ = dci_slot(rng, 16)

    records = run_one(config, store, descriptors, budget_stop=(0, 1))
    assert [records[row].status for row in (64, 65, 0, 1)] == [slot.BUDGET] * 4
    assert records[64].lsize == 3 and records[65].lsize == 0
    assert records[64].llr_sum == 0 and records[64].pbch == 1 and records[65].entry == 1

    records = run_one(config, store, descriptors, budget_stop=(1, 1))
    assert records[64].status == slot.FOUND
    assert records[65].status == slot.BUDGET and records[65].lsize == 2
    assert records[0].status == records[1].status == slot.BUDGET
    assert records[0].lsize == 0

    records = run_one(config, store, descriptors, budget_stop=(2, 1))
    assert records[65].status == slot.NOT_FOUND and records[0].lsize == 3

    config.pbch_floor = 0xFFFF  # both PBCH jobs below the floor keep their positions
    records = run_one(config, store, descriptors, budget_stop=(2, 0))
    assert records[64].status == records[65].status == slot.NOT_FOUND
    assert records[0].status == slot.BUDGET
    records = run_one(config, store, descriptors, budget_stop=(1, 0))
    assert records[65].status == slot.BUDGET and records[65].lsize == 0
    with pytest.raises(ValueError):
        run_one(config, store, descriptors, budget_stop=(0, 1))


def escalating_case():
    """A PBCH near its threshold that L = 2 misses and L = 8 finds."""
    rng = np.random.default_rng(SEED + 8)
    code = polar.construct(A, E)
    snr = 1.5 + 10.0 * np.log10(2.0 * 56 / E)
    cases = clean_cases()
    for attempt in range(200):
        v, lmax, cell_id, payload, coded, *_ = cases[attempt % len(cases)]
        llrs = reference_llrs(coded, cell_id, v, rng, snr_db=snr + rng.uniform(-2.0, 0.0))
        chan = receiver.rate_recover(code, receiver.pbch_descramble(
            np.clip(llrs, -31, 31), cell_id, v))
        result = decoder.decode_grouped([chan, chan], [code, code], [2, 8], np.zeros((2, 8)),
                                        [1, 1], pbch=True)
        if not result.found[0] and result.found[1] and result.metric[0] < 65535:
            return v, lmax, cell_id, payload, llrs, int(result.metric[0])
    raise AssertionError("no PBCH codeword that only L = 8 decodes")


def test_pbch_escalation():
    v, lmax, cell_id, payload, llrs, metric = escalating_case()
    store = store_with(24, llrs)
    config = slot.SlotConfig(esc=1)
    config.pbch[0] = slot.PbchJob(1, 24, cell_id, v, int(lmax == 64), 1)
    config.esc_threshold = [0, 0, 0, metric + 1, 0]
    config.esc_threshold_l4 = [65535] * slot.AL_COUNT
    record = run_one(config, store)[64]
    assert (record.status, record.lsize, record.escalated) == (slot.FOUND, 3, 1)
    assert np.array_equal(record.payload, payload)
    counts = dict(zip(vectors.COUNTERS,
                      vectors.slot_counts(vectors.SlotCase(config, [], [], 0, 0), {64: record})))
    assert counts["ESCALATED"] == 1 and counts["PBCH_FOUND"] == 1 and counts["DCI_FOUND"] == 0

    # Strictly below the AL 8 field for L = 2, escalation enabled, list size 2 only
    for change, escalated in (({"esc_threshold": [65535, 65535, 65535, metric, 65535]}, 0),
                              ({"esc": 0}, 0)):
        other = slot.SlotConfig(**{**config.__dict__, **change})
        record = run_one(other, store)[64]
        assert record.escalated == escalated and record.lsize == 1
        assert record.status == slot.NOT_FOUND and record.metric == metric
    config.pbch[0] = slot.PbchJob(1, 24, cell_id, v, int(lmax == 64), 2)
    assert run_one(config, store)[64].escalated == 0

    config.pbch[0] = slot.PbchJob(1, 24, cell_id, v, int(lmax == 64), 1)
    records = run_one(config, store, budget_stop=(0, 2))
    assert (records[64].status, records[64].lsize, records[64].escalated) == (slot.BUDGET, 3, 1)


def test_status_fifo_holds_pbch_words():
    invalid = slot.Descriptor(0, 0, 5, 40, 1, 0x01)
    config = slot.SlotConfig(table_count=64)
    config.pbch[0] = slot.PbchJob(1, 125)
    config.pbch[1] = slot.PbchJob(1, 0)
    records = run_one(config, slot.LlrStore(), [invalid] * 64)
    counts = dict(zip(vectors.COUNTERS, vectors.slot_counts(
        vectors.SlotCase(config, [invalid] * 64, [], 0, 0), records)))
    assert counts["FIFO_OVERFLOW"] == 0  # 66 words in the 128-word FIFO
    assert counts["INVALID"] == 65 and counts["LLR_MISSING"] == 1


# VECTOR FILE

def test_pbch_vector_file(tmp_path):
    path = tmp_path / "pbch.txt"
    assert vectors.main(["top", "--kind", "pbch", "--count", "16", "--seed", "5",
                         "--out", str(path)]) == 0
    blocks = [block.strip().splitlines() for block in path.read_text().split("slot ")[1:]]
    jobs = 0
    phases = set()
    for block in blocks:
        registers = [line.split() for line in block if line.startswith("reg ")]
        offsets = [tokens[1] for tokens in registers]
        assert offsets[-4:] == ["1a0", "1a4", "1a8", "00c"]
        values = {tokens[1]: int(tokens[2], 16) for tokens in registers}
        enabled = [p for p in range(2) if values[f"1a{4 * p}"] & 1]
        assert enabled
        phases |= {(values[f"1a{4 * p}"] >> 4) & 7 for p in enabled}
        expects = {int(line.split()[1]): int(line.split()[2], 16)
                   for line in block if line.startswith("expect ")}
        assert sorted(row for row in expects if row >= 64) == [64 + p for p in enabled]
        counts = [int(value) for value in block[-2].split()[1:]]
        assert block[-2].startswith("counters") and len(counts) == len(vectors.COUNTERS)
        found = [(value >> 144) & 0xF == slot.FOUND for value in expects.values()]
        pbch_found = sum(ok and (value >> 140) & 1 for ok, value in zip(found, expects.values()))
        assert counts[vectors.COUNTERS.index("PBCH_FOUND")] == pbch_found
        assert counts[vectors.COUNTERS.index("DCI_FOUND")] == sum(found) - pbch_found
        for row in enabled:
            value = expects[64 + row]
            assert (value >> 140) & 1 and (value >> 154) & 0x3F == row
            assert (value >> 192) & 0xFF == 32 and (value >> 148) & 7 == 0
        jobs += len(enabled)
    assert jobs >= 16
    assert phases == set(range(8))
