#!/usr/bin/env python3
# Weight generator test vectors
import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from arith_back import reason_merge  # noqa: E402
from arith_common import lgm_recip  # noqa: E402

INV_W = 24
Q_DELAY = 67
PAIRS = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
REASON_INV_INVALID = 9
ROW_SHIFT_MAX = 9
DISTANCES = (1, 4, 9, 12)
C_CODE_MIN = 128
C_CODE_MAX = 4095
STATS = {"below_half": 0, "below_half_shifted": 0, "carry_shifted": 0, "gain_sat_shifted": 0,
         "zero_row": 0, "rows_shifted": 0, "rows_at_limit": 0, "c_zero_mse": 0, "c_big_mse": 0,
         "c_product_high": 0, "c_product_low": 0, "c_over": 0, "c_under": 0}
C_EDGES = ["c_exponent_31_high", "c_exponent_31_low", "c_exponent_0", "c_exponent_1"]
STATS.update({name: 0 for name in C_EDGES})
STATS.update({f"distance_{d}": 0 for d in DISTANCES})
DIRECTED = [f"distance_{d}" for d in DISTANCES] + ["zero_row", "gain_sat_shifted", "carry_shifted",
                                                   "below_half_shifted", "c_top", "c_bottom"]
TARGETS = DIRECTED[:-2] + C_EDGES + ["c_zero_mse", "c_big_mse", "c_over", "c_under"]


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def clip(x, lo, hi):
    return max(lo, min(hi, x))


def redundant_signs(x, width):
    count = 0
    sign = (x >> (width - 1)) & 1
    for b in range(width - 2, -1, -1):
        if ((x >> b) & 1) != sign:
            break
        count += 1
    return count


def note_row(distance, shift, nonzero):
    """Count the row shifts of active streams."""
    if not nonzero:
        STATS["zero_row"] += 1
        return
    if distance in DISTANCES:
        STATS[f"distance_{distance}"] += 1
    if shift > 0:
        STATS["rows_shifted"] += 1
    if shift == ROW_SHIFT_MAX:
        STATS["rows_at_limit"] += 1


def lead_zeros(x, width):
    return width - x.bit_length()


