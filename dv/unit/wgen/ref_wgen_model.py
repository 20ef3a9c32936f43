#!/usr/bin/env python3
# Weight words from the model
"""Compute every weight word of a vector set with the model's weight generation and write a model vector set."""

import argparse
import pathlib
import shutil
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))

import arith_inv  # noqa: E402
import arith_wgen  # noqa: E402
from arith_back import reason_merge  # noqa: E402
from arith_common import lgm_recip  # noqa: E402
from fixed import rnd, sig, to_signed  # noqa: E402
from lgm_model import INV_INVALID  # noqa: E402

HEADER = (("reason", 4), ("nstreams", 3), ("tone", 12), ("tag", 4), ("bank", 1), ("ctx", 3),
          ("bg", 1), ("dummy", 1), ("eoj", 1))
WORD_FIELDS = 32 * 2 + 4 + 4 + 5
ROW_SHIFT_MAX = 9
C_CODE_MIN = 128
C_CODE_MAX = 4095
STATS = {"model_unshifted": 0}


class Reader:
    """Takes fields of a packed struct value, least significant first."""

    def __init__(self, value):
        self.value = value

    def take(self, width, signed=False):
        field = self.value & ((1 << width) - 1)
        self.value >>= width
        return to_signed(field, width) if signed else field


def unpack_header(reader):
    return {name: reader.take(width) for name, width in HEADER}


def unpack_q(value):
    reader = Reader(value)
    h = []
    for _ in range(32):
        real = reader.take(16, True)
        h.append((real, reader.take(16, True)))
    load_mant = reader.take(24)
    load_exp = reader.take(8, True)
    tone_exp = reader.take(6, True)
    return {"h": h, "load": (load_mant, load_exp), "tone_exp": tone_exp, "hdr": unpack_header(reader)}


def unpack_r(value):
    reader = Reader(value)
    off = []
    for _ in range(6):
        real = reader.take(24, True)
        off.append((real, reader.take(24, True)))
    diag = [reader.take(24, True) for _ in range(4)]
    exponent = reader.take(8, True)
    invalid = reader.take(1)
    det_floored = reader.take(1)
    ill_cond = reader.take(1)
    inv = arith_inv.InvResult(diag, off, exponent, bool(ill_cond), bool(det_floored), bool(invalid),
                              False)
    return inv, unpack_header(reader)


def unpack_word(value):
    reader = Reader(value)
    w = []
    for _ in range(32):
        real = reader.take(14, True)
        w.append((real, reader.take(14, True)))
    sinr = [reader.take(12) for _ in range(4)]
    gain = [reader.take(16) for _ in range(4)]
    exponent = reader.take(8, True)
    reason = reader.take(4)
    ill_cond = reader.take(1)
    det_floored = reader.take(1)
    valid = reader.take(1)
    return w + sinr + gain + [exponent, reason, ill_cond, det_floored, valid]


