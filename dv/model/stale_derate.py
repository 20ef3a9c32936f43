#!/usr/bin/env python3
# Derates for the soft bits of reuse packets

import argparse
import sys

import numpy as np

import arith_back
import arith_track
import float_ref
import gen_cases as gc
import lgm_model as lm
from accuracy import LLR_MARGIN, X_HAT_LIMIT
from arith_wgen import ufloat12_value
from channels import decode_noise, encode_noise, quantize_q15

CANDIDATES = ("none", "gain_noise", "packet", "packet18", "tone", "cap")
FULL_SCALE = 2.0 ** 30
SNR_DB = 25
DRIFTS = ("correlation", "gain", "noise", "combined")


def clean_case(name, policy, windows, estimate_error, snr_db=SNR_DB):
    """Reuse windows whose packets keep the source channel and noise, each with a new common phase turn.

    estimate_error is the variance of an independent error on every estimate entry, relative to the noise."""
    case = gc.Case(name, gc.FULL, "clean reuse packets")
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    case.ru(0, 0, 0, 16, 4, 4)
    case.ru(0, 1, 16, 16, 2, 6)
    streams = [4] * 16 + [2] * 16
    base = gc.full_channels(case.rng, 32)
    codes = [encode_noise(v) for v in gc.snr_noise(base, snr_db)]
    noise = decode_noise(*codes[0])

    # Send every packet through the turned channel, then replace its estimates when they carry an error
    for index in range(13):
        turn = np.exp(1j * case.rng.uniform(-np.pi, np.pi))
        h = quantize_q15(turn * base)
        case.packet(1 + index, h, None, 4, symbols=1, noise_codes=codes, policy=policy, nw_code=1,
                    streams=streams)
        if estimate_error:
            draw = case.rng.standard_normal(h.shape) + 1j * case.rng.standard_normal(h.shape)
            estimate = quantize_q15(h + draw * np.sqrt(estimate_error * noise / 2))
            for tone in range(32):
                tuser, last, _ = case.chest[-32 + tone]
                rows = [gc.to_q15(estimate[tone, r, :]) for r in range(8)]
                case.chest[-32 + tone] = (tuser, last, lm.pack_chest(rows))
    return case


def run_case(case):
    model = lm.Model(case.config)
    for op, addr, value in case.apb:
        if op == "W":
            model.apb_write(addr, value)
    outputs = model.run(case.descs, case.chest, case.data)
    return model, outputs


def detector_sums(packet):
    """Exact C, E_ref and E_new of the detector, the sample count and the noise of both packets."""
    live = packet.read
    reference = np.array([[complex(*entry) for row in tone for entry in row] for tone in live.reference])
    fresh = np.array([[complex(*entry) for row in tone for entry in row] for tone in packet.bank.reference])
    c = np.sum(fresh * reference.conj())
    e_ref = np.sum(np.abs(reference) ** 2)
    e_new = np.sum(np.abs(fresh) ** 2)
    chains = [r for r in range(8) if live.active[r]]
    n_ref = np.array([decode_noise(*live.noise_eff[r]) for r in chains])
    n_new = np.array([decode_noise(*packet.whitening.eff[r]) for r in chains])
    return c, e_ref, e_new, len(live.reference), n_ref, n_new


def float_value(number):
    return 0.0 if number.zero else number.mant * 2.0 ** number.exp


def packet_terms(packet):
    """Return (n / (|alpha|^2 n_ref), shape term of the packet, (1 - rho) / rho, rho, shape term from the
    verdict's own floats)."""
    c, e_ref, e_new, samples, n_ref, n_new = detector_sums(packet)
    gain = abs(c) ** 2 / e_ref ** 2
    rho = abs(c) ** 2 / (e_ref * e_new)
    beta = max(0.0, 1 / rho - 1)
    rise = np.max(n_new / n_ref)
    snr_bank = e_ref / (FULL_SCALE * samples * len(n_ref) * np.min(n_ref))

    # Repeat the difference with the 18-bit floats of the verdict, where A N - B cancels
    c_re, c_im = int(c.real), int(c.imag)
    k = max(arith_track.signed_bits(c_re), arith_track.signed_bits(c_im)) - 17
    cn_re, cn_im = (c_re >> k, c_im >> k) if k >= 0 else (c_re << -k, c_im << -k)
    b = arith_track.to_float(cn_re * cn_re + cn_im * cn_im, 2 * k)
    an = arith_track.fmul(arith_track.to_float(int(e_ref), 0), arith_track.to_float(int(e_new), 0))
    beta18 = max(0.0, float_value(an) - float_value(b)) / float_value(b)
    return rise / gain, beta * snr_bank, beta, rho, beta18 * snr_bank


