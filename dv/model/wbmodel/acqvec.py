# =============================================================================
# acqvec.py : acquisition unit test vectors
# =============================================================================

import argparse
import sys
import time
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

from . import acq, codes, signal, tlm
from .signal import BAND_L1, BAND_L5, Satellite, Scenario

SAMPLE_RATE = signal.SAMPLE_RATE
TWO32 = 1 << 32
TRAIL_BLOCKS = 4
FILLER_BLOCKS = 64

# 127-chip test code at an eighth of a chip per sample, 1,016 samples a period
M7 = codes.LfsrCode(127, codes.LfsrConfig(0x60, 0x40, 0x7F, 0), codes.LfsrConfig(0, 0, 0, 0), 0)
EIGHTH = 1 << 29
QUARTER = 1 << 30
# every chip +1, so that every hypothesis sees the whole signal
FLAT = codes.LfsrCode(64, codes.LfsrConfig(0, 0, 0, 0), codes.LfsrConfig(0, 0, 0, 0), 0)


@dataclass
class Source:
    """One signal in the snapshot, placed by its code delay in samples."""
    chips: np.ndarray
    rate: int
    delay: float
    hertz: float
    cn0: float = 55.0
    band: int = BAND_L1
    boc: bool = False
    phase: float = 0.3


@dataclass
class UnitCase:
    name: str
    config: acq.AcqConfig
    sources: list = field(default_factory=list)
    head: int = 0x100
    memory: dict = field(default_factory=dict)
    builds: tuple = ("large", "small")
    expect_ok: bool = True
    held: tuple = (False, False)
    full_scale: np.ndarray = None
    seed: int = 1
    check: object = None


# -----------------------------------------------------------------------------
# Snapshot synthesis
# -----------------------------------------------------------------------------

def satellite(source):
    chips_per_sample = source.rate / TWO32
    length = len(source.chips)
    part = signal.Component(source.chips, boc=source.boc)
    kind = signal.SignalType("test", source.band, chips_per_sample * SAMPLE_RATE, length, part)
    # chip 0 at sample `delay`, counted from the snapshot start
    phase = (-source.delay * chips_per_sample) % length
    # no code Doppler, because the search rate does not follow the bin
    return Satellite(kind, doppler_hz=source.hertz, code_phase=phase, cn0_dbhz=source.cn0,
                     carrier_phase=source.phase, carrier_hz=float("inf"))


def snapshot_levels(case):
    """Levels of both bands over the 45,000 samples of the snapshot."""
    if case.full_scale is not None:
        return case.full_scale
    # each source carries its whole frequency, so the IF is zero
    sats = [satellite(source) for source in case.sources]
    scenario = Scenario(samples=acq.SNAPSHOT_SAMPLES, satellites=sats, seed=case.seed,
                        intermediate_hz={BAND_L1: 0.0, BAND_L5: 0.0})
    return signal.generate(scenario)


def encode_blocks(levels):
    """Snapshot words per block: {neg, mag3} per sample, L1 low, L5 high."""
    neg = (levels < 0).astype(np.uint32)
    mag3 = (np.abs(levels) == 3).astype(np.uint32)
    code = (neg << 1) | mag3
    blocks = code.reshape(2, -1, 8)
    shifts = 2 * np.arange(8, dtype=np.uint32)
    halves = (blocks << shifts).sum(axis=2, dtype=np.uint32)
    return halves[0] | (halves[1] << np.uint32(16))


def file_blocks(case, levels):
    """Blocks from the head on: filler, the snapshot, then a short tail."""
    rng = np.random.default_rng(case.seed + 1000)
    ahead = (case.config.start_blk - case.head) % TWO32
    if not case.config.capture or not 1 <= ahead <= acq.START_AHEAD_MAX:
        ahead = FILLER_BLOCKS
    pick = np.array([-3, -1, 1, 3], dtype=np.int8)
    before = pick[rng.integers(0, 4, (2, 8 * ahead))]
    after = pick[rng.integers(0, 4, (2, 8 * TRAIL_BLOCKS))]
    return encode_blocks(np.concatenate([before, levels, after], axis=1))


