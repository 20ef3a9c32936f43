#!/usr/bin/env python3
# Mismatch rules of the channel-change detector

import argparse
import os
import sys

import numpy as np

import arith_track
import float_ref
import gen_cases
import lgm_model as lm
import probe_llr
from accuracy import LLR_MARGIN
from arith_track import ONE, Verdict, chain_derate, fmul, less, noise_float, signed_bits, to_float
from channels import decode_noise, encode_noise, quantize_q15, rng_for

MODEL_DETECT = arith_track.detect
RULES = ("present", "noise", "trip8", "trip16", "trip32", "trip64", "trip128")
SNRS = (10, 25, 40)
PRECISIONS = (16, 20, 24, 28, 32)
RESET = gen_cases.RESET_WINDOWS
TIGHT = gen_cases.TIGHT_WINDOWS


def fadd(x, y):
    """Sum of two verdict floats, the smaller aligned to the larger exponent with truncation."""
    if x.zero:
        return y
    if y.zero:
        return x
    top = max(x.exp, y.exp)
    total = (x.mant >> min(top - x.exp, 63)) + (y.mant >> min(top - y.exp, 63))
    return to_float(total, top)


def residual(c_re, c_im, e_ref, e_new, bits):
    """R * E_ref = E_new E_ref - |C|^2, exact, or from operands cut to bits significant bits."""
    if bits:
        k = max(0, max(e_ref.bit_length(), e_new.bit_length()) - bits)
        c_re, c_im, e_ref, e_new = c_re >> k, c_im >> k, e_ref >> k, e_new >> k
        return max(0, e_new * e_ref - c_re * c_re - c_im * c_im) << (2 * k)
    return e_new * e_ref - c_re * c_re - c_im * c_im


def verdict_floats(c_re, c_im, e_ref):
    k = max(signed_bits(c_re), signed_bits(c_im)) - 17
    if k >= 0:
        cn_re, cn_im = c_re >> k, c_im >> k
    else:
        cn_re, cn_im = c_re << -k, c_im << -k
    b = to_float(cn_re * cn_re + cn_im * cn_im, 2 * k)
    a = to_float(e_ref, 0)
    return b, a, fmul(a, a)


def linear_noise(code):
    mantissa, exponent = code
    return mantissa << (30 - 2 * exponent)


class Recorder:
    def __init__(self, rule, bits):
        self.rule = rule
        self.bits = bits
        self.verdicts = []

    def detect(self, reference, fresh, ref_noise, new_noise, bank_active, cfg, ok):
        verdict = MODEL_DETECT(reference, fresh, ref_noise, new_noise, bank_active, cfg, ok)

        # Measure the residual against the packet's noise
        chains = [r for r in range(8) if bank_active[r]]
        c_re, c_im, e_ref, e_new = arith_track.job_sums(reference, fresh)
        samples = len(reference)
        record = {"present_trip": verdict.trip, "present_derate": verdict.derate}
        if e_ref and e_new and (c_re or c_im) and chains:
            exact = residual(c_re, c_im, e_ref, e_new, 0)
            record["depth"] = (e_ref * e_new).bit_length() - exact.bit_length()
            record["rho"] = (c_re * c_re + c_im * c_im) / (e_ref * e_new)
            mean_noise = np.mean([linear_noise(new_noise[r]) for r in chains]) / 2.0 ** 8
            record["m_over_n"] = exact / e_ref / (samples * len(chains)) / mean_noise
            record["m_error"] = {bits: abs(residual(c_re, c_im, e_ref, e_new, bits) - exact) / e_ref
                                 / (samples * len(chains)) / mean_noise for bits in PRECISIONS}

        # Apply the candidate rule to a verdict that passes today
        if not verdict.trip and self.rule != "present":
            d = residual(c_re, c_im, e_ref, e_new, self.bits)
            verdict = self.apply(verdict, d, c_re, c_im, e_ref, samples, chains, ref_noise, new_noise, cfg)
        record["trip"] = verdict.trip
        record["derate"] = verdict.derate
        self.verdicts.append(record)
        return verdict

    def apply(self, verdict, d, c_re, c_im, e_ref, samples, chains, ref_noise, new_noise, cfg):
        b, a, a2 = verdict_floats(c_re, c_im, e_ref)

        # Trip on the residual against a fraction of the packet's noise
        if self.rule.startswith("trip"):
            fraction = int(self.rule[4:]).bit_length() - 1
            noise_sum = sum(linear_noise(new_noise[r]) for r in chains)
            if less(fmul(a, to_float(samples * noise_sum, -38)), to_float(d, fraction - 30)):
                return Verdict(True, ONE)
            return verdict

        # Count the mismatch as noise in the rise test and the derate
        count = to_float(samples * len(chains), 0)
        mismatch = fmul(a, to_float(d, -30))
        kb = fmul(count, b)
        ka2 = fmul(count, a2)
        wkb = fmul(to_float(cfg["snr_window"], -12), kb)
        derate = arith_track.FULL_DERATE
        for r in chains:
            total = fadd(fmul(noise_float(new_noise[r]), ka2), mismatch)
            if less(fmul(noise_float(ref_noise[r]), wkb), total):
                return Verdict(True, ONE)
            derate = min(derate, chain_derate(fmul(noise_float(ref_noise[r]), kb), total))
        verdict.derate = derate
        return verdict


