import numpy as np
import pytest

from atl_model import coreset, slot, vectors

# Geometry rules of the Descriptors section, one breach or its passing neighbour per row:
# (interleaved, duration, bundle, R, CCE count, valid)
GEOMETRIES = [
    (False, 0, 6, 2, 24, False),
    (False, 1, 6, 2, 24, True),
    (False, 3, 6, 2, 24, True),
    (False, 4, 6, 2, 24, False),
    (False, 7, 6, 2, 24, False),
    (True, 0, 6, 2, 24, False),
    (True, 1, 6, 2, 24, True),
    (True, 4, 6, 2, 24, False),
    (True, 1, 3, 2, 24, False),
    (True, 1, 2, 2, 24, True),
    (True, 2, 3, 3, 24, False),
    (True, 2, 2, 3, 24, True),
    (True, 3, 2, 2, 24, False),
    (True, 3, 3, 2, 24, True),
    (True, 2, 6, 6, 24, True),
    (True, 1, 0, 2, 24, False),
    (True, 1, 4, 2, 24, False),
    (True, 2, 7, 6, 24, False),
    (True, 1, 2, 0, 24, False),
    (True, 1, 6, 1, 24, False),
    (True, 1, 2, 4, 24, False),
    (True, 3, 3, 7, 24, False),
    (True, 3, 3, 6, 24, True),
    (False, 1, 3, 2, 24, True),
    (False, 2, 0, 0, 24, True),
    (False, 3, 2, 5, 24, True),
    (True, 1, 6, 6, 35, False),
    (True, 1, 6, 6, 36, True),
    (True, 1, 6, 2, 0, False),
]


@pytest.mark.parametrize("interleaved, duration, bundle, r, count, valid", GEOMETRIES)
def test_geometry_rules(interleaved, duration, bundle, r, count, valid):
    geometry = coreset.Coreset(0, count, duration, bundle, interleaved, r, 0)
    assert geometry.valid_geometry() == valid


# The CCE count must be a multiple of the duration, interleaved or not. The interleaved rows
# pass the interleaver rules (B, R and 6 x CCE count a multiple of B x R), so only the
# duration rule decides them: (interleaved, duration, bundle, R, CCE count, valid)
MULTIPLE_OF_DURATION = [
    (False, 2, 6, 2, 8, True),
    (False, 2, 6, 2, 9, False),
    (False, 3, 6, 2, 8, False),
    (False, 3, 6, 2, 9, True),
    (False, 3, 6, 2, 1, False),
    (False, 1, 6, 2, 7, True),
    (True, 2, 2, 3, 7, False),
    (True, 2, 2, 3, 8, True),
    (True, 2, 2, 3, 9, False),
    (True, 2, 2, 2, 10, True),
    (True, 3, 3, 2, 8, False),
    (True, 3, 3, 2, 9, True),
    (True, 3, 6, 2, 10, False),
    (True, 3, 6, 2, 12, True),
    (True, 2, 6, 6, 6, True),
    (True, 3, 6, 3, 3, True),
    (True, 3, 3, 6, 3, True),
    (True, 1, 2, 3, 1, True),
]


@pytest.mark.parametrize("interleaved, duration, bundle, r, count, valid", MULTIPLE_OF_DURATION)
def test_cce_count_multiple_of_duration(interleaved, duration, bundle, r, count, valid):
    if interleaved:
        # The row passes the interleaver rules, so the duration rule alone decides it
        assert r in (2, 3, 6) and bundle in ((2, 6) if duration == 1 else (duration, 6))
        assert 6 * count % (bundle * r) == 0
    assert valid == (count % duration == 0)
    geometry = coreset.Coreset(0, count, duration, bundle, interleaved, r, 0)
    assert geometry.valid_geometry() == valid


# The shift index, NS_CORESET_SHIFT[8:0], is above 274 only on an interleaved CORESET's
# breach; a non-interleaved CORESET ignores it: (interleaved, duration, bundle, R, shift, valid)
SHIFTS = [
    (True, 1, 6, 2, 0, True),
    (True, 1, 6, 2, 274, True),
    (True, 1, 6, 2, 275, False),
    (True, 1, 6, 2, 511, False),
    (True, 2, 2, 3, 274, True),
    (True, 2, 2, 3, 275, False),
    (True, 3, 3, 6, 274, True),
    (True, 3, 3, 6, 276, False),
    (False, 1, 6, 2, 274, True),
    (False, 1, 6, 2, 275, True),
    (False, 1, 6, 2, 511, True),
    (False, 3, 6, 2, 511, True),
]


