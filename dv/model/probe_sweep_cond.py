#!/usr/bin/env python3
# Soft-bit sweep over ill-conditioned and unequal channels

import argparse
import multiprocessing
import os
import sys

import numpy as np

import float_ref
import gen_cases
import lgm_model as lm
import probe_llr
from accuracy import LLR_MARGIN, X_HAT_LIMIT, load_equalized
from arith_back import CEILING_EXP, LLR_CEILING_EXP
from arith_wgen import ufloat12_value
from channels import ENTRY_RMS, quantize_q15, rayleigh, respread, spread_weak

TONES = 32
PACKETS_PER_CASE = 16
CHAINS = (1, 2, 4, 8)
CHAIN_ODDS = (0.1, 0.2, 0.3, 0.4)
LLR_SCALE_RESET = lm.REG_RESET[lm.REG_LLR_SCALE]
CASE_ROOT = gen_cases.CASE_ROOT
DRAW_TEXT = {
    "cond": "H respread to a condition number drawn log-uniformly from 10 to 10,000, with log-spaced singular "
            "values, one weak direction or the weak direction spread evenly over the streams, a third each",
    "weak": "H respread to a condition number drawn log-uniformly from 1 to 100, then one stream drawn at random "
            "weakened by 20 to 30 dB",
}

# Names of the cases that keep the packets over the bound
CASE_WORDS = ("alder", "aspen", "beech", "birch", "cedar", "cherry", "chestnut", "cypress", "elder", "elm", "fir",
              "hazel", "hawthorn", "hemlock", "hickory", "holly", "hornbeam", "juniper", "larch", "laurel", "linden",
              "magnolia", "maple", "mulberry", "myrtle", "oak", "olive", "pine", "plane", "poplar", "quince",
              "redwood", "rowan", "sequoia", "spruce", "sycamore", "tamarack", "teak", "tupelo", "walnut", "willow",
              "yew")
CAUSE_TEXT = {
    "symbol error": "rounded symbols",
    "flagged symbol error": "flagged tones",
    "SINR_MIN clamp": "weak streams raised to SINR_MIN",
    "LLR scale above float": "SINR codes above float",
}


def tone_channel(rng, draw, chains, streams):
    h = rayleigh(rng, chains, streams)
    if streams == 1:
        return h * ENTRY_RMS
    if draw == "cond":
        cond = 10 ** rng.uniform(1, 4)
        shape = rng.integers(3)
        if shape == 2:
            return spread_weak(rng, cond, chains, streams)
        return respread(h, cond, shape == 1)
    h = respread(h, 10 ** rng.uniform(0, 2), False)
    h[:, rng.integers(streams)] *= 10 ** (-rng.uniform(20, 30) / 20)
    return h


def draw_case(name, draw, bits, llr_scale, snr_low, snr_high, level=(3.5, 6.0), plain=False):
    """Sixteen compute-now packets of 32 tones at 8x4 with their chains, streams and SNR drawn per packet."""
    case = gen_cases.Case(name, gen_cases.FULL, "")
    gen_cases.probe_meta(case, f"{draw} channels at {snr_low:g} to {snr_high:g} dB, {bits} bits per symbol, "
                               f"LLR_SCALE 0x{llr_scale:04X}")
    if llr_scale != LLR_SCALE_RESET:
        case.write(lm.REG_LLR_SCALE, llr_scale)
    for streams in range(1, 5):
        case.ru(streams - 1, 0, 0, TONES, streams, bits)
    info = {}
    rng = case.rng
    for tag in range(PACKETS_PER_CASE):
        chains = int(rng.choice(CHAINS, p=CHAIN_ODDS))
        streams = 1 if chains == 1 else int(rng.integers(2, min(4, chains) + 1))
        snr = snr_low + (snr_high - snr_low) * (tag + rng.uniform()) / PACKETS_PER_CASE
        scale = 2.0 ** -rng.uniform(level[0] - 3, level[1] - 3)
        h = np.stack([quantize_q15(tone_channel(rng, draw, chains, streams) * scale) for _ in range(TONES)])

        # Give every other packet chains up to 6 dB noisier than the quietest
        noise = np.array(gen_cases.snr_noise(h, snr))
        if tag % 2 and not plain:
            noise *= 10 ** (rng.uniform(0, 6, chains) / 10)
        case.packet(tag, h, list(noise), bits, symbols=1, ru_sel=streams - 1, phase=not plain)
        info[tag] = (chains, streams, snr, scale)
    case.description = (f"8x4 compute-now packets of {TONES} tones and one data symbol, LLR_SCALE 0x{llr_scale:04X}, "
                        f"{bits} bits per symbol. Each packet draws 1, 2, 4 or 8 chains, 2 to 4 streams (1 at one "
                        f"chain), its SNR from its share of {snr_low:g} to {snr_high:g} dB, an RMS entry of "
                        f"2^-{level[0]:g} to 2^-{level[1]:g} and "
                        + ("the same noise on every chain and no common phase. " if plain else
                           "a random common phase, and on odd tags chains up to 6 dB noisier. ")
                        + DRAW_TEXT[draw])
    return case, info


