# =============================================================================
# cases_loop.py : top-level cases of the hardware loop
# =============================================================================

import dataclasses
import json
import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import cases, codes, loop, program, regs, samples, signal, tlm, transient
from .cases import SAMPLE_MS, Case
from .loop import MODE_AID, MODE_CARR3, MODE_DLL2, MODE_DLLPOW, MODE_FLL2Q, MODE_HW, MODE_PLL4Q
from .program import ChannelSetup
from .signal import BAND_L1, BAND_L5, Satellite, Scenario

STATE_APPLY = 3
APPLY_POLL = 100_000
AID_RATIO = {BAND_L1: 1.0 / 1540.0, BAND_L5: 1.0 / 115.0}
LOOP_NAMES = tuple(regs.LAYOUTS["LOOP"][1])

# C/A code phase with the first epoch 0.12 ms in, so 3.3 ms hold four dumps
EARLY_EPOCH_CHIPS = 900.6
FOUR_DUMPS = 18600
THREE_DUMPS = 13000


# -----------------------------------------------------------------------------
# Case description
# -----------------------------------------------------------------------------

@dataclass
class Restart:
    """Disable a channel in APPLY after a dump, optionally enable it again."""
    channel: int
    dump: int
    setup: ChannelSetup = None
    start_after: int = 1200
    refusals: bool = False


@dataclass
class LoopCase(Case):
    threshold: int = 0
    restarts: list = field(default_factory=list)
    copies: int = 1
    same_dump_block: bool = False
    lock_check: bool = False
    pull_in_s: float = 0.0
    phase_replay: bool = False
    transient_s: tuple = ()

    def write(self, directory):
        return write_loop_case(self, directory)


def if_word(hz):
    return int(round(hz / signal.SAMPLE_RATE * (1 << 32))) % (1 << 32)


def if_words(case):
    return {band: if_word(hz) for band, hz in case.scenario.intermediate_hz.items()}


def loop_row(setup, intermediate_hz, mode, pll_bw=15.0, pll_order=2, fll_bw=0.0, dll_bw=2.0,
             dll_order=1):
    """Loop row of a channel, integrators seeded from its rate words."""
    sat = setup.satellite
    band = sat.signal.band
    spacing = setup.el_spacing * sat.signal.chip_rate / signal.SAMPLE_RATE
    integration = setup.track_len * sat.signal.length / sat.signal.chip_rate
    row = tlm.full_loop(loop.loop_coefficients(
        signal.SAMPLE_RATE, integration, pll_bw=pll_bw, pll_order=pll_order, fll_bw=fll_bw,
        dll_bw=dll_bw, dll_order=dll_order, el_spacing_chips=spacing,
        aid_ratio=AID_RATIO[band] if mode & MODE_AID else None))
    carr, code = program.rate_words(setup, intermediate_hz)
    aid = 0
    if mode & MODE_AID:
        k, s = loop.signed(row["coef_aid_k"], 16), row["coef_aid_s"]
        aid = loop.gain(k, s, loop.signed(carr - if_word(intermediate_hz), 32))
    row.update(coef_mode=mode, int_freq=loop.unsigned(loop.signed(carr, 32) << 16, 48),
               int_code=loop.unsigned((code << 16) - aid, 48))
    return row


def with_loop(setup, scenario, mode, **gains):
    setup.loop = loop_row(setup, scenario.intermediate_hz[setup.satellite.signal.band], mode,
                          **gains)
    return setup


def ca(index, sat, prn, **changes):
    values = dict(el_spacing=11, vv_spacing=16)
    values.update(changes)
    return ChannelSetup(index, sat, code=codes.gps_ca_code(prn), **values)


def l5_pilot(index, sat, prn, **changes):
    values = dict(el_spacing=2, vv_spacing=4)
    values.update(changes)
    return ChannelSetup(index, sat, code=codes.gps_l5_code(prn), secondary=codes.SECONDARY["NH20"],
                        data_en=True, **values)


def formats():
    return (samples.FMT_OFFSET_BIN, samples.FMT_SIGN_MAG)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def loop_pull_in():
    sat = Satellite(signal.gps_ca(3), doppler_hz=2150.0, code_phase=700.25, cn0_dbhz=48.0,
                    carrier_phase=0.4, data_seed=3)
    blocks = 19200
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=61)
    setup = ca(0, sat, 3, doppler_error_hz=50.0, code_offset=0.25)
    with_loop(setup, scenario, MODE_HW | MODE_FLL2Q | MODE_AID, fll_bw=8.0)
    return LoopCase("loop_pull_in", "L1 C/A pulling in 50 Hz and a quarter chip", tlm.LARGE,
                    formats(), blocks, scenario, [setup])


# the FLL's time constant is 31 ms, so 100 ms leave 4 % of the 50 Hz
PULL_IN_S = 0.1
# From the pull-in time on, the phase error left by the FLL decays with the
# slow pole of the carrier loop, which the PLL gains set.
TRANSIENT_S = (PULL_IN_S, 0.2)


def loop_pull_in_lock(milliseconds):
    """loop_pull_in run long enough to check lock at its end."""
    case = loop_pull_in()
    case.name = f"loop_pull_in_{milliseconds}ms"
    case.description = f"L1 C/A pulling in 50 Hz and a quarter chip, lock after {milliseconds} ms"
    case.blocks = milliseconds * SAMPLE_MS
    case.scenario = dataclasses.replace(case.scenario, samples=8 * case.blocks)
    case.lock_check = True
    case.pull_in_s = PULL_IN_S
    case.phase_replay = milliseconds * 1e-3 < PULL_IN_S
    if milliseconds * 1e-3 >= TRANSIENT_S[1]:
        case.transient_s = TRANSIENT_S
    return case


def loop_doppler_rate():
    sat = Satellite(signal.gps_ca(6), doppler_hz=-1200.0, code_phase=EARLY_EPOCH_CHIPS,
                    cn0_dbhz=48.0, carrier_phase=0.7, data_seed=6, doppler_rate_hz_s=50.0)
    blocks = FOUR_DUMPS
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=62)
    setup = ca(0, sat, 6)
    with_loop(setup, scenario, MODE_HW | MODE_CARR3 | MODE_DLL2 | MODE_AID, pll_order=3,
              dll_order=2)
    return LoopCase("loop_doppler_rate", "50 Hz/s Doppler rate on the third-order loop",
                    tlm.LARGE, formats(), blocks, scenario, [setup])


