# =============================================================================
# signal.py : synthetic GPS and Galileo IF signal generator
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import codes

SAMPLE_RATE = 45.0e6
BAND_L1 = 0
BAND_L5 = 1
SYMBOL_TABLE = 4096
CARRIER_HZ = {BAND_L1: 1575.42e6, BAND_L5: 1176.45e6}


# -----------------------------------------------------------------------------
# Signal components
# -----------------------------------------------------------------------------

@dataclass
class Component:
    """One spreading code on one carrier phase of a satellite signal."""
    chips: np.ndarray
    boc: bool = False
    secondary: np.ndarray = None
    symbol_periods: int = 0
    quadrature: bool = False
    weight: float = 1.0


@dataclass
class SignalType:
    name: str
    band: int
    chip_rate: float
    length: int
    pilot: Component
    data: Component = None

    def components(self):
        return [part for part in (self.pilot, self.data) if part is not None]


def gps_ca(prn):
    tracking, _ = codes.generator_chips(codes.gps_ca_code(prn))
    pilot = Component(tracking, symbol_periods=20)
    return SignalType("gps_ca", BAND_L1, 1.023e6, codes.CA_LENGTH, pilot)


def galileo_e1(pilot_seed, data_seed):
    scale = np.sqrt(0.5)
    pilot = Component(codes.memory_code(pilot_seed), boc=True,
                      secondary=codes.SECONDARY["CS25"], weight=-scale)
    data = Component(codes.memory_code(data_seed), boc=True, symbol_periods=1,
                     weight=scale)
    return SignalType("gal_e1", BAND_L1, 1.023e6, codes.MEMORY_CODE_CHIPS, pilot, data)


def gps_l5(prn):
    scale = np.sqrt(0.5)
    pilot_chips, data_chips = codes.generator_chips(codes.gps_l5_code(prn))
    pilot = Component(pilot_chips, secondary=codes.SECONDARY["NH20"],
                      quadrature=True, weight=scale)
    data = Component(data_chips, secondary=codes.SECONDARY["NH10"],
                     symbol_periods=10, weight=scale)
    return SignalType("gps_l5", BAND_L5, 10.23e6, codes.L5_LENGTH, pilot, data)


def galileo_e5a(prn):
    scale = np.sqrt(0.5)
    pilot_chips, data_chips = codes.generator_chips(codes.galileo_e5a_code(prn))
    pilot = Component(pilot_chips, secondary=codes.SECONDARY["CS20"],
                      quadrature=True, weight=scale)
    data = Component(data_chips, symbol_periods=20, weight=scale)
    return SignalType("gal_e5a", BAND_L5, 10.23e6, codes.E5A_LENGTH, pilot, data)


def custom_lfsr(code, band, chip_rate, secondary=None, symbol_periods=0):
    """Short test code from generator settings, one component."""
    tracking, _ = codes.generator_chips(code)
    pilot = Component(tracking, secondary=secondary, symbol_periods=symbol_periods)
    return SignalType("lfsr", band, chip_rate, code.length, pilot)


# -----------------------------------------------------------------------------
# Satellites and scenario
# -----------------------------------------------------------------------------

@dataclass
class Satellite:
    signal: SignalType
    doppler_hz: float = 0.0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    cn0_dbhz: float = 45.0
    data_seed: int = 1
    carrier_hz: float = None
    doppler_rate_hz_s: float = 0.0

    def __post_init__(self):
        if self.carrier_hz is None:
            self.carrier_hz = CARRIER_HZ[self.signal.band]

    @property
    def chip_rate(self):
        """Chip rate with the code Doppler of the carrier Doppler."""
        return self.signal.chip_rate * (1.0 + self.doppler_hz / self.carrier_hz)

    def code_phase_at(self, sample):
        """Code phase in chips, counted from the start of period 0."""
        phase = self.code_phase + self.chip_rate * sample / SAMPLE_RATE
        if self.doppler_rate_hz_s:
            time = np.asarray(sample, dtype=np.float64) / SAMPLE_RATE
            phase = phase + 0.5 * self.signal.chip_rate * self.doppler_rate_hz_s / self.carrier_hz * time ** 2
        return phase

    def carrier_cycles_at(self, sample, intermediate_hz):
        """Carrier phase in cycles at the IF, without the starting phase."""
        time = np.asarray(sample, dtype=np.float64) / SAMPLE_RATE
        return (intermediate_hz + self.doppler_hz) * time + 0.5 * self.doppler_rate_hz_s * time ** 2

    def data_symbols(self):
        rng = np.random.default_rng(self.data_seed)
        return rng.integers(0, 2, SYMBOL_TABLE, dtype=np.uint8)