# -----------------------------------------------------------------------------
# Case folder
# -----------------------------------------------------------------------------

def code_ram(case):
    words = {}
    for slot, chips in case.memory.items():
        for index, word in enumerate(codes.memory_code_words(chips)):
            words[slot * codes.SLOT_WORDS + index] = word
    return words


def write_case(case, build, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    config = case.config
    reasons = acq.start_refusals(config, build, case.head, case.held)
    if bool(reasons) == case.expect_ok:
        raise AssertionError(f"{case.name}: START refusals {reasons}, expected "
                             f"{'none' if case.expect_ok else 'some'}")

    levels = snapshot_levels(case)
    lines = [f"{word:08x}" for word in file_blocks(case, levels)]
    (directory / "snap.hex").write_text("\n".join(lines) + "\n")
    (directory / "regs.txt").write_text(
        "".join(f"{offset:03x} {value:08x}\n" for offset, value in config.registers()))
    info = [f"first {case.head:08x}", f"head {case.head:08x}",
            f"expect_start {'ok' if case.expect_ok else 'error'}"]
    (directory / "case.txt").write_text("\n".join(info) + "\n")
    ram = code_ram(case)
    if ram:
        (directory / "coderam.hex").write_text(
            "".join(f"{address:04x} {word:08x}\n" for address, word in sorted(ram.items())))
    (directory / "expect.txt").unlink(missing_ok=True)
    if not case.expect_ok:
        return None, reasons

    result = acq.search(config, levels[config.band], ram)
    if case.check is not None:
        case.check(case, result)
    (directory / "expect.txt").write_text(
        "".join(f"{offset:03x} {value:08x}\n" for offset, value in result.registers()))
    return result, reasons


# -----------------------------------------------------------------------------
# Truth checks of the case design
# -----------------------------------------------------------------------------

def hyp_delay(config, hyp):
    return config.hyp_start + config.hyp_step * hyp


def code_distance(config, first, second):
    distance = abs(first - second) % config.period
    return min(distance, config.period - distance)


def expect_peak(source_index=0, second_index=None):
    """Check that the peak (and second peak) sit on the sources."""

    def check(case, result):
        config = case.config
        for cell, index in ((result.peak, source_index), (result.second, second_index)):
            if index is None:
                continue
            source = case.sources[index]
            delay = hyp_delay(config, cell.hyp)
            if code_distance(config, delay, source.delay) > config.hyp_step:
                raise AssertionError(f"{case.name}: hypothesis {cell.hyp} at {delay}, "
                                     f"source at {source.delay}")
            truth = bin_of(config, source.hertz)
            if abs(cell.bin - truth) > 0:
                raise AssertionError(f"{case.name}: bin {cell.bin}, source in bin {truth}")
    return check


def bin_of(config, hertz):
    word = acq.frequency_word(hertz)
    step = config.dopp_step if config.dopp_step < TWO32 // 2 else config.dopp_step - TWO32
    offset = (word - config.dopp_start + TWO32 // 2) % TWO32 - TWO32 // 2
    return int(round(offset / step)) if step else 0


# -----------------------------------------------------------------------------
# Unit cases
# -----------------------------------------------------------------------------

M7_CHIPS, _ = codes.generator_chips(M7)
BASE_HZ = 2.0e6


def bin_hertz(coh_len):
    """Bin spacing of 0.6 over the coherent time, so neighbours fall below half power."""
    return 0.6 * SAMPLE_RATE / (8 * coh_len)


def m7_config(**changes):
    """127-chip code, 32 hypotheses at half a chip, five bins."""
    config = acq.AcqConfig(code=acq.code_config(M7), code_rate=EIGHTH, hyp_start=200,
                           hyp_step=4, hyp_count=32, dopp_start=acq.frequency_word(BASE_HZ),
                           dopp_step=0, dopp_count=5, coh_len=625, noncoh=9, window_code=8,
                           window_bins=1, period=127 * 8, start_blk=0x101)
    config = replace(config, **changes)
    if "dopp_step" not in changes:
        config.dopp_step = acq.frequency_word(bin_hertz(config.coh_len))
    return config


def bin_source(config, chips, delay, bin_index, cn0=50.0, rate=EIGHTH, **changes):
    hertz = BASE_HZ + (bin_index + 0.05) * config.dopp_step / TWO32 * SAMPLE_RATE
    return Source(chips, rate, delay, hertz, cn0, **changes)


def m7_source(config, delay, bin_index, cn0=50.0, **changes):
    return bin_source(config, M7_CHIPS, delay, bin_index, cn0, **changes)


def peak_cases():
    cases = []
    config = m7_config()
    cases.append(UnitCase("peak_first_hyp", config, [m7_source(config, 200, 2)], seed=2,
                          check=expect_peak()))
    cases.append(UnitCase("peak_last_hyp", config, [m7_source(config, 200 + 31 * 4, 3)], seed=3,
                          check=expect_peak()))
    # hypotheses run past the code period, and the head wraps at 2^32
    wrap = m7_config(hyp_start=1016 - 48, start_blk=0x0000_0010)
    cases.append(UnitCase("code_wrap", wrap, [m7_source(wrap, 24, 1)], head=0xFFFF_FFF0, seed=4,
                          check=expect_peak()))
    bins = m7_config(coh_len=1125, noncoh=5)
    cases.append(UnitCase("peak_first_bin", bins, [m7_source(bins, 300, 0)], seed=5,
                          check=expect_peak()))
    cases.append(UnitCase("peak_last_bin", bins, [m7_source(bins, 260, 4)], seed=6,
                          check=expect_peak()))
    two = m7_config(hyp_count=48, window_code=12)
    cases.append(UnitCase("two_satellites", two, [m7_source(two, 230, 1, 54.0),
                                                  m7_source(two, 330, 3, 50.0, phase=0.7)],
                          seed=7, check=expect_peak(0, 1)))
    midway = m7_config(hyp_step=8, window_code=8)
    cases.append(UnitCase("midway", midway, [m7_source(midway, 200 + 8 * 10 + 4, 2, 52.0)],
                          seed=8, check=midway_check))
    cases.append(UnitCase("noise_only", m7_config(), [], seed=9))
    return cases


def midway_check(case, result):
    config = case.config
    peak, second = result.peak, result.second
    if code_distance(config, hyp_delay(config, peak.hyp), case.sources[0].delay) > config.hyp_step:
        raise AssertionError("midway: peak is not on the source")
    if abs(second.hyp - peak.hyp) <= 1 and abs(second.bin - peak.bin) <= config.window_bins:
        raise AssertionError("midway: second peak is the neighbouring hypothesis")
    neighbour = result.powers[peak.bin, [peak.hyp - 1, peak.hyp + 1]].max()
    if neighbour < result.powers[peak.bin, peak.hyp] // 2:
        raise AssertionError("midway: the neighbouring hypothesis is not a near tie")


def power_cases():
    cases = []
    # every sample +-3 and in phase with the replica of one hypothesis
    config = m7_config(coh_len=acq.SNAPSHOT_BLOCKS, noncoh=1, dopp_start=0, dopp_step=0,
                       dopp_count=3, window_bins=0, hyp_count=16)
    delay = 200 + 4 * 9
    chips = acq.replica(config, M7_CHIPS, -delay, acq.SNAPSHOT_SAMPLES)
    full = np.zeros((2, acq.SNAPSHOT_SAMPLES), dtype=np.int8)
    full[0] = 3 * (1 - 2 * chips.astype(np.int8))
    full[1] = -full[0]
    cases.append(UnitCase("max_power", config, full_scale=full, seed=10, check=max_power_check))

    # every cell at the largest power, for a power sum of 2^46
    flat = acq.AcqConfig(code=acq.code_config(FLAT), code_rate=EIGHTH, hyp_start=0, hyp_step=1,
                         hyp_count=16, dopp_start=0, dopp_step=0, dopp_count=64,
                         coh_len=acq.SNAPSHOT_BLOCKS, noncoh=1, window_code=0, window_bins=0,
                         period=512, start_blk=0x100 + 2048)
    full = np.full((2, acq.SNAPSHOT_SAMPLES), 3, dtype=np.int8)
    cases.append(UnitCase("max_sum", flat, full_scale=full, seed=11, check=max_sum_check))
    return cases


def max_power_check(case, result):
    largest = acq.SNAPSHOT_SAMPLES ** 2 * 45
    if result.peak.power != largest or result.second.power != largest:
        raise AssertionError("max_power: the peak is not the largest power")
    if (result.peak.bin, result.second.bin) != (0, 1) or result.peak.hyp != result.second.hyp:
        raise AssertionError("max_power: equal cells not ordered by the strict comparison")


def max_sum_check(case, result):
    cells = case.config.hyp_count * case.config.dopp_count
    if result.power_sum != cells * acq.SNAPSHOT_SAMPLES ** 2 * 45:
        raise AssertionError("max_sum: power sum")
    if result.power_sum >> 46 != 1:
        raise AssertionError("max_sum: power sum below 2^46")


def code_cases():
    cases = []
    rng_seed = 300

    # 5,000-chip memory code across slots 3 and 4, at the largest code rate
    chips = codes.memory_code(rng_seed, 5000)
    config = m7_config(code=acq.code_config(None, 5000, track_slot=3), code_rate=QUARTER,
                       hyp_start=12000, hyp_step=2, hyp_count=48, period=20000, window_code=4)
    source = bin_source(config, chips, 12000 + 2 * 37, 3, rate=QUARTER)
    cases.append(UnitCase("memory_code", config, [source], memory={3: chips}, seed=12,
                          check=expect_peak()))

    # longest code, 10,240 chips in the last three slots of the large build
    chips = codes.memory_code(rng_seed + 1, acq.MAX_CODE_LEN)
    config = m7_config(code=acq.code_config(None, acq.MAX_CODE_LEN, track_slot=33),
                       code_rate=QUARTER, hyp_start=40000, hyp_step=3, hyp_count=32,
                       period=40960, window_code=6)
    source = bin_source(config, chips, 40000 + 3 * 20 + 1, 1, rate=QUARTER)
    cases.append(UnitCase("memory_longest", config, [source], memory={33: chips},
                          builds=("large",), seed=13, check=expect_peak()))

    # LFSR code with a short cycle (GPS L5 XA)
    code = codes.gps_l5_code(3)
    pilot, _ = codes.generator_chips(code)
    config = m7_config(code=acq.code_config(code), code_rate=QUARTER, hyp_start=100,
                       hyp_step=2, hyp_count=40, period=40920, window_code=4, coh_len=1875,
                       noncoh=3)
    source = bin_source(config, pilot, 100 + 2 * 25, 4, rate=QUARTER)
    cases.append(UnitCase("lfsr_short_cycle", config, [source], seed=14, check=expect_peak()))

    # BOC(1,1) on a 1,023-chip memory code, four samples a half chip
    chips = codes.memory_code(rng_seed + 2, 1023)
    config = m7_config(code=acq.code_config(None, 1023, boc=True, track_slot=0),
                       hyp_start=2000, hyp_step=2, hyp_count=32, period=8184, window_code=2)
    source = bin_source(config, chips, 2000 + 2 * 13, 2, boc=True)
    cases.append(UnitCase("boc", config, [source], memory={0: chips}, seed=15,
                          check=expect_peak()))

    # BOC on an LFSR code with the smallest coherent length
    config = m7_config(code=acq.code_config(M7, boc=True), hyp_step=2, hyp_count=40,
                       coh_len=acq.MIN_COH_LEN, noncoh=175, window_code=2)
    source = m7_source(config, 200 + 2 * 22, 2, 60.0, boc=True)
    cases.append(UnitCase("boc_lfsr_short_segments", config, [source], seed=16,
                          check=expect_peak()))

    # data component: LFSR B2, with the pilot of another delay in the same band
    code = codes.gps_l5_code(2)
    pilot, data = codes.generator_chips(code)
    config = m7_config(code=acq.code_config(code), code_rate=QUARTER, data=True, hyp_start=500,
                       hyp_step=2, hyp_count=32, period=40920, window_code=4, coh_len=1875,
                       noncoh=3)
    sources = [bin_source(config, data, 500 + 2 * 11, 2, rate=QUARTER),
               bin_source(config, pilot, 500 + 2 * 24, 2, 53.0, rate=QUARTER)]
    cases.append(UnitCase("data_lfsr", config, sources, seed=17, check=expect_peak()))

    # data component from data_slot, with the tracking slot holding another code
    track = codes.memory_code(rng_seed + 3, 4092)
    data = codes.memory_code(rng_seed + 4, 4092)
    config = m7_config(code=acq.code_config(None, 4092, track_slot=6, data_slot=7), data=True,
                       code_rate=QUARTER, hyp_start=3000, hyp_step=2, hyp_count=32,
                       period=16368, window_code=4)
    sources = [bin_source(config, data, 3000 + 2 * 6, 1, rate=QUARTER),
               bin_source(config, track, 3000 + 2 * 20, 1, 53.0, rate=QUARTER)]
    cases.append(UnitCase("data_memory", config, sources, memory={6: track, 7: data}, seed=18,
                          check=expect_peak()))
    return cases


def band_cases():
    # both bands captured from one block, the search on L5
    config = m7_config(capture=acq.CAPTURE_L1 | acq.CAPTURE_L5, band=BAND_L5, start_blk=0x100 + 700)
    sources = [m7_source(config, 260, 1, 50.0, band=BAND_L5),
               m7_source(config, 400, 3, 55.0, band=BAND_L1)]
    return [UnitCase("search_l5", config, sources, builds=("large",), seed=19,
                     check=expect_peak())]


def refusal_cases():
    base = m7_config()
    rows = [
        ("refuse_hyp_zero", dict(hyp_count=0)),
        ("refuse_bins_zero", dict(dopp_count=0)),
        ("refuse_noncoh_zero", dict(noncoh=0)),
        ("refuse_coh_short", dict(coh_len=acq.MIN_COH_LEN - 1, noncoh=1)),
        ("refuse_coh_long", dict(coh_len=2813, noncoh=2)),
        ("refuse_step_zero", dict(hyp_step=0)),
        ("refuse_step_large", dict(hyp_step=acq.MAX_HYP_STEP + 1, hyp_count=4)),
        ("refuse_hyp_span", dict(hyp_step=8, hyp_count=128)),
        ("refuse_hyp_start", dict(hyp_start=1016)),
        ("refuse_period_zero", dict(period=0, hyp_start=0)),
        ("refuse_code_short", dict(code=acq.code_config(M7, length=acq.MIN_CODE_LEN - 1))),
        ("refuse_code_long", dict(code=acq.code_config(None, acq.MAX_CODE_LEN + 1))),
        ("refuse_rate", dict(code_rate=acq.MAX_CODE_RATE + 1)),
        ("refuse_start_at_head", dict(start_blk=0x100)),
        ("refuse_start_far", dict(start_blk=0x100 + acq.START_AHEAD_MAX + 1)),
        ("refuse_start_behind", dict(start_blk=0x0FF)),
        ("refuse_no_snapshot", dict(capture=0)),
    ]
    cases = [UnitCase(name, replace(base, **change), [m7_source(base, 300, 2)], expect_ok=False)
             for name, change in rows]
    # past the last slot, per build
    cases.append(UnitCase("refuse_slot_large",
                          replace(base, code=acq.code_config(None, 5000, track_slot=35)),
                          expect_ok=False, builds=("large",)))
    cases.append(UnitCase("refuse_slot_small",
                          replace(base, code=acq.code_config(None, 5000, track_slot=15)),
                          expect_ok=False, builds=("small",)))
    cases.append(UnitCase("refuse_data_slot",
                          replace(base, data=True,
                                  code=acq.code_config(None, 4096, track_slot=0, data_slot=36)),
                          expect_ok=False, builds=("large",)))
    cases.append(UnitCase("refuse_capture_l5", replace(base, capture=acq.CAPTURE_L5, band=0),
                          expect_ok=False, builds=("small",), held=(True, False)))
    cases.append(UnitCase("refuse_band_l5", replace(base, band=BAND_L5),
                          expect_ok=False, builds=("small",)))
    return cases


def boundary_cases():
    # largest step, smallest coherent length, capture start 2,048 blocks ahead
    config = m7_config(hyp_step=acq.MAX_HYP_STEP, hyp_count=16, hyp_start=0,
                       coh_len=acq.MIN_COH_LEN, noncoh=1, window_code=64,
                       start_blk=0x100 + acq.START_AHEAD_MAX, period=1016)
    return [UnitCase("bounds_step_ahead", config, [m7_source(config, 64 * 5, 2, 62.0)], seed=20,
                     check=expect_peak())]


def unit_cases():
    return (peak_cases() + power_cases() + code_cases() + band_cases() + boundary_cases()
            + refusal_cases())


def full_l1ca():
    """Full L1 C/A grid: 2,046 hypotheses at 22 samples, 21 bins of 500 Hz."""
    code = codes.gps_ca_code(6)
    chips, _ = codes.generator_chips(code)
    rate = acq.rate_word(1.023e6 / SAMPLE_RATE)
    intermediate = 9.55e6
    config = acq.AcqConfig(code=acq.code_config(code), code_rate=rate, hyp_start=0,
                           hyp_step=22, hyp_count=2046,
                           dopp_start=acq.frequency_word(intermediate - 5000.0),
                           dopp_step=acq.frequency_word(500.0), dopp_count=21,
                           coh_len=acq.SNAPSHOT_BLOCKS, noncoh=1, window_code=44, window_bins=1,
                           period=45000, start_blk=0x100 + 40)
    source = Source(chips, rate, 22 * 1234 + 3, intermediate + 1520.0, 45.0)
    return UnitCase("full_l1ca", config, [source], seed=21, check=expect_peak())


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.acqvec",
                                     description="Write acquisition unit test vectors.")
    parser.add_argument("names", nargs="*", help="case names (default: every unit case)")
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--out", type=Path, required=True, help="parent folder of the cases")
    parser.add_argument("--full", action="store_true", help="the full L1 C/A grid case only")
    parser.add_argument("--list", action="store_true", help="list the cases and exit")
    args = parser.parse_args(argv)

    build = tlm.BUILDS[args.build]
    cases = [full_l1ca()] if args.full else unit_cases()
    cases = [case for case in cases if args.build in case.builds]
    if args.list:
        for case in cases:
            print(case.name)
        return 0
    if args.names:
        unknown = set(args.names) - {case.name for case in cases}
        if unknown:
            parser.error(f"unknown case for this build: {', '.join(sorted(unknown))}")
        cases = [case for case in cases if case.name in args.names]

    for case in cases:
        start = time.time()
        result, reasons = write_case(case, build, args.out / case.name)
        if result is None:
            summary = "refused: " + ", ".join(reasons)
        else:
            summary = (f"peak {result.peak.power:12d} bin {result.peak.bin:3d} "
                       f"hyp {result.peak.hyp:5d}, second bin {result.second.bin:3d} "
                       f"hyp {result.second.hyp:5d}")
        print(f"{case.name:26s} {summary}  {time.time() - start:5.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