def loop_e1_pilot():
    signal_type = signal.galileo_e1(pilot_seed=301, data_seed=302)
    sat = Satellite(signal_type, doppler_hz=800.0, code_phase=3900.4, cn0_dbhz=50.0,
                    carrier_phase=0.25, data_seed=8)
    # two dumps, 0.2 ms and 4.2 ms in
    blocks = 24200
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=63)
    setup = ChannelSetup(0, sat, track_slot=0, data_slot=1, boc=True,
                         secondary=codes.SECONDARY["CS25"], data_en=True, el_spacing=6,
                         vv_spacing=11)
    with_loop(setup, scenario, MODE_HW | MODE_PLL4Q | MODE_DLLPOW | MODE_AID, pll_bw=10.0,
              fll_bw=4.0)
    return LoopCase("loop_e1_pilot", "E1 pilot on the four-quadrant PLL", tlm.LARGE,
                    formats(), blocks, scenario, [setup],
                    memory={0: signal_type.pilot.chips, 1: signal_type.data.chips})


def loop_l5():
    sat = Satellite(signal.gps_l5(1), doppler_hz=-2300.0, code_phase=5000.7, cn0_dbhz=50.0,
                    carrier_phase=0.6, data_seed=7)
    blocks = 3 * SAMPLE_MS
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=64)
    setup = l5_pilot(0, sat, 1, code_offset=0.2)
    with_loop(setup, scenario, MODE_HW | MODE_PLL4Q | MODE_DLL2 | MODE_AID, dll_order=2)
    return LoopCase("loop_l5", "GPS L5 pilot loop with the data stream", tlm.LARGE, formats(),
                    blocks, scenario, [setup])


def loop_mix():
    satellites = [
        Satellite(signal.gps_ca(1), doppler_hz=-3000.0, code_phase=100.5, cn0_dbhz=47.0, data_seed=31),
        Satellite(signal.gps_l5(2), doppler_hz=1200.0, code_phase=9000.3, cn0_dbhz=49.0, data_seed=32),
        Satellite(signal.gps_ca(5), doppler_hz=900.0, code_phase=512.0, cn0_dbhz=45.0, data_seed=33),
        Satellite(signal.galileo_e5a(1), doppler_hz=-2500.0, code_phase=4000.9, cn0_dbhz=48.0,
                  data_seed=34)]
    blocks = 3 * SAMPLE_MS
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=65)
    setups = [
        with_loop(ca(0, satellites[0], 1), scenario, MODE_HW | MODE_AID),
        with_loop(l5_pilot(1, satellites[1], 2), scenario, MODE_PLL4Q | MODE_AID),
        with_loop(ca(2, satellites[2], 5), scenario, MODE_CARR3),
        with_loop(ChannelSetup(3, satellites[3], code=codes.galileo_e5a_code(1),
                               secondary=codes.SECONDARY["CS20"], data_en=True, el_spacing=1,
                               vv_spacing=2), scenario, MODE_HW | MODE_PLL4Q | MODE_DLL2,
                  dll_order=2)]
    return LoopCase("loop_mix", "hardware- and software-loop channels on both bands",
                    tlm.LARGE, formats(), blocks, scenario, setups)


def commit_case(name, description, masks, shadows, blocks=FOUR_DUMPS, threshold=0, at_dump=1,
                count=1):
    """Hardware-loop C/A channels with one commit each at a given dump."""
    sat = Satellite(signal.gps_ca(9), doppler_hz=1750.0, code_phase=EARLY_EPOCH_CHIPS,
                    cn0_dbhz=48.0, carrier_phase=0.05, data_seed=9)
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=66)
    setups = [with_loop(ca(index, sat, 9, el_spacing=8 + 2 * index), scenario, MODE_HW | MODE_AID)
              for index in range(count)]
    case = LoopCase(name, description, tlm.LARGE, formats(), blocks, scenario, setups,
                    threshold=threshold)
    dumps = dump_blocks(case)
    for index, setup in enumerate(setups):
        shadow = shadows(setup, scenario)
        setup.commits = [tlm.Commit(dumps[index][at_dump], masks[index], shadow)]
    return case


def loop_dr2():
    def shadow(setup, scenario):
        return {"epoch_adj": 0x0010, "carr_freq": 0x1234_5678, "code_rate": 0x0100_0000}
    return commit_case("loop_dr2", "epoch-adjust commit under the hardware loop",
                       [tlm.GRP_EPOCH_ADJ], shadow)


def new_coefficients(setup, scenario, mode, **gains):
    row = loop_row(setup, scenario.intermediate_hz[BAND_L1], mode, **gains)
    return {name: row[name] for name in tlm.LOOP_FIELDS}


def loop_dr9():
    def shadow(setup, scenario):
        if setup.index == 0:
            return new_coefficients(setup, scenario, MODE_HW | MODE_AID, pll_bw=5.0, dll_bw=0.5)
        return new_coefficients(setup, scenario, MODE_HW | MODE_AID | MODE_FLL2Q | MODE_CARR3,
                                pll_bw=25.0, pll_order=3, fll_bw=10.0)
    return commit_case("loop_dr9", "loop bandwidth change by a LOOP commit at a dump",
                       [tlm.GRP_LOOP, tlm.GRP_LOOP], shadow, count=2, at_dump=2)


def loop_r2_1():
    # The new gains differ enough that an update with the old ones changes
    # every later record.
    def shadow(setup, scenario):
        return new_coefficients(setup, scenario, MODE_HW | MODE_AID | MODE_DLLPOW, pll_bw=30.0,
                                dll_bw=8.0)
    return commit_case("loop_r2_1", "LOOP commit used by the update of its own dump",
                       [tlm.GRP_LOOP], shadow, threshold=1, at_dump=0, blocks=THREE_DUMPS)


def shadow_words(setup, scenario):
    carr, code = program.rate_words(setup, scenario.intermediate_hz[BAND_L1])
    shadow = {"carr_freq": (carr + 4000 * (setup.index + 1)) % (1 << 32), "code_rate": code + 2000}
    if setup.index == 3:
        # moved to band L5, where it tracks noise with the L5 IF word for aiding
        carr, _ = program.rate_words(setup, scenario.intermediate_hz[BAND_L5])
        shadow.update(new_coefficients(setup, scenario, MODE_HW | MODE_AID | MODE_CARR3,
                                       pll_bw=20.0, pll_order=3),
                      band=BAND_L5, carr_freq=carr)
    return shadow


def loop_shadow(threshold=0):
    name = "loop_shadow" if not threshold else "loop_shadow_busy"
    masks = [tlm.GRP_CARR_FREQ, tlm.GRP_CODE_RATE, tlm.GRP_CARR_FREQ | tlm.GRP_CODE_RATE,
             tlm.GRP_BAND | tlm.GRP_CARR_FREQ | tlm.GRP_LOOP]
    return commit_case(name, "rate-word, band and loop commits meeting loop updates", masks,
                       shadow_words, count=4, threshold=threshold)


def mode_switch():
    def shadow(setup, scenario):
        if setup.index == 0:
            row = new_coefficients(setup, scenario, MODE_AID)
        else:
            row = new_coefficients(setup, scenario, MODE_HW | MODE_AID | MODE_PLL4Q, pll_bw=12.0)
        return row
    case = commit_case("loop_mode_switch", "LOOP commits from hardware to software loop and back",
                       [tlm.GRP_LOOP, tlm.GRP_LOOP], shadow, count=2)
    case.setups[1].loop["coef_mode"] &= ~MODE_HW
    return case


