# Channel-change detector arithmetic

from dataclasses import dataclass

from arith_common import lgm_recip

SAMPLES = 64
ONE = (16384, 0)
FULL_DERATE = 256
RESIDUAL_BITS = 28

# Residual derate of rho's bins j = 0 .. 6, floor(256 / (1 + 2^(j - 6)))
RESIDUAL_DERATE = (252, 248, 240, 227, 204, 170, 128)


@dataclass
class Verdict:
    trip: bool
    corr: tuple
    saturated: bool = False
    derate: int = FULL_DERATE


@dataclass
class Float:
    zero: bool
    exp: int
    mant: int


def sample_tones(tone_count):
    if tone_count >= SAMPLES:
        stride = tone_count >> 6
        return [index * stride for index in range(SAMPLES)]
    return list(range(tone_count))


def collect(tones, tone_count, closed_early):
    """Return (samples in order, complete) for a job that tapped the given tone positions."""
    wanted = sample_tones(tone_count)
    taken = []
    incomplete = False
    for tone in tones:
        if incomplete or len(taken) >= len(wanted):
            break
        if tone == wanted[len(taken)]:
            taken.append(tone)
        elif tone > wanted[len(taken)]:
            incomplete = True
    complete = not incomplete and len(taken) == len(wanted) and not closed_early
    return taken, complete


def to_float(value, shift):
    if value == 0:
        return Float(True, 0, 0)
    length = value.bit_length()
    if length >= 18:
        return Float(False, shift + length - 18, value >> (length - 18))
    return Float(False, shift - (18 - length), value << (18 - length))


def fmul(x, y):
    product = to_float(x.mant * y.mant, x.exp + y.exp)
    if x.zero or y.zero:
        return Float(True, product.exp, product.mant)
    return product


def less(x, y):
    if x.zero:
        return not y.zero
    if y.zero:
        return False
    return (x.exp, x.mant) < (y.exp, y.mant)


def noise_float(code):
    mantissa, exponent = code
    return to_float(mantissa, -8 - 2 * exponent)


def signed_bits(value):
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def job_sums(reference, fresh):
    """C_re, C_im, E_ref and E_new of a job, exact, over its samples and every entry."""
    c_re = c_im = e_ref = e_new = 0
    for a_tone, b_tone in zip(reference, fresh):
        for r in range(8):
            for s in range(4):
                a_i, a_q = a_tone[r][s]
                b_i, b_q = b_tone[r][s]
                c_re += b_i * a_i + b_q * a_q
                c_im += b_q * a_i - b_i * a_q
                e_ref += a_i * a_i + a_q * a_q
                e_new += b_i * b_i + b_q * b_q
    return c_re, c_im, e_ref, e_new


def cell_sums(reference, fresh):
    """C_re, C_im and E_ref of every cell of stream column s and band b, keyed (s, b), and the count S_a of
    samples in which some entry of either estimate is nonzero."""
    cells = {(s, band): [0, 0, 0] for s in range(4) for band in range(4)}
    active = 0
    for j, (a_tone, b_tone) in enumerate(zip(reference, fresh)):
        band = 4 * j // len(fresh)
        carried = False
        for r in range(8):
            for s in range(4):
                a_i, a_q = a_tone[r][s]
                b_i, b_q = b_tone[r][s]
                cell = cells[s, band]
                cell[0] += b_i * a_i + b_q * a_q
                cell[1] += b_q * a_i - b_i * a_q
                cell[2] += a_i * a_i + a_q * a_q
                carried = carried or a_i or a_q or b_i or b_q
        active += bool(carried)
    return cells, active


