# =============================================================================
# cases_meas.py : top-level cases of the measurement unit
# =============================================================================

import functools
from dataclasses import dataclass, field

from . import cases, codes, meas, program, regs, samples, signal, tlm
from .program import ChannelSetup
from .signal import BAND_L1, BAND_L5, Satellite, Scenario

MEAS_BASE = regs.VALUES["MEAS_BASE"]
MEAS_BLK = MEAS_BASE + regs.VALUES["MEAS_BLK"]
MEAS_SAMPLE = MEAS_BASE + regs.VALUES["MEAS_SAMPLE"]
MEAS_CMD = MEAS_BASE + regs.VALUES["MEAS_CMD"]
MEAS_STATUS = MEAS_BASE + regs.VALUES["MEAS_STATUS"]
MEAS_REC = MEAS_BASE + regs.VALUES["MEAS_REC"]
REC_STRIDE = regs.VALUES["MEAS_REC_STRIDE"]
MEAS_ARM = regs.VALUES["MEAS_ARM"]
IRQ_MEAS = regs.VALUES["IRQ_MEAS"]
ACTIVE_HI = regs.VALUES["ACTIVE_HI"]

# a track length that gives no dump within a case
NO_DUMP = 255
MEAS_FIELDS = ("meas_code_valid", "meas_chip", "meas_frac", "meas_sec_idx")
# ARMs with no channel after the first two, so that GEN passes 255
WRAP_ARMS = 255

M7 = cases.M7
# cycles after an ARM by which its scan has ended (75 at 64 channels)
SCAN_WAIT = 100
FAST_POLL = 400
STATUS_FIELDS = (cases.STATUS_STATE | cases.STATUS_STOPPING | cases.STATUS_COMMIT
                 | cases.STATUS_WAITING | cases.STATUS_CAUSE)
MEMORY_255 = codes.memory_code(301, length=255)


def record_address(channel, word=0):
    return MEAS_REC + REC_STRIDE * channel + 4 * word


@dataclass
class Plan:
    """Measurement commands of a case around the usual enable and drain."""
    arms: list
    threshold: int = 0
    late: tuple = ()
    disable: dict = field(default_factory=dict)
    visit_ends: dict = field(default_factory=dict)
    latched_disable: tuple = ()
    refusals: bool = False
    halt: bool = False
    race: dict = field(default_factory=dict)
    first_gen: int = 1


# -----------------------------------------------------------------------------
# Model side
# -----------------------------------------------------------------------------

def plan_arms(case, plan, model_channels):
    """Arm objects with the channels each ARM arms, latched by the model."""
    arms = []
    enabled = [channel.index for channel in model_channels if channel.index not in plan.late]
    for number, (block, sample) in enumerate(plan.arms):
        # the first ARM precedes playback and every DISABLE, the later ones follow them
        stopped = list(plan.disable) + list(plan.latched_disable)
        armed = [index for index in enabled if number == 0 or index not in stopped]
        arm = meas.Arm(block, sample, plan.first_gen + number, armed=sorted(armed))
        for index, at in plan.disable.items():
            if number == 0 and at + meas.ARM_MARGIN > block:
                raise ValueError(f"channel {index} is disabled too close to the index")
        for index in stopped:
            if number == 0:
                arm.records[index] = meas.MeasRecord(index, arm.gen, block, sample,
                                                     reason=meas.REASON_DISABLE)
        arms.append(arm)
        if number == 0:
            enabled += list(plan.late)
    return arms


def visit_bounds(start, threshold, dump_blocks, end):
    """Visit boundaries of a lone channel whose visits start as soon as it is eligible."""
    bounds = []
    position = start
    while position < end:
        stop = position + min(threshold, 64)
        dumps = [block for block in dump_blocks if position <= block < stop]
        if dumps:
            stop = dumps[0] + 1
        bounds.append(stop)
        position = stop
    return bounds


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def arm_lines(script, arm):
    script.comment(f"arm {arm.gen} at block {arm.block} sample {arm.sample}")
    script.write(MEAS_BLK, arm.block)
    script.write(MEAS_SAMPLE, arm.sample)
    script.write(MEAS_CMD, MEAS_ARM)


def record_lines(script, record):
    for word, value in enumerate(record.words()):
        script.read(record_address(record.channel, word), value)


def after_arm(script, case, arm, channel_count):
    """Status and records at once after an ARM, before any index is crossed."""
    started = {index: record for index, record in arm.records.items()
               if record.reason == meas.REASON_START}
    status = meas.Arm(arm.block, arm.sample, arm.gen, armed=arm.armed, records=started).status()
    script.read(MEAS_STATUS, status)
    for index in range(channel_count):
        if index in started:
            record_lines(script, started[index])
        else:
            script.read(record_address(index), 0, 1)
    if status & meas.STATUS_DONE:
        return
    script.write(MEAS_CMD, MEAS_ARM, error=True)
    script.write(MEAS_BLK, arm.block + 100, error=True)
    script.write(MEAS_SAMPLE, (arm.sample + 1) % 8, error=True)
    script.read(MEAS_BLK, arm.block)
    script.read(MEAS_SAMPLE, arm.sample, 0x7)


def done_lines(script, arm, channel_count, timeout):
    script.comment(f"arm {arm.gen} done")
    script.poll(MEAS_STATUS, meas.STATUS_DONE, meas.STATUS_DONE, timeout)
    script.read(MEAS_STATUS, arm.status())
    script.read(regs.IRQ_STATUS, IRQ_MEAS, IRQ_MEAS)
    script.command("WAIT_CLK", 4)
    script.command("IRQ", "meas", 1)
    for index in range(channel_count):
        if index in arm.records:
            record_lines(script, arm.records[index])
        else:
            script.read(record_address(index), 0, 1)
    script.write(regs.IRQ_STATUS, IRQ_MEAS)
    script.read(regs.IRQ_STATUS, 0, IRQ_MEAS)
    script.command("WAIT_CLK", 4)
    script.command("IRQ", "meas", 0)


