import numpy as np
import pytest

from atl_model import accuracy, channel, decoder, peer, uci

PEER_CASES = [(12, 33), (16, 432), (19, 215), (15, 57), (40, 2000), (100, 480), (29, 91)]


def float_channels(rng, a, e, count, snr_db=None):
    payload = rng.integers(0, 2, (count, a)).astype(np.uint8)
    bits = uci.encode(payload, e)
    code = uci.code_params(a, e)
    if snr_db is None:
        return payload, code, uci.float_recover(np.where(bits != 0, -4.0, 4.0), code)
    received, sigma = channel.qpsk_awgn(bits, snr_db, rng)
    return payload, code, uci.float_recover(channel.exact_llr(received, sigma), code)


@pytest.mark.parametrize("a, e", PEER_CASES)
def test_peer_decodes_noiseless_uci(a, e):
    rng = np.random.default_rng(e)
    payload, code, chan = float_channels(rng, a, e, 16)
    found, decoded = peer.decode_float_uci(chan, [code] * 16, np.full(16, 8))
    assert found.all()
    assert np.array_equal(decoded[:, :a], payload)


def best_metrics(chan, code, cons, with_pc):
    count = chan.shape[0]
    coded = np.full((count, code.size), -1)
    coded[:, cons.info] = np.arange(code.k)
    pc = np.tile(cons.pc, (count, 1)) if with_pc else None
    float_decoder = peer.FloatListDecoder(
        chan, np.tile(cons.frozen, (count, 1)), coded, np.full(count, code.a),
        np.full(count, 8), np.zeros((count, 8)), np.ones(count),
        uci_crc=np.full(count, code.crc_width), pc=pc)
    found, decoded = float_decoder.run()
    return found, decoded, np.where(float_decoder.live, float_decoder.pm, np.inf).min(axis=1)


def test_peer_follows_pc_values():
    # Taken as plain frozen zeros, a PC value of 1 costs the sent path its LLR
    rng = np.random.default_rng(81)
    a, e = 19, 215
    payload, code, chan = float_channels(rng, a, e, 64)
    cons = uci.construction(code)
    pc_values = uci.pc_precode(uci.attach_crc(payload), cons)[:, cons.pc]
    ones = pc_values.any(axis=1)
    assert 0 < ones.sum() < 64

    found, decoded, with_pc = best_metrics(chan, code, cons, True)
    assert found.all() and np.array_equal(decoded[:, :a], payload)
    _, _, plain = best_metrics(chan, code, cons, False)
    assert np.array_equal(with_pc[~ones], plain[~ones])
    assert (plain[ones] > with_pc[ones] + 1.0).all()


def test_peer_and_model_on_noisy_words():
    rng = np.random.default_rng(82)
    a, e = 16, 432
    payload, code, chan = float_channels(rng, a, e, 300, snr_db=-8.0)
    found, decoded = peer.decode_float_uci(chan, [code] * 300, np.full(300, 8))
    good = found & (decoded[:, :a] == payload).all(axis=1)
    assert 0.9 <= good.mean() < 1.0


def test_uci_accuracy_counter_pairs_both_decoders():
    code = uci.code_params(40, 2000)
    errors = accuracy.uci_block_errors(code, 100, 20.0, 1)
    assert errors == {"fixed": 0, "float": 0}
    errors = accuracy.uci_block_errors(code, 100, -25.0, 1)
    assert errors["fixed"] == errors["float"] == 100


def test_dci_peer_is_unchanged_by_uci_rows():
    rng = np.random.default_rng(83)
    code = accuracy.polar.construct(40, 432)
    _, rntis, _, exact = accuracy.transmit_batch(code, 50, 20.0, rng)
    found, _ = peer.decode_float(exact, [code] * 50, np.full(50, 8), rntis)
    assert found.all()
    assert decoder.SLOTS == 8
