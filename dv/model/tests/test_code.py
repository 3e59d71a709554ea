import numpy as np
import py3gpp
import pytest

from atl_model import polar, tables


# RATE MATCHING

@pytest.mark.parametrize(
    "al, a, mode",
    [
        (1, 23, polar.PUNCTURE),
        (1, 24, polar.SHORTEN),
        (2, 70, polar.PUNCTURE),
        (2, 71, polar.SHORTEN),
        (4, 140, polar.PUNCTURE),
        (8, 12, polar.REPEAT),
        (16, 140, polar.REPEAT),
    ],
)
def test_rate_matching_boundary(al, a, mode):
    n_log2, found_mode = polar.rm_params(a + 24, 108 * al)
    assert found_mode == mode
    assert n_log2 == {1: 7, 2: 8}.get(al, 9)


def test_pre_frozen_positions_stay_frozen():
    for al, a in [(1, 23), (1, 24), (2, 70), (2, 71), (4, 12), (4, 140)]:
        code = polar.construct(a, 108 * al)
        pattern = tables.subblock_pattern(code.size)
        e = code.e
        if code.mode == polar.PUNCTURE:
            assert code.frozen[pattern[: code.size - e]].all()
        else:
            assert code.frozen[pattern[e:]].all()
        assert int((code.frozen == 0).sum()) == code.k


# ENCODER

def test_encoder_matches_py3gpp_at_al8_and_al16():
    rng = np.random.default_rng(11)
    checked = 0
    for al in (8, 16):
        for a in range(12, 141):
            code = polar.construct(a, 108 * al)
            payload = rng.integers(0, 2, a)
            c = polar.crc_attach(payload, int(rng.integers(0, 0x10000)))
            assert np.array_equal(polar.encode(code, c), polar.encode_py3gpp(code, c)), (al, a)
            checked += 1
    assert checked == 2 * 129


def test_codeword_is_in_code():
    rng = np.random.default_rng(12)
    for al in (1, 2, 4):
        code = polar.construct(60 if al > 1 else 40, 108 * al)
        c = rng.integers(0, 2, code.k).astype(np.uint8)
        u = polar.polar_transform(polar.polar_encode(code, c))  # G_N is its own inverse
        assert not u[code.frozen == 1].any()
        assert np.array_equal(u[code.info], c[code.pi])


# CRC

def test_crc_attach_round_trip():
    rng = np.random.default_rng(13)
    for a in (12, 39, 100, 140):
        payload = rng.integers(0, 2, a).astype(np.uint8)
        rnti = int(rng.integers(0, 0x10000))
        block = polar.crc_attach(payload, rnti)
        assert np.array_equal(block[:a], payload)
        unmasked = block.copy()
        unmasked[-16:] ^= tables.rnti_bits(rnti)
        whole = np.concatenate([np.ones(24, dtype=np.uint8), unmasked])
        check = py3gpp.nrCRCEncode(whole.astype(np.int64), "24C").reshape(-1)[-24:]
        assert not check.any()
        wrong = block.copy()
        wrong[int(rng.integers(0, a))] ^= 1
        assert not np.array_equal(polar.crc_attach(wrong[:a], rnti), wrong)
        batch = polar.crc_attach_batch(payload[None], [rnti])[0]
        assert np.array_equal(batch, block)


def test_last_crc_bit_closes_the_block():
    for k in range(36, 165):
        assert tables.crc_interleaver(k)[k - 1] == k - 1


def test_gold_sequence_matches_nrprbs():
    rng = np.random.default_rng(14)
    for c_init in [0, 1, (1 << 31) - 1] + [int(v) for v in rng.integers(0, 1 << 31, 4)]:
        expected = np.asarray(py3gpp.nrPRBS(c_init, 1728), dtype=np.uint8)
        assert np.array_equal(tables.gold(c_init, 1728), expected)


def test_shortened_bits_are_zero():
    rng = np.random.default_rng(15)
    checked = 0
    for al in (1, 2):
        for a in range(12, 141):
            if a + 24 > 108 * al:
                continue
            code = polar.construct(a, 108 * al)
            if code.mode != polar.SHORTEN:
                continue
            c = rng.integers(0, 2, (8, code.k)).astype(np.uint8)
            y = polar.polar_encode(code, c)[:, tables.subblock_pattern(code.size)]
            assert not y[:, code.e :].any(), (al, a)
            checked += 1
    assert checked > 50
