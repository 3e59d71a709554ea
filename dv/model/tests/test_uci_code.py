import numpy as np
import py3gpp
import pytest
from py3gpp.helper import frozen_pos_table
from py3gpp.nrRateMatchPolar import subblock_interleaving

from atl_model import polar, uci


# SCALAR REFERENCE FROM TS 38.212

def reference_construction(k, n_pc, n_wm, e, size, mode):
    """Sections 5.3.1.2 and 5.4.1.1 in set form, with no code shared with the model."""
    interleaved = subblock_interleaving(np.arange(size))
    prefrozen = set()
    if e < size:
        if mode == "puncture":
            prefrozen |= {int(interleaved[n]) for n in range(size - e)}
            if 4 * e >= 3 * size:
                limit = int(np.ceil(3 * size / 4 - e / 2))
            else:
                limit = int(np.ceil(9 * size / 16 - e / 4))
            prefrozen |= set(range(limit))
        else:
            prefrozen |= {int(interleaved[n]) for n in range(e, size)}
    sequence = [int(index) for index in frozen_pos_table if index < size]
    remaining = [index for index in sequence if index not in prefrozen]
    info_set = remaining[len(remaining) - (k + n_pc) :]  # least reliable first
    pc_set = set(info_set[: n_pc - n_wm])
    if n_wm:
        best = info_set[n_pc:]
        fewest = min(bin(index).count("1") for index in best)
        pc_set.add([index for index in best if bin(index).count("1") == fewest][-1])
    return set(info_set), pc_set


def reference_encode(c, e, info_set, pc_set, size, mode):
    """PC loop with the shifting register, G_N as a Kronecker power, bit selection and the
    triangular interleaver as the nested loops of the specification."""
    u = np.zeros(size, dtype=np.int64)
    y0 = y1 = y2 = y3 = y4 = 0
    k = 0
    for n in range(size):
        y0, y1, y2, y3, y4 = y1, y2, y3, y4, y0
        if n in info_set:
            if n in pc_set:
                u[n] = y0
            else:
                u[n] = c[k]
                k += 1
                y0 ^= int(u[n])
    generator = np.array([[1]])
    while generator.shape[0] < size:
        generator = np.kron(generator, np.array([[1, 0], [1, 1]]))
    x = (u @ generator) % 2
    y = subblock_interleaving(x)
    selected = np.zeros(e, dtype=np.int64)
    for index in range(e):
        if e >= size:
            selected[index] = y[index % size]
        elif mode == "puncture":
            selected[index] = y[index + size - e]
        else:
            selected[index] = y[index]
    return reference_channel_interleave(selected)


def reference_channel_interleave(sequence):
    e = len(sequence)
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    cells = {}
    k = 0
    for i in range(side):
        for j in range(side - i):
            cells[i, j] = sequence[k] if k < e else None
            k += 1
    out = []
    for j in range(side):
        for i in range(side - j):
            if cells[i, j] is not None:
                out.append(cells[i, j])
    return np.array(out)


def mode_name(code):
    return {polar.REPEAT: "repeat", polar.PUNCTURE: "puncture", polar.SHORTEN: "shorten"}[code.mode]


# Short codes with PC bits, edges of every mode and both weight-bit sides of K = 25
SPEC_CASES = [
    (12, 33),  # K = 18, N = 32, one repeated LLR
    (20, 70),  # K = 31, N = 64 repetition
    (29, 140),  # K = 40, N = 128 repetition
    (12, 21),  # E = K + n_PC, shortening
    (29, 91), (29, 92),  # last shortening and first puncturing E at K = 40, N = 128
    (29, 127), (29, 128),  # last puncturing E and first repetition E at N = 128
    (19, 214), (19, 215),  # K = 25 with E - K + 3 at 192 and 193
    (19, 100), (19, 256), (15, 57), (17, 200), (13, 400),
    (60, 300), (90, 250), (140, 400), (140, 576), (53, 8192), (12, 8192), (19, 8192),
]


def test_spec_cases_cover_every_mode():
    covered = {(uci.code_params(a, e).size, uci.code_params(a, e).mode) for a, e in SPEC_CASES}
    for size in (32, 64, 128, 256, 512):
        assert (size, polar.REPEAT) in covered
    assert {mode for _, mode in covered} == {polar.REPEAT, polar.PUNCTURE, polar.SHORTEN}
    assert {uci.code_params(a, e).n_wm for a, e in SPEC_CASES if a <= 19} == {0, 1}


# CODE PARAMETERS

def test_code_parameters():
    assert [uci.crc_width(a) for a in (12, 19, 20, 140)] == [6, 6, 11, 11]
    assert uci.code_params(12, 100).k == 18 and uci.code_params(140, 400).k == 151
    for a in range(12, 141):
        code = uci.code_params(a, 500)
        assert code.n_pc == (3 if a <= 19 else 0)
        assert not 26 <= code.k <= 30
    below, above = uci.code_params(19, 214), uci.code_params(19, 215)
    assert (below.k, below.n_pc, below.n_wm) == (25, 3, 0)
    assert (above.k, above.n_pc, above.n_wm) == (25, 3, 1)
    assert uci.code_params(20, 5000).n_wm == 0


