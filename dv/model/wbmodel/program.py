# =============================================================================
# program.py : channel rows and the host script
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import codes, regs, signal, tlm

TWO32 = 1 << 32
LUT_HALF_STEP = 1 << 28


# -----------------------------------------------------------------------------
# Channel setup
# -----------------------------------------------------------------------------

@dataclass
class ChannelSetup:
    """A channel pointed at a satellite, with the rows derived from it."""
    index: int
    satellite: signal.Satellite
    code: object = None
    track_slot: int = 0
    data_slot: int = 0
    boc: bool = False
    secondary: np.ndarray = None
    data_en: bool = False
    track_len: int = 1
    data_len: int = 1
    el_spacing: int = 4
    vv_spacing: int = 8
    start_block: int = 0
    code_offset: float = 0.0
    doppler_error_hz: float = 0.0
    carrier_offset: float = 0.0
    accumulators: dict = field(default_factory=dict)
    commits: list = field(default_factory=list)
    intermediate_hz: float = None
    loop: dict = field(default_factory=dict)
    # carrier word, phase at the start block and cycle count, in place of the satellite's
    carrier: tuple = None


def rate_words(setup, intermediate_hz):
    sat = setup.satellite
    frequency = intermediate_hz + sat.doppler_hz + setup.doppler_error_hz
    carr_freq = int(round(frequency / signal.SAMPLE_RATE * TWO32)) % TWO32
    code_rate = int(round(sat.chip_rate / signal.SAMPLE_RATE * TWO32))
    return carr_freq, code_rate


def cfg_row(setup, build):
    length = setup.satellite.signal.length
    cfg = {name: 0 for name in regs.LAYOUTS["CFG"][1]}
    cfg.update(code_len=length, boc_en=int(setup.boc), sec_en=int(setup.secondary is not None),
               data_en=int(setup.data_en and build.has_data), track_len=setup.track_len,
               data_len=setup.data_len, el_spacing=setup.el_spacing,
               vv_spacing=setup.vv_spacing if build.has_data else 0,
               track_slot=setup.track_slot, data_slot=setup.data_slot)
    if setup.code is None:
        cfg["code_src"] = 1
    else:
        code = setup.code
        cfg.update(code_src=0,
                   lfsr_a_taps=code.a.taps, lfsr_a_out=code.a.out, lfsr_a_init=code.a.init,
                   lfsr_a_short=code.a.short, lfsr_b_taps=code.b.taps, lfsr_b_out=code.b.out,
                   lfsr_b_init=code.b.init, lfsr_b_short=code.b.short, lfsr_b2_init=code.b2_init)
    return cfg


def sec_row(setup):
    if setup.secondary is None:
        return {"sec_chips": 0, "sec_len": 1}
    chips = sum(int(bit) << index for index, bit in enumerate(setup.secondary))
    return {"sec_chips": chips, "sec_len": len(setup.secondary)}


