"""Reference model of the channel-change detector."""

MAX_CHAINS = 8
MAX_STREAMS = 4
REF_SAMPLES = 64
MAN_W = 18
CORR_FRAC_W = 14
DERATE_ONE = 256
CUT_W = 28
BANDS = 4
BIN_DERATE = (252, 248, 240, 227, 204, 170, 128)
ROLE_COMPUTE, ROLE_DETECT, ROLE_STOREH, ROLE_DROP = 0, 1, 2, 3


def recip(x, in_w=18, out_w=18, seed_w=10):
    """Table seed and one Newton step, as lgm_recip defines them."""
    seed_frac_w = seed_w + 2
    corr_frac_w = out_w + 2
    prod_frac_w = in_w + seed_frac_w
    corr_shift = prod_frac_w - corr_frac_w
    out_shift = seed_frac_w + corr_frac_w - (out_w - 1)
    index = (x >> (in_w - 1 - seed_w)) & ((1 << seed_w) - 1)
    numerator = 1 << (seed_frac_w + seed_w + 3)
    denominator = (1 << (seed_w + 1)) + 2 * index + 1
    seed = (numerator + denominator) // (2 * denominator)
    product = x * seed
    corr = ((1 << (prod_frac_w + 1)) - product + (1 << (corr_shift - 1))) >> corr_shift
    result = (seed * corr + (1 << (out_shift - 1))) >> out_shift
    return min(result, (1 << out_w) - 1)


class Float:
    """Positive value mantissa * 2^exponent with an 18-bit normalized mantissa."""

    def __init__(self, value, exponent=0, zero=False):
        length = value.bit_length()
        self.zero = zero or length == 0
        if length == 0:
            self.exponent, self.mantissa = 0, 0
        elif length >= MAN_W:
            self.exponent = exponent + length - MAN_W
            self.mantissa = value >> (length - MAN_W)
        else:
            self.exponent = exponent - (MAN_W - length)
            self.mantissa = value << (MAN_W - length)

    def __mul__(self, other):
        return Float(self.mantissa * other.mantissa, self.exponent + other.exponent,
                     self.zero or other.zero)

    def __lt__(self, other):
        if self.zero:
            return not other.zero
        if other.zero:
            return False
        if self.exponent != other.exponent:
            return self.exponent < other.exponent
        return self.mantissa < other.mantissa


def noise_float(noise):
    exponent, mantissa = noise
    return Float(mantissa, -(8 + 2 * exponent))


def signed_length(value):
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def shift(value, amount):
    return value >> amount if amount >= 0 else value << -amount


def round_corr(value, amount):
    if amount >= 0:
        wide = value << min(amount, MAN_W - 1)
    else:
        count = min(-amount, 40)
        wide = (value + (1 << (count - 1))) >> count
    if wide > 32767:
        return 32767, True
    if wide < -32768:
        return -32768, True
    return wide, False


def derate(corr_sq, ref_sq, noise_new, noise_ref, chain_mask):
    """Smallest chain derate d_n = 256 min(1, |alpha|^2 n_ref / n), as the rule states it."""
    result = DERATE_ONE
    for chain in range(MAX_CHAINS):
        if not chain_mask >> chain & 1:
            continue
        upper = noise_float(noise_ref[chain]) * corr_sq
        lower = noise_float(noise_new[chain]) * ref_sq
        if lower.zero:
            value = DERATE_ONE
        elif upper.zero:
            value = 0
        else:
            ratio = Float(upper.mantissa * recip(lower.mantissa),
                          upper.exponent - lower.exponent - (2 * MAN_W - 1))
            amount = ratio.exponent + 8
            if ratio.zero:
                value = 0
            elif amount >= 0:
                value = ratio.mantissa << amount
            else:
                value = ratio.mantissa >> -amount
        result = min(result, value, DERATE_ONE)
    return result