def noise_for(channels, snr_db, ratio=1.0):
    return [encode_noise(v * ratio) for v in gen_cases.snr_noise(channels, snr_db)]


def stale_case(name, policy, windows, snr):
    """The stale-weight probe of the generator with the source noise at snr_db."""
    case = gen_cases.Case(name, gen_cases.FULL, f"stale weights at {snr} dB")
    gen_cases.probe_meta(case, "stale weights")
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    case.ru(0, 0, 0, 16, 4, 4)
    case.ru(0, 1, 16, 16, 2, 6)
    streams = [4] * 16 + [2] * 16
    kinds = ("correlation", "gain", "noise", "combined")

    # Drift every packet from its bank's source packet, as the generator does
    base = gen_cases.full_channels(case.rng, 32)
    sources = {0: (base, [decode_noise(*encode_noise(v)) for v in gen_cases.snr_noise(base, snr)])}
    for index in range(13):
        if index == 0:
            h, codes = base, [encode_noise(v) for v in sources[0][1]]
        else:
            window = (index - 1) // 4
            source = 0 if window == 0 else (4 * window if policy == 1 else 4 * window - 2)
            h, codes = gen_cases.drifted_from_source(case.rng, sources[source], kinds[(index - 1) % 4], windows)
        sources[index] = (h, [decode_noise(*code) for code in codes])
        case.packet(1 + index, h, None, 4, symbols=1, noise_codes=codes, policy=policy, nw_code=1,
                    streams=streams)
    return case


def step_case(name, config, chains, streams, snr, policy, change, ratio=1.0, bits=4):
    """Tag 1 computes and tag 2 reuses the bank after change() of the channel and a noise ratio."""
    case = gen_cases.Case(name, config, f"reuse step at {snr} dB")
    gen_cases.probe_meta(case, "reuse step")
    case.ru(0, 0, 0, 16, streams, bits)
    base = gen_cases.small_channels(case.rng, 16, chains, streams)
    codes = noise_for(base, snr)
    case.packet(1, base, None, bits, symbols=1, noise_codes=codes, policy=policy, nw_code=3)
    case.packet(2, quantize_q15(change(base)), None, bits, symbols=1, noise_codes=noise_for(base, snr, ratio),
                policy=policy, nw_code=3)
    return case


def one_stream(base):
    h = base.copy()
    h[:, :, -1] *= 0.5
    return h


def half_band(base):
    h = base.copy()
    h[8:] *= 0.6
    return h


def clean_case(name, config, chains, streams, snr, windows, packets=9):
    """Tag 1 computes and every later tag reuses the same channel under a new phase and a gain inside the
    windows."""
    case = gen_cases.Case(name, config, f"clean reuse at {snr} dB")
    gen_cases.probe_meta(case, "clean reuse")
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    case.ru(0, 0, 0, 16, streams, 4)
    base = gen_cases.small_channels(case.rng, 16, chains, streams)
    codes = noise_for(base, snr)
    low, high = (0.6, 1.7) if windows == RESET else (0.97, 1.03)
    for tag in range(1, packets + 1):
        h = base
        if tag > 1:
            power = np.exp(case.rng.uniform(np.log(low), np.log(high)))
            h = quantize_q15(base * np.sqrt(power) * np.exp(1j * case.rng.uniform(-np.pi, np.pi)))
        case.packet(tag, h, None, 4, symbols=1, noise_codes=codes, policy=1, nw_code=3)
    return case