def derate_codes(candidate, terms, sinr_words):
    """Q8 derate per stream for one tone, 256 for none."""
    inverse_gain, shape_packet, beta, _, shape18 = terms
    codes = []
    for word in sinr_words:
        sinr = ufloat12_value(word)
        if candidate == "none" or sinr == 0:
            value = 1.0
        elif candidate == "gain_noise":
            value = 1 / max(1.0, inverse_gain)
        elif candidate == "packet":
            value = 1 / max(1.0, inverse_gain + shape_packet)
        elif candidate == "packet18":
            value = 1 / max(1.0, inverse_gain + shape18)
        elif candidate == "tone":
            value = 1 / max(1.0, inverse_gain + beta * sinr)
        else:
            value = min(1 / max(1.0, inverse_gain), 1 / (beta * sinr) if beta > 0 else 1.0)
        codes.append(min(256, int(np.floor(256 * value))))
    return codes


def demap(x_hat, sinr, reason, nstreams, bits, ill_derate, llr_scale, codes):
    lanes = [[0] * 12 for _ in range(4)]
    inv_a = arith_back.CONSTELLATION[bits][0]
    m_i, m_q = arith_back.axis_bits(bits)
    for k in range(nstreams):
        derate = ill_derate * codes[k] >> 8 if reason == lm.ILL_COND else codes[k]
        scale = arith_back.llr_scale(sinr[k], derate, llr_scale, bits)
        if scale is None:
            continue
        values = arith_back.axis_llrs(x_hat[k][0], m_i, inv_a, *scale)
        if m_q:
            values += arith_back.axis_llrs(x_hat[k][1], m_q, inv_a, *scale)
        lanes[k][:bits] = values
    return lanes


class Tally:
    def __init__(self):
        self.lanes = 0
        self.over = 0
        self.magnitude = 0.0
        self.float_magnitude = 0.0
        self.derate_db = []
        self.worst = None
        self.over_float = 0.0
        self.over_seen = 0

    def add(self, other):
        self.lanes += other.lanes
        self.over += other.over
        self.magnitude += other.magnitude
        self.float_magnitude += other.float_magnitude
        self.derate_db += other.derate_db
        self.over_float = max(self.over_float, other.over_float)
        self.over_seen = max(self.over_seen, other.over_seen)


def reuse_tones(model, outputs):
    """Yield (packet, tone, reason, x_hat, sinr, nstreams, bits, float LLRs per stream) of every reuse packet."""
    by_tag = {packet.tag: packet for packet in model.packets}
    for tag, symbol, tone, reason, x_hat, sinr in outputs.eq:
        packet = by_tag[tag]
        if packet.read is packet.bank or packet.trip or reason > lm.ILL_COND:
            continue
        _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, model.config.num_rus)
        nstreams = min(entry["streams_m1"] + 1, model.config.num_streams)
        bits = entry["bits_m1"] + 1
        active = [r for r in range(8) if packet.active[r]]

        # Float MMSE of the packet's own estimates, noise and samples
        tuser, _, tdata = packet.data[symbol * packet.tone_count + tone]
        cos, sin = lm.to_signed(tuser >> 28, 16), lm.to_signed(tuser >> 44, 16)
        samples = lm.unpack_data(tdata)
        h = np.array([[complex(*packet.raw[tone][r][s]) for s in range(nstreams)] for r in active]) / 32768
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        y = np.array([complex(*samples[r]) for r in active]) / 32768 * complex(cos, sin) / 32768
        x_float, sinr_float = float_ref.mmse(h, noise, y)
        x_float = np.clip(x_float.real, -8.0, X_HAT_LIMIT) + 1j * np.clip(x_float.imag, -8.0, X_HAT_LIMIT)
        floats = [float_ref.llrs(x_float[k], sinr_float[k], bits, packet.cfg["llr_scale"]) for k in range(nstreams)]
        yield packet, tone, reason, x_hat, sinr, nstreams, bits, floats