def refusal_lines(script, case):
    """Register rules checked with no channel enabled and the head at zero."""
    script.comment("measurement registers after reset")
    script.read(MEAS_STATUS, 0)
    script.read(MEAS_CMD, 0)
    script.comment("index less than 8 blocks ahead, or 2^31 or more ahead")
    script.write(MEAS_BLK, 7)
    script.write(MEAS_SAMPLE, 0xFFFF_FFFF)
    script.read(MEAS_SAMPLE, 7)
    script.write(MEAS_CMD, MEAS_ARM, error=True)
    script.write(MEAS_BLK, 0x8000_0000)
    script.write(MEAS_CMD, MEAS_ARM, error=True)
    script.read(MEAS_STATUS, 0)
    script.comment("command values other than ARM")
    for value in (0, 2, 3, 0x8000_0001):
        script.write(MEAS_CMD, value, error=True)
    script.read(MEAS_STATUS, 0)
    script.comment("addresses outside the registers and records")
    for address in (MEAS_BASE + 0x10, MEAS_BASE + 0xFFC, record_address(case.build.channels),
                    MEAS_BASE + 0x3FFC):
        script.read_error(address)
        script.write(address, 0, error=True)
    script.comment("read-only words ignore writes")
    script.write(MEAS_STATUS, 0xFFFF_FFFF)
    script.write(record_address(0, 1), 0x1234_5678)
    script.read(MEAS_STATUS, 0)
    script.comment("the furthest index, with no channel armed, is done at the ARM")
    script.write(MEAS_BLK, 0x7FFF_FFFF)
    script.write(MEAS_CMD, MEAS_ARM)
    script.read(MEAS_STATUS, meas.Arm(0, 7, 1).status())
    script.read(regs.IRQ_STATUS, IRQ_MEAS, IRQ_MEAS)
    script.command("WAIT_CLK", 4)
    script.command("IRQ", "meas", 1)
    # an ARM during the scan of the previous one is refused
    script.command("WAIT_CLK", SCAN_WAIT)
    script.write(MEAS_BLK, 8)
    script.write(MEAS_SAMPLE, 0)
    script.write(MEAS_CMD, MEAS_ARM)
    script.read(MEAS_STATUS, meas.Arm(8, 0, 2).status())
    script.write(regs.IRQ_STATUS, IRQ_MEAS)
    script.read(regs.IRQ_STATUS, 0, IRQ_MEAS)
    script.command("WAIT_CLK", 4)
    script.command("IRQ", "meas", 0)
    script.comment(f"GEN wraps after {WRAP_ARMS} more ARMs, each after the scan of the last")
    for _ in range(WRAP_ARMS):
        script.command("WAIT_CLK", SCAN_WAIT)
        script.write(MEAS_CMD, MEAS_ARM)
    script.read(MEAS_STATUS, meas.Arm(8, 0, 2 + WRAP_ARMS).status())
    script.write(regs.IRQ_STATUS, IRQ_MEAS)


def commit_lines(script, channel):
    for commit in channel.commits:
        script.comment(f"channel {channel.index} commit at block {commit.target}")
        shadow = {name: commit.shadow.get(name, 0) for name in regs.LAYOUTS["SHADOW"][1]}
        shadow.update(commit_target=commit.target, commit_mask=0)
        script.write_row(channel.index, "SHADOW", shadow)
        script.write(regs.page(channel.index, "COMMIT"), commit.mask)
        script.read(regs.page(channel.index, "STATUS"), cases.STATUS_COMMIT, cases.STATUS_COMMIT)


def enable_lines(script, case, channel):
    waiting = cases.STATUS_WAITING if channel.dyn["blk_pos"] > 0 else 0
    cases.enable_channel(script, case, channel, cases.STATE_IDLE | waiting,
                         cases.STATUS_CAUSE | cases.STATUS_STATE | cases.STATUS_WAITING
                         | cases.STATUS_COMMIT)


def start_lines(script, case, channels=()):
    """The start-up of a measurement script, every channel enabled with RUN clear."""
    script.comment(f"{case.name}: {case.description}")
    script.read(regs.ID, regs.ID_VALUE)
    script.write(regs.CTRL, cases.ctrl_word(case, False))
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_MEAS)
    for channel in channels:
        enable_lines(script, case, channel)


def final_lines(script, case, channel, records, state):
    arms = case.build.arms
    page = regs.page
    script.read(page(channel.index, "STATUS"), 0, cases.STATUS_CAUSE | cases.STATUS_COMMIT)
    names = list(cases.FINAL_FIELDS) + [f"acc_{arm}_{part}" for arm in arms for part in "iq"]
    if channel.cfg["code_src"] == 0:
        names += list(cases.LFSR_FIELDS)
    script.read_row(channel.index, "DYN", state["dyn"], names, arms)
    script.read_row(channel.index, "RATE", state["rate"], ["carr_freq", "code_rate", "band"])
    for stream, page_name in (("T", "TRACK"), ("D", "DATA")):
        own = [record for record in records
               if record.channel == channel.index and record.stream == stream]
        if not own:
            continue
        record = own[-1]
        base = page(channel.index, page_name)
        script.read(base, record.seq | (record.offset << 16), 0x7FFFF)
        script.read(base + 4, record.blk)
        for index, value in enumerate(record.values):
            script.read(base + 8 + 4 * index, tlm.signed24(value))


def meas_script(plan, case, directory, model_channels, records, final, levels, ram):
    script = program.Script()
    page = regs.page
    count = len(model_channels)
    block_cycles = 8 * cases.CYCLES_PER_SAMPLE
    head_timeout = case.blocks * block_cycles + cases.POLL_MARGIN
    arms = meas.measure(case.build, model_channels, levels, ram, plan_arms(case, plan, model_channels))
    by_index = {channel.index: channel for channel in model_channels}
    running = [channel for channel in model_channels
               if channel.index not in plan.disable and channel.index not in plan.latched_disable]

    start_lines(script, case)
    if plan.refusals:
        refusal_lines(script, case)
    if case.memory:
        script.comment("code RAM")
        for address, word in sorted(cases.code_ram(case).items()):
            script.write(regs.CODE_BASE + 4 * address, word)

    for channel in model_channels:
        if channel.index not in plan.late:
            enable_lines(script, case, channel)
    for channel in model_channels:
        commit_lines(script, channel)
    if plan.threshold:
        script.write(regs.THRESHOLD, plan.threshold)

    # first ARM before playback, so the head is zero
    arm_lines(script, arms[0])
    after_arm(script, case, arms[0], count)
    for index in plan.late:
        enable_lines(script, case, by_index[index])
        unchanged = meas.STATUS_ARMED | (len(arms[0].armed) << 8) | (arms[0].gen << 24)
        script.read(MEAS_STATUS, unchanged, 0xFF007F01)

    script.comment("play the samples")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))

    for index, block in sorted(plan.disable.items(), key=lambda item: item[1]):
        script.comment(f"disable channel {index} at block {block}")
        script.command("WAIT_BLOCK", block)
        script.write(page(index, "CMD"), regs.CMD_DISABLE)
        script.poll(page(index, "STATUS"), cases.STATE_INACTIVE,
                    cases.STATUS_STATE | cases.STATUS_STOPPING, cases.POLL_MARGIN)

    for number, arm in enumerate(arms):
        if number > 0:
            arm_lines(script, arm)
            after_arm(script, case, arm, count)
        if number in plan.visit_ends:
            index, bound = plan.visit_ends[number]
            script.comment(f"channel {index}: a visit ends before block {bound}")
            script.poll(page(index, "DYN"), bound, 0xFFFFFFFF, bound * block_cycles + cases.POLL_MARGIN)
            record = arm.records[index]
            if record.missed:
                # the code part is latched before the stop that misses the record
                alone = meas.Arm(arm.block, arm.sample, arm.gen, armed=[index])
                meas.measure(case.build, [by_index[index]], levels, ram, [alone])
                record = alone.records[index]
            # the code part waits in the row when m - d_P lies before the bound
            cfg = by_index[index].cfg
            prompt = tlm.arm_delays(case.build, cfg["el_spacing"], cfg["vv_spacing"])["p"]
            waiting = bound <= arm.block and 8 * arm.block + arm.sample - prompt < 8 * bound
            values = {"meas_code_valid": int(waiting),
                      "meas_chip": record.chip if waiting else 0,
                      "meas_frac": record.frac if waiting else 0,
                      "meas_sec_idx": record.sec if waiting else 0}
            names = list(MEAS_FIELDS) if waiting else ["meas_code_valid"]
            script.read_row(index, "DYN", values, names, case.build.arms)
            if number == 0 and index in plan.latched_disable:
                script.comment(f"disable channel {index} with its code part latched")
                script.write(page(index, "CMD"), regs.CMD_DISABLE)
                script.poll(page(index, "STATUS"), cases.STATE_INACTIVE,
                            cases.STATUS_STATE | cases.STATUS_STOPPING, cases.POLL_MARGIN)
        if plan.halt:
            continue
        done_lines(script, arm, count, (arm.block + 64) * block_cycles + cases.POLL_MARGIN)

    script.comment("end of playback")
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF, head_timeout)
    if case.build.bands > 1:
        script.read(regs.HEAD_L5, case.blocks)
    script.write(regs.THRESHOLD, 1)
    if plan.halt:
        script.poll(MEAS_STATUS, meas.STATUS_DONE, meas.STATUS_DONE, cases.POLL_MARGIN)
    elif arms:
        # a later ARM behind the head is refused
        script.write(MEAS_BLK, arms[-1].block)
        script.write(MEAS_CMD, MEAS_ARM, error=True)
        script.read(MEAS_STATUS, arms[-1].status())

    cases.drain_and_stop(script, case, running)
    for channel in running:
        final_lines(script, case, channel, records, final[channel.index])

    # records stay readable after the channels stop
    if arms and not plan.halt:
        for index in arms[-1].armed:
            script.read(record_address(index), arms[-1].records[index].words()[0])
    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.read(regs.BAND_STATUS, 0, 0xF)
    script.command("END")

    if plan.halt:
        write_halt_expect(directory, arms[0], plan)
    return script.text()


