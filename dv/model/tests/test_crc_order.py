import numpy as np
import pytest

from atl_model import decoder, tables, vectors


def late_crc_bits(k):
    """CRC bits placed before a payload bit whose remainder column has that CRC bit set."""
    a = k - tables.CRC_WIDTH
    pi = tables.crc_interleaver(k)
    position = np.empty(k, dtype=np.int64)
    position[pi] = np.arange(k)
    remainders = tables.monomial_remainders()
    late = []
    for i in range(a):
        column = int(remainders[a + 23 - i])
        for r in range(tables.CRC_WIDTH):
            if (column >> (23 - r)) & 1 and position[a + r] < position[i]:
                late.append((r, i))
    return late


@pytest.mark.parametrize("k", range(36, 165))
def test_interleaver_orders_crc_after_its_payload(k):
    pi = tables.crc_interleaver(k)
    assert sorted(pi.tolist()) == list(range(k))
    assert late_crc_bits(k) == []


def test_every_crc_bit_depends_on_payload():
    # Guards the check above against a remainder table that has empty columns
    remainders = tables.monomial_remainders()
    for a in (12, 76, 140):
        columns = [int(remainders[a + 23 - i]) for i in range(a)]
        for r in range(tables.CRC_WIDTH):
            assert any((column >> (23 - r)) & 1 for column in columns)


def test_node_end_crc_equals_bit_serial():
    rng = np.random.default_rng(31)
    groups = {}
    for index in range(240):
        n_log2 = int(rng.choice([6, 7, 8, 9]))
        mode = str(rng.choice(["random", "random", "kmin", "kmax", "saturated", "chan127"]))
        code, chan, rntis, mask = vectors.core_case(rng, n_log2, mode, planted=index % 3 == 0)
        groups.setdefault(code.size, []).append((code, chan, rntis, mask))
    checked = 0
    for size, cases in groups.items():
        count = len(cases)
        arguments = dict(
            channel=np.stack([case[1] for case in cases]), codes=[case[0] for case in cases],
            lsize=rng.choice([2, 4, 8], count), rnti=[case[2] for case in cases],
            rnti_mask=[case[3] for case in cases], trace=True,
            early_termination=rng.integers(0, 2, count).astype(bool),
        )
        node_end = decoder.decode(**arguments, node_end_crc=True)
        serial = decoder.decode(**arguments, node_end_crc=False)
        for name in ("found", "rnti_idx", "payload", "metric", "esc_valid", "esc_metric",
                     "steps", "stop_step"):
            assert np.array_equal(getattr(node_end, name), getattr(serial, name)), (size, name)
        for name, values in node_end.trace.items():
            assert np.array_equal(values, serial.trace[name]), (size, name)
        checked += count
        assert node_end.found.any() and node_end.esc_valid.any()
    assert checked == 240
