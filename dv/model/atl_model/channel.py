import numpy as np

from . import tables

NOISELESS_LLR = 4.0


def scramble(bits, c_init):
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ tables.gold(c_init, bits.shape[-1])


def qpsk_awgn(bits, snr_db, rng):
    """Received QPSK components for bits b(2i), b(2i+1), unit symbol energy, Es/N0 in dB."""
    bits = np.asarray(bits, dtype=np.float64)
    amplitude = (1.0 - 2.0 * bits) / np.sqrt(2.0)
    sigma = np.sqrt(0.5 * 10.0 ** (-snr_db / 10.0))
    return amplitude + sigma * rng.standard_normal(bits.shape), sigma


def exact_llr(received, sigma):
    return 2.0 * np.sqrt(2.0) * received / (2.0 * sigma**2)


def quantize(received, noiseless=NOISELESS_LLR):
    """8-bit stream LLRs, a noiseless component maps to +-noiseless."""
    values = np.rint(np.asarray(received) * noiseless * np.sqrt(2.0))
    return np.clip(values, -tables.LLR_MAX, tables.LLR_MAX).astype(np.int64)
