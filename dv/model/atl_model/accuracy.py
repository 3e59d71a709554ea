import argparse
import time

import numpy as np

from . import bch, channel, decoder, peer, polar, receiver, stimulus, tables, uci

POINTS = ((40, 1), (40, 4), (100, 8))
UCI_POINTS = ((16, 432), (40, 2000), (100, 480))  # (A, E)
PBCH_CELL_IDS = 1008
PBCH_FIRST_MAX = 120
PBCH_FLOOR = 864  # reset value of the slot's floor
TARGET_BLER = 1e-2
LIMIT_BLER = 1.5e-2
CHUNK = 1000


def transmit_batch(code, count, snr_db, rng, scale=channel.NOISELESS_LLR):
    """Payloads, RNTIs and both receivers' channel LLRs for one SNR."""
    payloads = rng.integers(0, 2, (count, code.a)).astype(np.uint8)
    rntis = rng.integers(1, 0xFFF0, count)
    c_inits = rng.integers(0, 1 << 31, count)
    coded = polar.encode(code, polar.crc_attach_batch(payloads, rntis))
    scrambling = np.stack([tables.gold(int(c_init), code.e) for c_init in c_inits])
    received, sigma = channel.qpsk_awgn(coded ^ scrambling, snr_db, rng)
    sign = np.where(scrambling != 0, -1, 1)

    # Bit-exact receiver path
    stored = receiver.saturate_store(channel.quantize(received, scale))
    fixed = receiver.rate_recover(code, stored * sign)

    # Floating-point peer path
    exact = receiver.float_rate_recover(code, channel.exact_llr(received, sigma) * sign)
    return payloads, rntis, fixed, exact


def block_errors(code, count, snr_db, seed, fixed_decoder=True, float_decoder=True, lsize=8,
                 scale=channel.NOISELESS_LLR):
    rng = np.random.default_rng(seed)
    errors = {"fixed": 0, "float": 0}
    for start in range(0, count, CHUNK):
        part = min(CHUNK, count - start)
        payloads, rntis, fixed, exact = transmit_batch(code, part, snr_db, rng, scale)
        codes = [code] * part
        if fixed_decoder:
            table = np.zeros((part, decoder.SLOTS), dtype=np.int64)
            table[:, 0] = rntis
            result = decoder.decode(fixed, codes, np.full(part, lsize), table, np.ones(part, int))
            good = result.found & (result.payload[:, : code.a] == payloads).all(axis=1)
            errors["fixed"] += int((~good).sum())
        if float_decoder:
            found, payload = peer.decode_float(exact, codes, np.full(part, lsize), rntis)
            good = found & (payload[:, : code.a] == payloads).all(axis=1)
            errors["float"] += int((~good).sum())
    return errors


# PBCH POINT

def pbch_transmit_batch(code, count, snr_db, rng):
    """Payloads, L_max classes, cell identities and both receivers' LLRs of PBCH codewords."""
    payloads = rng.integers(0, 2, (count, bch.PBCH_A)).astype(np.uint8)
    cells = rng.integers(0, PBCH_CELL_IDS, count)
    phases = rng.integers(0, bch.PHASES, count)
    lmax64 = rng.integers(0, 2, count).astype(bool)
    halves = rng.integers(0, 2, count)
    firsts = rng.integers(0, PBCH_FIRST_MAX + 1, count)
    coded = np.stack([bch.encode_bch(payloads[row], int(cells[row]), 64 if lmax64[row] else 8)
                      for row in range(count)])
    scrambling = np.stack([bch.pbch_sequence(int(cells[row]), int(phases[row]))
                           for row in range(count)])
    received, sigma = channel.qpsk_awgn(coded ^ scrambling, snr_db, rng)
    stream = channel.quantize(received)

    # Bit-exact receiver path, through the packets and the store
    store = np.zeros((2, 128, bch.LLRS_PER_CCE), dtype=np.int64)
    descrambled = np.zeros((count, code.e), dtype=np.int64)
    sums = np.zeros(count, dtype=np.int64)
    for row in range(count):
        for half, cce, llrs in bch.pbch_packets(int(halves[row]), int(firsts[row]), stream[row]):
            store[half, cce] = receiver.saturate_store(llrs)
        stored = receiver.pbch_gather(store[halves[row]], int(firsts[row]), bch.PBCH_CCES)
        sums[row] = receiver.llr_magnitude_sum(stored)
        descrambled[row] = receiver.pbch_descramble(stored, int(cells[row]), int(phases[row]))
    fixed = receiver.rate_recover(code, descrambled)

    # Floating-point peer path
    sign = np.where(scrambling != 0, -1, 1)
    exact = receiver.float_rate_recover(code, channel.exact_llr(received, sigma) * sign)
    return payloads, cells, lmax64, sums, fixed, exact


def pbch_good(found, decoded, payloads, cells, lmax64):
    """Rows whose recovered payload is the one sent."""
    good = np.array(found, dtype=bool)
    for row in np.flatnonzero(good):
        payload = bch.recover_payload(decoded[row, : bch.PBCH_A], int(cells[row]), lmax64[row])
        good[row] = (payload == payloads[row]).all()
    return good