def initial_channel(setup, build, intermediate_hz, code_ram):
    """Rows for the channel, with the delay line holding the true history."""
    sat = setup.satellite
    cfg = cfg_row(setup, build)
    carr_freq, code_rate = rate_words(setup, intermediate_hz)
    rate = {"carr_freq": carr_freq, "code_rate": code_rate, "band": sat.signal.band}
    sec = sec_row(setup)
    prompt = tlm.arm_delays(build, setup.el_spacing, setup.vv_spacing)["p"]
    length = sat.signal.length

    # leading NCO 32 samples ahead of the start block
    history_start = 8 * setup.start_block - 32
    lead = sat.code_phase_at(history_start + prompt) + setup.code_offset
    whole = int(np.floor(lead))
    chip = whole % length
    frac = int((lead - whole) * TWO32) % TWO32
    period = whole // length

    dyn = {name: 0 for name in regs.dyn_fields(build.arms)}
    dyn.update(code_chip=chip, code_frac=frac, epoch_next=int(chip == 0 and frac < code_rate),
               sec_idx=period % sec["sec_len"])
    if cfg["code_src"] == 0:
        state = codes.generator_state(setup.code, chip)
        dyn.update(lfsr_a=state[0], lfsr_b=state[1], lfsr_b2=state[2], cnt_a=state[3], cnt_b=state[4])

    # delay line history from a run over 32 dummy samples
    scratch = tlm.Channel(setup.index, cfg, dict(rate), dyn, sec)
    scratch.cfg = dict(cfg, track_len=0, data_len=0)
    runner = tlm.FastChannel(build, scratch, np.zeros((2, 32), dtype=np.int8), code_ram)
    history, _ = runner.segment(dyn, 4)
    dyn = history

    # counters of the prompt's last code period before the start block
    before = sat.code_phase_at(8 * setup.start_block - 1) + setup.code_offset
    last_period = int(np.floor(before)) // length
    dyn.update(blk_pos=setup.start_block % TWO32, track_cnt=last_period % setup.track_len,
               data_cnt=last_period % setup.data_len if cfg["data_en"] else 0,
               prim_cnt=last_period % (1 << 16), track_seq=0, data_seq=0, carr_cycles=0)

    # carrier phase, centred on the table step, and any starting error in cycles
    carrier = (intermediate_hz + sat.doppler_hz) * 8 * setup.start_block / signal.SAMPLE_RATE
    carrier += sat.carrier_phase - setup.carrier_offset
    dyn["carr_phase"] = (int((carrier % 1.0) * TWO32) - LUT_HALF_STEP) % TWO32
    if setup.carrier is not None:
        word, phase, cycles = (value % TWO32 for value in setup.carrier)
        rate["carr_freq"], dyn["carr_phase"], dyn["carr_cycles"] = word, phase, cycles

    for arm in build.arms:
        for part in "iq":
            dyn[f"acc_{arm}_{part}"] = setup.accumulators.get(f"{arm}_{part}", 0) & tlm.MASK24

    if cfg["code_src"]:
        # memory code channels load their buffers themselves
        for name in ("lfsr_a", "lfsr_b", "lfsr_b2", "cnt_a", "cnt_b"):
            dyn[name] = 0
    dyn["buf_valid"] = 0
    dyn["buf_track"] = dyn["buf_data"] = 0
    return tlm.Channel(setup.index, cfg, rate, dyn, sec, loop=dict(setup.loop),
                       commits=list(setup.commits))


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

class Script:
    def __init__(self):
        self.lines = []

    def comment(self, text):
        self.lines.append(f"# {text}")

    def write(self, address, data, error=False):
        self.lines.append(f"{'WE' if error else 'W'} {address:05x} {data & 0xFFFFFFFF:08x}")

    def read(self, address, data, mask=0xFFFFFFFF):
        self.lines.append(f"R {address:05x} {data & mask:08x} {mask:08x}")

    def read_error(self, address):
        self.lines.append(f"RE {address:05x}")

    def poll(self, address, data, mask, timeout):
        self.lines.append(f"POLL {address:05x} {data & mask:08x} {mask:08x} {timeout}")

    def command(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def write_row(self, channel, row, values, arm_names=()):
        packed = regs.pack(row, values, arm_names)
        base = regs.page(channel, row)
        for index, word in enumerate(regs.words(packed, regs.row_width(row, len(arm_names)))):
            self.write(base + 4 * index, word)

    def read_row(self, channel, row, values, names, arm_names=()):
        packed = regs.pack(row, {name: values[name] for name in names}, arm_names)
        mask = regs.field_mask(row, names, arm_names)
        base = regs.page(channel, row)
        width = regs.row_width(row, len(arm_names))
        for index, (word, word_mask) in enumerate(zip(regs.words(packed, width), regs.words(mask, width))):
            if word_mask:
                self.read(base + 4 * index, word, word_mask)

    def text(self):
        return "\n".join(self.lines) + "\n"
