import argparse
import sys
from dataclasses import dataclass, field

import numpy as np

from . import bch, channel, coreset, decoder, fastnode, polar, receiver, slot, stimulus, tables, uci

LSIZES = (2, 4, 8)
CORE_MODES = ("random", "saturated", "zero", "sat4095", "kmin", "kmax", "chan127", "chanzero",
              "planted", "pairs")


def payload_hex(bits):
    value = 0
    for index in np.flatnonzero(np.asarray(bits)):
        value |= 1 << int(index)
    return f"{value:035x}"


# CORE VECTORS

def high_metric_cases(rng, count, lsize, generations=30, population=64):
    """Channel LLRs that push relative metrics as high as a short evolutionary search gets.

    The first information leaf of this code ends the left half, so the two paths after it
    see the right half as b + a and b - a. The search keeps b + a at +127, which leaves the
    hard-decision path clean, and evolves w = b - a for the other path. It reaches about
    3,000, because LLR saturation bounds what a frozen run can charge.
    """
    code = polar.construct(12, 864)
    half = code.size // 2
    lsizes = np.full(population, lsize)
    rntis = [stimulus.random_rntis(rng) for _ in range(population)]
    masks = rng.integers(1, 256, population)
    elite_count = population // 4

    def channels_of(words):
        right = np.clip(np.ceil((127 + words) / 2), 0, 127)
        left = np.clip(right - words, 0, 127)
        return np.concatenate([left, right], axis=1).astype(np.int64)

    words = rng.integers(-127, 128, (population, half))
    for generation in range(generations + 1):
        channels = channels_of(words)
        result = decoder.decode(channels, [code] * population, lsizes, rntis, masks, trace=True)
        score = result.trace["pm"].max(axis=(0, 2))
        order = np.argsort(-score, kind="stable")
        if generation == generations:
            break
        elite = words[order[:elite_count]]
        words = elite[rng.integers(0, elite_count, population)]
        mutate = rng.random(words.shape) < 0.02
        words[mutate] = rng.integers(-127, 128, int(mutate.sum()))
        words[:elite_count] = elite
    print(f"high-metric search reached pm {int(score.max())}")
    return [(code, channels[order[index % population]], rntis[order[index % population]],
             int(masks[order[index % population]])) for index in range(count)]


def core_case(rng, n_log2, mode, planted=False, code=None):
    """One codeword for the core testbench: code, channel LLRs and RNTI table.

    Planted codes have random node structure outside the 3GPP construction, and N = 32 has
    only planted codes. The chan127 and chanzero modes set the channel LLRs directly.
    """
    size_choice = {"kmin": "min", "kmax": "max"}.get(mode)
    if code is not None:
        pass
    elif planted or n_log2 == 5:
        code = stimulus.planted_code(rng, n_log2, a=size_choice)
    else:
        code = stimulus.pick_code(rng, n_log2, a=size_choice)
    rntis = stimulus.random_rntis(rng)
    mask = int(rng.integers(1, 256))
    choice = rng.random()
    if choice < 0.7:
        rnti = rntis[int(rng.choice(np.flatnonzero([(mask >> k) & 1 for k in range(8)])))]
    elif choice < 0.85:
        rnti = rntis[int(rng.integers(0, 8))]
    else:
        rnti = int(rng.integers(0, 0x10000))
    payload = stimulus.random_payload(rng, code.a)
    c_init = int(rng.integers(0, 1 << 31))

    if mode in ("chan127", "chanzero"):
        if mode == "chanzero":
            return code, np.zeros(code.size, dtype=np.int64), rntis, mask
        x = polar.polar_encode(code, polar.crc_attach(payload, rnti))
        flips = rng.random(code.size) < float(rng.choice([0.0, 0.02, 0.05, 0.1]))
        chan = np.where((x ^ flips) != 0, -tables.LLR_MAX, tables.LLR_MAX).astype(np.int64)
        return code, chan, rntis, mask
    if mode in ("random", "kmin", "kmax"):
        if rng.random() < 0.1:
            tx = stimulus.make_llrs(code, payload, rnti, c_init, rng, kind="noise")
        else:
            snr = stimulus.reference_snr(code) + rng.uniform(-3.0, 3.0)
            tx = stimulus.make_llrs(code, payload, rnti, c_init, rng, snr_db=snr)
    elif mode == "saturated":
        flips = float(rng.choice([0.0, 0.02, 0.05, 0.1]))
        tx = stimulus.make_llrs(code, payload, rnti, c_init, rng, kind="saturated", flip_rate=flips)
    elif mode == "zero":
        tx = stimulus.make_llrs(code, payload, rnti, c_init, rng, kind="zero")
    else:
        raise ValueError(mode)
    stored = receiver.saturate_store(tx.llrs)
    chan = receiver.rate_recover(code, receiver.descramble(stored, c_init))
    return code, chan, rntis, mask


def write_core_case(out, case_id, code, chan, lsize, et, rntis, mask, result, trace, column):
    out.write(f"case {case_id}\n")
    rnti_text = " ".join(f"{value:04x}" for value in rntis)
    out.write(f"job {code.n_log2} {code.a} {code.k} {lsize} {et} {mask:02x} {rnti_text}\n")
    out.write("chan " + " ".join(str(int(value)) for value in chan) + "\n")
    out.write("frozen " + "".join(str(int(value)) for value in code.frozen) + "\n")
    words = fastnode.node_words(code.frozen)
    out.write("nodes " + " ".join(f"{int(word):012x}" for word in words) + "\n")
    out.write("pi " + " ".join(str(int(value)) for value in code.pi) + "\n")
    for step in range(int(result.steps[column])):
        live = trace["live"][step, column]
        live_bits = sum(1 << slot for slot in range(8) if live[slot])
        decided = trace["bits"][step, column]
        bit_field = sum(int(decided[slot]) << slot for slot in range(8))
        parents = " ".join(str(int(value)) for value in trace["parent"][step, column])
        metrics = " ".join(str(int(value)) for value in trace["pm"][step, column])
        offset = int(trace["offset"][step, column])
        out.write(
            f"step {step} {int(trace['kind'][step, column])} {int(trace['leaf'][step, column])} "
            f"{int(trace['level'][step, column])} {live_bits:02x} {parents} {bit_field:02x} "
            f"{metrics} {offset}\n"
        )
    out.write(
        f"result {int(result.found[column])} {int(result.rnti_idx[column])} "
        f"{payload_hex(result.payload[column])} {int(result.metric[column])} "
        f"{int(result.esc_valid[column])} {int(result.esc_metric[column])}\n"
    )
    out.write("end\n")


def pdcch_pairs(spread):
    """Every (A, AL) of the PDCCH, or a spread of them that keeps both ends of each AL."""
    pairs = [(a, al) for al in (1, 2, 4, 8, 16) for a in range(12, 141) if a + 24 <= 108 * al]
    if not spread:
        return pairs
    chosen = []
    for al in (1, 2, 4, 8, 16):
        sizes = [a for a, level in pairs if level == al]
        for a in np.unique(np.linspace(sizes[0], sizes[-1], 5).round().astype(int)):
            chosen.append((int(a), al))
    return chosen


def decode_cases(cases):
    """Model results of [code, chan, rntis, mask, lsize, et] cases, by case index."""
    decoded = [None] * len(cases)
    for size in sorted({case[0].size for case in cases}):
        members = [index for index, case in enumerate(cases) if case[0].size == size]
        for start in range(0, len(members), 128):
            part = members[start : start + 128]
            batch = [cases[index] for index in part]
            result = decoder.decode(
                np.stack([case[1] for case in batch]),
                [case[0] for case in batch],
                np.array([case[4] for case in batch]),
                np.array([case[2] for case in batch]),
                np.array([case[3] for case in batch]),
                trace=True,
                early_termination=np.array([bool(case[5]) for case in batch]),
            )
            for column, index in enumerate(part):
                decoded[index] = (result, column)
    return decoded


