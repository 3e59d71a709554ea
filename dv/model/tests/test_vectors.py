import numpy as np
import pytest

from atl_model import slot, uci, vectors


def read_blocks(path, opener):
    blocks = []
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if tokens[0] == opener:
                blocks.append([])
            blocks[-1].append(tokens)
    return blocks


@pytest.mark.parametrize("mode", ["random", "zero", "kmax", "planted", "chan127"])
def test_core_file_format(tmp_path, mode):
    path = tmp_path / "core.txt"
    vectors.main(["core", "--out", str(path), "--count", "12", "--seed", "3", "--mode", mode])
    blocks = read_blocks(path, "case")
    assert len(blocks) == 12
    for block in blocks:
        lines = {tokens[0]: tokens for tokens in block if tokens[0] != "step"}
        job = lines["job"]
        n_log2, a, k, lsize, et = (int(value) for value in job[1:6])
        size = 1 << n_log2
        assert k == a + 24 and lsize in (2, 4, 8) and len(job) == 15
        assert len(lines["chan"]) == size + 1
        assert all(-127 <= int(value) <= 127 for value in lines["chan"][1:])
        frozen = lines["frozen"][1]
        assert len(frozen) == size and frozen.count("0") == k
        assert len(lines["nodes"]) == size // 16 + 1
        assert all(len(word) == 12 and int(word, 16) < 1 << 45 for word in lines["nodes"][1:])
        assert sorted(int(value) for value in lines["pi"][1:]) == list(range(k))
        steps = [tokens for tokens in block if tokens[0] == "step"]
        assert [int(tokens[1]) for tokens in steps] == list(range(len(steps)))
        assert all(len(tokens) == 24 for tokens in steps)
        result = lines["result"]
        assert len(result[3]) == 35
        found, esc_valid = int(result[1]), int(result[5])
        assert found != esc_valid

        # Nodes follow each other over the leaves, and only an early stop ends short
        covered = 0
        for tokens in steps:
            kind, leaf, level = int(tokens[2]), int(tokens[3]), int(tokens[4])
            assert level <= 4 and leaf % (1 << level) == 0
            assert leaf in (covered, covered - (1 << level))
            covered = leaf + (1 << level)
            live = int(tokens[5], 16)
            assert bin(live).count("1") <= lsize
            if kind == 0:
                assert [int(p) for p in tokens[6:14]] == [
                    s if (live >> s) & 1 else 0 for s in range(8)
                ]
                assert tokens[14] == "00"
        if not (et and esc_valid):
            assert covered == size


def test_top_file_format(tmp_path):
    path = tmp_path / "top.txt"
    vectors.main(["top", "--out", str(path), "--count", "8", "--seed", "4", "--kind", "mixed",
                  "--et", "random"])
    blocks = read_blocks(path, "slot")
    assert len(blocks) == 8
    for block in blocks:
        kinds = [tokens[0] for tokens in block]
        assert kinds[-1] == "end"
        registers = [tokens for tokens in block if tokens[0] == "reg"]
        assert registers[-1][1:] == ["00c", "00000001"]
        count = min(int(next(t[2] for t in registers if t[1] == "108"), 16), 64)
        expects = [tokens for tokens in block if tokens[0] == "expect"]
        assert [int(tokens[1]) for tokens in expects] == list(range(count))
        for tokens in expects:
            assert len(tokens[2]) == 64 and int(tokens[3], 16) == slot.RECORD_COMPARE_MASK
            record = int(tokens[2], 16)
            assert (record >> 154) & 0x3F == int(tokens[1])
        for tokens in block:
            if tokens[0] == "pkt":
                assert len(tokens) == 111
        assert "counters" not in kinds


def counts_of(case, records):
    return dict(zip(vectors.COUNTERS, vectors.slot_counts(case, records)))


def test_counts_take_one_escalation_per_job():
    descriptors = [slot.Descriptor(0, 0, 2, 40, 7, 0x01, 0),
                   slot.Descriptor(0, 0, 2, 40, 7, 0x02, 1),
                   slot.Descriptor(0, 4, 2, 40, 7, 0x01, 0),
                   slot.Descriptor(0, 8, 2, 40, 9, 0x01, 0),
                   slot.Descriptor(0, 0, 5, 40, 7, 0x01, 0)]
    case = vectors.SlotCase(slot.SlotConfig(table_count=5), descriptors, [], 0, 0)
    records = {
        0: slot.Record(0, slot.FOUND, 40, 1, escalated=1, lsize=3),
        1: slot.Record(1, slot.NOT_FOUND, 40, 1, escalated=1, lsize=3),
        2: slot.Record(2, slot.BUDGET, 40, 1, escalated=1, lsize=3),
        3: slot.Record(3, slot.SKIPPED, 40, 1),
        4: slot.Record(4, slot.INVALID, 40, 1),
    }
    counts = counts_of(case, records)
    assert counts["ESCALATED"] == 2
    assert counts["DCI_FOUND"] == 1 and counts["INVALID"] == 1 and counts["BUDGET"] == 1
    assert counts["SLOTS_DONE"] == 1 and counts["TABLE_OVERRUN"] == 0