def pbch_block_errors(code, count, snr_db, seed, lsize=8):
    rng = np.random.default_rng(seed)
    errors = {"fixed": 0, "float": 0}
    for start in range(0, count, CHUNK):
        part = min(CHUNK, count - start)
        payloads, cells, lmax64, sums, fixed, exact = pbch_transmit_batch(code, part, snr_db, rng)
        codes = [code] * part
        table = np.zeros((part, decoder.SLOTS), dtype=np.int64)
        result = decoder.decode(fixed, codes, np.full(part, lsize), table, np.ones(part, int),
                                pbch=np.ones(part, dtype=bool))
        decoded = result.found & (sums >= PBCH_FLOOR)
        good = pbch_good(decoded, result.payload, payloads, cells, lmax64)
        errors["fixed"] += int((~good).sum())
        found, payload = peer.decode_float(exact, codes, np.full(part, lsize), np.zeros(part),
                                           plain_crc=True)
        good = pbch_good(found, payload, payloads, cells, lmax64)
        errors["float"] += int((~good).sum())
    return errors


# UCI POINTS

def uci_block_errors(code, count, snr_db, seed, lsize=8):
    """Both decoders on the same UCI codewords, sent in channel-interleaver order."""
    rng = np.random.default_rng(seed)
    errors = {"fixed": 0, "float": 0}
    for start in range(0, count, CHUNK):
        part = min(CHUNK, count - start)
        payloads = rng.integers(0, 2, (part, code.a)).astype(np.uint8)
        received, sigma = channel.qpsk_awgn(uci.encode(payloads, code.e), snr_db, rng)

        # Bit-exact path, through the 6-bit store
        result = uci.decode(channel.quantize(received), code.a, code.e, lsize)
        good = result.found & (result.payload[:, : code.a] == payloads).all(axis=1)
        errors["fixed"] += int((~good).sum())

        exact = uci.float_recover(channel.exact_llr(received, sigma), code)
        found, payload = peer.decode_float_uci(exact, [code] * part, np.full(part, lsize))
        good = found & (payload[:, : code.a] == payloads).all(axis=1)
        errors["float"] += int((~good).sum())
    return errors


def interpolate(snr_low, value_low, snr_high, value_high, snr):
    """Log-linear interpolation of a BLER curve."""
    floor = 1e-5
    low, high = np.log10(max(value_low, floor)), np.log10(max(value_high, floor))
    return 10 ** (low + (snr - snr_low) * (high - low) / (snr_high - snr_low))


def run_point(code, count, snr, seed, cache, log, counter=block_errors):
    """Both decoders on the same codewords and noise at one SNR."""
    key = round(snr, 3)
    if key not in cache:
        errors = counter(code, count, snr, seed + int(round(snr * 100)))
        cache[key] = (errors["float"] / count, errors["fixed"] / count)
        log(f"  A={code.a:3d} E={code.e:4d} Es/N0 {snr:6.2f} dB  "
            f"float BLER {cache[key][0]:.4f}  bit-exact BLER {cache[key][1]:.4f}")
    return cache[key]


def measure(code, count, seed, step=0.25, log=print, counter=block_errors):
    """Float BLER crossing 1e-2 and the bit-exact BLER there, on paired codewords."""
    cache = {}

    def point(snr):
        return run_point(code, count, snr, seed, cache, log, counter)

    snr = round(stimulus.reference_snr(code) * 4) / 4
    while point(snr)[0] < TARGET_BLER:
        snr -= step
    while point(snr + step)[0] >= TARGET_BLER:
        snr += step
    float_low, fixed_low = point(snr)
    float_high, fixed_high = point(snr + step)
    floor = 0.5 / count
    fraction = (np.log10(float_low) - np.log10(TARGET_BLER)) / (
        np.log10(float_low) - np.log10(max(float_high, floor))
    )
    target = snr + fraction * step
    fixed = interpolate(snr, max(fixed_low, floor), snr + step, max(fixed_high, floor), target)
    return target, fixed


def run(count=4000, seed=2024, out=None, log=print, only=None):
    """The DCI and PBCH points, or only the DCI points, the PBCH point or the UCI points."""
    lines = []
    passed = failed = 0
    points = [("dci", f"A={a:3d} AL={al:2d}", polar.construct(a, 108 * al), block_errors)
              for a, al in POINTS]
    points.append(("pbch", "PBCH A= 32", bch.pbch_code(), pbch_block_errors))
    points += [("uci", f"UCI A={a:3d} E={e:4d}", uci.code_params(a, e), uci_block_errors)
               for a, e in UCI_POINTS]
    for group, name, code, counter in points:
        if group != (only or group) or (only is None and group == "uci"):
            continue
        started = time.monotonic()
        target, fixed = measure(code, count, seed, log=log, counter=counter)
        verdict = "pass" if fixed <= LIMIT_BLER else "FAIL"
        passed += verdict == "pass"
        failed += verdict != "pass"
        line = (f"{name} N={code.size} float BLER 1e-2 at Es/N0 {target:6.2f} dB, "
                f"bit-exact BLER there {fixed:.4f} (limit {LIMIT_BLER})  {verdict}")
        log(line)
        log(f"  {time.monotonic() - started:.0f} s")
        lines.append(line)
    summary = f"{passed} passed, {failed} failed"
    log(summary)
    if out:
        with open(out, "w") as handle:
            handle.write("\n".join(lines + [summary]) + "\n")
    return failed == 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="atl_model.accuracy")
    parser.add_argument("--only", choices=("dci", "pbch", "uci"))
    parser.add_argument("--out")
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args(argv)
    return run(count=args.count, seed=args.seed, out=args.out, only=args.only,
               log=lambda line: print(line, flush=True))


if __name__ == "__main__":
    raise SystemExit(0 if main() else 1)
