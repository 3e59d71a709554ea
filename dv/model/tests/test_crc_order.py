import numpy as np
import pytest
from py3gpp.helper import polar_precode_interleave

from atl_model import decoder, tables, vectors
from test_crc_dependency import monomial_remainder


def test_model_crc_tables_equal_independent_reference():
    # The ordering itself is checked in test_crc_dependency; this ties it to the model's tables
    remainders = tables.monomial_remainders()
    for e in range(len(remainders)):
        bits = [(int(remainders[e]) >> (23 - r)) & 1 for r in range(tables.CRC_WIDTH)]
        assert bits == monomial_remainder(e).tolist(), e
    for k in range(36, 165):
        assert np.array_equal(tables.crc_interleaver(k), polar_precode_interleave(k)), k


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