def trimmed_case(name, packets, llr_scale, command):
    """Case of up to 16 packets cut to their tones over the bound and given tags 0 up.

    Every RU must end inside its packet, so the packets of one table are filled up to the same tone count with
    the next tones of their own packet."""
    combos = sorted({(packet["streams"], packet["bits"]) for packet in packets})
    counts = [max(len(p["tones"]) for p in packets if (p["streams"], p["bits"]) == combo) for combo in combos]
    case = gen_cases.Case(name, gen_cases.FULL, "")
    gen_cases.probe_meta(case, f"packets of a sweep over the bound, LLR_SCALE 0x{llr_scale:04X}")
    case.meta["generator"] = command
    if llr_scale != LLR_SCALE_RESET:
        case.write(lm.REG_LLR_SCALE, llr_scale)
    for table, ((streams, bits), count) in enumerate(zip(combos, counts)):
        case.ru(table, 0, 0, count, streams, bits)
    for tag, packet in enumerate(packets):
        source, old = packet["source"], packet["tag"]
        table = combos.index((packet["streams"], packet["bits"]))
        others = [tone for tone in range(TONES) if tone not in packet["tones"]]
        tones = sorted(packet["tones"] + others[:counts[table] - len(packet["tones"])])

        # Keep the descriptor's chains and noise, with the new tone count, table and tag
        desc = source.descs[old] & ~(0x1FFF | (3 << 117) | (0xF << 123))
        case.descs.append(desc | len(tones) | (table << 117) | (tag << 123))
        for position, tone in enumerate(tones):
            last = int(position == len(tones) - 1)
            _, _, chest = source.chest[TONES * old + tone]
            tuser, _, data = source.data[TONES * old + tone]
            case.chest.append((position | (tag << 12), last, chest))
            case.data.append(((tuser >> 28 << 28) | position | (tag << 24), last, data))
        case.sizes.append((len(tones), len(tones)))
    sources = ", ".join(f"{packet['source'].name} tag {packet['tag']}" for packet in packets)
    case.description = (f"8x4 compute-now packets at LLR_SCALE 0x{llr_scale:04X}, each cut from one packet of a "
                        f"sweep to its tones over the float bound, filled up with its next tones to the tone count "
                        f"of its table, in order {sources}. Every packet keeps its chains, noise, streams, bits and "
                        f"common phase. Tables: "
                        + ", ".join(f"{table} with {count} tones of {streams} streams and {bits} bits"
                                    for table, ((streams, bits), count) in enumerate(zip(combos, counts))))
    return case


