# =============================================================================
# cases_probe.py : random probe of the channel programming path
# =============================================================================

import argparse
import copy
import dataclasses
import json
import random
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

from . import (acq, cases, cases_head, cases_loop, cases_meas, loop, meas, program, regs, samples,
               signal, tlm)
from .program import ChannelSetup
from .signal import Satellite, Scenario

NAME = re.compile(r"probe_(\d+)")

# -----------------------------------------------------------------------------
# Timing rules
# -----------------------------------------------------------------------------
# A script step waits for block t and then issues its command. The head it
# meets lies in [t - HEAD_BEHIND, t + HEAD_SLACK], which every step checks by
# reading HEAD_L1 at once. The slack covers row writes that run past t.
HEAD_BEHIND = 4
HEAD_SLACK = 64

# A running channel lags its head by at most HALT_LAG - 1 blocks, or it is
# halted with OVERRUN. Every outcome that depends on a channel's position is
# placed outside that lag, so that no outcome depends on the schedule.
HALT_LAG = 496
SETTLED = HALT_LAG + 24

# steps are at least this many blocks apart
GAP_MIN = 96
GAP_MAX = 260

CI_STEPS = 16

CYCLE_TIMEOUT = cases.POLL_MARGIN

CAUSE_SHIFT = 8
STATE_ANY = (1, 2, 3)
STATUS_FLAGS = (cases.STATUS_STOPPING | cases.STATUS_COMMIT | cases.STATUS_WAITING
                | cases.STATUS_CAUSE)
ACQ_STATUS_STATE = 0x7
ACQ_STATUS_CAUSE = 0xF0
IRQ_ACQ = regs.VALUES["IRQ_ACQ"]
IRQ_MEAS = regs.VALUES["IRQ_MEAS"]
ACTIVE_HI = regs.VALUES["ACTIVE_HI"]
LOOP_NAMES = tuple(regs.LAYOUTS["LOOP"][1])

# DISABLE near a dump: head offsets from the dump block. At an offset of zero
# or less the dump block is not yet in the ring when the write lands. At a
# positive offset the script first waits for the dump's write-back.
NEAR_BEFORE = (-6, 0)
NEAR_AFTER = (1, 6)
# blocks that the wait for the write-back can take: THRESHOLD and the visits
# of the other channels
WRITE_BACK_BLOCKS = 160

# DISABLE in the visit that holds a dump, drawn from a stream of its own after
# every other step, so that the steps before it are those of the seed alone.
# The script reads the head from a few blocks before the dump and disables
# the channel a random delay after a visit holds its state, once the head has
# passed the dump block. A visit takes about a core cycle per block, so the
# delay reaches past the end of the longest visit that THRESHOLD allows. The
# position can pass the dump block by a visit of up to 64 blocks.
INSIDE_LEAD = 4
INSIDE_DELAY = 16
INSIDE_REACH = 2 * HEAD_SLACK + 8
STATE_INFLIGHT = 2
POLL_GAP = 32

# loop-assist lives and their mode bits besides HW
LOOP_SHARE = 0.35
LOOP_MODES = (loop.MODE_CARR3, loop.MODE_DLL2, loop.MODE_PLL4Q, loop.MODE_FLL2Q,
              loop.MODE_DLLPOW, loop.MODE_AID)

# An acquisition search runs to DONE in this share of the searches. DONE is
# polled a few blocks after the capture's last block.
DONE_SHARE = 0.5
DONE_AFTER = 8

# Record reads stop the testbench's collector for their own reads. Two dumps
# of one stream in that time would hide the first from it, so a step reads
# two records at most.
RECORD_READS = 2
RECORD_BLOCKS = 40

# ENABLE refusals that the probe provokes: cause and the row change
REFUSALS = (
    (2, {"cfg": {"code_len": 63}}),
    (3, {"cfg": {"el_spacing": 0}}),
    (4, {"cfg": {"track_len": 0}}),
    (9, {"cfg": {"sec_en": 1}, "sec": {"sec_len": 0}}),
)


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------

@dataclass
class Life:
    """One stretch of a channel from an ENABLE to its DISABLE."""
    channel: int
    number: int
    setup: ChannelSetup
    enable_at: int
    stoppable: bool
    stop_at: int = None
    commits: list = field(default_factory=list)
    rows: tlm.Channel = None
    records: list = field(default_factory=list)
    final: dict = None
    applied: list = field(default_factory=list)
    cancelled: list = field(default_factory=list)
    cut: int = None
    # records that the stop may or may not let through, and the PICK that tells
    optional: list = field(default_factory=list)
    pick: str = None

    @property
    def start(self):
        return self.setup.start_block

    @property
    def hardware(self):
        return bool(self.setup.loop.get("coef_mode", 0) & loop.MODE_HW)

    def delivered(self):
        """Records that the host gets, up to the stop of the life."""
        cut = self.cut
        if cut is None and self.stop_at is not None:
            cut = max(self.stop_at - HEAD_BEHIND - (HALT_LAG - 1), self.start)
        return [record for record in self.records if cut is None or record.blk < cut]


@dataclass
class Step:
    kind: str
    at: int
    life: Life = None
    detail: dict = field(default_factory=dict)