def mix_case(name, config, chains, streams, snr, loss, bits=4, packets=9):
    """Tag 1 computes, and every later tag reuses a channel with a new one mixed in at a share of loss of the
    power, which puts 1 - rho at about loss."""
    case = gen_cases.Case(name, config, f"mixed channel at {snr} dB")
    gen_cases.probe_meta(case, "mixed channel")
    case.ru(0, 0, 0, 16, streams, bits)
    base = gen_cases.small_channels(case.rng, 16, chains, streams)
    codes = noise_for(base, snr)
    for tag in range(1, packets + 1):
        h = base
        if tag > 1:
            other = gen_cases.small_channels(case.rng, 16, chains, streams)
            other = other - np.vdot(base, other) / np.vdot(base, base) * base
            other = other * np.linalg.norm(base) / np.linalg.norm(other)
            turn = np.exp(1j * case.rng.uniform(-np.pi, np.pi))
            h = quantize_q15(turn * (np.sqrt(1 - loss) * base + np.sqrt(loss) * other))
        case.packet(tag, h, None, bits, symbols=1, noise_codes=codes, policy=1, nw_code=3)
    return case


def mix_cases(snrs, ratios, bit_counts=(4, 6), packets=9):
    cases = []
    for snr in snrs:
        for size, config, chains, streams in (("8x4", gen_cases.FULL, 8, 4), ("one", gen_cases.ONE, 1, 1)):
            for ratio in ratios:
                for bits in bit_counts:
                    suffix = "" if packets == 9 else f"_{packets}p"
                    cases.append(("mix", mix_case(f"mismatch_mix_{size}_{bits}b_{snr}_{ratio:g}{suffix}", config,
                                                  chains, streams, snr, ratio / 10 ** (snr / 10), bits, packets)))
    return cases


def sweep_cases(snrs):
    full, one = gen_cases.FULL, gen_cases.ONE
    cases = []
    for snr in snrs:
        for policy, label in ((1, "short"), (2, "long")):
            for windows, setting in ((RESET, "reset"), (TIGHT, "tight")):
                cases.append(("stale", stale_case(f"mismatch_stale_{label}_{setting}_{snr}", policy, windows, snr)))
        for size, config, chains, streams in (("8x4", full, 8, 4), ("one", one, 1, 1)):
            cases.append(("step", step_case(f"mismatch_gain_step_{size}_{snr}", config, chains, streams, snr, 1,
                                            lambda h: 0.72 * h)))
            cases.append(("step", step_case(f"mismatch_noise_rise_{size}_{snr}", config, chains, streams, snr, 1,
                                            lambda h: h, 1.88)))
            cases.append(("step", step_case(f"mismatch_gain_step_long_{size}_{snr}", config, chains, streams, snr,
                                            2, lambda h: 0.72 * h)))
        for bits in (4, 6):
            cases.append(("shape", step_case(f"mismatch_one_stream_{bits}b_{snr}", full, 8, 4, snr, 1, one_stream,
                                             bits=bits)))
            cases.append(("shape", step_case(f"mismatch_half_band_{bits}b_{snr}", full, 8, 4, snr, 1, half_band,
                                             bits=bits)))
        for windows, setting in ((RESET, "reset"), (TIGHT, "tight")):
            cases.append(("clean", clean_case(f"mismatch_clean_8x4_{setting}_{snr}", full, 8, 4, snr, windows)))
            cases.append(("clean", clean_case(f"mismatch_clean_one_{setting}_{snr}", one, 1, 1, snr, windows)))
    return cases


def probe_cases():
    return [("probe", case) for case in gen_cases.soft_bit_probe_cases()
            if case.name.startswith(("probe_stale_", "probe_reuse_"))]