def keep_overs(overs, args, command):
    """Write the packets over the bound into cases of up to 16 packets and four stream and bit settings."""
    packets = {}
    for over in overs:
        key = (over["case"], over["tag"])
        packet = packets.setdefault(key, {"case": over["case"], "tag": over["tag"], "tones": set(), "causes": set(),
                                          "streams": over["streams"], "bits": over["bits"], "excess": 0.0})
        packet["tones"].add(over["tone"])
        packet["causes"].add(over["cause"])
        packet["excess"] = max(packet["excess"], over["excess"])
    order = sorted(packets.values(), key=lambda packet: (packet["bits"], packet["streams"], packet["case"],
                                                         packet["tag"]))
    groups = []
    for packet in order:
        combos = {(p["streams"], p["bits"]) for p in groups[-1]} if groups else set()
        if (not groups or len(groups[-1]) == PACKETS_PER_CASE
                or (packet["streams"], packet["bits"]) not in combos and len(combos) == 4):
            groups.append([])
        groups[-1].append(packet)
    if len(groups) > len(CASE_WORDS):
        print(f"sweep: FAIL, {len(groups)} cases to keep and {len(CASE_WORDS)} names")
        return 1

    # Redraw each source case, cut its packets and check the kept case
    failed = 0
    for word, group in zip(CASE_WORDS, groups):
        for packet in group:
            bits = args.bits[int(packet["case"].rpartition("_")[2]) % len(args.bits)]
            packet["source"], _ = draw_case(packet["case"], args.draw, bits, args.llr_scale, args.snr[0],
                                            args.snr[1], args.level, args.plain)
            packet["tones"] = sorted(packet["tones"])
        name = f"probe_sweep_{args.seed}_{word}_8x4"
        case = trimmed_case(name, group, args.llr_scale, command)
        case.emit(args.case_root)
        _, tallies = probe_llr.check(os.path.join(args.case_root, name), os.path.join(args.case_root, name))
        seen = sum(len(tally.overs) for tally in tallies.values())
        wanted = sum(1 for over in overs if (over["case"], over["tag"]) in
                     {(packet["case"], packet["tag"]) for packet in group})
        failed += seen != wanted
        causes = [CAUSE_TEXT[cause] for cause in sorted(set().union(*(packet["causes"] for packet in group)))]
        worst = max(packet["excess"] for packet in group)
        print(f"sweep: wrote {name}, {len(group)} packets, {seen} LLRs over where the sweep gave {wanted}", flush=True)
        print(f"known: tb/8x4/probe/{name} {seen} LLR{'' if seen == 1 else 's'} over the float bound, up to "
              f"{worst:.2f} LSB, at LLR_SCALE "
              f"0x{args.llr_scale:04X} and entries of RMS 2^-{args.level[0]:g} to 2^-{args.level[1]:g}, from "
              + (" and ".join([", ".join(causes[:-1]), causes[-1]]) if len(causes) > 1 else causes[0]), flush=True)
    return 1 if failed else 0


def reexpect(folders):
    """Run the model again on the stimulus of kept cases and write their expected outputs."""
    for folder in folders:
        folder = os.path.normpath(folder)
        meta = probe_llr.read_meta(folder)
        config = lm.Config(*(int(meta[key]) for key in ("num_chains", "num_streams", "max_tones", "num_rus",
                                                         "wbuf_tones")))
        case = gen_cases.Case(os.path.basename(folder), config, meta["description"])
        case.meta.update(meta)
        case.apb = [(fields[0], int(fields[1], 16), int(fields[2], 16))
                    for fields in probe_llr.read_lines(os.path.join(folder, "apb.txt"))]
        if any(op not in ("R", "W") for op, _, _ in case.apb):
            raise SystemExit(f"sweep: {folder}: only register reads and writes before the first packet are kept")
        case.descs = [int(fields[0], 16) for fields in probe_llr.read_lines(os.path.join(folder, "desc.hex"))]
        case.chest = [(int(f[0], 16), int(f[1]), int(f[2], 16))
                      for f in probe_llr.read_lines(os.path.join(folder, "chest.hex"))]
        case.data = [(int(f[0], 16), int(f[1]), int(f[2], 16))
                     for f in probe_llr.read_lines(os.path.join(folder, "data.hex"))]
        case.emit(os.path.dirname(folder))
        _, tallies = probe_llr.check(folder, folder)
        overs = [over for tally in tallies.values() for over in tally.overs]
        worst = max((over[0] for over in overs), default=0.0)
        print(f"sweep: {case.name}: {len(overs)} LLRs over, up to {worst:.2f} LSB", flush=True)
    return 0


