# =============================================================================
# test_tlm.py : transaction-level model against hand-worked cases
# =============================================================================

import random
import unittest

import numpy as np

from wbmodel import codes, regs, tlm

ALL_ZERO_CODE = codes.LfsrCode(64, codes.LfsrConfig(0, 0, 0, 0), codes.LfsrConfig(0, 0, 0, 0), 0)
RATE_16 = 1 << 28


def zero_rows(build):
    cfg = {name: 0 for name in regs.LAYOUTS["CFG"][1]}
    dyn = {name: 0 for name in regs.dyn_fields(build.arms)}
    rate = {"carr_freq": 0, "code_rate": RATE_16, "band": 0}
    sec = {"sec_chips": 0, "sec_len": 1}
    return cfg, rate, dyn, sec


def simple_channel(build=tlm.LARGE, **changes):
    """64-chip all-zero code, one chip per 16 samples, epoch on sample 0 of block 0."""
    cfg, rate, dyn, sec = zero_rows(build)
    cfg.update(code_len=64, track_len=1, el_spacing=3, vv_spacing=11)
    dyn.update(epoch_next=1)
    for row, values in changes.items():
        {"cfg": cfg, "rate": rate, "dyn": dyn, "sec": sec}[row].update(values)
    return tlm.Channel(0, cfg, rate, dyn, sec)


def both_paths(build, channel, levels, end_block, code_ram=None):
    results = []
    for plain in (True, False):
        records, final = tlm.run_channels(build, [channel], levels, code_ram or {}, end_block, plain)
        results.append(([record.line() for record in records], final[0]))
    return results