@dataclass
class Scenario:
    samples: int
    intermediate_hz: dict = field(default_factory=lambda: {BAND_L1: 9.55e6, BAND_L5: 11.3e6})
    satellites: list = field(default_factory=list)
    seed: int = 1
    threshold: float = 1.0


# -----------------------------------------------------------------------------
# Chip sequences
# -----------------------------------------------------------------------------

def component_levels(satellite, component, sample_index):
    """Code, subcarrier, secondary and data product as +1/-1 per sample."""
    signal = satellite.signal
    phase = satellite.code_phase_at(sample_index)
    whole = np.floor(phase).astype(np.int64)
    if whole.min() < 0:
        raise ValueError("code phase must not be negative")
    period = np.floor_divide(whole, signal.length)
    chip = whole - period * signal.length
    bits = component.chips[chip].copy()

    if component.boc:
        half = (phase - whole) >= 0.5
        bits ^= half.astype(np.uint8)

    levels = codes.chips_to_levels(bits)
    if component.secondary is not None or component.symbol_periods:
        levels *= data_sign(satellite, component, period)
    return levels


def data_sign(satellite, component, period):
    """Known data and secondary sign of a component for code periods."""
    period = np.asarray(period, dtype=np.int64)
    bits = np.zeros(period.shape, dtype=np.uint8)
    if component.secondary is not None:
        bits ^= component.secondary[np.mod(period, len(component.secondary))]
    if component.symbol_periods:
        symbol = np.floor_divide(period, component.symbol_periods)
        bits ^= satellite.data_symbols()[np.mod(symbol, SYMBOL_TABLE)]
    return codes.chips_to_levels(bits)


# -----------------------------------------------------------------------------
# IF synthesis
# -----------------------------------------------------------------------------

def synthesize(scenario, band, rng):
    """Real IF samples of one band before quantization, unit noise power."""
    sample_index = np.arange(scenario.samples, dtype=np.int64)
    time = sample_index / SAMPLE_RATE
    noise = rng.standard_normal(scenario.samples)
    signal = np.zeros(scenario.samples)
    signal_power = 0.0

    # unit noise variance gives N0 = 2 / fs
    for satellite in scenario.satellites:
        if satellite.signal.band != band:
            continue
        power = 2.0 / SAMPLE_RATE * 10.0 ** (satellite.cn0_dbhz / 10.0)
        amplitude = np.sqrt(2.0 * power)
        signal_power += power
        frequency = scenario.intermediate_hz[band] + satellite.doppler_hz
        if satellite.doppler_rate_hz_s:
            cycles = satellite.carrier_cycles_at(sample_index, scenario.intermediate_hz[band])
            angle = 2.0 * np.pi * (cycles + satellite.carrier_phase)
        else:
            angle = 2.0 * np.pi * (frequency * time + satellite.carrier_phase)
        for component in satellite.signal.components():
            levels = component_levels(satellite, component, sample_index)
            carrier = -np.sin(angle) if component.quadrature else np.cos(angle)
            signal += amplitude * component.weight * levels * carrier

    return signal + noise, 1.0 + signal_power


def quantize(values, sigma, threshold):
    """Two-bit levels {-3, -1, +1, +3} with the magnitude threshold in sigma."""
    magnitude = np.where(np.abs(values) >= threshold * sigma, 3, 1)
    return np.where(values < 0, -magnitude, magnitude).astype(np.int8)


def generate(scenario):
    """Quantized levels of both bands, shape (2, samples)."""
    rng = np.random.default_rng(scenario.seed)
    levels = np.zeros((2, scenario.samples), dtype=np.int8)
    for band in (BAND_L1, BAND_L5):
        values, variance = synthesize(scenario, band, rng)
        levels[band] = quantize(values, np.sqrt(variance), scenario.threshold)
    return levels