def generate_core(args):
    rng = np.random.default_rng(args.seed)
    cases = []

    def settings():
        lsize = args.lsize if args.lsize is not None else int(rng.choice(LSIZES))
        et = args.et if args.et is not None else int(rng.integers(0, 2))
        return lsize, et

    if args.mode == "sat4095":
        lsize = args.lsize if args.lsize is not None else 8
        et = args.et if args.et is not None else 0
        while len(cases) < args.count:
            part = high_metric_cases(rng, min(args.count - len(cases), 128), lsize)
            for code, chan, rntis, mask in part:
                cases.append([code, chan, rntis, mask, lsize, et])
    if args.mode == "pairs":
        for a, al in pdcch_pairs(args.spread):
            code = polar.construct(a, 108 * al)
            lsize, et = settings()
            mode = str(rng.choice(["random", "random", "saturated"]))
            code, chan, rntis, mask = core_case(rng, code.n_log2, mode, code=code)
            cases.append([code, chan, rntis, mask, lsize, et])
    while args.mode != "pairs" and len(cases) < args.count:
        n_log2 = args.n_log2
        if n_log2 is None:
            n_log2 = int(rng.choice([5, 6, 7, 8, 9], p=[0.05, 0.1, 0.2, 0.25, 0.4]))
        lsize, et = settings()
        if args.mode == "planted":
            mode = str(rng.choice(["random", "random", "kmin", "kmax", "chan127"]))
            code, chan, rntis, mask = core_case(rng, n_log2, mode, planted=True)
        else:
            code, chan, rntis, mask = core_case(rng, n_log2, args.mode)
        cases.append([code, chan, rntis, mask, lsize, et])

    decoded = decode_cases(cases)
    with open(args.out, "w") as out:
        out.write(f"# Generated by python3 -m atl_model.vectors {args.command_line}\n")
        for index, (code, chan, rntis, mask, lsize, et) in enumerate(cases):
            result, column = decoded[index]
            write_core_case(
                out, index, code, chan, lsize, et, rntis, mask, result, result.trace, column
            )
    print(f"wrote {len(cases)} core cases to {args.out}")


# TOP-LEVEL SLOTS

REG_SLOT_START = 0x00C
REG_TABLE_ADDR_LO = 0x100
REG_TABLE_ADDR_HI = 0x104
REG_TABLE_COUNT = 0x108
REG_RESULT_ADDR_LO = 0x10C
REG_RESULT_ADDR_HI = 0x110
REG_SLOT_CFG = 0x114
REG_BUDGET = 0x11C
REG_SS_LSIZE = 0x120
REG_ESC_THRESHOLD = 0x124  # one word per AL code
REG_RNTI = 0x140
REG_CORESET_GEOM = 0x180
REG_CORESET_SHIFT = 0x184
REG_PBCH_JOB = 0x1A0  # one word per PBCH job
REG_PBCH_FLOOR = 0x1A8
REG_UCI_ADDR_LO = 0x1AC
REG_UCI_ADDR_HI = 0x1B0
REG_UCI_COUNT = 0x1B4


@dataclass
class UciSent:
    job: int
    payload: np.ndarray  # None when no codeword was sent
    kind: str = "awgn"


@dataclass
class SlotCase:
    config: slot.SlotConfig
    descriptors: list
    packets: list  # (half, store CCE, 108 LLRs)
    table_register: int  # table address as written, low bits included
    result_register: int
    sent: list = field(default_factory=list)  # (RNTI, payload) of every DCI placed
    uci: list = field(default_factory=list)  # UCI descriptors in memory, past the count too
    uci_register: int = None  # UCI table address as written, None leaves the registers alone
    uci_count: int = 0  # NS_UCI_COUNT as written
    uci_sent: list = field(default_factory=list)
    read_errors: list = field(default_factory=list)  # descriptor beats answered with SLVERR

    @property
    def uci_addr(self):
        return (self.uci_register or 0) & ~0xF


def random_geometry(rng, min_cces, max_cces=None, store_base=None, interleaved=None):
    """A CORESET that 3GPP TS 38.211 allows, with a whole number of 6-RB groups."""
    for _ in range(1000):
        duration = int(rng.integers(1, 4))
        if interleaved is None:
            interleaved_now = bool(rng.random() < 0.6)
        else:
            interleaved_now = interleaved
        bundle = int(rng.choice([2, 6] if duration < 3 else [3, 6])) if interleaved_now else 6
        r = int(rng.choice([2, 3, 6]))
        upper = max_cces or max(min_cces, min(64, 4 * min_cces))
        count = int(rng.integers(min_cces, upper + 1))
        if count % duration or (interleaved_now and (6 * count) % (bundle * r)):
            continue
        base = store_base if store_base is not None else int(rng.integers(0, 128 - count + 1))
        if base + count > 128:
            continue
        shift = int(rng.integers(0, 275)) if interleaved_now else 0
        return coreset.Coreset(base, count, duration, bundle, interleaved_now, r, shift)
    raise ValueError("no CORESET geometry")


def transmit(rng, code, payload, rnti, c_init, channel_kind, snr):
    """Stream LLRs of one DCI, encoded by py3gpp where it is 3GPP-correct."""
    c = polar.crc_attach(payload, rnti)
    bits = polar.encode(code, c)
    if code.size == 512 and code.e >= 512:
        reference = polar.encode_py3gpp(code, c)
        if not np.array_equal(bits, reference):
            raise AssertionError(f"encoder differs from py3gpp at A={code.a} E={code.e}")
        bits = reference
    tx = stimulus.make_llrs(code, payload, rnti, c_init, rng, snr_db=snr, kind=channel_kind,
                            coded=bits)
    return tx.llrs


def channel_choice(rng, code, saturated_share=0.1, low_snr_share=0.15):
    draw = rng.random()
    if draw < saturated_share:
        return "saturated", None
    if draw < saturated_share + low_snr_share:
        return "awgn", stimulus.reference_snr(code) + rng.uniform(-2.0, 1.0)
    return "awgn", stimulus.reference_snr(code) + rng.uniform(2.0, 8.0)


def background_noise(snr_db):
    """Standard deviation of the stream LLRs of an empty REG at an SNR."""
    if snr_db is None:
        return 6.0
    sigma = np.sqrt(0.5 * 10.0 ** (-snr_db / 10.0))
    return channel.NOISELESS_LLR * np.sqrt(2.0) * sigma


def list_size_codes(rng, option):
    if option == "random":
        return [int(value) for value in rng.integers(0, 4, 16)]
    return [slot.LSIZE_CODES[int(option)]] * 16