def detect(reference, fresh, ref_noise, new_noise, bank_active, cfg, ok):
    """Verdict from two lists of sampled 8x4 (re, im) matrices and the effective (m, e) noise codes."""
    if not ok:
        return Verdict(True, ONE)

    # Exact sums over samples and entries
    c_re, c_im, e_ref, e_new = job_sums(reference, fresh)
    if (c_re == 0 and c_im == 0) or e_ref == 0:
        return Verdict(True, ONE)

    # Block-normalize C
    k = max(signed_bits(c_re), signed_bits(c_im)) - 17
    if k >= 0:
        cn_re, cn_im = c_re >> k, c_im >> k
    else:
        cn_re, cn_im = c_re << -k, c_im << -k

    b = to_float(cn_re * cn_re + cn_im * cn_im, 2 * k)
    a = to_float(e_ref, 0)
    n = to_float(e_new, 0)
    a2 = fmul(a, a)
    an = fmul(a, n)
    threshold = to_float(cfg["corr_thresh"], -16)
    gain_min = to_float(cfg["gain_min"], -12)
    gain_max = to_float(cfg["gain_max"], -12)
    window = to_float(cfg["snr_window"], -12)

    # Correlation, gain and noise tests
    trip = less(b, fmul(threshold, an))
    trip = trip or less(b, fmul(gain_min, a2)) or less(fmul(gain_max, a2), b)
    for r in range(8):
        if trip:
            break
        if not bank_active[r]:
            continue
        noise = noise_float(new_noise[r])
        noise_ref = noise_float(ref_noise[r])
        if less(fmul(noise_ref, fmul(window, b)), fmul(noise, a2)):
            trip = True
        elif less(fmul(noise, fmul(window, a2)), fmul(noise_ref, b)):
            trip = True
    # Residual and cell tests against the noise of the samples that carry an estimate
    cells, active = cell_sums(reference, fresh)
    limit = noise_limit(a, active, new_noise, bank_active)
    residual_over, residual_derate = residual_test(c_re, c_im, e_ref, e_new, limit)
    if trip or residual_over or cell_test(cells, c_re, c_im, e_ref, a, limit):
        return Verdict(True, ONE)

    # Correction 1/alpha = conj(c) E_ref / |c|^2
    recip = lgm_recip(b.mant, 18, 18, 10)
    g = to_float(a.mant * recip, a.exp - b.exp - 35)
    q = k + g.exp + 14
    saturated = False
    out = []
    for p in (cn_re * g.mant, -(cn_im * g.mant)):
        if q >= 0:
            p <<= min(q, 17)
        else:
            shift = min(-q, 40)
            p = (p + (1 << (shift - 1))) >> shift
        if p > 32767 or p < -32768:
            saturated = True
            p = max(-32768, min(32767, p))
        out.append(p)

    # SINR derate of the packet over its taking-part chains, then for its residual
    noise_derate = FULL_DERATE
    for r in range(8):
        if bank_active[r]:
            u = fmul(noise_float(ref_noise[r]), b)
            t = fmul(noise_float(new_noise[r]), a2)
            noise_derate = min(noise_derate, chain_derate(u, t))
    derate = noise_derate * residual_derate >> 8
    return Verdict(False, (out[0], out[1]), saturated, derate)


def noise_limit(a, samples, new_noise, bank_active):
    """Q = A S_a N_c nmin 2^-38 from the quietest taking-part chain, zero without a chain, noise or sample."""
    terms = [new_noise[r][0] << (30 - 2 * new_noise[r][1]) for r in range(8) if bank_active[r]]
    if not terms or not samples:
        return Float(True, 0, 0)
    return fmul(fmul(a, to_float(samples * len(terms), 0)), to_float(min(terms), -38))


def residual_test(c_re, c_im, e_ref, e_new, q):
    """Return (trip, d_x) from rho = R / (S_a N_c n_min), with R = E_new - |C|^2 / E_ref.

    The trip is rho above 1, and d_x the derate of the smallest bin j with rho <= 2^(j - 6)."""
    # Cut the sums under one shift
    cut = max(0, max(e_ref.bit_length(), e_new.bit_length()) - RESIDUAL_BITS)
    ra, rb = e_ref >> cut, e_new >> cut
    xr, xi = c_re >> cut, c_im >> cut
    d = ra * rb - xr * xr - xi * xi
    if d <= 0:
        return False, FULL_DERATE

    # Compare one mantissa under the exponent of each bin
    level = to_float(d, 2 * cut - 24)
    for j, derate in enumerate(RESIDUAL_DERATE):
        if not less(q, Float(False, level.exp - j, level.mant)):
            return False, derate
    return True, FULL_DERATE


def cell_test(cells, c_re, c_im, e_ref, a, q):
    """Trip when the gain that fits one cell removes more than S_a N_c n_min / 32 of the residual."""
    # Cut the job's and the cells' sums under one shift
    widths = [e_ref.bit_length(), signed_bits(c_re), signed_bits(c_im)]
    widths += [signed_bits(value) for cell in cells.values() for value in cell[:2]]
    cut = max(0, max(widths) - 17)
    whole = e_ref >> cut
    job_re, job_im = c_re >> cut, c_im >> cut
    limit = fmul(q, a)
    for cell_re, cell_im, cell_ref in cells.values():
        # |C_c E_ref - C E_ref,c|^2 against the limit times E_ref,c E_ref^2
        part = cell_ref >> cut
        u_re = (cell_re >> cut) * whole - job_re * part
        u_im = (cell_im >> cut) * whole - job_im * part
        shift = max(signed_bits(u_re), signed_bits(u_im)) - 17
        if shift >= 0:
            u_re, u_im = u_re >> shift, u_im >> shift
        else:
            u_re, u_im = u_re << -shift, u_im << -shift
        if less(fmul(limit, to_float(cell_ref, 25)), to_float(u_re * u_re + u_im * u_im, 2 * shift + 4 * cut)):
            return True
    return False


def chain_derate(u, t):
    """Q8 derate min(1, u / t) of one chain, with u = n_ref B and t = n A2."""
    if t.zero:
        return FULL_DERATE
    if u.zero:
        return 0
    recip = lgm_recip(t.mant, 18, 18, 10)
    z = to_float(u.mant * recip, u.exp - t.exp - 35)
    if z.zero:
        return 0
    shift = z.exp + 8
    value = z.mant << shift if shift >= 0 else z.mant >> -shift
    return min(FULL_DERATE, value)
