# Seeded test channels

import zlib

import numpy as np

COND_BINS = (10, 30, 100, 1000, 10000)
SNR_POINTS = (0, 10, 20, 30, 40)
CHAIN_COUNT = 8
STREAM_COUNT = 4
ENTRY_RMS = 2.0 ** -3


def rng_for(name):
    # Derive a generator from a readable seed name
    return np.random.default_rng(zlib.crc32(name.encode()))


def quantize_q15(values):
    scale = 2.0 ** 15
    real = np.clip(np.floor(values.real * scale + 0.5), -scale, scale - 1)
    imag = np.clip(np.floor(values.imag * scale + 0.5), -scale, scale - 1)
    return (real + 1j * imag) / scale


def respread(h, cond, weak_only):
    # Replace the singular values, keeping both singular bases
    u, _, vh = np.linalg.svd(h, full_matrices=False)
    if weak_only:
        sv = np.ones(h.shape[-1])
        sv[-1] = 1.0 / cond
    else:
        sv = np.logspace(0.0, -np.log10(cond), h.shape[-1])
    out = u @ (sv[:, None] * vh)
    return out * (ENTRY_RMS * np.sqrt(out.size) / np.linalg.norm(out))


def spread_weak(rng, cond, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    # Give H a random left basis and a DFT right basis with random phases
    draw = (rng.standard_normal((chains, streams)) + 1j * rng.standard_normal((chains, streams))) / np.sqrt(2)
    left, _, _ = np.linalg.svd(draw, full_matrices=False)
    index = np.arange(streams)
    right = np.exp(-2j * np.pi * np.outer(index, index) / streams) / np.sqrt(streams)
    right = right * np.exp(2j * np.pi * rng.random(streams))[:, None] * np.exp(2j * np.pi * rng.random(streams))[None, :]

    # Keep both ends at 1 and 1 / cond and draw the middle values between them
    middle = [cond ** -rng.uniform(0.2, 0.8) for _ in range(streams - 2)]
    values = np.array([1.0] + middle + [1.0 / cond])[:streams]
    out = left @ (values[:, None] * right.conj().T)
    return out * (ENTRY_RMS * np.sqrt(out.size) / np.linalg.norm(out))


def rayleigh(rng, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    return (rng.standard_normal((chains, streams)) + 1j * rng.standard_normal((chains, streams))) / np.sqrt(2)


# Integer 8x4 channels chosen against the condition estimate, Q15 (re, im) per chain and stream
# The two searched channels were found by moving H one LSB at a time towards a smaller estimate.
# Keep every value exact, because their estimates depend on the rounding of P0.

# Columns 0 and 2 equal
EQUAL_COLUMNS = (
    ((2786, -2276), (-5563, 4053), (2786, -2276), (-2300, 3754)),
    ((-2362, -805), (-4291, 2267), (-2362, -805), (-220, 133)),
    ((-3191, 4057), (984, -1743), (-3191, 4057), (459, -9980)),
    ((5367, -4036), (-2198, -1101), (5367, -4036), (1279, -520)),
    ((2323, 5744), (-665, -416), (2323, 5744), (-3534, -511)),
    ((3544, 6412), (5400, -6299), (3544, 6412), (-1393, -4151)),
    ((2444, 111), (-1281, -612), (2444, 111), (-1254, -3830)),
    ((3161, -4808), (-1961, 2673), (3161, -4808), (7861, 1004)),
)

# Columns 0 and 2 equal at full scale, with stream 3 of the sample near a Q-axis decision boundary
EQUAL_COLUMNS_FULL_SCALE = (
    ((7260, 8280), (3396, 32767), (7260, 8280), (27204, -17736)),
    ((-4452, -29388), (24168, 22248), (-4452, -29388), (-7836, 30624)),
    ((11808, 20544), (-17640, -19728), (11808, 20544), (-5988, -19968)),
    ((5028, 11892), (-1704, 228), (5028, 11892), (-48, -32768)),
    ((28272, 5928), (32767, 30252), (28272, 5928), (32767, -1092)),
    ((23892, 8472), (2568, 21228), (23892, 8472), (-12024, -29028)),
    ((-960, -7896), (13896, 10548), (-960, -7896), (8796, -9780)),
    ((8232, 28716), (7512, -9012), (8232, 28716), (4296, -2616)),
)
EQUAL_COLUMNS_FULL_SCALE_SAMPLE = (
    (-32768, -27524), (32767, 9441), (-32768, 22406), (-32768, -1594),
    (-21541, 23053), (-32768, 32767), (1259, -12205), (-32768, 16619),
)

# Column 2 a turned copy of column 0 at 0.7, clipped at full scale, and its data sample
COLLINEAR_FULL_SCALE = (
    ((32767, 9948), (5796, 3636), (-12636, 27720), (3288, -1164)),
    ((4296, 13392), (8292, 25944), (-9780, 1116), (20652, -1284)),
    ((32767, 14916), (22104, 12000), (-15168, 22680), (5472, -5304)),
    ((2448, 31080), (14448, -19860), (-21672, -2580), (32767, -22872)),
    ((32767, 11940), (1728, 5460), (-13380, 24324), (-27648, -11364)),
    ((26508, 18300), (28476, -18348), (-16200, 15684), (12324, 18648)),
    ((6912, 888), (-13428, 21132), (-1560, 4620), (-25512, 9576)),
    ((10416, -7128), (24504, -32768), (3468, 8124), (10152, 8364)),
)
COLLINEAR_FULL_SCALE_SAMPLE = (
    (-26682, -12418), (-13224, -10082), (-17524, -16516), (-32768, -23048),
    (7993, 12514), (-19668, -32768), (32767, 10926), (-21265, -32768),
)

# Column 2 a turned copy of column 0 at 0.99, broken by clipping, and a sample whose stream 2 lies just inside
# the I-axis boundary at 2a of 16-QAM, from a draw at 35 to 40 dB
COPY_FULL_SCALE = (
    ((-14328, -32768), (12600, 10716), (32767, 32767), (-8160, -2016)),
    ((21420, 10848), (6888, -29196), (-23760, 768), (12492, 30876)),
    ((-32768, -25572), (18324, -4164), (32767, 2592), (1524, 26712)),
    ((3624, 6156), (7608, 8424), (-6072, -3624), (17592, -5556)),
    ((-828, 28140), (10548, -23448), (-12672, -24828), (-23160, -5796)),
    ((-1380, 16500), (21336, -13740), (-6648, -14976), (-9540, 10068)),
    ((6252, 32767), (12132, -9540), (-26004, -32768), (-7020, 17796)),
    ((9288, 4560), (12588, 16176), (-10236, 456), (9996, 13800)),
)
COPY_FULL_SCALE_SAMPLE = (
    (32767, 32767), (-32768, 32767), (32767, 32767), (8241, 8145),
    (-32768, -32768), (-23259, -30210), (-32768, -32768), (-27820, 32767),
)

# Columns 1 and 2 each a turned copy of column 0 at 0.9 plus a small independent part, and a sample, from a draw
# at 35 to 40 dB whose stream 0 gave the largest LLR over the bound at ILL_DERATE 0xFF
TRIPLE_FULL_SCALE = (
    ((-13164, 16872), (-2004, 19080), (5160, -18480), (-6312, 12276)),
    ((-5892, 10944), (708, 11016), (1116, -11328), (-2184, 21276)),
    ((12324, 25584), (21480, 14328), (-18564, -17364), (-3000, -18072)),
    ((21000, -12636), (10344, -19512), (-13596, 17460), (22872, 7668)),
    ((-13452, 1644), (-9636, 7824), (10476, -5772), (15072, 25500)),
    ((-180, -4752), (-1992, -3552), (2064, 3660), (12744, -24)),
    ((-20952, -30564), (-30348, -13800), (27732, 18756), (-32268, -25380)),
    ((16524, -32768), (-4872, -32768), (-1476, 32767), (19380, 23520)),
)
TRIPLE_FULL_SCALE_SAMPLE = (
    (32767, -4521), (32668, -22893), (19085, -9856), (-32768, -32768),
    (7455, -22266), (-20917, -4974), (-2656, 32767), (-32768, -32768),
)

# Condition number 10 with two weak directions, the largest estimate of 3,000 draws
COND10_TWO_WEAK = (
    ((318, -1687), (226, -295), (45, 1847), (495, -12)),
    ((-623, -647), (-178, 17), (1696, -2323), (974, 558)),
    ((-1377, -2061), (-458, -247), (2074, 258), (1453, -1254)),
    ((-349, -1649), (82, 265), (772, -566), (1347, 414)),
    ((347, -3298), (-90, -526), (4562, 747), (1315, 1526)),
    ((-1167, 1161), (216, -281), (2708, 1156), (-2664, -1079)),
    ((916, 2638), (489, 292), (1398, -1205), (-2553, 1323)),
    ((-849, 1714), (303, -142), (2558, 1906), (-2501, -585)),
)

# Searched at condition number 100.8
COND101_SEARCHED = (
    ((1685, 1034), (2241, -148), (3858, 1240), (2255, -629)),
    ((1684, -1582), (1765, -763), (4465, -4514), (346, -3263)),
    ((-892, 276), (717, 175), (1090, 345), (270, 393)),
    ((-78, 2521), (1418, 1146), (122, 2199), (1556, 1211)),
    ((936, -1686), (1020, -668), (4018, -3226), (117, -2397)),
    ((1802, 239), (137, 723), (3111, -98), (1436, -1478)),
    ((-1116, -52), (-1007, -419), (-1330, -1266), (-732, 293)),
    ((-3721, 920), (-4188, -778), (-8755, -60), (-2916, 3203)),
)

# Searched at condition number 1,044
COND1044_SEARCHED = (
    ((65, -2515), (-31, -2691), (2105, 1627), (-892, -6994)),
    ((1860, 4209), (3928, 2433), (-4317, 571), (7409, 5978)),
    ((-64, -1947), (-2126, -1920), (2995, 43), (-4386, -3554)),
    ((-60, -171), (-54, 582), (1159, -987), (-1126, 128)),
    ((-745, 306), (-387, 953), (818, -289), (-1082, 282)),
    ((-2108, -1681), (-1840, 1108), (2104, -9), (-2285, -2074)),
    ((3248, 2041), (3059, 70), (-4150, 2490), (8738, 2776)),
    ((952, 3449), (2995, 1006), (-3445, -3945), (681, 7290)),
)


def integer_channel(values):
    return np.array([[complex(re, im) for re, im in row] for row in values]) / 32768


def channel_set(count, cond, seed, chains=CHAIN_COUNT, streams=STREAM_COUNT):
    # Alternate log-spaced spreads and one weak direction
    rng = rng_for(f"{seed}_cond{cond}")
    out = np.empty((count, chains, streams), dtype=complex)
    for index in range(count):
        out[index] = quantize_q15(respread(rayleigh(rng, chains, streams), cond, index % 2 == 1))
    return out


def encode_noise(value):
    # Largest exponent whose mantissa fits 8 bits: value = m * 2^(-8 - 2e)
    if value <= 0:
        return 0, 0
    best = (min(255, int(np.floor(value * 2.0 ** 8 + 0.5))), 0)
    for exponent in range(1, 16):
        mantissa = int(np.floor(value * 2.0 ** (8 + 2 * exponent) + 0.5))
        if mantissa > 255:
            break
        best = (mantissa, exponent)
    return best


def decode_noise(mantissa, exponent):
    return mantissa * 2.0 ** (-8 - 2 * exponent)


def noise_for_snr(h, snr_db):
    # Per-chain noise variance for the mean received power per chain
    power = np.sum(np.abs(h) ** 2, axis=(-2, -1)) / h.shape[-2]
    values = power / 10.0 ** (snr_db / 10.0)
    return np.array([decode_noise(*encode_noise(v)) for v in values])
