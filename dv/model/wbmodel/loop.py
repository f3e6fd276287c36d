# =============================================================================
# loop.py : bit-exact loop assist update
# =============================================================================

from dataclasses import dataclass

MODE_HW = 1 << 0
MODE_CARR3 = 1 << 1
MODE_DLL2 = 1 << 2
MODE_PLL4Q = 1 << 3
MODE_FLL2Q = 1 << 4
MODE_DLLPOW = 1 << 5
MODE_AID = 1 << 6

SAT_FREQ = 1 << 0
SAT_ACCEL = 1 << 1
SAT_CODE = 1 << 2

CORDIC_STEPS = 16
CORDIC_W = 26
ANGLE_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)
HALF_CYCLE = 0x8000
DIV_ONE = 1 << 15
DIV_MAX = DIV_ONE - 1
CODE_RATE_MAX = 0x4000_0000
VALUE_W = 24
FLL_W = 16

COEF_NAMES = ("pll_k1", "pll_s1", "pll_k2", "pll_s2", "pll_k3", "pll_s3", "fll_k1", "fll_s1",
              "fll_k2", "fll_s2", "dll_k1", "dll_s1", "dll_k2", "dll_s2", "aid_k", "aid_s")
GAIN_NAMES = ("pll1", "pll2", "pll3", "fll1", "fll2", "dll1", "dll2", "aid")


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unsigned(value, width):
    return value & ((1 << width) - 1)


def saturate(value, width):
    """Clamped value and whether it was clamped."""
    top = (1 << (width - 1)) - 1
    bottom = -(1 << (width - 1))
    if value > top:
        return top, True
    if value < bottom:
        return bottom, True
    return value, False


def leading_zeros(value, width):
    return width - value.bit_length()


def gain(k, s, x):
    """T(k, s, x) = floor(k x 2^16 / 2^s), k signed."""
    return (k * x << 16) >> s


# -----------------------------------------------------------------------------
# CORDIC and divider
# -----------------------------------------------------------------------------

def cordic(x, y, four_quadrant):
    """Vectoring CORDIC; angle in 2^-16 cycle (signed 16 bits) and magnitude."""
    if x == 0 and y == 0:
        return 0, 0
    z = 0
    if x < 0:
        x, y = -x, -y
        if four_quadrant:
            z = HALF_CYCLE
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLE_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLE_TABLE[i]
        x, y, z = signed(x, CORDIC_W), signed(y, CORDIC_W), unsigned(z, 16)
    return signed(z, 16), x


