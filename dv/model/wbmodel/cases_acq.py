# =============================================================================
# cases_acq.py : top-level acquisition cases
# =============================================================================

import argparse
import json
import sys
import time
import zlib
from dataclasses import dataclass, field, replace
from pathlib import Path

from . import acq, cases, codes, program, regs, samples, signal, tlm
from .signal import BAND_L1, BAND_L5, Satellite, Scenario

SAMPLE_RATE = signal.SAMPLE_RATE
TWO32 = 1 << 32
TAIL_BLOCKS = 64
SEARCH_MARGIN = 20000
STATUS_STATE = 0x7
STATUS_CAUSE = 0xF0
IRQ_ACQ = regs.VALUES["IRQ_ACQ"]


def address(name):
    return acq.BASE + acq.OFFSET[name]


@dataclass
class Search:
    """One START and the results the model expects from it."""
    config: acq.AcqConfig
    truth: tuple = None
    check_cycles: bool = False


@dataclass
class AcqCase:
    name: str
    description: str
    formats: tuple
    scenario: Scenario
    searches: list
    memory: dict = field(default_factory=dict)
    blocks: int = 0
    committed: bool = False
    build: tlm.Build = tlm.LARGE
    mirror: bool = False
    setups: list = field(default_factory=list)
    # (address, value) writes that must get ERROR, after the refused START
    refusals: list = field(default_factory=list)

    def write(self, directory):
        return write_case(self, directory)


# -----------------------------------------------------------------------------
# Grids around the truth
# -----------------------------------------------------------------------------

def truth_delay(satellite, start_blk):
    """Code delay in samples of the signal's chip 0 from the snapshot start."""
    chips_per_sample = satellite.chip_rate / SAMPLE_RATE
    phase = satellite.code_phase_at(8 * start_blk)
    return ((-phase) % satellite.signal.length) / chips_per_sample


