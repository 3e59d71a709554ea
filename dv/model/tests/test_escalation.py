import numpy as np

from atl_model import accuracy, decoder, energy, polar, slot, tables


def test_other_rnti_never_escalates():
    rng = np.random.default_rng(41)
    code = polar.construct(40, 432)
    _, rntis, fixed, _ = accuracy.transmit_batch(code, 200, 0.0, rng)
    table = np.zeros((200, decoder.SLOTS), dtype=np.int64)
    table[:, 0] = rntis ^ 0x5A5A
    result = decoder.decode(fixed, [code] * 200, [2] * 200, table, [1] * 200)
    assert not result.found.any()
    assert result.esc_valid.all()
    assert (result.esc_flag == (result.esc_metric == tables.METRIC_MAX)).all()
    assert result.esc_flag.mean() > 0.9


def test_escalation_metric_is_growth_since_last_passed_check():
    rng = np.random.default_rng(42)
    codes, chans, rntis, masks = energy.noise_batch(rng, 300)
    result = energy.decode_batch(chans, codes, 2, rntis, masks, False)
    assert result.esc_valid.sum() > 250
    failed = result.esc_valid & ~result.esc_flag
    growth = result.esc_metric[failed]
    assert (growth >= 0).all()
    assert (growth <= result.esc_best[failed]).all()
    assert (growth < result.esc_best[failed]).any()
    assert (growth == result.esc_best[failed]).any()


def test_saturated_candidates_agree_with_and_without_early_termination():
    rng = np.random.default_rng(43)
    codes, chans, rntis, masks = energy.saturated_batch(rng, 40)
    full = energy.decode_batch(chans, codes, 2, rntis, masks, False)
    early = energy.decode_batch(chans, codes, 2, rntis, masks, True)
    for field in ("found", "metric", "esc_valid", "esc_metric", "esc_flag", "esc_best"):
        assert np.array_equal(getattr(full, field), getattr(early, field)), field
    assert (full.esc_best < tables.METRIC_MAX).all()


def test_record_escalates_only_below_threshold():
    rng = np.random.default_rng(44)
    code = polar.construct(40, 432)
    _, low_rntis, low, _ = accuracy.transmit_batch(code, 1, -8.0, rng)
    _, high_rntis, high, _ = accuracy.transmit_batch(code, 1, 2.0, rng)
    fixed = np.concatenate([low, high])
    table = np.zeros((2, decoder.SLOTS), dtype=np.int64)
    table[:, 0] = [low_rntis[0], high_rntis[0] ^ 0x00FF]
    result = decoder.decode(fixed, [code] * 2, [2] * 2, table, [1] * 2)
    assert not result.found.any()
    assert result.esc_metric[0] < tables.METRIC_MAX
    assert result.esc_metric[1] == tables.METRIC_MAX
    for column in range(2):
        value = int(result.esc_metric[column])
        job = slot.Job([0], 0, 2, 40, 0, 1, 2, True, code, fixed[column])
        config = slot.SlotConfig()
        config.esc = 1
        config.table_count = 1
        config.rnti = [int(table[column, 0])] + [1] * 7
        descriptors = [slot.Descriptor(0, 0, 2, 40, 0, 1, 0)]
        outcome = dict(found=False, rnti_idx=0, payload=np.zeros(140, np.uint8), metric=value)
        for threshold in (0, value, min(value + 1, 0xFFFF), 0xFFFF):
            config.esc_threshold = [0xFFFF - threshold] * slot.AL_COUNT
            config.esc_threshold[job.al] = threshold
            results = {(id(job), 2): outcome, (id(job), 8): outcome}
            records = slot.finish_slot(config, descriptors, {}, [job], results)
            assert records[0].escalated == int(value < threshold)


def test_budget_stop_in_second_decode():
    code = polar.construct(40, 432)
    job = slot.Job([0, 1], 0, 2, 40, 0, 3, 2, True, code, None)
    config = slot.SlotConfig()
    config.esc = 1
    config.esc_threshold = [10] * slot.AL_COUNT
    config.table_count = 2
    descriptors = [slot.Descriptor(0, 0, 2, 40, 0, 1, 0), slot.Descriptor(0, 0, 2, 40, 0, 2, 1)]
    failed = dict(found=False, rnti_idx=0, payload=np.zeros(140, np.uint8), metric=9)
    results = {(id(job), 2): failed, (id(job), 8): failed}
    for stop, lsize, escalated in ((1, 1, 0), (2, 3, 1)):
        records = slot.finish_slot(config, descriptors, {}, [job], results, (0, stop))
        for entry in (0, 1):
            record = records[entry]
            assert (record.status, record.lsize, record.escalated) == (slot.BUDGET, lsize,
                                                                      escalated)
            assert record.metric == 0 and record.payload is None and record.rnti == 0
    config.esc_threshold = [9] * slot.AL_COUNT
    try:
        slot.finish_slot(config, descriptors, {}, [job], results, (0, 2))
    except ValueError:
        pass
    else:
        raise AssertionError("a job below no threshold was stopped in a second decode")


def test_job_starting_at_l4_uses_its_own_threshold():
    code = polar.construct(40, 432)
    config = slot.SlotConfig()
    config.esc = 1
    config.table_count = 1
    descriptors = [slot.Descriptor(0, 0, 2, 40, 0, 1, 0)]
    failed = dict(found=False, rnti_idx=0, payload=np.zeros(140, np.uint8), metric=50)
    for lsize, own, other in ((2, "esc_threshold", "esc_threshold_l4"),
                              (4, "esc_threshold_l4", "esc_threshold")):
        job = slot.Job([0], 0, 2, 40, 0, 1, lsize, True, code, None)
        results = {(id(job), lsize): failed, (id(job), 8): failed}
        for own_value, other_value, escalated in ((51, 50, 1), (50, 51, 0)):
            setattr(config, own, [0xFFFF - own_value] * slot.AL_COUNT)
            getattr(config, own)[2] = own_value
            setattr(config, other, [other_value] * slot.AL_COUNT)
            records = slot.finish_slot(config, descriptors, {}, [job], results)
            assert records[0].escalated == escalated