def write_halt_expect(directory, arm, plan):
    """Records of the channels that are neither halted nor disabled, for the halt test."""
    lines = ["# A block sample gen / V channel words / X channel reason / D channel line",
             f"A {arm.block:08x} {arm.sample:x} {arm.gen:02x}"]
    for index in arm.armed:
        record = arm.records[index]
        if record.missed:
            lines.append(f"X {index} {record.reason}")
        else:
            lines.append(f"V {index} " + " ".join(f"{word:08x}" for word in record.words()))
    for index, line in sorted(plan.race.items()):
        lines.append(f"D {index} {line}")
    (directory / "meas_expect.txt").write_text("\n".join(lines) + "\n")


def with_plan(case, plan):
    case.script = functools.partial(meas_script, plan)
    return case


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def dump_epochs(case, channel):
    return [8 * record.blk + record.offset for record in cases.model_records(case)
            if record.channel == channel and record.stream == "T"]


def memory_signal(band):
    pilot = signal.Component(MEMORY_255, boc=True)
    return signal.SignalType("mem255", band, 1.023e6, len(MEMORY_255), pilot)


def meas_samples():
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=1800.0,
                       code_phase=20.3, cn0_dbhz=55.0, carrier_phase=0.3)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6, secondary=codes.SECONDARY["NH10"]),
                       doppler_hz=-2600.0, code_phase=77.7, cn0_dbhz=55.0, carrier_phase=0.8)
    sat_mem = Satellite(memory_signal(BAND_L1), doppler_hz=600.0, code_phase=130.4, cn0_dbhz=55.0)
    blocks = 1300
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5, sat_mem], seed=61)
    setups = [ChannelSetup(0, sat_l1, code=M7, track_len=1, el_spacing=4, vv_spacing=16),
              ChannelSetup(1, sat_l5, code=M7, track_len=2, secondary=codes.SECONDARY["NH10"],
                           el_spacing=2, vv_spacing=3),
              ChannelSetup(2, sat_mem, track_slot=0, boc=True, track_len=1, el_spacing=3,
                           vv_spacing=9),
              ChannelSetup(3, sat_l1, code=M7, track_len=3, el_spacing=1, vv_spacing=1,
                           code_offset=0.35),
              ChannelSetup(4, sat_l1, code=M7, track_len=2, el_spacing=5, vv_spacing=6,
                           doppler_error_hz=-2.0 * scenario.intermediate_hz[BAND_L1])]
    case = cases.Case("meas_samples", "measurement index on each sample, an epoch and a dump block",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_TWOS_COMP), blocks, scenario,
                      setups, memory={0: MEMORY_255})

    # one ARM per sample offset, then the epoch sample of a dump and the sample before it
    arms = [(40 + 100 * offset, offset) for offset in range(8)]
    epochs = [m for m in dump_epochs(case, 0) if m // 8 > 850 and m % 8 > 0]
    epoch = epochs[0]
    arms += [(epoch // 8, epoch % 8), (epochs[2] // 8, epochs[2] % 8 - 1)]
    return with_plan(case, Plan(arms))


def meas_visit(latched_disable=False):
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-1300.0,
                    code_phase=50.8, cn0_dbhz=55.0, carrier_phase=0.55)
    blocks = 160 if latched_disable else 260
    threshold = 16
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=62)
    track_len = NO_DUMP if latched_disable else 1
    setups = [ChannelSetup(0, sat, code=M7, track_len=track_len, el_spacing=7, vv_spacing=16)]
    if latched_disable:
        name, description = "meas_visit_disable", "disable between the code latch and the index"
    else:
        name, description = "meas_visit", "measurement index on the first and the last block of a visit"
    case = cases.Case(name, description, tlm.LARGE, (samples.FMT_OFFSET_BIN, samples.FMT_OFFSET_BIN),
                      blocks, scenario, setups)
    case.script = functools.partial(visit_script, threshold, latched_disable)
    return case


def visit_script(threshold, latched_disable, case, directory, model_channels, records, final, levels,
                 ram):
    """Places the index on visit boundaries, which the lone channel's dumps and THRESHOLD fix."""
    dumps = [record.blk for record in records if record.stream == "T"]
    bounds = visit_bounds(0, threshold, dumps, case.blocks)
    prompt = tlm.arm_delays(case.build, model_channels[0].cfg["el_spacing"],
                            model_channels[0].cfg["vv_spacing"])["p"]

    # first block of a visit with m - d_P in the visit before, then the last block of one
    first = next(bound for bound in bounds if bound >= 40 and bound - 1 not in dumps)
    sample = min(prompt - 1, 7)
    if (8 * first + sample - prompt) // 8 >= first:
        raise AssertionError("m - d_P is not in the visit before the index")
    last = next(bound for bound in bounds if bound >= first + 48)
    plan = Plan([(first, sample), (last - 1, 7)], threshold=threshold,
                visit_ends={0: (0, first), 1: (0, last)})
    if latched_disable:
        plan = Plan([(first, sample)], threshold=threshold, visit_ends={0: (0, first)},
                    latched_disable=(0,))
    return meas_script(plan, case, directory, model_channels, records, final, levels, ram)


def meas_boundary(name, el_spacing, vv_spacing, offsets):
    """One index per offset, each on the first block of a visit of a lone channel."""
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=800.0,
                    code_phase=71.3, cn0_dbhz=55.0, carrier_phase=0.85)
    blocks = 120 + 64 * len(offsets)
    threshold = 16
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=66 + vv_spacing)
    setups = [ChannelSetup(0, sat, code=M7, track_len=1, el_spacing=el_spacing,
                           vv_spacing=vv_spacing)]
    case = cases.Case(name, f"index on the first block of a visit, prompt delay {vv_spacing}",
                      tlm.LARGE, (samples.FMT_TWOS_COMP, samples.FMT_SIGN_MAG), blocks, scenario,
                      setups)
    case.script = functools.partial(boundary_script, threshold, offsets)
    return case


