import numpy as np

SPLIT = 0
RATE0 = 1
RATE1 = 2
REP = 3
SPC = 4
CLASS_NAMES = {SPLIT: "split", RATE0: "rate-0", RATE1: "rate-1", REP: "repetition", SPC: "spc"}

NODE_MAX_LOG2 = 4
NODE_MAX = 1 << NODE_MAX_LOG2
CODE_BITS = 3
GROUP_FIELDS = 15  # eight, four, two and one node per group of sixteen leaves


def classify(frozen):
    """Node class of every aligned block of the last axis, one code per block."""
    frozen = np.asarray(frozen, dtype=bool)
    size = frozen.shape[-1]
    rate0 = frozen.all(axis=-1)
    rate1 = ~frozen.any(axis=-1)
    head = frozen[..., :-1].all(axis=-1)
    rep = head & ~frozen[..., -1]
    spc = frozen[..., 0] & ~frozen[..., 1:].any(axis=-1)
    codes = np.full(frozen.shape[:-1], SPLIT, dtype=np.int64)
    if size < 2:
        return codes
    codes[rate0] = RATE0
    codes[rate1] = RATE1
    codes[rep] = REP
    if size >= 4:
        codes[spc & ~rep] = SPC
    return codes


def node_classes(frozen, level):
    """Class of every node with 2^level leaves, over the last axis of the frozen maps."""
    frozen = np.asarray(frozen, dtype=bool)
    blocks = frozen.reshape(frozen.shape[:-1] + (-1, 1 << level))
    return classify(blocks)


def node_words(frozen):
    """Packed node_word_t of every group of sixteen leaves, group 0 first."""
    frozen = np.asarray(frozen, dtype=bool)
    size = frozen.size
    if size < 32 or size > 512 or size & (size - 1):
        raise ValueError(f"frozen map of {size} bits")
    groups = size // NODE_MAX
    words = np.zeros(groups, dtype=np.int64)
    shift = 0
    for level in range(1, NODE_MAX_LOG2 + 1):
        classes = node_classes(frozen, level).reshape(groups, NODE_MAX >> level)
        for entry in range(NODE_MAX >> level):
            words |= classes[:, entry] << shift
            shift += CODE_BITS
    return words


def unpack_word(word):
    """Classes of one node word as {level: [entry 0, entry 1, ...]}."""
    word = int(word)
    fields = {}
    shift = 0
    for level in range(1, NODE_MAX_LOG2 + 1):
        fields[level] = []
        for _ in range(NODE_MAX >> level):
            fields[level].append((word >> shift) & ((1 << CODE_BITS) - 1))
            shift += CODE_BITS
    return fields
