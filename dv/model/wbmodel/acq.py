# =============================================================================
# acq.py : acquisition search, peak rule and START checks
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import codes, regs, tlm

SNAPSHOT_BLOCKS = 5625
SNAPSHOT_SAMPLES = 8 * SNAPSHOT_BLOCKS
MIN_COH_LEN = 32
MAX_HYP_STEP = 64
MIN_CODE_LEN = 64
MAX_CODE_LEN = 10240
MAX_CODE_RATE = 0x4000_0000
START_AHEAD_MAX = 2048
GROUP_HYPS = 16
PASS_SETUP_MAX = 16
FILL_CYCLES_MAX = 10240
POWER_BITS = 38
SUM_BITS = 64
TWO32 = 1 << 32

CAPTURE_L1 = 1 << 0
CAPTURE_L5 = 1 << 1
CTRL_BAND_LSB = 2
CTRL_DATA = 1 << 3

STATE_IDLE = 0
STATE_CAPTURING = 1
STATE_SEARCHING = 2
STATE_DONE = 3
STATE_ERROR = 4
CAUSE_GAP = 1
CAUSE_OVERFLOW = 2

CMD_START = 1
CMD_ABORT = 2

BASE = regs.VALUES["ACQ_BASE"]
OFFSET = {name: regs.VALUES["ACQ_" + name] for name in (
    "CMD", "STATUS", "CTRL", "START_BLK", "CODE_RATE", "HYP_START", "HYP_STEP", "HYP_COUNT",
    "DOPP_START", "DOPP_STEP", "DOPP_COUNT", "COH_LEN", "NONCOH", "WINDOW", "PERIOD", "CODE",
    "PEAK_POWER_LO", "PEAK_POWER_HI", "PEAK_BIN", "PEAK_HYP", "SECOND_POWER_LO",
    "SECOND_POWER_HI", "SECOND_BIN", "SECOND_HYP", "SUM_LO", "SUM_HI", "CYCLES")}