def boundary_script(threshold, offsets, case, directory, model_channels, records, final, levels,
                    ram):
    dumps = [record.blk for record in records if record.stream == "T"]
    bounds = visit_bounds(0, threshold, dumps, case.blocks)
    arms = []
    ends = {}
    block = 40
    for number, sample in enumerate(offsets):
        first = next(bound for bound in bounds if bound >= block and bound - 1 not in dumps)
        arms.append((first, sample))
        ends[number] = (0, first)
        block = first + 48
    plan = Plan(arms, threshold=threshold, visit_ends=ends)
    return meas_script(plan, case, directory, model_channels, records, final, levels, ram)


# -----------------------------------------------------------------------------
# Carrier cycle count on a phase that has just wrapped
# -----------------------------------------------------------------------------

# MEAS_SAMPLE of each ARM, the sample of the reported case first
WRAP_SAMPLES = (4, 1, 2, 3, 5, 6, 7)
WRAP_THRESHOLD = 64
WRAP_CYCLES = 712437006

# Carrier word, the ARM whose MEAS_BLK the phase is set for, and that phase.
# Words -1, 0x7FFF_FFFF and -7 step the phase down by 8 or 56 a block, so
# they keep a just-wrapped phase at every index. The words just below
# k 2^32 / i (k = 1, 1, -1, 2 for i = 3, 5, 6, 7) make i w fall short of k
# whole cycles by 1 to 8, as -1 does for k = 0. The word -3 takes
# theta + i w to -1, one below the others.
WRAP_CHANNELS = (
    (-1,          0, 0x7FCA),
    (0x7FFF_FFFF, 2, 0x8000),
    (-7,          3, 0x8000),
    (-4000,       0, 20000),
    (-4369,       6, 30583),
    (-2500,       1, 2500),
    (-3000,       5, 41535),
    (-3,          2, 5),
    (0x5555_5555, 3, 0x1234),
    (858993459,   4, 0x8000),
    (-715827883,  5, 2),
    (1227133512,  6, 37439),
)


def wrap_block(number):
    """MEAS_BLK of ARM `number`, the middle of every second 64-block visit."""
    return WRAP_THRESHOLD * (2 * number + 1) + WRAP_THRESHOLD // 2


def held_wrap(word, phase):
    """The block before carried out of the low half into a high half of all ones."""
    return phase < min(1 << 16, (8 * word) & 0xFFFF)


def meas_carrier_wrap():
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-600.0,
                    code_phase=44.4, cn0_dbhz=55.0, carrier_phase=0.6)
    blocks = WRAP_THRESHOLD * (2 * len(WRAP_SAMPLES) + 1)
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=74)
    spacings = [(1, 1), (2, 3), (4, 8), (8, 16), (3, 7), (16, 16), (6, 12), (11, 16)]
    setups = []
    for index, (word, number, phase) in enumerate(WRAP_CHANNELS):
        el, vv = spacings[index % len(spacings)]
        start_phase = phase - 8 * word * wrap_block(number)
        setups.append(ChannelSetup(index, sat, code=M7, track_len=NO_DUMP, el_spacing=el,
                                   vv_spacing=vv, code_offset=0.1 * index,
                                   carrier=(word, start_phase, WRAP_CYCLES)))
    case = cases.Case("meas_carrier_wrap", "cycle count at a phase that has just wrapped",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_TWOS_COMP), blocks, scenario,
                      setups)

    # A visit of a lone run of 64 blocks ends 32 blocks before each MEAS_BLK
    arms = [(wrap_block(number), sample) for number, sample in enumerate(WRAP_SAMPLES)]
    ends = {number: (0, block - WRAP_THRESHOLD // 2) for number, (block, _) in enumerate(arms)}
    plan = Plan(arms, threshold=WRAP_THRESHOLD, visit_ends=ends)
    case.script = functools.partial(wrap_script, plan)
    return case


def wrap_script(plan, case, directory, model_channels, records, final, levels, ram):
    if records:
        raise AssertionError("a dump would end a visit before MEAS_BLK")
    for channel, (_, number, phase) in zip(model_channels, WRAP_CHANNELS):
        word = tlm.signed32(channel.rate["carr_freq"])
        start = (channel.dyn["carr_phase"] + 8 * word * plan.arms[number][0]) & tlm.MASK32
        if start != phase or not held_wrap(word, phase):
            raise AssertionError(f"channel {channel.index}: no wrap held at its MEAS_BLK")
    return meas_script(plan, case, directory, model_channels, records, final, levels, ram)


def meas_rate_change():
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=2500.0,
                    code_phase=3.1, cn0_dbhz=55.0, carrier_phase=0.15)
    blocks = 700
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=63)
    setups = [ChannelSetup(0, sat, code=M7, track_len=1, el_spacing=9, vv_spacing=16),
              ChannelSetup(1, sat, code=M7, track_len=1, el_spacing=1, vv_spacing=2),
              ChannelSetup(2, sat, code=M7, track_len=1, el_spacing=16, vv_spacing=16,
                           code_offset=-0.5)]
    case = cases.Case("meas_rate_change", "rate and epoch commits at the dump before the index",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_SIGN_MAG), blocks, scenario,
                      setups)
    dumps = sorted({record.blk for record in cases.model_records(case)
                    if record.channel == 0 and record.stream == "T"})
    target = next(block for block in dumps if block >= 150)
    carr_freq, code_rate = program.rate_words(setups[0], scenario.intermediate_hz[BAND_L1])
    shadow = {"carr_freq": (carr_freq + 0x0123_4567) % (1 << 32), "code_rate": code_rate + 0x0040_0000}
    for setup in setups[:2]:
        setup.commits = [tlm.Commit(target, tlm.GRP_CARR_FREQ | tlm.GRP_CODE_RATE, shadow)]
    setups[2].commits = [tlm.Commit(target, tlm.GRP_CODE_RATE | tlm.GRP_EPOCH_ADJ,
                                    dict(shadow, epoch_adj=0x7FF0))]

    # With a prompt delay of 16 the code part comes from the old rate and the
    # carrier from the new one. With a delay of 2 both come from the new rate.
    later = next(block for block in dumps if block >= target + 150)
    arms = [(target + 1, 3), (later + 1, 6)]
    return with_plan(case, Plan(arms))


def meas_future_start():
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-400.0,
                    code_phase=99.9, cn0_dbhz=55.0, carrier_phase=0.45)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=700.0,
                       code_phase=12.2, cn0_dbhz=55.0, carrier_phase=0.25)
    blocks = 600
    block = 300
    scenario = Scenario(samples=8 * blocks, satellites=[sat, sat_l5], seed=64)
    setups = [ChannelSetup(0, sat, code=M7, track_len=2),
              ChannelSetup(1, sat, code=M7, track_len=1, start_block=block - 4, el_spacing=16,
                           vv_spacing=16),
              ChannelSetup(2, sat, code=M7, track_len=1, start_block=block - 3, el_spacing=1,
                           vv_spacing=1),
              ChannelSetup(3, sat_l5, code=M7, track_len=1, start_block=block + 60),
              ChannelSetup(4, sat_l5, code=M7, track_len=2)]
    case = cases.Case("meas_future_start", "start blocks around and after the index, late enable",
                      tlm.LARGE, (samples.FMT_TWOS_COMP, samples.FMT_OFFSET_BIN), blocks, scenario,
                      setups)
    return with_plan(case, Plan([(block, 5)], late=(4,)))


