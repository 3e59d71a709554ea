import argparse
import sys

import numpy as np

from atl_model import decoder, fastnode, polar, uci, vectors

LSIZES = (2, 4, 8)
SIZES = (32, 64, 128, 256, 512)
E_LIMIT = 1200  # longer repetitions give the same mother code
# K = 25 with the weight-bit PC position, where two of the PC leaves follow information leaves
WEIGHT_CASE = (19, 300)


def candidates(size):
    """Valid (A, E) pairs of one mother code size, with and without PC bits."""
    with_pc = []
    without_pc = []
    for a in range(uci.A_MIN, uci.A_MAX + 1):
        for e in range(a, E_LIMIT + 1):
            code = uci.code_params(a, e)
            if code.invalid or code.size != size:
                continue
            (with_pc if code.n_pc else without_pc).append((a, e))
    return with_pc, without_pc


def pc_after_info(code):
    cons = code.cons if isinstance(code, Planted) else uci.construction(code)
    leaves = np.flatnonzero(cons.pc)
    return any(leaf > 0 and not cons.frozen[leaf - 1] for leaf in leaves)


def node_words(cons):
    """Node words as the construction cache gives them, no class over a PC leaf."""
    size = cons.frozen.size
    groups = size // fastnode.NODE_MAX
    words = np.zeros(groups, dtype=np.int64)
    shift = 0
    for level in range(1, fastnode.NODE_MAX_LOG2 + 1):
        classes = fastnode.node_classes(cons.frozen, level)
        holds_pc = cons.pc.reshape(-1, 1 << level).any(axis=1)
        classes = np.where(holds_pc, fastnode.SPLIT, classes).reshape(groups, -1)
        for entry in range(classes.shape[1]):
            words |= classes[:, entry] << shift
            shift += fastnode.CODE_BITS
    return words


def channel(rng, code, kind):
    """Stream LLRs of a random payload: clean, noisy or noise alone."""
    payload = rng.integers(0, 2, (1, code.a)).astype(np.uint8)
    bits = uci.encode(payload, code.e)[0].astype(np.int64)
    if kind == "noise":
        llrs = rng.normal(0.0, 10.0, code.e)
    else:
        sigma = {"clean": 0.3, "noisy": float(rng.uniform(0.7, 1.4))}[kind]
        y = (1 - 2 * bits) + rng.normal(0.0, sigma, code.e)
        llrs = y * 4.0 / sigma
    llrs = np.clip(np.round(llrs), -31, 31).astype(np.int64)
    chan, _ = uci.recover(llrs[None, :], code)
    return chan[0]