def grid(satellite, intermediate_hz, start_blk, code, step, count, period, bin_hz, bins,
         coh_len=acq.SNAPSHOT_BLOCKS, noncoh=1, **changes):
    """A grid of `count` hypotheses and `bins` bins with the truth near its middle."""
    delay = truth_delay(satellite, start_blk)
    first = (int(round(delay)) - step * (count // 2) + step // 3) % period
    frequency = intermediate_hz + satellite.doppler_hz
    dopp_start = acq.frequency_word(frequency - 0.05 * bin_hz - bin_hz * (bins // 2))
    config = acq.AcqConfig(code=code, code_rate=acq.rate_word(satellite.chip_rate / SAMPLE_RATE),
                           hyp_start=first, hyp_step=step, hyp_count=count,
                           dopp_start=dopp_start, dopp_step=acq.frequency_word(bin_hz),
                           dopp_count=bins, coh_len=coh_len, noncoh=noncoh,
                           window_code=2 * step, window_bins=1, period=period,
                           start_blk=start_blk)
    config = replace(config, **changes)
    return config, (delay, frequency)


def noise_seed(name):
    """Noise seed of a case, fixed by its name and never by the outcome."""
    return zlib.crc32(name.encode()) & 0xFFFF


def true_cell(config, result, truth):
    """The peak lies on the hypothesis nearest the signal's delay and in the
    bin nearest its frequency."""
    delay, frequency = truth
    peak_delay = config.hyp_start + config.hyp_step * result.peak.hyp
    distance = abs(peak_delay - delay) % config.period
    distance = min(distance, config.period - distance)
    word = int(config.words[result.peak.bin])
    signed = (word - acq.frequency_word(frequency) + TWO32 // 2) % TWO32 - TWO32 // 2
    step = config.dopp_step if config.dopp_step < TWO32 // 2 else config.dopp_step - TWO32
    return 2 * distance <= config.hyp_step and 2 * abs(signed) <= abs(step) + 2


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def l1ca_satellite(cn0_dbhz=44.0):
    return Satellite(signal.gps_ca(4), doppler_hz=2340.0, code_phase=512.3, cn0_dbhz=cn0_dbhz,
                     carrier_phase=0.35, data_seed=4)


def l1ca_grid(sat, intermediate, start):
    """The grid of the first acq_l1ca search."""
    return grid(sat, intermediate, start, acq.code_config(codes.gps_ca_code(4)), 11, 32, 45000,
                500.0, 5)


def acq_l1ca():
    sat = l1ca_satellite()
    start = 24
    blocks = start + acq.SNAPSHOT_BLOCKS + TAIL_BLOCKS
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=noise_seed("acq_l1ca"))
    intermediate = scenario.intermediate_hz[BAND_L1]
    code = acq.code_config(codes.gps_ca_code(4))
    first, truth = l1ca_grid(sat, intermediate, start)
    # the held snapshot again, finer and with five coherent segments
    second, _ = grid(sat, intermediate, start, code, 3, 20, 45000, 2500.0, 3, coh_len=1125,
                     noncoh=5, capture=0)
    return AcqCase("acq_l1ca", "GPS L1 C/A PRN 4 at 44 dB-Hz, then a search of the held snapshot",
                   (samples.FMT_OFFSET_BIN, samples.FMT_SIGN_MAG), scenario,
                   [Search(first, truth), Search(second, truth, check_cycles=True)],
                   blocks=blocks)


def first_equal_symbols(seed):
    while True:
        symbols = Satellite(signal.gps_ca(1), data_seed=seed).data_symbols()
        if symbols[0] == symbols[1]:
            return seed
        seed += 1


def acq_e1():
    # chip 0 falls inside the snapshot, where CS25 and the data symbol hold
    kind = signal.galileo_e1(pilot_seed=401, data_seed=402)
    chips_per_sample = 1.023e6 / SAMPLE_RATE
    start = 40
    code_phase = kind.length - 30000.0 * chips_per_sample - 8 * start * chips_per_sample
    sat = Satellite(kind, doppler_hz=-1730.0, code_phase=code_phase, cn0_dbhz=45.0,
                    carrier_phase=0.6, data_seed=first_equal_symbols(5))
    blocks = start + acq.SNAPSHOT_BLOCKS + TAIL_BLOCKS
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=noise_seed("acq_e1"))
    intermediate = scenario.intermediate_hz[BAND_L1]
    code = acq.code_config(None, kind.length, boc=True, track_slot=4, data_slot=5)
    pilot, truth = grid(sat, intermediate, start, code, 8, 32, 65535, 500.0, 5)
    data, _ = grid(sat, intermediate, start, code, 8, 16, 65535, 500.0, 3, capture=0, data=True)
    return AcqCase("acq_e1", "Galileo E1 pilot with BOC(1,1) from memory codes, then the data code",
                   (samples.FMT_TWOS_COMP, samples.FMT_TWOS_COMP), scenario,
                   [Search(pilot, truth), Search(data, truth, check_cycles=True)],
                   memory={4: kind.pilot.chips, 5: kind.data.chips}, blocks=blocks)


def acq_l5():
    l5 = Satellite(signal.gps_l5(3), doppler_hz=-2870.0, code_phase=5000.7, cn0_dbhz=45.0,
                   carrier_phase=0.1, data_seed=8)
    ca = Satellite(signal.gps_ca(9), doppler_hz=1260.0, code_phase=77.8, cn0_dbhz=44.0,
                   carrier_phase=0.8, data_seed=9)
    start = 2000
    blocks = start + acq.SNAPSHOT_BLOCKS + TAIL_BLOCKS
    scenario = Scenario(samples=8 * blocks, satellites=[l5, ca], seed=noise_seed("acq_l5"))
    code = acq.code_config(codes.gps_l5_code(3))
    pilot, truth = grid(l5, scenario.intermediate_hz[BAND_L5], start, code, 2, 32, 45000, 500.0,
                        5, capture=acq.CAPTURE_L1 | acq.CAPTURE_L5, band=BAND_L5)
    # the L1 snapshot captured with it
    l1, l1_truth = grid(ca, scenario.intermediate_hz[BAND_L1], start,
                        acq.code_config(codes.gps_ca_code(9)), 22, 16, 45000, 500.0, 3,
                        capture=0, band=BAND_L1)
    return AcqCase("acq_l5", "GPS L5 Q5 at 45 dB-Hz with both bands captured, then C/A on L1",
                   (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN), scenario,
                   [Search(pilot, truth), Search(l1, l1_truth, check_cycles=True)],
                   blocks=blocks)


def acq_l5_only():
    """L5 captured without L1, searched with the shortest coherent length."""
    sat = Satellite(signal.gps_l5(3), doppler_hz=1410.0, code_phase=2200.4, cn0_dbhz=52.0,
                    carrier_phase=0.7, data_seed=11)
    start = 40
    blocks = start + acq.SNAPSHOT_BLOCKS + TAIL_BLOCKS
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=noise_seed("acq_l5_only"))
    code = acq.code_config(codes.gps_l5_code(3))
    config, truth = grid(sat, scenario.intermediate_hz[BAND_L5], start, code, 2, 16, 45000,
                         2000.0, 1, coh_len=acq.MIN_COH_LEN, noncoh=175,
                         capture=acq.CAPTURE_L5, band=BAND_L5)
    # the held snapshot again, where the cycle bound applies
    held = replace(config, capture=0)
    return AcqCase("acq_l5_only", "GPS L5 Q5 captured alone, coherent length of 32 blocks",
                   (samples.FMT_TWOS_COMP, samples.FMT_SIGN_MAG), scenario,
                   [Search(config, truth), Search(held, truth, check_cycles=True)],
                   blocks=blocks,
                   refusals=[(address("CMD"), 3),
                             (regs.VALUES["MEAS_BASE"] + regs.VALUES["MEAS_CMD"], 2)])


def acq_track():
    """The eight-channel case with a search of its first satellite alongside."""
    base = cases.multi(8)
    sat = base.setups[0].satellite
    code = acq.code_config(codes.gps_ca_code(1))
    config, truth = grid(sat, base.scenario.intermediate_hz[BAND_L1], 16, code, 11, 32, 45000,
                         500.0, 5)
    case = replace(base, name="acq_track", description="eight channels tracking while "
                   "the first satellite is searched, with rate commits on dump blocks",
                   scenario=replace(base.scenario, seed=noise_seed("acq_track")))

    # rate commits that land on a tracking dump block of two L1 C/A channels
    dumps = {}
    for record in cases.model_records(case):
        if record.stream == "T":
            dumps.setdefault(record.channel, []).append(record.blk)
    for index, dump, step in ((0, 0, 9544), (6, 0, -4772)):
        setup = case.setups[index]
        carr_freq, code_rate = program.rate_words(setup,
                                                  case.scenario.intermediate_hz[BAND_L1])
        shadow = {"carr_freq": (carr_freq + step) % (1 << 32), "code_rate": code_rate + 1}
        setup.commits = [tlm.Commit(dumps[index][dump], tlm.GRP_CARR_FREQ | tlm.GRP_CODE_RATE,
                                    shadow)]
    return case, [Search(config, truth)]


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def search_lines(case_name, searches, levels, ram, build, capture_cycles):
    """Script lines for each search and its results, with the model results."""
    script = program.Script()
    held = [False, False]
    results = []
    for index, search in enumerate(searches):
        config = search.config
        if acq.start_refusals(config, build, 0, held):
            raise AssertionError(f"{case_name}: search {index} would be refused")
        snapshot = levels[config.band][8 * searches[0].config.start_blk:]
        snapshot = snapshot[: acq.SNAPSHOT_SAMPLES]
        result = acq.search(config, snapshot, ram)
        results.append(result)

        script.comment(f"search {index}: {config.hyp_count} hypotheses, {config.dopp_count} bins")
        for offset, value in config.registers():
            script.write(acq.BASE + offset, value)
        script.write(address("CMD"), acq.CMD_START)
        if config.capture:
            script.read(address("STATUS"), acq.STATE_CAPTURING, STATUS_STATE)
            script.write(address("CMD"), acq.CMD_START, error=True)
            script.write(address("HYP_COUNT"), config.hyp_count, error=True)
            for band in range(2):
                if config.capture & (1 << band):
                    held[band] = True
        yield_point = len(script.lines)
        search_cycles = acq.cycles_bound(config) + SEARCH_MARGIN
        timeout = search_cycles + (capture_cycles if config.capture else 0)
        script.poll(address("STATUS"), acq.STATE_DONE, STATUS_STATE | STATUS_CAUSE, timeout)
        for offset, value in result.registers():
            script.read(acq.BASE + offset, value)
        if search.check_cycles:
            low = config.passes * config.noncoh * config.coh_len
            script.command("RANGE", f"{address('CYCLES'):05x}", f"{low:08x}",
                           f"{acq.cycles_bound(config):08x}")
        script.read(regs.IRQ_STATUS, IRQ_ACQ, IRQ_ACQ)
        script.command("IRQ", "acq", 1)
        script.write(regs.IRQ_STATUS, IRQ_ACQ)
        script.command("WAIT_CLK", 2)
        script.command("IRQ", "acq", 0)
        script.read(regs.IRQ_STATUS, 0, IRQ_ACQ)
        yield (script.lines[:yield_point], script.lines[yield_point:], result)
        script.lines = []


def refusal_lines(searches):
    """A START refused for a zero coherent count, then IDLE."""
    script = program.Script()
    bad = replace(searches[0].config, noncoh=0)
    script.comment("refused START")
    for offset, value in bad.registers():
        script.write(acq.BASE + offset, value)
    script.write(address("CMD"), acq.CMD_START, error=True)
    script.read(address("STATUS"), acq.STATE_IDLE, STATUS_STATE)
    return script.lines


def capture_cycles(searches):
    blocks = searches[0].config.start_blk + acq.SNAPSHOT_BLOCKS
    return blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN


def acq_script(case, levels, ram):
    script = program.Script()
    script.comment(f"{case.name}: {case.description}")
    script.read(regs.ID, regs.ID_VALUE)
    # a one-band build keeps no L5 format
    ctrl = case.formats[0] << 1 | (case.formats[1] << 3 if case.build.bands > 1 else 0)
    script.write(regs.CTRL, ctrl)
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_ACQ)
    script.read(address("STATUS"), acq.STATE_IDLE, STATUS_STATE)
    if ram:
        script.comment("code RAM")
        for word_address, word in sorted(ram.items()):
            script.write(regs.CODE_BASE + 4 * word_address, word)
    script.lines += refusal_lines(case.searches)
    for refused, value in case.refusals:
        script.write(refused, value, error=True)
    if case.refusals:
        script.read(address("STATUS"), acq.STATE_IDLE, STATUS_STATE)

    parts = list(search_lines(case.name, case.searches, levels, ram, case.build,
                              capture_cycles(case.searches)))
    results = []
    for index, (before, after, result) in enumerate(parts):
        script.lines += before
        if index == 0:
            script.comment("play the samples")
            script.command("PLAY")
            script.write(regs.CTRL, ctrl | 1)
        script.lines += after
        results.append(result)

    script.comment("end of playback")
    head_timeout = case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF, head_timeout)
    script.read(regs.HEAD_L5, case.blocks if case.build.bands > 1 else 0)
    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.read(regs.BAND_STATUS, 0, 0xF)
    script.command("END")
    return script.text(), results