class Planner:
    def __init__(self, seed, build, steps):
        self.seed = seed
        self.rng = random.Random(seed)
        self.build = build
        self.steps_wanted = steps
        self.steps = []
        self.lives = []
        self.current = {}
        self.free_from = {}
        self.arms = []
        self.search_open = None
        self.search_done = None
        rng = self.rng

        self.formats = (rng.randrange(3), rng.randrange(3))
        self.threshold = rng.randint(1, 64)
        self.satellites = {}
        for band in range(build.bands):
            self.satellites[band] = [
                Satellite(signal.custom_lfsr(cases.M7, band, 10.23e6),
                          doppler_hz=rng.uniform(-4000.0, 4000.0),
                          code_phase=rng.uniform(0.0, 127.0), cn0_dbhz=rng.uniform(50.0, 58.0),
                          carrier_phase=rng.random())
                for _ in range(2)]
        low, high = (3, 10) if build.bands > 1 else (2, 8)
        self.channels = sorted(rng.sample(range(build.channels), rng.randint(low, high)))

    # -------------------------------------------------------------------------
    # Channel lives
    # -------------------------------------------------------------------------
    def new_setup(self, channel, start, stoppable):
        rng = self.rng
        band = rng.randrange(self.build.bands)
        sat = rng.choice(self.satellites[band])
        el = rng.randint(1, 16)
        track_len = rng.randint(10, 13) if stoppable else rng.randint(1, 4)
        data_en = self.build.has_data and rng.random() < 0.5
        # a channel that may be disabled dumps both streams together, so that
        # the gaps between its dumps fit the lag of a stop
        data_len = track_len if stoppable else rng.randint(1, 4)
        accumulators = {}
        if rng.random() < 0.3:
            accumulators = {f"{arm}_{part}": rng.randrange(1 << 24) for arm in self.build.arms
                            for part in "iq"}
        setup = ChannelSetup(channel, sat, code=cases.M7, track_len=track_len, data_en=data_en,
                             data_len=data_len, el_spacing=el,
                             vv_spacing=rng.randint(el, 16), start_block=start,
                             code_offset=rng.uniform(-0.3, 0.3), accumulators=accumulators)
        if rng.random() < LOOP_SHARE:
            setup.loop = self.loop_row(setup, loop.MODE_HW)
        return setup

    def loop_row(self, setup, mode):
        """Loop row of random bandwidths and mode bits, seeded from the rate words."""
        rng = self.rng
        for bit in LOOP_MODES:
            if rng.random() < 0.5:
                mode |= bit
        band = setup.satellite.signal.band
        return cases_loop.loop_row(setup, self.intermediate[band], mode,
                                   pll_bw=rng.uniform(5.0, 40.0),
                                   pll_order=3 if mode & loop.MODE_CARR3 else 2,
                                   fll_bw=rng.choice((0.0, rng.uniform(1.0, 20.0))),
                                   dll_bw=rng.uniform(0.5, 5.0),
                                   dll_order=2 if mode & loop.MODE_DLL2 else 1)

    def open_life(self, channel, enable_at, start, stoppable):
        life = Life(channel, sum(other.channel == channel for other in self.lives),
                    self.new_setup(channel, start, stoppable), enable_at, stoppable)
        life.seqs = (self.rng.randrange(1 << 16), self.rng.randrange(1 << 16))
        life.rate_refusal = self.rng.random() < 0.5
        self.lives.append(life)
        self.current[channel] = life
        return life

    def model(self, life, levels, ram, end):
        intermediate = self.intermediate[life.setup.satellite.signal.band]
        rows = program.initial_channel(life.setup, self.build, intermediate, ram)
        rows.dyn["track_seq"], rows.dyn["data_seq"] = life.seqs
        rows.commits = [copy.deepcopy(commit) for commit in life.commits]
        life.rows = copy.deepcopy(rows)
        records, final = tlm.run_channels(self.build, [rows], levels, ram, end,
                                          if_words=self.if_words)
        life.records = sorted(records, key=lambda record: (record.stream, record.blk))
        life.final = final[life.channel]
        life.applied = []
        for commit in life.commits:
            dumps = [record.blk for record in life.records
                     if record.stream == "T" and tlm.at_or_after(record.blk, commit.target)
                     and record.blk not in life.applied]
            life.applied.append(dumps[0] if dumps else None)

    def state_at(self, life, block):
        """Rows of the life with every block before `block` processed."""
        rows = copy.deepcopy(life.rows)
        rows.commits = [copy.deepcopy(commit) for commit in life.commits]
        if not tlm.at_or_after(block, life.start):
            return {"dyn": rows.dyn, "rate": rows.rate, "loop": tlm.full_loop(rows.loop)}
        _, final = tlm.run_channels(self.build, [rows], self.levels, self.ram, block,
                                    if_words=self.if_words)
        return final[life.channel]

    def catch_up_clear(self, life, at):
        """At most one dump of each stream before the channel reaches the head."""
        end = at + HEAD_SLACK + 2 * 64
        for stream in "TD":
            if sum(record.stream == stream and record.blk < end for record in life.records) > 1:
                return False
        return True

    def clear_of_records(self, life, low, high):
        return not any(low <= record.blk < high for record in life.records)

    def commit_settled(self, life, at):
        """Every accepted commit of the life has applied at least SETTLED blocks before."""
        for applied in life.applied:
            if applied is None or applied + SETTLED > at:
                return False
        return True

    def rate_now(self, life, at=None):
        """Rate row with every commit of the life applied.

        The loop assist writes the rate row of a hardware-loop life at every
        dump, so its row is taken from the model at block `at`.
        """
        if self.loop_life(life) and at is not None:
            return dict(self.state_at(life, at)["rate"])
        rate = dict(life.rows.rate)
        for commit in life.commits:
            tlm.apply_shadow(commit, rate, {"prim_cnt": 0}, {})
        return rate

    def loop_life(self, life):
        return tlm.hardware_loop(life.rows)

    def rate_known(self, life, at):
        """Rate row of the bank, or None while an apply may be landing."""
        if self.loop_life(life):
            low = at - HEAD_BEHIND - (HALT_LAG - 1)
            high = at + HEAD_SLACK + 2
            if not self.clear_of_records(life, low, high):
                return None
            return self.rate_now(life, high)
        rate = dict(life.rows.rate)
        for commit, applied in zip(life.commits, life.applied):
            if applied is None or applied > at + HEAD_SLACK + 2:
                continue
            if applied + SETTLED > at:
                return None
            tlm.apply_shadow(commit, rate, {"prim_cnt": 0}, {})
        return rate

    # -------------------------------------------------------------------------
    # Plan of steps
    # -------------------------------------------------------------------------
    def plan(self):
        rng = self.rng
        self.intermediate = Scenario(samples=8).intermediate_hz
        self.if_words = {band: cases_loop.if_word(self.intermediate[band])
                         for band in range(self.build.bands)}
        # The model is run for every life against a file long enough for any
        # plan and again at the final length, which only drops records past it.
        horizon = 2000 + self.steps_wanted * (HEAD_SLACK + 200 + SETTLED + GAP_MAX)
        sats = [sat for band in sorted(self.satellites) for sat in self.satellites[band]]
        self.scenario = Scenario(samples=8 * horizon, satellites=sats, seed=self.seed % 65536)
        self.encoded, levels = cases.file_levels(self, signal.generate(self.scenario))
        ram = {}
        self.levels, self.ram = levels, ram

        # the first channel runs from playback to the end, so that every
        # case has records to check
        for number, channel in enumerate(self.channels):
            if number == 0 or rng.random() < 0.75:
                start = 0 if rng.random() < 0.5 else rng.randint(1, 300)
                life = self.open_life(channel, 0, start, number > 0 and rng.random() < 0.4)
                self.model(life, levels, ram, horizon)

        at = GAP_MIN
        kinds = ["enable", "enable", "disable", "disable", "near", "near", "commit", "commit",
                 "rate", "status", "status", "arm", "search", "refused", "records", "records"]
        attempts = 0
        while len(self.steps) < self.steps_wanted and attempts < 400:
            attempts += 1
            kind = rng.choice(kinds)
            if self.search_open is not None:
                if self.search_done is not None and at >= self.search_done:
                    kind = "acq_done"
                elif self.search_done is None and at > self.search_open.start_blk + 4000:
                    kind = "search"
            step = getattr(self, "plan_" + kind)(at, levels, ram, horizon)
            if step is None:
                continue
            self.steps.append(step)
            at = step.detail.get("busy_until", step.at) + rng.randint(GAP_MIN, GAP_MAX)
        if self.search_open is not None and self.search_done is not None:
            step = self.plan_acq_done(max(at, self.search_done), levels, ram, horizon)
            self.steps.append(step)
            at = step.at + GAP_MIN
        elif self.search_open is not None:
            self.steps.append(Step("abort", at, detail={"search": self.search_open}))
            at += GAP_MIN
        free = max([at] + [step.detail.get("busy_until", 0) + GAP_MIN for step in self.steps])
        step = self.plan_inside(free)
        if step is not None:
            self.steps.append(step)
            at = step.detail["busy_until"] + GAP_MIN
        self.blocks = max([at] + [life.start for life in self.lives]) + 200
        self.scenario.samples = 8 * self.blocks
        levels = levels[:, : 8 * self.blocks]
        self.levels = levels
        self.encoded = [codes[: 8 * self.blocks] for codes in self.encoded]
        for life in self.lives:
            self.model(life, levels, ram, self.blocks)
        for arm_step in self.arms:
            self.measure(arm_step)

    def running(self, at):
        return [life for life in self.current.values() if life.stop_at is None]

    def plan_enable(self, at, levels, ram, horizon):
        free = [channel for channel in self.channels
                if channel not in self.current and self.free_from.get(channel, 0) <= at]
        if not free:
            return None
        channel = self.rng.choice(free)
        rng = self.rng
        behind = rng.random() < 0.5 and at > 400
        if behind:
            start = at - rng.randint(16, 300)
        else:
            start = at + HEAD_SLACK + rng.randint(16, 1200)
        life = self.open_life(channel, at, start, rng.random() < 0.5)
        self.model(life, levels, ram, horizon)
        if behind and not self.catch_up_clear(life, at):
            # two dumps of one stream while the channel catches up from the
            # ring would flip the record before the host has read the first
            life.setup.start_block = at + HEAD_SLACK + rng.randint(16, 1200)
            self.model(life, levels, ram, horizon)
        refusal = rng.choice(REFUSALS + (None, None))
        return Step("enable", at, life, {"refusal": refusal})

    def plan_disable(self, at, levels, ram, horizon):
        low = at - HEAD_BEHIND - (HALT_LAG - 1)
        high = at + HEAD_SLACK + 2
        candidates = []
        for life in self.running(at):
            if life.enable_at >= at:
                continue
            if self.clear_of_records(life, low, high):
                candidates.append(life)
        if not candidates:
            return None
        life = self.rng.choice(candidates)
        life.stop_at = at
        del self.current[life.channel]
        self.free_from[life.channel] = at + GAP_MIN
        pending = [commit for commit, applied in zip(life.commits, life.applied)
                   if applied is None or applied >= high]
        # a commit cancelled by the stop leaves the model
        for commit in pending:
            index = life.commits.index(commit)
            del life.commits[index]
            del life.applied[index]
            life.cancelled.append(commit)
        # a commit just before the stop, which the stop must cancel
        late = None
        if not pending and self.commit_settled(life, at) and self.rng.random() < 0.5:
            late = self.new_commit(life, at, high + self.rng.randint(8, 400))
            life.cancelled.append(late)
        after = self.state_at(life, high)
        return Step("disable", at, life, {"low": low, "high": high, "commit": late,
                                          "cancelled": len(pending) + (late is not None),
                                          "rows": [after]})

    def plan_near(self, at, levels, ram, horizon):
        """A DISABLE a few blocks before or after one of the life's dumps."""
        rng = self.rng
        offset = rng.randint(*rng.choice((NEAR_BEFORE, NEAR_AFTER)))
        candidates = []
        for life in self.running(at):
            if life.enable_at >= at:
                continue
            for record in life.records:
                if record.stream != "T" or not at + 8 <= record.blk + offset <= at + 2 * GAP_MAX:
                    continue
                dump = record.blk
                stop = dump + offset
                low = stop - HEAD_BEHIND - (HALT_LAG - 1)
                if offset <= 0:
                    high = dump
                else:
                    high = stop + HEAD_SLACK + WRITE_BACK_BLOCKS
                others = [other for other in life.records if other.blk != dump]
                if any(low <= other.blk <= high + 2 for other in others):
                    continue
                if not self.commit_settled(life, stop):
                    continue
                candidates.append((life, record, stop, low, high))
                break
        if not candidates:
            return None
        life, record, stop, low, high = rng.choice(candidates)
        dump = record.blk
        life.stop_at = stop
        life.cut = dump if offset <= 0 else dump + 1
        del self.current[life.channel]
        self.free_from[life.channel] = high + GAP_MIN
        # the loop request of the dump may be dropped by the stop
        rows = [self.state_at(life, dump)]
        if offset > 0 and self.loop_life(life):
            rows.append(self.state_at(life, dump + 1))
        return Step("near", stop, life, {"offset": offset, "record": record, "low": low,
                                         "high": high, "rows": rows, "busy_until": high})

    def plan_inside(self, at):
        """A DISABLE in the visit that holds one of the life's dumps.

        The stop lets the dump's records through when the dump block was issued
        before it, and not otherwise. The script tells the two apart by the
        sequence number of the dynamic row and checks the model's state for
        the one it finds.
        """
        rng = random.Random(f"inside {self.seed}")
        candidates = []
        for life in self.running(at):
            if life.enable_at >= at:
                continue
            for record in life.records:
                if record.stream != "T" or record.blk < at + HEAD_SLACK + INSIDE_LEAD + 8:
                    continue
                dump = record.blk
                low = dump + 1 - HEAD_BEHIND - (HALT_LAG - 1)
                high = dump + 1 + INSIDE_REACH
                others = [other for other in life.records if other.blk != dump]
                if any(low <= other.blk <= high + 2 for other in others):
                    continue
                if not self.commit_settled(life, dump + 1):
                    continue
                candidates.append((life, record, low, high))
                break
        if not candidates:
            return None
        life, record, low, high = rng.choice(candidates)
        dump = record.blk
        life.stop_at = dump + 1
        life.cut = dump
        life.optional = [other for other in life.records if other.blk == dump]
        life.pick = f"inside{life.channel}"
        del self.current[life.channel]
        # Without the dump the rows are those before it. With it, a loop
        # request posted before the stop may still write them.
        before = self.state_at(life, dump)
        after = [before]
        if self.loop_life(life):
            after.append(self.state_at(life, dump + 1))
        delay = rng.randint(0, 2 * self.threshold + INSIDE_DELAY)
        return Step("inside", dump + 1, life, {"record": record, "low": low, "high": high,
                                               "before": before, "after": after,
                                               "delay": delay, "busy_until": high})

    def plan_commit(self, at, levels, ram, horizon):
        candidates = [life for life in self.running(at)
                      if life.enable_at < at and self.commit_settled(life, at)]
        if not candidates:
            return None
        rng = self.rng
        life = rng.choice(candidates)
        commit = self.new_commit(life, at, at + HEAD_SLACK + rng.randint(8, 700))
        life.commits.append(commit)
        self.model(life, levels, ram, horizon)
        refused = rng.choice(("behind", "zero", None))
        return Step("commit", at, life, {"commit": commit, "refused": refused})

    def new_commit(self, life, at, target):
        """A commit of random groups, issued at block at."""
        rng = self.rng
        groups = [tlm.GRP_CARR_FREQ, tlm.GRP_CODE_RATE, tlm.GRP_EPOCH_ADJ, tlm.GRP_LOOP]
        if self.build.bands > 1:
            groups.append(tlm.GRP_BAND)
        mask = 0
        while mask == 0:
            mask = sum(group for group in groups if rng.random() < 0.4)
        rate = self.rate_now(life)
        shadow = {"carr_freq": (rate["carr_freq"] + rng.randint(-40000, 40000)) % (1 << 32),
                  "code_rate": rate["code_rate"] + rng.randint(-3000, 3000),
                  "band": rate["band"], "epoch_adj": rng.randrange(1 << 16)}
        if mask & tlm.GRP_BAND:
            band = 1 - rate["band"]
            sat = rng.choice(self.satellites[band])
            moved = dataclasses.replace(life.setup, satellite=sat)
            carr_freq, _ = program.rate_words(moved, self.intermediate[band])
            shadow.update(band=band, carr_freq=carr_freq)
            mask |= tlm.GRP_CARR_FREQ
        for name in tlm.LOOP_FIELDS:
            _, width = regs.LAYOUTS["SHADOW"][1][name]
            shadow[name] = rng.randrange(1 << width)
        if life.hardware:
            # new bandwidths and orders, or the software loop
            mode = loop.MODE_HW if rng.random() < 0.75 else 0
            coefficients = self.loop_row(life.setup, mode)
            shadow.update({name: coefficients[name] for name in tlm.LOOP_FIELDS})
        else:
            # random gains with HW set would steer the test code off its signal
            shadow["coef_mode"] &= ~loop.MODE_HW
        commit = tlm.Commit(target, mask, shadow)
        commit.issued_at = at
        return commit

    def plan_rate(self, at, levels, ram, horizon):
        candidates = [life for life in self.running(at) if life.enable_at < at]
        if not candidates:
            return None
        life = self.rng.choice(candidates)
        return Step("rate", at, life, {"word": self.rng.randrange(1 << 32),
                                       "rate": self.rate_known(life, at)})

    def visible(self, channel, stream, low, high):
        """The record of a stream that the host reads from low to high, or None."""
        records = [record for life in self.lives if life.channel == channel
                   for record in life.delivered() if record.stream == stream]
        if any(low <= record.blk <= high for record in records):
            return None
        earlier = [record for record in records if record.blk < low]
        return max(earlier, key=lambda record: record.blk) if earlier else None

    def plan_records(self, at, levels, ram, horizon):
        """Host reads of result and measurement records while the run goes on."""
        low = at - HEAD_BEHIND - (HALT_LAG - 1)
        high = at + HEAD_SLACK + RECORD_BLOCKS
        streams = "TD" if self.build.has_data else "T"
        readable = []
        for channel in self.channels:
            for stream in streams:
                record = self.visible(channel, stream, low, high)
                if record is not None:
                    readable.append(record)
        done = [step for step in self.arms[-1:] if step.detail["busy_until"] <= at]
        if not readable and not done:
            return None
        picked = self.rng.sample(readable, min(len(readable), RECORD_READS))
        return Step("records", at, detail={"records": sorted(picked, key=lambda r: (r.channel,
                                                                                      r.stream)),
                                           "arm": done[-1] if done else None})

    def plan_status(self, at, levels, ram, horizon):
        channel = self.rng.choice(self.channels)
        return Step("status", at, self.current.get(channel), {"channel": channel})

    def plan_refused(self, at, levels, ram, horizon):
        """Commands that the state of a channel must refuse."""
        channel = self.rng.choice(self.channels)
        return Step("refused", at, self.current.get(channel), {"channel": channel})

    def plan_arm(self, at, levels, ram, horizon):
        if len(self.arms) >= 2:
            return None
        rng = self.rng
        block = at + HEAD_SLACK + rng.randint(16, 200)
        sample = rng.randrange(8)
        armed = [life for life in self.running(at) if life.enable_at < at]
        step = Step("arm", at, detail={"block": block, "sample": sample, "armed": armed,
                                       "busy_until": block + SETTLED})
        self.arms.append(step)
        return step

    def plan_search(self, at, levels, ram, horizon):
        if self.search_open is not None:
            if self.search_done is not None:
                return None
            step = Step("abort", at, detail={"search": self.search_open})
            self.search_open = None
            return step
        rng = self.rng
        band = rng.randrange(self.build.bands)
        config = acq.AcqConfig(code=acq.code_config(cases.M7), code_rate=0x0E8B_A2E8,
                               hyp_start=rng.randrange(64), hyp_step=rng.randint(1, 8),
                               hyp_count=16, dopp_start=rng.randrange(1 << 32),
                               dopp_step=rng.randrange(1 << 20), dopp_count=rng.randint(1, 3),
                               coh_len=rng.randint(32, 200), noncoh=1, window_code=4,
                               window_bins=1, period=559, capture=1 << band, band=band,
                               start_blk=at + HEAD_SLACK + rng.randint(16, 1500))
        self.search_open = config
        self.search_at = at
        if rng.random() < DONE_SHARE:
            # an early capture overlaps more of the plan
            config.start_blk = at + HEAD_SLACK + rng.randint(16, 300)
            self.search_done = config.start_blk + acq.SNAPSHOT_BLOCKS + DONE_AFTER
        return Step("search", at, detail={"config": config})

    def plan_acq_done(self, at, levels, ram, horizon):
        """DONE of the open search, its results, then a search of the held snapshot."""
        rng = self.rng
        config = self.search_open
        self.search_open = self.search_done = None
        started = self.search_at
        first = 8 * config.start_blk
        snapshot = self.levels[config.band][first: first + acq.SNAPSHOT_SAMPLES]
        searches = [(config, acq.search(config, snapshot, self.ram))]
        if rng.random() < 0.5:
            step = rng.randint(1, 64)
            count = rng.randint(1, min(40, (config.period - 1) // step + 1))
            again = dataclasses.replace(
                config, capture=0, hyp_start=rng.randrange(500), hyp_step=step, hyp_count=count,
                dopp_start=rng.randrange(1 << 32), dopp_step=rng.randrange(1 << 24),
                dopp_count=rng.randint(1, 4), coh_len=rng.randint(32, 120),
                noncoh=rng.randint(1, 4), window_code=rng.randint(0, 40),
                window_bins=rng.randint(0, 2))
            held = [band == config.band for band in range(2)]
            refusals = acq.start_refusals(again, self.build, at, held)
            if refusals:
                raise AssertionError(f"seed {self.seed}: search of the held snapshot refused: "
                                     f"{refusals}")
            searches.append((again, acq.search(again, snapshot, self.ram)))
        # every search may take its passes, setups and LFSR fill, at no less
        # than 16 core cycles a block
        cycles = sum(config.passes * (max(config.noncoh * config.coh_len,
                                          -(-15 * config.hyp_step // 8)) + acq.PASS_SETUP_MAX)
                     + config.code["code_len"] for config, _ in searches)
        return Step("acq_done", at, detail={"searches": searches, "started": started,
                                            "busy_until": at + DONE_AFTER + -(-cycles // 16)})

    def measure(self, step):
        detail = step.detail
        arm = meas.Arm(detail["block"], detail["sample"], self.arms.index(step) + 1,
                       armed=sorted(life.channel for life in detail["armed"]))
        for life in detail["armed"]:
            row = copy.deepcopy(life.rows)
            row.commits = [copy.deepcopy(commit) for commit in life.commits]
            if meas.start_missed(row.dyn["blk_pos"], arm.block):
                arm.records[life.channel] = meas.MeasRecord(life.channel, arm.gen, arm.block,
                                                            arm.sample, reason=meas.REASON_START)
                continue
            latcher = meas.Latcher(self.build, row, self.levels, self.ram)
            if tlm.hardware_loop(row):
                latcher.runner.if_words = dict(self.if_words)
            arm.records[life.channel] = latcher.latch(arm)
        detail["model"] = arm


# -----------------------------------------------------------------------------
# Host script
# -----------------------------------------------------------------------------

class Writer:
    def __init__(self, plan):
        self.plan = plan
        self.build = plan.build
        self.script = program.Script()
        self.checks = 0
        self.timeout = plan.blocks * 8 * cases.CYCLES_PER_SAMPLE + CYCLE_TIMEOUT

    def page(self, channel, name):
        return regs.page(channel, name)

    def wait(self, at):
        if at > 0:
            self.script.command("WAIT_BLOCK", at)

    def head_check(self, at):
        self.script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{max(at - HEAD_BEHIND, 0):08x}",
                            f"{at + HEAD_SLACK:08x}")

    def status_expect(self, life, channel, at):
        """Mask and the allowed values of STATUS at block at."""
        if life is None or life.enable_at > at:
            return STATUS_FLAGS & ~cases.STATUS_CAUSE | 0x3, [0]
        mask = cases.STATUS_STOPPING | cases.STATUS_CAUSE | 0x3
        value = 0
        states = list(STATE_ANY)
        if life.start >= at + HEAD_SLACK + 2:
            mask |= cases.STATUS_WAITING
            value |= cases.STATUS_WAITING
            states = [cases.STATE_IDLE]
        elif life.start + 8 <= at - HEAD_BEHIND:
            mask |= cases.STATUS_WAITING
        pending = None
        issued = list(zip(life.commits, life.applied)) + [(commit, None) for commit in life.cancelled]
        for commit, applied in issued:
            if commit.issued_at >= at:
                continue
            if applied is None or applied >= at + HEAD_SLACK + 2:
                pending = True
            elif applied + SETTLED <= at:
                pending = False if pending is None else pending
            else:
                pending = "unknown"
        if pending is None:
            pending = False
        if pending != "unknown":
            mask |= cases.STATUS_COMMIT
            if pending:
                value |= cases.STATUS_COMMIT
        return mask, [value | state for state in states]

    def read_status(self, life, channel, at):
        mask, values = self.status_expect(life, channel, at)
        address = self.page(channel, "STATUS")
        if len(values) == 1:
            self.script.read(address, values[0], mask)
        else:
            self.script.command("RANY", f"{address:05x}", f"{mask:08x}",
                                *[f"{value:08x}" for value in values])
        self.checks += 1

    def rows(self, rows):
        cases_head.write_rows(self.script, rows, self.build.arms)

    # -------------------------------------------------------------------------
    # Steps
    # -------------------------------------------------------------------------
    def text(self):
        plan, script = self.plan, self.script
        build = self.build
        script.comment(f"probe seed {plan.seed}, build {build.name}, {len(plan.steps)} steps")
        self.early_run()
        script.read(regs.ID, regs.ID_VALUE)
        script.write(regs.IRQ_MASK, regs.IRQ_RESULT | regs.IRQ_ERROR | IRQ_MEAS)
        script.write(regs.THRESHOLD, 0, error=True)
        script.write(regs.THRESHOLD, 65, error=True)
        script.write(regs.THRESHOLD, plan.threshold)
        script.read(regs.THRESHOLD, plan.threshold, 0x7F)
        self.checks += 2
        script.comment("intermediate frequency words for aiding")
        for band, name in enumerate(("IF_L1", "IF_L5")[: build.bands]):
            script.write(regs.VALUES[name], plan.if_words[band])
            script.read(regs.VALUES[name], plan.if_words[band])
            self.checks += 1

        for life in plan.lives:
            if life.enable_at == 0:
                self.enable(life, 0, None)
        script.comment("play the samples")
        # The runner polls CAPTURE_READY with the bus master's task before a W
        # of RUN, and a poll that times out fails the run.
        script.command("PLAY")
        script.write(regs.CTRL, cases.ctrl_word(plan, True))
        for step in plan.steps:
            getattr(self, "step_" + step.kind)(step)
        self.drain()
        script.command("END")
        return script.text()

    def early_run(self):
        """RUN refused while CAPTURE_READY is clear, after the power-on reset.

        The testbench holds the ADC domain in its power-on reset until well
        after these accesses (8 adc_clk rises at the probe's clock ratio), so
        CAPTURE_READY is still clear. The read of ADC_STATUS after the write
        shows that it was clear in the write's last wait state, because only
        a reset clears it again.
        """
        plan, script = self.plan, self.script
        word = cases.ctrl_word(plan, False)
        other = 1 | ((plan.formats[0] + 1) % 3) << 1 | ((plan.formats[1] + 1) % 3) << 3
        script.comment("RUN before CAPTURE_READY, refused with its format fields")
        script.write(regs.CTRL, word)
        script.write(regs.CTRL, other, error=True)
        script.read(regs.ADC_STATUS, 0, regs.CAPTURE_READY)
        script.read(regs.CTRL, word if self.build.bands > 1 else word & 0x7, 0x1F)
        script.read(regs.HEAD_L1, 0)
        self.checks += 3

    def enable(self, life, at, refusal):
        script = self.script
        rows = copy.deepcopy(life.rows)
        channel = life.channel
        script.comment(f"channel {channel} life {life.number}: start {life.start}, "
                       f"band {rows.rate['band']}, enable at {at}")
        if refusal is None:
            self.rows(rows)
        else:
            # the rows with one check failing, then the failing rows put right
            cause, changes = refusal
            bad = copy.deepcopy(rows)
            for row, change in changes.items():
                getattr(bad, row).update(change)
            self.rows(bad)
            self.wait(at)
            script.write(self.page(channel, "CMD"), regs.CMD_ENABLE)
            script.read(self.page(channel, "STATUS"), cause << CAUSE_SHIFT,
                        cases.STATUS_CAUSE | STATUS_FLAGS | 0x3)
            self.checks += 1
            for row in changes:
                script.write_row(channel, row.upper(), getattr(rows, row))
        if at > 0 and life.rate_refusal:
            # a rate word above the limit is refused at the row write
            lsb, _ = regs.LAYOUTS["RATE"][1]["code_rate"]
            script.write(self.page(channel, "RATE") + 4 * (lsb // 32), 0x4000_0001, error=True)
            if self.build.bands < 2:
                script.write(self.page(channel, "RATE") + 8, 1, error=True)
            script.read_row(channel, "RATE", rows.rate, ["carr_freq", "code_rate", "band"])
            self.checks += 1
        self.wait(at)
        script.write(self.page(channel, "CMD"), regs.CMD_ENABLE)
        if at > 0:
            self.head_check(at)
        self.read_status(life, channel, at + 1)
        script.write(self.page(channel, "CMD"), regs.CMD_ENABLE, error=True)
        script.write(self.page(channel, "CFG"), 0, error=True)
        self.checks += 2

    def step_enable(self, step):
        self.enable(step.life, step.at, step.detail["refusal"])

    def step_disable(self, step):
        script, life, at = self.script, step.life, step.at
        channel = life.channel
        detail = step.detail
        script.comment(f"channel {channel} life {life.number} disabled at {at}, "
                       f"{detail['cancelled']} commit cancelled")
        status = self.page(channel, "STATUS")
        late = detail["commit"]
        self.wait(at)
        if late is not None:
            script.write_row(channel, "SHADOW", cases_head.shadow_row(late.target, late.shadow))
            script.write(self.page(channel, "COMMIT"), late.mask)
            script.read(status, cases.STATUS_COMMIT, cases.STATUS_COMMIT)
            self.checks += 1
        script.write(self.page(channel, "CMD"), regs.CMD_DISABLE)
        self.head_check(at)
        script.command("RANY", f"{status:05x}", "00000007", "00000000", "00000005", "00000006",
                       "00000007")
        script.poll(status, cases.STATE_INACTIVE, cases.STATUS_STATE | cases.STATUS_STOPPING,
                    CYCLE_TIMEOUT)
        script.read(status, 0, STATUS_FLAGS)
        low = max(detail["low"], life.start)
        position = self.page(channel, "DYN")
        script.command("RANGE", f"{position:05x}", f"{low:08x}",
                       f"{max(detail['high'], life.start):08x}")
        script.write(self.page(channel, "CMD"), regs.CMD_DISABLE)
        script.write(self.page(channel, "COMMIT"), tlm.GRP_CARR_FREQ, error=True)
        active = regs.ACTIVE_LO if channel < 32 else ACTIVE_HI
        script.read(active, 0, 1 << (channel % 32))
        self.stopped_rows(channel, detail["rows"][0])
        self.checks += 7

    def stopped_rows(self, channel, state):
        """Rate and loop rows after a stop, against one model state."""
        rows = (("RATE", ["carr_freq", "code_rate", "band"]), ("LOOP", list(LOOP_NAMES)))
        for row, names in rows:
            self.script.read_row(channel, row, state[row.lower()], names)
            self.checks += 1

    def step_near(self, step):
        script, life, at = self.script, step.life, step.at
        channel = life.channel
        detail = step.detail
        record = detail["record"]
        offset = detail["offset"]
        status = self.page(channel, "STATUS")
        script.comment(f"channel {channel} life {life.number} disabled at {at}, "
                       f"{offset:+d} blocks from its dump at {record.blk}")
        self.wait(at)
        position = self.page(channel, "DYN")
        if offset > 0:
            # the dump's write-back has landed once the row holds the next
            # sequence number, of which the first word has enough bits
            word, value, mask = field_words("DYN", "track_seq", record.seq + 1)[0]
            script.poll(position + 4 * word, value, mask, CYCLE_TIMEOUT)
            self.checks += 1
        script.write(self.page(channel, "CMD"), regs.CMD_DISABLE)
        if offset <= 0:
            script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{max(at - HEAD_BEHIND, 0):08x}",
                           f"{record.blk:08x}")
        else:
            script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{max(at - HEAD_BEHIND, 0):08x}",
                           f"{detail['high']:08x}")
        script.command("RANY", f"{status:05x}", "00000007", "00000000", "00000005", "00000006",
                       "00000007")
        script.poll(status, cases.STATE_INACTIVE, cases.STATUS_STATE | cases.STATUS_STOPPING,
                    CYCLE_TIMEOUT)
        script.read(status, 0, STATUS_FLAGS)
        low = max(detail["low"], life.start)
        if offset <= 0:
            script.command("RANGE", f"{position:05x}", f"{low:08x}", f"{record.blk:08x}")
        else:
            script.command("RANGE", f"{position:05x}", f"{record.blk + 1:08x}",
                           f"{detail['high']:08x}")
        # the stop ends the life's records at the dump or just after it
        seq = record.seq if offset <= 0 else record.seq + 1
        for word, value, mask in field_words("DYN", "track_seq", seq):
            script.read(position + 4 * word, value, mask)
        active = regs.ACTIVE_LO if channel < 32 else ACTIVE_HI
        script.read(active, 0, 1 << (channel % 32))
        self.stopped_rows_pick(channel, detail["rows"], f"near{channel}_{at}")
        self.checks += 8

    def on(self, name, choice, emit):
        """The lines of emit(), run only where the PICK of that name took choice."""
        script = self.script
        self.script = program.Script()
        emit()
        lines, self.script = self.script.lines, script
        # a nested PICK is marked not taken with its ON, so its own ON lines
        # need no second condition
        for line in lines:
            if line.startswith("#") or line.startswith("ON "):
                script.lines.append(line)
            else:
                script.command("ON", name, choice, line)

    def step_inside(self, step):
        script, life = self.script, step.life
        detail = step.detail
        record = detail["record"]
        dump = record.blk
        channel = life.channel
        name = life.pick
        status = self.page(channel, "STATUS")
        position = self.page(channel, "DYN")
        script.comment(f"channel {channel} life {life.number} disabled in the visit of its "
                       f"dump at {dump}")
        # The collector stops while the head is read back to back, so that
        # no read of the head is held up past a block.
        self.wait(dump - INSIDE_LEAD)
        script.command("COLLECT", 0)
        script.command("WAIT_HEAD", dump + 1, CYCLE_TIMEOUT)
        script.command("COLLECT", 1)
        script.command("POLL_GAP", 0)
        script.poll(status, STATE_INFLIGHT, STATE_INFLIGHT, CYCLE_TIMEOUT)
        if detail["delay"]:
            script.command("WAIT_CLK", detail["delay"])
        script.write(self.page(channel, "CMD"), regs.CMD_DISABLE)
        script.command("POLL_GAP", POLL_GAP)
        script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{dump + 1:08x}", f"{detail['high']:08x}")
        script.command("RANY", f"{status:05x}", "00000007", "00000000", "00000005", "00000006",
                       "00000007")
        script.poll(status, cases.STATE_INACTIVE, cases.STATUS_STATE | cases.STATUS_STOPPING,
                    CYCLE_TIMEOUT)
        script.read(status, 0, STATUS_FLAGS)
        active = regs.ACTIVE_LO if channel < 32 else ACTIVE_HI
        script.read(active, 0, 1 << (channel % 32))

        # outcome 0 stopped short of the dump block, outcome 1 took it
        word, _, mask = field_words("DYN", "track_seq", record.seq)[0]
        _, before, _ = field_words("DYN", "track_seq", record.seq)[0]
        _, after, _ = field_words("DYN", "track_seq", record.seq + 1)[0]
        script.command("PICK", name, f"{position + 4 * word:05x}", f"{mask:08x}",
                       f"{before:08x}", f"{after:08x}")
        low = max(detail["low"], life.start)
        for choice, seq, first, last in ((0, record.seq, low, dump),
                                         (1, record.seq + 1, dump + 1, detail["high"])):
            def dynamic(seq=seq, first=first, last=last):
                self.script.command("RANGE", f"{position:05x}", f"{first:08x}", f"{last:08x}")
                for word, value, mask in field_words("DYN", "track_seq", seq):
                    self.script.read(position + 4 * word, value, mask)
            self.on(name, choice, dynamic)
        self.on(name, 0, lambda: self.stopped_rows(channel, detail["before"]))
        self.on(name, 1, lambda: self.stopped_rows_pick(channel, detail["after"], name + "rows"))
        self.checks += 8

        # the visible records, the dump's or the ones before it
        script.command("COLLECT", 0)
        for stream in ("T", "D"):
            dumped = [other for other in life.optional if other.stream == stream]
            if not dumped:
                continue
            earlier = [other for other in expected_records(self.plan)
                       if other.channel == channel and other.stream == stream]
            self.on(name, 1, lambda: self.record_lines(dumped[0]))
            if earlier:
                self.on(name, 0, lambda: self.record_lines(earlier[-1]))
            else:
                script.comment(f"no {stream} record of channel {channel} before, so the "
                               f"half that it reads is not written")
            script.command("ON", name, 0, "KEEP", channel, stream, f"{dump:08x}", 0)
            script.command("ON", name, 1, "KEEP", channel, stream, f"{dump:08x}", 1)
            self.checks += 1
        script.command("COLLECT", 1)

    def record_lines(self, record):
        base = self.page(record.channel, "TRACK" if record.stream == "T" else "DATA")
        self.script.read(base, record.seq | (record.offset << 16), 0x7FFFF)
        self.script.read(base + 4, record.blk)
        for index, value in enumerate(record.values):
            self.script.read(base + 8 + 4 * index, tlm.signed24(value))

    def stopped_rows_pick(self, channel, states, name):
        """Rate and loop rows after a stop, checked whole against one model state."""
        rows = (("RATE", ["carr_freq", "code_rate", "band"]), ("LOOP", list(LOOP_NAMES)))
        images = []
        for state in states:
            image = []
            for row, names in rows:
                width = regs.row_width(row, 0)
                mask = regs.words(regs.field_mask(row, names), width)
                packed = regs.words(regs.pack(row, {n: state[row.lower()][n] for n in names}),
                                    width)
                base = regs.page(channel, row)
                image += [(base + 4 * index, word & word_mask, word_mask)
                          for index, (word, word_mask) in enumerate(zip(packed, mask))
                          if word_mask]
            if image not in images:
                images.append(image)
        if len(images) == 1:
            self.stopped_rows(channel, states[0])
            return
        split = next(index for index in range(len(images[0]))
                     if len({image[index][1] for image in images}) == len(images))
        address, _, mask = images[0][split]
        self.script.command("PICK", name, f"{address:05x}", f"{mask:08x}",
                            *[f"{image[split][1]:08x}" for image in images])
        for choice, image in enumerate(images):
            def reads(image=image):
                for address, value, mask in image:
                    self.script.read(address, value, mask)
            self.on(name, choice, reads)
        self.checks += 2

    def step_commit(self, step):
        script, life, at = self.script, step.life, step.at
        channel = life.channel
        commit = step.detail["commit"]
        status = self.page(channel, "STATUS")
        script.comment(f"channel {channel} commit at {at}: mask {commit.mask:02x}, "
                       f"target {commit.target}")
        refused = step.detail["refused"]

        # The shadow row is written after the wait, because the previous
        # commit of the life is settled only from block at on.
        self.wait(at)
        if refused == "behind":
            script.write_row(channel, "SHADOW", cases_head.shadow_row(max(at - 16, 0),
                                                                       commit.shadow))
        else:
            script.write_row(channel, "SHADOW", cases_head.shadow_row(commit.target,
                                                                       commit.shadow))
        if refused == "behind":
            script.write(self.page(channel, "COMMIT"), commit.mask, error=True)
            script.read(status, 0, cases.STATUS_COMMIT)
            script.write_row(channel, "SHADOW", cases_head.shadow_row(commit.target,
                                                                       commit.shadow))
            self.checks += 2
        elif refused == "zero":
            script.write(self.page(channel, "COMMIT"), 0, error=True)
            self.checks += 1
        script.write(self.page(channel, "COMMIT"), commit.mask)
        self.head_check(at)
        script.read(status, cases.STATUS_COMMIT, cases.STATUS_COMMIT | STATUS_FLAGS & ~cases.STATUS_WAITING)
        stored = cases_head.shadow_row(commit.target, commit.shadow)
        stored["commit_mask"] = commit.mask
        script.read_row(channel, "SHADOW", stored, list(stored))
        script.write(self.page(channel, "SHADOW"), 0, error=True)
        script.write(self.page(channel, "COMMIT"), commit.mask, error=True)
        self.checks += 4

    def step_rate(self, step):
        script, life, at = self.script, step.life, step.at
        channel = life.channel
        script.comment(f"channel {channel} rate row write refused at {at}")
        self.wait(at)
        script.write(self.page(channel, "RATE"), step.detail["word"], error=True)
        self.head_check(at)
        rate = step.detail["rate"]
        if rate is not None:
            script.read_row(channel, "RATE", rate, ["carr_freq", "code_rate", "band"])
            self.checks += 1
        self.checks += 1

    def step_status(self, step):
        channel = step.detail["channel"]
        self.script.comment(f"channel {channel} status at {step.at}")
        self.wait(step.at)
        self.read_status(step.life, channel, step.at)
        self.head_check(step.at)

    def step_refused(self, step):
        script, life, at = self.script, step.life, step.at
        channel = step.detail["channel"]
        script.comment(f"channel {channel} refused commands at {at}")
        self.wait(at)
        if life is None:
            script.write(self.page(channel, "COMMIT"), tlm.GRP_CARR_FREQ, error=True)
            script.write(self.page(channel, "CMD"), regs.CMD_DISABLE)
            script.read(self.page(channel, "STATUS"), 0, 0x3 | cases.STATUS_STOPPING)
        else:
            script.write(self.page(channel, "CMD"), regs.CMD_ENABLE, error=True)
            script.write(self.page(channel, "SEC"), 0, error=True)
            script.write(self.page(channel, "LOOP"), 0, error=True)
        script.write(self.page(channel, "CMD"), 3, error=True)
        self.head_check(at)
        self.read_status(life, channel, at)
        self.checks += 3

    def step_arm(self, step):
        script = self.script
        arm = step.detail["model"]
        script.comment(f"ARM at {step.at}: block {arm.block} sample {arm.sample}, "
                       f"{len(arm.armed)} channels")
        self.wait(step.at)
        script.write(cases_meas.MEAS_BLK, step.at + 2)
        script.write(cases_meas.MEAS_CMD, cases_meas.MEAS_ARM, error=True)
        cases_meas.arm_lines(script, arm)
        self.head_check(step.at)
        cases_meas.after_arm(script, self.plan, arm, self.build.channels)
        cases_meas.done_lines(script, arm, self.build.channels, self.timeout)
        self.checks += 4 + 2 * self.build.channels

    def acq(self, name):
        return acq.BASE + acq.OFFSET[name]

    def step_search(self, step):
        script = self.script
        config = step.detail["config"]
        script.comment(f"search started at {step.at}, capture from {config.start_blk}")
        for offset, value in config.registers():
            script.write(acq.BASE + offset, value)
        self.wait(step.at)
        script.write(self.acq("CMD"), acq.CMD_START)
        self.head_check(step.at)
        script.read(self.acq("STATUS"), acq.STATE_CAPTURING, ACQ_STATUS_STATE)
        script.write(self.acq("CMD"), acq.CMD_START, error=True)
        script.write(self.acq("HYP_COUNT"), config.hyp_count, error=True)
        self.checks += 4

    def step_records(self, step):
        script, at = self.script, step.at
        detail = step.detail
        arm = detail["arm"]
        script.comment(f"records read at {at}")
        self.wait(at)
        if detail["records"]:
            self.result_records(at, detail["records"])
        if arm is not None:
            model = arm.detail["model"]
            script.read(cases_meas.MEAS_STATUS, model.status())
            for index in range(self.build.channels):
                if index in model.records:
                    cases_meas.record_lines(script, model.records[index])
                else:
                    script.read(cases_meas.record_address(index), 0, 1)
            self.checks += 1 + self.build.channels

    def result_records(self, at, records):
        script = self.script
        # the testbench reads every record on irq_result, and a first word read
        # between its reads would move the latch of the half
        script.command("COLLECT", 0)
        for record in records:
            base = self.page(record.channel, "TRACK" if record.stream == "T" else "DATA")
            script.read(base, record.seq | (record.offset << 16))
            script.read(base + 4, record.blk)
            for index, value in enumerate(record.values):
                script.read(base + 8 + 4 * index, tlm.signed24(value))
            # a second pass from word 0 reads the same half
            script.read(base + 8, tlm.signed24(record.values[0]))
            script.read(base, record.seq | (record.offset << 16))
            self.checks += 1
        script.command("RANGE", f"{regs.HEAD_L1:05x}", f"{max(at - HEAD_BEHIND, 0):08x}",
                       f"{at + HEAD_SLACK + RECORD_BLOCKS:08x}")
        script.command("COLLECT", 1)

    def step_acq_done(self, step):
        script, at = self.script, step.at
        searches = step.detail["searches"]
        self.wait(at)
        self.head_check(at)
        for number, (config, result) in enumerate(searches):
            script.comment(f"search {number} at {at}: {config.hyp_count} hypotheses, "
                           f"{config.dopp_count} bins, capture {config.capture}")
            if number > 0:
                for offset, value in config.registers():
                    script.write(acq.BASE + offset, value)
                script.write(self.acq("CMD"), acq.CMD_START)
            bound = acq.cycles_bound(config)
            script.poll(self.acq("STATUS"), acq.STATE_DONE, ACQ_STATUS_STATE | ACQ_STATUS_CAUSE,
                        bound + CYCLE_TIMEOUT)
            for offset, value in result.registers():
                script.read(acq.BASE + offset, value)
            low = config.passes * config.noncoh * config.coh_len
            if config.capture:
                # 5,625 blocks of at least 16 core cycles each, from a START
                # that found the head at most HEAD_SLACK past its block
                started = step.detail["started"]
                blocks = config.start_blk + acq.SNAPSHOT_BLOCKS - (started - HEAD_BEHIND)
                low += 16 * (config.start_blk + acq.SNAPSHOT_BLOCKS - (started + HEAD_SLACK))
                bound += 8 * cases.CYCLES_PER_SAMPLE * blocks
            script.command("RANGE", f"{self.acq('CYCLES'):05x}", f"{low:08x}", f"{bound:08x}")
            script.read(regs.IRQ_STATUS, IRQ_ACQ, IRQ_ACQ)
            script.command("IRQ", "acq", 0)
            script.write(regs.IRQ_STATUS, IRQ_ACQ)
            script.read(regs.IRQ_STATUS, 0, IRQ_ACQ)
            script.write(self.acq("CMD"), acq.CMD_ABORT)
            script.read(self.acq("STATUS"), acq.STATE_DONE, ACQ_STATUS_STATE)
            self.checks += 5

    def step_abort(self, step):
        script = self.script
        config = step.detail["search"]
        script.comment(f"search aborted at {step.at}")
        self.wait(step.at)
        script.write(self.acq("CMD"), acq.CMD_ABORT)
        script.read(self.acq("STATUS"), acq.STATE_IDLE, ACQ_STATUS_STATE)
        script.read(regs.IRQ_STATUS, 0, IRQ_ACQ)
        # the aborted capture leaves its band without a snapshot
        script.write(self.acq("CTRL"), config.band << acq.CTRL_BAND_LSB)
        script.write(self.acq("CMD"), acq.CMD_START, error=True)
        script.read(self.acq("STATUS"), acq.STATE_IDLE, ACQ_STATUS_STATE)
        self.checks += 4

    # -------------------------------------------------------------------------
    # End of the run
    # -------------------------------------------------------------------------
    def drain(self):
        plan, script = self.plan, self.script
        page = self.page
        script.comment("drain, stop and check the final state")
        script.poll(regs.HEAD_L1, plan.blocks, 0xFFFFFFFF, self.timeout)
        if self.build.bands > 1:
            script.read(regs.HEAD_L5, plan.blocks)
        script.command("RANGE", f"{regs.VALUES['WORST_LAG']:05x}", "00000000",
                       f"{HALT_LAG - 1:08x}")
        script.write(regs.THRESHOLD, 1)
        running = [life for life in plan.lives if life.stop_at is None]
        position_lsb, _ = regs.LAYOUTS["DYN"][1]["blk_pos"]
        for life in running:
            script.poll(page(life.channel, "DYN") + 4 * (position_lsb // 32), plan.blocks,
                        0xFFFFFFFF, CYCLE_TIMEOUT)
        for life in running:
            script.write(page(life.channel, "CMD"), regs.CMD_DISABLE)
            script.poll(page(life.channel, "STATUS"), cases.STATE_INACTIVE,
                        cases.STATUS_STATE | cases.STATUS_STOPPING, CYCLE_TIMEOUT)
        script.read(regs.ACTIVE_LO, 0)
        if self.build.channels > 32:
            script.read(ACTIVE_HI, 0)
        arms = self.build.arms
        for life in running:
            state = life.final
            channel = life.channel
            script.read(page(channel, "STATUS"), 0, cases.STATUS_CAUSE | cases.STATUS_COMMIT)
            names = list(cases.FINAL_FIELDS) + [f"acc_{arm}_{part}" for arm in arms
                                                for part in "iq"]
            names += list(cases.LFSR_FIELDS)
            script.read_row(channel, "DYN", state["dyn"], names, arms)
            script.read_row(channel, "RATE", state["rate"], ["carr_freq", "code_rate", "band"])
            script.read_row(channel, "LOOP", state["loop"], LOOP_NAMES)
            self.checks += 4
        for channel in plan.channels:
            for stream in "TD":
                delivered = [record for record in expected_records(plan)
                             if record.channel == channel and record.stream == stream]
                optional = [(life.pick, record) for life in plan.lives
                            if life.channel == channel for record in life.optional
                            if record.stream == stream]
                if optional:
                    # the last record is the dump's where the stop let it through
                    name, record = optional[-1]
                    self.on(name, 1, lambda: self.record_lines(record))
                    if delivered:
                        self.on(name, 0, lambda: self.record_lines(delivered[-1]))
                    self.checks += 1
                elif delivered:
                    self.record_lines(delivered[-1])
                    self.checks += 1
        script.read(regs.IRQ_STATUS, 0, regs.IRQ_ERROR)
        script.read(regs.BAND_STATUS, 0, 0xF)
        self.checks += 2


def field_words(row, name, value):
    """(word, value, mask) of each row word that a field covers."""
    lsb, width = regs.LAYOUTS[row][1][name]
    value &= (1 << width) - 1
    parts = []
    for word in range(lsb // 32, (lsb + width - 1) // 32 + 1):
        low = max(lsb, 32 * word)
        high = min(lsb + width, 32 * word + 32)
        bits = (1 << (high - low)) - 1
        parts.append((word, ((value >> (low - lsb)) & bits) << (low - 32 * word),
                      bits << (low - 32 * word)))
    return parts


def expected_records(plan, optional=False):
    """Records in the order the host reads them: by channel, stream, life and block.

    With optional set, the records that a stop may or may not let through are
    included, each paired with a flag that marks it.
    """
    records = []
    for life in sorted(plan.lives, key=lambda life: (life.channel, life.number)):
        for record in life.delivered():
            records.append((life.channel, record.stream, life.number, record.blk, record, False))
        if optional:
            for record in life.optional:
                records.append((life.channel, record.stream, life.number, record.blk, record,
                                True))
    records.sort(key=lambda item: item[:4])
    if optional:
        return [item[4:] for item in records]
    return [item[4] for item in records]


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------

@dataclass
class ProbeCase:
    name: str
    description: str
    seed: int
    build: tlm.Build = tlm.LARGE
    steps: int = CI_STEPS
    committed: bool = False
    setups: list = field(default_factory=list)

    def write(self, directory):
        return write_case(self, directory)


def write_case(case, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    plan = Planner(case.seed, case.build, case.steps)
    plan.plan()
    writer = Writer(plan)
    host = writer.text()
    records = expected_records(plan)
    if not records or writer.checks == 0:
        raise AssertionError(f"{case.name}: nothing to check")
    samples.write_hex(directory / "samples.hex", plan.encoded[0], plan.encoded[1])
    (directory / "host.txt").write_text(host)
    lines = [f"# {case.name}: {case.description}",
             "# T ch seq blk ofs arms I Q ...  /  D ch seq blk ofs 1 I Q",
             "# OPTIONAL before a record: the script tells whether it was written"]
    lines += [("OPTIONAL " if optional else "") + record.line()
              for record, optional in expected_records(plan, optional=True)]
    (directory / "expect.txt").write_text("\n".join(lines) + "\n")
    info = {"name": case.name, "seed": case.seed, "build": case.build.name,
            "blocks": plan.blocks, "formats": list(plan.formats), "threshold": plan.threshold,
            "records": {"T": sum(r.stream == "T" for r in records),
                        "D": sum(r.stream == "D" for r in records)},
            "checks": writer.checks,
            "lives": [{"channel": life.channel, "life": life.number, "start": life.start,
                       "enable_at": life.enable_at, "stop_at": life.stop_at,
                       "band": life.rows.rate["band"], "track_len": life.setup.track_len,
                       "loop_mode": life.setup.loop.get("coef_mode", 0),
                       "loop_updates": len(life.final["loop_log"]), "cut": life.cut,
                       "optional": [record.blk for record in life.optional],
                       "commits": [{"target": c.target, "mask": c.mask} for c in life.commits],
                       "applied": life.applied} for life in plan.lives],
            "steps": [[step.kind, step.at] + step_figures(step) for step in plan.steps]}
    (directory / "case.json").write_text(json.dumps(info, indent=2) + "\n")
    return records


def step_figures(step):
    """Offset of a near-dump DISABLE, result records read, searches run to DONE."""
    if step.kind == "near":
        return [step.detail["offset"]]
    if step.kind == "inside":
        return [step.detail["record"].blk, step.detail["delay"]]
    if step.kind == "records":
        return [len(step.detail["records"])]
    if step.kind == "acq_done":
        return [len(step.detail["searches"])]
    return []


def named(name, steps=CI_STEPS):
    """The probe case of a name probe_<seed>, or None."""
    if name == "probe_early_run":
        return early_run
    match = NAME.fullmatch(name)
    if match is None:
        return None
    seed = int(match.group(1))
    return lambda: ProbeCase(name, f"random channel programming, seed {seed}", seed, steps=steps)


def early_run():
    """One channel with RUN written at once after the core reset.

    Reduced from a probe seed whose script had no rows to write before RUN.
    The records are the model's for sample 0 at the third adc_clk edge after
    the RUN write.
    """
    sat = Satellite(signal.custom_lfsr(cases.M7, signal.BAND_L1, 10.23e6), doppler_hz=1200.0,
                    code_phase=33.3, cn0_dbhz=55.0, carrier_phase=0.4)
    scenario = Scenario(samples=8 * 1200, satellites=[sat], seed=48)
    setups = [ChannelSetup(0, sat, code=cases.M7, track_len=2, start_block=200)]
    case = cases.Case("probe_early_run", "RUN written at once after the core reset", tlm.LARGE,
                      (samples.FMT_SIGN_MAG, samples.FMT_SIGN_MAG), 1200, scenario, setups)
    case.script = early_run_script
    return case


def early_run_script(case, directory, model_channels, records, final, levels, ram):
    lines = cases.host_script(case, model_channels, records, final).splitlines()
    start = lines.index("PLAY")
    run = lines[start:start + 2]
    del lines[start:start + 2]
    after_mask = next(number for number, line in enumerate(lines)
                      if line.startswith(f"W {regs.IRQ_MASK:05x}"))
    refused = [run[1].replace("W ", "WE ", 1),
               f"POLL {regs.ADC_STATUS:05x} {regs.CAPTURE_READY:08x} {regs.CAPTURE_READY:08x} 10000"]
    lines[after_mask + 1:after_mask + 1] = ["# RUN at once after the core reset"] + refused + run
    return "\n".join(lines) + "\n"





def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.cases_probe")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--steps", type=int, default=CI_STEPS)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args(argv)
    case = ProbeCase(f"probe_{args.seed}", f"random channel programming, seed {args.seed}",
                     args.seed, tlm.BUILDS[args.build], args.steps)
    records = write_case(case, args.out)
    print(f"{case.name} {len(records)} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