class Planted:
    """A code with planted information blocks and PC leaves, outside the construction.

    Any K may carry PC leaves here. One PC leaf m follows a rate-1 node of eight leaves, which
    holds leaf m - 5 and comes right after a rate-1 node of sixteen leaves. With enough
    information bits left, the CRC unit takes longer to refill its window after the sixteen
    bits than the walk takes to reach the PC leaf, so the PC leaf must wait for the commit of
    the eight bits, one of which toggles the register bit that it reads.
    """

    def __init__(self, rng, n_log2):
        size = 1 << n_log2
        self.n_log2 = n_log2
        self.size = size
        self.a = int(rng.integers(uci.A_MIN + 24, min(size // 2, uci.A_MAX)))
        self.crc_width = uci.crc_width(self.a)
        self.k = self.a + self.crc_width
        self.n_pc = uci.PC_COUNT
        self.n_wm = 0
        info = np.zeros(size, dtype=bool)
        pc = np.zeros(size, dtype=bool)
        group = int(rng.integers(size // 16 - 2))
        info[16 * group : 16 * group + 24] = True
        pc[16 * group + 24] = True
        while info.sum() < self.k:
            block = min(int(rng.choice([1, 2, 4, 8, 16])), size // 2)
            start = int(rng.integers(size // block)) * block
            for leaf in range(start, start + block):
                if info.sum() < self.k and not pc[leaf]:
                    info[leaf] = True

        # PC leaves right after an information block where one is free, else anywhere
        after = np.flatnonzero(~info[1:] & info[:-1] & ~pc[1:]) + 1
        rng.shuffle(after)
        for leaf in after[: uci.PC_COUNT - 1]:
            pc[leaf] = True
        while pc.sum() < uci.PC_COUNT:
            leaf = int(rng.integers(size))
            if not info[leaf]:
                pc[leaf] = True
        self.cons = uci.UciConstruction(~info, pc, np.flatnonzero(info))

    def channel(self, rng):
        payload = rng.integers(0, 2, (1, self.a)).astype(np.uint8)
        u = uci.pc_precode(uci.attach_crc(payload), self.cons)
        x = polar.polar_transform(u)[0].astype(np.int64)
        sigma = float(rng.uniform(0.3, 1.2))
        y = (1 - 2 * x) + rng.normal(0.0, sigma, self.size)
        return np.clip(np.round(y * 16.0 / sigma), -127, 127).astype(np.int64)


def planted_decode(codes, channels, lsizes, ets):
    """Model results of planted codes of one size, through the list decoder itself."""
    frozen = np.stack([code.cons.frozen for code in codes])
    pc = np.stack([code.cons.pc for code in codes])
    coded = np.full(frozen.shape, -1, dtype=np.int64)
    for row, code in enumerate(codes):
        coded[row, code.cons.info] = np.arange(code.k)
    count = len(codes)
    list_decoder = decoder.ListDecoder(
        np.stack(channels), frozen, coded, np.array([code.a for code in codes]),
        np.array(lsizes), np.zeros((count, decoder.SLOTS), dtype=np.int64),
        np.ones(count, dtype=np.int64), trace=True, early_termination=np.array(ets, dtype=bool),
        uci_crc=np.array([code.crc_width for code in codes]), pc=pc)
    return list_decoder.run()


def write_case(out, case_id, code, chan, lsize, et, result, column):
    cons = code.cons if isinstance(code, Planted) else uci.construction(code)
    trace = result.trace
    out.write(f"case {case_id}\n")
    out.write(f"job {code.n_log2} {code.a} {code.k} {lsize} {et} 00 " + " ".join(["0000"] * 8)
              + "\n")
    out.write("uci 1\n")
    out.write("chan " + " ".join(str(int(value)) for value in chan) + "\n")
    out.write("frozen " + "".join(str(int(value)) for value in cons.frozen) + "\n")
    out.write("pc " + "".join(str(int(value)) for value in cons.pc) + "\n")
    out.write("nodes " + " ".join(f"{int(word):012x}" for word in node_words(cons)) + "\n")
    out.write("pi " + " ".join(str(j) for j in range(code.k)) + "\n")
    for step in range(int(result.steps[column])):
        live = trace["live"][step, column]
        live_bits = sum(1 << slot for slot in range(8) if live[slot])
        decided = trace["bits"][step, column]
        bit_field = sum(int(decided[slot]) << slot for slot in range(8))
        parents = " ".join(str(int(value)) for value in trace["parent"][step, column])
        metrics = " ".join(str(int(value)) for value in trace["pm"][step, column])
        out.write(
            f"step {step} {int(trace['kind'][step, column])} {int(trace['leaf'][step, column])} "
            f"{int(trace['level'][step, column])} {live_bits:02x} {parents} {bit_field:02x} "
            f"{metrics} {int(trace['offset'][step, column])}\n"
        )
    out.write(
        f"result {int(result.found[column])} {int(result.rnti_idx[column])} "
        f"{vectors.payload_hex(result.payload[column])} {int(result.metric[column])} "
        f"{int(result.esc_valid[column])} {int(result.esc_metric[column])}\n"
    )
    out.write("end\n")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=4, help="cases per N and list size")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--n-max", type=int, default=512)
    parser.add_argument("--l-max", type=int, default=8)
    parser.add_argument("--planted", type=int, default=8, help="planted codes per list size")
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    sizes = [size for size in SIZES if size <= args.n_max]
    lsizes = [lsize for lsize in LSIZES if lsize <= args.l_max]
    cases = []
    for size in sizes:
        with_pc, without_pc = candidates(size)
        for lsize in lsizes:
            for index in range(args.count):
                # Codes with PC bits where this N has them, and a CRC11 code now and then
                pool = with_pc if with_pc and (index % 4 != 3 or not without_pc) else without_pc
                a, e = pool[int(rng.integers(len(pool)))]
                if size == 256 and index == 0:
                    a, e = WEIGHT_CASE
                kind = ("clean", "noisy", "noisy", "noise")[index % 4]
                code = uci.code_params(a, e)
                cases.append((code, channel(rng, code, kind), lsize, int(rng.integers(0, 2))))

    # Planted codes place PC leaves behind information blocks, so that some wait for the CRC
    # commit of the block before them
    for lsize in lsizes:
        for _ in range(args.planted):
            size = int(rng.choice([size for size in sizes if 128 <= size <= 256]))
            code = Planted(rng, size.bit_length() - 1)
            cases.append((code, code.channel(rng), lsize, int(rng.integers(0, 2))))

    # Model results, one mother code size per call
    results = [None] * len(cases)
    for size in sizes:
        for planted in (False, True):
            members = [i for i, case in enumerate(cases)
                       if case[0].size == size and isinstance(case[0], Planted) == planted]
            if not members:
                continue
            codes = [cases[i][0] for i in members]
            channels = [cases[i][1] for i in members]
            lsize = [cases[i][2] for i in members]
            ets = [bool(cases[i][3]) for i in members]
            if planted:
                result = planted_decode(codes, channels, lsize, ets)
            else:
                result = uci.decode_channels(np.stack(channels), codes, np.array(lsize),
                                             np.array(ets), trace=True)
            for column, index in enumerate(members):
                results[index] = (result, column)

    counts = {"found": 0, "not found": 0, "with PC": 0, "weight bit": 0, "PC after info": 0,
              "planted": 0}
    with open(args.out, "w") as out:
        out.write(f"# UCI core vectors, seed {args.seed}\n")
        for index, (code, chan, lsize, et) in enumerate(cases):
            result, column = results[index]
            write_case(out, 2000 + index, code, chan, lsize, et, result, column)
            counts["found" if result.found[column] else "not found"] += 1
            counts["with PC"] += int(code.n_pc > 0)
            counts["weight bit"] += int(code.n_wm > 0 and code.k == uci.PC_K_MAX)
            counts["PC after info"] += int(code.n_pc > 0 and pc_after_info(code))
            counts["planted"] += int(isinstance(code, Planted))
    print(f"wrote {len(cases)} UCI core cases to {args.out}: "
          + ", ".join(f"{value} {name}" for name, value in counts.items()))
    missing = [name for name, value in counts.items() if value == 0]
    if missing:
        print("UCI core vectors: none " + ", none ".join(missing), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