CODE_WORDS = -(-regs.LAYOUTS["CFG"][0] // 32)


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------

def code_config(code=None, length=None, boc=False, track_slot=0, data_slot=0, **extra):
    """Config row fields for the ACQ_CODE words, LFSR settings or a memory code."""
    cfg = {name: 0 for name in regs.LAYOUTS["CFG"][1]}
    cfg.update(boc_en=int(boc), track_slot=track_slot, data_slot=data_slot)
    if code is None:
        cfg.update(code_src=1, code_len=length)
    else:
        cfg.update(code_src=0, code_len=code.length if length is None else length,
                   lfsr_a_taps=code.a.taps, lfsr_a_out=code.a.out, lfsr_a_init=code.a.init,
                   lfsr_a_short=code.a.short, lfsr_b_taps=code.b.taps, lfsr_b_out=code.b.out,
                   lfsr_b_init=code.b.init, lfsr_b_short=code.b.short, lfsr_b2_init=code.b2_init)
    cfg.update(extra)
    return cfg


@dataclass
class AcqConfig:
    """Register contents of one search."""
    code: dict
    code_rate: int
    hyp_start: int
    hyp_step: int
    hyp_count: int
    dopp_start: int
    dopp_step: int
    dopp_count: int
    coh_len: int
    noncoh: int
    window_code: int
    window_bins: int
    period: int
    capture: int = CAPTURE_L1
    band: int = 0
    data: bool = False
    start_blk: int = 1

    @property
    def ctrl(self):
        return self.capture | (self.band << CTRL_BAND_LSB) | (CTRL_DATA if self.data else 0)

    @property
    def slot(self):
        return self.code["data_slot" if self.data else "track_slot"]

    @property
    def delays(self):
        return self.hyp_start + self.hyp_step * np.arange(self.hyp_count, dtype=np.int64)

    @property
    def words(self):
        steps = np.arange(self.dopp_count, dtype=np.int64)
        return (self.dopp_start + self.dopp_step * steps) % TWO32

    @property
    def passes(self):
        return -(-self.hyp_count // GROUP_HYPS) * self.dopp_count

    def registers(self):
        """(offset, value) pairs in the order the host writes them."""
        pairs = [("CTRL", self.ctrl), ("START_BLK", self.start_blk % TWO32),
                 ("CODE_RATE", self.code_rate), ("HYP_START", self.hyp_start),
                 ("HYP_STEP", self.hyp_step), ("HYP_COUNT", self.hyp_count),
                 ("DOPP_START", self.dopp_start % TWO32), ("DOPP_STEP", self.dopp_step % TWO32),
                 ("DOPP_COUNT", self.dopp_count), ("COH_LEN", self.coh_len),
                 ("NONCOH", self.noncoh),
                 ("WINDOW", self.window_code | (self.window_bins << 16)),
                 ("PERIOD", self.period)]
        out = [(OFFSET[name], value) for name, value in pairs]
        packed = regs.pack("CFG", {name: self.code.get(name, 0) for name in regs.LAYOUTS["CFG"][1]})
        for index, word in enumerate(regs.words(packed, regs.LAYOUTS["CFG"][0])):
            out.append((OFFSET["CODE"] + 4 * index, word))
        return out


# -----------------------------------------------------------------------------
# START checks
# -----------------------------------------------------------------------------

def start_refusals(config, build, head, held=(False, False)):
    """Reasons a START is refused, empty when it is accepted.

    `held` tells per band whether a complete snapshot is held from an
    earlier capture since the last core reset.
    """
    reasons = []
    h, b, k, n = config.hyp_count, config.dopp_count, config.noncoh, config.coh_len
    if h == 0 or b == 0 or k == 0 or n < MIN_COH_LEN or k * n > SNAPSHOT_BLOCKS:
        reasons.append("grid or integration count")
    t = config.period
    if (not 1 <= config.hyp_step <= MAX_HYP_STEP or t == 0 or config.hyp_start >= t
            or (h > 0 and (h - 1) * config.hyp_step >= t)):
        reasons.append("hypothesis spacing")
    length = config.code["code_len"]
    if not MIN_CODE_LEN <= length <= MAX_CODE_LEN:
        reasons.append("code length")
    elif config.code["code_src"] and config.slot + -(-length // codes.SLOT_CHIPS) > build.slots:
        reasons.append("memory code past the last slot")
    if config.code_rate > MAX_CODE_RATE:
        reasons.append("code rate")
    if build.bands < 2 and (config.capture & CAPTURE_L5 or config.band == 1):
        reasons.append("band L5 in a one-band build")
    if config.capture:
        if not 1 <= (config.start_blk - head) % TWO32 <= START_AHEAD_MAX:
            reasons.append("capture start not ahead of the head")
    captured = bool(config.capture & (1 << config.band))
    if not captured and not held[config.band]:
        reasons.append("no complete snapshot of the search band")
    return reasons


# -----------------------------------------------------------------------------
# Local code
# -----------------------------------------------------------------------------

def code_chips(config, code_ram):
    """Chips 0 to L-1 of the selected component, as the code fill loads them."""
    cfg = config.code
    if cfg["code_src"]:
        return tlm.CodeTable.ram_chips(code_ram, config.slot, cfg["code_len"])
    table = tlm.CodeTable(dict(cfg, data_en=0), code_ram)
    return table.data if config.data else table.track


def replica(config, chips, first, count):
    """Replica bit (0 = +1) for code delay index m = first .. first+count-1."""
    length = len(chips)
    m = np.arange(first, first + count, dtype=np.int64)
    phase = (m * config.code_rate) % (length << 32)
    bits = chips[phase >> 32].copy()
    if config.code["boc_en"]:
        bits ^= ((phase >> 31) & 1).astype(np.uint8)
    return bits


def mixer(levels, word):
    """Mixer output (I, Q) of snapshot samples for one frequency word."""
    n = np.arange(len(levels), dtype=np.int64)
    index = ((n * word) % TWO32) >> 29
    cos = np.array(tlm.CARRIER_COS, dtype=np.int64)[index]
    sin = np.array(tlm.CARRIER_SIN, dtype=np.int64)[index]
    samples = levels.astype(np.int64)
    return samples * cos, -samples * sin


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------

@dataclass
class Cell:
    power: int = 0
    bin: int = 0
    hyp: int = 0


@dataclass
class AcqResult:
    powers: np.ndarray
    peak: Cell = field(default_factory=Cell)
    second: Cell = field(default_factory=Cell)
    power_sum: int = 0

    def registers(self):
        """Result registers as (offset, value) pairs."""
        mask = (1 << 32) - 1
        pairs = [("PEAK_POWER_LO", self.peak.power & mask), ("PEAK_POWER_HI", self.peak.power >> 32),
                 ("PEAK_BIN", self.peak.bin), ("PEAK_HYP", self.peak.hyp),
                 ("SECOND_POWER_LO", self.second.power & mask),
                 ("SECOND_POWER_HI", self.second.power >> 32),
                 ("SECOND_BIN", self.second.bin), ("SECOND_HYP", self.second.hyp),
                 ("SUM_LO", self.power_sum & mask), ("SUM_HI", self.power_sum >> 32)]
        return [(OFFSET[name], value) for name, value in pairs]


def correlate_fft(config, levels, chips):
    """Coherent sums, shape (bins, segments, hypotheses), complex integer.

    The sums are formed by FFT in float64 and rounded. Every sum is far below
    2^53, and the rounding error is checked on every call.
    """
    delays = config.delays
    low, high = int(delays.min()), int(delays.max())
    span = high - low
    length = 8 * config.coh_len
    size = 1 << int(np.ceil(np.log2(length + span)))
    lags = high - delays
    sums = np.zeros((config.dopp_count, config.noncoh, config.hyp_count), dtype=np.complex128)
    spectra = []
    for segment in range(config.noncoh):
        start = length * segment
        code = 1 - 2 * replica(config, chips, start - high, length + span).astype(np.float64)
        spectra.append(np.fft.fft(code, size))
    worst = 0.0
    for index, word in enumerate(config.words):
        mix_i, mix_q = mixer(levels[: length * config.noncoh], int(word))
        mixed = (mix_i - 1j * mix_q).astype(np.complex128)
        for segment in range(config.noncoh):
            part = mixed[length * segment: length * (segment + 1)]
            # sum of (I + jQ) replica, from the spectrum of the conjugate
            value = np.fft.ifft(np.conj(np.fft.fft(part, size)) * spectra[segment])[lags]
            rounded = np.round(value.real) + 1j * np.round(value.imag)
            worst = max(worst, float(np.max(np.abs(value - rounded))))
            sums[index, segment] = rounded
    if worst > 0.05:
        raise ArithmeticError(f"FFT rounding error {worst}")
    return sums


def correlate_direct(config, levels, chips):
    """Coherent sums by direct products, for small grids and self-tests."""
    length = 8 * config.coh_len
    total = length * config.noncoh
    table = np.stack([1 - 2 * replica(config, chips, -int(p), total).astype(np.int64)
                      for p in config.delays])
    sums = np.zeros((config.dopp_count, config.noncoh, config.hyp_count), dtype=np.complex128)
    for index, word in enumerate(config.words):
        mix_i, mix_q = mixer(levels[:total], int(word))
        for segment in range(config.noncoh):
            part = slice(length * segment, length * (segment + 1))
            sum_i = table[:, part] @ mix_i[part]
            sum_q = table[:, part] @ mix_q[part]
            sums[index, segment] = sum_i + 1j * sum_q
    return sums


def cell_powers(sums):
    """Power per cell (bins, hypotheses) as int64."""
    sum_i = np.round(sums.real).astype(np.int64)
    sum_q = np.round(sums.imag).astype(np.int64)
    return (sum_i * sum_i + sum_q * sum_q).sum(axis=1)


def in_window(config, first, second):
    """True when cell `second` lies in the window of cell `first`."""
    start, step, period = config.hyp_start, config.hyp_step, config.period
    distance = abs((start + step * first.hyp) - (start + step * second.hyp))
    distance = min(distance, period - distance)
    return distance <= config.window_code and abs(first.bin - second.bin) <= config.window_bins


def pick_peaks(config, powers):
    """Peak and second peak by the ordered rule, cells bin by bin."""
    peak = Cell()
    second = Cell()
    for bin_index in range(powers.shape[0]):
        row = powers[bin_index]
        # only cells above the second power can change anything
        for hyp in np.nonzero(row > second.power)[0]:
            cell = Cell(int(row[hyp]), bin_index, int(hyp))
            if cell.power > peak.power:
                if not in_window(config, peak, cell):
                    second = peak
                peak = cell
            elif not in_window(config, peak, cell) and cell.power > second.power:
                second = cell
    return peak, second


def search(config, levels, code_ram=None, direct=False):
    """Search of one snapshot band (levels of samples 0 to 44,999)."""
    if len(levels) < 8 * config.coh_len * config.noncoh:
        raise ValueError("snapshot shorter than the integration")
    chips = code_chips(config, code_ram or {})
    sums = (correlate_direct if direct else correlate_fft)(config, levels, chips)
    powers = cell_powers(sums)
    if powers.max() >> POWER_BITS:
        raise ArithmeticError("cell power beyond 38 bits")
    peak, second = pick_peaks(config, powers)
    total = int(powers.sum(dtype=np.int64)) % (1 << SUM_BITS)
    return AcqResult(powers, peak, second, total)


def cycles_bound(config):
    """Upper bound of ACQ_CYCLES for a search without capture."""
    return FILL_CYCLES_MAX + config.passes * (config.noncoh * config.coh_len + PASS_SETUP_MAX)


# -----------------------------------------------------------------------------
# Grid helpers
# -----------------------------------------------------------------------------

def frequency_word(hertz, sample_rate=45.0e6):
    return int(round(hertz / sample_rate * TWO32)) % TWO32


def rate_word(chips_per_sample):
    return int(round(chips_per_sample * TWO32))
