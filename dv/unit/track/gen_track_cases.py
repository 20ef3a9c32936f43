#!/usr/bin/env python3
"""Directed detector case generator."""

import argparse
import cmath
import math
import pathlib
import random

import numpy as np

from ref_track import (BANDS, BIN_DERATE, Detector, MAN_W, MAX_CHAINS, MAX_STREAMS, REF_SAMPLES,
                       ROLE_COMPUTE, ROLE_DETECT, ROLE_STOREH, accumulate, verdict)

SEED = "track_directed"
SHORT_SEED = "track_short_other"
CELL_SEED = "track_cell_errors"
BASE_NOISE = (5, 0x80)
ZERO_NOISE = (0, 0)
SEARCH_STEPS = 40
DEFAULT_WINDOWS = (0xE666, 0x0800, 0x2000, 0x2000)
WIDE_WINDOWS = (0xE666, 0x0000, 0xFFFF, 0xFFFF)
TESTS = 5
RESIDUAL_TEST = 3
CELL_TEST = 4


def seed_number(name):
    return sum((index + 1) * ord(char) for index, char in enumerate(name))


def quantize(value):
    return max(-32768, min(32767, int(round(value * 32768))))


def random_channel(rng, tones, sigma=0.15):
    shape = (tones, MAX_CHAINS * MAX_STREAMS)
    return (rng.normal(0, sigma, shape) + 1j * rng.normal(0, sigma, shape)) / np.sqrt(2)


def to_entries(row):
    return [(quantize(value.real), quantize(value.imag)) for value in row]


def pack_h(entries):
    word = 0
    for index, (real, imag) in enumerate(entries):
        word |= ((imag & 0xFFFF) << 16 | (real & 0xFFFF)) << (32 * index)
    return word


def pack_noise(noise):
    word = 0
    for chain, (exponent, mantissa) in enumerate(noise):
        word |= (exponent << 8 | mantissa) << (12 * chain)
    return word


def sample_tones(count):
    stride = count >> 6 if count >= 64 else 1
    return {j * stride for j in range(min(64, count))}


def cell_ratio(result):
    """Largest X_c / Y_c over the cells, which trips above one."""
    worst = 0.0
    for x, y in zip(result["cell"]["x"], result["cell"]["y"]):
        if x.zero:
            continue
        if y.zero:
            return math.inf
        worst = max(worst, math.ldexp(x.mantissa / y.mantissa, x.exponent - y.exponent))
    return worst


def rho(result):
    """Residual in units of the limit's noise, from the floats of the residual test."""
    residual = result["residual"]
    if residual["residual"] <= 0:
        return 0.0
    quota = residual["quota"]
    if quota.zero:
        return math.inf
    first = residual["bins"][0]
    return math.ldexp(first.mantissa / quota.mantissa, first.exponent - quota.exponent - 6)