@pytest.mark.parametrize("a, e, reason", [
    (11, 500, "A outside 12 to 140"),
    (141, 500, "A outside 12 to 140"),
    (40, 8193, "E above 8192"),
    (12, 20, "E below K + n_PC"),
    (20, 30, "E below K + n_PC"),
    (54, 577, "N = 1024"),
])
def test_invalid_reasons(a, e, reason):
    code = uci.code_params(a, e)
    assert code.invalid and code.reason == reason


def test_edges_of_validity():
    assert not uci.code_params(12, 21).invalid
    assert not uci.code_params(20, 31).invalid
    assert not uci.code_params(53, 8192).invalid
    assert not uci.code_params(54, 576).invalid
    assert not uci.code_params(140, 576).invalid


def test_n1024_exactly_above_k64_and_e576():
    es = list(range(18, 1201)) + list(range(1201, 8193, 7)) + [8192]
    for a in range(12, 141):
        k = a + uci.crc_width(a)
        for e in es:
            n_log2, _ = polar.rm_params(k, e, uci.N_MAX_LOG2)
            assert (n_log2 == 10) == (k > 64 and e > 576), (a, e)


# CRC

@pytest.mark.parametrize("a", [12, 13, 19, 20, 21, 64, 140])
def test_crc_matches_py3gpp(a):
    rng = np.random.default_rng(a)
    payload = rng.integers(0, 2, (6, a)).astype(np.uint8)
    payload[0] = 0
    payload[1] = 1
    c = uci.attach_crc(payload)
    name = "6" if a <= 19 else "11"
    for row in range(6):
        expected = py3gpp.nrCRCEncode(payload[row].astype(np.int64), name).reshape(-1)
        assert np.array_equal(c[row], expected)


# CONSTRUCTION

@pytest.mark.parametrize("a, e", SPEC_CASES)
def test_construction_against_set_form(a, e):
    code = uci.code_params(a, e)
    cons = uci.construction(code)
    info_set, pc_set = reference_construction(code.k, code.n_pc, code.n_wm, e, code.size,
                                              mode_name(code))
    assert set(np.flatnonzero(cons.pc)) == pc_set
    assert set(cons.info) | pc_set == info_set
    assert cons.info.size == code.k and list(cons.info) == sorted(cons.info)
    assert np.array_equal(np.flatnonzero(~cons.frozen), cons.info)
    assert cons.frozen[cons.pc].all()
    assert (cons.weight >= 0) == bool(code.n_wm)


def test_every_valid_short_code_constructs():
    for a in range(12, 141):
        for e in range(a + uci.crc_width(a), 513):
            code = uci.code_params(a, e)
            if code.invalid:
                continue
            cons = uci.construction(code)
            assert cons.info.size == code.k
            assert int(cons.pc.sum()) == code.n_pc


# ENCODER

def py3gpp_cases():
    """N = 512, E >= 512 and K above 30: the only UCI codes py3gpp's encoder and rate matcher
    both produce. Its construction takes the K most reliable of 512 indices with no
    pre-frozen set and no PC bits, which is what the specification gives there."""
    cases = [(a, e) for a in range(22, 54) for e in (512, 513, 576, 577, 1000, 4096, 8192)]
    cases += [(a, e) for a in range(54, 141) for e in (512, 576)]
    return cases


def test_encoder_matches_py3gpp_at_n512_repetition():
    rng = np.random.default_rng(61)
    cases = py3gpp_cases()
    for a, e in cases:
        code = uci.code_params(a, e)
        assert (code.size, code.mode, code.n_pc, code.invalid) == (512, polar.REPEAT, 0, False)
        payload = rng.integers(0, 2, (2, a)).astype(np.uint8)
        bits = uci.encode(payload, e)
        for row in range(2):
            c = py3gpp.nrCRCEncode(payload[row].astype(np.int64), "11").reshape(-1)
            coded = py3gpp.nrPolarEncode(c, e, nmax=9, iil=False)
            selected = np.asarray(py3gpp.nrRateMatchPolar(coded, code.k, e))
            assert np.array_equal(bits[row], selected[uci.channel_order(e)]), (a, e)
    assert len(cases) == 32 * 7 + 87 * 2


@pytest.mark.parametrize("a, e", SPEC_CASES)
def test_encoder_against_scalar_reference(a, e):
    rng = np.random.default_rng(a * 10000 + e)
    code = uci.code_params(a, e)
    info_set, pc_set = reference_construction(code.k, code.n_pc, code.n_wm, e, code.size,
                                              mode_name(code))
    payload = rng.integers(0, 2, (3, a)).astype(np.uint8)
    payload[0] = 1
    bits = uci.encode(payload, e)
    for row in range(3):
        c = py3gpp.nrCRCEncode(payload[row].astype(np.int64), str(code.crc_width)).reshape(-1)
        expected = reference_encode(c, e, info_set, pc_set, code.size, mode_name(code))
        assert np.array_equal(bits[row], expected)