def describe(case, results):
    info = {"name": case.name, "description": case.description, "build": case.build.name,
            "formats": list(case.formats), "blocks": case.blocks, "seed": case.scenario.seed,
            "code_slots": sorted(case.memory), "searches": describe_searches(case.searches, results)}
    return info


def describe_searches(searches, results):
    out = []
    for search, result in zip(searches, results):
        config = search.config
        entry = {"band": config.band, "capture": config.capture, "data": config.data,
                 "hypotheses": config.hyp_count, "step": config.hyp_step,
                 "first_delay": config.hyp_start, "bins": config.dopp_count,
                 "coh_len": config.coh_len, "noncoh": config.noncoh,
                 "peak": [result.peak.power, result.peak.bin, result.peak.hyp],
                 "second": [result.second.power, result.second.bin, result.second.hyp],
                 "sum": result.power_sum}
        if search.truth is not None:
            entry["truth_delay"] = round(search.truth[0], 2)
            entry["truth_hz"] = search.truth[1]
            entry["true_cell"] = true_cell(config, result, search.truth)
        out.append(entry)
    return out


def write_case(case, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    levels = cases.case_levels(case)
    encoded, decoded = cases.file_levels(case, levels)
    samples.write_hex(directory / "samples.hex", encoded[0], encoded[1])
    ram = cases.code_ram(case)
    text, results = acq_script(case, decoded, ram)
    (directory / "host.txt").write_text(text)
    (directory / "expect.txt").write_text(f"# {case.name}: no tracking records\n")
    (directory / "case.json").write_text(json.dumps(describe(case, results), indent=2) + "\n")
    return []


# -----------------------------------------------------------------------------
# Tracking case with a search alongside
# -----------------------------------------------------------------------------

class TrackAcqCase:
    """A tracking case whose script also runs a search during playback."""

    def __init__(self, base, searches):
        self.base = base
        self.searches = searches
        self.name = base.name
        self.build = base.build
        self.committed = False

    def write(self, directory):
        directory = Path(directory)
        records = cases.write_case(self.base, directory)
        _, decoded = cases.file_levels(self.base, cases.case_levels(self.base))
        ram = cases.code_ram(self.base)
        parts = list(search_lines(self.base.name, self.searches, decoded, ram, self.base.build,
                                  capture_cycles(self.searches)))
        (before, after, result), = parts
        lines = (directory / "host.txt").read_text().splitlines()
        play = lines.index("PLAY")
        run = next(index for index in range(play, len(lines))
                   if lines[index].startswith(f"W {regs.CTRL:05x}"))
        mask = [f"W {regs.IRQ_MASK:05x} {regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_ACQ:08x}"]
        lines = (lines[:play] + mask + before + lines[play: run + 1] + after
                 + lines[run + 1:])
        (directory / "host.txt").write_text("\n".join(lines) + "\n")
        info = json.loads((directory / "case.json").read_text())
        info["searches"] = describe_searches(self.searches, [result])
        (directory / "case.json").write_text(json.dumps(info, indent=2) + "\n")
        return records


def acq_track_case():
    base, searches = acq_track()
    return TrackAcqCase(base, searches)



# -----------------------------------------------------------------------------
# Code fill against a busy code RAM
# -----------------------------------------------------------------------------

LONG_SLOT = 0
SPARE_SLOT = 10
HAMMER_READS = 1800
HAMMER_WRITES = 600


class BusyFillCase(TrackAcqCase):
    """Memory-code channels tracking, a capture and search, then a search of
    the longest memory code while the host keeps accessing the code RAM."""

    def write(self, directory):
        directory = Path(directory)
        base = self.base
        records = cases.write_case(base, directory)
        _, decoded = cases.file_levels(base, cases.case_levels(base))
        ram = cases.code_ram(base)
        parts = list(search_lines(base.name, self.searches, decoded, ram, base.build,
                                  capture_cycles(self.searches)))
        (first_before, first_after, first), (second_before, second_after, second) = parts
        lines = (directory / "host.txt").read_text().splitlines()
        play = lines.index("PLAY")
        run = next(index for index in range(play, len(lines))
                   if lines[index].startswith(f"W {regs.CTRL:05x}"))
        mask = [f"W {regs.IRQ_MASK:05x} {regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_ACQ:08x}"]
        # short visits, so that the engine fetches code words as often as it can
        threshold = [f"W {regs.THRESHOLD:05x} {1:08x}"]
        lines = (lines[:play] + mask + first_before + lines[play: run + 1] + threshold
                 + first_after + second_before + hammer_lines(ram) + second_after
                 + lines[run + 1:])
        (directory / "host.txt").write_text("\n".join(lines) + "\n")
        info = json.loads((directory / "case.json").read_text())
        info["searches"] = describe_searches(self.searches, [first, second])
        (directory / "case.json").write_text(json.dumps(info, indent=2) + "\n")
        return records


def hammer_lines(ram):
    """Back-to-back code RAM reads of the filled code and the channels' codes,
    and writes of a slot that no one uses, read back afterwards."""
    script = program.Script()
    script.comment("code RAM accesses during the code fill")
    script.command("POLL_GAP", 0)
    used = sorted(ram)
    spare = SPARE_SLOT * codes.SLOT_WORDS
    writes = []
    for index in range(HAMMER_READS):
        word_address = used[(index * 37) % len(used)]
        script.read(regs.CODE_BASE + 4 * word_address, ram[word_address])
        if index % 3 == 2 and len(writes) < HAMMER_WRITES:
            target = spare + len(writes) % codes.SLOT_WORDS
            value = (0x9E37_79B9 * (len(writes) + 1)) & 0xFFFF_FFFF
            script.write(regs.CODE_BASE + 4 * target, value)
            writes.append((target, value))
    last = {}
    for target, value in writes:
        last[target] = value
    for target, value in sorted(last.items()):
        script.read(regs.CODE_BASE + 4 * target, value)
    script.command("POLL_GAP", 32)
    return script.lines


def acq_busy_fill():
    kind = signal.galileo_e1(pilot_seed=401, data_seed=402)
    chips_per_sample = 1.023e6 / SAMPLE_RATE
    start = 40
    code_phase = kind.length - 30000.0 * chips_per_sample - 8 * start * chips_per_sample
    sat = Satellite(kind, doppler_hz=-1730.0, code_phase=code_phase, cn0_dbhz=45.0,
                    carrier_phase=0.6, data_seed=first_equal_symbols(5))
    blocks = start + acq.SNAPSHOT_BLOCKS + 1700
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=noise_seed("acq_busy_fill"))
    intermediate = scenario.intermediate_hz[BAND_L1]
    long_code = codes.memory_code(503, length=acq.MAX_CODE_LEN)
    memory = {4: kind.pilot.chips, 5: kind.data.chips, LONG_SLOT: long_code}
    setups = [program.ChannelSetup(index, sat, track_slot=4, data_slot=5, boc=True,
                                   secondary=codes.SECONDARY["CS25"], data_en=True,
                                   el_spacing=2 + index, vv_spacing=10 + index % 7,
                                   code_offset=0.29 * index)
              for index in range(8)]
    base = cases.Case("acq_busy_fill", "memory-code search while the host and the engine use "
                      "the code RAM", tlm.LARGE, (samples.FMT_TWOS_COMP, samples.FMT_SIGN_MAG),
                      blocks, scenario, setups, memory=memory)
    pilot = acq.code_config(None, kind.length, boc=True, track_slot=4, data_slot=5)
    first, truth = grid(sat, intermediate, start, pilot, 8, 32, 65535, 500.0, 1)
    # the longest memory code on the held snapshot, one short pass after the fill
    long_config = acq.code_config(None, acq.MAX_CODE_LEN, track_slot=LONG_SLOT)
    second, _ = grid(sat, intermediate, start, long_config, 5, 16, 65535, 500.0, 1,
                     coh_len=acq.MIN_COH_LEN, capture=0)
    return BusyFillCase(base, [Search(first, truth), Search(second, check_cycles=True)])

