# =============================================================================
# tlm.py : transaction-level model of the correlator channels
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import codes, loop
from .codes import LfsrConfig, parity

MASK32 = 0xFFFFFFFF
MASK24 = 0xFFFFFF
HALF32 = 1 << 31

CARRIER_COS = (2, 1, -1, -2, -2, -1, 1, 2)
CARRIER_SIN = (1, 2, 2, 1, -1, -2, -2, -1)

GRP_CARR_FREQ = 1 << 0
GRP_CODE_RATE = 1 << 1
GRP_BAND = 1 << 2
GRP_EPOCH_ADJ = 1 << 3
GRP_LOOP = 1 << 4

LOOP_FIELDS = tuple("coef_" + name for name in (
    "pll_k1", "pll_s1", "pll_k2", "pll_s2", "pll_k3", "pll_s3", "fll_k1", "fll_s1", "fll_k2",
    "fll_s2", "dll_k1", "dll_s1", "dll_k2", "dll_s2", "aid_k", "aid_s", "mode"))
LOOP_STATE = ("int_freq", "int_accel", "int_code", "prev_ip", "prev_qp", "prev_valid", "sat",
              "out_seq", "out_valid", "out_side_peak", "out_disc_pll", "out_disc_fll",
              "out_disc_dll", "out_carr_freq", "out_code_rate")


# -----------------------------------------------------------------------------
# Builds and channel description
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Build:
    name: str
    channels: int
    arms: tuple
    bands: int
    slots: int

    @property
    def track_arms(self):
        return tuple(arm for arm in self.arms if arm != "dp")

    @property
    def has_data(self):
        return "dp" in self.arms


LARGE = Build("large", 64, ("ve", "e", "p", "l", "vl", "dp"), 2, 36)
LARGE32 = Build("large32", 32, ("ve", "e", "p", "l", "vl", "dp"), 2, 36)
SMALL = Build("small", 16, ("e", "p", "l"), 1, 16)
BUILDS = {"large": LARGE, "large32": LARGE32, "small": SMALL}


def arm_delays(build, el_spacing, vv_spacing):
    if build.has_data:
        return {"ve": 0, "e": vv_spacing - el_spacing, "p": vv_spacing,
                "l": vv_spacing + el_spacing, "vl": 2 * vv_spacing, "dp": vv_spacing}
    return {"e": 0, "p": el_spacing, "l": 2 * el_spacing}


@dataclass
class Commit:
    target: int
    mask: int
    shadow: dict


@dataclass
class Channel:
    """Rows of one channel as the host writes them before ENABLE."""
    index: int
    cfg: dict
    rate: dict
    dyn: dict
    sec: dict
    loop: dict = field(default_factory=dict)
    commits: list = field(default_factory=list)


@dataclass
class Record:
    channel: int
    stream: str
    seq: int
    blk: int
    offset: int
    values: list

    def line(self):
        words = " ".join(f"{signed24(value) & MASK32:08x}" for value in self.values)
        return (f"{self.stream} {self.channel} {self.seq:04x} {self.blk:08x} "
                f"{self.offset:x} {len(self.values) // 2} {words}")


def signed24(value):
    value &= MASK24
    return value - (1 << 24) if value & (1 << 23) else value


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & HALF32 else value


def at_or_after(block, target):
    return ((block - target) & MASK32) < HALF32


def lfsr_configs(cfg):
    a = LfsrConfig(cfg["lfsr_a_taps"], cfg["lfsr_a_out"], cfg["lfsr_a_init"], cfg["lfsr_a_short"])
    b = LfsrConfig(cfg["lfsr_b_taps"], cfg["lfsr_b_out"], cfg["lfsr_b_init"], cfg["lfsr_b_short"])
    b2 = LfsrConfig(cfg["lfsr_b_taps"], cfg["lfsr_b_out"], cfg["lfsr_b2_init"], cfg["lfsr_b_short"])
    return a, b, b2


def sec_chip(sec, index):
    return (sec["sec_chips"] >> index) & 1


def next_sec_idx(cfg, sec, index):
    # the index counts only with the secondary code on, and a zero length holds it
    length = sec["sec_len"]
    return (index + 1) % length if length and cfg["sec_en"] else index


# -----------------------------------------------------------------------------
# Plain per-sample model
# -----------------------------------------------------------------------------