def run_case(case, rule, bits, out):
    recorder = Recorder(rule, bits)
    arith_track.detect = recorder.detect
    try:
        case.emit(os.path.join(out, rule))
    finally:
        arith_track.detect = MODEL_DETECT
    _, tallies = probe_llr.check(os.path.join(out, rule, case.name), os.path.join(out, rule, case.name))
    over = sum(t.over for t in tallies.values())
    lanes = sum(t.lanes for t in tallies.values())
    return recorder.verdicts, over, lanes, tallies


def estimate_noise(rule, snr, pilots, chains, streams, draws, bits):
    """Trip share and mean derate of clean reuse verdicts whose two estimates carry independent noise."""
    rng = rng_for(f"mismatch_estimate_{chains}_{snr}_{pilots}")
    recorder = Recorder(rule, bits)
    cfg = {"corr_thresh": RESET[0], "gain_min": RESET[1] & 0xFFFF, "gain_max": RESET[1] >> 16,
           "snr_window": RESET[2]}
    active = [r < chains for r in range(8)]
    for _ in range(draws):
        base = gen_cases.small_channels(rng, 64, chains, streams)
        noise = gen_cases.snr_noise(base, snr)[0]
        codes = [encode_noise(noise)] * chains + [(0, 0)] * (8 - chains)
        sigma = np.sqrt(decode_noise(*codes[0]) / pilots / 2)
        turn = np.exp(1j * rng.uniform(-np.pi, np.pi))

        def estimate(h):
            h = h + sigma * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
            return [[[gen_cases.to_q15(h[t, r, s])[0] if r < chains and s < streams else (0, 0)
                      for s in range(4)] for r in range(8)] for t in range(h.shape[0])]

        recorder.detect(estimate(base), estimate(base * turn), codes, codes, active, cfg, True)
    trips = sum(v["trip"] for v in recorder.verdicts)
    passed = [v["derate"] for v in recorder.verdicts if not v["trip"]]
    return trips, len(recorder.verdicts), (np.mean(passed) if passed else float("nan"))