def load_case(folder):
    """Configuration, accepted packets, estimate and data beats and expected equalizer outputs of a case."""
    meta = probe_llr.read_meta(folder)
    config = lm.Config(*(int(meta[key]) for key in ("num_chains", "num_streams", "max_tones", "num_rus",
                                                    "wbuf_tones")))
    packets = probe_llr.accept_packets(folder, lm.Model(config))
    chest, data = probe_llr.load_streams(folder)
    return config, packets, chest, data, load_equalized(folder, True)


def diagnose(folder, overs, llr_scale):
    """Add the symbol error and LLR scale of each LLR over the bound, against the float values."""
    config, packets, chest, data, equalized = load_case(folder)
    out = []
    for tag, excess, symbol, tone, k, b, seen, want, reason, sinr_float in overs:
        packet = packets[tag]
        samples, cos, sin = data[tag, symbol, tone]
        _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, config.num_rus)
        streams = entry["streams_m1"] + 1
        bits = entry["bits_m1"] + 1
        active = [r for r in range(config.num_chains) if (packet.chain_mask >> r) & 1]
        h = np.array([[complex(*chest[tag, tone][r][s]) for s in range(streams)] for r in active]) / 32768
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        y = np.array([complex(*samples[r]) for r in active]) / 32768 * complex(cos, sin) / 32768
        x_float, _ = float_ref.mmse(h, noise, y)
        x_float = np.clip(x_float.real, -8.0, X_HAT_LIMIT) + 1j * np.clip(x_float.imag, -8.0, X_HAT_LIMIT)
        _, x_hat, sinr = equalized[tag, symbol, tone]

        # Take the lane's axis and the scale that each side applies
        on_q = b >= (bits + 1) // 2
        part = (lambda value: value.imag) if on_q else (lambda value: value.real)
        derate = packet.cfg["ill_derate"] if reason == 1 else 256
        ceiling = min(CEILING_EXP[bits], LLR_CEILING_EXP) if reason == 1 else CEILING_EXP[bits]
        used = min(ufloat12_value(sinr[k]) * derate / 256 * llr_scale / 256, 2.0 ** ceiling)
        wanted = sinr_float * llr_scale / 256
        singular = np.linalg.svd(h, compute_uv=False)
        out.append({
            "tag": tag, "tone": tone, "stream": k, "lane": b, "seen": seen, "float": want, "excess": excess,
            "reason": reason, "bits": bits, "chains": len(active), "streams": streams,
            "sinr_db": 10 * np.log10(sinr_float), "code": sinr[k], "scale_db": 10 * np.log10(used / wanted),
            "at_ceiling": used == 2.0 ** ceiling, "cond": singular[0] / singular[-1],
            "x_hat": part(x_hat[k]), "x_float": part(x_float[k]),
            "error_steps": (part(x_hat[k]) - part(x_float[k])) * 4096,
        })
    return out


def cause(over, sinr_min):
    if over["scale_db"] > 10 * np.log10(LLR_MARGIN):
        return "SINR_MIN clamp" if over["code"] == sinr_min else "LLR scale above float"
    return "flagged symbol error" if over["reason"] == 1 else "symbol error"


def sinr_rise(folder, sinr_min):
    """Streams of unflagged tones, streams whose SINR code is over 0.5 dB above the float SINR and the largest rise,
    apart for packets with equal and unequal chain noise. Streams at SINR_MIN are left out."""
    config, packets, chest, data, equalized = load_case(folder)
    rise = {False: [0, 0, 0.0], True: [0, 0, 0.0]}
    for (tag, symbol, tone), (samples, cos, sin) in sorted(data.items()):
        reason, _, sinr = equalized[tag, symbol, tone]
        if reason != 0:
            continue
        packet = packets[tag]
        _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, config.num_rus)
        streams = entry["streams_m1"] + 1
        active = [r for r in range(config.num_chains) if (packet.chain_mask >> r) & 1]
        h = np.array([[complex(*chest[tag, tone][r][s]) for s in range(streams)] for r in active]) / 32768
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        _, sinr_float = float_ref.mmse(h, noise, np.zeros(len(active)))
        tally = rise[bool(noise.max() > noise.min())]
        for k in range(streams):
            if sinr[k] == sinr_min or sinr_float[k] <= 0 or sinr[k] == 0:
                continue
            step = 10 * np.log10(ufloat12_value(sinr[k]) / sinr_float[k])
            tally[0] += 1
            tally[1] += step > 0.5
            tally[2] = max(tally[2], step)
    return rise