def test_counts_of_a_truncated_table():
    invalid = slot.Descriptor(0, 0, 5, 40, 1, 0x01)
    case = vectors.SlotCase(slot.SlotConfig(table_count=70), [invalid] * 70, [], 0, 0)
    counts = counts_of(case, vectors.records_of(case))
    assert counts == {**dict.fromkeys(vectors.COUNTERS, 0), "TABLE_OVERRUN": 1, "INVALID": 64,
                      "SLOTS_DONE": 1}


def test_counts_of_the_coreset_rule_slots():
    cases = vectors.coreset_rule_slots(np.random.default_rng(5))
    counts = [counts_of(case, vectors.records_of(case)) for case in cases]
    assert [slot_counts["INVALID"] for slot_counts in counts] == [4, 3]
    assert [slot_counts["DCI_FOUND"] for slot_counts in counts] == [3, 2]
    assert all(slot_counts["LLR_MISSING"] == 0 for slot_counts in counts)


def test_multi_file_counters(tmp_path):
    path = tmp_path / "multi.txt"
    vectors.main(["top", "--out", str(path), "--count", "1", "--seed", "2", "--kind", "multi"])
    blocks = read_blocks(path, "slot")
    for block in blocks:
        lines = [tokens for tokens in block if tokens[0] == "counters"]
        assert len(lines) == 1 and len(lines[0]) == 1 + len(vectors.COUNTERS)
        assert block[-2] == lines[0]
        counts = dict(zip(vectors.COUNTERS, (int(value) for value in lines[0][1:])))
        statuses = [int(tokens[2], 16) >> 144 & 0xF for tokens in block if tokens[0] == "expect"]
        assert counts["SLOTS_DONE"] == 1
        assert counts["INVALID"] == statuses.count(slot.INVALID)
        assert counts["DCI_FOUND"] == statuses.count(slot.FOUND)
    assert sum(int(block[-2][1 + vectors.COUNTERS.index("ESCALATED")]) for block in blocks) > 0


@pytest.mark.slow
def test_two_thousand_codewords_speed():
    import time

    from atl_model import decoder

    rng = np.random.default_rng(41)
    cases = [vectors.core_case(rng, None if index % 2 else 9, "random") for index in range(2000)]
    start = time.time()
    decoder.decode_grouped([case[1] for case in cases], [case[0] for case in cases], 8,
                           np.array([case[2] for case in cases]),
                           np.array([case[3] for case in cases]))
    assert time.time() - start < 30


def test_gate_file(tmp_path):
    path = tmp_path / "gate.txt"
    vectors.main(["top", "--out", str(path), "--count", "4", "--seed", "3", "--kind", "gate",
                  "--al", "2", "--lsize", "8", "--et", "0", "--esc", "0"])
    blocks = read_blocks(path, "slot")
    assert len(blocks) == 4
    for block in blocks:
        descriptors = [int(tokens[2], 16) for tokens in block if tokens[0] == "mem"]
        assert len(descriptors) == 2 and descriptors[0] >> 16 & 7 == 2
        values = {tokens[1]: int(tokens[2], 16) for tokens in block if tokens[0] == "reg"}
        assert values["114"] & 0x6 == 0 and values["120"] == 0xFFFFFFFF
        assert all(values[f"{0x140 + 4 * k:03x}"] >> 24 == 0 for k in range(8))
        enabled = [p for p in range(2) if values[f"1a{4 * p}"] & 1]
        assert len(enabled) == 1
        job = values[f"1a{4 * enabled[0]}"]
        assert job >> 1 & 3 == slot.LSIZE_CODES[8]
        geometry = values[f"{0x180 + 8 * (descriptors[0] & 3):03x}"]
        store = set(range(geometry & 0x7F, (geometry & 0x7F) + (geometry >> 8 & 0xFF)))
        assert not store & set(range(job >> 8 & 0x7F, (job >> 8 & 0x7F) + 8))

        # UCI job: CRC6 with three PC bits and the weight bit, repeated, on CCEs of its own
        assert values["1b4"] == 1
        uci_addr = (values["1b0"] << 32 | values["1ac"]) & ~0xF
        assert [int(tokens[1], 16) for tokens in block if tokens[0] == "mem"][1] == uci_addr
        uci_first = descriptors[1] & 0x7F
        e, a = descriptors[1] >> 8 & 0x3FFF, descriptors[1] >> 24 & 0xFF
        assert descriptors[1] >> 32 & 3 == slot.LSIZE_CODES[8]
        code = uci.code_params(a, e)
        assert 12 <= a <= 19 and code.n_pc == 3 and code.n_wm == 1 and e >= code.size
        uci_cces = set(range(uci_first, uci_first + code.cces))
        assert not uci_cces & (store | set(range(job >> 8 & 0x7F, (job >> 8 & 0x7F) + 8)))
        packets = {int(tokens[2]) for tokens in block if tokens[0] == "pkt"}
        assert uci_cces <= packets

        rows = [int(tokens[1]) for tokens in block if tokens[0] == "expect"]
        assert rows == [0, 64 + enabled[0], 66]
        counters = [tokens for tokens in block if tokens[0] == "counters"]
        assert [tokens[0] for tokens in block][-2] == "counters" and len(counters[0]) == 16
