import numpy as np
import pytest
from scalar_reference import decode_scalar

from atl_model import channel, decoder, fastnode, polar, receiver, vectors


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


SCALAR_MODES = ["random", "random", "saturated", "zero", "kmin", "kmax", "chan127", "chanzero"]
SIZES = {1: "rate0", 2: "rate1", 3: "rep", 4: "spc"}


def batched_steps(result, column):
    """Trace of one codeword in the scalar reference's form."""
    trace = result.trace
    steps = []
    for step in range(int(result.steps[column])):
        live = [slot for slot in range(8) if trace["live"][step, column, slot]]
        steps.append(dict(
            kind="fork" if trace["kind"][step, column] else "metric",
            leaf=int(trace["leaf"][step, column]),
            size=1 << int(trace["level"][step, column]),
            live=live,
            parent={slot: int(trace["parent"][step, column, slot]) for slot in live},
            bits={slot: int(trace["bits"][step, column, slot]) for slot in live},
            pm={slot: int(trace["pm"][step, column, slot]) for slot in live},
            offset=int(trace["offset"][step, column]),
            passing=bool(trace["passing"][step, column]),
        ))
    return steps


def scalar_cases(count, seed, sizes, planted_share=0.5):
    rng = np.random.default_rng(seed)
    cases = []
    for _ in range(count):
        mode = str(rng.choice(SCALAR_MODES))
        n_log2 = int(rng.choice(sizes))
        planted = bool(rng.random() < planted_share)
        code, chan, rntis, mask = vectors.core_case(rng, n_log2, mode, planted=planted)
        cases.append((code, chan, rntis, mask, int(rng.choice([2, 4, 8])),
                      bool(rng.integers(0, 2))))
    return cases


def compare_with_scalar(cases, fast=True):
    """Every step of the batched decoder against the scalar one; returns the nodes taken."""
    batch = decoder.decode(
        np.stack([case[1] for case in cases]),
        [case[0] for case in cases], [case[4] for case in cases], [case[2] for case in cases],
        [case[3] for case in cases], trace=True, early_termination=[case[5] for case in cases],
        fast_nodes=fast,
    )
    taken = set()
    for column, (code, chan, rntis, mask, lsize, et) in enumerate(cases):
        scalar = decode_scalar(chan, code, lsize, rntis, mask, et=et, fast=fast)
        steps = batched_steps(batch, column)
        assert len(steps) == len(scalar["trace"])
        for step, (seen, expected) in enumerate(zip(steps, scalar["trace"])):
            assert seen == expected, (column, step)
        assert bool(batch.found[column]) == scalar["found"]
        assert int(batch.metric[column]) == scalar["metric"]
        assert int(batch.rnti_idx[column]) == scalar["rnti_idx"]
        assert list(batch.payload[column]) == scalar["payload"]
        assert bool(batch.esc_valid[column]) == (scalar["esc"] is not None)
        if scalar["esc"] is not None:
            assert int(batch.esc_metric[column]) == scalar["esc"][2]
            assert int(batch.stop_step[column]) == scalar["esc"][1]
            assert int(batch.stop_leaf[column]) == scalar["esc"][0]
        if et and scalar["esc"] is not None:
            assert int(batch.steps[column]) == scalar["esc"][1] + 1
        for step in steps:
            taken.add((step["size"], step["kind"]))
        trace = batch.trace
        for step in range(int(batch.steps[column])):
            level = int(trace["level"][step, column])
            leaf = int(trace["leaf"][step, column])
            if level:
                kind = fastnode.classify(code.frozen[leaf : leaf + (1 << level)])
                taken.add((1 << level, SIZES[int(kind)]))
    return taken


def decode_cases(cases, **options):
    sizes = {case[0].size for case in cases}
    taken = set()
    for size in sizes:
        group = [case for case in cases if case[0].size == size]
        taken |= compare_with_scalar(group, **options)
    return taken


def expected_nodes():
    nodes = {(size, kind) for size in (2, 4, 8, 16) for kind in ("rate0", "rate1", "rep")}
    return nodes | {(size, "spc") for size in (4, 8, 16)}


def test_batched_matches_scalar_small():
    cases = scalar_cases(48, 23, [5, 6, 7], planted_share=0.6)
    taken = decode_cases(cases)
    assert expected_nodes() <= taken, expected_nodes() - taken


def test_batched_matches_scalar_corners():
    # Every list size with early termination on and off, smallest and largest K,
    # saturated and all-zero channel LLRs, on standard and planted codes
    rng = np.random.default_rng(28)
    cases = []
    for n_log2 in (5, 6, 8):
        for mode in ("kmin", "kmax", "chan127", "chanzero", "saturated", "zero"):
            for lsize in (2, 4, 8):
                et = bool(rng.integers(0, 2))
                planted = n_log2 == 5 or bool(rng.integers(0, 2))
                code, chan, rntis, mask = vectors.core_case(rng, n_log2, mode, planted=planted)
                cases.append((code, chan, rntis, mask, lsize, et))
                cases.append((code, chan, rntis, mask, lsize, not et))
    decode_cases(cases)


def test_leaf_decoder_matches_scalar():
    cases = scalar_cases(16, 29, [6, 7], planted_share=0.3)
    decode_cases(cases, fast=False)


@pytest.mark.slow
def test_batched_matches_scalar_large():
    cases = scalar_cases(120, 24, [7, 8, 9], planted_share=0.5)
    taken = decode_cases(cases)
    assert expected_nodes() <= taken, expected_nodes() - taken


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

    # No path passes again once a check has failed every live path, and an early stop
    # ends the decode right after that check
    early = decoder.decode(*arguments, trace=True, early_termination=True)
    assert np.array_equal(full.esc_valid, ~full.found)
    assert np.array_equal(early.steps, np.where(full.esc_valid, full.stop_step + 1, full.steps))
    for index in np.flatnonzero(full.esc_valid):
        stop = int(full.stop_step[index])
        assert not full.trace["passing"][stop : full.steps[index], index].any()
        for name in ("live", "parent", "bits", "pm", "offset", "kind", "leaf"):
            assert np.array_equal(early.trace[name][: stop + 1, index],
                                  full.trace[name][: stop + 1, index]), name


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
