import numpy as np

from . import channel, decoder, peer, polar, receiver, stimulus, tables

POINTS = ((40, 1), (40, 4), (100, 8))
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


def interpolate(snr_low, value_low, snr_high, value_high, snr):
    """Log-linear interpolation of a BLER curve."""
    floor = 1e-5
    low, high = np.log10(max(value_low, floor)), np.log10(max(value_high, floor))
    return 10 ** (low + (snr - snr_low) * (high - low) / (snr_high - snr_low))


def run_point(code, count, snr, seed, cache, log):
    """Both decoders on the same codewords and noise at one SNR."""
    key = round(snr, 3)
    if key not in cache:
        errors = block_errors(code, count, snr, seed + int(round(snr * 100)))
        cache[key] = (errors["float"] / count, errors["fixed"] / count)
        log(f"  A={code.a:3d} E={code.e:4d} Es/N0 {snr:6.2f} dB  "
            f"float BLER {cache[key][0]:.4f}  bit-exact BLER {cache[key][1]:.4f}")
    return cache[key]


def measure(code, count, seed, step=0.25, log=print):
    """Float BLER crossing 1e-2 and the bit-exact BLER there, on paired codewords."""
    cache = {}
    snr = round(stimulus.reference_snr(code) * 4) / 4
    while run_point(code, count, snr, seed, cache, log)[0] < TARGET_BLER:
        snr -= step
    while run_point(code, count, snr + step, seed, cache, log)[0] >= TARGET_BLER:
        snr += step
    float_low, fixed_low = run_point(code, count, snr, seed, cache, log)
    float_high, fixed_high = run_point(code, count, snr + step, seed, cache, log)
    floor = 0.5 / count
    fraction = (np.log10(float_low) - np.log10(TARGET_BLER)) / (
        np.log10(float_low) - np.log10(max(float_high, floor))
    )
    target = snr + fraction * step
    fixed = interpolate(snr, max(fixed_low, floor), snr + step, max(fixed_high, floor), target)
    return target, fixed


def run(count=4000, seed=2024, out=None, log=print):
    lines = []
    passed = failed = 0
    for a, al in POINTS:
        code = polar.construct(a, 108 * al)
        target, fixed = measure(code, count, seed, log=log)
        verdict = "pass" if fixed <= LIMIT_BLER else "FAIL"
        passed += verdict == "pass"
        failed += verdict != "pass"
        line = (f"A={a:3d} AL={al:2d} N={code.size} float BLER 1e-2 at Es/N0 {target:6.2f} dB, "
                f"bit-exact BLER there {fixed:.4f} (limit {LIMIT_BLER})  {verdict}")
        log(line)
        lines.append(line)
    summary = f"{passed} passed, {failed} failed"
    log(summary)
    if out:
        with open(out, "w") as handle:
            handle.write("\n".join(lines + [summary]) + "\n")
    return failed == 0
