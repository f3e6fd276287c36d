# =============================================================================
# meas.py : measurement records and status
# =============================================================================

from dataclasses import dataclass, field

from . import tlm
from .tlm import HALF32, MASK32

REASON_NONE = 0
REASON_DISABLE = 1
REASON_OVERRUN = 2
REASON_START = 3

STATUS_ARMED = 1 << 0
STATUS_DONE = 1 << 1

# the largest prompt delay, which sets the start rule and the arming margin
MAX_PROMPT_DELAY = 32
ARM_MARGIN = 8


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------

@dataclass
class MeasRecord:
    channel: int
    gen: int
    block: int
    sample: int
    reason: int = REASON_NONE
    chip: int = 0
    frac: int = 0
    prim: int = 0
    sec: int = 0
    cycles: int = 0
    phase: int = 0

    @property
    def missed(self):
        return self.reason != REASON_NONE

    def words(self):
        head = 1 | (int(self.missed) << 1) | (self.reason << 2) | ((self.gen & 0xFF) << 8)
        if self.missed:
            body = [0, 0, 0, 0, 0]
        else:
            body = [self.chip, self.frac, self.prim | (self.sec << 16), self.cycles, self.phase]
        return [head] + body + [self.block & MASK32, self.sample & 0x7]


@dataclass
class Arm:
    """One accepted ARM and the records it collects."""
    block: int
    sample: int
    gen: int
    armed: list = field(default_factory=list)
    records: dict = field(default_factory=dict)

    @property
    def index(self):
        return 8 * self.block + self.sample

    def status(self):
        done = len(self.records) == len(self.armed)
        return (STATUS_ARMED | (STATUS_DONE if done else 0) | (len(self.armed) << 8)
                | (len(self.records) << 16) | ((self.gen & 0xFF) << 24))


def ahead(a, b):
    """Block a is ahead of block b."""
    return 1 <= ((a - b) & MASK32) < HALF32


def arm_refused(block, head):
    return not ARM_MARGIN <= ((block - head) & MASK32) < HALF32


def start_missed(start_block, block):
    # 8 s > m - 32 reduces to s ahead of MEAS_BLK - 4, whatever the sample
    return ahead(start_block, (block - MAX_PROMPT_DELAY // 8) & MASK32)


# -----------------------------------------------------------------------------
# Latch
# -----------------------------------------------------------------------------

def leading_phase(cfg, sec, rate, dyn, steps):
    """Code phase, secondary index and epoch flag of leading sample `steps` of a block."""
    chip, frac, index = dyn["code_chip"], dyn["code_frac"], dyn["sec_idx"]
    epoch = bool(dyn["epoch_next"])
    for _ in range(steps):
        total = frac + rate["code_rate"]
        frac = total & MASK32
        epoch = False
        if total >> 32:
            chip = (chip + 1) % cfg["code_len"]
            if chip == 0:
                epoch = True
                if cfg["sec_en"] and sec["sec_len"]:
                    index = (index + 1) % sec["sec_len"]
    return chip, frac, index, epoch


class Latcher:
    """Runs one channel forward and takes the record at each measurement index."""

    def __init__(self, build, channel, levels, code_ram, plain=False):
        self.build = build
        self.channel = channel
        runner = tlm.PlainChannel if plain else tlm.FastChannel
        self.runner = runner(build, channel, levels, code_ram)
        if not plain and not self.runner.table.consistent(self.runner.dyn):
            self.runner = tlm.PlainChannel(build, channel, levels, code_ram)
        self.prompt = tlm.arm_delays(build, channel.cfg["el_spacing"], channel.cfg["vv_spacing"])["p"]
        self.snapshots = {}

    def advance(self, block):
        """Rows in effect at the start of `block`."""
        if block in self.snapshots:
            return self.snapshots[block]
        runner = self.runner
        if ((block - runner.dyn["blk_pos"]) & MASK32) >= HALF32:
            raise ValueError(f"channel {self.channel.index}: block {block} is already behind")
        if runner.dyn["blk_pos"] != block:
            runner.run(block)
        self.snapshots[block] = (dict(runner.dyn), dict(runner.rate))
        return self.snapshots[block]

    def leading(self, sample):
        block, offset = divmod(sample, 8)
        dyn, rate = self.advance(block)
        return leading_phase(self.channel.cfg, self.channel.sec, rate, dyn, offset)

    def latch(self, arm):
        m = arm.index
        first = (8 * arm.block - self.prompt) // 8
        for block in range(first, arm.block + 1):
            self.advance(block)

        # code part at m - d_P
        chip, frac, index, _ = self.leading(m - self.prompt)

        # prompt epochs of the block up to and including m
        dyn, rate = self.snapshots[arm.block]
        prim = dyn["prim_cnt"]
        for offset in range(arm.sample + 1):
            if self.leading(8 * arm.block + offset - self.prompt)[3]:
                prim = (prim + 1) & 0xFFFF

        # carrier at m
        total = dyn["carr_phase"] + arm.sample * tlm.signed32(rate["carr_freq"])
        record = MeasRecord(self.channel.index, arm.gen, arm.block, arm.sample, chip=chip,
                            frac=frac, prim=prim, sec=index,
                            cycles=(dyn["carr_cycles"] + (total >> 32)) & MASK32,
                            phase=total & MASK32)
        for block in list(self.snapshots):
            if block < first:
                del self.snapshots[block]
        return record


def measure(build, channels, levels, code_ram, arms, plain=False):
    """Records of every channel armed in each ARM, in ARM order.

    `arms` holds Arm objects whose `armed` lists the channel indices armed at
    that ARM. A missed reason that the test provokes is put into `records`
    beforehand and kept.
    """
    by_index = {channel.index: channel for channel in channels}
    latchers = {}
    for arm in sorted(arms, key=lambda arm: arm.index):
        for index in arm.armed:
            if index in arm.records:
                continue
            channel = by_index[index]
            if start_missed(channel.dyn["blk_pos"], arm.block):
                arm.records[index] = MeasRecord(index, arm.gen, arm.block, arm.sample,
                                                reason=REASON_START)
                continue
            if index not in latchers:
                latchers[index] = Latcher(build, channel, levels, code_ram, plain)
            arm.records[index] = latchers[index].latch(arm)
    return arms