def float_overs(snr, pilots, chains, streams, draws, bits=6):
    """LLRs over the bound of the true channel for float receivers that equalize with a noisy estimate, a
    compute-now packet with its own estimate and a reuse packet with the bank's."""
    rng = rng_for(f"mismatch_float_{chains}_{snr}_{pilots}")
    scale = lm.REG_RESET[lm.REG_LLR_SCALE] & 0xFFFF
    counts = {"own": 0, "bank": 0, "lanes": 0}
    for _ in range(draws):
        h_all = gen_cases.small_channels(rng, 64, chains, streams)
        noise = np.full(chains, gen_cases.snr_noise(h_all, snr)[0])
        sigma = np.sqrt(noise[0] / pilots / 2)
        for h in h_all:
            # Equalize one tone with each estimate and with the true channel
            own = h + sigma * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
            bank = h + sigma * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
            x = gen_cases.qam_symbols(rng, streams, bits)
            y = h @ x + np.sqrt(noise / 2) * (rng.standard_normal(chains) + 1j * rng.standard_normal(chains))
            x_true, sinr_true = float_ref.mmse(h, noise, y)
            for key, estimate in (("own", own), ("bank", bank)):
                x_est, sinr_est = float_ref.mmse(estimate, noise, y)
                for k in range(streams):
                    want = float_ref.llrs(x_true[k], sinr_true[k], bits, scale)
                    seen = np.trunc(float_ref.llrs(x_est[k], sinr_est[k], bits, scale))
                    counts[key] += int(np.sum(np.abs(seen) > LLR_MARGIN * np.abs(want) + 1))
            counts["lanes"] += streams * bits
    return counts


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description="Run reuse cases under candidate mismatch rules of the detector")
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "mismatch"), help="case folder")
    parser.add_argument("--rules", nargs="*", default=["present", "noise", "trip128"], choices=RULES,
                        help="present verdict, mismatch counted as noise, or a trip at R above 1/F of the noise")
    parser.add_argument("--snr", nargs="*", type=int, default=list(SNRS), help="SNR points of the sweep in dB")
    parser.add_argument("--bits", type=int, default=0,
                        help="significant bits of E_ref, E_new and C in R * E_ref (0 is exact)")
    parser.add_argument("--mix", nargs="*", type=float, default=[],
                        help="mismatch of mixed-channel reuse packets as a share m/n of the noise")
    parser.add_argument("--mix-bits", nargs="*", type=int, default=[4, 6], help="bits per symbol of the mixed cases")
    parser.add_argument("--mix-packets", type=int, default=9, help="packets of each mixed case")
    parser.add_argument("--verbose", action="store_true", help="print every verdict")
    parser.add_argument("--only", default="", help="run only cases whose name contains this")
    parser.add_argument("--estimate-draws", type=int, default=0,
                        help="draws per point of the estimate-noise sweep (0 leaves it out)")
    args = parser.parse_args()

    # Run the committed probes and the SNR sweep under each rule
    cases = probe_cases() + sweep_cases(args.snr)
    if args.mix:
        cases += mix_cases(args.snr, args.mix, args.mix_bits, args.mix_packets)
    cases = [c for c in cases if args.only in c[1].name]
    print(f"mismatch: {len(cases)} cases, rules {' '.join(args.rules)}, "
          f"R * E_ref {'exact' if not args.bits else f'from {args.bits}-bit operands'}", flush=True)
    for group, case in cases:
        cells = []
        seen = []
        for rule in args.rules:
            verdicts, over, lanes, tallies = run_case(case, rule, args.bits, args.out)
            seen += verdicts
            trips = sum(v["trip"] for v in verdicts)
            low = min((v["derate"] for v in verdicts if not v["trip"]), default=256)
            cells.append(f"{rule} {trips}/{len(verdicts)} trip {over:4d}/{lanes} over d>={low:3d}")
            if args.verbose:
                for tag, tally in sorted(tallies.items()):
                    worst = ""
                    if tally.worst:
                        excess, symbol, tone, k, b, seen_llr, want, reason = tally.worst
                        worst = f", worst tone {tone} stream {k} lane {b}: {seen_llr} against {want:.1f}"
                    print(f"mismatch:   {rule:7s} tag {tag:2d} {tally.over:3d} of {tally.lanes:3d} over, "
                          f"scale {tally.scale_db:+6.2f} dB{worst}", flush=True)
                for v in verdicts:
                    print(f"mismatch:   {rule:7s} rho {v.get('rho', 0):.5f} m/n {v.get('m_over_n', 0):9.3g} "
                          f"present {int(v['present_trip'])} d {v['present_derate']:3d}, "
                          f"now {int(v['trip'])} d {v['derate']:3d}", flush=True)
        ratios = [v["m_over_n"] for v in seen if "m_over_n" in v]
        depths = [v["depth"] for v in seen if "depth" in v]
        errors = " ".join(f"{bits}b {max((v['m_error'][bits] for v in seen if 'm_error' in v), default=0):.1g}"
                          for bits in PRECISIONS)
        print(f"mismatch: {group:5s} {case.name:42s} m/n error {errors}", flush=True)
        print(f"mismatch: {group:5s} {case.name:42s} m/n {min(ratios, default=0):8.3g} to "
              f"{max(ratios, default=0):8.3g} depth {min(depths, default=0):2d} to {max(depths, default=0):2d} | "
              + " | ".join(cells), flush=True)

    # Sweep the estimate noise of two clean packets
    if args.estimate_draws:
        for chains, streams in ((8, 4), (1, 1)):
            for snr in args.snr:
                for pilots in (1, 4, 16, 64, 256):
                    cells = []
                    for rule in args.rules:
                        trips, count, mean = estimate_noise(rule, snr, pilots, chains, streams,
                                                            args.estimate_draws, args.bits)
                        cells.append(f"{rule} {trips}/{count} trip mean d {mean:5.1f}")
                    counts = float_overs(snr, pilots, chains, streams, max(1, args.estimate_draws // 5))
                    cells.append(f"float own {counts['own']}/{counts['lanes']} bank {counts['bank']}/"
                                 f"{counts['lanes']} over")
                    print(f"mismatch: estimate {chains}x{streams} {snr} dB noise n/{pilots:<3d} | "
                          + " | ".join(cells), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
