from types import SimpleNamespace

import numpy as np
import pytest
from scalar_reference import decode_scalar
from test_decoder import batched_steps

from atl_model import channel, decoder, fastnode, polar, receiver, uci

NOISELESS_CASES = [
    (12, 33), (20, 70), (29, 140), (12, 21), (19, 214), (19, 215), (29, 91), (29, 92),
    (29, 127), (15, 57), (17, 300), (12, 8192), (53, 8192), (140, 400), (140, 576),
    (16, 432), (40, 2000), (100, 480), (64, 250), (21, 40),
]


def transmit(rng, a, e, count, snr_db=None):
    payload = rng.integers(0, 2, (count, a)).astype(np.uint8)
    bits = uci.encode(payload, e)
    if snr_db is None:
        return payload, np.where(bits != 0, -8, 8)
    received, _ = channel.qpsk_awgn(bits, snr_db, rng)
    return payload, channel.quantize(received)


@pytest.mark.parametrize("a, e", NOISELESS_CASES)
def test_noiseless_uci_decodes(a, e):
    rng = np.random.default_rng(a * 9000 + e)
    payload, llrs = transmit(rng, a, e, 6)
    for lsize in (2, 4, 8):
        for early in (False, True):
            result = uci.decode(llrs, a, e, lsize, early_termination=early)
            assert result.found.all()
            assert np.array_equal(result.payload[:, :a], payload)
            assert not result.payload[:, a:].any()
            assert not result.rnti_idx.any()


@pytest.mark.parametrize("a, e, snr_db", [(16, 432, -6.0), (40, 2000, -9.0), (100, 480, 1.0),
                                          (12, 60, 3.0), (19, 215, -2.0)])
def test_noisy_uci_decodes(a, e, snr_db):
    rng = np.random.default_rng(e)
    payload, llrs = transmit(rng, a, e, 200, snr_db)
    sent = uci.encode(payload, e)
    assert ((llrs < 0) != (sent != 0)).any(axis=1).mean() > 0.9  # most words have bit errors
    result = uci.decode(llrs, a, e, 8)
    good = result.found & (result.payload[:, :a] == payload).all(axis=1)
    assert good.mean() >= 0.95


def test_corrupted_crc_is_not_found():
    rng = np.random.default_rng(71)
    for a, e in [(12, 100), (30, 200)]:
        code = uci.code_params(a, e)
        cons = uci.construction(code)
        c = uci.attach_crc(rng.integers(0, 2, (4, a)))
        c[:, -1] ^= 1  # a CRC bit that disagrees with the payload
        x = polar.polar_transform(uci.pc_precode(c, cons))
        bits = uci.rate_match(code, x)[:, uci.channel_order(e)]
        result = uci.decode(np.where(bits != 0, -8, 8), a, e, 8)
        assert not result.found.any()
        assert not result.payload.any()


def test_uci_rows_beside_dci_rows():
    # Rows of one batch keep their own CRC rule, PC map and register
    rng = np.random.default_rng(74)
    dci = polar.construct(40, 216)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    stream = np.where(polar.encode(dci, polar.crc_attach(payload, 0x1234)) != 0, -8, 8)
    dci_chan = receiver.rate_recover(dci, stream)
    code = uci.code_params(16, 432)
    uci_payload, llrs = transmit(rng, 16, 432, 2, snr_db=-6.0)
    uci_chan, _ = uci.recover(llrs, code)
    assert code.size == dci.size == 256
    cons = uci.construction(code)
    frozen = np.stack([dci.frozen.astype(bool), cons.frozen, cons.frozen])
    pc = np.stack([np.zeros(256, dtype=bool), cons.pc, cons.pc])
    coded = np.full((3, 256), -1)
    coded[0, dci.info] = dci.pi
    coded[1:, cons.info] = np.arange(code.k)
    rnti = np.zeros((3, 8), dtype=np.int64)
    rnti[0, 2] = 0x1234
    mixed = decoder.ListDecoder(np.concatenate([dci_chan[None], uci_chan]), frozen, coded,
                                [40, 16, 16], [8, 4, 8], rnti, [0x04, 1, 1],
                                uci_crc=[0, 6, 6], pc=pc).run()
    alone = uci.decode_channels(uci_chan, [code] * 2, [4, 8])
    assert mixed.found[0] and mixed.rnti_idx[0] == 2
    assert np.array_equal(mixed.payload[0, :40], payload)
    for field in ("found", "metric", "payload", "esc_metric"):
        assert np.array_equal(getattr(mixed, field)[1:], getattr(alone, field)), field
    assert alone.found.all() and np.array_equal(alone.payload[:, :16], uci_payload)


# PC RULE BY HAND

def hand_decoder(pc_leaves, lsize=2, fast_nodes=True):
    """N = 32, all LLRs +10, information leaf 16 and PC leaf 21, which share R(2)."""
    frozen = np.ones((1, 32), dtype=bool)
    frozen[0, 16] = False
    pc = np.zeros((1, 32), dtype=bool)
    pc[0, pc_leaves] = True
    coded = np.full((1, 32), -1)
    coded[0, 16] = 0
    channel_llrs = np.full((1, 32), 10)
    return decoder.ListDecoder(channel_llrs, frozen, coded, [1], [lsize], np.zeros((1, 8)),
                               [1], trace=True, fast_nodes=fast_nodes, uci_crc=[6],
                               pc=pc).run()


def step_at(result, leaf):
    trace = result.trace
    for step in range(int(result.steps[0])):
        if trace["leaf"][step, 0] == leaf and trace["level"][step, 0] == 0:
            return {slot: int(trace["pm"][step, 0, slot])
                    for slot in range(8) if trace["live"][step, 0, slot]}
    raise AssertionError(f"no step at leaf {leaf}")


