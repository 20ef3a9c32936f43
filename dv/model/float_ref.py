# Float64 MMSE reference

import numpy as np

from channels import decode_noise


def noise_floor_value(code):
    mantissa, exponent = code
    return decode_noise(mantissa, exponent) if mantissa else decode_noise(1, 15)


def effective_noise(codes, floor_code):
    # Raise every variance to the noise floor, as the whitening does
    floor = noise_floor_value(floor_code)
    return np.array([max(decode_noise(m, e), floor) for m, e in codes])


def mmse(h, noise, y, nstreams=None):
    """Unbiased MMSE estimates and per-stream SINR for one tone.

    h: (chains, streams) complex on the Q15 grid, noise: per-chain variances,
    y: (chains,) rotated samples, nstreams: active streams (leading columns).
    """
    streams = h.shape[1] if nstreams is None else nstreams
    h = h[:, :streams]
    inv_noise = 1.0 / noise
    gram = (h.conj().T * inv_noise) @ h + np.eye(streams)
    inverse = np.linalg.inv(gram)
    weights = inverse @ (h.conj().T * inv_noise)
    mse = np.real(np.diag(inverse))
    sinr = 1.0 / mse - 1.0
    biased = weights @ y
    return biased / (1.0 - mse), sinr


def axis_llrs(value, bits, spacing, rho):
    count = 2 ** bits
    index = np.arange(count)
    labels = index ^ (index >> 1)
    points = spacing * (2 * index - count + 1)
    clipped = np.clip(value, points[0], points[-1])
    dist = (clipped - points) ** 2
    out = []
    for bit in range(bits - 1, -1, -1):
        ones = (labels >> bit) & 1 == 1
        out.append(rho * (dist[ones].min() - dist[~ones].min()))
    return out


def llrs(symbol, sinr, bits, llr_scale):
    """Float max-log LLRs in output units, saturated like the hardware."""
    bits_i = (bits + 1) // 2
    bits_q = bits // 2
    points_q = 2 ** bits_q if bits_q else 1
    spacing = np.sqrt(3.0 / (4 ** bits_i + points_q ** 2 - 2))
    values = axis_llrs(symbol.real, bits_i, spacing, sinr)
    if bits_q:
        values += axis_llrs(symbol.imag, bits_q, spacing, sinr)
    return np.clip(np.array(values) * llr_scale / 256.0, -128, 127)
