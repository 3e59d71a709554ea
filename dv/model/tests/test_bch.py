import functools
import sys

import numpy as np
import py3gpp
import pytest

from atl_model import bch, polar, tables

SEED = 7100
CELL_IDS = (0, 1, 1007)
CASES = 224  # seven rounds of every SFN LSB and half-frame value


@pytest.fixture(scope="module", autouse=True)
def cached_prbs():
    """py3gpp's own PBCH Gold sequence, computed once per argument set.

    Its generator steps one bit at a time in Python, which takes about 0.3 s a call, so the
    reference functions get a memoized copy of the same function to keep the suite short.
    """
    original = py3gpp.nrPBCHPRBS
    cached = functools.lru_cache(maxsize=None)(original)
    modules = [sys.modules[name] for name in ("py3gpp.nrBCH", "py3gpp.nrBCHDecode",
                                                "py3gpp.nrPBCH")]
    saved = [module.nrPBCHPRBS for module in modules]
    for module in modules:
        module.nrPBCHPRBS = lambda *args: np.array(cached(*args))
    yield
    for module, function in zip(modules, saved):
        module.nrPBCHPRBS = function


def cell_pool(rng, count=16):
    """N_ID^cell values of a test, few enough for the cached reference sequences."""
    return CELL_IDS + tuple(int(value) for value in rng.integers(2, 1007, count - len(CELL_IDS)))


def message_with_sfn(rng, sfn):
    """A BCCH-BCH message whose bits 1 to 6 carry the SFN MSBs."""
    message = rng.integers(0, 2, bch.MIB_BITS).astype(np.uint8)
    message[1:7] = (sfn >> np.arange(9, 3, -1)) & 1
    return message


def payload_bits(coded):
    """d(0) .. d(31) from a codeword by inverting rate matching and the polar transform."""
    code = bch.pbch_code()
    x = np.zeros(code.size, dtype=np.uint8)
    x[tables.subblock_pattern(code.size)] = np.asarray(coded)[: code.size]
    u = polar.polar_transform(x)
    c = np.zeros(code.k, dtype=np.uint8)
    c[code.pi] = u[code.info]
    return c[: bch.PBCH_A], c


# GOLD SEQUENCE

@pytest.mark.parametrize("c_init", [0, 1, 1007, 1023, 0x7FFFFFFF, 0x2AAAAAAA])
def test_gold_sequence_matches_py3gpp(c_init):
    length = bch.PBCH_E * bch.PHASES
    assert (bch.gold_sequence(c_init, length) == py3gpp.nrPRBS(c_init, length)).all()


def test_gold_generator_past_basis():
    length = bch.GOLD_BASIS_LENGTH + 100
    assert (bch.gold_sequence(321, length) == py3gpp.nrPRBS(321, length)).all()


# ENCODER