def pack_word(word):
    value = 0
    fields = [(int(word.valid), 1), (int(word.det_floored), 1), (int(word.ill_cond), 1),
              (word.reason, 4), (word.exponent, 8)]
    fields += [(word.gain[k], 16) for k in range(3, -1, -1)]
    fields += [(word.sinr[k], 12) for k in range(3, -1, -1)]
    for index in range(31, -1, -1):
        real, imag = word.w[index // 8][index % 8]
        fields += [(imag, 14), (real, 14)]
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def c_code(diag, load_mant, load_exp, e_r):
    """Code of c = MSE / (1 - MSE) of one active stream, by the gain steps of the arithmetic."""
    if diag <= 0 or load_mant == 0:
        return C_CODE_MIN
    ld = 24 - diag.bit_length()
    lq = 24 - load_mant.bit_length()
    p = (load_mant << lq) * (diag << ld)
    x = load_exp + e_r - lq - ld
    top = p >> 47
    if x >= 0 or (x == -1 and top):
        return C_CODE_MAX
    mm, em = (p >> 32, x + 2) if top else (p >> 31, x + 1)
    u = (1 << 40) - (p >> (6 - x) if 6 - x < 48 else 0)
    lu = 41 - u.bit_length()
    u16 = (u << lu) >> 25
    eu = 1 - lu
    ru = lgm_recip(u16, 16, 16, 10)
    pc = (mm >> 6) * (max(ru, 1 << 15) >> 6)
    if pc >> 19:
        e, f = em - eu + 17, (pc >> 12) & 0x7F
    else:
        e, f = em - eu + 16, (pc >> 11) & 0x7F
    if e <= 0:
        return C_CODE_MIN
    return C_CODE_MAX if e >= 32 else e * 128 + f


def gain_fields(word, inv, q_load, na, row_shift):
    """Replace the model's gains by the gain fields of the active streams."""
    for k in range(4):
        word.gain[k] = 0
        if k < na:
            code = c_code(inv.diag[k], q_load[0], q_load[1], inv.exponent)
            word.gain[k] = (row_shift[k] << 12) | code
    return word


def mantissa(value, shift):
    if shift <= 0:
        return value << -shift
    rounded = min(rnd(value, shift), 8191)
    if rounded == -4096 and value < -(4096 << shift):
        rounded = -4097
    return rounded


def shift_rows(word, inv, hn, q_load, na, chains):
    """Requantize the weights of every stream under its own row shift and set its gain field."""
    r_mat = arith_wgen.r_matrix(inv, [], na)
    rows = []
    for k in range(4):
        row = []
        for r in range(8):
            g_re = g_im = 0
            if k < na and r < chains:
                for l in range(na):
                    rr, ri = r_mat[k][l]
                    hr, hi = hn[r][l]
                    g_re += rr * hr + ri * hi
                    g_im += ri * hr - rr * hi
            row.append((g_re, g_im))
        rows.append(row)
    parts = [value for row in rows for pair in row for value in pair]
    if not any(parts):
        return word

    # Scale each stream's largest part to 14 bits, at most 9 bits above the tone's scale
    c = min(43 - sig(value) for value in parts)
    row_shift = [0] * 4
    for k in range(4):
        row_parts = [value for pair in rows[k] for value in pair]
        c_k = min(43 - sig(value) for value in row_parts) if any(row_parts) else 43
        row_shift[k] = min(c_k - c, ROW_SHIFT_MAX)
        shift = 29 - c - row_shift[k]
        word.w[k] = [(mantissa(re, shift), mantissa(im, shift)) for re, im in rows[k]]
    return gain_fields(word, inv, q_load, na, row_shift)


def model_word(q_valid, q_value, r_value, cfg, chains, streams):
    """Weight word of one R slot, with the join and blank rules of the weight generator."""
    q = unpack_q(q_value)
    inv, hdr = unpack_r(r_value)
    joined = (q_valid and q["hdr"]["tone"] == hdr["tone"] and q["hdr"]["tag"] == hdr["tag"]
              and q["hdr"]["dummy"] == hdr["dummy"])
    active = min(hdr["nstreams"], streams)
    if hdr["dummy"] or not joined:
        word = arith_wgen.WeightWord()
    else:
        hn = [[q["h"][4 * r + l] for l in range(4)] for r in range(8)]
        sinr_min, sinr_max = cfg[hdr["ctx"]]

        # The Q slot carries the loading already as mantissa and exponent
        convert = arith_wgen.ufloat24
        arith_wgen.ufloat24 = lambda load: load
        try:
            word = arith_wgen.weights(inv, hn, q["tone_exp"], q["load"], active, chains, sinr_min,
                                      sinr_max)
        finally:
            arith_wgen.ufloat24 = convert

        # Requantize under the row shift and count the words it changes
        if not inv.invalid and active > 0:
            word = gain_fields(word, inv, q["load"], active, word.row_shift)
        unshifted = pack_word(word)
        if not inv.invalid and active > 0:
            word = shift_rows(word, inv, hn, q["load"], active, chains)
        if pack_word(word) != unshifted:
            STATS["model_unshifted"] += 1
    word.reason = hdr["reason"] if joined else reason_merge(hdr["reason"], INV_INVALID)
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--chains", type=int, default=8)
    parser.add_argument("--streams", type=int, default=4)
    args = parser.parse_args()
    cfg = []
    for line in (args.vectors / "cfg.hex").read_text().splitlines():
        if line.strip():
            low, high = line.split()[:2]
            cfg.append((int(low, 16), int(high, 16)))

    # Replace every expected word by the model's
    print(f"ref_wgen_model: {args.vectors}, {args.chains} x {args.streams}", flush=True)
    lines = []
    words = differing = 0
    for index, line in enumerate((args.vectors / "slots.hex").read_text().split("\n")):
        if not line.strip():
            continue
        side, target, q_value, r_value, expected = (int(token, 16) for token in line.split())
        if side >> 2 & 1:
            word = model_word(side >> 3 & 1, q_value, r_value, cfg, args.chains, args.streams)
            packed = pack_word(word)
            words += 1
            if packed != expected:
                differing += 1
                names = [f"w{n}.{part}" for n in range(32) for part in ("re", "im")]
                names += [f"sinr{k}" for k in range(4)] + [f"gain{k}" for k in range(4)]
                names += ["exponent", "reason", "ill_cond", "det_floored", "valid"]
                wrong = [f"{name} model {ours} vectors {theirs}" for name, ours, theirs
                         in zip(names, unpack_word(packed), unpack_word(expected)) if ours != theirs]
                if differing <= 10:
                    print(f"ref_wgen_model: MISMATCH slot {index}: {', '.join(wrong[:4])}")
            expected = packed
        lines.append(f"{side:x} {target:x} {q_value:x} {r_value:x} {expected:x}")
    args.out.mkdir(parents=True, exist_ok=True)
    shutil.copy(args.vectors / "cfg.hex", args.out / "cfg.hex")
    (args.out / "slots.hex").write_text("\n".join(lines) + "\n")
    print(f"ref_wgen_model: {words} weight words of {WORD_FIELDS} fields written to {args.out},"
          f" {differing} differ from the generator's words", flush=True)
    print(f"ref_wgen_model: the row shift changed {STATS['model_unshifted']} of the words that"
          " the model's weight generation gives", flush=True)
    return 1 if differing else 0


if __name__ == "__main__":
    sys.exit(main())
