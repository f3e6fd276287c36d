# =============================================================================
# codes.py : spreading and secondary code generators
# =============================================================================

from dataclasses import dataclass

import numpy as np

LFSR_MASK = 0x3FFF
SLOT_WORDS = 128
SLOT_CHIPS = 4096
MEMORY_CODE_CHIPS = 4092


def parity(value):
    return bin(value).count("1") & 1


def stage_mask(stages):
    mask = 0
    for stage in stages:
        mask |= 1 << (stage - 1)
    return mask


def stages_to_state(bits):
    """State from a stage string, stage 1 first ('0101...')."""
    state = 0
    for index, bit in enumerate(bits):
        if bit == "1":
            state |= 1 << index
    return state


# -----------------------------------------------------------------------------
# Programmable generator
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class LfsrConfig:
    taps: int
    out: int
    init: int
    short: int = 0


@dataclass(frozen=True)
class LfsrCode:
    """Register settings of the hardware code generator for one signal."""
    length: int
    a: LfsrConfig
    b: LfsrConfig
    b2_init: int

    @property
    def b2(self):
        return LfsrConfig(self.b.taps, self.b.out, self.b2_init, self.b.short)


def lfsr_step(state, taps):
    return ((state << 1) | parity(state & taps)) & LFSR_MASK


def lfsr_next(state, count, config):
    """Register and short-cycle counter for the next chip (not across chip 0)."""
    if config.short != 0 and count == config.short - 1:
        return config.init, 0
    return lfsr_step(state, config.taps), count + 1


def lfsr_outputs(config, length):
    """Output bits for chips 0 .. length-1 of one register."""
    bits = np.zeros(length, dtype=np.uint8)
    states = np.zeros(length, dtype=np.int32)
    counts = np.zeros(length, dtype=np.int32)
    state, count = config.init, 0
    for chip in range(length):
        bits[chip] = parity(state & config.out)
        states[chip] = state
        counts[chip] = count
        state, count = lfsr_next(state, count, config)
    return bits, states, counts


def generator_chips(code):
    """Tracking and data chips of one code period, 0 = +1 and 1 = -1."""
    a_bits, _, _ = lfsr_outputs(code.a, code.length)
    b_bits, _, _ = lfsr_outputs(code.b, code.length)
    b2_bits, _, _ = lfsr_outputs(code.b2, code.length)
    return a_bits ^ b_bits, a_bits ^ b2_bits


def generator_state(code, chip):
    """Registers and counters (a, b, b2, cnt_a, cnt_b) holding chip `chip`."""
    _, a_states, a_counts = lfsr_outputs(code.a, chip + 1)
    _, b_states, b_counts = lfsr_outputs(code.b, chip + 1)
    _, b2_states, _ = lfsr_outputs(code.b2, chip + 1)
    return (int(a_states[chip]), int(b_states[chip]), int(b2_states[chip]),
            int(a_counts[chip]), int(b_counts[chip]))


# -----------------------------------------------------------------------------
# GPS L1 C/A
# -----------------------------------------------------------------------------

CA_LENGTH = 1023
CA_G1_TAPS = stage_mask([3, 10])
CA_G2_TAPS = stage_mask([2, 3, 6, 8, 9, 10])
CA_STAGE10 = stage_mask([10])
CA_ALL_ONES = 0x3FF

# PRN: (G2 phase selector taps, G2 delay in chips, first ten chips in octal)
CA_PRN = {
    1:  ((2, 6),  5,   0o1440),
    2:  ((3, 7),  6,   0o1620),
    3:  ((4, 8),  7,   0o1710),
    4:  ((5, 9),  8,   0o1744),
    5:  ((1, 9),  17,  0o1133),
    6:  ((2, 10), 18,  0o1455),
    7:  ((1, 8),  139, 0o1131),
    8:  ((2, 9),  140, 0o1454),
    9:  ((3, 10), 141, 0o1626),
    10: ((2, 3),  251, 0o1504),
}


