# Integer primitives


def rnd(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def shift_by(value, amount):
    # Left shift for a positive amount, rounded right shift otherwise
    return value << amount if amount >= 0 else rnd(value, -amount)


def sig(value):
    # Smallest two's-complement width that holds the value
    return (value if value >= 0 else ~value).bit_length() + 1


def bitlen(value):
    return value.bit_length()


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def bf_shift(values, width):
    """Shift n that normalizes a set of width-bit values (left n, or -1 for one right shift)."""
    if all(v == 0 for v in values):
        return 0
    return (width - 1) - max(sig(v) for v in values)


def uf16_fields(word):
    return (word >> 10) & 0x3F, word & 0x3FF


def uf16_value(word):
    exponent, fraction = uf16_fields(word)
    return 0.0 if exponent == 0 else (1 + fraction / 1024) * 2.0 ** (exponent - 32)