def visit_during_apply():
    return plain_loop_case("loop_visit_apply", "hardware loop with every channel eligible at once",
                            count=1, threshold=1)


def plain_loop_case(name, description, count, threshold=0, blocks=THREE_DUMPS):
    sat = Satellite(signal.gps_ca(9), doppler_hz=1750.0, code_phase=EARLY_EPOCH_CHIPS,
                    cn0_dbhz=48.0, carrier_phase=0.05, data_seed=9)
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=67)
    setups = [with_loop(ca(index, sat, 9, el_spacing=8 + 2 * index), scenario,
                        MODE_HW | MODE_AID | (MODE_DLLPOW if index % 2 else 0))
              for index in range(count)]
    return LoopCase(name, description, tlm.LARGE, formats(), blocks, scenario, setups,
                    threshold=threshold)


def simultaneous_dumps():
    case = plain_loop_case("loop_simultaneous", "two hardware-loop channels dumping together",
                            count=2, threshold=1)
    case.same_dump_block = True
    return case


def disable_in_service():
    case = plain_loop_case("loop_disable_service", "disable while the loop serves the channel",
                            count=1)
    case.restarts = [Restart(0, 1)]
    return case


def sync_satellites():
    """Four C/A and four L5 signals whose code epochs fall in one block."""
    ratio = signal.CARRIER_HZ[BAND_L5] / signal.CARRIER_HZ[BAND_L1]
    doppler = 1500.0
    # epochs 3.5 samples into a block, the same on both bands
    epoch = (8 * 3000 + 3.5) / signal.SAMPLE_RATE
    satellites = []
    for prn, phase_seed in zip((1, 3, 5, 7), (0.11, 0.37, 0.61, 0.83)):
        sat = Satellite(signal.gps_ca(prn), doppler_hz=doppler, cn0_dbhz=47.0,
                        carrier_phase=phase_seed, data_seed=prn)
        sat.code_phase = 1023.0 - sat.chip_rate * epoch
        satellites.append(sat)
    for prn, phase_seed in zip((1, 2, 3, 4), (0.2, 0.45, 0.7, 0.95)):
        sat = Satellite(signal.gps_l5(prn), doppler_hz=doppler * ratio, cn0_dbhz=47.0,
                        carrier_phase=phase_seed, data_seed=10 + prn)
        sat.code_phase = 10230.0 - sat.chip_rate * epoch
        satellites.append(sat)
    return satellites


def sync_setups(satellites, scenario):
    setups = []
    for index, sat in enumerate(satellites):
        if sat.signal.band == BAND_L1:
            setups.append(with_loop(ca(index, sat, (1, 3, 5, 7)[index]), scenario,
                                    MODE_HW | MODE_AID | (MODE_CARR3 if index % 2 else 0),
                                    pll_order=3 if index % 2 else 2))
        else:
            setups.append(with_loop(l5_pilot(index, sat, index - 3), scenario,
                                    MODE_HW | MODE_PLL4Q | MODE_AID | MODE_DLL2, dll_order=2))
    return setups


def loop_sync64():
    satellites = sync_satellites()
    blocks = 3 * SAMPLE_MS
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=68)
    case = LoopCase("loop_sync64", "eight channels dumping in one block, run eight times",
                    tlm.LARGE, formats(), blocks, scenario, sync_setups(satellites, scenario))
    case.same_dump_block = True
    return case


def loop_dr1():
    satellites = sync_satellites()
    blocks = 3 * SAMPLE_MS
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=69)
    case = LoopCase("loop_dr1", "disable in APPLY under 64 dumps in one block, then re-enable",
                    tlm.LARGE, formats(), blocks, scenario, sync_setups(satellites, scenario),
                    copies=8)
    case.same_dump_block = True
    # the last channel's request is the last one posted for the shared block
    second = ca(63, satellites[2], 5, el_spacing=6)
    with_loop(second, scenario, MODE_HW | MODE_DLLPOW | MODE_AID, pll_bw=8.0, dll_bw=1.0)
    case.restarts = [Restart(63, 1, second)]
    return case


def loop_stopping():
    # as loop_dr1, so that channel 63 waits behind the loop work of the other
    # dumps of its block and stays stopping for hundreds of cycles
    case = loop_dr1()
    case.name = "loop_stopping"
    case.description = "ENABLE and COMMIT refused while a channel is stopping in APPLY"
    case.scenario = dataclasses.replace(case.scenario, seed=70)
    case.restarts[0].refusals = True
    return case



def loop_clamps():
    """Gains and seeded integrators that drive the filters into their clamps."""
    m7 = cases.M7
    sat_l1 = Satellite(signal.custom_lfsr(m7, BAND_L1, 10.23e6), doppler_hz=1200.0,
                       code_phase=44.4, cn0_dbhz=55.0, carrier_phase=0.3)
    sat_l5 = Satellite(signal.custom_lfsr(m7, BAND_L5, 10.23e6), doppler_hz=-800.0,
                       code_phase=90.9, cn0_dbhz=55.0, carrier_phase=0.6)
    blocks = 2000
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=74)
    top48 = (1 << 47) - (1 << 20)
    top32 = (1 << 31) - (1 << 12)
    biggest = loop.unsigned(0x7FFF, 16)
    most_negative = loop.unsigned(-0x8000, 16)
    plans = [
        # control channel, no clamp
        (sat_l1, MODE_HW | MODE_AID, {}, 0),
        # carrier integrator seeded at its top
        (sat_l1, MODE_HW, {"int_freq": top48, "coef_pll_k2": biggest, "coef_pll_s2": 0},
         loop.SAT_FREQ),
        # acceleration integrator seeded at its top
        (sat_l5, MODE_HW | MODE_CARR3 | MODE_PLL4Q,
         {"int_accel": top32, "coef_pll_k3": biggest, "coef_pll_s3": 8}, loop.SAT_ACCEL),
        # code integrator seeded at its top
        (sat_l1, MODE_HW | MODE_DLL2, {"int_code": top48, "coef_dll_k2": biggest,
                                       "coef_dll_s2": 0}, loop.SAT_CODE),
        # code output only, from an integrator seeded at its top
        (sat_l5, MODE_HW | MODE_DLLPOW, {"int_code": top48, "coef_dll_k1": biggest,
                                         "coef_dll_s1": 0}, loop.SAT_CODE),
        # carrier output only, negative, from a seeded integrator
        (sat_l1, MODE_HW | MODE_FLL2Q, {"int_freq": loop.unsigned(-top48, 48),
                                        "coef_pll_k1": most_negative, "coef_pll_s1": 0},
         loop.SAT_FREQ),
        # a bit written by the host stays set
        (sat_l1, MODE_HW | MODE_AID, {"sat": loop.SAT_ACCEL}, loop.SAT_ACCEL),
        # every filter at once
        (sat_l5, MODE_HW | MODE_CARR3 | MODE_DLL2 | MODE_PLL4Q,
         {"int_freq": loop.unsigned(-top48, 48), "int_accel": loop.unsigned(-top32, 32),
          "int_code": top48, "coef_pll_k2": biggest, "coef_pll_s2": 1,
          "coef_pll_k3": most_negative, "coef_pll_s3": 0, "coef_dll_k2": biggest,
          "coef_dll_s2": 0}, loop.SAT_FREQ | loop.SAT_ACCEL | loop.SAT_CODE),
    ]
    setups = []
    expected = {}
    for index, (sat, mode, changes, bits) in enumerate(plans):
        setup = ChannelSetup(index, sat, code=m7, track_len=1 + index % 2, el_spacing=2 + index,
                             vv_spacing=9 + index)
        with_loop(setup, scenario, mode, pll_bw=15.0, pll_order=3 if mode & MODE_CARR3 else 2,
                  dll_bw=2.0, dll_order=2 if mode & MODE_DLL2 else 1)
        setup.loop.update(changes)
        setups.append(setup)
        expected[index] = bits
    case = LoopCase("loop_clamps", "carrier and code filters driven into their clamps",
                    tlm.LARGE, formats(), blocks, scenario, setups)
    case.sat_bits = expected
    return case