def test_pc_rule_hand_worked():
    # Leaf 16 has LLR 20: path 0 takes u16 = 0 at pm 0, path 1 u16 = 1 at pm 20. Path 1
    # toggles R(17 mod 5) = R(2). At leaf 21 path 0 sees LLR 80 and path 1 sees
    # g(0, 40, 0) = 40, both hard decisions 0. Leaf 21 reads R(22 mod 5) = R(2), so path 0
    # agrees and path 1 pays 40.
    with_pc = hand_decoder([21])
    assert step_at(with_pc, 16) == {0: 0, 1: 20}
    assert step_at(with_pc, 21) == {0: 0, 1: 60}
    assert with_pc.found[0] and with_pc.payload[0, 0] == 0 and with_pc.metric[0] == 0

    # As a frozen leaf it would cost path 1 nothing
    frozen = hand_decoder([], fast_nodes=False)
    assert step_at(frozen, 21) == {0: 0, 1: 20}

    # Leaf 22 reads R(3), which no information bit touched
    other = hand_decoder([22], fast_nodes=False)
    assert step_at(other, 22) == step_at(frozen, 22)


def test_pc_leaf_is_never_in_a_fast_node():
    overridden = 0
    for a, e in [(12, 33), (19, 215), (15, 57), (17, 300), (12, 21), (19, 100)]:
        cons = uci.construction(uci.code_params(a, e))
        llrs = np.zeros((1, cons.frozen.size))
        list_decoder = decoder.ListDecoder(
            llrs, cons.frozen[None, :], np.zeros((1, cons.frozen.size), dtype=np.int64), [a],
            [8], np.zeros((1, 8)), [1], uci_crc=[6], pc=cons.pc[None, :])
        for level, classes in list_decoder.classes.items():
            holds = cons.pc.reshape(-1, 1 << level).any(axis=1)
            assert (classes[0, holds] == fastnode.SPLIT).all()
            plain = fastnode.node_classes(cons.frozen, level)
            overridden += int((plain[holds] != fastnode.SPLIT).sum())
    assert overridden > 0  # the frozen map alone would have classified some of them


# AGAINST THE SCALAR REFERENCE

def scalar_case(rng, a, e, kind):
    code = uci.code_params(a, e)
    cons = uci.construction(code)
    if kind == "noise":
        llrs = rng.integers(-31, 32, (1, e))
    elif kind == "zero":
        llrs = np.zeros((1, e), dtype=np.int64)
    else:
        snr = 10 * np.log10(2.0 * code.k / e) + float(rng.uniform(-2.5, 1.5))
        _, llrs = transmit(rng, a, e, 1, snr)
    chan, _ = uci.recover(llrs, code)
    return code, cons, chan[0]


def scalar_uci_cases(count, seed, sizes):
    rng = np.random.default_rng(seed)
    cases = []
    while len(cases) < count:
        a = int(rng.choice([12, 15, 19, 20, 25, 40, 60]))
        e = int(rng.integers(a + 10, 8 * (a + 11)))
        code = uci.code_params(a, e)
        if code.invalid or code.n_log2 not in sizes:
            continue
        kind = str(rng.choice(["awgn", "awgn", "awgn", "noise", "zero"]))
        code, cons, chan = scalar_case(rng, a, e, kind)
        cases.append((code, cons, chan, int(rng.choice([2, 4, 8])), bool(rng.integers(0, 2))))
    return cases


def compare_uci_with_scalar(cases):
    size = cases[0][0].size
    assert all(case[0].size == size for case in cases)
    batch = uci.decode_channels(np.stack([case[2] for case in cases]), [case[0] for case in cases],
                                [case[3] for case in cases], [case[4] for case in cases],
                                trace=True)
    found = fast_before_pc = 0
    for column, (code, cons, chan, lsize, et) in enumerate(cases):
        view = SimpleNamespace(frozen=cons.frozen, a=code.a, info=cons.info,
                               pi=np.arange(code.k))
        scalar = decode_scalar(chan, view, lsize, [0] * 8, 1, et=et, uci_width=code.crc_width,
                               pc=np.flatnonzero(cons.pc))
        steps = batched_steps(batch, column)
        assert len(steps) == len(scalar["trace"]), column
        for step, (seen, expected) in enumerate(zip(steps, scalar["trace"])):
            assert seen == expected, (column, step)
        assert bool(batch.found[column]) == scalar["found"]
        assert int(batch.metric[column]) == scalar["metric"]
        assert list(batch.payload[column]) == scalar["payload"]
        assert int(batch.rnti_idx[column]) == 0
        found += scalar["found"]
        last_pc = np.flatnonzero(cons.pc).max(initial=-1)
        fast_before_pc += any(step["size"] > 1 and step["kind"] == "fork"
                              and step["leaf"] < last_pc for step in steps)
    return found, fast_before_pc


def test_batched_uci_matches_scalar():
    found = fast_before_pc = total = 0
    cases = scalar_uci_cases(60, 72, [5, 6, 7])
    for n_log2 in (5, 6, 7):
        group = [case for case in cases if case[0].n_log2 == n_log2]
        if group:
            result = compare_uci_with_scalar(group)
            found += result[0]
            fast_before_pc += result[1]
            total += len(group)
    assert total == 60
    assert 0 < found < total
    assert fast_before_pc > 0  # information bits of a fast node reach a later PC leaf


def test_batched_uci_matches_scalar_large():
    cases = scalar_uci_cases(40, 73, [8, 9])
    for n_log2 in (8, 9):
        group = [case for case in cases if case[0].n_log2 == n_log2]
        if group:
            compare_uci_with_scalar(group)