class CaseWriter:
    def __init__(self, chains, streams, rng):
        self.chains = chains
        self.streams = streams
        self.rng = rng
        self.model = Detector(chains, streams)
        self.beats = []
        self.expected = []
        self.tag = 0

    def mask_entries(self, entries):
        return [entries[i] if (i // MAX_STREAMS < self.chains and i % MAX_STREAMS < self.streams)
                else (0, 0) for i in range(MAX_CHAINS * MAX_STREAMS)]

    def job(self, name, role, bank, channel, tone_count, stop=None, ctx=0,
            noise=None, ref_noise=None, windows=DEFAULT_WINDOWS, close=True, tones=None,
            detect_bank=None, masked=(), unbuilt=False):
        """Send one job, ended early at stop by a dummy eoj slot when close is set.

        With unbuilt set, the stream columns above the build's stream count carry the channel
        too, as a wider tap would, and the unit must ignore them.
        """
        noise = noise or [BASE_NOISE] * MAX_CHAINS
        ref_noise = ref_noise or [BASE_NOISE] * MAX_CHAINS
        chain_mask = (1 << self.chains) - 1
        for chain in masked:
            chain_mask &= ~(1 << chain)
        self.tag = (self.tag + 1) % 16
        samples = sample_tones(tone_count)
        last = tone_count if stop is None else stop
        tones = list(range(last)) if tones is None else tones
        for position, tone in enumerate(tones):
            if tone in samples:
                entries = to_entries(channel[tone])
                entries = self.mask_chains(entries) if unbuilt else self.mask_entries(entries)
            else:
                entries = [(self.rng.randrange(-32768, 32768), self.rng.randrange(-32768, 32768))]
                entries += [(0, 0)] * (MAX_CHAINS * MAX_STREAMS - 1)
            self.beat(name, role, bank, ctx, tone, tone_count, entries, noise, ref_noise,
                      chain_mask, windows, eoj=stop is None and position == len(tones) - 1,
                      dummy=False, detect_bank=detect_bank)
        if stop is not None and close:
            self.beat(name, role, bank, ctx, 0, tone_count, [(0, 0)] * 32, noise, ref_noise,
                      chain_mask, windows, eoj=True, dummy=True, detect_bank=detect_bank)

    def mask_chains(self, entries):
        return [entries[i] if i // MAX_STREAMS < self.chains else (0, 0)
                for i in range(MAX_CHAINS * MAX_STREAMS)]

    def soft_reset(self):
        self.beats.append("reset")
        self.model.soft_reset()
        print("gen_track_cases: soft reset")

    def beat(self, name, role, bank, ctx, tone, tone_count, entries, noise, ref_noise,
             chain_mask, windows, eoj, dummy, detect_bank=None):
        detect = detect_bank is not None
        tap = {"role": role, "bank": bank, "detect": detect, "detect_bank": detect_bank or 0, "ctx": ctx, "tag": self.tag, "tone": tone,
               "tone_count": tone_count, "h": entries, "noise_eff": noise, "ref_noise": ref_noise,
               "chain_mask": chain_mask, "windows": windows, "eoj": eoj, "dummy": dummy}
        gap = self.rng.choice([0, 0, 0, 1, 2])
        fields = [gap, int(eoj), int(dummy), role, bank, int(detect), detect_bank or 0, ctx,
                  self.tag, tone, tone_count,
                  pack_noise(noise), chain_mask, pack_noise(ref_noise), *windows, pack_h(entries)]
        self.beats.append(" ".join(f"{value:x}" for value in fields))
        result = self.model.beat(tap)
        if result is not None:
            corr_i, corr_q = result["corr"]
            self.expected.append(f"{int(result['trip'])} {result['tag']:x} {corr_i & 0xFFFF:04x} "
                                 f"{corr_q & 0xFFFF:04x} {int(result['sat'])} "
                                 f"{result['derate']:03x} {name}")
            state = "trip" if result["trip"] else "pass"
            print(f"gen_track_cases: {name:32s} {state} corr {corr_i:6d} {corr_q:6d}"
                  f" sat {int(result['sat'])} derate {result['derate']:3d}"
                  f" rho {rho(result):.5g} bin {result['residual']['bin']}"
                  f" cell {cell_ratio(result):.4g} active {result['active']}")


def dry_verdict(writer, bank, channel, tone_count, noise=None, ref_noise=None,
                windows=DEFAULT_WINDOWS):
    """Verdict of a complete detection job against the reference of bank, without sending it."""
    model = writer.model
    noise = noise or [BASE_NOISE] * MAX_CHAINS
    ref_noise = ref_noise or [BASE_NOISE] * MAX_CHAINS
    stride = tone_count >> 6 if tone_count >= REF_SAMPLES else 1
    samples = min(REF_SAMPLES, tone_count)
    sums = [0, 0, 0, 0]
    cells = [[0, 0, 0] for _ in range(writer.streams * BANDS)]
    active = 0
    for index in range(samples):
        fresh = model.entries(writer.mask_entries(to_entries(channel[index * stride])))
        band = BANDS * index // samples
        active += accumulate(sums, cells, model.ref[bank][index], fresh, band, writer.streams)
    mask = (1 << writer.chains) - 1
    return verdict(True, *sums, windows, noise, ref_noise, mask, active, cells)


def test_limit(writer, bank, change, tone_count, test, noise=None, windows=DEFAULT_WINDOWS):
    """Largest and smallest change(x), x in [0, 1], that pass and trip one test alone."""
    low, high = 0.0, 1.0

    def trial(x):
        return dry_verdict(writer, bank, change(x), tone_count, noise, noise, windows)

    if trial(low)["trip"]:
        raise RuntimeError("gen_track_cases: the unchanged channel trips")
    if not trial(high)["detail"][test]:
        raise RuntimeError(f"gen_track_cases: the full change passes test {test}")
    for _ in range(SEARCH_STEPS):
        middle = (low + high) / 2
        if trial(middle)["trip"]:
            high = middle
        else:
            low = middle
    below, above = trial(low), trial(high)
    if below["trip"] or above["detail"] != tuple(index == test for index in range(TESTS)):
        raise RuntimeError(f"gen_track_cases: no limit found for test {test}, above it"
                           f" {above['detail']}")
    print(f"gen_track_cases: limit of test {test} at x = {low:.9f}, rho {rho(below):.6f} and"
          f" cell {cell_ratio(below):.6f} pass, rho {rho(above):.6f} and"
          f" cell {cell_ratio(above):.6f} trip")
    return change(low), change(high)


def residual_limit(writer, bank, change, tone_count, noise=None):
    """Largest and smallest change(x) that pass and trip the residual test."""
    return test_limit(writer, bank, change, tone_count, RESIDUAL_TEST, noise)


def cell_limit(writer, bank, change, tone_count, noise=None, windows=DEFAULT_WINDOWS):
    """Largest and smallest change(x) that pass and trip the cell test."""
    return test_limit(writer, bank, change, tone_count, CELL_TEST, noise, windows)


def residual_target(writer, bank, change, tone_count, target, noise=None):
    """change(x), x in [0, 1], whose rho is closest to target from below."""
    low, high = 0.0, 1.0
    if rho(dry_verdict(writer, bank, change(high), tone_count, noise, noise)) < target:
        raise RuntimeError(f"gen_track_cases: the full change stays below rho {target}")
    for _ in range(SEARCH_STEPS):
        middle = (low + high) / 2
        if rho(dry_verdict(writer, bank, change(middle), tone_count, noise, noise)) < target:
            low = middle
        else:
            high = middle
    return change(low)


def expect(writer, name, trip, residual=None, cell=None):
    """Stop when the last verdict of name differs from the intent of the job."""
    result = writer.model.verdicts[-1]
    if (result["trip"] != trip or (residual is not None and result["detail"][3] != residual)
            or (cell is not None and result["detail"][4] != cell)):
        raise RuntimeError(f"gen_track_cases: {name} gave trip {result['trip']} with tests"
                           f" {result['detail']}")


def expect_bin(writer, name, index):
    """Stop when the last verdict of name passes in another residual bin or trips."""
    result = writer.model.verdicts[-1]
    if result["trip"] or result["residual"]["bin"] != index:
        raise RuntimeError(f"gen_track_cases: {name} gave trip {result['trip']} in bin"
                           f" {result['residual']['bin']}, not {index}")


def residual_jobs(writer, rng, h_ref, h_other, h_short):
    """Shape changes inside the windows that the residual test must catch, and their limits."""
    streams = np.arange(MAX_CHAINS * MAX_STREAMS) % MAX_STREAMS
    upper = np.arange(h_ref.shape[0])[:, None] >= h_ref.shape[0] // 2

    def one_stream(channel, gain):
        return np.where(streams == 1, channel * gain, channel)

    def half_band(channel, gain):
        return np.where(upper, channel * gain, channel)

    def mixed(share):
        return np.sqrt(1 - share) * h_ref + np.sqrt(share) * h_other

    # Steps that only the residual test catches
    writer.job("capture_bank0_shape", ROLE_COMPUTE, 0, h_ref, 128)
    for name, channel in (("one_stream_0p5", one_stream(h_ref, 0.5)),
                          ("half_band_0p6", half_band(h_ref, 0.6)),
                          ("mixed_0p05", mixed(0.05))):
        writer.job(name, ROLE_DETECT, 0, channel, 128)
        expect(writer, name, True, residual=True)

    # A mix just below and just above rho = 1
    # A step on one stream or on part of the band trips the cell test first (cell_jobs).
    for name, change in (("mixed", lambda x: mixed(0.05 * x)),):
        below, above = residual_limit(writer, 0, change, 128)
        writer.job(f"{name}_below_limit", ROLE_DETECT, 0, below, 128)
        expect_bin(writer, f"{name}_below_limit", len(BIN_DERATE) - 1)
        writer.job(f"{name}_above_limit", ROLE_DETECT, 0, above, 128)
        expect(writer, f"{name}_above_limit", True, residual=True)

    # A mix that puts rho inside every bin, at the geometric middle of the bin
    for index in range(len(BIN_DERATE)):
        target = 2.0 ** (index - 6.5) if index else 2.0 ** -7.5
        channel = residual_target(writer, 0, lambda x: mixed(0.05 * x), 128, target)
        writer.job(f"residual_bin_{index}", ROLE_DETECT, 0, channel, 128)
        expect_bin(writer, f"residual_bin_{index}", index)

    # A zero or negative residual and a zero limit take no residual derate
    writer.job("residual_zero", ROLE_DETECT, 0, h_ref, 128)
    expect_bin(writer, "residual_zero", None)
    writer.job("residual_negative", ROLE_DETECT, 0, -h_ref, 128)
    expect_bin(writer, "residual_negative", None)
    if writer.model.verdicts[-1]["residual"]["residual"] >= 0:
        raise RuntimeError("gen_track_cases: residual_negative gave no negative residual")
    writer.job("no_chain_unchanged", ROLE_DETECT, 0, h_ref, 128, masked=range(MAX_CHAINS))
    expect_bin(writer, "no_chain_unchanged", None)
    writer.job("no_chain_one_stream_0p9", ROLE_DETECT, 0, one_stream(h_ref, 0.9), 128,
               masked=range(MAX_CHAINS))
    expect(writer, "no_chain_one_stream_0p9", True, residual=True)

    # Pure gain and phase steps pass the residual test
    for name, gain in (("gain_only_0p6", 0.6), ("gain_only_0p8j", 0.8j),
                       ("gain_only_1p9", 1.9 * cmath.exp(2.5j))):
        writer.job(name, ROLE_DETECT, 0, h_ref * gain, 128, windows=WIDE_WINDOWS)
        expect(writer, name, False)

    # Without noise any residual trips, and an unchanged channel still passes
    silent = [ZERO_NOISE] * MAX_CHAINS
    writer.job("silent_unchanged", ROLE_DETECT, 0, h_ref, 128, noise=silent, ref_noise=silent)
    expect_bin(writer, "silent_unchanged", None)
    # The floor of the cell cut leaves a small difference after a sign change, which trips
    # against the zero limit.
    writer.job("silent_negative", ROLE_DETECT, 0, -h_ref, 128, noise=silent, ref_noise=silent)
    expect(writer, "silent_negative", True, residual=False, cell=True)
    writer.job("silent_gain_0p9", ROLE_DETECT, 0, h_ref * 0.9, 128, noise=silent,
               ref_noise=silent)
    expect(writer, "silent_gain_0p9", True, residual=True)
    writer.job("silent_one_stream_0p9", ROLE_DETECT, 0, one_stream(h_ref, 0.9), 128,
               noise=silent, ref_noise=silent)
    expect(writer, "silent_one_stream_0p9", True, residual=True)

    # A change on the quietest chain is measured against that chain's noise
    quiet_first = chain_noise(h_ref, writer, [30.0] + [0.0] * (MAX_CHAINS - 1))
    all_loud = chain_noise(h_ref, writer, [0.0] * MAX_CHAINS)
    other_row = h_other - h_ref * (np.vdot(h_ref[:, :MAX_STREAMS], h_other[:, :MAX_STREAMS])
                                   / np.vdot(h_ref[:, :MAX_STREAMS], h_ref[:, :MAX_STREAMS]))
    other_row *= (np.linalg.norm(h_ref[:, :MAX_STREAMS])
                  / np.linalg.norm(other_row[:, :MAX_STREAMS]))
    first_chain = np.arange(MAX_CHAINS * MAX_STREAMS) < MAX_STREAMS
    row_change = np.where(first_chain, np.sqrt(0.955) * h_ref + np.sqrt(0.045) * other_row, h_ref)
    writer.job("quiet_chain_unchanged", ROLE_DETECT, 0, h_ref, 128, noise=quiet_first,
               ref_noise=quiet_first)
    expect(writer, "quiet_chain_unchanged", False)
    writer.job("quiet_chain_row_change", ROLE_DETECT, 0, row_change, 128, noise=quiet_first,
               ref_noise=quiet_first)
    expect(writer, "quiet_chain_row_change", True, residual=True)
    writer.job("loud_chains_row_change", ROLE_DETECT, 0, row_change, 128, noise=all_loud,
               ref_noise=all_loud)
    expect(writer, "loud_chains_row_change", False)

    # A short packet, and small sums that need no residual cut
    # The other channel has its own seed, so that the jobs after these keep their draws.
    # The other channel is made orthogonal to every cell of the reference, so that the mix
    # leaves every cell's gain alike and trips the residual test before the cell test.
    h_short_other = cell_orthogonal(
        writer, h_short, random_channel(np.random.default_rng(seed_number(SHORT_SEED)), 20))
    for name, scale in (("short", 1.0), ("small", 0.02)):
        channel = h_short * scale
        other = h_short_other * scale
        quiet = [(11, 0x80)] * MAX_CHAINS if scale < 1 else None
        writer.job(f"capture_bank1_{name}", ROLE_COMPUTE, 1, channel, 20)
        below, above = residual_limit(
            writer, 1, lambda x: np.sqrt(1 - 0.2 * x) * channel + np.sqrt(0.2 * x) * other, 20,
            quiet)
        writer.job(f"{name}_mixed_below_limit", ROLE_DETECT, 1, below, 20, noise=quiet,
                   ref_noise=quiet)
        expect_bin(writer, f"{name}_mixed_below_limit", len(BIN_DERATE) - 1)
        writer.job(f"{name}_mixed_above_limit", ROLE_DETECT, 1, above, 20, noise=quiet,
                   ref_noise=quiet)
        expect(writer, f"{name}_mixed_above_limit", True, residual=True)
        below, above = cell_limit(writer, 1, lambda x: one_stream(channel, 1 - 0.5 * x), 20,
                                  quiet)
        writer.job(f"{name}_one_stream_below_limit", ROLE_DETECT, 1, below, 20, noise=quiet,
                   ref_noise=quiet)
        expect(writer, f"{name}_one_stream_below_limit", False)
        writer.job(f"{name}_one_stream_above_limit", ROLE_DETECT, 1, above, 20, noise=quiet,
                   ref_noise=quiet)
        expect(writer, f"{name}_one_stream_above_limit", True, residual=False, cell=True)


def cell_orthogonal(writer, channel, other):
    """other less its projection on each cell of channel, over the built entries."""
    tones = channel.shape[0]
    result = other.copy()
    lanes = np.arange(MAX_CHAINS * MAX_STREAMS)
    bands = np.arange(tones) * BANDS // tones
    for stream in range(writer.streams):
        columns = (lanes % MAX_STREAMS == stream) & (lanes // MAX_STREAMS < writer.chains)
        for band in range(BANDS):
            cell = np.ix_(bands == band, columns)
            power = np.vdot(channel[cell], channel[cell])
            if power:
                result[cell] -= channel[cell] * (np.vdot(channel[cell], other[cell]) / power)
    return result


def edge_jobs(writer):
    """Residuals exactly on every bin edge, and one step of the noise above each edge.

    Every tone carries a in entry (0, 0) of the reference and one LSB more in entry (0, 1) of
    the new estimates, over 64 tones and two taking-part chains. The cut is 3 and D = 2^30,
    so R_j = 2^(12 - j) and Q = nmin / 2 exactly, and nmin = 2^(13 - j) puts rho on the upper
    edge 2^(j - 6) of bin j.
    """
    tones = REF_SAMPLES
    reference = np.zeros((tones, MAX_CHAINS * MAX_STREAMS), dtype=complex)
    reference[:, 0] = 4096 / 32768
    fresh = reference.copy()
    fresh[:, 1] = 1 / 32768
    masked = range(2, MAX_CHAINS)
    writer.job("capture_bank1_edge", ROLE_COMPUTE, 1, reference, tones)
    for index in range(len(BIN_DERATE)):
        exponent = 12 + index // 2 if index % 2 == 0 else 11 + (index + 1) // 2
        mantissa = 0x80 if index % 2 == 0 else 0x40
        for label, step in (("on", 0), ("above", 1)):
            noise = [(exponent, mantissa - step)] * MAX_CHAINS
            name = f"residual_edge_{index}_{label}"
            writer.job(name, ROLE_DETECT, 1, fresh, tones, noise=noise, ref_noise=noise,
                       masked=masked)
            residual = writer.model.verdicts[-1]["residual"]
            if step == 0:
                quota, limit = residual["quota"], residual["bins"][index]
                if (quota.exponent, quota.mantissa) != (limit.exponent, limit.mantissa):
                    raise RuntimeError(f"gen_track_cases: {name} is not on the edge")
                expect_bin(writer, name, index)
            elif index + 1 < len(BIN_DERATE):
                expect_bin(writer, name, index + 1)
            else:
                expect(writer, name, True, residual=True)


def chain_noise(channel, writer, snrs):
    """Noise codes that put each chain's sampled power at the given SNR in dB."""
    codes = []
    for chain, snr in enumerate(snrs):
        row = channel[:, MAX_STREAMS * chain:MAX_STREAMS * chain + writer.streams]
        power = np.mean(np.sum(np.abs(row) ** 2, axis=1)) / 10 ** (snr / 10)
        exponent = 15
        while exponent > 0 and power * 2.0 ** (8 + 2 * exponent) > 255:
            exponent -= 1
        codes.append((exponent, max(1, min(255, int(round(power * 2.0 ** (8 + 2 * exponent)))))))
    return codes


def rounding_jobs(writer, h_ref):
    """Pure gain and phase steps whose residual is only the rounding of the estimates."""
    silent = [ZERO_NOISE] * MAX_CHAINS
    for label, rms in (("2m5", 2.0 ** -5), ("2m7", 2.0 ** -7), ("2m8", 2.0 ** -8)):
        channel = h_ref * (rms / 0.15)
        noise = chain_noise(channel, writer, [40.0] * MAX_CHAINS)
        writer.job(f"capture_bank1_rms_{label}", ROLE_COMPUTE, 1, channel, 128, noise=noise,
                   ref_noise=noise)
        for step, change in (("gain_0p72", 0.72), ("phase_1p1", cmath.exp(1.1j))):
            for setting, codes, trip in (("40db", noise, False), ("silent", silent, True)):
                name = f"rounding_rms_{label}_{step}_{setting}"
                writer.job(name, ROLE_DETECT, 1, channel * change, 128, noise=codes,
                           ref_noise=codes)
                expect(writer, name, trip, residual=trip)


def cell_jobs(writer, h_ref, h_other):
    """Gain changes of one cell around the cell limit, and the samples and cells it counts."""
    streams = np.arange(MAX_CHAINS * MAX_STREAMS) % MAX_STREAMS
    bands = np.arange(h_ref.shape[0])[:, None] * BANDS // h_ref.shape[0]
    last = writer.streams - 1

    def stream_step(channel, stream, gain):
        return np.where(streams == stream, channel * gain, channel)

    def band_step(channel, band, gain):
        return np.where(bands == band, channel * gain, channel)

    # One stream, one band and a phase step on one band, just below and just above the limit
    writer.job("capture_bank0_cells", ROLE_COMPUTE, 0, h_ref, 128)
    for name, change in (("cell_stream_step", lambda x: stream_step(h_ref, last, 1 - 0.3 * x)),
                         ("cell_band_step", lambda x: band_step(h_ref, 2, 1 + 0.3 * x)),
                         ("cell_band_phase", lambda x: band_step(h_ref, 1, cmath.exp(0.6j * x)))):
        below, above = cell_limit(writer, 0, change, 128)
        writer.job(f"{name}_below_limit", ROLE_DETECT, 0, below, 128)
        expect(writer, f"{name}_below_limit", False)
        writer.job(f"{name}_above_limit", ROLE_DETECT, 0, above, 128)
        expect(writer, f"{name}_above_limit", True, residual=False, cell=True)

    # Estimation errors of n_min / 16 and n_min / 8 in both estimates pass
    # BASE_NOISE is 2^-11 of full scale squared per entry.
    errors = np.random.default_rng(seed_number(CELL_SEED))
    for label, share in (("16a", 1 / 16), ("16b", 1 / 16), ("8", 1 / 8)):
        sigma = math.sqrt(2.0 ** -11 * share)
        reference = h_ref + random_channel(errors, 128, sigma=sigma)
        fresh = 0.9 * cmath.exp(0.4j) * h_ref + random_channel(errors, 128, sigma=sigma)
        writer.job(f"capture_bank1_errors_{label}", ROLE_COMPUTE, 1, reference, 128)
        writer.job(f"cell_errors_{label}", ROLE_DETECT, 1, fresh, 128)
        expect(writer, f"cell_errors_{label}", False)

    # Samples with no estimate leave S_a below S
    empty_band = band_step(h_ref, 3, 0)
    writer.job("capture_bank1_empty_band", ROLE_COMPUTE, 1, empty_band, 128)
    writer.job("empty_band_unchanged", ROLE_DETECT, 1, empty_band, 128)
    expect(writer, "empty_band_unchanged", False)
    if writer.model.verdicts[-1]["active"] != 48:
        raise RuntimeError("gen_track_cases: empty_band_unchanged did not count 48 samples")
    other = cell_orthogonal(writer, h_ref, h_other)
    for name, change, limit in (
            ("empty_band_mixed",
             lambda x: band_step(np.sqrt(1 - 0.05 * x) * h_ref + np.sqrt(0.05 * x) * other, 3, 0),
             residual_limit),
            ("empty_band_stream_step",
             lambda x: stream_step(empty_band, last, 1 - 0.3 * x), cell_limit)):
        below, above = limit(writer, 1, change, 128)
        writer.job(f"{name}_below_limit", ROLE_DETECT, 1, below, 128)
        expect(writer, f"{name}_below_limit", False)
        writer.job(f"{name}_above_limit", ROLE_DETECT, 1, above, 128)
        expect(writer, f"{name}_above_limit", True)
    writer.job("empty_band_new_only", ROLE_DETECT, 0, empty_band, 128)
    expect(writer, "empty_band_new_only", True, cell=True)
    if writer.model.verdicts[-1]["active"] != 64:
        raise RuntimeError("gen_track_cases: empty_band_new_only did not count 64 samples")

    # No sample carries an estimate
    silence = np.zeros_like(h_ref)
    writer.job("capture_bank1_silence", ROLE_COMPUTE, 1, silence, 128)
    writer.job("no_active_sample", ROLE_DETECT, 1, silence, 128)
    expect(writer, "no_active_sample", True)
    if writer.model.verdicts[-1]["active"] != 0:
        raise RuntimeError("gen_track_cases: no_active_sample counted a sample")

    # Stream columns above the build's stream count never enter the cells
    writer.job("capture_bank0_unbuilt", ROLE_COMPUTE, 0, h_ref, 128, unbuilt=True)
    writer.job("unbuilt_stream_step", ROLE_DETECT, 0, stream_step(h_ref, MAX_STREAMS - 1, 0.5),
               128, unbuilt=True)
    expect(writer, "unbuilt_stream_step", writer.streams == MAX_STREAMS)
    empty_column = stream_step(h_ref, last, 0)
    writer.job("capture_bank0_empty_column", ROLE_COMPUTE, 0, empty_column, 128)
    writer.job("empty_column_gain", ROLE_DETECT, 0, empty_column * 0.9j, 128)
    expect(writer, "empty_column_gain", False)

    # A cut set by C, with the new estimates at 3.5 times a small reference
    small = h_ref * 0.25
    writer.job("capture_bank0_small", ROLE_COMPUTE, 0, small, 128)
    below, above = cell_limit(writer, 0, lambda x: stream_step(small * 3.5, last, 1 - 0.3 * x),
                              128, windows=WIDE_WINDOWS)
    for label, channel, trip in (("below", below, False), ("above", above, True)):
        name = f"cell_cut_by_corr_{label}_limit"
        writer.job(name, ROLE_DETECT, 0, channel, 128, windows=WIDE_WINDOWS)
        expect(writer, name, trip, cell=trip)
        result = writer.model.verdicts[-1]
        sums = writer.model.sums
        if result["cell"]["cut"] <= sums[2].bit_length() - (MAN_W - 1):
            raise RuntimeError(f"gen_track_cases: {name} has its cut set by E_ref")


def random_jobs(writer, rng, count):
    """Jobs of random role, length, framing and channel change."""
    captured = [None, None]
    windows_set = [DEFAULT_WINDOWS, WIDE_WINDOWS, (0x8000, 0x0400, 0x4000, 0x3000)]
    for index in range(count):
        role = rng.choice([ROLE_COMPUTE, ROLE_STOREH, ROLE_DETECT, ROLE_DETECT, ROLE_DETECT])
        bank = int(rng.integers(0, 2))
        tone_count = int(rng.choice([1, 7, 63, 64, 65, 130, 200, 311]))
        if role == ROLE_DETECT and captured[bank] is not None and rng.integers(0, 5) > 0:
            tone_count = len(captured[bank])
        if role != ROLE_DETECT or captured[bank] is None or len(captured[bank]) != tone_count:
            channel = random_channel(rng, tone_count)
        else:
            gain = rng.uniform(0.75, 1.35) * np.exp(1j * rng.uniform(-np.pi, np.pi))
            sigma = rng.choice([0.0, 0.0005, 0.001, 0.002, 0.01, 0.1])
            channel = captured[bank] * gain + random_channel(rng, tone_count, sigma=sigma)
        if role != ROLE_DETECT:
            captured[bank] = channel
        tones = list(range(tone_count))
        framing = rng.integers(0, 10)
        if framing == 0 and tone_count > 2:
            del tones[int(rng.integers(0, tone_count - 1))]
        elif framing == 1 and tone_count > 2:
            position = int(rng.integers(1, tone_count - 1))
            tones.insert(position, tones[position - 1])
        stop = int(rng.integers(1, tone_count)) if framing == 2 and tone_count > 1 else None
        if stop is not None:
            tones = tones[:stop]
        noise = [BASE_NOISE] * MAX_CHAINS
        if rng.integers(0, 4) == 0:
            chain = int(rng.integers(0, MAX_CHAINS))
            noise[chain] = (int(rng.integers(2, 9)), int(rng.integers(1, 256)))
        windows = windows_set[int(rng.integers(0, len(windows_set)))]
        detect_bank = 1 - bank if role != ROLE_DETECT and rng.integers(0, 3) == 0 else None
        writer.job(f"random_{index}", role, bank, channel, tone_count, stop=stop,
                   ctx=int(rng.integers(0, 5)), noise=noise, windows=windows, tones=tones,
                   detect_bank=detect_bank)


def build(chains, streams, out):
    rng = np.random.default_rng(seed_number(SEED))
    writer = CaseWriter(chains, streams, random.Random(seed_number(SEED)))
    h_ref = random_channel(rng, 128)
    h_short = random_channel(rng, 20)
    h_long = random_channel(rng, 700)
    h_other = random_channel(rng, 128)
    half = np.arange(128)[:, None] >= 64

    # Reference in bank 0, then detection against it
    writer.job("capture_bank0", ROLE_COMPUTE, 0, h_ref, 128)
    writer.job("unchanged", ROLE_DETECT, 0, h_ref, 128)
    writer.job("phase_common_90", ROLE_DETECT, 0, h_ref * 1j, 128)
    writer.job("phase_common_180", ROLE_DETECT, 0, -h_ref, 128)
    writer.job("phase_half_20", ROLE_DETECT, 0,
               np.where(half, h_ref * cmath.exp(1j * np.radians(20)), h_ref), 128)
    writer.job("phase_half_60", ROLE_DETECT, 0,
               np.where(half, h_ref * cmath.exp(1j * np.radians(60)), h_ref), 128)
    writer.job("gain_inside_1p2", ROLE_DETECT, 0, h_ref * 1.2, 128)
    writer.job("gain_outside_1p6", ROLE_DETECT, 0, h_ref * 1.6, 128)
    writer.job("gain_outside_0p6", ROLE_DETECT, 0, h_ref * 0.6, 128)
    writer.job("noise_rise_chain1", ROLE_DETECT, 0, h_ref, 128,
               noise=[(BASE_NOISE[0] - 1, BASE_NOISE[1]) if chain == 1 else BASE_NOISE
                      for chain in range(MAX_CHAINS)])
    writer.job("noise_follows_gain", ROLE_DETECT, 0, h_ref * 1.4, 128,
               noise=[(BASE_NOISE[0], 0xFA)] * MAX_CHAINS)
    writer.job("decorrelated", ROLE_DETECT, 0, h_other, 128)

    # Derate a gain drop, a noise rise and both, inside the windows
    writer.job("derate_gain_0p72", ROLE_DETECT, 0, h_ref * 0.72, 128)
    writer.job("derate_gain_0p9", ROLE_DETECT, 0, h_ref * 0.9j, 128)
    writer.job("derate_noise_1p5_chain2", ROLE_DETECT, 0, h_ref, 128,
               noise=[(BASE_NOISE[0], 0xC0) if chain == 2 else BASE_NOISE
                      for chain in range(MAX_CHAINS)])
    writer.job("derate_noise_fall_chain0", ROLE_DETECT, 0, h_ref, 128,
               noise=[(BASE_NOISE[0], 0x50) if chain == 0 else BASE_NOISE
                      for chain in range(MAX_CHAINS)])
    writer.job("derate_gain_and_noise", ROLE_DETECT, 0, h_ref * 0.85, 128,
               noise=[(BASE_NOISE[0], 0x80 + 8 * chain) for chain in range(MAX_CHAINS)])
    writer.job("derate_other_exponents", ROLE_DETECT, 0, h_ref * 0.8, 128,
               noise=[(3, 0x21 + 3 * chain) for chain in range(MAX_CHAINS)],
               ref_noise=[(3, 0x20 + 3 * chain) for chain in range(MAX_CHAINS)])
    writer.job("closed_early", ROLE_DETECT, 0, h_ref, 128, stop=100)

    # Short packet in bank 1
    writer.job("capture_bank1_short", ROLE_COMPUTE, 1, h_short, 20)
    writer.job("short_unchanged", ROLE_DETECT, 1, h_short, 20)
    writer.job("short_gain_outside", ROLE_DETECT, 1, h_short * 1.6, 20)

    # Incomplete reference in bank 1
    writer.job("capture_bank1_early", ROLE_COMPUTE, 1, h_ref, 128, stop=50)
    writer.job("invalid_reference", ROLE_DETECT, 1, h_ref, 128)

    # Long packet with a stride of 10
    writer.job("capture_bank0_long", ROLE_COMPUTE, 0, h_long, 700)
    perturbed = h_long + random_channel(rng, 700, sigma=0.01)
    writer.job("long_perturbed", ROLE_DETECT, 0, perturbed, 700)
    writer.job("long_saturated", ROLE_DETECT, 0, h_long * 0.3, 700, ctx=2, windows=WIDE_WINDOWS)
    writer.job("long_decorrelated", ROLE_DETECT, 0, random_channel(rng, 700), 700)

    # Capture into one bank while detecting against the other
    writer.job("capture_bank0_again", ROLE_COMPUTE, 0, h_ref, 128)
    writer.job("compute_detect_unchanged", ROLE_COMPUTE, 1, h_ref, 128, detect_bank=0)
    writer.job("detect_new_bank1", ROLE_DETECT, 1, h_ref * 1j, 128)
    writer.job("storeh_detect_gain", ROLE_STOREH, 0, h_ref * 1.7, 128, detect_bank=1)
    writer.job("detect_storeh_bank0", ROLE_DETECT, 0, h_ref * 1.7, 128)

    # Soft reset in the middle of a job
    writer.job("cut_by_soft_reset", ROLE_DETECT, 0, h_long, 700, stop=50, close=False)
    writer.soft_reset()
    writer.job("bank1_after_reset", ROLE_DETECT, 1, h_short, 20)
    writer.job("capture_after_reset", ROLE_COMPUTE, 0, h_ref, 128)
    writer.job("unchanged_after_reset", ROLE_DETECT, 0, h_ref, 128)

    # Sweep the gain over two octaves to reach every correction shift
    # The reference is scaled down so that no step clips, which would trip the residual test.
    writer.job("capture_bank0_sweep", ROLE_COMPUTE, 0, h_ref * 0.25, 128)
    for step, gain in enumerate(np.geomspace(0.25, 4.0, 33)):
        writer.job(f"gain_sweep_{step}", ROLE_DETECT, 0, h_ref * 0.25 * gain * cmath.exp(0.3j * step),
                   128, windows=WIDE_WINDOWS)

    # Random jobs
    random_jobs(writer, rng, 60)

    # Close jobs by a dummy slot after their last sample
    writer.job("capture_bank0_final", ROLE_COMPUTE, 0, h_ref, 128)
    writer.job("closed_after_last_sample", ROLE_DETECT, 0, h_ref, 128, stop=127)
    writer.job("capture_closed_after_last_sample", ROLE_COMPUTE, 1, h_ref, 65, stop=64)
    writer.job("detect_closed_capture", ROLE_DETECT, 1, h_ref, 65)

    # Raise the noise of a chain outside the chain mask, which takes no part in the derate
    writer.job("derate_masked_noise_chain1", ROLE_DETECT, 0, h_ref * 0.9, 128,
               noise=[(BASE_NOISE[0] - 1, BASE_NOISE[1]) if chain == 1 else BASE_NOISE
                      for chain in range(MAX_CHAINS)], masked=(1,))

    # Shape changes and the residual limit
    residual_jobs(writer, rng, h_ref, h_other, h_short)
    edge_jobs(writer)
    rounding_jobs(writer, h_ref)
    cell_jobs(writer, h_ref, h_other)

    out.mkdir(parents=True, exist_ok=True)
    (out / "meta.txt").write_text(f"seed={SEED}\nnum_chains={chains}\nnum_streams={streams}\n"
                                  "description=directed detector jobs\n")
    (out / "tap.txt").write_text("\n".join(writer.beats) + "\n")
    (out / "verdict_exp.txt").write_text("\n".join(writer.expected) + "\n")
    print(f"gen_track_cases: wrote {len(writer.beats)} beats and {len(writer.expected)} verdicts"
          f" to {out}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--chains", type=int, default=8)
    parser.add_argument("--streams", type=int, default=4)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    build(args.chains, args.streams, args.out)


if __name__ == "__main__":
    main()