CASES = {
    "loop_pull_in": loop_pull_in,
    "loop_doppler_rate": loop_doppler_rate,
    "loop_e1_pilot": loop_e1_pilot,
    "loop_l5": loop_l5,
    "loop_mix": loop_mix,
    "loop_dr1": loop_dr1,
    "loop_stopping": loop_stopping,
    "loop_dr2": loop_dr2,
    "loop_dr9": loop_dr9,
    "loop_r2_1": loop_r2_1,
    "loop_shadow": loop_shadow,
    "loop_shadow_busy": lambda: loop_shadow(threshold=1),
    "loop_sync64": loop_sync64,
    "loop_mode_switch": mode_switch,
    "loop_visit_apply": visit_during_apply,
    "loop_simultaneous": simultaneous_dumps,
    "loop_disable_service": disable_in_service,
    "loop_clamps": loop_clamps,
    "loop_pull_in_20ms": lambda: loop_pull_in_lock(20),
    "loop_pull_in_300ms": lambda: loop_pull_in_lock(300),
}
cases.CASES.update(CASES)


# -----------------------------------------------------------------------------
# Model run
# -----------------------------------------------------------------------------

def renumber(channel, index):
    return dataclasses.replace(channel, index=index, cfg=dict(channel.cfg), rate=dict(channel.rate),
                               dyn=dict(channel.dyn), sec=dict(channel.sec),
                               loop=dict(channel.loop), commits=list(channel.commits))


def dump_blocks(case, levels=None):
    """Tracking dump blocks per channel, with the loop running."""
    if levels is None:
        levels = cases.file_levels(case, cases.case_levels(case))[1]
    ram = cases.code_ram(case)
    records, _ = tlm.run_channels(case.build, cases.channels(case, ram), levels, ram, case.blocks,
                                  if_words=if_words(case))
    blocks = {}
    for record in records:
        if record.stream == "T":
            blocks.setdefault(record.channel, []).append(record.blk)
    return blocks


@dataclass
class Stop:
    """A channel disabled in APPLY, with what the host may read after it."""
    channel: int
    block: int
    dyn: dict
    rows_before: tuple
    rows_after: tuple
    second: tlm.Channel = None
    refusals: bool = False
    shadow: dict = None


def run_model(case, levels, ram):
    words = if_words(case)
    base = cases.channels(case, ram)
    records, final = tlm.run_channels(case.build, base, levels, ram, case.blocks, if_words=words)
    model_channels = list(base)
    stride = len(base)
    for copy in range(1, case.copies):
        for channel in base:
            model_channels.append(renumber(channel, channel.index + copy * stride))
        for record in [record for record in records if record.channel < stride]:
            records.append(dataclasses.replace(record, channel=record.channel + copy * stride))
        for index in range(stride):
            final[index + copy * stride] = final[index]

    stops = []
    for restart in case.restarts:
        channel = next(item for item in model_channels if item.index == restart.channel)
        dumps = [record.blk for record in records
                 if record.channel == channel.index and record.stream == "T"]
        block = dumps[restart.dump]
        records = [record for record in records if record.channel != channel.index
                   or tlm.at_or_after(block, record.blk)]
        first, first_final = tlm.run_channels(case.build, [channel], levels, ram,
                                              (block + 1) % (1 << 32), if_words=words)
        log = first_final[channel.index]["loop_log"]
        after = [entry for entry in log if entry[0].blk == block]
        before = [entry for entry in log if entry[0].blk != block]
        rows_before = (before[-1][1], before[-1][2]) if before else \
            (dict(channel.rate), tlm.full_loop(channel.loop))
        rows_after = (after[0][1], after[0][2]) if after else rows_before
        stop = Stop(channel.index, block, first_final[channel.index]["dyn"], rows_before,
                    rows_after, refusals=restart.refusals)
        if restart.setup is not None:
            restart.setup.start_block = block + restart.start_after
            band = restart.setup.satellite.signal.band
            second = program.initial_channel(restart.setup, case.build,
                                             case.scenario.intermediate_hz[band], ram)
            stop.second = second
            more, more_final = tlm.run_channels(case.build, [second], levels, ram, case.blocks,
                                                if_words=words)
            records += more
            final[channel.index] = more_final[channel.index]
        else:
            final[channel.index] = None
        stops.append(stop)

    # stable sort: a channel's lives stay in the order they ran
    records.sort(key=lambda record: (record.channel, record.stream))
    return model_channels, records, final, stops


def check_same_block(case, records):
    by_channel = {}
    for record in records:
        if record.stream == "T":
            by_channel.setdefault(record.channel, []).append(record.blk)
    lists = list(by_channel.values())
    count = min(len(blocks) for blocks in lists)
    for index in range(count):
        if len({blocks[index] for blocks in lists}) != 1:
            raise AssertionError(f"{case.name}: dump {index} falls in different blocks")


# -----------------------------------------------------------------------------
# Lock at the end of a run
# -----------------------------------------------------------------------------

LOCK_SIGMAS = 6.0
# Two-bit samples and the carrier table lose about 0.8 dB, and the model's
# jitter is 8 % above the thermal-noise figure, so every sigma is raised.
LOCK_MARGIN = 1.25
WORD_HZ = signal.SAMPLE_RATE / 2.0 ** 32