def gps_ca_code(prn, form="selector"):
    """C/A generator settings, G2 by phase selector or by initial state."""
    selector, delay, _ = CA_PRN[prn]
    g1 = LfsrConfig(CA_G1_TAPS, CA_STAGE10, CA_ALL_ONES, CA_LENGTH)
    if form == "selector":
        g2 = LfsrConfig(CA_G2_TAPS, stage_mask(selector), CA_ALL_ONES, CA_LENGTH)
    else:
        state = CA_ALL_ONES
        for _ in range(CA_LENGTH - delay):
            state = lfsr_step(state, CA_G2_TAPS)
        g2 = LfsrConfig(CA_G2_TAPS, CA_STAGE10, state, CA_LENGTH)
    return LfsrCode(CA_LENGTH, g1, g2, g2.init)


def gps_ca_direct(prn):
    """Textbook C/A: G1 xor G2 delayed by the PRN's chip delay."""
    _, delay, _ = CA_PRN[prn]
    g1 = [1] * 10
    g2 = [1] * 10
    g1_out = []
    g2_out = []
    for _ in range(CA_LENGTH):
        g1_out.append(g1[9])
        g2_out.append(g2[9])
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    g1_out = np.array(g1_out, dtype=np.uint8)
    g2_out = np.array(g2_out, dtype=np.uint8)
    return g1_out ^ np.roll(g2_out, delay)


# -----------------------------------------------------------------------------
# GPS L5
# -----------------------------------------------------------------------------

L5_LENGTH = 10230
L5_XA_TAPS = stage_mask([9, 10, 12, 13])
L5_XB_TAPS = stage_mask([1, 3, 4, 6, 7, 8, 12, 13])
L5_STAGE13 = stage_mask([13])
L5_ALL_ONES = 0x1FFF
L5_XA_SHORT = 8190

# PRN: (I5 XB advance, I5 XB initial state, Q5 XB advance, Q5 XB initial state)
L5_PRN = {
    1: (266,  "0101011100100", 1701, "1001011001100"),
    2: (365,  "1100000110101", 323,  "0100011110110"),
    3: (804,  "0100000001000", 5292, "1111000100011"),
    4: (1138, "1011000100110", 2020, "0011101101010"),
}


def gps_l5_code(prn):
    """L5 settings with Q5 (pilot) on B and I5 (data) on B2."""
    _, i_init, _, q_init = L5_PRN[prn]
    xa = LfsrConfig(L5_XA_TAPS, L5_STAGE13, L5_ALL_ONES, L5_XA_SHORT)
    xb = LfsrConfig(L5_XB_TAPS, L5_STAGE13, stages_to_state(q_init), 0)
    return LfsrCode(L5_LENGTH, xa, xb, stages_to_state(i_init))


def gps_l5_direct(prn, component):
    """L5 I5 or Q5 from the XB code advance, stage-list registers."""
    i_advance, _, q_advance, _ = L5_PRN[prn]
    advance = i_advance if component == "I" else q_advance

    def run(taps, count, short=None):
        register = [1] * 13
        out = []
        for step in range(count):
            if short is not None and step % short == 0:
                register = [1] * 13
            out.append(register[12])
            feedback = 0
            for tap in taps:
                feedback ^= register[tap - 1]
            register = [feedback] + register[:12]
        return np.array(out, dtype=np.uint8)

    xa = run([9, 10, 12, 13], L5_LENGTH, short=L5_XA_SHORT)
    xb = run([1, 3, 4, 6, 7, 8, 12, 13], advance + L5_LENGTH)[advance:]
    return xa ^ xb


# -----------------------------------------------------------------------------
# Galileo E5a
# -----------------------------------------------------------------------------