class PlainChannel:
    """Block-by-block model written directly from the arithmetic rules."""

    def __init__(self, build, channel, levels, code_ram):
        self.build = build
        self.index = channel.index
        self.cfg = dict(channel.cfg)
        self.rate = dict(channel.rate)
        self.dyn = dict(channel.dyn)
        self.sec = dict(channel.sec)
        self.loop = full_loop(channel.loop)
        self.commits = list(channel.commits)
        self.levels = levels
        self.code_ram = code_ram
        self.records = []
        self.if_words = None
        self.loop_log = []

    # code generator
    def code_bits(self, chip):
        cfg, dyn = self.cfg, self.dyn
        if cfg["code_src"]:
            track = self.ram_bit(cfg["track_slot"], chip)
            data = self.ram_bit(cfg["data_slot"], chip) if cfg["data_en"] else 0
            return track, data
        a_cfg, b_cfg, _ = lfsr_configs(cfg)
        out_a = parity(dyn["lfsr_a"] & a_cfg.out)
        return out_a ^ parity(dyn["lfsr_b"] & b_cfg.out), out_a ^ parity(dyn["lfsr_b2"] & b_cfg.out)

    def ram_bit(self, slot, chip):
        word = self.code_ram.get(slot * codes.SLOT_WORDS + chip // 32, 0)
        return (word >> (chip % 32)) & 1

    def advance_chip(self):
        cfg, dyn = self.cfg, self.dyn
        a_cfg, b_cfg, b2_cfg = lfsr_configs(cfg)
        if dyn["code_chip"] == cfg["code_len"] - 1:
            dyn["code_chip"] = 0
            dyn["lfsr_a"], dyn["lfsr_b"], dyn["lfsr_b2"] = a_cfg.init, b_cfg.init, b2_cfg.init
            dyn["cnt_a"] = dyn["cnt_b"] = 0
            return True
        dyn["code_chip"] += 1
        count_b = dyn["cnt_b"]
        dyn["lfsr_a"], dyn["cnt_a"] = codes.lfsr_next(dyn["lfsr_a"], dyn["cnt_a"], a_cfg)
        dyn["lfsr_b"], dyn["cnt_b"] = codes.lfsr_next(dyn["lfsr_b"], count_b, b_cfg)
        dyn["lfsr_b2"], _ = codes.lfsr_next(dyn["lfsr_b2"], count_b, b2_cfg)
        return False

    def code_step(self):
        """One code NCO step; true when it makes an epoch."""
        dyn = self.dyn
        total = dyn["code_frac"] + self.rate["code_rate"]
        dyn["code_frac"] = total & MASK32
        if total >> 32:
            return self.advance_chip()
        return False

    def process_block(self):
        cfg, dyn, rate, sec = self.cfg, self.dyn, self.rate, self.sec
        block = dyn["blk_pos"]
        samples = self.levels[rate["band"]][8 * block: 8 * block + 8]
        if len(samples) != 8:
            raise IndexError(f"block {block} is beyond the sample file")

        # carrier and mixer
        theta, word = dyn["carr_phase"], signed32(rate["carr_freq"])
        mix_i, mix_q = [], []
        for i in range(8):
            phase_index = ((theta + i * word) & MASK32) >> 29
            mix_i.append(int(samples[i]) * CARRIER_COS[phase_index])
            mix_q.append(-int(samples[i]) * CARRIER_SIN[phase_index])
        end = theta + 8 * word
        dyn["carr_phase"] = end & MASK32
        dyn["carr_cycles"] = (dyn["carr_cycles"] + (end >> 32)) & MASK32

        # leading replica
        lead_track, lead_data, lead_epoch = [], [], []
        for i in range(8):
            if i == 0:
                epoch = dyn["epoch_next"]
            else:
                epoch = self.code_step()
                if epoch:
                    dyn["sec_idx"] = next_sec_idx(cfg, sec, dyn["sec_idx"])
            track, data = self.code_bits(dyn["code_chip"])
            boc = cfg["boc_en"] & (dyn["code_frac"] >> 31)
            lead_track.append(track ^ boc ^ (cfg["sec_en"] & sec_chip(sec, dyn["sec_idx"])))
            lead_data.append(data ^ boc)
            lead_epoch.append(int(epoch))
        epoch = self.code_step()
        if epoch:
            dyn["sec_idx"] = next_sec_idx(cfg, sec, dyn["sec_idx"])
        dyn["epoch_next"] = int(epoch)

        # delay line
        line = {}
        for name, lead in (("track", lead_track), ("data", lead_data), ("epoch", lead_epoch)):
            bits = [(dyn["dline_" + name] >> j) & 1 for j in range(32)] + lead
            line[name] = bits
            dyn["dline_" + name] = sum(bit << j for j, bit in enumerate(bits[8:]))
        if not self.build.has_data:
            dyn["dline_data"] = 0

        delays = arm_delays(self.build, cfg["el_spacing"], cfg["vv_spacing"])
        prompt = delays["p"]
        epoch_offset = None
        for i in range(8):
            if line["epoch"][32 + i - prompt]:
                epoch_offset = i

        # integration counters
        track_dump = data_dump = False
        if epoch_offset is not None:
            dyn["prim_cnt"] = (dyn["prim_cnt"] + 1) & 0xFFFF
            if dyn["track_cnt"] + 1 == cfg["track_len"]:
                track_dump, dyn["track_cnt"] = True, 0
            else:
                dyn["track_cnt"] = (dyn["track_cnt"] + 1) & 0xFF
            if cfg["data_en"] and self.build.has_data:
                if dyn["data_cnt"] + 1 == cfg["data_len"]:
                    data_dump, dyn["data_cnt"] = True, 0
                else:
                    dyn["data_cnt"] = (dyn["data_cnt"] + 1) & 0xFF

        # arms and accumulators
        split = 8 if epoch_offset is None else epoch_offset
        dumps = {}
        for arm in self.build.arms:
            bits = line["data" if arm == "dp" else "track"]
            dumping = data_dump if arm == "dp" else track_dump
            for part, mix in (("i", mix_i), ("q", mix_q)):
                products = [mix[i] * (1 - 2 * bits[32 + i - delays[arm]]) for i in range(8)]
                pre, post = sum(products[:split]), sum(products[split:])
                key = f"acc_{arm}_{part}"
                if dumping:
                    dumps[key] = (dyn[key] + pre) & MASK24
                    dyn[key] = post & MASK24
                else:
                    dyn[key] = (dyn[key] + pre + post) & MASK24

        # records
        if track_dump:
            values = [dumps[f"acc_{arm}_{part}"] for arm in self.build.track_arms for part in "iq"]
            track_record = Record(self.index, "T", dyn["track_seq"], block, epoch_offset, values)
            self.records.append(track_record)
            dyn["track_seq"] = (dyn["track_seq"] + 1) & 0xFFFF
        if data_dump:
            values = [dumps["acc_dp_i"], dumps["acc_dp_q"]]
            self.records.append(Record(self.index, "D", dyn["data_seq"], block, epoch_offset, values))
            dyn["data_seq"] = (dyn["data_seq"] + 1) & 0xFFFF

        dyn["blk_pos"] = (block + 1) & MASK32
        if track_dump:
            after_dump(self, track_record)

    def run(self, end_block):
        while self.dyn["blk_pos"] != end_block:
            self.process_block()
        return self.records


def apply_shadow(commit, rate, dyn, loop):
    shadow = commit.shadow
    if commit.mask & GRP_CARR_FREQ:
        rate["carr_freq"] = shadow["carr_freq"]
    if commit.mask & GRP_CODE_RATE:
        rate["code_rate"] = shadow["code_rate"]
    if commit.mask & GRP_BAND:
        rate["band"] = shadow["band"]
    if commit.mask & GRP_EPOCH_ADJ:
        dyn["prim_cnt"] = (dyn["prim_cnt"] + shadow["epoch_adj"]) & 0xFFFF
    if commit.mask & GRP_LOOP:
        for name in LOOP_FIELDS:
            loop[name] = shadow.get(name, 0)


def full_loop(values):
    row = {name: 0 for name in LOOP_FIELDS + LOOP_STATE}
    row.update(values)
    return row


def hardware_loop(channel):
    """True when the loop assist can run for the channel at some dump."""
    if channel.loop.get("coef_mode", 0) & loop.MODE_HW:
        return True
    return any(commit.mask & GRP_LOOP and commit.shadow.get("coef_mode", 0) & loop.MODE_HW
               for commit in channel.commits)


def after_dump(runner, record):
    """Shadow apply in the dump's write-back, then the loop assist's update."""
    mask = 0
    if runner.commits and at_or_after(record.blk, runner.commits[0].target):
        commit = runner.commits.pop(0)
        apply_shadow(commit, runner.rate, runner.dyn, runner.loop)
        mask = commit.mask
    if not runner.if_words:
        return
    arms = loop.record_arms(record.values, runner.build.track_arms)
    result = loop.update(runner.rate, runner.loop, record.seq, arms,
                         runner.if_words[runner.rate["band"]],
                         bool(mask & GRP_CARR_FREQ), bool(mask & GRP_CODE_RATE))
    if result is not None:
        runner.rate, runner.loop = result
        runner.loop_log.append((record, dict(runner.rate), dict(runner.loop)))


# -----------------------------------------------------------------------------
# Vectorized model
# -----------------------------------------------------------------------------

class CodeTable:
    """One code period of chips and generator state, indexed by chip."""

    def __init__(self, cfg, code_ram):
        length = cfg["code_len"]
        if cfg["code_src"]:
            self.track = self.ram_chips(code_ram, cfg["track_slot"], length)
            if cfg["data_en"]:
                self.data = self.ram_chips(code_ram, cfg["data_slot"], length)
            else:
                self.data = np.zeros_like(self.track)
            self.state = None
            return
        a_cfg, b_cfg, b2_cfg = lfsr_configs(cfg)
        a_bits, a_states, a_counts = codes.lfsr_outputs(a_cfg, length)
        b_bits, b_states, b_counts = codes.lfsr_outputs(b_cfg, length)
        b2_bits, b2_states, _ = codes.lfsr_outputs(b2_cfg, length)
        self.track = a_bits ^ b_bits
        self.data = a_bits ^ b2_bits
        self.state = {"lfsr_a": a_states, "lfsr_b": b_states, "lfsr_b2": b2_states,
                      "cnt_a": a_counts, "cnt_b": b_counts}

    @staticmethod
    def ram_chips(code_ram, slot, length):
        chips = np.arange(length)
        words = np.array([code_ram.get(slot * codes.SLOT_WORDS + index, 0)
                          for index in range(-(-length // 32))], dtype=np.uint64)
        return ((words[chips // 32] >> (chips % 32).astype(np.uint64)) & np.uint64(1)).astype(np.uint8)

    def consistent(self, dyn):
        if self.state is None:
            return True
        chip = dyn["code_chip"]
        if chip >= len(self.track):
            return False
        return all(int(self.state[name][chip]) == dyn[name] for name in self.state)


class FastChannel:
    """Same arithmetic as PlainChannel, one NumPy pass per run of blocks."""

    def __init__(self, build, channel, levels, code_ram):
        self.build = build
        self.index = channel.index
        self.cfg = dict(channel.cfg)
        self.rate = dict(channel.rate)
        self.dyn = dict(channel.dyn)
        self.sec = dict(channel.sec)
        self.loop = full_loop(channel.loop)
        self.commits = list(channel.commits)
        self.levels = levels
        self.table = CodeTable(self.cfg, code_ram)
        self.records = []
        self.if_words = None
        self.loop_log = []

    def segment(self, dyn, blocks):
        """Process `blocks` blocks from dyn; returns (new dyn, records)."""
        cfg, rate, sec = self.cfg, self.rate, self.sec
        dyn = dict(dyn)
        records = []
        start = dyn["blk_pos"]
        count = 8 * blocks
        samples = self.levels[rate["band"]][8 * start: 8 * start + count].astype(np.int64)
        if len(samples) != count:
            raise IndexError("run goes beyond the sample file")
        step = np.arange(count + 1, dtype=np.int64)

        # carrier and mixer
        word = signed32(rate["carr_freq"])
        phase_index = ((dyn["carr_phase"] + step[:-1] * word) & MASK32) >> 29
        mix_i = samples * np.array(CARRIER_COS, dtype=np.int64)[phase_index]
        mix_q = -samples * np.array(CARRIER_SIN, dtype=np.int64)[phase_index]
        end = dyn["carr_phase"] + count * word
        dyn["carr_phase"] = end & MASK32
        dyn["carr_cycles"] = (dyn["carr_cycles"] + (end >> 32)) & MASK32

        # code NCO
        length = cfg["code_len"]
        total = dyn["code_frac"] + step * rate["code_rate"]
        carries = total >> 32
        fraction = total & MASK32
        chip = (dyn["code_chip"] + carries) % length
        advanced = np.concatenate(([False], np.diff(carries) > 0))
        epoch = advanced & (chip == 0)
        epoch[0] = bool(dyn["epoch_next"])

        # secondary index, already counted for the first sample
        later_epochs = np.cumsum(epoch) - int(epoch[0])
        if sec["sec_len"] and cfg["sec_en"]:
            sec_index = (dyn["sec_idx"] + later_epochs) % sec["sec_len"]
        else:
            sec_index = np.full(count + 1, dyn["sec_idx"], dtype=np.int64)

        # leading replica
        boc = (fraction >> 31) & cfg["boc_en"]
        sec_bits = (sec["sec_chips"] >> np.arange(128, dtype=object)) & 1
        sec_table = np.array([int(bit) for bit in sec_bits], dtype=np.int64)
        lead_track = self.table.track[chip] ^ boc ^ (cfg["sec_en"] & sec_table[sec_index])
        lead_data = self.table.data[chip] ^ boc

        dyn["code_frac"] = int(fraction[-1])
        dyn["code_chip"] = int(chip[-1])
        dyn["epoch_next"] = int(epoch[-1])
        dyn["sec_idx"] = int(sec_index[-1])
        if self.table.state is not None:
            for name, states in self.table.state.items():
                dyn[name] = int(states[dyn["code_chip"]])

        # delay line
        line = {}
        for name, lead in (("track", lead_track), ("data", lead_data), ("epoch", epoch.astype(np.int64))):
            history = np.array([(dyn["dline_" + name] >> j) & 1 for j in range(32)], dtype=np.int64)
            bits = np.concatenate((history, lead[:count].astype(np.int64)))
            line[name] = bits
            dyn["dline_" + name] = sum(int(bit) << j for j, bit in enumerate(bits[-32:]))
        # a build without the data arm keeps no data delay line in its row
        if not self.build.has_data:
            dyn["dline_data"] = 0

        delays = arm_delays(self.build, cfg["el_spacing"], cfg["vv_spacing"])
        index = np.arange(count)
        prompt_epochs = np.nonzero(line["epoch"][32 + index - delays["p"]])[0]

        # running sums per arm
        sums = {}
        for arm in self.build.arms:
            bits = line["data" if arm == "dp" else "track"][32 + index - delays[arm]]
            replica = 1 - 2 * bits
            for part, mix in (("i", mix_i), ("q", mix_q)):
                sums[f"acc_{arm}_{part}"] = np.concatenate(([0], np.cumsum(mix * replica)))

        # dumps at prompt epochs
        track_keys = [f"acc_{arm}_{part}" for arm in self.build.track_arms for part in "iq"]
        data_stream = self.build.has_data and cfg["data_en"]
        data_keys = ["acc_dp_i", "acc_dp_q"] if data_stream else []
        base = {key: dyn[key] for key in track_keys + data_keys}
        track_from = data_from = 0
        for sample in prompt_epochs:
            sample = int(sample)
            block = (start + sample // 8) & MASK32
            offset = sample % 8
            dyn["prim_cnt"] = (dyn["prim_cnt"] + 1) & 0xFFFF
            if dyn["track_cnt"] + 1 == cfg["track_len"]:
                dyn["track_cnt"] = 0
                values = [(base[key] + int(sums[key][sample] - sums[key][track_from])) & MASK24
                          for key in track_keys]
                records.append(Record(self.index, "T", dyn["track_seq"], block, offset, values))
                dyn["track_seq"] = (dyn["track_seq"] + 1) & 0xFFFF
                for key in track_keys:
                    base[key] = 0
                track_from = sample
            else:
                dyn["track_cnt"] = (dyn["track_cnt"] + 1) & 0xFF
            if data_keys:
                if dyn["data_cnt"] + 1 == cfg["data_len"]:
                    dyn["data_cnt"] = 0
                    values = [(base[key] + int(sums[key][sample] - sums[key][data_from])) & MASK24
                              for key in data_keys]
                    records.append(Record(self.index, "D", dyn["data_seq"], block, offset, values))
                    dyn["data_seq"] = (dyn["data_seq"] + 1) & 0xFFFF
                    for key in data_keys:
                        base[key] = 0
                    data_from = sample
                else:
                    dyn["data_cnt"] = (dyn["data_cnt"] + 1) & 0xFF

        for key in track_keys:
            dyn[key] = (base[key] + int(sums[key][count] - sums[key][track_from])) & MASK24
        for key in data_keys:
            dyn[key] = (base[key] + int(sums[key][count] - sums[key][data_from])) & MASK24
        if self.build.has_data and not data_stream:
            for key in ("acc_dp_i", "acc_dp_q"):
                dyn[key] = (dyn[key] + int(sums[key][count])) & MASK24

        dyn["blk_pos"] = (start + blocks) & MASK32
        return dyn, records

    def blocks_to_dump(self):
        """Predicted blocks up to and including the next tracking dump.

        The prediction only sets the length of a trial run, so an error costs
        time and never changes a result.
        """
        cfg, dyn = self.cfg, self.dyn
        rate = max(self.rate["code_rate"], 1)
        prompt = arm_delays(self.build, cfg["el_spacing"], cfg["vv_spacing"])["p"]
        if dyn["epoch_next"]:
            lead = 0
        else:
            chips = cfg["code_len"] - dyn["code_chip"]
            lead = -(-((chips << 32) - dyn["code_frac"]) // rate)
        epochs = [j - 32 + prompt for j in range(32)
                  if (dyn["dline_epoch"] >> j) & 1 and j - 32 + prompt >= 0]
        epochs.append(lead + prompt)
        period = cfg["code_len"] * (1 << 32) / rate
        later = max(cfg["track_len"] - dyn["track_cnt"] - 1, 0)
        return int(min(epochs) + later * period) // 8 + 1

    def run_to_dump(self, end_block):
        """Process up to the next tracking dump; the dump's record, or None."""
        remaining = (end_block - self.dyn["blk_pos"]) & MASK32
        blocks = min(remaining, max(self.blocks_to_dump(), 1))
        dyn, records = self.segment(self.dyn, blocks)
        first = next((record for record in records if record.stream == "T"), None)
        if first is not None:
            blocks_to_dump = ((first.blk - self.dyn["blk_pos"]) & MASK32) + 1
            if blocks_to_dump != blocks:
                dyn, records = self.segment(self.dyn, blocks_to_dump)
        self.dyn = dyn
        self.records += records
        return first

    def run(self, end_block):
        if not self.table.consistent(self.dyn):
            raise ValueError(f"channel {self.index}: generator state does not match the chip index")
        if self.if_words:
            # dump by dump, because every dump can change the rate words
            while self.dyn["blk_pos"] != end_block:
                record = self.run_to_dump(end_block)
                if record is not None:
                    after_dump(self, record)
            return self.records
        while self.dyn["blk_pos"] != end_block:
            blocks = (end_block - self.dyn["blk_pos"]) & MASK32
            dyn, records = self.segment(self.dyn, blocks)
            applied = None
            if self.commits:
                target = self.commits[0].target
                for record in records:
                    if record.stream == "T" and at_or_after(record.blk, target):
                        applied = record.blk
                        break
            if applied is None:
                self.dyn = dyn
                self.records += records
                continue
            blocks = ((applied - self.dyn["blk_pos"]) & MASK32) + 1
            self.dyn, records = self.segment(self.dyn, blocks)
            self.records += records
            apply_shadow(self.commits.pop(0), self.rate, self.dyn, self.loop)
        return self.records


# -----------------------------------------------------------------------------
# Block model
# -----------------------------------------------------------------------------

def run_channels(build, channels, levels, code_ram, end_block, plain=False, if_words=None):
    """Records of every channel in channel, stream and sequence order, and final state.

    With if_words (IF word by band) the loop assist runs after every tracking
    dump of a hardware-loop channel.
    """
    model = PlainChannel if plain else FastChannel
    records = []
    final = {}
    for channel in channels:
        runner = model(build, channel, levels, code_ram)
        if not plain and not runner.table.consistent(runner.dyn):
            runner = PlainChannel(build, channel, levels, code_ram)
        if if_words is not None and hardware_loop(channel):
            runner.if_words = dict(if_words)
        records += runner.run(end_block)
        final[channel.index] = {"dyn": runner.dyn, "rate": runner.rate, "loop": runner.loop,
                                "loop_log": runner.loop_log}
    return records, final