@dataclass
class LockBound:
    """Truth at the final block of a hardware-loop channel and its bounds."""
    channel: int
    block: int
    freq_word: float
    phase: float
    phase_period: float
    code: float
    code_length: int
    freq_hz: float
    phase_cycles: float
    code_chips: float
    expected_phase: float = 0.0
    parts: dict = field(default_factory=dict)
    model: tuple = ()

    def line(self, channel=None):
        return (f"L {self.channel if channel is None else channel} {self.block} "
                f"{self.freq_word:.3f} {self.phase:.6f} {self.phase_period:.1f} {self.code:.6f} "
                f"{self.code_length} {self.freq_hz:.3f} {self.phase_cycles:.6f} "
                f"{self.code_chips:.6f} {self.expected_phase:.6f}")

    def errors(self, rate, dyn):
        """Frequency (Hz), phase (cycles) and code (chips) errors of final rows."""
        freq = wrap(rate["carr_freq"] - self.freq_word, 2.0 ** 32) * WORD_HZ
        phase = wrap(dyn["carr_phase"] / 2.0 ** 32 - self.phase, self.phase_period)
        code = wrap(dyn["code_chip"] + dyn["code_frac"] / 2.0 ** 32 - self.code, self.code_length)
        return freq, phase, code


def wrap(value, period):
    return value - period * math.floor(value / period + 0.5)


def gain_of(row, name):
    k, s = loop.coefficients(row)[name]
    return k / 2.0 ** s


def carrier_polynomial(row, integration):
    """Characteristic polynomial of the linear carrier loop, in rad/s."""
    per_cycle = 1.0 / 2.0 ** 16 / WORD_HZ
    third = bool(row["coef_mode"] & MODE_CARR3)
    # the FLL's frequency error sums to a phase error, so its gains add to
    # the PLL's next lower path
    c1 = (gain_of(row, "pll1") + gain_of(row, "fll1")) / per_cycle
    c2 = (gain_of(row, "pll2") + (gain_of(row, "fll2") if third else 0.0)) / per_cycle / integration
    if not third:
        return np.array([1.0, c1, c2])
    return np.array([1.0, c1, c2, gain_of(row, "pll3") / per_cycle / integration ** 2])


def code_polynomial(row, integration, half_spacing):
    """Characteristic polynomial of the linear DLL, with e_d = tau / (1 - d)."""
    chip_word = 2.0 ** 32 / signal.SAMPLE_RATE / 2.0 ** 15 * (1.0 - half_spacing)
    c1 = gain_of(row, "dll1") / chip_word
    if not row["coef_mode"] & MODE_DLL2:
        return np.array([1.0, c1])
    return np.array([1.0, c1, gain_of(row, "dll2") / chip_word / integration])


def noise_bandwidth(poly):
    """One-sided noise bandwidth in Hz of N / D with N = D - s^n."""
    numerator = poly.copy()
    numerator[0] = 0.0
    freq = np.concatenate([np.linspace(0.0, 1.0, 2001)[:-1], np.geomspace(1.0, 1e6, 40000)])
    s = 2j * np.pi * freq
    response = np.abs(np.polyval(numerator, s) / np.polyval(poly, s)) ** 2
    return float(np.trapezoid(response, freq))


def envelope(poly, numerator, time):
    """Sum over the poles of |residue| e^(Re p t), a bound on a linear response."""
    poles = np.roots(poly)
    slope = np.polyder(poly)
    return float(sum(abs(np.polyval(numerator, pole) / np.polyval(slope, pole))
                     * math.exp(pole.real * time) for pole in poles))


def lock_cycles(setup, intermediate_hz, sample):
    """Carrier phase in cycles, not wrapped, at which the tracked component's prompt Q is zero."""
    sat = setup.satellite
    component = sat.signal.pilot
    offset = 0.25 * component.quadrature + 0.5 * (component.weight < 0)
    return sat.carrier_cycles_at(sample, intermediate_hz) + sat.carrier_phase + offset


def lock_point(setup, intermediate_hz, sample):
    """Carrier phase in cycles at which the tracked component's prompt Q is zero."""
    return float(lock_cycles(setup, intermediate_hz, sample)) % 1.0


def truth_bound(case, setup, block):
    """Truth words at a block, with no bound yet."""
    sat = setup.satellite
    if sat.doppler_rate_hz_s:
        raise ValueError(f"{case.name}: the lock check takes a constant Doppler")
    intermediate = case.scenario.intermediate_hz[sat.signal.band]
    sample = 8 * block
    prompt = tlm.arm_delays(case.build, setup.el_spacing, setup.vv_spacing)["p"]
    length = sat.signal.length
    period = 1.0 if setup.loop["coef_mode"] & MODE_PLL4Q else 0.5
    return LockBound(setup.index, block,
                     (intermediate + sat.doppler_hz) / WORD_HZ,
                     lock_point(setup, intermediate, sample), period,
                     float(sat.code_phase_at(sample + prompt)) % length, length, 0.0, 0.0, 0.0)


def lock_bound(case, setup, start, block):
    """Truth and bounds at the final block of a channel whose rows at the start
    block were `start` (rate, dyn): the envelope of the linear loops' response
    to the starting errors plus LOCK_SIGMAS thermal-noise deviations."""
    sat = setup.satellite
    row = setup.loop
    integration = setup.track_len * sat.signal.length / sat.signal.chip_rate
    cn0 = 10.0 ** (sat.cn0_dbhz / 10.0) * sat.signal.pilot.weight ** 2
    snr = integration * cn0
    begin = truth_bound(case, setup, setup.start_block)
    bound = truth_bound(case, setup, block)
    time = 8 * (block - setup.start_block) / signal.SAMPLE_RATE

    # starting errors, signal minus replica
    freq0, phase0, code0 = begin.errors(*start)
    carried = abs(phase0)
    carrier_time = time
    if case.pull_in_s:
        # From the stated pull-in time on, the carrier phase may be anywhere in
        # the discriminator's range and the FLL has left e^(-w t) of the
        # frequency error. Before it only that frequency envelope is checked.
        fll_w0 = gain_of(row, "fll1") * 2.0 ** 16 * WORD_HZ
        carried = abs(freq0) * case.pull_in_s
        carrier_time = time - case.pull_in_s
        freq0 *= math.exp(-fll_w0 * min(time, case.pull_in_s))
        phase0 = begin.phase_period / 2.0
    phase0, omega0 = -2.0 * math.pi * phase0, -2.0 * math.pi * freq0

    # carrier: phase error (s^(n-1) e0 + s^(n-2) w0) / D, NCO frequency error
    # (e0 (D - s^n) - s^(n-1) w0) / D, both in rad and rad/s; the two starting
    # errors are bounded apart, so that any signs are covered
    poly = carrier_polynomial(row, integration)
    order = len(poly) - 1
    phase_step, freq_step = np.zeros(order), np.zeros(order)
    phase_step[0], freq_step[1] = phase0, omega0
    phase_parts = (phase_step, freq_step)
    freq_parts = (poly[1:] * phase0, np.eye(order)[0] * -omega0)
    carrier_bn = noise_bandwidth(poly)
    squaring = 1.0 + 1.0 / (2.0 * snr)
    sigma_phase = math.sqrt(carrier_bn / cn0 * squaring)
    sigma_disc = math.sqrt(squaring / (2.0 * snr))
    sigma_freq = poly[1] * math.hypot(sigma_disc, sigma_phase)
    if carrier_time >= 0.0:
        phase_env = sum(envelope(poly, part, carrier_time) for part in phase_parts)
        freq_env = sum(envelope(poly, part, carrier_time) for part in freq_parts)
    else:
        phase_env = math.pi * bound.phase_period
        freq_env = abs(omega0)
    bound.phase_cycles = (phase_env + LOCK_SIGMAS * LOCK_MARGIN * sigma_phase) / (2.0 * math.pi)
    bound.freq_hz = (freq_env + LOCK_SIGMAS * LOCK_MARGIN * sigma_freq) / (2.0 * math.pi)

    # code: the DLL's own starting error, the carrier error that aiding
    # passes on at the chip-to-cycle ratio, and thermal noise
    half = setup.el_spacing * sat.signal.chip_rate / signal.SAMPLE_RATE
    code_poly = code_polynomial(row, integration, half)
    code_num = np.zeros(len(code_poly) - 1)
    code_num[0] = code0
    code_bn = noise_bandwidth(code_poly)
    spacing = 2.0 * half
    sigma_code = math.sqrt(code_bn * spacing / (2.0 * cn0)
                           * (1.0 + 2.0 / ((2.0 - spacing) * snr)))
    aid = AID_RATIO[sat.signal.band] if row["coef_mode"] & MODE_AID else 0.0
    start_env = sum(envelope(poly, part, 0.0) for part in phase_parts)
    carried = aid * max(carried, start_env / (2.0 * math.pi))
    bound.code_chips = (abs(envelope(code_poly, code_num, time)) + carried
                        + LOCK_SIGMAS * LOCK_MARGIN * sigma_code)
    bound.parts = {"phase_deg": math.degrees(sigma_phase), "freq_hz": sigma_freq / (2 * math.pi),
                    "code_chips": sigma_code, "carrier_bn_hz": carrier_bn, "code_bn_hz": code_bn,
                    "phase_env_deg": math.degrees(phase_env),
                    "freq_env_hz": freq_env / (2 * math.pi)}
    return bound