def measure(case, kinds):
    model, outputs = run_case(case)
    tallies = {(candidate, kind): Tally() for candidate in CANDIDATES for kind in sorted(set(kinds))}
    packets = {}
    for packet, tone, reason, x_hat, sinr, nstreams, bits, floats in reuse_tones(model, outputs):
        if packet.tag not in packets:
            packets[packet.tag] = packet_terms(packet)
        terms = packets[packet.tag]
        for candidate in CANDIDATES:
            tally = tallies[candidate, kinds[(packet.tag - 2) % len(kinds)]]
            codes = derate_codes(candidate, terms, sinr[:nstreams]) + [256] * (4 - nstreams)
            lanes = demap(x_hat, sinr, reason, nstreams, bits, packet.cfg["ill_derate"], packet.cfg["llr_scale"],
                          codes)
            for k in range(nstreams):
                tally.derate_db.append(10 * np.log10(max(codes[k], 1) / 256))
                for b in range(bits):
                    tally.lanes += 1
                    tally.magnitude += abs(lanes[k][b])
                    tally.float_magnitude += abs(floats[k][b])
                    if abs(lanes[k][b]) > LLR_MARGIN * abs(floats[k][b]) + 1:
                        tally.over += 1
                        tally.over_float = max(tally.over_float, abs(floats[k][b]))
                        tally.over_seen = max(tally.over_seen, abs(lanes[k][b]))
                        excess = abs(lanes[k][b]) - LLR_MARGIN * abs(floats[k][b]) - 1
                        if tally.worst is None or excess > tally.worst[0]:
                            tally.worst = (excess, packet.tag, tone, k, b, lanes[k][b], floats[k][b])
    return tallies, packets


def print_case(name, tallies, packets):
    rhos = [terms[3] for terms in packets.values()]
    if not rhos:
        print(f"stale_derate: {name}: every reuse packet tripped the detector", flush=True)
        return
    print(f"stale_derate: {name}: {len(packets)} reuse packets, rho {min(rhos):.5f} to {max(rhos):.5f}", flush=True)
    for (candidate, kind), tally in tallies.items():
        share = tally.magnitude / tally.float_magnitude if tally.float_magnitude else 0.0
        line = (f"stale_derate:   {candidate:10s} {kind:11s} {tally.over:4d} of {tally.lanes:4d} LLRs over, "
                f"magnitude {100 * share:5.1f} % of float, derate {min(tally.derate_db):5.1f} to "
                f"{max(tally.derate_db):4.1f} dB")
        if tally.worst:
            _, tag, tone, k, b, seen, want = tally.worst
            line += f", worst tag {tag} tone {tone} stream {k} lane {b}: {seen} against {want:.2f}"
        print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description="Compare derates for the soft bits of reuse packets")
    parser.add_argument("--snr", type=int, nargs="*", default=[10, 25, 40], help="SNR points of the clean packets, dB")
    parser.add_argument("--estimate-error", type=float, nargs="*", default=[0.0, 0.0625, 0.25],
                        help="estimate error variances of the clean packets, relative to the noise")
    args = parser.parse_args()
    cases = []
    for policy, label in ((1, "short"), (2, "long")):
        for windows, setting in ((gc.RESET_WINDOWS, "reset"), (gc.TIGHT_WINDOWS, "tight")):
            name = f"probe_stale_{label}_delay_{setting}_8x4"
            cases.append((name, gc.stale_probe_case(name, policy, windows, ""), DRIFTS))
            for snr in args.snr:
                for error in args.estimate_error:
                    clean = f"clean_{label}_delay_{setting}_{snr}db_error_{error:g}"
                    cases.append((clean, clean_case(clean, policy, windows, error, snr), ("clean",)))
    summary = {}
    for name, case, kinds in cases:
        tallies, packets = measure(case, kinds)
        print_case(name, tallies, packets)
        group = name.replace("_short_delay", "").replace("_long_delay", "").replace("probe_stale_", "probe_")
        for (candidate, _), tally in tallies.items():
            summary.setdefault((group, candidate), Tally()).add(tally)

    # Sum both delays and every drift kind
    print("stale_derate: summary over both delays", flush=True)
    for (group, candidate), tally in summary.items():
        if not tally.lanes:
            continue
        share = tally.magnitude / tally.float_magnitude
        line = (f"stale_derate:   {group:28s} {candidate:10s} {tally.over:5d} of {tally.lanes:5d} LLRs over, "
                f"magnitude {100 * share:5.1f} % of float, derate {min(tally.derate_db):5.1f} to "
                f"{max(tally.derate_db):4.1f} dB")
        if tally.over:
            line += f", over at |L| <= {tally.over_seen} and |L_float| <= {tally.over_float:.2f}"
        print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