CASES = {
    "acq_l1ca": acq_l1ca,
    "acq_e1": acq_e1,
    "acq_l5": acq_l5,
    "acq_l5_only": acq_l5_only,
    "acq_track": acq_track_case,
    "acq_busy_fill": acq_busy_fill,
}


# -----------------------------------------------------------------------------
# Detection and false-alarm rates of the model
# -----------------------------------------------------------------------------

DETECT_RATIO = 2.0
DETECT_CN0 = (42.0, 45.0, 48.0)
DETECT_START = 24


def peak_ratio(result):
    if result.second.power == 0:
        return float("inf")
    return result.peak.power / result.second.power


def detect_run(cn0_dbhz, seed):
    """(true cell, ratio) of one search on the acq_l1ca grid; no signal when
    cn0_dbhz is None."""
    sat = l1ca_satellite(45.0 if cn0_dbhz is None else cn0_dbhz)
    blocks = DETECT_START + acq.SNAPSHOT_BLOCKS
    scenario = Scenario(samples=8 * blocks, satellites=[] if cn0_dbhz is None else [sat],
                        seed=seed)
    config, truth = l1ca_grid(sat, scenario.intermediate_hz[BAND_L1], DETECT_START)
    levels = signal.generate(scenario)
    snapshot = levels[BAND_L1][8 * DETECT_START:][:acq.SNAPSHOT_SAMPLES]
    result = acq.search(config, snapshot, {})
    return true_cell(config, result, truth), peak_ratio(result)


