# =============================================================================
# cases_forward.py : revisits that read the write-back buffer
# =============================================================================

from dataclasses import dataclass

from . import cases, program, regs, samples, signal, tlm
from .program import ChannelSetup
from .signal import BAND_L1, Satellite, Scenario


@dataclass
class Plan:
    build: tlm.Build
    blocks: int
    track_lens: tuple
    starts: tuple
    run_delay: int
    shift_every: int = 0


def forward_case(name, description, plan, seed):
    sat = Satellite(signal.custom_lfsr(cases.M7, BAND_L1, 10.23e6), doppler_hz=700.0,
                    code_phase=35.3, cn0_dbhz=55.0, carrier_phase=0.45)
    scenario = Scenario(samples=8 * plan.blocks, satellites=[sat], seed=seed)
    setups = []
    for index, (track_len, start) in enumerate(zip(plan.track_lens, plan.starts)):
        setups.append(ChannelSetup(index, sat, code=cases.M7, track_len=track_len,
                                   el_spacing=3 + index % 5, code_offset=0.125 * index,
                                   start_block=start))
    case = cases.Case(name, description, plan.build,
                      (samples.FMT_SIGN_MAG, samples.FMT_OFFSET_BIN), plan.blocks, scenario,
                      setups)
    case.script = lambda *context: forward_script(plan, *context)
    return case


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

def forward_script(plan, case, directory, model_channels, records, final, levels, ram):
    script = program.Script()
    page = regs.page
    arms = case.build.arms
    head_timeout = case.blocks * 8 * cases.CYCLES_PER_SAMPLE + cases.POLL_MARGIN
    status_mask = cases.STATUS_CAUSE | cases.STATUS_STATE | cases.STATUS_WAITING

    script.comment(f"{case.name}: {case.description}")
    script.read(regs.ID, regs.ID_VALUE)
    script.write(regs.CTRL, cases.ctrl_word(case, False))
    script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR)
    script.write(regs.THRESHOLD, 1)
    script.read(regs.THRESHOLD, 1, 0x7F)

    for channel in model_channels:
        waiting = cases.STATUS_WAITING if channel.dyn["blk_pos"] > 0 else 0
        cases.enable_channel(script, case, channel, cases.STATE_IDLE | waiting, status_mask)

    # The delay sets the phase of the head steps against the four-cycle bank
    # frame, which decides whether a write-back is still buffered at a revisit.
    script.comment("play the samples")
    script.command("PLAY")
    if plan.run_delay:
        script.command("WAIT_CLK", plan.run_delay)
    script.write(regs.CTRL, cases.ctrl_word(case, True))

    # The testbench holds adc_clk around every CTRL write, so a rewrite of the
    # same value moves the head steps against the core clock. The case then
    # meets several phases of the bank frame in one run.
    if plan.shift_every:
        for block in range(plan.shift_every, case.blocks - plan.shift_every, plan.shift_every):
            script.command("WAIT_BLOCK", block)
            script.write(regs.CTRL, cases.ctrl_word(case, True))
    script.poll(regs.HEAD_L1, case.blocks, 0xFFFFFFFF, head_timeout)

    script.comment("drain, stop and check the final state")
    position_lsb, _ = regs.LAYOUTS["DYN"][1]["blk_pos"]
    for channel in model_channels:
        script.poll(page(channel.index, "DYN") + 4 * (position_lsb // 32), case.blocks,
                    0xFFFFFFFF, cases.POLL_MARGIN)
    for channel in model_channels:
        script.write(page(channel.index, "CMD"), regs.CMD_DISABLE)
        script.poll(page(channel.index, "STATUS"), cases.STATE_INACTIVE,
                    cases.STATUS_STATE | cases.STATUS_STOPPING, cases.POLL_MARGIN)
    script.read(regs.ACTIVE_LO, 0)

    names = list(cases.FINAL_FIELDS) + [f"acc_{arm}_{part}" for arm in arms for part in "iq"]
    names += list(cases.LFSR_FIELDS)
    for channel in model_channels:
        state = final[channel.index]
        script.read(page(channel.index, "STATUS"), 0, cases.STATUS_CAUSE | cases.STATUS_COMMIT)
        script.read_row(channel.index, "DYN", state["dyn"], names, arms)
        script.read_row(channel.index, "RATE", state["rate"], ["carr_freq", "code_rate", "band"])

    script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
    script.command("END")
    return script.text()


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

# Both plans were picked by sweeping the channel count, dump periods, start
# blocks, RUN delay and adc_clk ratio. Their forwards hang on the phase of the
# head steps against the bank frame, which the bus timing up to RUN sets, so a
# change to that timing can lose them and the test then fails. The large case
# moves the phase every 2,500 blocks because a single phase forwarded at only
# half of the seeds tried.
def forward_small():
    plan = Plan(tlm.SMALL, 2000, track_lens=(1, 1, 1), starts=(0, 0, 0), run_delay=2)
    # the small-build writer adds the suffix to the name
    return forward_case("forward", "three channels at the head with one-period dumps",
                        plan, 61)


def forward_large():
    plan = Plan(tlm.LARGE, 50000, track_lens=(1, 2, 1, 4, 4), starts=(3, 5, 6, 6, 11),
                run_delay=0, shift_every=2500)
    return forward_case("forward_large", "five channels at the head with mixed dump periods",
                        plan, 175)


CASES = {"forward_small": forward_small, "forward_large": forward_large}