@pytest.mark.parametrize("interleaved, duration, bundle, r, shift, valid", SHIFTS)
def test_shift_index(interleaved, duration, bundle, r, shift, valid):
    geometry = coreset.Coreset(0, 24, duration, bundle, interleaved, r, shift)
    assert geometry.valid_geometry() == valid


def test_new_rules_with_other_breaches():
    # Both new rules at once, and each beside a breach of an older rule
    assert not coreset.Coreset(0, 8, 3, 3, True, 2, 275).valid_geometry()
    assert not coreset.Coreset(0, 35, 1, 6, True, 6, 275).valid_geometry()
    assert not coreset.Coreset(120, 9, 3, 6, False, 2, 0).valid_geometry()
    assert coreset.Coreset(119, 9, 3, 6, False, 2, 511).valid_geometry()
    # A shift above 274 on a non-interleaved CORESET does not rescue a bad count
    assert not coreset.Coreset(0, 8, 3, 6, False, 2, 511).valid_geometry()


def test_store_range():
    assert coreset.Coreset(104, 24, 1, 6, False, 2, 0).valid_geometry()
    assert not coreset.Coreset(105, 24, 1, 6, False, 2, 0).valid_geometry()


def test_register_holds_every_field():
    geometry = coreset.Coreset(5, 24, 3, 3, True, 6, 100)
    value = geometry.geom_register()
    assert value & 0x7F == 5 and value >> 8 & 0xFF == 24 and value >> 16 & 0x3 == 3
    assert value >> 20 & 0x7 == 3 and value >> 24 & 1 == 1 and value >> 28 & 0x7 == 6
    # A duration of 4 would reach the block as 0, so the model refuses to write it
    with pytest.raises(ValueError):
        coreset.Coreset(0, 24, 4, 6, False, 2, 0).geom_register()
    with pytest.raises(ValueError):
        coreset.Coreset(0, 24, 1, 8, True, 2, 0).geom_register()


def test_bad_geometry_invalidates_only_its_entries():
    config = slot.SlotConfig()
    config.coresets = [coreset.Coreset(0, 24, 1, 6, False, 2, 0),
                       coreset.Coreset(24, 24, 1, 3, True, 2, 0),
                       coreset.Coreset(48, 24, 0, 6, False, 2, 0),
                       coreset.Coreset(72, 24, 3, 3, True, 2, 0)]
    store = slot.LlrStore()
    for cce in range(96):
        store.write(config.half, cce, np.zeros(coreset.LLRS_PER_CCE, dtype=np.int64))
    statuses = [slot.entry_status(config, slot.Descriptor(index, 8, 3, 40, 1, 0x01), store)
                for index in range(4)]
    assert statuses == [None, slot.INVALID, slot.INVALID, None]


def test_random_geometry_is_valid():
    rng = np.random.default_rng(5)
    for _ in range(300):
        assert vectors.random_geometry(rng, 1, max_cces=48).valid_geometry()


def test_new_geometry_rules_invalidate_only_their_entries():
    config = slot.SlotConfig()
    config.coresets = [coreset.Coreset(0, 24, 1, 2, True, 2, 274),
                       coreset.Coreset(24, 24, 1, 2, True, 2, 275),
                       coreset.Coreset(48, 8, 3, 3, True, 2, 0),
                       coreset.Coreset(56, 8, 3, 6, False, 2, 511)]
    store = slot.LlrStore()
    for cce in range(64):
        store.write(config.half, cce, np.zeros(coreset.LLRS_PER_CCE, dtype=np.int64))
    statuses = [slot.entry_status(config, slot.Descriptor(index, 0, 2, 40, 1, 0x01), store)
                for index in range(4)]
    assert statuses == [None, slot.INVALID, slot.INVALID, slot.INVALID]
    config.coresets[1] = coreset.Coreset(24, 24, 1, 2, False, 2, 275)
    config.coresets[2] = coreset.Coreset(48, 9, 3, 3, True, 2, 0)
    config.coresets[3] = coreset.Coreset(57, 9, 3, 6, False, 2, 511)
    statuses = [slot.entry_status(config, slot.Descriptor(index, 0, 2, 40, 1, 0x01), store)
                for index in range(4)]
    assert statuses == [None, None, None, None]