def run_case(job):
    name, draw, bits, llr_scale, snr_low, snr_high, level, plain, out = job
    case, info = draw_case(name, draw, bits, llr_scale, snr_low, snr_high, level, plain)
    case.emit(out)
    folder = os.path.join(out, name)
    _, tallies = probe_llr.check(folder, folder)
    overs = [(tag,) + over for tag, tally in tallies.items() for over in tally.overs]
    lanes = sum(tally.lanes for tally in tallies.values())
    tones = sum(tally.tones for tally in tallies.values())
    flagged = sum(1 for reason, _, _ in load_equalized(folder, True).values() if reason == 1)
    rise = sinr_rise(folder, lm.REG_RESET[lm.REG_SINR_CLAMP] & 0xFFF)
    return name, info, len(tallies), tones, lanes, diagnose(folder, overs, llr_scale), flagged, rise


def main():
    parser = argparse.ArgumentParser(description="Check the model's LLRs on ill-conditioned and unequal channels "
                                                 "against the float bound")
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_sweep_cond"),
                        help="folder for the drawn cases")
    parser.add_argument("--draw", choices=sorted(DRAW_TEXT), default="cond")
    parser.add_argument("--packets", type=int, default=768, help="packets, rounded up to 16")
    parser.add_argument("--snr", type=float, nargs=2, default=(0.0, 40.0), help="lowest and highest SNR in dB")
    parser.add_argument("--bits", type=int, nargs="*", default=list(range(1, 13)), help="bits per symbol, in turn")
    parser.add_argument("--level", type=float, nargs=2, default=(3.5, 6.0),
                        help="RMS entry of H from 2^-first to 2^-second")
    parser.add_argument("--plain", action="store_true",
                        help="the same noise on every chain and no common phase, so that nothing is rounded before "
                             "the weights")
    parser.add_argument("--llr-scale", type=lambda text: int(text, 0), default=LLR_SCALE_RESET)
    parser.add_argument("--seed", default="sweep", help="seed name, each case adds its index")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--show", type=int, default=20, help="LLRs over the bound to list")
    parser.add_argument("--keep-overs", action="store_true", help="write the packets over the bound as cases")
    parser.add_argument("--case-root", default=CASE_ROOT, help="folder for the kept cases")
    parser.add_argument("--reexpect", nargs="+", metavar="CASE",
                        help="write the expected outputs of kept cases again from their stimulus, and nothing else")
    args = parser.parse_args()
    if args.reexpect:
        return reexpect(args.reexpect)

    count = -(-args.packets // PACKETS_PER_CASE)
    jobs = [(f"{args.seed}_{index}", args.draw, args.bits[index % len(args.bits)], args.llr_scale,
             args.snr[0], args.snr[1], args.level, args.plain, args.out) for index in range(count)]
    command = (f"dv/model/probe_sweep_cond.py --draw {args.draw} --packets {args.packets} --snr {args.snr[0]:g} "
               f"{args.snr[1]:g} --bits {' '.join(map(str, args.bits))} --level {args.level[0]:g} {args.level[1]:g} "
               f"--llr-scale 0x{args.llr_scale:04X} --seed {args.seed}{' --plain' if args.plain else ''} --keep-overs")
    print(f"sweep: {args.draw} channels, {count * PACKETS_PER_CASE} packets, {args.snr[0]:g} to {args.snr[1]:g} dB, "
          f"bits {' '.join(map(str, args.bits))}, RMS entry 2^-{args.level[0]:g} to 2^-{args.level[1]:g}, "
          f"LLR_SCALE 0x{args.llr_scale:04X}, {'plain, ' if args.plain else ''}seed {args.seed}", flush=True)

    # Run the cases and check every LLR against the float bound
    sinr_min = lm.REG_RESET[lm.REG_SINR_CLAMP] & 0xFFF
    packets = tones = lanes = flagged_tones = 0
    overs = []
    rise = {False: [0, 0, 0.0], True: [0, 0, 0.0]}
    with multiprocessing.Pool(args.jobs) as pool:
        for name, info, checked, case_tones, case_lanes, case_overs, flagged, case_rise in pool.imap(run_case, jobs):
            for unequal, (count, above, worst) in case_rise.items():
                rise[unequal] = [rise[unequal][0] + count, rise[unequal][1] + above, max(rise[unequal][2], worst)]
            packets += checked
            flagged_tones += flagged
            tones += case_tones
            lanes += case_lanes
            for over in case_overs:
                over["case"] = name
                over["snr"] = info[over["tag"]][2]
                over["rms"] = ENTRY_RMS * info[over["tag"]][3]
                over["cause"] = cause(over, sinr_min)
            overs += case_overs
            print(f"sweep: {name}: {len(case_overs)} LLRs over", flush=True)

    # List the LLRs over the bound, the largest excess first, and write them all to overs.tsv
    overs.sort(key=lambda over: -over["excess"])
    columns = ("case", "tag", "tone", "stream", "lane", "reason", "seen", "float", "excess", "chains", "streams",
               "bits", "snr", "rms", "cond", "sinr_db", "code", "scale_db", "at_ceiling", "x_hat", "x_float",
               "error_steps", "cause")
    with open(os.path.join(args.out, "overs.tsv"), "w") as handle:
        handle.write("\t".join(columns) + "\n")
        for over in overs:
            handle.write("\t".join(str(over[key]) for key in columns) + "\n")
    for over in overs[:args.show]:
        print(f"sweep:   {over['case']} tag {over['tag']} tone {over['tone']} stream {over['stream']} lane "
              f"{over['lane']} reason {over['reason']}: {over['seen']} against float {over['float']:.2f}, "
              f"{over['excess']:.2f} LSB over, {over['chains']}x{over['streams']} {over['bits']} bits at "
              f"{over['snr']:.1f} dB, cond {over['cond']:.0f}, SINR {over['sinr_db']:.1f} dB, scale "
              f"{over['scale_db']:+.2f} dB{' at the ceiling' if over['at_ceiling'] else ''}, symbol "
              f"{over['x_hat']:.5f} against {over['x_float']:.5f} ({over['error_steps']:+.1f} steps), "
              f"{over['cause']}", flush=True)
    hit = sorted({(over["case"], over["tag"]) for over in overs})
    causes = {}
    for over in overs:
        causes[over["cause"]] = causes.get(over["cause"], 0) + 1
    for case_name in sorted({name for name, _ in hit}):
        tags = [tag for name, tag in hit if name == case_name]
        print(f"sweep:   packets over the bound: {case_name} tags {' '.join(map(str, tags))}", flush=True)
    worst = f", largest excess {overs[0]['excess']:.2f} LSB" if overs else ""
    flagged = sum(1 for over in overs if over["reason"] == 1)
    print(f"sweep: {len(overs)} of {lanes} LLRs over the bound in {len(hit)} of {packets} packets ({tones} tones, "
          f"{flagged_tones} flagged), "
          f"{flagged} on flagged tones, {len(overs) - flagged} on unflagged ones, by cause {causes}{worst}",
          flush=True)
    for unequal, (count, above, worst) in sorted(rise.items()):
        print(f"sweep: SINR codes over 0.5 dB above float with {'unequal' if unequal else 'equal'} chain noise: "
              f"{above} of {count} streams of unflagged tones, largest rise {worst:.2f} dB", flush=True)
    if args.keep_overs and overs:
        return keep_overs(overs, args, command) or 1
    return 1 if overs else 0


if __name__ == "__main__":
    sys.exit(main())
