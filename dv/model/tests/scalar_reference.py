from atl_model import polar, tables


def f_scalar(a, b):
    magnitude = min(abs(a), abs(b))
    return -magnitude if (a < 0) != (b < 0) else magnitude


def g_scalar(a, b, u):
    return max(-127, min(127, b - a if u else b + a))


def leaf_llr(alpha, leaf, decided):
    """LLR of one leaf recomputed from the channel and the path's earlier bits."""
    if len(alpha) == 1:
        return alpha[0]
    half = len(alpha) // 2
    left, right = alpha[:half], alpha[half:]
    if leaf < half:
        return leaf_llr([f_scalar(a, b) for a, b in zip(left, right)], leaf, decided[:half])
    beta = polar.polar_transform(decided[:half])
    child = [g_scalar(a, b, int(u)) for a, b, u in zip(left, right, beta)]
    return leaf_llr(child, leaf - half, decided[half:])


def decode_scalar(chan, code, lsize, rntis, rnti_mask):
    """One codeword, one path at a time, following the decoding rules literally."""
    size = code.size
    remainders = tables.monomial_remainders()
    start = 0
    for exponent in range(code.a + 24, code.a + 48):
        start ^= int(remainders[exponent])
    coded = {int(position): int(code.pi[j]) for j, position in enumerate(code.info)}
    paths = {0: dict(u=[], pm=0, rem=start, flag=True, mask=rnti_mask, payload=[0] * 140)}
    offset = 0
    trace = []
    esc = None
    for leaf in range(size):
        llrs = {slot: leaf_llr(list(chan), leaf, path["u"]) for slot, path in paths.items()}
        if code.frozen[leaf]:
            penalties = {slot: (-lam if lam < 0 else 0) for slot, lam in llrs.items()}
            dmin = min(penalties.values())
            for slot, path in paths.items():
                path["pm"] = min(path["pm"] + penalties[slot] - dmin, 4095)
                path["u"] = path["u"] + [0]
            offset = min(offset + dmin, 65535)
            parents = {slot: slot for slot in paths}
        else:
            children = []
            for slot, path in paths.items():
                lam = llrs[slot]
                hard = 1 if lam < 0 else 0
                children.append((path["pm"], slot, 0, hard))
                children.append((min(path["pm"] + abs(lam), 4095), slot, 1, 1 - hard))
            children.sort(key=lambda child: (child[0], child[1], child[2]))
            chosen = children[:lsize]
            by_parent = {}
            for child in chosen:
                by_parent.setdefault(child[1], []).append(child)
            new_paths = {}
            parents = {}
            for parent_slot, kids in by_parent.items():
                kid = min(kids, key=lambda child: child[2])
                new_paths[parent_slot] = (parent_slot, kid)
            free = [slot for slot in range(8) if slot not in by_parent]
            for parent_slot in sorted(by_parent):
                kids = by_parent[parent_slot]
                if len(kids) == 2:
                    new_paths[free.pop(0)] = (parent_slot, kids[1])
            smallest = min(kid[0] for _, kid in new_paths.values())
            offset = min(offset + smallest, 65535)
            rebuilt = {}
            for slot, (parent_slot, kid) in new_paths.items():
                source = paths[parent_slot]
                path = dict(source, u=source["u"] + [kid[3]], payload=list(source["payload"]))
                path["pm"] = kid[0] - smallest
                rebuilt[slot] = path
                parents[slot] = parent_slot
            paths = rebuilt

            # CRC state of the new bit
            index = coded[leaf]
            for path in paths.values():
                bit = path["u"][-1]
                if index < code.a:
                    path["payload"][index] = bit
                    if bit:
                        path["rem"] ^= int(remainders[code.a + 23 - index])
                else:
                    r = index - code.a
                    expected = (path["rem"] >> (23 - r)) & 1
                    if r < 8:
                        path["flag"] = path["flag"] and bit == expected
                    else:
                        for k in range(8):
                            rnti_bit = (rntis[k] >> (23 - r)) & 1
                            if bit != expected ^ rnti_bit:
                                path["mask"] &= ~(1 << k)
            if index >= code.a and esc is None:
                if not any(path["flag"] and path["mask"] for path in paths.values()):
                    esc = (leaf, min(min(offset + p["pm"], 65535) for p in paths.values()))
        trace.append(
            dict(
                live=sorted(paths),
                parent={slot: parents[slot] for slot in paths},
                bits={slot: paths[slot]["u"][-1] for slot in paths},
                pm={slot: paths[slot]["pm"] for slot in paths},
                offset=offset,
            )
        )
    passing = [(path["pm"], slot) for slot, path in paths.items() if path["flag"] and path["mask"]]
    if passing:
        pm, slot = min(passing)
        mask = paths[slot]["mask"]
        rnti_idx = (mask & -mask).bit_length() - 1
        return dict(found=True, rnti_idx=rnti_idx, payload=paths[slot]["payload"],
                    metric=min(offset + pm, 65535), esc=esc, trace=trace)
    return dict(found=False, rnti_idx=0, payload=[0] * 140, metric=esc[1], esc=esc, trace=trace)