# -----------------------------------------------------------------------------
# Expected carrier phase: the model's loop fed noise-free prompts
# -----------------------------------------------------------------------------

PROMPT_SCALE = 1 << 18
ARM_SCALE = {"p": 1.0, "e": 0.5, "l": 0.5, "ve": 0.25, "vl": 0.25}
# half a degree, well above the CORDIC step and well inside the linear range
NUDGE_CYCLES = 1.0 / 720.0
# a prompt this many deviations from the discriminator's wrap may cross it
WRAP_SIGMAS = 4.0


def prompt_arms(build, angle):
    """Arms of a noise-free dump whose prompt is at `angle` cycles, with no code error."""
    arms = {}
    for arm in build.track_arms:
        size = PROMPT_SCALE * ARM_SCALE[arm]
        arms[arm] = (int(round(size * math.cos(2.0 * math.pi * angle))),
                     int(round(size * math.sin(2.0 * math.pi * angle))))
    return arms


def prompt_sigma_cycles(samples, cn0):
    """Deviation in cycles of the prompt angle of a dump of `samples` samples
    at `cn0` Hz, with the squaring loss of a Costas discriminator."""
    snr = samples / signal.SAMPLE_RATE * cn0
    return math.sqrt((1.0 + 1.0 / (2.0 * snr)) / (2.0 * snr)) / (2.0 * math.pi)


def replay_phase(case, setup, channel, dumps, block, nudges=None):
    """Carrier phase error in cycles at `block`, and the prompt angles, of the
    channel's rows and loop assist fed with noise-free prompts.

    dumps holds (block, offset) of every tracking dump. A dump's prompt angle
    is that of the sum of e^(j 2 pi (truth - NCO)) over its samples, and its
    update applies from the block after the dump block, as on the channel.
    nudges adds an angle in cycles to the prompt of each dump.
    """
    if channel.commits:
        raise ValueError(f"{case.name}: the phase replay of channel {setup.index} takes no commit")
    sat = setup.satellite
    band = sat.signal.band
    intermediate = case.scenario.intermediate_hz[band]
    if_word = if_words(case)[band]
    rate = dict(channel.rate)
    row = tlm.full_loop(channel.loop)
    position = channel.dyn["blk_pos"]
    phase = channel.dyn["carr_phase"]
    tail = 0j
    angles = []
    for number, (dump_block, offset) in enumerate(dumps):
        word = tlm.signed32(rate["carr_freq"])
        first = 8 * position
        epoch = 8 * dump_block + offset
        sample = np.arange(first, 8 * (dump_block + 1), dtype=np.int64)
        nco = ((phase + (sample - first) * word) & tlm.MASK32) / 2.0 ** 32
        difference = (lock_cycles(setup, intermediate, sample) - nco) % 1.0
        rotation = np.exp(2j * np.pi * difference)
        split = epoch - first
        angle = float(np.angle(tail + rotation[:split].sum())) / (2.0 * math.pi)
        angle += nudges[number] if nudges is not None else 0.0
        angles.append(angle)
        tail = rotation[split:].sum()
        phase = (phase + (8 * (dump_block + 1) - first) * word) & tlm.MASK32
        position = dump_block + 1
        result = loop.update(rate, row, number, prompt_arms(case.build, angle), if_word)
        if result is None:
            raise ValueError(f"{case.name}: channel {setup.index} makes no loop update")
        rate, row = result
    word = tlm.signed32(rate["carr_freq"])
    phase = (phase + 8 * (block - position) * word) & tlm.MASK32
    period = 1.0 if setup.loop["coef_mode"] & MODE_PLL4Q else 0.5
    truth = float(lock_cycles(setup, intermediate, 8 * block))
    return wrap(phase / 2.0 ** 32 - truth, period), angles