def test_pc_bits_are_not_all_zero():
    # The PC values must depend on the payload, or the PC tests above prove little
    rng = np.random.default_rng(62)
    code = uci.code_params(19, 215)
    cons = uci.construction(code)
    u = uci.pc_precode(uci.attach_crc(rng.integers(0, 2, (64, 19))), cons)
    values = u[:, np.flatnonzero(cons.pc)]
    assert 0 < values.sum() < values.size


@pytest.mark.parametrize("e", [1, 2, 3, 10, 33, 70, 140, 1000, 8127, 8128, 8129, 8192])
def test_channel_order_against_nested_loops(e):
    order = uci.channel_order(e)
    assert np.array_equal(order, reference_channel_interleave(np.arange(e)))


# RATE RECOVERY

def test_recover_repetition_sums_are_exact_then_rounded():
    code = uci.code_params(12, 1792)  # K = 18, N = 256, seven rounds
    assert (code.size, code.mode) == (256, polar.REPEAT)
    s = np.zeros(1792, dtype=np.int64)
    s[np.arange(7) * 256] = [31, 31, 31, 31, 31, -31, -31]  # partial sums pass 127
    s[np.arange(7) * 256 + 1] = 31  # 217, seven rounds drop three bits
    s[np.arange(7) * 256 + 2] = -31
    s[np.arange(4) * 256 + 3] = [-20, 5, 7, -1]
    stream = np.empty_like(s)
    stream[np.arange(1792)] = s[uci.channel_order(1792)]
    d, total = uci.recover(stream[None, :], code)
    y = d[0, polar.tables.subblock_pattern(256)]
    assert list(y[:4]) == [12, 27, -27, -1]
    assert not y[4:].any()
    assert total[0] == 31 * 21 + 33


def test_recover_one_repeated_llr():
    code = uci.code_params(12, 33)
    assert (code.size, code.mode) == (32, polar.REPEAT)
    s = np.arange(33) - 16
    s[32] = 9
    stream = s[uci.channel_order(33)]
    d, total = uci.recover(stream, code)
    y = d[0, polar.tables.subblock_pattern(32)]
    expected = (np.arange(32) - 16).astype(np.int64)
    expected[0] += 9
    expected = (expected + 1) >> 1  # two rounds drop one bit
    assert np.array_equal(y, expected)
    assert total[0] == np.abs(s).sum()


@pytest.mark.parametrize("a, e", [(29, 91), (29, 92), (29, 127), (12, 21), (19, 100)])
def test_recover_puncture_and_shorten(a, e):
    code = uci.code_params(a, e)
    rng = np.random.default_rng(e)
    s = rng.integers(-31, 32, e)
    d, _ = uci.recover(s[uci.channel_order(e)], code)
    y = d[0, polar.tables.subblock_pattern(code.size)]
    size = code.size
    if code.mode == polar.PUNCTURE:
        assert np.array_equal(y, np.concatenate([np.zeros(size - e, dtype=np.int64), s]))
    else:
        assert code.mode == polar.SHORTEN
        assert np.array_equal(y, np.concatenate([s, np.full(size - e, 127)]))


@pytest.mark.parametrize("e, size, shift", [(32, 32, 0), (33, 32, 1), (64, 32, 1), (65, 32, 2),
                                             (2000, 512, 2), (8192, 256, 5), (8192, 512, 4)])
def test_repeat_shift(e, size, shift):
    assert uci.repeat_shift(e, size) == shift
    assert uci.round_shift(np.array([31 * -(-e // size)]), shift)[0] <= 31
    assert uci.round_shift(np.array([-31 * -(-e // size)]), shift)[0] >= -31


def test_llr_sum_is_18_bits_and_store_saturated():
    code = uci.code_params(40, 8192)
    stream = np.full((2, 8192), 31)
    stream[1] = -100  # saturated to -31 by the store
    _, total = uci.recover(stream, code)
    assert list(total) == [253952, 253952]
    assert total.max() < 1 << uci.LLR_SUM_WIDTH


def test_noiseless_recovery_signs_follow_codeword():
    rng = np.random.default_rng(63)
    for a, e in SPEC_CASES:
        code = uci.code_params(a, e)
        payload = rng.integers(0, 2, (2, a)).astype(np.uint8)
        bits = uci.encode(payload, e)
        d, _ = uci.recover(np.where(bits != 0, -7, 7), code)
        u = uci.pc_precode(uci.attach_crc(payload), uci.construction(code))
        x = polar.polar_transform(u)
        known = d != 0
        if code.mode == polar.SHORTEN:
            known &= d != 127
            assert not x[d == 127].any()  # shortened bits are zero
        assert np.array_equal((d < 0)[known], (x != 0)[known])