def single_slot(rng, al_code, a, args):
    al = 1 << al_code
    geometry = random_geometry(rng, al)
    position = int(rng.integers(0, geometry.cce_count // al)) * al
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.et = int(rng.integers(0, 2)) if args.et == "random" else int(args.et)
    if args.esc == "random":
        config.esc = int(rng.integers(0, 2))
        draw = int(rng.integers(0, 3))
        if draw == 1:
            config.esc_threshold = [int(value) for value in rng.integers(1, 2000, slot.AL_COUNT)]
            config.esc_threshold_l4 = [int(value)
                                       for value in rng.integers(1, 2000, slot.AL_COUNT)]
        else:
            config.esc_threshold = [(0, 0, 0xFFFF)[draw]] * slot.AL_COUNT
            config.esc_threshold_l4 = [(0, 0, 0xFFFF)[draw]] * slot.AL_COUNT
    else:
        config.esc = int(args.esc)
        values = rng.integers(0, 2000, 2 * slot.AL_COUNT)
        values = [int(value) if config.esc else 0 for value in values]
        config.esc_threshold = values[: slot.AL_COUNT]
        config.esc_threshold_l4 = values[slot.AL_COUNT :]
    config.ss_lsize = list_size_codes(rng, args.lsize)
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [random_geometry(rng, 1) for _ in range(4)]
    index = int(rng.integers(0, 4))
    config.coresets[index] = geometry
    config.table_count = 1

    mask = 0
    while mask == 0:
        mask = int(rng.integers(0, 256)) & int(rng.integers(0, 256))
    members = [k for k in range(8) if (mask >> k) & 1]
    draw = rng.random()
    if draw < 0.8:
        rnti = config.rnti[int(rng.choice(members))]
    elif draw < 0.9:
        rnti = config.rnti[int(rng.integers(0, 8))]
    else:
        rnti = int(rng.integers(0, 0x10000))
    c_init = int(rng.integers(0, 1 << 31))
    code = polar.construct(a, 108 * al)
    kind, snr = channel_choice(rng, code)
    payload = stimulus.random_payload(rng, a)
    llrs = transmit(rng, code, payload, rnti, c_init, kind, snr)
    sent = [(rnti, payload)]

    grid = coreset.ResourceGrid(geometry, rng, noise=background_noise(snr))
    if kind == "saturated":
        grid.llrs = np.where(rng.random(grid.llrs.shape) < 0.5, -127, 127)
    grid.place(position, al, llrs)
    packets = [(config.half, geometry.store_base + cce, grid.packet(cce))
               for cce in range(geometry.cce_count)]
    descriptor = slot.Descriptor(index, position, al_code, a, c_init, mask,
                                 int(rng.integers(0, 16)))
    case = finish_case(rng, config, [descriptor], packets)
    case.sent = sent
    return case


def multi_slot(rng, args):
    """Up to 64 candidates over several CORESETs carrying zero to four DCIs."""
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.et = int(rng.integers(0, 2)) if args.et == "random" else int(args.et)
    config.esc = int(rng.integers(0, 2))
    config.esc_threshold = [int(value) for value in rng.integers(0, 3000, slot.AL_COUNT)]
    config.esc_threshold_l4 = [int(value) for value in rng.integers(0, 3000, slot.AL_COUNT)]
    config.ss_lsize = list_size_codes(rng, "random" if args.lsize == "8" else args.lsize)
    config.rnti = stimulus.random_rntis(rng)

    # CORESETs on disjoint store ranges
    geometries = []
    base = 0
    for _ in range(int(rng.integers(1, 4))):
        if base + 16 > 128:
            break
        geometry = random_geometry(rng, 16, max_cces=min(48, 128 - base), store_base=base)
        geometries.append(geometry)
        base += geometry.cce_count + int(rng.integers(0, 4))
    while len(geometries) < 4:
        geometries.append(random_geometry(rng, 1))
    if rng.random() < 0.2:
        broken = geometries[-1]
        geometries[-1] = coreset.Coreset(broken.store_base, 5, 1, 2, True, 2, 0)
    used = [index for index, geometry in enumerate(geometries) if geometry.cce_count >= 16]
    config.coresets = geometries

    # Candidates per search space
    sizes = [int(value) for value in rng.choice(np.arange(12, 141), 3, replace=False)]
    entries = []
    for ss in range(int(rng.integers(2, 6))):
        index = int(rng.choice(used))
        geometry = geometries[index]
        a = sizes[int(rng.integers(0, 3))]
        mask = int(rng.integers(1, 256)) & int(rng.integers(1, 256)) or 1
        c_init = int(rng.integers(0, 1 << 31))
        for al_code in range(5):
            al = 1 << al_code
            if al > geometry.cce_count or a + 24 > 108 * al:
                continue
            slots_here = geometry.cce_count // al
            picks = min(slots_here, int(rng.integers(1, 4)))
            for position in rng.choice(slots_here, picks, replace=False):
                entries.append(
                    slot.Descriptor(index, int(position) * al, al_code, a, c_init, mask, ss)
                )
    rng.shuffle(entries)

    # Shared candidates under another search space
    for _ in range(int(rng.integers(0, 4))):
        if entries:
            base_entry = entries[int(rng.integers(0, len(entries)))]
            mask = int(rng.integers(1, 256))
            entries.insert(int(rng.integers(0, len(entries) + 1)),
                           slot.Descriptor(base_entry.coreset, base_entry.first_cce, base_entry.al,
                                           base_entry.a, base_entry.c_init, mask,
                                           int(rng.integers(0, 16))))

    # Invalid entries
    for _ in range(int(rng.integers(0, 4))):
        broken = slot.Descriptor(int(rng.integers(0, 4)), int(rng.integers(0, 128)),
                                 int(rng.integers(0, 8)), int(rng.integers(0, 256)),
                                 int(rng.integers(0, 1 << 31)), int(rng.integers(0, 256)),
                                 int(rng.integers(0, 16)))
        entries.insert(int(rng.integers(0, len(entries) + 1)), broken)
    entries = entries[: int(rng.integers(1, 71))]
    config.table_count = len(entries)

    # DCIs on disjoint CCEs
    noise = background_noise(float(rng.uniform(-4.0, 6.0)))
    grids = {index: coreset.ResourceGrid(geometries[index], rng, noise) for index in used}
    taken = {index: set() for index in used}
    dcis = []
    sent = []
    for candidate in rng.permutation(len(entries))[: int(rng.integers(0, 5))]:
        entry = entries[int(candidate)]
        if entry.coreset not in grids or entry.al > 4 or not 12 <= entry.a <= 140:
            continue
        geometry = geometries[entry.coreset]
        cces = set(range(entry.first_cce, entry.first_cce + entry.cces))
        if entry.first_cce + entry.cces > geometry.cce_count or cces & taken[entry.coreset]:
            continue
        if entry.a + 24 > 108 * entry.cces or entry.rnti_mask == 0:
            continue
        members = [k for k in range(8) if (entry.rnti_mask >> k) & 1]
        rnti_index = int(rng.choice(members))
        code = polar.construct(entry.a, 108 * entry.cces)
        kind, snr = channel_choice(rng, code, saturated_share=0.05, low_snr_share=0.1)
        payload = stimulus.random_payload(rng, entry.a)
        llrs = transmit(rng, code, payload, config.rnti[rnti_index], entry.c_init, kind, snr)
        grids[entry.coreset].place(entry.first_cce, entry.cces, llrs)
        taken[entry.coreset] |= cces
        dcis.append(rnti_index)
        sent.append((config.rnti[rnti_index], payload))

    # Expected counts, sometimes exactly the DCIs sent so the slot can stop early
    if rng.random() < 0.5:
        for rnti_index in dcis:
            config.expected[rnti_index] += 1
    elif rng.random() < 0.5:
        config.expected = [int(value) for value in rng.integers(0, 3, 8)]

    # Packets, with some CCEs missing and some written twice
    packets = []
    missing_rate = 0.05 if rng.random() < 0.3 else 0.0
    for index in used:
        geometry = geometries[index]
        for cce in range(geometry.cce_count):
            if cce not in taken[index] and rng.random() < missing_rate:
                continue
            if rng.random() < 0.03:
                junk = rng.integers(-127, 128, coreset.LLRS_PER_CCE)
                packets.append((config.half, geometry.store_base + cce, junk))
            packets.append((config.half, geometry.store_base + cce, grids[index].packet(cce)))
    case = finish_case(rng, config, entries, packets)
    case.sent = sent
    return case


def directed_slot(rng, geometry, dcis, descriptors, expected=None, ss_lsize=None, esc=0,
                  threshold=0, snr=None):
    """One CORESET at store CCE 0 carrying (first CCE, AL code, A, c_init, RNTI index) DCIs."""
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [geometry] + [coreset.Coreset()] * 3
    config.table_count = len(descriptors)
    config.expected = list(expected or [0] * 8)
    config.ss_lsize = list(ss_lsize or [0] * 16)
    config.esc = esc
    config.esc_threshold = [threshold] * slot.AL_COUNT
    config.esc_threshold_l4 = [threshold] * slot.AL_COUNT
    grid = coreset.ResourceGrid(geometry, rng, noise=2.0)
    sent = []
    for first, al_code, a, c_init, rnti_index in dcis:
        code = polar.construct(a, 108 << al_code)
        payload = stimulus.random_payload(rng, a)
        kind = "noiseless" if snr is None else "awgn"
        llrs = transmit(rng, code, payload, config.rnti[rnti_index], c_init, kind, snr)
        grid.place(first, 1 << al_code, llrs)
        sent.append((config.rnti[rnti_index], payload))
    packets = [(config.half, geometry.store_base + cce, grid.packet(cce))
               for cce in range(geometry.cce_count)]
    case = finish_case(rng, config, descriptors, packets)
    case.sent = sent
    return case


def model_records(cases, budget_stops=None):
    """The model's records of each case, keyed by row."""
    slots = []
    for case in cases:
        config = case.config
        config.uci = list(case.uci)
        config.uci_count = case.uci_count
        config.uci_addr = case.uci_addr
        config.uci_desc_error = {(address - case.uci_addr) // 16 for address in case.read_errors
                                 if 0 <= address - case.uci_addr < 16 * len(case.uci)}
        store = slot.LlrStore()
        for half, cce, llrs in case.packets:
            store.write(half, cce, llrs)
        slots.append((case.config, case.descriptors, store))
    return slot.run_slots(slots, budget_stops)


def records_of(case):
    return model_records([case])[0]


def directed_slots(rng):
    """The review cases: late copies (R2), one count per job (R3), escalation of a merged job
    (R7) and the AL 16 found map (S1)."""
    cases = []
    plain = coreset.Coreset(0, 32, 1, 6, False, 2, 0)
    invalid = slot.Descriptor(0, 0, 5, 40, 1, 0x01)

    # S1 and R3: the AL 16 job decodes the repeated AL 8 DCI, marks CCEs 0 to 7 and counts
    # once. The AL 4 DCI on CCEs 12 to 15 is still decoded. RNTI 1 expects two DCIs, then
    # three with the AL 4 candidate also listed under a second search space, then none.
    for expected, copy in ((2, False), (3, True), (0, False)):
        descriptors = [
            slot.Descriptor(0, 12, 2, 50, 99, 0x02, 1),
            slot.Descriptor(0, 0, 3, 50, 77, 0x02, 2),
            slot.Descriptor(0, 0, 4, 50, 77, 0x02, 3),
            slot.Descriptor(0, 4, 2, 50, 77, 0x02, 4),
            slot.Descriptor(0, 24, 0, 30, 5, 0x02, 5),
        ]
        if copy:
            descriptors.append(slot.Descriptor(0, 12, 2, 50, 99, 0x06, 6))
        counts = [0, expected, 0, 0, 0, 0, 0, 0]
        cases.append(directed_slot(rng, plain, [(12, 2, 50, 99, 1), (0, 3, 50, 77, 1)],
                                   descriptors, expected=counts))

    # R2: the only entry listing the DCI's RNTI is the last of 64
    descriptors = [slot.Descriptor(0, 8, 3, 60, 4242, 0x01, 0)]
    descriptors += [invalid] * 62
    descriptors.append(slot.Descriptor(0, 8, 3, 60, 4242, 0x20, 1))
    cases.append(directed_slot(rng, plain, [(8, 3, 60, 4242, 5)], descriptors))

    # R7: one candidate under an L = 4 and an L = 2 search space, failing at L = 4
    code = polar.construct(40, 216)
    for _ in range(400):
        descriptors = [slot.Descriptor(0, 16, 1, 40, 31337, 0x08, 0),
                       slot.Descriptor(0, 16, 1, 40, 31337, 0x08, 1)]
        snr = stimulus.reference_snr(code) + float(rng.uniform(-2.0, 0.5))
        case = directed_slot(rng, plain, [(16, 1, 40, 31337, 3)], descriptors,
                             ss_lsize=[2, 1] + [0] * 14, esc=1, threshold=65535, snr=snr)
        records = records_of(case)
        if records[0].escalated and records[0].status == slot.FOUND:
            cases.append(case)
            break
    else:
        raise ValueError("no escalated DCI found for the merged escalation case")
    return cases


def geometry_slot(rng):
    """Candidates on two good CORESETs, one entry on a CORESET whose bundle size its duration
    does not allow and one on a CORESET of duration 0. Both bad CORESETs have their CCEs
    written, so only the geometry check keeps those entries from being decoded."""
    good = [coreset.Coreset(0, 24, 2, 6, False, 2, 0),
            coreset.Coreset(24, 24, 2, 2, True, 3, int(rng.integers(0, 275)))]
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = good + [coreset.Coreset(48, 24, 1, 3, True, 2, 5),
                              coreset.Coreset(72, 8, 0, 6, False, 2, 0)]
    config.ss_lsize = [slot.LSIZE_CODES[8]] * 16
    # (CORESET, first CCE, AL code, A, c_init, RNTI index) of each DCI
    dcis = [(0, 0, 2, 40, 101, 0), (1, 8, 3, 60, 202, 1), (0, 12, 0, 20, 303, 2)]
    descriptors = [
        slot.Descriptor(0, 0, 2, 40, 101, 0x01, 0),
        slot.Descriptor(1, 0, 2, 40, 404, 0x03, 1),
        slot.Descriptor(2, 0, 3, 40, 101, 0x01, 2),
        slot.Descriptor(1, 8, 3, 60, 202, 0x02, 3),
        slot.Descriptor(3, 0, 1, 30, 505, 0x04, 4),
        slot.Descriptor(0, 12, 0, 20, 303, 0x04, 5),
        slot.Descriptor(0, 16, 3, 60, 606, 0x07, 6),
    ]
    config.table_count = len(descriptors)
    grids = [coreset.ResourceGrid(geometry, rng, noise=2.0) for geometry in good]
    sent = []
    for index, first, al_code, a, c_init, rnti_index in dcis:
        code = polar.construct(a, 108 << al_code)
        payload = stimulus.random_payload(rng, a)
        llrs = transmit(rng, code, payload, config.rnti[rnti_index], c_init, "noiseless", None)
        grids[index].place(first, 1 << al_code, llrs)
        sent.append((config.rnti[rnti_index], payload))
    packets = [(config.half, geometry.store_base + cce, grid.packet(cce))
               for geometry, grid in zip(good, grids) for cce in range(geometry.cce_count)]
    for geometry in config.coresets[2:]:
        packets += [(config.half, geometry.store_base + cce,
                     rng.integers(-127, 128, coreset.LLRS_PER_CCE))
                    for cce in range(geometry.cce_count)]
    case = finish_case(rng, config, descriptors, packets)
    case.sent = sent
    return case


def coreset_rule_slots(rng):
    """Two slots for the CCE count and shift rules of the Descriptors section. Each has valid
    CORESETs with DCIs beside CORESETs that break only one of the two rules. The bad CORESETs
    carry a DCI each, mapped with their own geometry and with all their CCEs written, so only
    the geometry check keeps those entries from being decoded and found."""
    slots = []
    # Slot 1: shift index. Valid: interleaved with shift 274, and non-interleaved with shift
    # 511, which it ignores. Invalid: interleaved with shift 275 and with shift 511.
    coresets = [coreset.Coreset(0, 24, 1, 6, True, 2, 274),
                coreset.Coreset(24, 9, 3, 6, False, 2, 511),
                coreset.Coreset(33, 24, 1, 6, True, 2, 275),
                coreset.Coreset(57, 24, 2, 2, True, 3, 511)]
    # (CORESET, first CCE, AL code, A, c_init, RNTI index) of each DCI
    dcis = [(0, 0, 2, 40, 111, 0), (0, 8, 3, 60, 222, 1), (1, 0, 3, 50, 333, 2),
            (2, 0, 2, 40, 444, 3), (3, 8, 3, 60, 555, 4)]
    descriptors = [
        slot.Descriptor(0, 0, 2, 40, 111, 0x01, 0),
        slot.Descriptor(2, 0, 2, 40, 444, 0x08, 1),
        slot.Descriptor(1, 0, 3, 50, 333, 0x04, 2),
        slot.Descriptor(3, 8, 3, 60, 555, 0x10, 3),
        slot.Descriptor(0, 8, 3, 60, 222, 0x02, 4),
        slot.Descriptor(2, 16, 3, 60, 222, 0x02, 5),
        slot.Descriptor(1, 8, 0, 20, 666, 0x20, 6),
        slot.Descriptor(3, 0, 1, 30, 777, 0x40, 7),
    ]
    slots.append((coresets, dcis, descriptors))
    # Slot 2: CCE count a multiple of the duration. Valid: 8 CCEs at duration 2 and an
    # interleaved 9 at duration 3. Invalid: 8 CCEs at duration 3, interleaved (B = 3, R = 2
    # passes the interleaver rules) and non-interleaved (shift 511 ignored).
    coresets = [coreset.Coreset(0, 8, 2, 6, False, 2, 0),
                coreset.Coreset(8, 9, 3, 3, True, 2, int(rng.integers(0, 275))),
                coreset.Coreset(17, 8, 3, 3, True, 2, int(rng.integers(0, 275))),
                coreset.Coreset(25, 8, 3, 6, False, 2, 511)]
    dcis = [(0, 0, 3, 60, 1111, 5), (1, 0, 3, 50, 2222, 6), (2, 0, 3, 60, 3333, 7),
            (3, 4, 2, 40, 4444, 0)]
    descriptors = [
        slot.Descriptor(2, 0, 3, 60, 3333, 0x80, 0),
        slot.Descriptor(0, 0, 3, 60, 1111, 0x20, 1),
        slot.Descriptor(3, 4, 2, 40, 4444, 0x01, 2),
        slot.Descriptor(1, 0, 3, 50, 2222, 0x40, 3),
        slot.Descriptor(1, 8, 0, 20, 5555, 0x03, 4),
        slot.Descriptor(3, 0, 2, 40, 6666, 0x03, 5),
    ]
    slots.append((coresets, dcis, descriptors))

    cases = []
    for coresets, dcis, descriptors in slots:
        config = slot.SlotConfig()
        config.half = int(rng.integers(0, 2))
        config.rnti = stimulus.random_rntis(rng)
        config.coresets = coresets
        config.ss_lsize = [slot.LSIZE_CODES[8]] * 16
        config.table_count = len(descriptors)
        grids = [coreset.ResourceGrid(geometry, rng, noise=2.0) for geometry in coresets]
        sent = []
        for index, first, al_code, a, c_init, rnti_index in dcis:
            code = polar.construct(a, 108 << al_code)
            payload = stimulus.random_payload(rng, a)
            llrs = transmit(rng, code, payload, config.rnti[rnti_index], c_init, "noiseless",
                            None)
            grids[index].place(first, 1 << al_code, llrs)
            sent.append((config.rnti[rnti_index], payload))
        packets = [(config.half, geometry.store_base + cce, grid.packet(cce))
                   for geometry, grid in zip(coresets, grids) for cce in range(geometry.cce_count)]
        case = finish_case(rng, config, descriptors, packets)
        case.sent = sent
        cases.append(case)
    return cases


def slot64_slot(rng):
    """64 AL 8 candidates at A = 140 over 128 CCEs of noise, every one decoded at N = 512
    and L = 8 without early termination."""
    geometry = coreset.Coreset(0, 128, 1, 6, False, 2, 0)
    config = slot.SlotConfig()
    config.rnti = stimulus.random_rntis(rng)
    config.coresets = [geometry] + [coreset.Coreset()] * 3
    config.ss_lsize = [slot.LSIZE_CODES[8]] * 16
    config.table_count = 64
    descriptors = [slot.Descriptor(0, 8 * (entry % 16), 3, 140, 1000 + entry // 16, 0xFF,
                                   entry % 16) for entry in range(64)]
    grid = coreset.ResourceGrid(geometry, rng, noise=background_noise(0.0))
    packets = [(config.half, cce, grid.packet(cce)) for cce in range(geometry.cce_count)]
    return finish_case(rng, config, descriptors, packets)


def finish_case(rng, config, descriptors, packets):
    table = (int(rng.integers(1, 1 << 23)) << 16) + 16 * int(rng.integers(0, 256))
    result = (table & ~0xFFFF) + (1 << 14) + (int(rng.integers(0, 64)) << 16)
    config.table_addr = table
    config.result_addr = result
    table_register = table | (int(rng.integers(0, 16)) if rng.random() < 0.1 else 0)
    result_register = result | (int(rng.integers(0, 32)) if rng.random() < 0.1 else 0)
    return SlotCase(config, descriptors, packets, table_register, result_register)


def single_combinations(count, rng):
    """Every (AL, A) pair in turn, then corner pairs, shuffled with a fixed seed."""
    pairs = [(al_code, a) for al_code in range(5) for a in range(12, 141)
             if a + 24 <= 108 << al_code]
    corners = [(0, 23), (0, 24), (1, 70), (1, 71), (0, 12), (0, 84), (4, 140), (3, 12),
               (4, 12), (2, 140)]
    order = list(pairs)
    rng.shuffle(order)
    chosen = (corners + order) * (count // (len(pairs) + len(corners)) + 1)
    return chosen[:count]


# PBCH SLOTS

PBCH_SETTINGS = 16  # L_max class, the two SFN bits of v' and the half-frame bit
PBCH_CELL_ENDS = (0, 1007)
PBCH_LSIZE_CODES = (0, 1, 1, 2, 3)  # L = 2 twice, because only L = 2 jobs escalate


@dataclass
class PbchSent:
    row: int
    payload: np.ndarray
    lmax64: int
    kind: str


def pbch_setting(number):
    """Phase v and (L_max class, SFN bits, half-frame bit) of the number-th PBCH codeword.

    Every v comes up in 8 codewords, every setting in 16, and every pair of the two in 128.
    """
    setting = (5 * number + number // 16) % PBCH_SETTINGS
    return number % 8, setting & 1, (setting >> 1) & 3, setting >> 3


def pbch_codeword(rng, number, cell_id):
    """Coded bits, payload and L_max class of one BCH transport block. L_max 4 and 8 with
    the three extra bits clear come from py3gpp, checked against the model's own encoder."""
    phase, lmax64, sfn_bits, hrf = pbch_setting(number)
    sfn = (int(rng.integers(0, 1024)) & ~0x6) | sfn_bits << 1
    message = rng.integers(0, 2, bch.MIB_BITS).astype(np.uint8)
    message[1:7] = (sfn >> np.arange(9, 3, -1)) & 1
    lmax = 64 if lmax64 else int(rng.choice([4, 8]))
    extra = int(rng.integers(0, 8)) if lmax64 or rng.random() < 0.4 else 0
    payload = bch.build_payload(message, sfn, hrf, extra)
    coded = bch.encode_bch(payload, cell_id, lmax)
    if lmax != 64 and extra == 0 and cell_id <= 1007:
        reference = bch.py3gpp_bch(message, sfn, hrf, lmax, cell_id)
        if not np.array_equal(coded, reference):
            raise AssertionError(f"BCH encoder differs from py3gpp nrBCH at N_ID {cell_id}")
        coded = reference
    return phase, lmax64, coded, payload


def pbch_cell(rng, number):
    if number < len(PBCH_CELL_ENDS):
        return PBCH_CELL_ENDS[number]
    if rng.random() < 0.03:
        return int(rng.integers(1008, 1024))  # used as written
    return int(rng.integers(0, 1008))


def pbch_channel(rng, code):
    """Mostly AWGN from 4 dB below to 2 dB above the reference SNR, so both outcomes occur."""
    draw = rng.random()
    if draw < 0.04:
        return "zero", None
    if draw < 0.07:
        return "near_zero", None
    if draw < 0.10:
        return "saturated", None
    if draw < 0.15:
        return "awgn", None
    return "awgn", stimulus.reference_snr(code) + float(rng.uniform(-4.0, 2.0))


def pbch_dcis(rng, config, free):
    """A CORESET of up to four candidates on free store CCEs, some carrying a DCI."""
    runs = [start for start in range(coreset.STORE_CCES - 16 + 1)
            if all(free[start : start + 16])]
    if not runs:
        return [], [], []
    base = int(rng.choice(runs))
    geometry = random_geometry(rng, 16, max_cces=16, store_base=base)
    free[base : base + 16] = False
    config.coresets = [geometry] + [random_geometry(rng, 1) for _ in range(3)]
    descriptors = []
    for _ in range(int(rng.integers(1, 5))):
        al_code = int(rng.integers(0, 5))
        al = 1 << al_code
        a = int(rng.integers(12, min(140, 108 * al - 24) + 1))
        first = int(rng.integers(0, geometry.cce_count // al)) * al
        mask = int(rng.integers(1, 256))
        descriptors.append(slot.Descriptor(0, first, al_code, a, int(rng.integers(0, 1 << 31)),
                                           mask, int(rng.integers(0, 16))))
    grid = coreset.ResourceGrid(geometry, rng, noise=2.0)
    taken = set()
    sent = []
    for descriptor in descriptors:
        cces = set(range(descriptor.first_cce, descriptor.first_cce + descriptor.cces))
        if cces & taken or rng.random() < 0.3:
            continue
        members = [k for k in range(8) if (descriptor.rnti_mask >> k) & 1]
        rnti = config.rnti[int(rng.choice(members))]
        code = polar.construct(descriptor.a, 108 * descriptor.cces)
        kind, snr = channel_choice(rng, code, saturated_share=0.0, low_snr_share=0.2)
        payload = stimulus.random_payload(rng, descriptor.a)
        grid.place(descriptor.first_cce, descriptor.cces,
                   transmit(rng, code, payload, rnti, descriptor.c_init, kind, snr))
        taken |= cces
        sent.append((rnti, payload))
    packets = [(config.half, base + cce, grid.packet(cce)) for cce in range(geometry.cce_count)]
    return descriptors, packets, sent


def pbch_slot(rng, first_number):
    """One or two PBCH jobs, sometimes beside a few DCI candidates. Returns the case, the
    codewords sent per row and the number of PBCH codewords in it."""
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.et = int(rng.integers(0, 2))
    config.esc = int(rng.random() < 0.8)
    config.esc_threshold = [int(value) for value in rng.integers(0, 3000, slot.AL_COUNT)]
    config.esc_threshold_l4 = [int(value) for value in rng.integers(0, 3000, slot.AL_COUNT)]
    config.esc_threshold[slot.PBCH_AL] = int(rng.choice([0, 65535, int(rng.integers(1, 3000))]))
    config.ss_lsize = list_size_codes(rng, "random")
    config.rnti = stimulus.random_rntis(rng)
    code = polar.construct(slot.PBCH_A, slot.PBCH_E)

    shape = str(rng.choice(["first", "second", "both", "both", "shared"]))
    indices = {"first": [0], "second": [1]}.get(shape, [0, 1])
    free = np.ones(coreset.STORE_CCES, dtype=bool)
    packets = []
    pbch_sent = []
    number = first_number
    for index in indices:
        if shape == "shared" and index == 1:
            shared = config.pbch[0]
            config.pbch[1] = slot.PbchJob(1, shared.first_cce, shared.cell_id, shared.phase,
                                          int(rng.integers(0, 2)), int(rng.integers(0, 4)))
            pbch_sent.append(PbchSent(slot.pbch_row(1), pbch_sent[0].payload,
                                      pbch_sent[0].lmax64, pbch_sent[0].kind))
            number += 1
            continue
        starts = [start for start in range(slot.PBCH_FIRST_MAX + 1)
                  if free[start : start + slot.PBCH_CCES].all()]
        first = int(rng.choice(starts))
        free[first : first + slot.PBCH_CCES] = False
        cell_id = pbch_cell(rng, number)
        phase, lmax64, coded, payload = pbch_codeword(rng, number, cell_id)
        kind, snr = pbch_channel(rng, code)
        llrs = bch.pbch_llrs(rng, coded, cell_id, phase, snr_db=snr, kind=kind)
        config.pbch[index] = slot.PbchJob(1, first, cell_id, phase, lmax64,
                                          int(rng.choice(PBCH_LSIZE_CODES)))
        job_packets = bch.pbch_packets(config.half, first, llrs)
        if rng.random() < 0.03:
            job_packets.pop(int(rng.integers(0, slot.PBCH_CCES)))
        packets += job_packets
        pbch_sent.append(PbchSent(slot.pbch_row(index), payload, lmax64, kind))
        number += 1

    # Floor at its reset value, at zero, or near the first job's LLR magnitude sum
    draw = rng.random()
    if draw < 0.05:
        config.pbch_floor = 0
    elif draw < 0.15:
        start = config.pbch[indices[0]].first_cce
        total = sum(int(np.abs(receiver.saturate_store(llrs)).sum()) for _, cce, llrs
                    in packets if start <= cce < start + slot.PBCH_CCES)
        config.pbch_floor = int(np.clip(total + rng.integers(-1000, 1001), 0, 0xFFFF))

    # An invalid job in the unused register
    if shape != "both" and shape != "shared" and rng.random() < 0.1:
        other = 1 - indices[0]
        config.pbch[other] = slot.PbchJob(1, int(rng.integers(slot.PBCH_FIRST_MAX + 1, 128)),
                                          int(rng.integers(0, 1008)), int(rng.integers(0, 8)))

    descriptors, sent = [], []
    if rng.random() < 0.3:
        descriptors, dci_packets, sent = pbch_dcis(rng, config, free)
        packets += dci_packets
    config.table_count = len(descriptors)
    case = finish_case(rng, config, descriptors, packets)
    case.sent = sent
    return case, pbch_sent, number - first_number


def generate_pbch(rng, count):
    """Slots until count PBCH codewords are placed, every found PBCH checked against the
    payload sent."""
    cases = []
    sent = []
    number = 0
    while number < count:
        case, pbch_sent, placed = pbch_slot(rng, number)
        cases.append(case)
        sent.append(pbch_sent)
        number += placed
    return cases, sent


# UCI SLOTS

UCI_LSIZE_CODES = (0, 1, 2, 3)


def uci_plan_codes(rng, count):
    """(A, E) of count UCI codewords. The list starts with the corners (both CRC sizes, the
    weight bit, the smallest E, every rate-matching mode at every N, the edges between
    puncturing and shortening and the largest E) and fills up with random valid codes."""
    corners = [(19, 60), (20, 60), (19, 200), (20, 200), (19, 214), (19, 215), (12, 21),
               (19, 28), (20, 31), (13, 213), (13, 214), (140, 576), (140, 160), (64, 576),
               (20, 8192), (40, 8192), (12, 8192), (53, 8192), (54, 576)]
    by_mode = {}
    for a in range(12, 141):
        k = a + stimulus.uci_crc_width(a)
        for e in range(k, 600):
            if stimulus.uci_valid(a, e):
                n_log2, mode, _, _ = stimulus.uci_rate_matching(a, e)
                by_mode.setdefault((n_log2, mode), []).append((a, e))
    for key in sorted(by_mode):
        options = by_mode[key]
        for index in rng.choice(len(options), min(3, len(options)), replace=False):
            corners.append(options[int(index)])

    # Puncturing from E0 = ceil(16K / 7), shortening at E0 - 1, both at one N
    for n_log2 in range(6, 10):
        edges = []
        for a in range(12, 141):
            k = a + stimulus.uci_crc_width(a)
            e0 = -(-16 * k // 7)
            if not (stimulus.uci_valid(a, e0) and stimulus.uci_valid(a, e0 - 1)):
                continue
            upper = stimulus.uci_rate_matching(a, e0)
            lower = stimulus.uci_rate_matching(a, e0 - 1)
            if upper[:2] == (n_log2, "puncturing") and lower[:2] == (n_log2, "shortening"):
                edges.append(a)
        for a in rng.choice(edges, min(2, len(edges)), replace=False):
            k = int(a) + stimulus.uci_crc_width(int(a))
            e0 = -(-16 * k // 7)
            corners += [(int(a), e0 - 1), (int(a), e0)]

    for a, e in corners:
        if not stimulus.uci_valid(a, e):
            raise ValueError(f"corner A = {a}, E = {e} is not a valid UCI code")
    codes = list(corners)
    while len(codes) < count:
        a = int(rng.integers(12, 141))
        if rng.random() < 0.2:
            e = int(rng.integers(577, 8193))
        else:
            e = int(rng.integers(a + stimulus.uci_crc_width(a), 577))
        if stimulus.uci_valid(a, e):
            codes.append((a, e))
    return codes[:max(count, len(corners))]


def uci_channel(rng, a, e):
    """Mostly AWGN around the code's reference Es/N0, so both outcomes occur."""
    draw = rng.random()
    if draw < 0.08:
        return "noise", None
    if draw < 0.12:
        return "saturated", None
    return "awgn", stimulus.uci_reference_snr(a, e) + float(rng.uniform(-3.0, 3.0))


def add_uci(rng, case, first_cce, a, e, lsize, kind="awgn", snr=None, payload=None,
            send=True):
    """Appends UCI job u = len(case.uci) and sends its packets unless send is False."""
    job = len(case.uci)
    case.uci.append(slot.UciDescriptor(first_cce, e, a, lsize))
    case.uci_count = len(case.uci)
    if case.uci_register is None:
        case.uci_register = (case.table_register & ~0xFFFF) + 0x8000 + 16 * int(rng.integers(0, 64))
    if not send:
        case.uci_sent.append(UciSent(job, None, kind))
        return case

    # The generators aim at modes and sizes with their own copy of the rate-matching rule,
    # which must agree with the model's
    code = uci.code_params(a, e)
    modes = {polar.REPEAT: "repetition", polar.PUNCTURE: "puncturing",
             polar.SHORTEN: "shortening"}
    if not code.invalid and stimulus.uci_rate_matching(a, e) != (
            code.n_log2, modes[code.mode], code.n_pc, code.n_wm):
        raise AssertionError(f"A = {a}, E = {e}: rate matching differs from the model's")
    coded = kind in ("awgn", "saturated", "noiseless")
    if payload is None and coded:
        payload = stimulus.random_payload(rng, a)
    bits = uci.encode(payload[None, :], e)[0] if coded else np.zeros(e, dtype=np.uint8)
    llrs = stimulus.uci_stream(rng, bits, kind, snr)
    case.packets += stimulus.uci_packets(rng, case.config.half, first_cce, llrs)
    case.uci_sent.append(UciSent(job, payload if coded else None, kind))
    return case


def empty_case(rng):
    """A slot with no table entry and no CORESET."""
    config = slot.SlotConfig()
    config.half = int(rng.integers(0, 2))
    config.rnti = stimulus.random_rntis(rng)
    config.table_count = 0
    case = finish_case(rng, config, [], [])
    case.sent = []
    return case


def uci_slot(rng, codes, number):
    """UCI jobs on disjoint store CCEs for the (A, E) codes in turn, sometimes beside a PBCH job
    and DCI candidates. Returns the case and the number of codes placed."""
    case = empty_case(rng)
    config = case.config
    config.et = int(rng.integers(0, 2))
    config.esc = int(rng.integers(0, 2))
    config.ss_lsize = list_size_codes(rng, "random")
    free = np.ones(coreset.STORE_CCES, dtype=bool)
    case.uci_register = (case.table_register & ~0xFFFF) + 0x8000 + 16 * int(rng.integers(0, 256))
    if rng.random() < 0.05:
        # A table that crosses a 4 KB boundary
        case.uci_register = (case.table_register & ~0xFFFF) + 0x9000 - 16 * int(rng.integers(1, 16))

    if rng.random() < 0.15:
        first = int(rng.integers(0, slot.PBCH_FIRST_MAX + 1))
        free[first : first + slot.PBCH_CCES] = False
        cell_id = int(rng.integers(0, 1008))
        phase, lmax64, coded, _ = pbch_codeword(rng, number, cell_id)
        snr = stimulus.reference_snr(bch.pbch_code()) + float(rng.uniform(-2.0, 3.0))
        config.pbch[0] = slot.PbchJob(1, first, cell_id, phase, lmax64, int(rng.integers(0, 4)))
        case.packets += bch.pbch_packets(config.half, first, bch.pbch_llrs(rng, coded, cell_id,
                                                                              phase, snr_db=snr))
    if rng.random() < 0.1:
        descriptors, packets, sent = pbch_dcis(rng, config, free)
        case.descriptors = descriptors
        config.table_count = len(descriptors)
        case.packets += packets
        case.sent = sent

    limit = int(rng.integers(1, UCI_MAX + 1))
    placed = 0
    for a, e in codes:
        if placed == limit:
            break
        cces = stimulus.uci_cces(e)
        starts = [start for start in range(coreset.STORE_CCES - cces + 1)
                  if free[start : start + cces].all()]
        if not starts:
            break
        first = int(starts[0] if rng.random() < 0.5 else rng.choice(starts))
        free[first : first + cces] = False
        kind, snr = uci_channel(rng, a, e)
        add_uci(rng, case, first, a, e, int(rng.choice(UCI_LSIZE_CODES)), kind, snr)
        placed += 1
    return case, placed


def generate_uci(rng, count):
    codes = uci_plan_codes(rng, count)
    cases = []
    number = 0
    while number < len(codes):
        case, placed = uci_slot(rng, codes[number:], number)
        cases.append(case)
        number += placed
    return cases


def check_uci_payloads(cases, records):
    """A found UCI job sent without noise must give the payload sent. Under noise a short CRC
    passes a wrong codeword now and then, so those are counted and returned."""
    wrong = 0
    for case, slot_records in zip(cases, records):
        for item in case.uci_sent:
            row = UCI_ROW_BASE + item.job
            record = slot_records.get(row)
            if record is None or record.status != slot.FOUND or item.payload is None:
                continue
            if np.array_equal(np.asarray(record.payload)[: len(item.payload)], item.payload):
                continue
            if item.kind in ("noiseless", "saturated"):
                raise AssertionError(f"UCI row {row} found a payload that was not sent")
            wrong += 1
    return wrong


# UCI job of a gate slot: CRC6 with three PC bits and the weight bit, repeated after the
# channel interleaver
GATE_UCI_A = (12, 19)
GATE_UCI_E = (256, 768)


def gate_uci_code(rng):
    """(A, E) of a UCI code with K up to 25, the weight bit and repetition (E >= N)."""
    while True:
        a = int(rng.integers(GATE_UCI_A[0], GATE_UCI_A[1] + 1))
        e = int(rng.integers(GATE_UCI_E[0], GATE_UCI_E[1] + 1))
        code = uci.code_params(a, e)
        if not code.invalid and code.n_pc == 3 and code.n_wm == 1 and code.mode == polar.REPEAT:
            return a, e


def gate_slot(rng, number, al_code, args):
    """One DCI candidate at an AL code beside one PBCH job at L = 8 and one UCI job, each on
    store CCEs of its own. No RNTI expects a DCI count, so no job is cut short by the early
    stop."""
    a = int(rng.integers(12, min(140, (108 << al_code) - 24) + 1))
    case = single_slot(rng, al_code, a, args)
    config = case.config
    geometry = config.coresets[case.descriptors[0].coreset]
    used = range(geometry.store_base, geometry.store_base + geometry.cce_count)
    starts = [start for start in range(slot.PBCH_FIRST_MAX + 1)
              if not set(range(start, start + slot.PBCH_CCES)) & set(used)]
    first = int(rng.choice(starts))
    index = int(rng.integers(0, slot.PBCH_NUM))
    cell_id = int(rng.integers(0, 1008))
    phase, lmax64, coded, payload = pbch_codeword(rng, number, cell_id)
    snr = stimulus.reference_snr(bch.pbch_code()) + float(rng.uniform(1.0, 4.0))
    llrs = bch.pbch_llrs(rng, coded, cell_id, phase, snr_db=snr)
    config.pbch[index] = slot.PbchJob(1, first, cell_id, phase, lmax64, slot.LSIZE_CODES[8])
    case.packets += bch.pbch_packets(config.half, first, llrs)

    a, e = gate_uci_code(rng)
    used = set(used) | set(range(first, first + slot.PBCH_CCES))
    cces = stimulus.uci_cces(e)
    starts = [start for start in range(coreset.STORE_CCES - cces + 1)
              if not set(range(start, start + cces)) & used]
    lsize = list_size_codes(rng, args.lsize)[0]
    snr = stimulus.uci_reference_snr(a, e) + float(rng.uniform(1.0, 4.0))
    add_uci(rng, case, int(rng.choice(starts)), a, e, lsize, "awgn", snr)
    return case, [PbchSent(slot.pbch_row(index), payload, lmax64, "awgn")]


def generate_gate(rng, args):
    cases = []
    sent = []
    for number in range(args.count):
        case, pbch_sent = gate_slot(rng, number, args.al, args)
        cases.append(case)
        sent.append(pbch_sent)
    return cases, sent


def check_dci_payloads(cases, records):
    """A found DCI must be one that was sent, with its RNTI and payload."""
    for case, slot_records in zip(cases, records):
        for row, record in slot_records.items():
            if row >= slot.PBCH_ROW_BASE or record.status != slot.FOUND:
                continue
            if not any(record.rnti == rnti and np.array_equal(record.payload, payload)
                       for rnti, payload in case.sent):
                raise AssertionError(f"table row {row} found a DCI that was not sent")


def check_pbch_payloads(cases, sent, records):
    """A found PBCH must give the payload sent, unless its LLRs were zero (found only with
    the floor at zero) or the job reads them with another L_max class."""
    for case, pbch_sent, slot_records in zip(cases, sent, records):
        for item in pbch_sent:
            record = slot_records[item.row]
            job = case.config.pbch[item.row - slot.PBCH_ROW_BASE]
            if record.status != slot.FOUND or item.kind == "zero" or job.lmax64 != item.lmax64:
                continue
            if not np.array_equal(record.payload, item.payload):
                raise AssertionError(f"PBCH row {item.row} found a payload that was not sent")


def register_writes(case):
    config = case.config
    writes = [
        (REG_TABLE_ADDR_LO, case.table_register & 0xFFFFFFFF),
        (REG_TABLE_ADDR_HI, case.table_register >> 32 & 0xFF),
        (REG_TABLE_COUNT, config.table_count & 0xFF),
        (REG_RESULT_ADDR_LO, case.result_register & 0xFFFFFFFF),
        (REG_RESULT_ADDR_HI, case.result_register >> 32 & 0xFF),
        (REG_SLOT_CFG, config.half | config.et << 1 | config.esc << 2),
        (REG_BUDGET, 0),
        (REG_SS_LSIZE, config.ss_lsize_register()),
    ]
    for al_code in range(slot.AL_COUNT):
        value = config.esc_threshold[al_code] | config.esc_threshold_l4[al_code] << 16
        writes.append((REG_ESC_THRESHOLD + 4 * al_code, value))
    for k in range(8):
        writes.append((REG_RNTI + 4 * k, config.rnti[k] | config.expected[k] << 24))
    for index, geometry in enumerate(config.coresets):
        writes.append((REG_CORESET_GEOM + 8 * index, geometry.geom_register()))
        writes.append((REG_CORESET_SHIFT + 8 * index, geometry.shift))
    for index, job in enumerate(config.pbch):
        writes.append((REG_PBCH_JOB + 4 * index, job.register()))
    writes.append((REG_PBCH_FLOOR, config.pbch_floor & 0xFFFF))
    if case.uci_register is not None:
        writes.append((REG_UCI_ADDR_LO, case.uci_register & 0xFFFFFFFF))
        writes.append((REG_UCI_ADDR_HI, case.uci_register >> 32 & 0xFF))
        writes.append((REG_UCI_COUNT, case.uci_count & 0xFF))
    writes.append((REG_SLOT_START, 1))
    return writes


# Event counters in register order from CNT_STREAM_ERR at 0x200
COUNTERS = ("STREAM_ERR", "START_REFUSED", "HALF_REFUSED", "TABLE_OVERRUN", "DESC_ERR",
            "INVALID", "LLR_MISSING", "RESULT_ERR", "FIFO_OVERFLOW", "BUDGET", "ESCALATED",
            "DCI_FOUND", "SLOTS_DONE", "PBCH_FOUND", "UCI_FOUND")
STATUS_FIFO_DEPTH = 128
UCI_MAX = slot.UCI_NUM
UCI_ROW_BASE = slot.UCI_ROW_BASE


def row_kind(record):
    """0 for a table entry, 1 for a PBCH job and 2 for a UCI job."""
    return 2 if record.uci else 1 if record.pbch else 0


def slot_counts(case, records, budget_ran_out=False):
    """Counter increments of one slot started on an idle block with an empty status FIFO,
    well-formed packets and OKAY responses on every AXI transfer. A job whose records carry
    the escalated flag counts once, whatever its number of entries, and a PBCH job counts
    like any other job. budget_ran_out marks a budget that ran out after the last job but
    before the slot ended, which counts the slot and changes no record."""
    statuses = [record.status for record in records.values()]
    jobs = set()
    for row, record in records.items():
        if record.escalated and record.status not in (slot.INVALID, slot.LLR_MISSING,
                                                      slot.DESC_ERROR):
            if row >= slot.PBCH_ROW_BASE:
                jobs.add(("job", row))
            else:
                jobs.add(slot.job_key(case.descriptors[row]))
    found = [row_kind(record) for record in records.values() if record.status == slot.FOUND]
    counts = dict.fromkeys(COUNTERS, 0)
    counts["TABLE_OVERRUN"] = int((case.config.table_count & 0xFF) > slot.TABLE_MAX
                                  or (case.uci_count & 0xFF) > UCI_MAX)
    counts["DESC_ERR"] = statuses.count(slot.DESC_ERROR)
    counts["INVALID"] = statuses.count(slot.INVALID)
    counts["LLR_MISSING"] = statuses.count(slot.LLR_MISSING)
    counts["FIFO_OVERFLOW"] = max(0, len(statuses) - STATUS_FIFO_DEPTH)
    counts["BUDGET"] = int(budget_ran_out or slot.BUDGET in statuses)
    counts["ESCALATED"] = len(jobs)
    counts["DCI_FOUND"] = found.count(0)
    counts["SLOTS_DONE"] = 1
    counts["PBCH_FOUND"] = found.count(1)
    counts["UCI_FOUND"] = found.count(2)
    return [counts[name] for name in COUNTERS]


# IRQ_STATUS bit of each counter that raises a cause, and the bits no counter stands for
COUNTER_CAUSES = {"STREAM_ERR": 3, "HALF_REFUSED": 5, "DESC_ERR": 6, "RESULT_ERR": 7,
                  "FIFO_OVERFLOW": 8, "BUDGET": 9, "DCI_FOUND": 1, "SLOTS_DONE": 0,
                  "PBCH_FOUND": 10, "UCI_FOUND": 11}
CAUSE_STATUS_AVAIL = 2
CAUSE_TABLE_OVERRUN = 4


def slot_causes(counts, records):
    """IRQ_STATUS after one slot from a cleared IRQ_STATUS, given the slot's counter
    increments. A truncated count and a refused start both raise TABLE_OVERRUN, and every
    record pushes a status word."""
    causes = 0
    for name, bit in COUNTER_CAUSES.items():
        if counts[COUNTERS.index(name)] > 0:
            causes |= 1 << bit
    if counts[COUNTERS.index("TABLE_OVERRUN")] or counts[COUNTERS.index("START_REFUSED")]:
        causes |= 1 << CAUSE_TABLE_OVERRUN
    if records:
        causes |= 1 << CAUSE_STATUS_AVAIL
    return causes


def write_slot(out, slot_id, case, records, counts=None, causes=None):
    config = case.config
    out.write(f"slot {slot_id}\n")
    for half, cce, llrs in case.packets:
        out.write(f"pkt {half} {cce} " + " ".join(str(int(value)) for value in llrs) + "\n")
    for entry, descriptor in enumerate(case.descriptors):
        out.write(f"mem {config.table_addr + 16 * entry:010x} {descriptor.pack():032x}\n")
    for job, descriptor in enumerate(case.uci):
        out.write(f"mem {case.uci_addr + 16 * job:010x} {descriptor.pack():032x}\n")
    for address in case.read_errors:
        out.write(f"rderr {address:010x}\n")
    for offset, value in register_writes(case):
        out.write(f"reg {offset:03x} {value:08x}\n")
    for entry in sorted(records):
        out.write(f"expect {entry} {records[entry].pack():064x} {slot.RECORD_COMPARE_MASK:064x}\n")
    if counts is not None:
        out.write("counters " + " ".join(str(value) for value in counts) + "\n")
    if causes is not None:
        out.write(f"irq {causes:03x}\n")
    out.write("end\n")


def generate_top(args):
    rng = np.random.default_rng(args.seed)
    cases = []
    pbch_sent = None
    if args.kind == "pbch":
        cases, pbch_sent = generate_pbch(rng, args.count)
    if args.kind == "gate":
        cases, pbch_sent = generate_gate(rng, args)
    if args.kind == "uci":
        cases = generate_uci(rng, args.count)
    if args.kind in ("single", "mixed"):
        count = args.count if args.kind == "single" else args.count // 2
        for al_code, a in single_combinations(count, rng):
            cases.append(single_slot(rng, al_code, a, args))
    if args.kind == "multi":
        cases += directed_slots(rng)
    if args.kind == "slot64":
        cases = [slot64_slot(rng) for _ in range(args.count)]
    if args.kind in ("multi", "mixed"):
        while len(cases) < args.count:
            cases.append(multi_slot(rng, args))
    if args.kind == "multi":
        # Drawn last and from its own generator, so the slots before it do not change
        cases.append(geometry_slot(np.random.default_rng([args.seed, 1])))
        # The CCE count and shift rules, last again and from a generator of their own
        cases += coreset_rule_slots(np.random.default_rng([args.seed, 2]))

    for number, case in enumerate(cases):
        case.config.seq = (args.first_seq + number) & 0xFF
    records = model_records(cases)
    wrong_uci = check_uci_payloads(cases, records)
    if pbch_sent is not None:
        check_pbch_payloads(cases, pbch_sent, records)
    if args.kind == "gate":
        check_dci_payloads(cases, records)
        if wrong_uci:
            raise AssertionError(f"{wrong_uci} UCI jobs found a payload that was not sent")

    with open(args.out, "w") as out:
        out.write(f"# Generated by python3 -m atl_model.vectors {args.command_line}\n")
        for number, (case, slot_records) in enumerate(zip(cases, records)):
            counted = args.kind in ("multi", "pbch", "gate", "uci")
            counts = slot_counts(case, slot_records) if counted else None
            write_slot(out, number, case, slot_records, counts)
    statuses = np.bincount([record.status for slot_records in records
                            for record in slot_records.values()], minlength=7)
    escalated = sum(
        record.escalated for slot_records in records for record in slot_records.values()
    )
    print(f"wrote {len(cases)} slots to {args.out}, entry statuses {statuses.tolist()}, "
          f"escalated {escalated}")
    if args.kind == "uci":
        rows = [record for slot_records in records for row, record in slot_records.items()
                if row >= UCI_ROW_BASE]
        print(f"UCI jobs {len(rows)}, statuses "
              f"{np.bincount([record.status for record in rows], minlength=7).tolist()}, "
              f"found with another payload under noise {wrong_uci}")
    if pbch_sent is not None:
        rows = [record for slot_records in records for row, record in slot_records.items()
                if slot.PBCH_ROW_BASE <= row < UCI_ROW_BASE]
        below = sum(record.status == slot.NOT_FOUND and record.lsize == 0 for record in rows)
        print(f"PBCH jobs {len(rows)}, statuses "
              f"{np.bincount([record.status for record in rows], minlength=7).tolist()}, "
              f"below the floor {below}, escalated {sum(record.escalated for record in rows)}")


def run_accuracy(args):
    from . import accuracy

    return accuracy.run(count=args.count, seed=args.seed, out=args.out,
                        log=lambda line: print(line, flush=True))


# COMMAND LINE

def main(argv=None):
    parser = argparse.ArgumentParser(prog="atl_model.vectors")
    commands = parser.add_subparsers(dest="command", required=True)

    core = commands.add_parser("core", help="decoder core vectors")
    core.add_argument("--out", required=True)
    core.add_argument("--count", type=int, default=100)
    core.add_argument("--seed", type=int, default=1)
    core.add_argument("--n-log2", type=int, choices=[5, 6, 7, 8, 9])
    core.add_argument("--lsize", type=int, choices=LSIZES)
    core.add_argument("--et", type=int, choices=[0, 1])
    core.add_argument("--mode", choices=CORE_MODES, default="random")
    core.add_argument("--spread", action="store_true", help="a spread of the (A, AL) pairs")
    core.set_defaults(handler=generate_core)

    top = commands.add_parser("top", help="top-level slot cases")
    top.add_argument("--out", required=True)
    top.add_argument("--count", type=int, default=100)
    top.add_argument("--seed", type=int, default=1)
    top.add_argument("--kind", choices=["single", "multi", "mixed", "slot64", "pbch", "gate",
                                        "uci"],
                     default="single")
    top.add_argument("--al", type=int, choices=range(5), default=2,
                     help="AL code of the DCI candidate of the gate slots")
    top.add_argument("--lsize", choices=["2", "4", "8", "random"], default="8")
    top.add_argument("--et", choices=["0", "1", "random"], default="0")
    top.add_argument("--esc", choices=["0", "1", "random"], default="0")
    top.add_argument("--first-seq", type=int, default=1)
    top.set_defaults(handler=generate_top)

    accuracy_command = commands.add_parser("accuracy", help="BLER against the float peer")
    accuracy_command.add_argument("--out")
    accuracy_command.add_argument("--count", type=int, default=4000)
    accuracy_command.add_argument("--seed", type=int, default=2024)
    accuracy_command.set_defaults(handler=run_accuracy)

    if argv is None:
        argv = sys.argv[1:]
    args = parser.parse_args(argv)
    kept = [word for index, word in enumerate(argv)
            if word != "--out" and (index == 0 or argv[index - 1] != "--out")]
    args.command_line = " ".join(kept)
    return 0 if args.handler(args) is not False else 1


if __name__ == "__main__":
    sys.exit(main())