def expected_phase(case, setup, channel, records, block):
    """Expected carrier phase error at `block`, its thermal-noise deviation and
    the allowance for a wrap of the discriminator, in cycles, and the closest
    approach of a prompt to the wrap in deviations.

    The deviation is that of the linearized loop: the final phase moves by
    g_k per cycle of prompt angle noise at dump k, found by nudging that
    angle alone, and the prompt angle of a dump of length T has the
    deviation (r / (2 T C/N0))^1/2 rad with r = 1 + 1 / (2 T C/N0). Noise
    can carry a prompt that lies within WRAP_SIGMAS deviations of the wrap
    across it, so the largest change of the final phase from pushing one
    such prompt across is the allowance.
    """
    sat = setup.satellite
    cn0 = 10.0 ** (sat.cn0_dbhz / 10.0) * sat.signal.pilot.weight ** 2
    period = 1.0 if setup.loop["coef_mode"] & MODE_PLL4Q else 0.5
    dumps = [(record.blk, record.offset) for record in records
             if record.channel == setup.index and record.stream == "T"]
    expected, angles = replay_phase(case, setup, channel, dumps, block)

    variance = 0.0
    allowance = 0.0
    margin = math.inf
    start = 8 * channel.dyn["blk_pos"]
    for number, (dump_block, offset) in enumerate(dumps):
        epoch = 8 * dump_block + offset
        sigma = prompt_sigma_cycles(epoch - start, cn0)
        start = epoch
        moved = []
        for sign in (1.0, -1.0):
            nudges = [0.0] * len(dumps)
            nudges[number] = sign * NUDGE_CYCLES
            moved.append(replay_phase(case, setup, channel, dumps, block, nudges)[0])
        slope = wrap(moved[0] - moved[1], period) / (2.0 * NUDGE_CYCLES)
        variance += (slope * sigma) ** 2

        # distance of the prompt from the discriminator's wrap, in deviations
        folded = wrap(angles[number], period)
        edge = period / 2.0 - abs(folded)
        margin = min(margin, edge / sigma)
        if edge < WRAP_SIGMAS * sigma:
            nudges = [0.0] * len(dumps)
            nudges[number] = math.copysign(edge + 2.0 * NUDGE_CYCLES, folded)
            crossed = replay_phase(case, setup, channel, dumps, block, nudges)[0]
            allowance = max(allowance, abs(wrap(crossed - expected, period)))
    return expected, math.sqrt(variance), allowance, margin


def lock_bounds(case, model_channels, final, records):
    """Bounds of every hardware-loop channel of the case, and the model's errors."""
    bounds = []
    for setup in case.setups:
        channel = next(item for item in model_channels if item.index == setup.index)
        state = final[setup.index]
        if not setup.loop.get("coef_mode", 0) & MODE_HW or state is None:
            continue
        block = state["dyn"]["blk_pos"]
        bound = lock_bound(case, setup, (channel.rate, channel.dyn), block)
        if case.phase_replay:
            expected, sigma, allowance, margin = expected_phase(case, setup, channel, records,
                                                                block)
            bound.expected_phase = expected
            bound.phase_cycles = LOCK_SIGMAS * LOCK_MARGIN * sigma + allowance
            bound.parts.update(expected_phase_deg=360.0 * expected,
                               replay_sigma_deg=360.0 * sigma,
                               wrap_allowance_deg=360.0 * allowance, wrap_margin_sigmas=margin)
        bound.model = bound.errors(state["rate"], state["dyn"])
        bounds.append(bound)
    return bounds


def lock_text(case, bounds, copies=1, stride=1):
    lines = [f"# {case.name}: truth and bounds at the final block, checked against the rows read",
             "# L ch blk freq_word phase_cycles phase_period code_chips code_length "
             "freq_bound_hz phase_bound_cycles code_bound_chips expected_phase_error_cycles"]
    for copy in range(copies):
        lines += [bound.line(bound.channel + copy * stride) for bound in bounds]
    return "\n".join(lines) + "\n"


def describe_locks(bounds):
    return [{"channel": bound.channel, "block": bound.block,
             "bound": {"freq_hz": round(bound.freq_hz, 3),
                       "phase_deg": round(360.0 * bound.phase_cycles, 2),
                       "code_chips": round(bound.code_chips, 5)},
             "model_error": {"freq_hz": round(bound.model[0], 3),
                             "phase_deg": round(360.0 * bound.model[1], 2),
                             "code_chips": round(bound.model[2], 5)},
             "expected_phase_deg": round(360.0 * bound.expected_phase, 2),
             "model_phase_deviation_deg": round(
                 360.0 * wrap(bound.model[1] - bound.expected_phase, bound.phase_period), 2),
             "parts": {name: round(value, 4) for name, value in bound.parts.items()}}
            for bound in bounds]


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def read_any(script, channel, row, choices):
    """Every word of a row must match one of the given row values."""
    names = list(regs.LAYOUTS[row][1])
    width = regs.row_width(row)
    mask_words = regs.words(regs.field_mask(row, names), width)
    packed = [regs.words(regs.pack(row, {name: values[name] for name in names}), width)
              for values in choices]
    base = regs.page(channel, row)
    for index, mask in enumerate(mask_words):
        values = sorted({words[index] for words in packed})
        script.command("RANY", f"{base + 4 * index:05x}", f"{mask:08x}",
                       *(f"{value:08x}" for value in values))


def stop_lines(script, case, stop):
    status = regs.page(stop.channel, "STATUS")
    script.comment(f"channel {stop.channel}: disable in APPLY after the dump at block {stop.block}")
    script.command("WAIT_BLOCK", stop.block + 1)
    script.poll(status, STATE_APPLY, 0x3, APPLY_POLL)
    script.write(regs.page(stop.channel, "CMD"), regs.CMD_DISABLE)
    if stop.refusals:
        refusal_lines(script, stop)
    # still stopping in APPLY, or already done with its loop work
    script.command("RANY", f"{status:05x}", "00000007", "00000000", "00000005", "00000007")
    script.poll(status, cases.STATE_INACTIVE, cases.STATUS_STATE | cases.STATUS_STOPPING,
                cases.POLL_MARGIN)
    read_any(script, stop.channel, "RATE", [stop.rows_before[0], stop.rows_after[0]])
    read_any(script, stop.channel, "LOOP", [stop.rows_before[1], stop.rows_after[1]])
    names = final_dyn_names(case, stop.dyn, None)
    script.read_row(stop.channel, "DYN", stop.dyn, names, case.build.arms)
    if stop.second is not None:
        cases.enable_channel(script, case, stop.second, cases.STATE_IDLE | cases.STATUS_WAITING,
                             cases.STATUS_CAUSE | cases.STATUS_STATE | cases.STATUS_WAITING)


def refusal_lines(script, stop):
    """ENABLE and COMMIT of a stopping channel, bracketed by STATUS reads.

    STOPPING clears only when the channel becomes INACTIVE, so a second read
    that still shows it proves that both writes met a stopping channel.
    """
    page = regs.page
    status = page(stop.channel, "STATUS")
    check = cases.STATUS_STOPPING | cases.STATUS_COMMIT | cases.STATUS_WAITING | cases.STATUS_CAUSE
    script.comment("ENABLE and COMMIT of the stopping channel are refused and change nothing")
    script.read(status, cases.STATUS_STOPPING, check)
    script.write(page(stop.channel, "CMD"), regs.CMD_ENABLE, error=True)
    script.write(page(stop.channel, "COMMIT"), tlm.GRP_CARR_FREQ, error=True)
    script.read(status, cases.STATUS_STOPPING, check)
    script.read_row(stop.channel, "SHADOW", stop.shadow, list(regs.LAYOUTS["SHADOW"][1]))


def final_dyn_names(case, dyn, channel):
    names = list(cases.FINAL_FIELDS) + [f"acc_{arm}_{part}" for arm in case.build.arms
                                        for part in "iq"]
    if channel is None or channel.cfg["code_src"] == 0:
        names += list(cases.LFSR_FIELDS)
    return names