def test_encoder_matches_nrbch():
    rng = np.random.default_rng(SEED)
    pool = cell_pool(rng)
    cells = set()
    for case in range(CASES):
        low, hrf = case % 16, (case // 16) % 2
        sfn = (int(rng.integers(0, 64)) << 4) | low
        lmax = 4 if case % 3 == 0 else 8
        cell_id = pool[case] if case < len(pool) else int(rng.choice(pool))
        cells.add(cell_id)
        message = message_with_sfn(rng, sfn)
        payload = bch.build_payload(message, sfn, hrf, 0)
        expected = bch.py3gpp_bch(message, sfn, hrf, lmax, cell_id)
        assert expected.size == bch.PBCH_E
        assert (bch.encode_bch(payload, cell_id, lmax) == expected).all(), (case, sfn, hrf, cell_id)
    assert set(CELL_IDS) <= cells


def test_payload_layout():
    message = np.arange(24) % 2
    payload = bch.build_payload(message, 0b1011000110, 1, 0b100)
    assert (payload[:24] == message).all()
    assert payload[24:28].tolist() == [0, 1, 1, 0]
    assert payload[28] == 1
    assert payload[29:].tolist() == [1, 0, 0]
    assert (bch.build_payload(message, 6, 1, [1, 0, 0]) == payload).all()


def test_crc_is_plain_crc24c():
    rng = np.random.default_rng(SEED + 1)
    for _ in range(20):
        payload = bch.build_payload(rng.integers(0, 2, 24), int(rng.integers(0, 1024)),
                                    int(rng.integers(0, 2)), int(rng.integers(0, 8)))
        lmax = int(rng.choice([4, 8, 64]))
        cell_id = int(rng.integers(0, 1024))
        _, block = payload_bits(bch.encode_bch(payload, cell_id, lmax))
        _, error = py3gpp.nrCRCDecode(block.astype(np.int64), "24C")
        assert int(np.asarray(error).reshape(-1)[0]) == 0

        # The DCI rule's leading ones must not pass
        ones = np.concatenate([np.ones(24, dtype=np.uint8), block])
        _, error = py3gpp.nrCRCDecode(ones.astype(np.int64), "24C")
        assert int(np.asarray(error).reshape(-1)[0]) != 0


def test_encoder_all_zero_word():
    zero = bch.encode_bch(np.zeros(32, dtype=np.uint8), 0, 8)
    assert zero.any(), "N_ID^cell 0 still scrambles the payload"


# PAYLOAD RECOVERY

@pytest.mark.parametrize("lmax", [4, 8, 64])
def test_recover_inverts_encoder(lmax):
    rng = np.random.default_rng(SEED + lmax)
    for case in range(64):
        sfn = int(rng.integers(0, 1024))
        extra = case % 8
        cell_id = 1007 if case == 0 else int(rng.integers(0, 1024))
        payload = bch.build_payload(rng.integers(0, 2, 24), sfn, case // 8 % 2, extra)
        d, _ = payload_bits(bch.encode_bch(payload, cell_id, lmax))
        assert (bch.recover_payload(d, cell_id, lmax == 64) == payload).all(), (case, sfn)
        if (sfn >> 1) & 3:
            assert not (bch.recover_payload(d, cell_id, lmax != 64) == payload).all()


def test_l_max_classes_differ():
    payload = bch.build_payload(np.ones(24, dtype=np.uint8), 0b0110, 0, 0b101)
    assert not (bch.encode_bch(payload, 300, 8) == bch.encode_bch(payload, 300, 64)).all()
    assert (bch.encode_bch(payload, 300, 4) == bch.encode_bch(payload, 300, 8)).all()


def test_recover_agrees_with_nrbchdecode():
    rng = np.random.default_rng(SEED + 2)
    pool = cell_pool(rng, 8)
    for case in range(24):
        sfn = (int(rng.integers(0, 64)) << 4) | (case % 16)
        hrf = case // 16 % 2 if case < 16 else int(rng.integers(0, 2))
        cell_id = pool[case % len(pool)]
        message = message_with_sfn(rng, sfn)
        coded = bch.py3gpp_bch(message, sfn, hrf, 8, cell_id)
        soft = 1.0 - 2.0 * coded.astype(np.float64)
        d, error, message_out, sfn_lsbs, hrf_out, _ = py3gpp.nrBCHDecode(soft, 8, 8, cell_id)
        assert int(np.asarray(error).reshape(-1)[0]) == 0
        payload = bch.recover_payload(np.asarray(d).reshape(-1), cell_id, False)
        assert (payload[:24] == np.asarray(message_out)).all()
        assert (payload[24:28] == np.asarray(sfn_lsbs)).all()
        assert payload[28] == int(hrf_out)
        assert (payload == bch.build_payload(message, sfn, hrf, 0)).all()


# STIMULUS

def test_llr_signs_follow_codeword():
    rng = np.random.default_rng(SEED + 3)
    for v in range(bch.PHASES):
        cell_id = (0, 1007, 1023)[v % 3] if v < 3 else int(rng.integers(0, 1008))
        coded = rng.integers(0, 2, bch.PBCH_E).astype(np.uint8)
        sequence = np.asarray(py3gpp.nrPBCHPRBS(cell_id, v, bch.PBCH_E), dtype=np.uint8)
        offset = bch.gold_sequence(cell_id, bch.PBCH_E * (v + 1))[bch.PBCH_E * v :]
        assert (sequence == offset).all()
        for kind in ("awgn", "near_zero", "saturated"):
            llrs = bch.pbch_llrs(rng, coded, cell_id, v, kind=kind)
            assert llrs.shape == (bch.PBCH_E,)
            received = np.where(sequence != 0, -llrs, llrs)
            nonzero = received != 0
            assert ((received[nonzero] < 0) == (coded[nonzero] != 0)).all(), (v, kind)
            if kind == "awgn":
                assert (np.abs(llrs) == 4).all()
            elif kind == "near_zero":
                assert set(np.abs(llrs).tolist()) == {0, 1}
            else:
                assert (np.abs(llrs) == tables.LLR_MAX).all()
    assert not bch.pbch_llrs(rng, coded, 5, 0, kind="zero").any()


def test_llr_noise():
    rng = np.random.default_rng(SEED + 4)
    coded = rng.integers(0, 2, bch.PBCH_E).astype(np.uint8)
    sequence = bch.pbch_sequence(17, 2)
    llrs = bch.pbch_llrs(rng, coded, 17, 2, snr_db=0.0)
    assert np.abs(llrs).max() <= tables.LLR_MAX
    wrong = ((np.where(sequence != 0, -llrs, llrs) < 0) != (coded != 0)) & (llrs != 0)
    # Raw bit error rate of QPSK at Es/N0 0 dB is Q(1), about 0.159
    assert 0.12 < wrong.mean() < 0.20
    assert len(np.unique(llrs)) > 10


def test_packets():
    llrs = np.arange(bch.PBCH_E) % 251 - 125
    packets = bch.pbch_packets(1, 40, llrs)
    assert len(packets) == 8
    for m, (half, cce, values) in enumerate(packets):
        assert half == 1 and cce == 40 + m and values.size == 108
        for t in (0, 17, 18, 107):
            assert values[t] == llrs[108 * m + t]
    assert bch.pbch_packets(0, 120, llrs)[-1][1] == 127
    with pytest.raises(ValueError):
        bch.pbch_packets(0, 121, llrs)


# NEGATIVE CONTROLS

def test_wrong_pattern_is_caught(monkeypatch):
    rng = np.random.default_rng(SEED + 5)
    message = message_with_sfn(rng, 0b0101101101)
    message[0] = 1 - message[1]
    payload = bch.build_payload(message, 0b0101101101, 1, 0)
    expected = bch.py3gpp_bch(message, 0b0101101101, 1, 8, 412)
    assert (bch.encode_bch(payload, 412, 8) == expected).all()
    wrong = list(bch.G)
    wrong[0], wrong[14] = wrong[14], wrong[0]
    monkeypatch.setattr(bch, "G", tuple(wrong))
    assert not (bch.encode_bch(payload, 412, 8) == expected).all()


def test_wrong_m_is_caught(monkeypatch):
    rng = np.random.default_rng(SEED + 6)
    sfn = 0b1100000110  # v = 3
    message = message_with_sfn(rng, sfn)
    payload = bch.build_payload(message, sfn, 0, 0)
    expected = bch.py3gpp_bch(message, sfn, 0, 4, 0)
    assert (bch.encode_bch(payload, 0, 4) == expected).all()
    monkeypatch.setattr(bch, "M_SHORT", bch.M_LONG)
    assert not (bch.encode_bch(payload, 0, 4) == expected).all()