def divide(n, d):
    """div(n, d) for d >= 0 and |n| <= d, in units of 2^-15."""
    if d == 0:
        return 0
    quotient = min((abs(n) << 15) // d, DIV_MAX)
    return -quotient if n < 0 else quotient


# -----------------------------------------------------------------------------
# Discriminators
# -----------------------------------------------------------------------------

def fll_normalize(values):
    magnitude = 0
    for value in values:
        magnitude |= abs(value)
    shift = max(0, leading_zeros(magnitude, VALUE_W) - 1)
    return [(value << shift) >> 8 for value in values]


def estimate(i_value, q_value):
    big, small = max(abs(i_value), abs(q_value)), min(abs(i_value), abs(q_value))
    return big + (small >> 1)


@dataclass
class Discriminators:
    pll: int
    fll: int
    dll: int
    side_peak: int


def discriminators(arms, mode, prev):
    """arms maps arm name to (I, Q); prev is (prev_ip, prev_qp, prev_valid)."""
    ip, qp = arms["p"]
    e_p, _ = cordic(ip, qp, bool(mode & MODE_PLL4Q))

    _, mag_e = cordic(*arms["e"], True)
    _, mag_l = cordic(*arms["l"], True)
    if mode & MODE_DLLPOW:
        shift = leading_zeros(mag_e | mag_l, CORDIC_W)
        a = ((mag_e << shift) & ((1 << CORDIC_W) - 1)) >> 10
        b = ((mag_l << shift) & ((1 << CORDIC_W) - 1)) >> 10
        e_d = divide(a * a - b * b, a * a + b * b)
    else:
        e_d = divide(mag_e - mag_l, mag_e + mag_l)

    prev_ip, prev_qp, prev_valid = prev
    if prev_valid:
        pi, pq, ci, cq = fll_normalize([prev_ip, prev_qp, ip, qp])
        cross = pi * cq - pq * ci
        dot = pi * ci + pq * cq
        e_f, _ = cordic(dot >> 9, cross >> 9, not mode & MODE_FLL2Q)
    else:
        e_f = 0

    side = 0
    if "ve" in arms:
        prompt = estimate(ip, qp)
        side = int(estimate(*arms["ve"]) > prompt or estimate(*arms["vl"]) > prompt)
    return Discriminators(e_p, e_f, e_d, side)


# -----------------------------------------------------------------------------
# Loop update
# -----------------------------------------------------------------------------

def coefficients(loop):
    """Signed gains (k, s) by name from the loop row fields."""
    names = dict(zip(GAIN_NAMES, zip(COEF_NAMES[0::2], COEF_NAMES[1::2])))
    return {name: (signed(loop["coef_" + k], 16), loop["coef_" + s]) for name, (k, s) in names.items()}


def record_arms(values, arm_names):
    """(I, Q) per arm from the 24-bit record values."""
    return {arm: (signed(values[2 * index], VALUE_W), signed(values[2 * index + 1], VALUE_W))
            for index, arm in enumerate(arm_names)}


def update(rate, loop, seq, arms, if_word, carr_applied=False, code_applied=False):
    """New rate and loop rows after one dump, or None in software-loop mode.

    rate and loop are row field dicts (unsigned fields); arms maps arm names to
    signed (I, Q). The carrier and code flags say that the dump's commit
    applied the shadow carrier or code rate word to the rate row.
    """
    mode = loop["coef_mode"]
    if not mode & MODE_HW:
        return None
    gains = coefficients(loop)
    disc = discriminators(arms, mode, (signed(loop["prev_ip"], VALUE_W),
                                       signed(loop["prev_qp"], VALUE_W), loop["prev_valid"]))
    e_p, e_f, e_d = disc.pll, disc.fll, disc.dll
    sat = loop["sat"]
    int_freq = signed(loop["int_freq"], 48)
    int_accel = signed(loop["int_accel"], 32)
    int_code = signed(loop["int_code"], 48)

    # carrier filter
    if mode & MODE_CARR3:
        int_accel, clamped = saturate(int_accel + gain(*gains["pll3"], e_p) + gain(*gains["fll2"], e_f), 32)
        sat |= SAT_ACCEL if clamped else 0
        freq_sum = int_freq + int_accel + gain(*gains["pll2"], e_p) + gain(*gains["fll1"], e_f)
    else:
        freq_sum = int_freq + gain(*gains["pll2"], e_p) + gain(*gains["fll1"], e_f)
    if carr_applied:
        carr_word = signed(rate["carr_freq"], 32)
        int_freq = carr_word << 16
    else:
        int_freq, clamped = saturate(freq_sum, 48)
        sat |= SAT_FREQ if clamped else 0
        carr_out, clamped = saturate(int_freq + gain(*gains["pll1"], e_p), 48)
        sat |= SAT_FREQ if clamped else 0
        carr_word = carr_out >> 16

    # code filter
    aid = 0
    if mode & MODE_AID:
        aid = gain(*gains["aid"], signed(carr_word - if_word, 32))
    if code_applied:
        code_word = rate["code_rate"]
        int_code, clamped = saturate((code_word << 16) - aid, 48)
        sat |= SAT_CODE if clamped else 0
    else:
        if mode & MODE_DLL2:
            int_code, clamped = saturate(int_code + gain(*gains["dll2"], e_d), 48)
            sat |= SAT_CODE if clamped else 0
        code_out, clamped = saturate(int_code + gain(*gains["dll1"], e_d) + aid, 48)
        sat |= SAT_CODE if clamped else 0
        code_word = min(max(code_out >> 16, 0), CODE_RATE_MAX)

    new_rate = dict(rate, carr_freq=unsigned(carr_word, 32), code_rate=code_word)
    new_loop = dict(loop)
    new_loop.update(int_freq=unsigned(int_freq, 48), int_accel=unsigned(int_accel, 32),
                    int_code=unsigned(int_code, 48), prev_ip=unsigned(arms["p"][0], VALUE_W),
                    prev_qp=unsigned(arms["p"][1], VALUE_W), prev_valid=1, sat=sat,
                    out_seq=seq, out_valid=1, out_side_peak=disc.side_peak,
                    out_disc_pll=unsigned(e_p, 16), out_disc_fll=unsigned(e_f, 16),
                    out_disc_dll=unsigned(e_d, 16), out_carr_freq=unsigned(carr_word, 32),
                    out_code_rate=code_word)
    return new_rate, new_loop


# -----------------------------------------------------------------------------
# Gain design
# -----------------------------------------------------------------------------

def quantize_gain(value, mantissa_bits=15):
    """(k, s) with k x 2^-s close to value and |k| below 2^15."""
    if value == 0:
        return 0, 0
    for shift in range(63, -1, -1):
        k = round(value * 2.0 ** shift)
        if abs(k) < 1 << mantissa_bits:
            return k, shift
    raise ValueError(f"gain {value} is too large for a 16-bit mantissa")


def loop_coefficients(sample_rate, integration_s, pll_bw=0.0, pll_order=2, fll_bw=0.0,
                      dll_bw=0.0, dll_order=1, el_spacing_chips=0.5, aid_ratio=None):
    """Loop row coefficient fields for the textbook loop filters.

    The PLL error is in 2^-16 cycle, the FLL error in 2^-16 cycle per dump
    and the DLL error in 2^-15 of the normalized envelope. Filter gains are
    in frequency word LSB per error LSB.
    """
    word_hz = sample_rate / 2.0 ** 32
    per_cycle = 1.0 / 2.0 ** 16 / word_hz
    gains = {name: 0.0 for name in GAIN_NAMES}
    if pll_bw:
        if pll_order == 3:
            w0 = pll_bw / 0.7845
            gains["pll1"] = 2.4 * w0 * per_cycle
            gains["pll2"] = 1.1 * w0 ** 2 * integration_s * per_cycle
            gains["pll3"] = w0 ** 3 * integration_s ** 2 * per_cycle
        else:
            w0 = pll_bw / 0.53
            gains["pll1"] = 1.414 * w0 * per_cycle
            gains["pll2"] = w0 ** 2 * integration_s * per_cycle
    if fll_bw:
        # the FLL error is a phase step per dump, so a frequency in cycles / T
        w0 = fll_bw / 0.25
        gains["fll1"] = w0 * per_cycle
    if dll_bw:
        # e_d is about tau / (1 - d) chips for half spacing d
        chip_word = 2.0 ** 32 / sample_rate / 2.0 ** 15 * (1.0 - el_spacing_chips)
        if dll_order == 2:
            w0 = dll_bw / 0.53
            gains["dll1"] = 1.414 * w0 * chip_word
            gains["dll2"] = w0 ** 2 * integration_s * chip_word
        else:
            gains["dll1"] = 4.0 * dll_bw * chip_word
    if aid_ratio:
        gains["aid"] = aid_ratio
    fields = {}
    for name, (k_name, s_name) in zip(GAIN_NAMES, zip(COEF_NAMES[0::2], COEF_NAMES[1::2])):
        k, s = quantize_gain(gains[name])
        fields["coef_" + k_name] = unsigned(k, 16)
        fields["coef_" + s_name] = s
    return fields
