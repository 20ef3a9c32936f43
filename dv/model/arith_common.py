# Shared arithmetic helpers

from functools import lru_cache


@lru_cache(maxsize=None)
def seed_table(seed_width):
    frac = seed_width + 2
    table = []
    for index in range(1 << seed_width):
        middle = (1 << (seed_width + 1)) + 2 * index + 1
        table.append(((1 << (frac + seed_width + 3)) + middle) // (2 * middle))
    return table


def lgm_recip(x, in_width, out_width, seed_width=10):
    """Reciprocal of x / 2^in_width (MSB set), as r / 2^(out_width - 1)."""
    seed_frac = seed_width + 2
    corr_frac = out_width + 2
    prod_frac = in_width + seed_frac
    out_shift = seed_frac + corr_frac - (out_width - 1)

    # Seed from the bits below the MSB
    index = (x >> (in_width - 1 - seed_width)) & ((1 << seed_width) - 1)
    seed = seed_table(seed_width)[index]

    # One Newton step, every shift rounding half up
    prod = x * seed
    shift = prod_frac - corr_frac
    corr = ((1 << (prod_frac + 1)) - prod + (1 << (shift - 1))) >> shift
    result = (seed * corr + (1 << (out_shift - 1))) >> out_shift
    return min(result, (1 << out_width) - 1)
