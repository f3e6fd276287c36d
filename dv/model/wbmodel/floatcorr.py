# =============================================================================
# floatcorr.py : floating-point prompt correlator for SNR reference
# =============================================================================

import dataclasses

import numpy as np

from . import signal


def epoch_samples(satellite, first_period, count):
    """First sample of each of `count` code periods from `first_period` on."""
    periods = np.arange(first_period, first_period + count + 1, dtype=np.float64)
    chips = periods * satellite.signal.length - satellite.code_phase
    return np.ceil(chips * signal.SAMPLE_RATE / satellite.chip_rate).astype(np.int64)


def prompt(levels, satellite, component, intermediate_hz, bounds):
    """Complex prompt sums over [bounds[k], bounds[k+1]) with an exact replica.

    The replica carries code, subcarrier and secondary code but no data
    symbols, like the hardware tracking arms, so `data_sign` removes them.
    """
    replica_part = dataclasses.replace(component, symbol_periods=0)
    start, stop = int(bounds[0]), int(bounds[-1])
    index = np.arange(start, stop, dtype=np.int64)
    replica = signal.component_levels(satellite, replica_part, index)
    frequency = intermediate_hz + satellite.doppler_hz
    angle = 2.0 * np.pi * (frequency * index / signal.SAMPLE_RATE + satellite.carrier_phase)
    if component.quadrature:
        angle = angle + np.pi / 2.0
    products = levels[start:stop] * replica * np.exp(-1j * angle)
    sums = np.add.reduceat(products, np.asarray(bounds[:-1]) - start)
    return sums


def symbol_signs(satellite, component, bounds):
    """Data symbol sign of each interval, taken at its first sample."""
    symbol_part = dataclasses.replace(component, secondary=None)
    if not symbol_part.symbol_periods:
        return np.ones(len(bounds) - 1)
    phase = satellite.code_phase_at(np.asarray(bounds[:-1], dtype=np.float64) + 0.5)
    period = np.floor(phase / satellite.signal.length).astype(np.int64)
    return signal.data_sign(satellite, symbol_part, period)


def snr_db(values, signs):
    """Coherent SNR of complex dump values after removing known signs."""
    wiped = np.asarray(values, dtype=np.complex128) * signs
    mean = wiped.mean()
    noise = np.mean(np.abs(wiped - mean) ** 2)
    power = np.abs(mean) ** 2 - noise / len(wiped)
    return 10.0 * np.log10(max(power, 1e-30) / noise)


def expected_snr_db(cn0_dbhz, seconds, loss_db=0.0):
    """Textbook coherent SNR for one dump: C/N0 times integration time."""
    return cn0_dbhz + 10.0 * np.log10(seconds) - loss_db
