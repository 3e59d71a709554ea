import numpy as np
import pytest

from atl_model import fastnode, polar


def class_of(frozen):
    """Node class straight from the pattern table."""
    frozen = [bool(value) for value in frozen]
    size = len(frozen)
    if all(frozen):
        return fastnode.RATE0
    if not any(frozen):
        return fastnode.RATE1
    if all(frozen[:-1]) and not frozen[-1]:
        return fastnode.REP
    if size >= 4 and frozen[0] and not any(frozen[1:]):
        return fastnode.SPC
    return fastnode.SPLIT


def packed_word(frozen_group):
    """node_word_t built field by field: stage4 in bits 44:42, stage1[0] in bits 2:0."""
    word = 0
    position = 45
    for level in (4, 3, 2, 1):
        span = 1 << level
        for entry in reversed(range(16 // span)):
            position -= 3
            word |= class_of(frozen_group[entry * span : (entry + 1) * span]) << position
    assert position == 0
    return word


def test_single_group_layout():
    # Leaves 0-3 repetition, 4-7 parity check, 8-15 rate-1
    frozen = np.array([1, 1, 1, 0, 1, 0, 0, 0] + [0] * 8 + [1] * 16, dtype=np.uint8)
    word = int(fastnode.node_words(frozen)[0])
    assert word & 7 == fastnode.RATE0
    assert (word >> 3) & 7 == fastnode.REP
    assert (word >> 6) & 7 == fastnode.REP  # leaves 4-5 are frozen then information
    assert (word >> 9) & 7 == fastnode.RATE1
    assert (word >> 24) & 7 == fastnode.REP  # leaves 0-3
    assert (word >> 27) & 7 == fastnode.SPC  # leaves 4-7
    assert (word >> 39) & 7 == fastnode.RATE1  # stage3[1], leaves 8-15
    assert (word >> 36) & 7 == fastnode.SPLIT
    assert word >> 42 == fastnode.SPLIT
    assert int(fastnode.node_words(frozen)[1]) == int("001" * 15, 2)


@pytest.mark.parametrize("n_log2", [5, 6, 7, 8, 9])
def test_random_maps(n_log2):
    rng = np.random.default_rng(60 + n_log2)
    size = 1 << n_log2
    for _ in range(200):
        density = rng.uniform(0.0, 1.0)
        frozen = (rng.random(size) < density).astype(np.uint8)
        if rng.random() < 0.5:
            # Plant whole classified blocks so every class and size shows up
            for _ in range(8):
                level = int(rng.integers(1, 5))
                span = 1 << level
                start = int(rng.integers(0, size // span)) * span
                pattern = int(rng.integers(0, 4))
                block = [np.ones(span), np.zeros(span),
                         np.r_[np.ones(span - 1), 0], np.r_[1, np.zeros(span - 1)]][pattern]
                frozen[start : start + span] = block
        words = fastnode.node_words(frozen)
        assert words.shape == (size // 16,)
        for group in range(size // 16):
            assert int(words[group]) == packed_word(frozen[16 * group : 16 * group + 16])


def test_every_class_in_standard_codes():
    seen = set()
    for a, e in ((12, 108), (40, 432), (100, 864), (140, 1728), (64, 216)):
        code = polar.construct(a, e)
        for word in fastnode.node_words(code.frozen):
            for level, classes in fastnode.unpack_word(word).items():
                seen.update((level, value) for value in classes)
    for level in range(1, 5):
        for value in (fastnode.RATE0, fastnode.RATE1, fastnode.REP):
            assert (level, value) in seen
    assert (2, fastnode.SPC) in seen and (3, fastnode.SPC) in seen


def test_bad_sizes():
    for size in (16, 48, 1024):
        with pytest.raises(ValueError):
            fastnode.node_words(np.ones(size))