class Packer:
    """Builds a packed struct value, first field most significant."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, field, width):
        self.value = (self.value << width) | (field & ((1 << width) - 1))
        self.width += width


def pack_hdr(p, hdr):
    for name, width in (("eoj", 1), ("dummy", 1), ("bg", 1), ("ctx", 3), ("bank", 1), ("tag", 4),
                        ("tone", 12), ("nstreams", 3), ("reason", 4)):
        p.add(hdr[name], width)


def pack_q(slot):
    p = Packer()
    pack_hdr(p, slot["qhdr"])
    p.add(slot["tone_exp"], 6)
    p.add(slot["load_exp"], 8)
    p.add(slot["load_mant"], 24)
    for index in range(31, -1, -1):
        re, im = slot["h"][index]
        p.add(im, 16)
        p.add(re, 16)
    return p.value


def pack_r(slot):
    p = Packer()
    pack_hdr(p, slot["hdr"])
    p.add(slot["ill_cond"], 1)
    p.add(slot["det_floored"], 1)
    p.add(slot["invalid"], 1)
    p.add(slot["r_exp"], 8)
    for k in range(3, -1, -1):
        p.add(slot["diag"][k], 24)
    for j in range(5, -1, -1):
        re, im = slot["off"][j]
        p.add(im, 24)
        p.add(re, 24)
    return p.value


def pack_word(word):
    p = Packer()
    p.add(0, 1)
    p.add(1, 1)
    p.add(word["det_floored"], 1)
    p.add(word["ill_cond"], 1)
    p.add(word["reason"], 4)
    p.add(word["exponent"], 8)
    for k in range(3, -1, -1):
        p.add(word["gain"][k], 16)
    for k in range(3, -1, -1):
        p.add(word["sinr"][k], 12)
    for index in range(31, -1, -1):
        re, im = word["w"][index]
        p.add(im, 14)
        p.add(re, 14)
    return p.value


def reference(slot, cfg, chains, streams):
    """Weight word and saturation event of one joined slot."""
    hdr = slot["hdr"]
    qhdr = slot["qhdr"]
    join_ok = (slot["gvalid"] and hdr["tone"] == qhdr["tone"] and hdr["tag"] == qhdr["tag"]
               and hdr["dummy"] == qhdr["dummy"])
    active = min(hdr["nstreams"], streams)
    blank = hdr["dummy"] or slot["invalid"] or not join_ok or active == 0
    sat = not join_ok
    word = {"det_floored": 0, "ill_cond": 0, "exponent": 0, "gain": [0] * 4, "sinr": [0] * 4,
            "w": [(0, 0)] * 32,
            "reason": hdr["reason"] if join_ok else reason_merge(hdr["reason"], REASON_INV_INVALID)}
    if blank:
        return word, sat
    word["det_floored"] = slot["det_floored"]
    word["ill_cond"] = slot["ill_cond"]

    # Hermitian R with clipped conjugates
    rm = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(4):
        rm[k][k] = (slot["diag"][k], 0)
    for j, (k, l) in enumerate(PAIRS):
        re, im = slot["off"][j]
        rm[k][l] = (re, im)
        if im == -(1 << 23):
            rm[l][k] = (re, (1 << 23) - 1)
            if l < active:
                sat = True
        else:
            rm[l][k] = (re, -im)

    # Products
    parts = []
    for k in range(4):
        for r in range(8):
            g_re = g_im = 0
            if k < active and r < chains:
                for l in range(active):
                    a_re, a_im = rm[k][l]
                    h_re, h_im = slot["h"][4 * r + l]
                    g_re += a_re * h_re + a_im * h_im
                    g_im += a_im * h_re - a_re * h_im
            parts += [g_re, g_im]

    # Row shift and mantissas of each stream
    row_shift = [0] * 4
    if any(parts):
        c = min(redundant_signs(x, 43) for x in parts)
        mant = []
        for k in range(4):
            row = parts[16 * k:16 * (k + 1)]
            c_k = min(redundant_signs(x, 43) for x in row) if any(row) else 43
            row_shift[k] = min(c_k - c, ROW_SHIFT_MAX)
            shift = 29 - c - row_shift[k]
            if k < active:
                note_row(c_k - c, row_shift[k], any(row))
            if shift > 0:
                row_mant = [min(rnd(x, shift), 8191) for x in row]
                below_half = [m == -4096 and x < -(4096 << shift) for m, x in zip(row_mant, row)]
                STATS["below_half"] += sum(below_half)
                if row_shift[k] > 0:
                    STATS["below_half_shifted"] += sum(below_half)
                    STATS["carry_shifted"] += sum(rnd(x, shift) > 8191 for x in row)
                row_mant = [-4097 if below else m for m, below in zip(row_mant, below_half)]
            else:
                row_mant = [x << -shift for x in row]
            mant += row_mant
        exponent = slot["r_exp"] - slot["tone_exp"] + 4 - c
        if exponent > 127 or exponent < -128:
            sat = True
        word["exponent"] = clip(exponent, -128, 127)
        word["w"] = [(mant[2 * n], mant[2 * n + 1]) for n in range(32)]

    # MSE, SINR and gain
    for k in range(active):
        diag = slot["diag"][k]
        load = slot["load_mant"]
        big = False
        if diag <= 0 or load == 0:
            sinr_code = 4095
            c_code = C_CODE_MIN
            STATS["c_zero_mse"] += 1
        else:
            ld = lead_zeros(diag, 24)
            lq = lead_zeros(load, 24)
            p = (load << lq) * (diag << ld)
            x = slot["load_exp"] + slot["r_exp"] - lq - ld
            if p >> 47:
                mm, em = p >> 32, x + 2
            else:
                mm, em = p >> 31, x + 1
            big = x >= 0 or (x == -1 and (p >> 47) == 1)
        if big:
            sinr_code = 0
            c_code = C_CODE_MAX
            sat = True
            STATS["c_big_mse"] += 1
        elif diag > 0 and load != 0:
            shift = 6 - x
            u = (1 << 40) - (p >> shift if shift < 48 else 0)
            lu = lead_zeros(u, 41)
            u16 = (u << lu) >> 25
            eu = 1 - lu
            rm_inv = lgm_recip(mm, 16, 16, 10)
            ps = u16 * rm_inv
            if ps >> 31:
                e, f = eu - em + 11, (ps >> 24) & 127
            else:
                e, f = eu - em + 10, (ps >> 23) & 127
            sinr_code = 0 if e <= 0 else (4095 if e >= 32 else e * 128 + f)
            c_code, c_sat = c_gain_code(mm, em, lgm_recip(u16, 16, 16, 10), eu)
            if c_sat:
                sat = True
                if row_shift[k] > 0:
                    STATS["gain_sat_shifted"] += 1
        sinr_code = max(sinr_code, cfg[hdr["ctx"]][0])
        sinr_code = min(sinr_code, cfg[hdr["ctx"]][1])
        if slot["det_floored"]:
            sinr_code = cfg[hdr["ctx"]][0]
        word["sinr"][k] = sinr_code
        word["gain"][k] = (row_shift[k] << 12) | c_code
    return word, sat


def c_gain_code(mm, em, ru, eu):
    """Code of c = MSE / (1 - MSE) from the tops of the MSE and its complement's reciprocal."""
    mt = mm >> 6
    rt = max(ru, 1 << 15) >> 6
    pc = mt * rt
    half = "high" if pc >> 19 else "low"
    STATS[f"c_product_{half}"] += 1
    if em - eu + 16 == 31:
        STATS[f"c_exponent_31_{half}"] += 1
    elif em - eu + 16 in (0, 1) and half == "low":
        STATS[f"c_exponent_{em - eu + 16}"] += 1
    if pc >> 19:
        e, f = em - eu + 17, (pc >> 12) & 127
    else:
        e, f = em - eu + 16, (pc >> 11) & 127
    if e >= 32:
        STATS["c_over"] += 1
        return C_CODE_MAX, True
    if e <= 0:
        STATS["c_under"] += 1
        return C_CODE_MIN, False
    return e * 128 + f, False