def meas_refusals():
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=300.0,
                    code_phase=40.0, cn0_dbhz=55.0)
    blocks = 300
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=65)
    setups = [ChannelSetup(0, sat, code=M7, track_len=1)]
    case = cases.Case("meas_refusals", "refused ARM and register writes, ARM with no channel",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_SIGN_MAG), blocks, scenario,
                      setups)
    # the nearest index that an ARM at head zero accepts, then a later one
    plan = Plan([(8, 0), (150, 4)], refusals=True, first_gen=3 + WRAP_ARMS)
    return with_plan(case, plan)


def meas_reset():
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-2100.0,
                       code_phase=88.8, cn0_dbhz=55.0, carrier_phase=0.7)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=1100.0,
                       code_phase=33.3, cn0_dbhz=55.0, carrier_phase=0.2)
    blocks = 300
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=68)
    setups = [ChannelSetup(0, sat_l1, code=M7, track_len=NO_DUMP, el_spacing=4, vv_spacing=10),
              ChannelSetup(1, sat_l5, code=M7, track_len=NO_DUMP, el_spacing=3, vv_spacing=3)]
    case = cases.Case("meas_reset", "core reset while a measurement is armed",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN), blocks, scenario,
                      setups)
    case.script = functools.partial(reset_script, [(20, 3), (200, 6)], 120)
    return case


def reset_script(positions, reset_block, case, directory, model_channels, records, final, levels,
                 ram):
    """One measurement done, a second armed, then a core reset before its index."""
    if records:
        raise AssertionError("the reset case expects no dump record")
    script = program.Script()
    count = len(model_channels)
    block_cycles = 8 * cases.CYCLES_PER_SAMPLE
    plan = Plan(positions)
    first, second = meas.measure(case.build, model_channels, levels, ram,
                                 plan_arms(case, plan, model_channels))

    script.comment(f"{case.name}: {case.description}")
    script.write(regs.CTRL, cases.ctrl_word(case, False))
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_MEAS)
    for channel in model_channels:
        enable_lines(script, case, channel)
    arm_lines(script, first)
    after_arm(script, case, first, count)
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    done_lines(script, first, count, (first.block + 64) * block_cycles + cases.POLL_MARGIN)
    arm_lines(script, second)
    after_arm(script, case, second, count)

    script.comment(f"core reset at block {reset_block}, before the index")
    script.command("WAIT_BLOCK", reset_block)
    script.command("RESET", 16)
    script.read(MEAS_STATUS, 0)
    script.read(MEAS_BLK, 0)
    script.read(MEAS_SAMPLE, 0)
    script.read(regs.IRQ_STATUS, 0)
    script.read(regs.ACTIVE_LO, 0)
    script.read(regs.HEAD_L1, 0)
    script.command("IRQ", "meas", 0)

    # the record RAM keeps the first measurement, with VALID cleared by the second ARM
    for index in range(count):
        words = first.records[index].words()
        words[0] &= ~1
        for word, value in enumerate(words):
            script.read(record_address(index, word), value)

    script.comment("GEN restarts at the first ARM after the reset")
    script.write(regs.IRQ_MASK, IRQ_MEAS)
    script.write(MEAS_BLK, 8)
    script.write(MEAS_CMD, MEAS_ARM)
    script.read(MEAS_STATUS, meas.Arm(8, 0, 1).status())
    script.read(regs.IRQ_STATUS, IRQ_MEAS, IRQ_MEAS)
    script.command("WAIT_CLK", 4)
    script.command("IRQ", "meas", 1)
    script.command("END")
    return script.text()


def meas_halt():
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=900.0,
                       code_phase=60.6, cn0_dbhz=55.0, carrier_phase=0.35)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=-1900.0,
                       code_phase=5.4, cn0_dbhz=55.0, carrier_phase=0.65)
    blocks = 1100
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=66)
    spacings = [(1, 1), (2, 3), (4, 8), (8, 16), (3, 7), (16, 16), (6, 12), (11, 16)]
    setups = []
    for index in range(64):
        el, vv = spacings[index % 8]
        sat = sat_l1 if index % 2 == 0 else sat_l5
        setups.append(ChannelSetup(index, sat, code=M7, track_len=NO_DUMP if index == 0 else 2,
                                   el_spacing=el, vv_spacing=vv,
                                   code_offset=0.1 * (index % 8) + 0.013 * (index // 8)))
    case = cases.Case("meas_halt", "disable and overrun halt before the index",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_TWOS_COMP), blocks, scenario,
                      setups)
    return with_plan(case, Plan([(300, 2)], disable={0: 40}, halt=True))


def meas_race():
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-700.0,
                       code_phase=14.1, cn0_dbhz=55.0, carrier_phase=0.05)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=2300.0,
                       code_phase=101.6, cn0_dbhz=55.0, carrier_phase=0.95)
    blocks = 400
    block, sample = 200, 4
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=69)
    spacings = [(1, 1), (2, 3), (4, 8), (8, 16), (3, 7), (16, 16), (6, 12), (11, 16)]
    setups = []
    for index, (el, vv) in enumerate(spacings):
        sat = sat_l1 if index % 2 == 0 else sat_l5
        setups.append(ChannelSetup(index, sat, code=M7, track_len=1, el_spacing=el, vv_spacing=vv))
    case = cases.Case("meas_race", "disables around the block that holds the index",
                      tlm.LARGE, (samples.FMT_OFFSET_BIN, samples.FMT_SIGN_MAG), blocks, scenario,
                      setups)

    # DISABLE of channel c once sample line 8 k - 12 + 4 c has been driven
    race = {index: 8 * block - 12 + 4 * index for index in range(len(setups))}
    return with_plan(case, Plan([(block, sample)], threshold=1, halt=True, race=race))


def meas_start(name, tracking, late=None, sample=4):
    """THRESHOLD 1, for the held ARM of the test meas_scan. The channels on the
    rows `tracking` start at block 0, so the head has long passed their start
    blocks at the ARM. With `late`, channel 63 starts at MEAS_BLK + late, in
    (MEAS_BLK - 4, MEAS_BLK], and is enabled before the ARM."""
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=1300.0,
                       code_phase=47.2, cn0_dbhz=55.0, carrier_phase=0.15)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=-1600.0,
                       code_phase=90.5, cn0_dbhz=55.0, carrier_phase=0.55)
    blocks, block = 300, 200
    indices = list(tracking)
    starts = [0] * len(indices)
    if late is not None:
        if not -4 < late <= 0:
            raise ValueError("the late start block must lie in (MEAS_BLK - 4, MEAS_BLK]")
        indices.append(63)
        starts.append(block + late)
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=75 + len(indices))
    case = cases.Case(name, "START choice of a held ARM while the backlog drains",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN), blocks, scenario,
                      lfsr_setups(sat_l1, sat_l5, indices, tlm.LARGE, starts))
    return with_plan(case, Plan([(block, sample)], threshold=1, halt=True))


