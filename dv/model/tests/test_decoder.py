import numpy as np
import pytest
from scalar_reference import decode_scalar

from atl_model import channel, decoder, polar, receiver, vectors


def noiseless_channel(code, payload, rnti, c_init):
    bits = channel.scramble(polar.encode(code, polar.crc_attach(payload, rnti)), c_init)
    stream = np.where(bits != 0, -20, 20)
    stored = receiver.saturate_store(stream)
    return receiver.rate_recover(code, receiver.descramble(stored, c_init))


def test_noiseless_decode_every_al():
    rng = np.random.default_rng(21)
    codes, channels, payloads = [], [], []
    for al in (1, 2, 4, 8, 16):
        for a in list(range(12, 141, 9)) + [140, 84]:
            if a + 24 > 108 * al:
                continue
            code = polar.construct(a, 108 * al)
            payload = rng.integers(0, 2, a).astype(np.uint8)
            codes.append(code)
            channels.append(noiseless_channel(code, payload, 0x4321, int(rng.integers(0, 1 << 31))))
            payloads.append(payload)
    count = len(codes)
    rntis = np.tile([0x1111, 0x2222, 0x4321, 0x3333, 0, 0, 0, 0], (count, 1))
    for lsize in (2, 8):
        result = decoder.decode_grouped(channels, codes, lsize, rntis, 0x0F)
        assert result.found.all()
        assert (result.rnti_idx == 2).all()
        for index, code in enumerate(codes):
            assert np.array_equal(result.payload[index, : code.a], payloads[index])
            assert not result.payload[index, code.a :].any()


def test_rnti_outside_mask_is_not_found():
    rng = np.random.default_rng(22)
    code = polar.construct(40, 432)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    chan = noiseless_channel(code, payload, 0x4321, 7)
    rntis = [[0x1111, 0x4321, 0, 0, 0, 0, 0, 0]]
    assert decoder.decode(chan[None], [code], [8], rntis, [0x02]).found[0]
    missed = decoder.decode(chan[None], [code], [8], rntis, [0x01])
    assert not missed.found[0]
    assert missed.esc_valid[0]


def compare_with_scalar(count, seed, sizes):
    rng = np.random.default_rng(seed)
    for _ in range(count):
        mode = str(rng.choice(["random", "random", "saturated", "zero", "kmin", "kmax"]))
        code, chan, rntis, mask = vectors.core_case(rng, int(rng.choice(sizes)), mode)
        lsize = int(rng.choice([2, 4, 8]))
        batched = decoder.decode(chan[None], [code], [lsize], [rntis], [mask], trace=True)
        scalar = decode_scalar([int(v) for v in chan], code, lsize, rntis, mask)
        trace = batched.trace
        for leaf, state in enumerate(scalar["trace"]):
            live = [slot for slot in range(8) if trace["live"][leaf, 0, slot]]
            assert live == state["live"], leaf
            assert trace["offset"][leaf, 0] == state["offset"], leaf
            for slot in live:
                assert trace["pm"][leaf, 0, slot] == state["pm"][slot], leaf
                assert trace["parent"][leaf, 0, slot] == state["parent"][slot], leaf
                assert trace["bits"][leaf, 0, slot] == state["bits"][slot], leaf
        assert bool(batched.found[0]) == scalar["found"]
        assert int(batched.metric[0]) == scalar["metric"]
        assert int(batched.rnti_idx[0]) == scalar["rnti_idx"]
        assert list(batched.payload[0]) == scalar["payload"]
        assert bool(batched.esc_valid[0]) == (scalar["esc"] is not None)


def test_batched_matches_scalar_small():
    compare_with_scalar(8, 23, [6, 7])


@pytest.mark.slow
def test_batched_matches_scalar_large():
    compare_with_scalar(30, 24, [7, 8, 9])


def test_batch_equals_single():
    rng = np.random.default_rng(25)
    cases = [vectors.core_case(rng, 8, "random") for _ in range(12)]
    arguments = dict(
        channel=np.stack([case[1] for case in cases]),
        codes=[case[0] for case in cases],
        lsize=np.array([2, 4, 8] * 4),
        rnti=[case[2] for case in cases],
        rnti_mask=[case[3] for case in cases],
    )
    batch = decoder.decode(**arguments)
    for index in range(12):
        single = decoder.decode(
            arguments["channel"][index : index + 1], [cases[index][0]],
            arguments["lsize"][index : index + 1], [cases[index][2]], [cases[index][3]],
        )
        assert single.found[0] == batch.found[index]
        assert single.metric[0] == batch.metric[index]


def test_early_termination_keeps_results():
    rng = np.random.default_rng(26)
    cases = [vectors.core_case(rng, 9, "random") for _ in range(120)]
    arguments = [
        np.stack([case[1] for case in cases]),
        [case[0] for case in cases],
        [2] * len(cases),
        [case[2] for case in cases],
        [case[3] for case in cases],
    ]
    full = decoder.decode(*arguments, trace=True)
    early = decoder.decode(*arguments, early_termination=True)
    assert 10 < full.found.sum() < len(cases) - 10
    for field in ("found", "rnti_idx", "metric", "esc_valid", "esc_metric", "payload"):
        assert np.array_equal(getattr(full, field), getattr(early, field)), field

    # No path passes again once a check has failed every live path
    assert np.array_equal(full.esc_valid, ~full.found)
    for index in np.flatnonzero(full.esc_valid):
        assert not full.trace["passing"][full.stop_leaf[index] :, index].any()


def test_float_peer_corrects_errors():
    from atl_model import accuracy, peer

    rng = np.random.default_rng(27)
    code = polar.construct(40, 432)
    payloads, rntis, fixed, exact = accuracy.transmit_batch(code, 200, -2.0, rng)
    codewords = polar.polar_encode(code, polar.crc_attach_batch(payloads, rntis))
    raw_errors = ((exact < 0) != codewords.astype(bool)) & (exact != 0)
    assert raw_errors.sum(axis=1).min() > 0
    found, payload = peer.decode_float(exact, [code] * 200, np.full(200, 8), rntis)
    good = found & (payload[:, :40] == payloads).all(axis=1)
    assert good.sum() >= 198
    wrong_rnti = peer.decode_float(exact[:20], [code] * 20, np.full(20, 8), rntis[:20] ^ 1)[0]
    assert not wrong_rnti.any()
