# =============================================================================
# cases_accept.py : real-time acceptance cases
# =============================================================================

import json
from dataclasses import dataclass, field, replace
from pathlib import Path

from . import acq, cases, cases_acq, cases_loop, cases_meas, codes, meas, program, regs, samples, tlm
from .cases import SAMPLE_MS
from .signal import BAND_L1, Scenario

# the testbench runs every case channel c also as c + 8, c + 16, ... c + 56
COPIES = 8
STRIDE = 8
IRQ_ALL = regs.IRQ_RESULT | regs.IRQ_ERROR | cases_acq.IRQ_ACQ | cases_meas.IRQ_MEAS
BLOCK_CYCLES = 8 * cases.CYCLES_PER_SAMPLE


@dataclass
class AcceptCase(cases_loop.LoopCase):
    arms: list = field(default_factory=list)
    searches: list = field(default_factory=list)

    def write(self, directory):
        return write_accept_case(self, directory)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def first_search(case):
    """A small grid around the first C/A signal, captured from block 16."""
    sat = case.setups[0].satellite
    code = acq.code_config(codes.gps_ca_code(1))
    config, truth = cases_acq.grid(sat, case.scenario.intermediate_hz[BAND_L1], 16, code, 11, 32,
                                   45000, 500.0, 5)
    return cases_acq.Search(config, truth)


def held_search(case, index):
    """A wider search of the held snapshot, sized to take most of a 10 ms interval."""
    sat = case.setups[index % 4].satellite
    prn = (1, 3, 5, 7)[index % 4]
    code = acq.code_config(codes.gps_ca_code(prn))
    config, truth = cases_acq.grid(sat, case.scenario.intermediate_hz[BAND_L1], 16, code,
                                   3 + index % 5, 256, 45000, 500.0, 55, capture=0)
    return cases_acq.Search(config, truth)


