#!/usr/bin/env python3
# Soft-bit draws beside a collinear pair

import argparse
import os
import sys
from collections import Counter

import numpy as np

import gen_cases
import lgm_model as lm
import probe_llr

DRAWS = {"turned": gen_cases.collinear_full_scale_channels, "equal": gen_cases.equal_full_scale_channels}
PACKETS_PER_CASE = 16


def draw_case(name, draw, bits, snr_low, snr_high, derate):
    case = gen_cases.Case(name, gen_cases.FULL, f"draw of {PACKETS_PER_CASE} packets")
    gen_cases.probe_meta(case, name)
    if derate is not None:
        case.write(lm.REG_ILL_DERATE, derate)
    case.ru(0, 0, 0, 32, 4, bits)
    for tag in range(PACKETS_PER_CASE):
        h = draw(case.rng, 32)
        snr = snr_low + (snr_high - snr_low) * (tag + case.rng.uniform()) / PACKETS_PER_CASE
        case.packet(tag, h, gen_cases.snr_noise(h, snr), bits, symbols=1)
    return case


def main():
    parser = argparse.ArgumentParser(description="Check the model's LLRs beside a collinear pair against the float bound")
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_collinear"),
                        help="folder for the drawn cases")
    parser.add_argument("--draw", choices=sorted(DRAWS), default="turned",
                        help="channel draw, turned for column 2 a turned 0.7 copy of column 0, equal for a copy")
    parser.add_argument("--packets", type=int, default=512, help="packets, rounded up to 16")
    parser.add_argument("--snr", type=float, nargs=2, default=(35.0, 40.0), help="lowest and highest SNR in dB")
    parser.add_argument("--bits", type=int, nargs="*", default=list(range(2, 9)), help="bits per symbol, in turn")
    parser.add_argument("--ill-derate", type=lambda text: int(text, 0), default=None, help="ILL_DERATE value")
    parser.add_argument("--seed", default="collinear", help="seed name, each case adds its index")
    parser.add_argument("--cases", nargs="*", default=[], help="probe cases of the generator to run instead")
    parser.add_argument("--show", type=int, default=12, help="LLRs over the bound to list")
    args = parser.parse_args()

    # Build the draw, or the named probe cases
    if args.cases:
        cases = [case for case in gen_cases.soft_bit_probe_cases() if case.name in args.cases]
        setting = ", ".join(args.cases)
    else:
        count = -(-args.packets // PACKETS_PER_CASE)
        cases = [draw_case(f"{args.seed}_{index}", DRAWS[args.draw], args.bits[index % len(args.bits)],
                           args.snr[0], args.snr[1], args.ill_derate) for index in range(count)]
        derate = "reset" if args.ill_derate is None else f"0x{args.ill_derate:02X}"
        setting = (f"{args.draw} columns, {count * PACKETS_PER_CASE} packets, {args.snr[0]:g} to {args.snr[1]:g} dB, "
                   f"bits {' '.join(map(str, args.bits))}, ILL_DERATE {derate}")
    print(f"collinear: {setting}", flush=True)

    # Run the model and check every LLR against the float bound
    lanes = packets = 0
    overs = []
    errors = []
    for case in cases:
        case.emit(args.out)
        _, tallies = probe_llr.check(os.path.join(args.out, case.name), os.path.join(args.out, case.name))
        for tag, tally in tallies.items():
            packets += 1
            lanes += tally.lanes
            overs += [(case.name, tag) + over for over in tally.overs]
            errors += tally.errors
        print(f"collinear: {case.name}: {sum(len(t.overs) for t in tallies.values())} LLRs over", flush=True)

    # Summarize the symbol error of the strong tones by stream and flag
    print("collinear: symbol error against the float64 MMSE at float SINR of 30 dB or more", flush=True)
    for reason in (0, 1):
        for k in range(4):
            picked = [e for e, sinr, stream, r in errors if stream == k and r == reason and sinr >= 1000]
            if picked:
                print(f"collinear:   {'flagged' if reason else 'unflagged'} stream {k}: {len(picked):6d} symbols, "
                      f"mean {10 * np.log10(np.mean(picked) + 1e-30):6.1f} dB, "
                      f"worst {10 * np.log10(max(picked) + 1e-30):6.1f} dB", flush=True)

    # List the LLRs over the bound
    overs.sort(key=lambda over: -over[2])
    hit = {(name, tag) for name, tag, *_ in overs}
    flagged = sum(1 for over in overs if over[9] == 1)
    streams = Counter(over[5] for over in overs)
    for name, tag, excess, symbol, tone, k, b, seen, want, reason, sinr in overs[:args.show]:
        print(f"collinear:   {name} tag {tag} tone {tone} stream {k} lane {b} reason {reason}: {seen} against "
              f"float {want:.2f} at {10 * np.log10(sinr):.1f} dB, {excess:.2f} LSB over", flush=True)
    worst = f", largest excess {overs[0][2]:.2f} LSB" if overs else ""
    print(f"collinear: {len(overs)} of {lanes} LLRs over the bound in {len(hit)} of {packets} packets, "
          f"{flagged} on flagged tones, {len(overs) - flagged} on unflagged ones, by stream "
          f"{dict(sorted(streams.items()))}{worst}", flush=True)
    return 1 if overs else 0


if __name__ == "__main__":
    sys.exit(main())
