import hashlib

import numpy as np

from .construct import CCE_VALUES
from .encode import encode_dci

QPSK_AMPLITUDE = np.sqrt(0.5)
SOFT_MIN = -32
SOFT_MAX = 31
SOFT_RMS = 5.0


def named_rng(*names):
    """Generator seeded from a readable name such as 'smoke/7/noise'."""
    text = "/".join(str(n) for n in names)
    digest = hashlib.sha256(text.encode()).digest()
    return np.random.Generator(np.random.PCG64(int.from_bytes(digest[:16], "little")))


def noise_sigma(es_n0_db):
    return np.sqrt(10.0 ** (-es_n0_db / 10.0) / 2.0)


def transmit(bits, es_n0_db, rng):
    """Real and imaginary parts of QPSK over AWGN, one value per coded bit, Es = 1."""
    signal = QPSK_AMPLITUDE * (1.0 - 2.0 * np.asarray(bits, dtype=np.float64))
    return signal + noise_sigma(es_n0_db) * rng.standard_normal(signal.size)


def noise_only(count, es_n0_db, rng):
    return noise_sigma(es_n0_db) * rng.standard_normal(count)


def soft_gain(es_n0_db, rms=SOFT_RMS):
    return rms / np.sqrt(QPSK_AMPLITUDE ** 2 + noise_sigma(es_n0_db) ** 2)


def quantize(received, es_n0_db, rms=SOFT_RMS):
    scaled = np.rint(np.asarray(received) * soft_gain(es_n0_db, rms))
    return np.clip(scaled, SOFT_MIN, SOFT_MAX).astype(np.int64)


def channel_llr(received, es_n0_db):
    sigma = noise_sigma(es_n0_db)
    return 2.0 * QPSK_AMPLITUDE * np.asarray(received) / sigma ** 2


class Occasion:
    """Soft values of one occasion: noise everywhere, DCIs placed on their CCEs."""

    def __init__(self, num_cce, es_n0_db, rng):
        self.num_cce = num_cce
        self.es_n0_db = es_n0_db
        self.rng = rng
        self.values = quantize(noise_only(CCE_VALUES * num_cce, es_n0_db, rng), es_n0_db)

    def place_dci(self, first_cce, al_log2, payload, rnti, es_n0_db=None):
        """Each DCI is quantized with the gain of its own Es/N0."""
        es_n0_db = self.es_n0_db if es_n0_db is None else es_n0_db
        bits = encode_dci(payload, rnti, al_log2)
        start = CCE_VALUES * first_cce
        self.values[start: start + bits.size] = quantize(transmit(bits, es_n0_db, self.rng), es_n0_db)
        return bits

    def set_cce(self, cce, values):
        self.values[CCE_VALUES * cce: CCE_VALUES * (cce + 1)] = values
