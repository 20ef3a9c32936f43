# Seeded test channels

import zlib

import numpy as np

COND_BINS = (10, 30, 100, 1000, 10000)
SNR_POINTS = (0, 10, 20, 30, 40)
CHAIN_COUNT = 8
STREAM_COUNT = 4
ENTRY_RMS = 2.0 ** -3


def rng_for(name):
    # Derive a generator from a readable seed name
    return np.random.default_rng(zlib.crc32(name.encode()))


def quantize_q15(values):
    scale = 2.0 ** 15
    real = np.clip(np.floor(values.real * scale + 0.5), -scale, scale - 1)
    imag = np.clip(np.floor(values.imag * scale + 0.5), -scale, scale - 1)
    return (real + 1j * imag) / scale


def respread(h, cond, weak_only):
    # Replace the singular values, keeping both singular bases
    u, _, vh = np.linalg.svd(h, full_matrices=False)
    if weak_only:
        sv = np.ones(h.shape[-1])
        sv[-1] = 1.0 / cond
    else:
        sv = np.logspace(0.0, -np.log10(cond), h.shape[-1])
    out = u @ (sv[:, None] * vh)
    return out * (ENTRY_RMS * np.sqrt(out.size) / np.linalg.norm(out))


def spread_weak(rng, cond, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    # Give H a random left basis and a DFT right basis with random phases
    draw = (rng.standard_normal((chains, streams)) + 1j * rng.standard_normal((chains, streams))) / np.sqrt(2)
    left, _, _ = np.linalg.svd(draw, full_matrices=False)
    index = np.arange(streams)
    right = np.exp(-2j * np.pi * np.outer(index, index) / streams) / np.sqrt(streams)
    right = right * np.exp(2j * np.pi * rng.random(streams))[:, None] * np.exp(2j * np.pi * rng.random(streams))[None, :]

    # Keep both ends at 1 and 1 / cond and draw the middle values between them
    middle = [cond ** -rng.uniform(0.2, 0.8) for _ in range(streams - 2)]
    values = np.array([1.0] + middle + [1.0 / cond])[:streams]
    out = left @ (values[:, None] * right.conj().T)
    return out * (ENTRY_RMS * np.sqrt(out.size) / np.linalg.norm(out))


def rayleigh(rng, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    return (rng.standard_normal((chains, streams)) + 1j * rng.standard_normal((chains, streams))) / np.sqrt(2)


def channel_set(count, cond, seed, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    # Alternate log-spaced spreads and one weak direction
    rng = rng_for(f"{seed}_cond{cond}")
    out = np.empty((count, chains, streams), dtype=complex)
    for index in range(count):
        out[index] = quantize_q15(respread(rayleigh(rng, chains, streams), cond, index % 2 == 1))
    return out


def encode_noise(value):
    # Largest exponent whose mantissa fits 8 bits: value = m * 2^(-8 - 2e)
    if value <= 0:
        return 0, 0
    best = (min(255, int(np.floor(value * 2.0 ** 8 + 0.5))), 0)
    for exponent in range(1, 16):
        mantissa = int(np.floor(value * 2.0 ** (8 + 2 * exponent) + 0.5))
        if mantissa > 255:
            break
        best = (mantissa, exponent)
    return best


def decode_noise(mantissa, exponent):
    return mantissa * 2.0 ** (-8 - 2 * exponent)


def noise_for_snr(h, snr_db):
    # Per-chain noise variance for the mean received power per chain
    power = np.sum(np.abs(h) ** 2, axis=(-2, -1)) / h.shape[-2]
    values = power / 10.0 ** (snr_db / 10.0)
    return np.array([decode_noise(*encode_noise(v)) for v in values])