class HandWorkedTest(unittest.TestCase):
    """Expected values worked out by hand from the arithmetic rules."""

    def setUp(self):
        self.ones = np.ones((2, 8 * 300), dtype=np.int8)

    def check(self, channel, levels, end_block, expected, build=tlm.LARGE):
        for lines, _ in both_paths(build, channel, levels, end_block):
            self.assertEqual(lines, expected)

    def line(self, stream, seq, blk, offset, i_value, q_value, arms=5):
        pair = f"{i_value & 0xFFFFFFFF:08x} {q_value & 0xFFFFFFFF:08x}"
        return f"{stream} 0 {seq:04x} {blk:08x} {offset:x} {arms} " + " ".join([pair] * arms)

    def test_constant_replica_dumps(self):
        # phase 0 gives cos +2 and sin +1, so I = +2 and Q = -1 per sample;
        # prompt epochs at 11, 1035 and 2059 (period 1024, prompt delay 11)
        expected = [self.line("T", 0, 1, 3, 22, -11),
                    self.line("T", 1, 129, 3, 2048, -1024),
                    self.line("T", 2, 257, 3, 2048, -1024)]
        self.check(simple_channel(), self.ones, 300, expected)

    def test_small_build_delays(self):
        # small build: prompt delay is the E/L spacing, 3 samples
        expected = [self.line("T", 0, 0, 3, 6, -3, arms=3),
                    self.line("T", 1, 128, 3, 2048, -1024, arms=3),
                    self.line("T", 2, 256, 3, 2048, -1024, arms=3)]
        self.check(simple_channel(tlm.SMALL), self.ones, 300, expected, build=tlm.SMALL)

    def test_carrier_table_and_cycles(self):
        # w = 2^29 steps one table entry per sample; samples follow the sign of
        # cos, so I = 3 |cos| sums to 36 per block and Q to 0
        pattern = np.array([3, 3, -3, -3, -3, -3, 3, 3], dtype=np.int8)
        levels = np.tile(pattern, (2, 300))
        channel = simple_channel(rate={"carr_freq": 1 << 29})
        expected = [self.line("T", 0, 1, 3, 36 + 12, -3 - 6 + 6),
                    self.line("T", 1, 129, 3, 36 * 128, 0),
                    self.line("T", 2, 257, 3, 36 * 128, 0)]
        self.check(channel, levels, 300, expected)
        for _, final in both_paths(tlm.LARGE, channel, levels, 300):
            self.assertEqual(final["dyn"]["carr_cycles"], 300)
            self.assertEqual(final["dyn"]["carr_phase"], 0)

    def test_negative_frequency_cycles(self):
        channel = simple_channel(rate={"carr_freq": (-(1 << 29)) & 0xFFFFFFFF},
                                 dyn={"carr_phase": 1 << 28})
        for _, final in both_paths(tlm.LARGE, channel, self.ones, 300):
            self.assertEqual(final["dyn"]["carr_cycles"], (-300) & 0xFFFFFFFF)
            self.assertEqual(final["dyn"]["carr_phase"], 1 << 28)

    def test_accumulator_wrap(self):
        start = 0x7FFFF6
        channel = simple_channel(dyn={f"acc_{arm}_i": start for arm in tlm.LARGE.arms})
        lines, final = both_paths(tlm.LARGE, channel, self.ones, 2)[1]
        # 0x7FFFF6 + 22 wraps to 0x80000C, read back sign extended
        self.assertEqual(lines, [self.line("T", 0, 1, 3, -0x7FFFF4, -11)])
        self.assertEqual(final["dyn"]["acc_dp_i"], (start + 32) & 0xFFFFFF)

    def test_secondary_code_flips_alternate_periods(self):
        # lead sample m is -1 in odd code periods; the history before sample 0 is +1
        def replica_sum(delay, start, stop):
            return sum(1 if m < 0 or (m // 1024) % 2 == 0 else -1
                       for m in range(start - delay, stop - delay))

        channel = simple_channel(cfg={"sec_en": 1}, sec={"sec_chips": 0b10, "sec_len": 2})
        delays = (0, 8, 11, 14, 22)
        expected = []
        for seq, (start, stop) in enumerate(((0, 11), (11, 1035), (1035, 2059))):
            values = []
            for delay in delays:
                total = replica_sum(delay, start, stop)
                values += [f"{2 * total & 0xFFFFFFFF:08x}", f"{-total & 0xFFFFFFFF:08x}"]
            expected.append(f"T 0 {seq:04x} {stop // 8:08x} 3 5 " + " ".join(values))
        self.check(channel, self.ones, 300, expected)
        self.assertEqual(expected[2].split()[10:12], ["fffff800", "00000400"])

    def test_boc_cancels_over_a_period(self):
        # f[31] is set for the second 8 samples of every 16-sample chip, so a
        # window of whole chips past the delay-line history sums to zero
        channel = simple_channel(cfg={"boc_en": 1})
        lines = both_paths(tlm.LARGE, channel, self.ones, 300)[0][0]
        self.assertEqual(lines[2], self.line("T", 2, 257, 3, 0, 0))

    def test_data_stream(self):
        channel = simple_channel(cfg={"data_en": 1, "data_len": 2, "sec_en": 1},
                                 sec={"sec_chips": 0b10, "sec_len": 2})
        records, _ = tlm.run_channels(tlm.LARGE, [channel], self.ones, {}, 300)
        data = [record for record in records if record.stream == "D"]
        self.assertEqual(len(data), 1)
        self.assertEqual((data[0].seq, data[0].blk, data[0].offset), (0, 129, 3))
        self.assertEqual([tlm.signed24(value) for value in data[0].values], [2070, -1035])

    def test_commit_on_dump_block(self):
        # new word 2^29 from block 130: full blocks sum to zero, and the three
        # samples before the third epoch add I = 2 + 1 - 1, Q = -(1 + 2 + 2)
        channel = simple_channel()
        channel.commits = [tlm.Commit(129, tlm.GRP_CARR_FREQ, {"carr_freq": 1 << 29})]
        expected = [self.line("T", 0, 1, 3, 22, -11),
                    self.line("T", 1, 129, 3, 2048, -1024),
                    self.line("T", 2, 257, 3, 10 + 2, -5 - 5)]
        self.check(channel, self.ones, 300, expected)

    def test_commit_waits_for_dump_at_or_after_target(self):
        channel = simple_channel()
        channel.commits = [tlm.Commit(130, tlm.GRP_EPOCH_ADJ | tlm.GRP_CODE_RATE,
                                      {"epoch_adj": 0xFFFF, "code_rate": RATE_16 * 2})]
        for _, final in both_paths(tlm.LARGE, channel, self.ones, 300):
            # epochs at 11, 1035, 2059 apply the commit at the dump in block 257
            self.assertEqual(final["rate"]["code_rate"], RATE_16 * 2)
            self.assertEqual(final["dyn"]["prim_cnt"], 2)
            self.assertEqual(final["dyn"]["track_seq"], 3)


def random_channel(rng, build):
    cfg, rate, dyn, sec = zero_rows(build)
    length = rng.randrange(64, 400)
    memory = rng.random() < 0.3
    cfg.update(code_len=length, code_src=int(memory), boc_en=rng.randrange(2),
               sec_en=rng.randrange(2), data_en=rng.randrange(2),
               track_len=rng.randrange(1, 5), data_len=rng.randrange(1, 4),
               el_spacing=rng.randrange(1, 17), track_slot=0, data_slot=1)
    cfg["vv_spacing"] = rng.randrange(cfg["el_spacing"], 17) if build.has_data else 0
    if not memory:
        for name in ("a", "b"):
            cfg[f"lfsr_{name}_taps"] = rng.randrange(1 << 14)
            cfg[f"lfsr_{name}_out"] = rng.randrange(1 << 14)
            cfg[f"lfsr_{name}_init"] = rng.randrange(1 << 14)
            cfg[f"lfsr_{name}_short"] = rng.choice([0, rng.randrange(1, length)])
        cfg["lfsr_b2_init"] = rng.randrange(1 << 14)
    rate.update(carr_freq=rng.randrange(1 << 32), band=rng.randrange(build.bands),
                code_rate=rng.choice([1 << 30, rng.randrange(1 << 24, 1 << 30)]))
    sec.update(sec_len=rng.randrange(1, 129), sec_chips=rng.getrandbits(128))
    chip = rng.randrange(length)
    dyn.update(blk_pos=rng.randrange(4), carr_phase=rng.randrange(1 << 32),
               carr_cycles=rng.randrange(1 << 32), code_frac=rng.randrange(1 << 32),
               code_chip=chip, epoch_next=int(chip == 0 and rng.random() < 0.5),
               sec_idx=rng.randrange(sec["sec_len"]), track_cnt=rng.randrange(6),
               data_cnt=rng.randrange(4), prim_cnt=rng.randrange(1 << 16),
               track_seq=rng.randrange(1 << 16), data_seq=rng.randrange(1 << 16),
               dline_track=rng.getrandbits(32), dline_data=rng.getrandbits(32))

    # one history epoch at most, well clear of the next one, to keep one epoch per block
    if dyn["epoch_next"] == 0 and 12 <= chip <= length - 12:
        dyn["dline_epoch"] = rng.choice([0, 1 << rng.randrange(32)])
    for arm in build.arms:
        for part in "iq":
            dyn[f"acc_{arm}_{part}"] = rng.randrange(1 << 24)
    if not memory:
        a_cfg, b_cfg, b2_cfg = tlm.lfsr_configs(cfg)
        code = codes.LfsrCode(length, a_cfg, b_cfg, b2_cfg.init)
        state = codes.generator_state(code, chip)
        dyn.update(lfsr_a=state[0], lfsr_b=state[1], lfsr_b2=state[2], cnt_a=state[3], cnt_b=state[4])
    channel = tlm.Channel(0, cfg, rate, dyn, sec)
    if rng.random() < 0.6:
        mask = rng.randrange(1, 32)
        if build.bands == 1:
            mask &= ~tlm.GRP_BAND
        shadow = {"carr_freq": rng.randrange(1 << 32), "code_rate": rng.randrange(1 << 30),
                  "band": rng.randrange(build.bands), "epoch_adj": rng.randrange(1 << 16),
                  "coef_pll_k1": rng.randrange(1 << 16), "coef_mode": rng.randrange(1 << 7)}
        channel.commits = [tlm.Commit(rng.randrange(0, 120), mask, shadow)]
    return channel


class PlainAgainstFastTest(unittest.TestCase):

    def test_random_configurations(self):
        rng = random.Random(20261220)
        for trial in range(40):
            build = tlm.LARGE if trial % 4 else tlm.SMALL
            channel = random_channel(rng, build)
            levels = np.array(rng.choices([-3, -1, 1, 3], k=2 * 8 * 160), dtype=np.int8).reshape(2, -1)
            ram = {index: rng.getrandbits(32) for index in range(2 * codes.SLOT_WORDS)}
            (plain_lines, plain_final), (fast_lines, fast_final) = both_paths(build, channel, levels, 160, ram)
            self.assertEqual(plain_lines, fast_lines, f"trial {trial}")
            names = set(plain_final["dyn"]) - {"buf_valid", "buf_track", "buf_data"}
            if channel.cfg["code_src"]:
                names -= {"lfsr_a", "lfsr_b", "lfsr_b2", "cnt_a", "cnt_b"}
            for name in sorted(names):
                self.assertEqual(plain_final["dyn"][name], fast_final["dyn"][name], f"trial {trial} {name}")
            self.assertEqual(plain_final["rate"], fast_final["rate"], f"trial {trial}")

    def test_mismatched_generator_state_uses_plain_path(self):
        channel = simple_channel(cfg={"code_len": 100, "lfsr_a_taps": 0x60, "lfsr_a_out": 0x40,
                                      "lfsr_a_init": 0x7F},
                                 dyn={"code_chip": 5, "lfsr_a": 0x11})
        levels = np.ones((2, 8 * 50), dtype=np.int8)
        records, final = tlm.run_channels(tlm.LARGE, [channel], levels, {}, 50)
        plain_records, plain_final = tlm.run_channels(tlm.LARGE, [channel], levels, {}, 50, plain=True)
        self.assertEqual([record.line() for record in records], [record.line() for record in plain_records])
        self.assertEqual(final[0]["dyn"], plain_final[0]["dyn"])


if __name__ == "__main__":
    unittest.main()