def detect_main(seeds):
    start = time.time()
    print(f"acquisition detection: acq_l1ca grid (32 hypotheses of 11 samples, 5 bins of "
          f"500 Hz, N 5,625, K 1), ratio threshold {DETECT_RATIO}, seeds 1 to {seeds}")
    print(f"{'C/N0':>10} {'true cell':>10} {'detected':>10} {'rate':>7}")
    for cn0 in DETECT_CN0:
        runs = [detect_run(cn0, seed) for seed in range(1, seeds + 1)]
        cell = sum(hit for hit, _ in runs)
        detected = sum(hit and ratio >= DETECT_RATIO for hit, ratio in runs)
        print(f"{cn0:>6.1f} dB-Hz {cell:>6d} {detected:>10d} {detected / seeds:>7.2f}")
    # signal absent, seeds not used above
    noise = [detect_run(None, 100000 + seed) for seed in range(1, 3 * seeds + 1)]
    alarms = sum(ratio >= DETECT_RATIO for _, ratio in noise)
    print(f"signal absent: {alarms} false alarms in {len(noise)} runs, rate "
          f"{alarms / len(noise):.3f}")
    print(f"{time.time() - start:.0f} s")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.cases_acq",
                                     description="Detection rates of the acquisition model.")
    parser.add_argument("--detect", action="store_true", required=True)
    parser.add_argument("--seeds", type=int, default=100)
    args = parser.parse_args(argv)
    return detect_main(args.seeds)


if __name__ == "__main__":
    sys.exit(main())
