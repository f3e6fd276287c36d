# =============================================================================
# cases_head.py : enable and commit checks at the head margin
# =============================================================================

import dataclasses

from . import cases, program, regs, samples, signal, tlm
from .program import ChannelSetup
from .signal import BAND_L1, Satellite, Scenario

# start block limits of the enable checks, in blocks from the head
AHEAD_LIMIT = 2048
HALT_BEHIND = 496

# heads at which the checks are made
ENABLE_HEADS = (600, 604, 608, 612)
REFUSED_COMMIT_HEAD = 700
COMMIT_HEAD = 720
BLOCKS = 1200

CAUSE_START_BLK = 6
RUNNING = 3


def head_age():
    sat = Satellite(signal.custom_lfsr(cases.M7, BAND_L1, 10.23e6), doppler_hz=1500.0,
                    code_phase=20.0, cn0_dbhz=55.0, carrier_phase=0.3)
    scenario = Scenario(samples=8 * BLOCKS, satellites=[sat], seed=47)
    # Four code periods a dump keep the catch-up from the ring to two dumps, so
    # the host reads each record before its half of the result is reused.
    start = ENABLE_HEADS[3] - (HALT_BEHIND - 1)
    running = ChannelSetup(RUNNING, sat, code=cases.M7, track_len=4, start_block=start)
    carr_freq, _ = program.rate_words(running, scenario.intermediate_hz[BAND_L1])
    running.commits = [tlm.Commit(COMMIT_HEAD + 1, tlm.GRP_CARR_FREQ,
                                  {"carr_freq": (carr_freq + 2000) % (1 << 32)})]
    case = cases.Case("head_age", "enable and commit one block inside and outside the margins",
                      tlm.LARGE, (samples.FMT_OFFSET_BIN, samples.FMT_OFFSET_BIN), BLOCKS,
                      scenario, [running])
    case.script = head_age_script
    return case


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def pin(script, head, timeout):
    """Wait until the head steps to the given block, reading it back to back."""
    script.command("POLL_GAP", 0)
    script.poll(regs.HEAD_L1, head, 0xFFFFFFFF, timeout)


def write_rows(script, channel, arms):
    script.comment(f"channel {channel.index}")
    script.write_row(channel.index, "CFG", channel.cfg)
    script.write_row(channel.index, "RATE", channel.rate)
    script.write_row(channel.index, "DYN", channel.dyn, arms)
    script.write_row(channel.index, "SHADOW", {})
    script.write_row(channel.index, "LOOP", channel.loop)
    script.write_row(channel.index, "SEC", channel.sec)


def shadow_row(commit_target, shadow):
    values = {name: shadow.get(name, 0) for name in regs.LAYOUTS["SHADOW"][1]}
    values.update(commit_target=commit_target, commit_mask=0)
    return values