def meas_64():
    e1_type = signal.galileo_e1(pilot_seed=401, data_seed=402)
    satellites = [
        Satellite(signal.gps_ca(2), doppler_hz=-2800.0, code_phase=222.2, cn0_dbhz=47.0, data_seed=41),
        Satellite(signal.gps_l5(3), doppler_hz=1500.0, code_phase=8000.6, cn0_dbhz=49.0, data_seed=42),
        Satellite(signal.galileo_e5a(4), doppler_hz=-600.0, code_phase=1234.5, cn0_dbhz=48.0,
                  data_seed=43),
        Satellite(e1_type, doppler_hz=3300.0, code_phase=4000.2, cn0_dbhz=46.0, data_seed=44),
    ]
    blocks = 1000
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=67)
    memory = {4: e1_type.pilot.chips, 5: e1_type.data.chips}
    spacings = [(1, 1), (2, 3), (4, 8), (8, 16), (3, 7), (16, 16), (6, 12), (11, 16)]
    setups = []
    for index in range(64):
        sat = satellites[index % 4]
        el, vv = spacings[(index // 4) % 8]
        options = dict(el_spacing=el, vv_spacing=vv, code_offset=0.37 * (index // 4),
                       track_len=1 + index % 3)
        name = sat.signal.name
        if name == "gps_ca":
            options.update(code=codes.gps_ca_code(2))
        elif name == "gps_l5":
            options.update(code=codes.gps_l5_code(3), secondary=codes.SECONDARY["NH20"], data_en=True)
        elif name == "gal_e5a":
            options.update(code=codes.galileo_e5a_code(4), secondary=codes.SECONDARY["CS20"],
                           data_en=True)
        else:
            options.update(track_slot=4, data_slot=5, boc=True, secondary=codes.SECONDARY["CS25"],
                           data_en=True)
        setups.append(ChannelSetup(index, sat, **options))
    case = cases.Case("meas_64", "64 channels on both bands, two measurements",
                      tlm.LARGE, (samples.FMT_OFFSET_BIN, samples.FMT_SIGN_MAG), blocks, scenario,
                      setups, memory=memory)
    return with_plan(case, Plan([(300, 5), (700, 1)]))



# -----------------------------------------------------------------------------
# Rules around the scan after an ARM
# -----------------------------------------------------------------------------


def lfsr_setups(sat_l1, sat_l5, indices, build, start_blocks=None):
    """Channels of the short code on both bands with assorted spacings."""
    spacings = [(1, 1), (2, 3), (4, 8), (8, 16), (3, 7), (16, 16), (6, 12), (11, 16)]
    setups = []
    for number, index in enumerate(indices):
        el, vv = spacings[number % len(spacings)]
        sat = sat_l5 if build.bands > 1 and number % 2 else sat_l1
        start = start_blocks[number] if start_blocks else 0
        setups.append(ChannelSetup(index, sat, code=M7, track_len=1 + number % 3, el_spacing=el,
                                   vv_spacing=vv, start_block=start,
                                   code_offset=0.1 * (number % 8) + 0.013 * (number // 8)))
    return setups


def drain_lines(script, case, running, records, final, last_arm):
    """Playback end, drain, stop and final state, as in the other measurement cases."""
    block_cycles = 8 * cases.CYCLES_PER_SAMPLE
    script.comment("end of playback")
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF,
                case.blocks * block_cycles + cases.POLL_MARGIN)
    if case.build.bands > 1:
        script.read(regs.HEAD_L5, case.blocks)
    script.write(regs.THRESHOLD, 1)
    cases.drain_and_stop(script, case, running)
    for channel in running:
        final_lines(script, case, channel, records, final[channel.index])
    for index in last_arm.armed:
        script.read(record_address(index), last_arm.records[index].words()[0])
    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.read(regs.BAND_STATUS, 0, 0xF)
    script.command("END")


def meas_enable_pending():
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=1400.0,
                       code_phase=33.3, cn0_dbhz=55.0, carrier_phase=0.25)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=-900.0,
                       code_phase=81.9, cn0_dbhz=55.0, carrier_phase=0.75)
    blocks = 300
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=71)
    indices = (0, 1, 2, 3, 60, 61, 62, 63)
    case = cases.Case("meas_enable_pending", "ENABLE refused while a missed record is pending",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN), blocks, scenario,
                      lfsr_setups(sat_l1, sat_l5, indices, tlm.LARGE))
    case.script = functools.partial(pending_script, (150, 6), 63, 62)
    return case


def pending_script(position, in_scan, after_scan, case, directory, model_channels, records, final,
                   levels, ram):
    """DISABLE and ENABLE of one channel before the scan reaches it, and of one after it."""
    script = program.Script()
    page = regs.page
    count = case.build.channels
    block, sample = position
    indices = sorted(channel.index for channel in model_channels)
    missed = {index: meas.MeasRecord(index, 1, block, sample, reason=meas.REASON_DISABLE)
              for index in (in_scan, after_scan)}
    arm, = meas.measure(case.build, model_channels, levels, ram,
                        [meas.Arm(block, sample, 1, armed=indices, records=dict(missed))])
    block_cycles = 8 * cases.CYCLES_PER_SAMPLE

    start_lines(script, case, model_channels)
    script.write(MEAS_BLK, block)
    script.write(MEAS_SAMPLE, sample)
    script.command("POLL_GAP", 0)

    # RUN is clear, so the channel stops at once and only the scan decides
    # when its missed record is written. The scan takes two channels a cycle
    # and reaches the last one NUM_CHANNELS / 2 cycles after the ARM at the
    # earliest.
    script.comment(f"channel {in_scan}: stopped and enabled again before the scan reaches it")
    script.command("MARK")
    script.write(MEAS_CMD, MEAS_ARM)
    script.write(page(in_scan, "CMD"), regs.CMD_DISABLE)
    script.poll(page(in_scan, "STATUS"), cases.STATE_INACTIVE,
                cases.STATUS_STATE | cases.STATUS_STOPPING, FAST_POLL)
    script.command("WITHIN", count // 2 + 8)
    script.write(page(in_scan, "CMD"), regs.CMD_ENABLE, error=True)
    script.read(page(in_scan, "STATUS"), cases.STATE_INACTIVE, STATUS_FIELDS)
    script.read(ACTIVE_HI if in_scan >= 32 else regs.ACTIVE_LO, 0, 1 << (in_scan % 32))
    script.poll(record_address(in_scan), 1, 1, FAST_POLL)
    record_lines(script, missed[in_scan])
    script.write(page(in_scan, "CMD"), regs.CMD_ENABLE)
    script.read(page(in_scan, "STATUS"), cases.STATE_IDLE, cases.STATUS_STATE | cases.STATUS_CAUSE)
    script.read(MEAS_STATUS, meas.Arm(block, sample, 1, armed=indices,
                                      records={in_scan: missed[in_scan]}).status())

    # After the scan the record follows the stop by a cycle or so, which a
    # STATUS read cannot resolve. Any refusal must change nothing.
    script.comment(f"channel {after_scan}: stopped and enabled again after the scan")
    script.command("WAIT_CLK", SCAN_WAIT)
    script.write(page(after_scan, "CMD"), regs.CMD_DISABLE)
    script.poll(page(after_scan, "STATUS"), cases.STATE_INACTIVE,
                cases.STATUS_STATE | cases.STATUS_STOPPING, FAST_POLL)
    script.command("ENABLE_RETRY", after_scan, 8)
    script.read(page(after_scan, "STATUS"), cases.STATE_IDLE,
                cases.STATUS_STATE | cases.STATUS_CAUSE)
    script.command("POLL_GAP", 32)
    record_lines(script, missed[after_scan])
    script.read(MEAS_STATUS, meas.Arm(block, sample, 1, armed=indices, records=missed).status())

    script.comment("play the samples")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    done_lines(script, arm, count, (block + 64) * block_cycles + cases.POLL_MARGIN)
    drain_lines(script, case, model_channels, records, final, arm)
    return script.text()


def meas_scan_arm():
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=700.0,
                    code_phase=12.5, cn0_dbhz=55.0)
    # every channel starts at the end of the file, which is never played
    blocks = 100
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=72)
    starts = [blocks] * 64
    case = cases.Case("meas_scan_arm", "ARM during the scan of an ARM that is done at once",
                      tlm.LARGE, (samples.FMT_SIGN_MAG, samples.FMT_SIGN_MAG), blocks, scenario,
                      lfsr_setups(sat, sat, range(64), tlm.LARGE, starts))
    case.script = scan_arm_script
    return case


