// =============================================================================
// engine_model.cpp : per-sample reference model of the engine signal path
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "svdpi.h"

namespace {

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
uint64_t g_seed = 1;
std::vector<uint32_t> g_code;
int g_num_arms = 6;

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

uint32_t sample_word(int band, uint32_t blk) {
  return static_cast<uint32_t>(mix64(g_seed ^ (uint64_t(band) << 40) ^ blk) & 0xffff);
}

int parity(uint32_t v) { return __builtin_parity(v); }

// -----------------------------------------------------------------------------
// Channel
// -----------------------------------------------------------------------------
struct Config {
  uint32_t code_len, code_src, boc_en, sec_en, data_en;
  uint32_t a_taps, a_out, a_init, a_short;
  uint32_t b_taps, b_out, b_init, b_short, b2_init;
  uint32_t track_slot, data_slot, el, vv, track_len, data_len;
  uint32_t band, carr_freq, code_rate;
  uint32_t sec_len;
  uint32_t sec_chips[4];
};

struct Sample {
  int track;
  int data;
  int epoch;
};

struct Record {
  uint32_t seq, blk, ofs;
  int32_t vals[6][2];
};

struct MeasRecord {
  uint32_t chip, frac, sec, prim, cycles, phase;
  bool code_valid;
};

struct Coverage {
  uint32_t pe_ofs_dump[8] = {};
  uint32_t lead_epoch_ofs[9] = {};
  std::map<uint32_t, uint32_t> interval;
  uint32_t acc_wraps = 0;
  uint32_t short_a = 0, short_b = 0, code_wraps = 0;
  uint32_t slot_cross = 0, last_word_chips = 0, skip_blocks = 0;
  uint32_t track_dumps = 0, data_dumps = 0;
  uint32_t meas_code_ofs[8] = {}, meas_rec_ofs[8] = {};
  uint32_t meas_split = 0, meas_same_block = 0, meas_rec_first = 0, meas_rec_last = 0;
  uint32_t meas_rec_dump = 0, meas_rec_epoch = 0, meas_dump_between = 0, meas_stale_dropped = 0;
  uint64_t last_dump_sample = 0;
  bool have_last_dump = false;
};

struct Channel {
  Config cfg{};
  // dynamic row
  uint32_t blk_pos = 0, carr_phase = 0, carr_cycles = 0, code_frac = 0, code_chip = 0;
  uint32_t epoch_next = 0, sec_idx = 0, track_cnt = 0, data_cnt = 0, prim_cnt = 0;
  uint32_t track_seq = 0, data_seq = 0, lfsr_a = 0, lfsr_b = 0, lfsr_b2 = 0, cnt_a = 0, cnt_b = 0;
  uint32_t dline_track = 0, dline_data = 0, dline_epoch = 0;
  int32_t acc[6][2] = {};
  uint32_t meas_code_valid = 0, meas_chip = 0, meas_frac = 0, meas_sec_idx = 0;
  // measurement armed for this channel: code part at block code_blk, sample
  // code_ofs, carrier part at block meas_blk, sample meas_sample
  bool meas_armed = false;
  uint32_t meas_blk = 0, meas_sample = 0, code_blk = 0, code_ofs = 0;
  bool meas_dumped = false;
  std::deque<MeasRecord> meas_recs;
  // results of the last run
  std::deque<Record> recs[2];
  int run_dump_blocks = 0;
  int last_block_dump = 0;
  Coverage cov;
};

std::map<int, Channel> g_chan;

int arm_delay(const Config& c, int arm) {
  int de = c.el, dv = c.vv;
  if (g_num_arms > 3) {
    switch (arm) {
      case 0: return 0;
      case 1: return dv - de;
      case 2: return dv;
      case 3: return dv + de;
      case 4: return 2 * dv;
      default: return dv;
    }
  }
  switch (arm) {
    case 0: return 0;
    case 1: return de;
    default: return 2 * de;
  }
}

int prompt_delay(const Config& c) { return g_num_arms > 3 ? int(c.vv) : int(c.el); }

int memory_bit(uint32_t slot, uint32_t chip) {
  uint32_t addr = slot * 128 + chip / 32;
  uint32_t word = addr < g_code.size() ? g_code[addr] : 0;
  return (word >> (chip % 32)) & 1;
}

int32_t wrap24(int64_t v) {
  v &= 0xffffff;
  if (v & 0x800000) v -= 0x1000000;
  return int32_t(v);
}

// one chip step of the three LFSRs (interface specification, section 6.3)
void lfsr_step(Channel& ch, bool wrap) {
  const Config& c = ch.cfg;
  auto step = [](uint32_t s, uint32_t t) { return ((s << 1) | parity(s & t)) & 0x3fff; };
  if (wrap) {
    ch.lfsr_a = c.a_init;
    ch.lfsr_b = c.b_init;
    ch.lfsr_b2 = c.b2_init;
    ch.cnt_a = 0;
    ch.cnt_b = 0;
    ch.cov.code_wraps++;
    return;
  }
  if (c.a_short != 0 && ch.cnt_a == ((c.a_short - 1) & 0x3fff)) {
    ch.lfsr_a = c.a_init;
    ch.cnt_a = 0;
    ch.cov.short_a++;
  } else {
    ch.lfsr_a = step(ch.lfsr_a, c.a_taps);
    ch.cnt_a = (ch.cnt_a + 1) & 0x3fff;
  }
  if (c.b_short != 0 && ch.cnt_b == ((c.b_short - 1) & 0x3fff)) {
    ch.lfsr_b = c.b_init;
    ch.lfsr_b2 = c.b2_init;
    ch.cnt_b = 0;
    ch.cov.short_b++;
  } else {
    ch.lfsr_b = step(ch.lfsr_b, c.b_taps);
    ch.lfsr_b2 = step(ch.lfsr_b2, c.b_taps);
    ch.cnt_b = (ch.cnt_b + 1) & 0x3fff;
  }
}

void code_bits(const Channel& ch, int& track, int& data) {
  const Config& c = ch.cfg;
  if (c.code_src) {
    track = memory_bit(c.track_slot, ch.code_chip);
    data = c.data_en ? memory_bit(c.data_slot, ch.code_chip) : 0;
  } else {
    int a = parity(ch.lfsr_a & c.a_out);
    track = a ^ parity(ch.lfsr_b & c.b_out);
    data = a ^ parity(ch.lfsr_b2 & c.b_out);
  }
}

// -----------------------------------------------------------------------------
// One block of eight samples
// -----------------------------------------------------------------------------
void run_block(Channel& ch) {
  static const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  static const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  const Config& c = ch.cfg;
  const uint32_t k = ch.blk_pos;
  const uint32_t word = sample_word(int(c.band), k);
  const int track_arms = g_num_arms > 3 ? g_num_arms - 1 : g_num_arms;

  std::deque<Sample> hist;
  for (int j = 0; j < 32; j++) {
    hist.push_back({int((ch.dline_track >> j) & 1), int((ch.dline_data >> j) & 1),
                    int((ch.dline_epoch >> j) & 1)});
  }

  int epoch = int(ch.epoch_next);
  bool dumped = false;
  const uint32_t prim_at_start = ch.prim_cnt;
  uint32_t chip_at_start = ch.code_chip;
  for (int i = 0; i < 8; i++) {
    // leading replica of sample i
    int bt, bd;
    code_bits(ch, bt, bd);
    int boc = int(c.boc_en && (ch.code_frac >> 31));
    int sec = int(c.sec_en && ((c.sec_chips[ch.sec_idx / 32] >> (ch.sec_idx % 32)) & 1));
    hist.push_back({bt ^ boc ^ sec, bd ^ boc, epoch});
    if (epoch) ch.cov.lead_epoch_ofs[i]++;
    if (c.code_src) {
      uint32_t last_word = (c.code_len - 1) / 32;
      if (ch.code_chip / 32 == last_word) ch.cov.last_word_chips++;
    }

    // code part of a measurement at the leading sample m - d_P
    if (ch.meas_armed && k == ch.code_blk && uint32_t(i) == ch.code_ofs) {
      ch.meas_code_valid = 1;
      ch.meas_chip = ch.code_chip;
      ch.meas_frac = ch.code_frac;
      ch.meas_sec_idx = ch.sec_idx;
      ch.meas_dumped = false;
      ch.cov.meas_code_ofs[i]++;
    }

    // mixer
    int level = ((word >> (2 * i)) & 2) ? -1 : 1;
    level *= ((word >> (2 * i)) & 1) ? 3 : 1;
    uint32_t p = (ch.carr_phase + uint32_t(i) * c.carr_freq) >> 29;
    int mix[2] = {level * kCos[p], -level * kSin[p]};

    // prompt epoch, dumps before this sample is added
    const size_t now = hist.size() - 1;
    if (hist[now - prompt_delay(c)].epoch) {
      uint64_t abs_sample = uint64_t(k) * 8 + i;
      ch.prim_cnt = (ch.prim_cnt + 1) & 0xffff;
      if (((ch.track_cnt + 1) & 0xff) == c.track_len) {
        Record r{};
        r.seq = ch.track_seq;
        r.blk = k;
        r.ofs = uint32_t(i);
        for (int a = 0; a < track_arms; a++)
          for (int q = 0; q < 2; q++) {
            r.vals[a][q] = ch.acc[a][q];
            ch.acc[a][q] = 0;
          }
        ch.recs[0].push_back(r);
        ch.track_seq = (ch.track_seq + 1) & 0xffff;
        ch.track_cnt = 0;
        dumped = true;
        if (ch.meas_armed && ch.meas_code_valid) ch.meas_dumped = true;
        ch.cov.track_dumps++;
        ch.cov.pe_ofs_dump[i]++;
        if (ch.cov.have_last_dump) ch.cov.interval[uint32_t(abs_sample - ch.cov.last_dump_sample)]++;
        ch.cov.last_dump_sample = abs_sample;
        ch.cov.have_last_dump = true;
      } else {
        ch.track_cnt = (ch.track_cnt + 1) & 0xff;
      }
      // the small build has no data stream and ignores data_en
      if (c.data_en && g_num_arms > 3) {
        if (((ch.data_cnt + 1) & 0xff) == c.data_len) {
          Record r{};
          r.seq = ch.data_seq;
          r.blk = k;
          r.ofs = uint32_t(i);
          for (int q = 0; q < 2; q++) {
            r.vals[0][q] = ch.acc[5][q];
            ch.acc[5][q] = 0;
          }
          ch.recs[1].push_back(r);
          ch.cov.data_dumps++;
          ch.data_seq = (ch.data_seq + 1) & 0xffff;
          ch.data_cnt = 0;
        } else {
          ch.data_cnt = (ch.data_cnt + 1) & 0xff;
        }
      }
    }

    // carrier part and primary count at m (interface specification, section 13.1)
    if (ch.meas_armed && k == ch.meas_blk && uint32_t(i) == ch.meas_sample) {
      int64_t total = int64_t(ch.carr_phase) + int64_t(i) * int64_t(int32_t(c.carr_freq));
      MeasRecord r{};
      r.code_valid = ch.meas_code_valid != 0;
      r.chip = ch.meas_chip;
      r.frac = ch.meas_frac;
      r.sec = ch.meas_sec_idx;
      r.prim = ch.prim_cnt;
      r.phase = uint32_t(total);
      r.cycles = uint32_t(int64_t(ch.carr_cycles) + (total >> 32));
      ch.meas_recs.push_back(r);
      ch.meas_code_valid = 0;
      ch.meas_armed = false;
      ch.cov.meas_rec_ofs[i]++;
      if (ch.code_blk == k) ch.cov.meas_same_block++;
      if (ch.prim_cnt != prim_at_start) ch.cov.meas_rec_epoch++;
      if (ch.meas_dumped) ch.cov.meas_dump_between++;
    }

    // products of every arm
    for (int a = 0; a < g_num_arms; a++) {
      const Sample& s = hist[now - arm_delay(c, a)];
      int rep = (g_num_arms > 3 && a == 5) ? s.data : s.track;
      for (int q = 0; q < 2; q++) {
        int64_t sum = int64_t(ch.acc[a][q]) + (rep ? -mix[q] : mix[q]);
        if (sum > 0x7fffff || sum < -0x800000) ch.cov.acc_wraps++;
        ch.acc[a][q] = wrap24(sum);
      }
    }

    // code NCO step into sample i + 1
    uint64_t f = uint64_t(ch.code_frac) + c.code_rate;
    ch.code_frac = uint32_t(f);
    epoch = 0;
    if (f >> 32) {
      bool wrap = (ch.code_chip == c.code_len - 1);
      uint32_t old_word = ch.code_chip / 32;
      ch.code_chip = wrap ? 0 : ch.code_chip + 1;
      if (c.code_src && (old_word / 128) != ((ch.code_chip / 32) / 128) && !wrap) ch.cov.slot_cross++;
      if (!c.code_src) lfsr_step(ch, wrap);
      if (ch.code_chip == 0) {
        epoch = 1;
        if (c.sec_en) ch.sec_idx = (ch.sec_idx + 1 == c.sec_len) ? 0 : ch.sec_idx + 1;
      }
    }
  }
  if (c.code_src && chip_at_start == c.code_len - 2 && ch.code_chip == 0) ch.cov.skip_blocks++;
  ch.epoch_next = uint32_t(epoch);

  // carrier after the block
  int64_t sum = int64_t(ch.carr_phase) + 8 * int64_t(int32_t(c.carr_freq));
  int64_t cycles = sum >> 32;
  ch.carr_cycles = uint32_t(int64_t(ch.carr_cycles) + cycles);
  ch.carr_phase = uint32_t(sum);

  // delay lines hold the 32 samples before the next block
  ch.dline_track = ch.dline_data = ch.dline_epoch = 0;
  for (int j = 0; j < 32; j++) {
    const Sample& s = hist[hist.size() - 32 + j];
    ch.dline_track |= uint32_t(s.track) << j;
    ch.dline_data |= uint32_t(s.data) << j;
    ch.dline_epoch |= uint32_t(s.epoch) << j;
  }
  ch.blk_pos = k + 1;
  if (dumped) ch.run_dump_blocks++;
  ch.last_block_dump = dumped ? 1 : 0;
}

Channel& chan(int id) { return g_chan[id]; }

}  // namespace

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
extern "C" {

void m_init(int seed, int code_words, int num_arms) {
  g_seed = mix64(uint64_t(seed) * 7919 + 17);
  g_num_arms = num_arms;
  g_code.assign(size_t(code_words), 0);
  uint64_t s = g_seed;
  for (auto& w : g_code) {
    s = mix64(s);
    w = uint32_t(s);
  }
  g_chan.clear();
}

int m_sample_word(int band, int blk) { return int(sample_word(band, uint32_t(blk))); }

int m_code_word(int addr) {
  return (addr >= 0 && size_t(addr) < g_code.size()) ? int(g_code[size_t(addr)]) : 0;
}

void m_chan_cfg(int id, const svBitVecVal* fields) {
  Config& c = chan(id).cfg;
  uint32_t* dst[] = {&c.code_len,  &c.code_src,   &c.boc_en,  &c.sec_en,    &c.data_en,
                     &c.a_taps,    &c.a_out,      &c.a_init,  &c.a_short,   &c.b_taps,
                     &c.b_out,     &c.b_init,     &c.b_short, &c.b2_init,   &c.track_slot,
                     &c.data_slot, &c.el,         &c.vv,      &c.track_len, &c.data_len,
                     &c.band,      &c.carr_freq,  &c.code_rate, &c.sec_len, &c.sec_chips[0],
                     &c.sec_chips[1], &c.sec_chips[2], &c.sec_chips[3]};
  for (size_t i = 0; i < sizeof(dst) / sizeof(dst[0]); i++) *dst[i] = fields[i];
}

static uint32_t* dyn_field(Channel& ch, int field) {
  uint32_t* f[] = {&ch.blk_pos,   &ch.carr_phase, &ch.carr_cycles, &ch.code_frac, &ch.code_chip,
                   &ch.epoch_next, &ch.sec_idx,   &ch.track_cnt,   &ch.data_cnt,  &ch.prim_cnt,
                   &ch.track_seq, &ch.data_seq,   &ch.lfsr_a,      &ch.lfsr_b,    &ch.lfsr_b2,
                   &ch.cnt_a,     &ch.cnt_b,      &ch.dline_track, &ch.dline_data, &ch.dline_epoch,
                   &ch.meas_code_valid, &ch.meas_chip, &ch.meas_frac, &ch.meas_sec_idx};
  if (field < 0 || field >= int(sizeof(f) / sizeof(f[0]))) {
    std::fprintf(stderr, "engine_model: bad field %d\n", field);
    std::abort();
  }
  return f[field];
}

void m_set_dyn(int id, int field, int value) { *dyn_field(chan(id), field) = uint32_t(value); }
int m_dyn(int id, int field) { return int(*dyn_field(chan(id), field)); }
void m_set_acc(int id, int arm, int comp, int value) { chan(id).acc[arm][comp] = wrap24(value); }
int m_acc(int id, int arm, int comp) { return chan(id).acc[arm][comp] & 0xffffff; }

// A visit of a channel that is not armed drops a code part left in its row.
void m_run(int id, int nblk) {
  Channel& ch = chan(id);
  ch.run_dump_blocks = 0;
  ch.last_block_dump = 0;
  if (!ch.meas_armed && ch.meas_code_valid) {
    ch.meas_code_valid = 0;
    ch.cov.meas_stale_dropped++;
  }
  const bool code_before = ch.meas_code_valid != 0;
  for (int n = 0; n < nblk; n++) {
    const size_t before = ch.meas_recs.size();
    run_block(ch);
    if (ch.meas_recs.size() > before) {
      if (n == 0) ch.cov.meas_rec_first++;
      if (n == nblk - 1) ch.cov.meas_rec_last++;
      if (code_before) ch.cov.meas_split++;
      if (ch.last_block_dump) ch.cov.meas_rec_dump++;
    }
  }
}

int m_run_dump_blocks(int id) { return chan(id).run_dump_blocks; }
int m_last_block_dump(int id) { return chan(id).last_block_dump; }

void m_meas_arm(int id, int blk, int sample) {
  Channel& ch = chan(id);
  const int back = int(sample) - prompt_delay(ch.cfg);
  ch.meas_armed = true;
  ch.meas_blk = uint32_t(blk);
  ch.meas_sample = uint32_t(sample);
  ch.code_blk = uint32_t(blk) + uint32_t(back >> 3);
  ch.code_ofs = uint32_t(back & 7);
}

// block of the next prompt epoch within max_blocks of the channel position, or
// the position itself when there is none
int m_next_prompt_block(int id, int max_blocks) {
  Channel copy = chan(id);
  for (int n = 0; n < max_blocks; n++) {
    const uint32_t blk = copy.blk_pos;
    const uint32_t prim = copy.prim_cnt;
    run_block(copy);
    if (copy.prim_cnt != prim) return int(blk);
  }
  return int(chan(id).blk_pos);
}

int m_meas_armed(int id) { return chan(id).meas_armed ? 1 : 0; }
int m_meas_count(int id) { return int(chan(id).meas_recs.size()); }

int m_meas_field(int id, int field) {
  const MeasRecord& r = chan(id).meas_recs.front();
  switch (field) {
    case 0: return int(r.chip);
    case 1: return int(r.frac);
    case 2: return int(r.sec);
    case 3: return int(r.prim);
    case 4: return int(r.cycles);
    case 5: return int(r.phase);
    default: return r.code_valid ? 1 : 0;
  }
}

void m_meas_pop(int id) { chan(id).meas_recs.pop_front(); }

int m_rec_count(int id, int stream) { return int(chan(id).recs[stream].size()); }

int m_rec_field(int id, int stream, int field) {
  const Record& r = chan(id).recs[stream].front();
  if (field == 0) return int(r.seq);
  if (field == 1) return int(r.blk);
  if (field == 2) return int(r.ofs);
  int v = field - 3;
  return r.vals[v / 2][v % 2] & 0xffffff;
}

void m_rec_pop(int id, int stream) { chan(id).recs[stream].pop_front(); }

// coverage: 0..7 dumps at prompt offset, 8..15 leading epochs at offset,
// 16 interval count of 256 samples, 17 of 257, 18 wraps, 19 short A, 20 short B,
// 21 code wraps, 22 slot crossings, 23 last word chips, 24 skips, 25 track dumps,
// 26 data dumps, 27..34 code parts at offset, 35..42 records at offset, 43 code
// part and record in different visits, 44 in one block, 45 record in the first
// block of a visit, 46 in the last, 47 on a dump block, 48 after a prompt epoch of its block,
// 49 dump between code part and record, 50 stale code part dropped
int m_cov(int id, int item) {
  Coverage& c = chan(id).cov;
  if (item < 8) return int(c.pe_ofs_dump[item]);
  if (item < 16) return int(c.lead_epoch_ofs[item - 8]);
  if (item >= 27 && item < 35) return int(c.meas_code_ofs[item - 27]);
  if (item >= 35 && item < 43) return int(c.meas_rec_ofs[item - 35]);
  switch (item) {
    case 16: return int(c.interval[256]);
    case 17: return int(c.interval[257]);
    case 18: return int(c.acc_wraps);
    case 19: return int(c.short_a);
    case 20: return int(c.short_b);
    case 21: return int(c.code_wraps);
    case 22: return int(c.slot_cross);
    case 23: return int(c.last_word_chips);
    case 24: return int(c.skip_blocks);
    case 25: return int(c.track_dumps);
    case 26: return int(c.data_dumps);
    case 43: return int(c.meas_split);
    case 44: return int(c.meas_same_block);
    case 45: return int(c.meas_rec_first);
    case 46: return int(c.meas_rec_last);
    case 47: return int(c.meas_rec_dump);
    case 48: return int(c.meas_rec_epoch);
    case 49: return int(c.meas_dump_between);
    case 50: return int(c.meas_stale_dropped);
    default: return 0;
  }
}

}  // extern "C"