# Octal polynomials and register 2 start values, typed in for a few PRNs.
# Stage i of a register is bit i of the octal polynomial (bit 0 is the
# constant term), and bit i-1 of a start value.
E5A_LENGTH = 10230
E5A_POLY_1 = 0o40503
E5A_POLY_2 = 0o50661
E5A_START = {
    1: (0o30305, 0o25652),
    2: (0o14234, 0o05142),
    3: (0o27213, 0o24723),
    4: (0o20577, 0o31751),
}


def galileo_e5a_code(prn):
    """E5a settings with E5a-Q (pilot) on B and E5a-I (data) on B2."""
    i_start, q_start = E5A_START[prn]
    register_1 = LfsrConfig(E5A_POLY_1 >> 1, 1 << 13, LFSR_MASK, 0)
    register_2 = LfsrConfig(E5A_POLY_2 >> 1, 1 << 13, q_start, 0)
    return LfsrCode(E5A_LENGTH, register_1, register_2, i_start)


def galileo_e5a_direct(prn, component):
    """E5a chips from a stage-list Fibonacci register per polynomial."""
    i_start, q_start = E5A_START[prn]
    start_2 = i_start if component == "I" else q_start

    def run(poly, start):
        coefficients = [(poly >> stage) & 1 for stage in range(1, 15)]
        register = [(start >> stage) & 1 for stage in range(14)]
        out = []
        for _ in range(E5A_LENGTH):
            out.append(register[13])
            feedback = 0
            for stage in range(14):
                feedback ^= coefficients[stage] & register[stage]
            register = [feedback] + register[:13]
        return np.array(out, dtype=np.uint8)

    return run(E5A_POLY_1, LFSR_MASK) ^ run(E5A_POLY_2, start_2)


def lfsr_period(taps, width):
    state = start = (1 << width) - 1
    for count in range(1, 1 << width):
        state = lfsr_step(state, taps) & ((1 << width) - 1)
        if state == start:
            return count
    return None


# -----------------------------------------------------------------------------
# Memory codes
# -----------------------------------------------------------------------------

def memory_code(seed, length=MEMORY_CODE_CHIPS):
    """Balanced pseudo-random memory code, 0 = +1 and 1 = -1."""
    rng = np.random.default_rng(seed)
    chips = np.zeros(length, dtype=np.uint8)
    chips[: length // 2] = 1
    rng.shuffle(chips)
    return chips


def memory_code_words(chips):
    """Code RAM words for one code, chip c in bit c mod 32 of word c // 32."""
    slots = -(-len(chips) // SLOT_CHIPS)
    padded = np.zeros(slots * SLOT_CHIPS, dtype=np.uint64)
    padded[: len(chips)] = chips
    words = padded.reshape(-1, 32)
    weights = np.left_shift(np.uint64(1), np.arange(32, dtype=np.uint64))
    return [int(word) for word in (words * weights).sum(axis=1)]


def code_ram_chips(words, slot, length):
    """Chips of a code read back from code RAM words."""
    base = slot * SLOT_WORDS
    chips = np.zeros(length, dtype=np.uint8)
    for chip in range(length):
        chips[chip] = (words[base + chip // 32] >> (chip % 32)) & 1
    return chips


# -----------------------------------------------------------------------------
# BOC(1,1) and secondary codes
# -----------------------------------------------------------------------------

def boc_chips(chips):
    """Half-chip sequence of code xor BOC(1,1), subcarrier +1 first."""
    half = np.repeat(chips, 2)
    half[1::2] ^= 1
    return half


def secondary_bits(text):
    return np.array([int(bit) for bit in text], dtype=np.uint8)


SECONDARY = {
    "CS25": secondary_bits("0011100000001010110110010"),
    "NH10": secondary_bits("0000110101"),
    "NH20": secondary_bits("00000100110101001110"),
    "CS20": secondary_bits("10000100001011101001"),
}


def chips_to_levels(bits):
    return 1 - 2 * bits.astype(np.int8)