def accept(name, description, milliseconds, interval_ms, held_searches):
    satellites = cases_loop.sync_satellites()
    blocks = milliseconds * SAMPLE_MS
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=cases_acq.noise_seed(name))
    case = AcceptCase(name, description, tlm.LARGE, cases_loop.formats(), blocks, scenario,
                      cases_loop.sync_setups(satellites, scenario))
    case.same_dump_block = True

    # one index per interval, each on another sample offset
    step = interval_ms * SAMPLE_MS
    case.arms = [(step * number, (3 * number) % 8) for number in range(1, blocks // step)
                 if step * number + 64 < blocks]
    case.searches = [first_search(case)]
    if held_searches:
        case.searches += [held_search(case, index) for index in range(len(case.arms) - 1)]
    return case


# C/A start this much further behind the lock point, so that 4 ms of the
# loop's pull-in stand out of the noise
SHORT_CA_OFFSET = 3.0 / 32.0


def accept_short():
    case = accept("accept_short", "64 loop channels, a search and a measurement every 1 ms",
                  4, 1, held_searches=False)
    case.phase_replay = True
    for setup in case.setups:
        if setup.satellite.signal.band == BAND_L1:
            setup.carrier_offset = SHORT_CA_OFFSET
    return case


def accept_100ms():
    return accept("accept_100ms", "64 loop channels, searches and a measurement every 10 ms",
                  100, 10, held_searches=True)


def accept_gate():
    return accept("accept_gate", "64 loop channels, a search and one measurement in 2 ms",
                  2, 1, held_searches=False)


CASES = {
    "accept_short": accept_short,
    "accept_gate": accept_gate,
    "accept_100ms": accept_100ms,
}


# -----------------------------------------------------------------------------
# Measurement model
# -----------------------------------------------------------------------------

def measure(case, model_channels, levels, ram):
    """Records of every ARM for all copies, the loop assist running in the latch."""
    words = cases_loop.if_words(case)
    count = STRIDE * COPIES
    arms = [meas.Arm(block, sample, number + 1, armed=list(range(count)))
            for number, (block, sample) in enumerate(case.arms)]
    for channel in model_channels:
        latcher = meas.Latcher(case.build, channel, levels, ram)
        if tlm.hardware_loop(channel):
            latcher.runner.if_words = dict(words)
        for arm in arms:
            record = latcher.latch(arm)
            for copy in range(COPIES):
                arm.records[channel.index + copy * STRIDE] = replace(
                    record, channel=channel.index + copy * STRIDE)
    return arms


def armed_lines(script, arm):
    cases_meas.arm_lines(script, arm)
    waiting = meas.Arm(arm.block, arm.sample, arm.gen, armed=arm.armed)
    script.read(cases_meas.MEAS_STATUS, waiting.status())


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def accept_script(case, model_channels, records, final, levels, ram):
    text = cases_loop.loop_script(case, model_channels, records, final, [])
    lines = text.splitlines()
    arms = measure(case, model_channels, levels, ram)
    parts = list(cases_acq.search_lines(case.name, case.searches, levels, ram, case.build,
                                        cases_acq.capture_cycles(case.searches)))
    count = STRIDE * COPIES

    # first search and first ARM before playback, with the head at zero
    start = program.Script()
    start.write(regs.IRQ_MASK, IRQ_ALL)
    start.lines += parts[0][0]
    armed_lines(start, arms[0])

    # Each ARM follows the records of the one before. A search is polled once
    # the next index is armed, so a long search never delays an ARM.
    during = program.Script()
    for number, arm in enumerate(arms):
        if number > 0:
            armed_lines(during, arm)
        if number < len(parts):
            during.lines += parts[number][1]
            if number + 1 < len(parts):
                during.lines += parts[number + 1][0]
        timeout = (arm.block + 64) * BLOCK_CYCLES + cases.POLL_MARGIN
        cases_meas.done_lines(during, arm, count, timeout)
    for number in range(len(arms), len(parts)):
        during.lines += parts[number][1]
        if number + 1 < len(parts):
            during.lines += parts[number + 1][0]

    play = lines.index("PLAY")
    run = next(index for index in range(play, len(lines))
               if lines[index].startswith(f"W {regs.CTRL:05x}"))
    lines = (lines[:play] + start.lines + lines[play: run + 1] + during.lines
             + lines[run + 1:])
    return "\n".join(lines) + "\n", arms, [part[2] for part in parts]


# -----------------------------------------------------------------------------
# Case writer
# -----------------------------------------------------------------------------

def write_accept_case(case, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    encoded, levels = cases.file_levels(case, cases.case_levels(case))
    samples.write_hex(directory / "samples.hex", encoded[0], encoded[1])

    ram = cases.code_ram(case)
    model_channels, records, final, _ = cases_loop.run_model(case, levels, ram)
    cases_loop.check_same_block(case, records)
    text, arms, results = accept_script(case, model_channels, records, final, levels, ram)
    (directory / "host.txt").write_text(text)
    locks = cases_loop.lock_bounds(case, model_channels, final, records)
    (directory / "lock.txt").write_text(cases_loop.lock_text(case, locks, COPIES, STRIDE))

    lines = [f"# {case.name}: {case.description}",
             "# T ch seq blk ofs arms I Q ...  /  D ch seq blk ofs 1 I Q"]
    lines += [record.line() for record in records]
    (directory / "expect.txt").write_text("\n".join(lines) + "\n")

    info = {"name": case.name, "description": case.description, "build": case.build.name,
            "formats": list(case.formats), "blocks": case.blocks, "seed": case.scenario.seed,
            "copies": COPIES, "if_words": {str(band): word for band, word
                                           in cases_loop.if_words(case).items()},
            "channels": [dict(cases.describe_setup(setup), loop_mode=setup.loop.get("coef_mode", 0))
                         for setup in case.setups],
            "loop_updates": {index: len(state["loop_log"]) for index, state in final.items()},
            "lock": cases_loop.describe_locks(locks),
            "measurements": [{"block": arm.block, "sample": arm.sample, "gen": arm.gen}
                             for arm in arms],
            "searches": cases_acq.describe_searches(case.searches, results),
            "search_cycles": [acq.cycles_bound(search.config) for search in case.searches],
            "records": {"T": sum(record.stream == "T" for record in records),
                        "D": sum(record.stream == "D" for record in records)}}
    (directory / "case.json").write_text(json.dumps(info, indent=2) + "\n")
    return records