def quantize_block(values, width):
    """Common exponent, largest part within the block-floating rule."""
    peak = max(max(abs(v.real), abs(v.imag)) for v in values)
    if peak == 0:
        return [0j for _ in values], 0
    exponent = int(np.floor(np.log2(peak))) + 2
    scale = 2.0 ** (width - 1 - exponent)
    return [complex(clip(int(np.floor(v.real * scale)), -(1 << 23), (1 << 23) - 1),
                    clip(int(np.floor(v.imag * scale)), -(1 << 23), (1 << 23) - 1))
            for v in values], exponent


def random_entry(rng, multiple=1):
    return (rng.randrange(-32768, 32768) // multiple * multiple,
            rng.randrange(-32768, 32768) // multiple * multiple)


def directed_rows(rng, slot, kind, distance):
    """Diagonal R and channel columns that put one stream's row below another's."""
    hdr = slot["hdr"]
    hdr["nstreams"] = rng.choice([2, 3, 4])
    slot["qhdr"] = dict(hdr)
    slot["off"] = [(0, 0)] * 6
    slot["r_exp"] = 0
    slot["load_mant"] = rng.randrange(1 << 23, 1 << 24)
    slot["load_exp"] = rng.randrange(-30, -4)
    big, small = rng.sample([0, 1], 2)
    diag = [0] * 4
    columns = [[(0, 0)] * 8 for _ in range(4)]

    # Same column in both rows, the smaller diagonal an exact shift of the larger
    if kind in ("distance", "zero_row"):
        top = rng.randrange(20, 23)
        diag[big] = rng.randrange(1 << top, 1 << (top + 1)) >> 12 << 12
        diag[small] = 0 if kind == "zero_row" else diag[big] >> distance
        columns[big] = columns[small] = [random_entry(rng) for _ in range(8)]

    # Equal diagonals with an MSE just below one, the smaller column an exact shift
    elif kind == "gain_sat":
        diag[big] = diag[small] = rng.choice([(1 << 23) - 1, (1 << 22) - 1])
        slot["load_mant"] = 1 << 23
        slot["load_exp"] = lead_zeros(diag[big], 24) - 1
        columns[big] = [random_entry(rng, 1 << distance) for _ in range(8)]
        columns[small] = [(re >> distance, im >> distance) for re, im in columns[big]]

    # Largest part of the lower row one below a power of two
    elif kind == "carry":
        low_top = rng.randrange(14, 24 - distance)
        diag[small] = (1 << low_top) - 1
        diag[big] = rng.randrange(1 << (low_top + distance - 1), 1 << (low_top + distance))
        columns[big] = columns[small] = [(1, 0), (-1, 0), (0, 1)] + [(0, 0)] * 5

    # Largest part of the lower row just below -1/2
    elif kind == "below_half":
        low_top = rng.randrange(14, 23 - distance)
        diag[small] = (1 << low_top) + rng.randrange(1, (1 << (low_top - 13)) + 2)
        diag[big] = rng.randrange((1 << (low_top + distance)) + 1, 1 << (low_top + distance + 1))
        columns[big] = columns[small] = [(-1, 0), (0, 1)] + [(0, 0)] * 6

    # Streams 2 and 3 stay below the largest row
    for k in (2, 3):
        diag[k] = diag[big] >> rng.randrange(1, 4)
        if kind in ("distance", "zero_row", "gain_sat"):
            columns[k] = [(re >> 2, im >> 2) for re, im in columns[big]]
    slot["diag"] = diag
    slot["h"] = [columns[l][r] for r in range(8) for l in range(4)]


def c_edge_load(rng, slot, edge):
    """Loading that puts the c exponent of stream 0 where the product's top bit decides it."""
    slot["diag"][0] = rng.randrange(1 << 22, 1 << 23)
    d24 = slot["diag"][0] << 1
    if edge == "top":
        # MSE just below one, 1 - MSE near 2^-15 and at times just below it
        gap = 2.0 ** -rng.uniform(14.8, 16.2)
        if rng.random() < 0.5:
            gap = 2.0 ** -15 * (1 - rng.uniform(0, 0.0015))
        slot["load_mant"] = min(-(-int((1 << 47) * (1 - gap)) // d24), (1 << 24) - 1)
        slot["load_exp"] = -slot["r_exp"]
    else:
        # MSE near 2^-16, so that 1 - MSE keeps exponent 0 and e = em + 16 lies near 0
        slot["load_mant"] = rng.randrange(1 << 23, 1 << 24)
        slot["load_exp"] = rng.choice([-18, -17]) - slot["r_exp"] + 1


def make_slot(rng, index, case, chains):
    nstreams = rng.choice([1, 2, 3, 4, 4, 4])
    hdr = {"eoj": 0, "dummy": 0, "bg": rng.random() < 0.2, "ctx": rng.randrange(5),
           "bank": rng.randrange(2), "tag": rng.randrange(16), "tone": index % 4096,
           "nstreams": nstreams, "reason": rng.choice([0, 0, 0, 1, 6, 7])}
    if hdr["bg"]:
        hdr["ctx"] = 4

    # Channel, normalized to the block-floating rule
    h = np.zeros((8, 4), dtype=complex)
    h[:chains, :nstreams] = np.array(
        [[complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(nstreams)]
         for _ in range(chains)])
    if case == "cond":
        u, s, vh = np.linalg.svd(h[:chains, :nstreams], full_matrices=False)
        s = np.geomspace(1.0, 1.0 / rng.choice([10, 100, 1000]), len(s))
        h[:chains, :nstreams] = (u * s) @ vh
    peak = np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))
    tone_exp = int(np.floor(np.log2(peak))) + 2
    hn = np.round(h * 2.0 ** (15 - tone_exp))
    hq = [(int(clip(hn[r][s].real, -32768, 32767)), int(clip(hn[r][s].imag, -32768, 32767)))
          for r in range(8) for s in range(4)]

    # Loading and the inverse of the loaded Gram matrix
    snr_db = rng.uniform(-5, 45)
    load_value = 10 ** (-snr_db / 10) * 2.0 ** (-2 * tone_exp) * chains
    hf = np.array([[complex(*hq[4 * r + s]) for s in range(4)] for r in range(8)]) / 32768.0
    p = hf.conj().T @ hf + load_value * np.eye(4)
    for k in range(nstreams, 4):
        p[k, :] = 0
        p[:, k] = 0
        p[k, k] = max(p[j, j].real for j in range(nstreams))
    r_float = np.linalg.inv(p)
    entries = [r_float[k, k] for k in range(4)] + [r_float[k, l] for k, l in PAIRS]
    mant, r_exp = quantize_block(entries, INV_W)
    load_exp = int(np.floor(np.log2(load_value))) + 1
    load_mant = clip(int(load_value * 2.0 ** (24 - load_exp)), 1 << 23, (1 << 24) - 1)

    slot = {"hdr": hdr, "qhdr": dict(hdr), "h": hq, "tone_exp": clip(tone_exp, -32, 31),
            "load_mant": load_mant, "load_exp": load_exp - 1, "r_exp": clip(r_exp, -128, 127),
            "diag": [int(mant[k].real) for k in range(4)],
            "off": [(int(v.real), int(v.imag)) for v in mant[4:]],
            "invalid": 0, "det_floored": int(rng.random() < 0.05),
            "ill_cond": int(rng.random() < 0.1), "gvalid": 1, "rvalid": 1}

    # Special cases
    if case == "dummy":
        hdr["dummy"] = 1
        hdr["eoj"] = 1
        slot["qhdr"] = dict(hdr)
    elif case == "invalid":
        slot["invalid"] = 1
        slot["diag"] = [0] * 4
        slot["off"] = [(0, 0)] * 6
        slot["r_exp"] = 0
    elif case == "mismatch":
        slot["qhdr"]["tag"] = (hdr["tag"] + 1) % 16
    elif case == "orphan":
        slot["rvalid"] = 0
    elif case == "q_missing":
        slot["gvalid"] = 0
    elif case == "no_ru":
        hdr["nstreams"] = 0
        slot["qhdr"] = dict(hdr)
    elif case == "conj_sat":
        slot["off"][0] = (slot["off"][0][0], -(1 << 23))
    elif case == "exp_high":
        slot["r_exp"] = 127
        slot["tone_exp"] = -30
    elif case == "exp_low":
        slot["r_exp"] = -128
        slot["tone_exp"] = 31
    elif case == "big_mse":
        slot["load_exp"] = clip(slot["load_exp"] + 20, -128, 127)
    elif case == "zero_load":
        slot["load_mant"] = 0
        slot["load_exp"] = 0
    elif case == "carry":
        hdr["nstreams"] = 1
        slot["qhdr"] = dict(hdr)
        slot["h"] = [(0, 0)] * 32
        slot["h"][0] = (1, 0)
        slot["h"][4] = (-1, 0)
        slot["h"][8] = (0, 1)
        slot["diag"][0] = (1 << rng.randrange(14, 23)) - 1
    elif case == "below_half":
        hdr["nstreams"] = 1
        slot["qhdr"] = dict(hdr)
        slot["h"] = [(0, 0)] * 32
        slot["h"][0] = (-1, 0)
        slot["h"][4] = (0, 1)
        top = rng.randrange(14, 23)
        slot["diag"][0] = (1 << top) + rng.randrange(1, (1 << (top - 13)) + 2)
    elif case.startswith("distance_"):
        directed_rows(rng, slot, "distance", int(case.split("_")[1]))
    elif case == "zero_row":
        directed_rows(rng, slot, "zero_row", 0)
    elif case == "gain_sat_shifted":
        directed_rows(rng, slot, "gain_sat", rng.randrange(1, 9))
    elif case == "carry_shifted":
        directed_rows(rng, slot, "carry", rng.randrange(1, 9))
    elif case == "below_half_shifted":
        directed_rows(rng, slot, "below_half", rng.randrange(1, 9))
    elif case == "c_top":
        c_edge_load(rng, slot, "top")
    elif case == "c_bottom":
        c_edge_load(rng, slot, "bottom")
    elif case == "random_r":
        slot["diag"] = [rng.randrange(-(1 << 23), 1 << 23) for _ in range(4)]
        slot["off"] = [(rng.randrange(-(1 << 23), 1 << 23), rng.randrange(-(1 << 23), 1 << 23))
                       for _ in range(6)]
        slot["r_exp"] = rng.randrange(-128, 128)
        slot["load_exp"] = rng.randrange(-128, 128)
        slot["load_mant"] = rng.randrange(1 << 24)
        slot["tone_exp"] = rng.randrange(-32, 32)
    return slot


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--slots", type=int, default=3000)
    parser.add_argument("--seed", default="wgen_mixed")
    parser.add_argument("--chains", type=int, default=8)
    parser.add_argument("--streams", type=int, default=4)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = (["normal"] * 40 + ["cond"] * 20 + ["random_r"] * 10 + ["dummy", "invalid", "mismatch",
             "orphan", "q_missing", "no_ru", "conj_sat", "carry", "below_half", "exp_high", "exp_low", "big_mse",
             "zero_load"] + DIRECTED * 2)
    cfg = [(rng.randrange(0, 1200), rng.randrange(2800, 4096)) for _ in range(5)]
    os.makedirs(args.out, exist_ok=True)

    counts = {}
    with open(os.path.join(args.out, "slots.hex"), "w") as out:
        for index in range(args.slots):
            case = rng.choice(cases)
            counts[case] = counts.get(case, 0) + 1
            slot = make_slot(rng, index, case, args.chains)
            gap = rng.random() < 0.1
            if gap:
                slot["gvalid"] = slot["rvalid"] = 0
            word, sat = reference(slot, cfg, args.chains, args.streams)
            hdr = slot["hdr"]
            side = (slot["gvalid"] << 3) | (slot["rvalid"] << 2) | (int(sat) << 1)
            target = (hdr["bank"] << 14) | (hdr["eoj"] << 13) | (hdr["dummy"] << 12) | hdr["tone"]
            out.write(f"{side:x} {target:x} {pack_q(slot):x} {pack_r(slot):x} "
                      f"{pack_word(word):x}\n")
    with open(os.path.join(args.out, "cfg.hex"), "w") as out:
        for low, high in cfg:
            out.write(f"{low:x} {high:x}\n")
    print(f"gen_wgen_vectors: {args.slots} slots in {args.out}")
    for case in sorted(counts):
        print(f"gen_wgen_vectors: {case} {counts[case]}")
    print(f"gen_wgen_vectors: {STATS['below_half']} parts rounded down below -1/2")

    # Every directed row case must have reached its target
    missed = []
    for name in sorted(STATS):
        if name != "below_half":
            print(f"gen_wgen_vectors: reached {name} {STATS[name]} times")
        if name in TARGETS and STATS[name] == 0:
            missed.append(name)
    for name in missed:
        print(f"gen_wgen_vectors: FAIL no active stream reached {name}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