def scan_arm_script(case, directory, model_channels, records, final, levels, ram):
    """ARMs refused during the scan, then taken after it, with status and records."""
    if records:
        raise AssertionError("the scan case plays no samples")
    script = program.Script()
    count = case.build.channels
    channels = [channel for channel in model_channels if channel.index < count]

    def arm_pair(gen, block, sample, armed, change=None):
        """An accepted ARM and a refused one during its scan, then the records."""
        arm, = meas.measure(case.build, channels, levels, ram,
                            [meas.Arm(block, sample, gen, armed=armed)])
        if len(arm.records) != len(armed):
            raise AssertionError("every armed channel must have a START record")
        script.comment(f"arm {gen} at block {block} sample {sample}, done at once")
        script.write(MEAS_BLK, block)
        script.write(MEAS_SAMPLE, sample)
        script.command("MARK")
        script.write(MEAS_CMD, MEAS_ARM)
        if change is not None:
            # registers may change once the measurement is done, the records keep the ARM's
            script.write(MEAS_BLK, change[0])
            script.write(MEAS_SAMPLE, change[1])
        script.write(MEAS_CMD, MEAS_ARM, error=True)
        script.command("WITHIN", count)
        script.read(MEAS_STATUS, arm.status())
        for index in reversed(range(count)):
            if index in arm.records:
                script.read(record_address(index), arm.records[index].words()[0])
        script.command("WAIT_CLK", SCAN_WAIT)
        script.read(MEAS_STATUS, arm.status())
        script.read(regs.IRQ_STATUS, IRQ_MEAS, IRQ_MEAS)
        for index in range(count):
            if index in arm.records:
                record_lines(script, arm.records[index])
            else:
                script.read(record_address(index), 0, 1)
        script.write(regs.IRQ_STATUS, IRQ_MEAS)
        if change is not None:
            script.read(MEAS_BLK, change[0])
            script.read(MEAS_SAMPLE, change[1])
        return arm

    start_lines(script, case)
    script.comment("an ARM waits for the scan after the reset")
    script.command("WAIT_CLK", SCAN_WAIT)
    script.comment("no channel armed")
    arm_pair(1, 8, 0, [])
    script.command("WAIT_CLK", SCAN_WAIT)
    arm_pair(2, 9, 1, [])

    script.comment("every channel waits for a start block past the index")
    for channel in channels:
        enable_lines(script, case, channel)
    indices = [channel.index for channel in channels]
    arm_pair(3, 8, 0, indices, change=(20, 5) if count > 32 else None)
    script.command("WAIT_CLK", SCAN_WAIT)
    arm_pair(4, 20, 5, indices)

    script.comment("the file ends at the start block, so no channel runs")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF,
                case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN)
    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR | regs.IRQ_RESULT)
    script.command("END")
    return script.text()


def meas_scan_margin(early=False):
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=-2400.0,
                       code_phase=71.4, cn0_dbhz=55.0, carrier_phase=0.4)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=1750.0,
                       code_phase=19.6, cn0_dbhz=55.0, carrier_phase=0.1)
    head, sample = 40, 3
    block = head + meas.ARM_MARGIN
    blocks = block + 56
    scenario = Scenario(samples=8 * blocks, satellites=[sat_l1, sat_l5], seed=73)
    if early:
        # Four channels latch and two START channels run, so the engine keeps
        # up and the first records follow the head past MEAS_BLK closely. The
        # other START channels start at the end of the file and never run.
        name, description = "meas_scan_early", "ARM at head + 8 with records due at once"
        starts = [block - 4, block - 4, block - 5, block - 7, block - 3, block - 2]
        starts += [blocks] * 58
    else:
        # 48 channels start at MEAS_BLK - 7 to MEAS_BLK - 4 and latch, the
        # last 16 start after MEAS_BLK - 4 and get START records
        name = "meas_scan_margin"
        description = "ARM at head + 8 with 64 channels and reads in the scan"
        starts = [block - 4 - index % 4 for index in range(48)]
        starts += [block - 3 + index for index in range(16)]
    case = cases.Case(name, description, tlm.LARGE, (samples.FMT_TWOS_COMP, samples.FMT_SIGN_MAG),
                      blocks, scenario, lfsr_setups(sat_l1, sat_l5, range(64), tlm.LARGE, starts))
    case.script = functools.partial(margin_script, head, sample)
    return case


def margin_script(head, sample, case, directory, model_channels, records, final, levels, ram):
    """The earliest index the ARM takes, with records due as soon as the head passes it."""
    script = program.Script()
    count = case.build.channels
    block = head + meas.ARM_MARGIN
    indices = [channel.index for channel in model_channels]
    arm, = meas.measure(case.build, model_channels, levels, ram,
                        [meas.Arm(block, sample, 1, armed=indices)])
    started = {index: record for index, record in arm.records.items()
               if record.reason == meas.REASON_START}
    if not 0 < len(started) < count:
        raise AssertionError("the case needs channels with and without START records")
    block_cycles = 8 * cases.CYCLES_PER_SAMPLE

    start_lines(script, case, model_channels)
    script.write(regs.THRESHOLD, 1)
    script.write(MEAS_BLK, block)
    script.write(MEAS_SAMPLE, sample)

    script.comment("play, and ARM as the head reaches MEAS_BLK - 8")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    script.command("WAIT_HEAD", head, head * block_cycles + cases.POLL_MARGIN)
    script.write(MEAS_CMD, MEAS_ARM)

    # Reads during the scan, from the last channel down, so that they meet
    # rows the scan has not reached yet. A record without START must read
    # VALID clear while the head has not passed MEAS_BLK.
    script.comment("records during the scan")
    script.read(MEAS_STATUS, meas.Arm(block, sample, 1, armed=indices, records=started).status())
    waiting = sorted((index for index in indices if index not in started), reverse=True)
    for index in sorted(started, reverse=True)[:8]:
        script.read(record_address(index), started[index].words()[0])
    for index in waiting[:4]:
        script.read(record_address(index), 0, 1)
    script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{head:08x}", f"{block:08x}")
    for index in sorted(started, reverse=True)[:2]:
        record_lines(script, started[index])
    script.command("POLL_GAP", 0)
    done_lines(script, arm, count, (block + 64) * block_cycles + cases.POLL_MARGIN)
    script.command("POLL_GAP", 32)
    drain_lines(script, case, model_channels, records, final, arm)
    return script.text()