def head_age_script(case, directory, model_channels, records, final, levels, ram):
    script = program.Script()
    page = regs.page
    arms = case.build.arms
    timeout = case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN
    mask = cases.STATUS_CAUSE | cases.STATUS_STATE | cases.STATUS_WAITING | cases.STATUS_COMMIT
    sat = case.setups[0].satellite
    intermediate = case.scenario.intermediate_hz[BAND_L1]

    script.comment(f"{case.name}: {case.description}")
    script.write(regs.CTRL, cases.ctrl_word(case, False))
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR)

    # rows of the channels that the margins leave waiting or refused
    offsets = {0: AHEAD_LIMIT - 1, 1: AHEAD_LIMIT + 1, 2: -(HALT_BEHIND + 1)}
    others = {}
    for index, offset in offsets.items():
        setup = ChannelSetup(index, sat, code=cases.M7, track_len=1,
                             start_block=ENABLE_HEADS[index] + offset)
        others[index] = program.initial_channel(setup, case.build, intermediate, ram)
        write_rows(script, others[index], arms)
    running = model_channels[0]
    write_rows(script, running, arms)

    script.comment("play the samples")
    script.command("PLAY")
    script.write(regs.CTRL, cases.ctrl_word(case, True))

    # Each command follows the step of the head to a known block, and the head
    # read after it must still be that block.
    expected = {0: cases.STATE_IDLE | cases.STATUS_WAITING,
                1: (CAUSE_START_BLK << 8) | cases.STATE_INACTIVE,
                2: (CAUSE_START_BLK << 8) | cases.STATE_INACTIVE,
                RUNNING: cases.STATE_IDLE}
    for index, head in enumerate(ENABLE_HEADS):
        script.comment(f"channel {index} enabled at head {head}")
        pin(script, head, timeout)
        script.write(page(index, "CMD"), regs.CMD_ENABLE)
        script.read(regs.HEAD_L1, head)
        status_mask = mask if index != RUNNING else cases.STATUS_CAUSE | cases.STATUS_WAITING
        script.read(page(index, "STATUS"), expected[index], status_mask)
    script.command("POLL_GAP", 32)

    # target one block behind the head: ERROR and nothing changed
    commit = running.commits[0]
    refused = shadow_row(REFUSED_COMMIT_HEAD - 1, commit.shadow)
    script.comment(f"channel {RUNNING} commit refused at head {REFUSED_COMMIT_HEAD}")
    script.write_row(RUNNING, "SHADOW", refused)
    pin(script, REFUSED_COMMIT_HEAD, timeout)
    script.write(page(RUNNING, "COMMIT"), commit.mask, error=True)
    script.read(regs.HEAD_L1, REFUSED_COMMIT_HEAD)
    script.command("POLL_GAP", 32)
    script.read(page(RUNNING, "STATUS"), 0, cases.STATUS_COMMIT | cases.STATUS_CAUSE)
    script.read_row(RUNNING, "SHADOW", refused, list(refused))
    script.read_row(RUNNING, "RATE", running.rate, ["carr_freq", "code_rate", "band"])

    # target one block ahead of the head: accepted, applied at the next dump
    accepted = shadow_row(commit.target, commit.shadow)
    script.comment(f"channel {RUNNING} commit at head {COMMIT_HEAD}, target {commit.target}")
    script.write_row(RUNNING, "SHADOW", accepted)
    pin(script, COMMIT_HEAD, timeout)
    script.write(page(RUNNING, "COMMIT"), commit.mask)
    script.read(regs.HEAD_L1, COMMIT_HEAD)
    script.command("POLL_GAP", 32)
    script.read(page(RUNNING, "STATUS"), cases.STATUS_COMMIT, cases.STATUS_COMMIT)
    script.poll(page(RUNNING, "STATUS"), 0, cases.STATUS_COMMIT, timeout)

    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF, timeout)
    script.write(regs.THRESHOLD, 1)
    for index in (0, RUNNING):
        if index == RUNNING:
            position_lsb, _ = regs.LAYOUTS["DYN"][1]["blk_pos"]
            script.poll(page(index, "DYN") + 4 * (position_lsb // 32), case.blocks,
                        0xFFFFFFFF, cases.POLL_MARGIN)
        script.write(page(index, "CMD"), regs.CMD_DISABLE)
        script.poll(page(index, "STATUS"), cases.STATE_INACTIVE,
                    cases.STATUS_STATE | cases.STATUS_STOPPING, cases.POLL_MARGIN)
    script.read(regs.ACTIVE_LO, 0)

    state = final[RUNNING]
    names = list(cases.FINAL_FIELDS) + [f"acc_{arm}_{part}" for arm in arms for part in "iq"]
    names += list(cases.LFSR_FIELDS)
    script.read_row(RUNNING, "DYN", state["dyn"], names, arms)
    script.read_row(RUNNING, "RATE", state["rate"], ["carr_freq", "code_rate", "band"])
    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.command("END")
    return script.text()


# -----------------------------------------------------------------------------
# Commits stored behind the head
# -----------------------------------------------------------------------------

# dumps of channel 0 whose blocks are commit targets, and the carrier steps
BEHIND_DUMPS = (6, 12, 18, 24)
BEHIND_STEPS = (3000, -5000, 7000, -2000)
BEHIND_BLOCKS = 2400


def commit_behind():
    sat = Satellite(signal.custom_lfsr(cases.M7, BAND_L1, 10.23e6), doppler_hz=-1200.0,
                    code_phase=70.4, cn0_dbhz=55.0, carrier_phase=0.65)
    scenario = Scenario(samples=8 * BEHIND_BLOCKS, satellites=[sat], seed=50)
    # channel 1 takes the test's own commits, which change nothing
    setups = [ChannelSetup(0, sat, code=cases.M7, track_len=1),
              ChannelSetup(1, sat, code=cases.M7, track_len=1, el_spacing=3, vv_spacing=9)]
    case = cases.Case("commit_behind", "carrier commits with their dump block as the target",
                      tlm.LARGE, (samples.FMT_TWOS_COMP, samples.FMT_OFFSET_BIN),
                      BEHIND_BLOCKS, scenario, setups)
    dumps = [record.blk for record in cases.model_records(case)
             if record.channel == 0 and record.stream == "T"]
    carr_freq, _ = program.rate_words(setups[0], scenario.intermediate_hz[BAND_L1])
    setups[0].commits = []
    for index, step in zip(BEHIND_DUMPS, BEHIND_STEPS):
        carr_freq = (carr_freq + step) % (1 << 32)
        setups[0].commits.append(tlm.Commit(dumps[index], tlm.GRP_CARR_FREQ,
                                            {"carr_freq": carr_freq}))
    case.script = commit_behind_script
    return case


def commit_behind_script(case, directory, model_channels, records, final, levels, ram):
    """The usual script without its commits, which the test writes itself.

    Each line of commits.txt holds the channel, the target block, the group
    mask and the shadow row words that the test writes before its COMMIT.
    """
    lines = ["# channel target mask shadow words 0 to n"]
    for channel in model_channels:
        for commit in channel.commits:
            values = shadow_row(commit.target, commit.shadow)
            packed = regs.pack("SHADOW", values)
            words = regs.words(packed, regs.row_width("SHADOW", 0))
            lines.append(f"C {channel.index} {commit.target} {commit.mask:x} "
                         + " ".join(f"{word:08x}" for word in words))
    (directory / "commits.txt").write_text("\n".join(lines) + "\n")
    plain = [dataclasses.replace(channel, commits=[]) for channel in model_channels]
    return cases.host_script(case, plain, records, final)


CASES = {"head_age": head_age, "commit_behind": commit_behind}