def residual_test(corr_re, corr_im, ref_energy, new_energy, noise_new, chain_mask, active):
    """Residual bin of rho = R / (S_a N_c n_min), the trip above 1 and the bin derate."""
    cut = max(0, max(ref_energy.bit_length(), new_energy.bit_length()) - CUT_W)
    ref, new = ref_energy >> cut, new_energy >> cut
    cut_re, cut_im = corr_re >> cut, corr_im >> cut
    residual = ref * new - cut_re * cut_re - cut_im * cut_im
    terms = [mantissa << (30 - 2 * exponent)
             for chain, (exponent, mantissa) in enumerate(noise_new) if chain_mask >> chain & 1]
    quota = Float(0)
    if terms:
        quota = Float(ref_energy) * Float(active * len(terms)) * Float(min(terms), -38)
    result = {"residual": residual, "quota": quota, "bins": [], "bin": None,
              "trip": False, "derate": DERATE_ONE}
    if residual <= 0:
        return result
    result["bins"] = [Float(residual, 2 * cut - 24 - j) for j in range(len(BIN_DERATE))]
    passing = [j for j, limit in enumerate(result["bins"]) if not quota < limit]
    if not passing:
        result["trip"] = True
    else:
        result["bin"] = passing[0]
        result["derate"] = BIN_DERATE[passing[0]]
    return result


def cell_test(corr_re, corr_im, ref_energy, cells, quota):
    """Cell trips of Y_c < X_c, each cell's gain against the job's gain."""
    lengths = [ref_energy.bit_length(), signed_length(corr_re), signed_length(corr_im)]
    for cell_re, cell_im, _ in cells:
        lengths += [signed_length(cell_re), signed_length(cell_im)]
    cut = max(0, max(lengths) - (MAN_W - 1))
    ref, cut_re, cut_im = ref_energy >> cut, corr_re >> cut, corr_im >> cut
    quota_ref = quota * Float(ref_energy)
    result = {"cut": cut, "x": [], "y": [], "trips": []}
    for cell_re, cell_im, cell_ref in cells:
        gain_re, gain_im, share = cell_re >> cut, cell_im >> cut, cell_ref >> cut
        miss_re = gain_re * ref - cut_re * share
        miss_im = gain_im * ref - cut_im * share
        block = max(signed_length(miss_re), signed_length(miss_im)) - (MAN_W - 1)
        miss_re, miss_im = shift(miss_re, block), shift(miss_im, block)
        x = Float(miss_re * miss_re + miss_im * miss_im, 2 * block + 4 * cut)
        y = quota_ref * Float(cell_ref, 25)
        result["x"].append(x)
        result["y"].append(y)
        result["trips"].append(y < x)
    result["trip"] = any(result["trips"])
    return result


def verdict(ok, corr_re, corr_im, ref_energy, new_energy, windows, noise_new, noise_ref,
            chain_mask, active, cells=()):
    """Trip decision and correction from the accumulated sums."""
    corr_thresh, gain_min, gain_max, snr_window = windows

    # Normalize the sums
    block = max(signed_length(corr_re), signed_length(corr_im)) - (MAN_W - 1)
    cm_re, cm_im = shift(corr_re, block), shift(corr_im, block)
    corr_zero = corr_re == 0 and corr_im == 0
    ref = Float(ref_energy)
    new = Float(new_energy)

    # Form the products
    corr_sq = Float(cm_re * cm_re + cm_im * cm_im, 2 * block)
    ref_sq = ref * ref
    ref_new = ref * new
    thresh = Float(corr_thresh, -16)
    low = Float(gain_min, -12)
    high = Float(gain_max, -12)
    window = Float(snr_window, -12)
    window_corr = window * corr_sq
    window_energy = window * ref_sq

    # Compare
    trip_corr = corr_sq < thresh * ref_new
    trip_gain = corr_sq < low * ref_sq or high * ref_sq < corr_sq
    trip_noise = False
    for chain in range(MAX_CHAINS):
        if not chain_mask >> chain & 1:
            continue
        nn, nr = noise_float(noise_new[chain]), noise_float(noise_ref[chain])
        if nr * window_corr < nn * ref_sq or nn * window_energy < nr * corr_sq:
            trip_noise = True
    residual = residual_test(corr_re, corr_im, ref_energy, new_energy, noise_new, chain_mask,
                             active)
    trip_residual = residual["trip"]
    cell = cell_test(corr_re, corr_im, ref_energy, cells, residual["quota"])
    trip_cell = cell["trip"]
    detail = (trip_corr, trip_gain, trip_noise, trip_residual, trip_cell)
    trip = (not ok or corr_zero or ref.zero or trip_corr or trip_gain or trip_noise
            or trip_residual or trip_cell)
    if trip:
        return {"trip": True, "corr": (16384, 0), "sat": False, "derate": DERATE_ONE,
                "detail": detail, "residual": residual, "cell": cell, "active": active}

    # Correction conj(c) * E_ref / |c|^2
    gain_inverse = Float(ref.mantissa * recip(corr_sq.mantissa),
                         ref.exponent - corr_sq.exponent - (2 * MAN_W - 1))
    amount = block + gain_inverse.exponent + CORR_FRAC_W
    corr_i, sat_i = round_corr(cm_re * gain_inverse.mantissa, amount)
    corr_q, sat_q = round_corr(-(cm_im * gain_inverse.mantissa), amount)
    packet = derate(corr_sq, ref_sq, noise_new, noise_ref, chain_mask)
    return {"trip": False, "corr": (corr_i, corr_q), "sat": sat_i or sat_q,
            "derate": packet * residual["derate"] // DERATE_ONE, "detail": detail,
            "residual": residual, "cell": cell, "active": active}