# -----------------------------------------------------------------------------
# Records kept across a core reset
# -----------------------------------------------------------------------------

def meas_reset_gen(l1_only=False):
    sat_l1 = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=1900.0,
                       code_phase=47.7, cn0_dbhz=55.0, carrier_phase=0.6)
    sat_l5 = Satellite(signal.custom_lfsr(M7, BAND_L5, 10.23e6), doppler_hz=-1300.0,
                       code_phase=92.4, cn0_dbhz=55.0, carrier_phase=0.3)
    if l1_only:
        name, indices, position = "meas_reset_gen_l1", (0, 5, 10, 15), (152, 2)
        satellites = [sat_l1]
    else:
        name, indices, position = "meas_reset_gen", (0, 9, 22, 37, 50, 63), (177, 5)
        satellites = [sat_l1, sat_l5]
    blocks = position[0] + 80
    scenario = Scenario(samples=8 * blocks, satellites=satellites, seed=74)
    case = cases.Case(name, "start-up and one index, for ARMs on both sides of a core reset",
                      tlm.LARGE, (samples.FMT_OFFSET_BIN, samples.FMT_TWOS_COMP), blocks, scenario,
                      lfsr_setups(sat_l1, satellites[-1], indices, tlm.LARGE))
    case.script = functools.partial(reset_gen_script, position)
    return case


def reset_gen_script(position, case, directory, model_channels, records, final, levels, ram):
    """Channel start-up only, the ARMs and the reset being the test's own."""
    block, sample = position
    indices = sorted(channel.index for channel in model_channels)
    arm, = meas.measure(case.build, model_channels, levels, ram,
                        [meas.Arm(block, sample, 1, armed=indices)])
    if any(record.missed for record in arm.records.values()):
        raise AssertionError("every channel of the reset case must latch")
    script = program.Script()
    start_lines(script, case, model_channels)
    script.comment("play the samples")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    script.command("END")
    write_halt_expect(directory, arm, Plan([position]))
    return script.text()


# -----------------------------------------------------------------------------
# START choice while a backlog drains
# -----------------------------------------------------------------------------

# index of the held ARM that the test meas_scan_start writes
START_BLOCK, START_SAMPLE = 200, 4
# the test reads this channel's record during the scan, so it is never armed
START_SPARE = 8


def meas_scan_start(name, description, build, tracking, starts):
    """Tracking channels from block 0 and channels with their own start blocks."""
    sat = Satellite(signal.custom_lfsr(M7, BAND_L1, 10.23e6), doppler_hz=1100.0,
                    code_phase=57.2, cn0_dbhz=55.0, carrier_phase=0.4)
    blocks = 300
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=75)
    indices = list(tracking) + sorted(starts)
    start_blocks = [0] * len(tracking) + [starts[index] for index in sorted(starts)]
    setups = lfsr_setups(sat, sat, indices, build, start_blocks)
    # No dumps, so that record reads of the collector never delay the held
    # ARM past its head.
    for setup in setups:
        setup.track_len = NO_DUMP
    case = cases.Case(name, description, build, (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN),
                      blocks, scenario, setups)
    case.script = scan_start_script
    return case


def scan_start_script(case, directory, model_channels, records, final, levels, ram):
    """Enable and playback with THRESHOLD 1, and the records of the test's ARM."""
    script = program.Script()
    count = case.build.channels
    channels = [channel for channel in model_channels if channel.index < count]
    indices = [channel.index for channel in channels]
    if START_SPARE in indices:
        raise AssertionError(f"channel {START_SPARE} is read during the scan and must stay off")
    arm, = meas.measure(case.build, channels, levels, ram,
                        [meas.Arm(START_BLOCK, START_SAMPLE, 1, armed=indices)])
    for channel in channels:
        want = meas.REASON_START if channel.dyn["blk_pos"] > 0 else meas.REASON_NONE
        if arm.records[channel.index].reason != want:
            raise AssertionError(f"channel {channel.index}: record reason "
                                 f"{arm.records[channel.index].reason}, {want} intended")

    # every armed channel as a V line, START records included
    lines = ["# A block sample gen / V channel words",
             f"A {arm.block:08x} {arm.sample:x} {arm.gen:02x}"]
    for index in arm.armed:
        lines.append(f"V {index} " + " ".join(f"{word:08x}" for word in arm.records[index].words()))
    (directory / "meas_expect.txt").write_text("\n".join(lines) + "\n")

    start_lines(script, case, channels)
    script.write(regs.THRESHOLD, 1)
    script.comment("play; the test takes over at the head poll")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF,
                case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN)
    script.command("END")
    return script.text()


CASES = {
    "meas_samples": meas_samples,
    "meas_visit": meas_visit,
    "meas_boundary_near": lambda: meas_boundary("meas_boundary_near", 1, 1, (1, 2, 7, 0)),
    "meas_boundary_far": lambda: meas_boundary("meas_boundary_far", 3, 6, (0, 2, 5, 7)),
    "meas_carrier_wrap": meas_carrier_wrap,
    "meas_visit_disable": lambda: meas_visit(latched_disable=True),
    "meas_rate_change": meas_rate_change,
    "meas_future_start": meas_future_start,
    "meas_refusals": meas_refusals,
    "meas_reset": meas_reset,
    "meas_halt": meas_halt,
    "meas_race": meas_race,
    "meas_start_track": lambda: meas_start("meas_start_track", range(55, 63)),
    "meas_start_single": lambda: meas_start("meas_start_single", (62,), sample=2),
    "meas_start_late": lambda: meas_start("meas_start_late", (0,), late=-2, sample=6),
    "meas_start_both": lambda: meas_start("meas_start_both", (61, 62), late=-3, sample=1),
    "meas_64": meas_64,
    "meas_enable_pending": meas_enable_pending,
    "meas_scan_arm": meas_scan_arm,
    "meas_scan_margin": meas_scan_margin,
    "meas_scan_early": lambda: meas_scan_margin(early=True),
    "meas_reset_gen": meas_reset_gen,
    "meas_reset_gen_l1": lambda: meas_reset_gen(l1_only=True),
    "meas_start_tail": lambda: meas_scan_start(
        "meas_start_tail", "seven channels at the head on the rows the scan reaches last",
        tlm.SMALL, range(9, 16), {}),
    "meas_start_near": lambda: meas_scan_start(
        "meas_start_near", "channels at the head and a start block three before MEAS_BLK",
        tlm.SMALL, range(12, 15), {15: START_BLOCK - 3}),
    "meas_start_stop": lambda: meas_scan_start(
        "meas_start_stop", "START channels on the last row of each build, one disabled",
        tlm.LARGE, range(0, 6), {15: 300, 63: 300}),
}
