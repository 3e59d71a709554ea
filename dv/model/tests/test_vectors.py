import numpy as np
import pytest

from atl_model import slot, vectors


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


@pytest.mark.parametrize("mode", ["random", "zero", "kmax"])
def test_core_file_format(tmp_path, mode):
    path = tmp_path / "core.txt"
    vectors.main(["core", "--out", str(path), "--count", "12", "--seed", "3", "--mode", mode])
    blocks = read_blocks(path, "case")
    assert len(blocks) == 12
    for block in blocks:
        lines = {tokens[0]: tokens for tokens in block if tokens[0] != "leaf"}
        job = lines["job"]
        n_log2, a, k, lsize, et = (int(value) for value in job[1:6])
        size = 1 << n_log2
        assert k == a + 24 and lsize in (2, 4, 8) and len(job) == 15
        assert len(lines["chan"]) == size + 1
        assert all(-127 <= int(value) <= 127 for value in lines["chan"][1:])
        frozen = lines["frozen"][1]
        assert len(frozen) == size and frozen.count("0") == k
        assert sorted(int(value) for value in lines["pi"][1:]) == list(range(k))
        leaves = [tokens for tokens in block if tokens[0] == "leaf"]
        assert [int(tokens[1]) for tokens in leaves] == list(range(len(leaves)))
        assert all(len(tokens) == 22 for tokens in leaves)
        result = lines["result"]
        assert len(result[3]) == 35
        found, esc_valid = int(result[1]), int(result[5])
        assert found != esc_valid
        if not (et and esc_valid):
            assert len(leaves) == size
        for tokens in leaves:
            live = int(tokens[3], 16)
            assert bin(live).count("1") <= lsize
            if tokens[2] == "0":
                assert [int(p) for p in tokens[4:12]] == [
                    s if (live >> s) & 1 else 0 for s in range(8)
                ]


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
