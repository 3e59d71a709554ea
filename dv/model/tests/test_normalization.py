import numpy as np

from atl_model import decoder, polar, receiver, tables


def al16_strong_noisy(count, flip_rate, seed):
    """A = 12 at AL 16 with every stored LLR at +-31 and a share of the signs wrong."""
    code = polar.construct(12, 1728)
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (count, 12)).astype(np.uint8)
    rntis = rng.integers(1, 0xFFF0, count)
    coded = polar.encode(code, polar.crc_attach_batch(payloads, rntis))
    flips = rng.random(coded.shape) < flip_rate
    stored = np.where((coded ^ flips) != 0, -tables.CH_LLR_MAX, tables.CH_LLR_MAX)
    table = np.zeros((count, decoder.SLOTS), dtype=np.int64)
    table[:, 0] = rntis
    return code, receiver.rate_recover(code, stored), table, payloads


def decode_with_ceiling(code, channel, table, ceiling, monkeypatch):
    monkeypatch.setattr(tables, "PM_MAX", ceiling)
    count = channel.shape[0]
    return decoder.decode(channel, [code] * count, np.full(count, 8), table, np.ones(count, int))


def test_al16_metrics_do_not_saturate_the_list(monkeypatch):
    # The correct path collects a penalty of several thousand here, so without normalization
    # every live metric would sit at the 12-bit ceiling and the list would stop choosing.
    code, channel, table, payloads = al16_strong_noisy(96, 0.37, seed=5)
    narrow = decode_with_ceiling(code, channel, table, 4095, monkeypatch)
    wide = decode_with_ceiling(code, channel, table, 1 << 40, monkeypatch)
    assert narrow.metric.max() > 4095
    assert np.array_equal(narrow.found, wide.found)
    assert np.array_equal(narrow.payload, wide.payload)
    assert np.array_equal(narrow.metric, wide.metric)
    good = narrow.found & (narrow.payload[:, :12] == payloads).all(axis=1)
    assert good.mean() > 0.5