def accumulate(sums, cells, stored, entries, band, num_streams):
    """Add one sample to the job sums and to its band's cells, and tell whether it is active."""
    for index, ((ref_i, ref_q), (new_i, new_q)) in enumerate(zip(stored, entries)):
        corr_re = new_i * ref_i + new_q * ref_q
        corr_im = new_q * ref_i - new_i * ref_q
        ref_power = ref_i * ref_i + ref_q * ref_q
        sums[0] += corr_re
        sums[1] += corr_im
        sums[2] += ref_power
        sums[3] += new_i * new_i + new_q * new_q
        cell = cells[(index % num_streams) * BANDS + band]
        cell[0] += corr_re
        cell[1] += corr_im
        cell[2] += ref_power
    return any(value for entry in list(stored) + list(entries) for value in entry)


class Detector:
    """Beat-level model: sampling, reference capture and verdicts."""

    def __init__(self, num_chains=8, num_streams=4):
        self.num_chains = num_chains
        self.num_streams = num_streams
        self.ref = [[None] * REF_SAMPLES for _ in range(2)]
        self.ref_valid = [False, False]
        self.in_job = False
        self.verdicts = []

    def soft_reset(self):
        self.ref_valid = [False, False]
        self.in_job = False

    def entries(self, h):
        return [h[MAX_STREAMS * r + s] for r in range(self.num_chains)
                for s in range(self.num_streams)]

    def beat(self, tap):
        """Take one tap beat (dict of track_tap_t fields plus the detect inputs)."""
        start = not self.in_job
        valid_before = list(self.ref_valid)
        capture = tap["role"] in (ROLE_COMPUTE, ROLE_STOREH)
        detect = tap["role"] != ROLE_DROP and (tap["detect"] or tap["role"] == ROLE_DETECT)
        bank = tap["bank"]
        ref_bank = tap["detect_bank"] if tap["detect"] else bank
        if start:
            count = tap["tone_count"]
            self.stride = count >> 6 if count >= REF_SAMPLES else 1
            self.samples = REF_SAMPLES if count >= REF_SAMPLES else count
            self.expected = 0
            self.taken = 0
            self.incomplete = False
            self.sums = [0, 0, 0, 0]
            self.cells = [[0, 0, 0] for _ in range(self.num_streams * BANDS)]
            self.active = 0
            if detect:
                self.job = tap
            if capture and not tap["eoj"]:
                self.ref_valid[bank] = False

        wanted = (not tap["dummy"] and (capture or detect) and not self.incomplete
                  and self.taken < self.samples)
        if wanted and tap["tone"] == self.expected:
            entries = self.entries(tap["h"])
            if detect:
                stored = self.ref[ref_bank][self.taken] or [(0, 0)] * len(entries)
                band = BANDS * self.taken // self.samples
                if accumulate(self.sums, self.cells, stored, entries, band, self.num_streams):
                    self.active += 1
            if capture:
                self.ref[bank][self.taken] = entries
            self.taken += 1
            self.expected += self.stride
        elif wanted and tap["tone"] > self.expected:
            self.incomplete = True
        complete = not self.incomplete and self.taken == self.samples

        self.in_job = not tap["eoj"]
        if tap["eoj"] and capture:
            self.ref_valid[bank] = complete
        if tap["eoj"] and detect:
            job = self.job
            mask = job["chain_mask"] & ((1 << self.num_chains) - 1)
            result = verdict(complete and valid_before[ref_bank], *self.sums, job["windows"],
                             job["noise_eff"], job["ref_noise"], mask, self.active, self.cells)
            result["tag"] = tap["tag"]
            self.verdicts.append(result)
            return result
        return None