def loop_script(case, model_channels, records, final, stops):
    script = program.Script()
    arms = case.build.arms
    page = regs.page
    head_timeout = case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN
    words = if_words(case)

    script.comment(f"{case.name}: {case.description}")
    script.read(regs.ID, regs.ID_VALUE)
    script.write(regs.CTRL, cases.ctrl_word(case, False))
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR)

    script.comment("intermediate frequency words for aiding")
    script.write(regs.VALUES["IF_L1"], words[BAND_L1])
    script.read(regs.VALUES["IF_L1"], words[BAND_L1])
    if case.build.bands > 1:
        script.write(regs.VALUES["IF_L5"], words[BAND_L5])
        script.read(regs.VALUES["IF_L5"], words[BAND_L5])

    if case.memory:
        script.comment("code RAM")
        for address, word in sorted(cases.code_ram(case).items()):
            script.write(regs.CODE_BASE + 4 * address, word)

    for channel in model_channels:
        waiting = cases.STATUS_WAITING if channel.dyn["blk_pos"] > 0 else 0
        cases.enable_channel(script, case, channel, cases.STATE_IDLE | waiting,
                             cases.STATUS_CAUSE | cases.STATUS_STATE | cases.STATUS_WAITING
                             | cases.STATUS_COMMIT)

    for channel in model_channels:
        for commit in channel.commits:
            script.comment(f"channel {channel.index} commit at block {commit.target}")
            shadow = {name: commit.shadow.get(name, 0) for name in regs.LAYOUTS["SHADOW"][1]}
            shadow.update(commit_target=commit.target, commit_mask=0)
            script.write_row(channel.index, "SHADOW", shadow)
            script.write(page(channel.index, "COMMIT"), commit.mask)
            script.read(page(channel.index, "STATUS"), cases.STATUS_COMMIT, cases.STATUS_COMMIT)

    for stop in stops:
        if stop.refusals:
            script.comment(f"channel {stop.channel}: shadow row for the refused commit")
            stop.shadow = {name: 0 for name in regs.LAYOUTS["SHADOW"][1]}
            stop.shadow.update(carr_freq=0x0BAD_F00D, commit_target=case.blocks + 4000)
            script.write_row(stop.channel, "SHADOW", stop.shadow)

    if case.threshold:
        script.write(regs.THRESHOLD, case.threshold)

    script.comment("play the samples")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    for stop in sorted(stops, key=lambda item: item.block):
        stop_lines(script, case, stop)
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF, head_timeout)
    if case.build.bands > 1:
        script.read(regs.HEAD_L5, case.blocks)
    script.write(regs.THRESHOLD, 1)

    stopped = {stop.channel for stop in stops if stop.second is None}
    running = [channel for channel in model_channels if channel.index not in stopped]
    cases.drain_and_stop(script, case, running)

    seconds = {stop.channel: stop.second for stop in stops if stop.second is not None}
    for channel in running:
        state = final[channel.index]
        rows = seconds.get(channel.index, channel)
        script.read(page(channel.index, "STATUS"), 0, cases.STATUS_CAUSE | cases.STATUS_COMMIT)
        script.read_row(channel.index, "DYN", state["dyn"],
                        final_dyn_names(case, state["dyn"], rows), arms)
        script.read_row(channel.index, "RATE", state["rate"], ["carr_freq", "code_rate", "band"])
        script.read_row(channel.index, "LOOP", state["loop"], LOOP_NAMES)
    for channel in model_channels:
        for stream, page_name in (("T", "TRACK"), ("D", "DATA")):
            last = [record for record in records
                    if record.channel == channel.index and record.stream == stream]
            if not last:
                continue
            record = last[-1]
            base = page(channel.index, page_name)
            script.read(base, record.seq | (record.offset << 16), 0x7FFFF)
            script.read(base + 4, record.blk)
            for index, value in enumerate(record.values):
                script.read(base + 8 + 4 * index, tlm.signed24(value))

    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.read(regs.BAND_STATUS, 0, 0xF)
    script.command("END")
    return script.text()


# -----------------------------------------------------------------------------
# Case writer
# -----------------------------------------------------------------------------

def write_loop_case(case, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    encoded, levels = cases.file_levels(case, cases.case_levels(case))
    samples.write_hex(directory / "samples.hex", encoded[0], encoded[1])

    ram = cases.code_ram(case)
    model_channels, records, final, stops = run_model(case, levels, ram)
    if case.same_dump_block:
        check_same_block(case, [record for record in records
                                if record.channel not in {stop.channel for stop in stops}])
    sat_bits = getattr(case, "sat_bits", None)
    if sat_bits is not None:
        for index, bits in sat_bits.items():
            row = final[index]["loop"]
            if row["sat"] != bits:
                raise AssertionError(f"{case.name}: channel {index} ends with sat {row['sat']}, "
                                     f"the case is built for {bits}")
    (directory / "host.txt").write_text(loop_script(case, model_channels, records, final, stops))
    locks = lock_bounds(case, model_channels, final, records) if case.lock_check else []
    if locks:
        (directory / "lock.txt").write_text(lock_text(case, locks))
    windows = []
    if case.transient_s:
        for setup in case.setups:
            if not setup.loop.get("coef_mode", 0) & MODE_HW:
                continue
            channel = next(item for item in model_channels if item.index == setup.index)
            windows.append(transient.window_bound(case, setup, channel, records,
                                                  case.transient_s))
        (directory / "transient.txt").write_text(
            "".join(transient.window_text(case, window) for window in windows))

    lines = [f"# {case.name}: {case.description}",
             "# T ch seq blk ofs arms I Q ...  /  D ch seq blk ofs 1 I Q"]
    lines += [record.line() for record in records]
    (directory / "expect.txt").write_text("\n".join(lines) + "\n")

    updates = {index: len(state["loop_log"]) for index, state in final.items() if state}
    info = {"name": case.name, "description": case.description, "build": case.build.name,
            "formats": list(case.formats), "blocks": case.blocks,
            "intermediate_hz": {str(band): hz for band, hz in case.scenario.intermediate_hz.items()},
            "if_words": {str(band): word for band, word in if_words(case).items()},
            "seed": case.scenario.seed, "threshold": case.threshold, "copies": case.copies,
            "channels": [dict(cases.describe_setup(setup), loop_mode=setup.loop.get("coef_mode", 0))
                         for setup in case.setups],
            "loop_updates": updates,
            "lock": describe_locks(locks),
            "transient": [dict(channel=window.channel, **window.parts) for window in windows],
            "stops": [{"channel": stop.channel, "block": stop.block,
                       "enabled_again_at": stop.second.dyn["blk_pos"] if stop.second else None}
                      for stop in stops],
            "records": {"T": sum(record.stream == "T" for record in records),
                        "D": sum(record.stream == "D" for record in records)}}
    (directory / "case.json").write_text(json.dumps(info, indent=2) + "\n")
    return records
