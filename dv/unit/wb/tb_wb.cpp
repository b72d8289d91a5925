// Writeback unit test: descriptors, drained vectors, mode B columns, vector and update words in,
// scratchpad writes, screening and completions checked against a model of the writeback rules
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vqn_wb.h"
#include "Vqn_wb___024root.h"
#include "verilated.h"

namespace {

#ifndef TB_N
#define TB_N 16
#endif

constexpr int kN = TB_N;
constexpr int kLanes = 16;
constexpr int kPhases = 4;
constexpr int kWordU32 = 8;
constexpr int kAddrMask = 0x1FFF;
constexpr int kArrRegionTop = 4096;
constexpr int kVecRegion = 4096;
constexpr int kUpdRegion = 6144;
constexpr int kRegionSize = 2048;
constexpr int kPortA0 = 0;
constexpr int kPortV = 2;
constexpr int kWbPorts = 3;
constexpr int kFmtBf16 = 0;
constexpr int kFmtFp32 = 1;
constexpr int kFmtRaw = 2;
constexpr uint32_t kFp32Qnan = 0x7FC00000u;
constexpr uint16_t kBf16Qnan = 0x7FC0u;
constexpr int kOvfExp = 56;
constexpr uint64_t kWatchdog = 2000000;
constexpr int kModeBRegion = 2560;
constexpr int kModeBSpan = 1400;
constexpr int kColumnCredits = 2;
constexpr int kWordCredits = 16;
constexpr int kBothDoneMin = 3;

constexpr int log2_of(int n) { return n <= 1 ? 0 : 1 + log2_of(n / 2); }

// a mode B slot comes out of the column trees this many cycles after it was issued, and the
// distributor issues it only after the column's header
constexpr int kModeBLatency = 9 + 4 * log2_of(kN) + 1;

// The distributor reports a FC_BWD command done 4 log2 N + 1 cycles after its last mode B slot,
// and the next one loads the stationary registers of N rows before its first slot.
constexpr int kModeBCommandGap = 4 * log2_of(kN) + 1 + kN;

enum Source { kSrcArr, kSrcVec, kSrcUpd };

// numerics
float as_float(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

uint32_t as_bits(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

bool is_nan32(uint32_t b) { return ((b >> 23) & 0xFF) == 0xFF && (b & 0x7FFFFF) != 0; }

uint32_t fp32_add(uint32_t a, uint32_t b) {
  volatile float fa = as_float(a);
  volatile float fb = as_float(b);
  volatile float s = fa + fb;
  uint32_t r = as_bits(s);
  return is_nan32(r) ? kFp32Qnan : r;
}

uint16_t f32_to_bf16(uint32_t b) {
  if (is_nan32(b)) return kBf16Qnan;
  uint32_t rounded = b + 0x7FFFu + ((b >> 16) & 1u);
  return uint16_t(rounded >> 16);
}

struct Value {
  bool full;
  uint32_t bits;
};

// empty operands are skipped, two empty operands stay empty
Value combine2(Value x, Value y) {
  if (!x.full) return y;
  if (!y.full) return x;
  return {true, fp32_add(x.bits, y.bits)};
}

struct Screen {
  bool numeric = false;
  int nonfinite = 0;
  bool overflow = false;
};

Screen screen_word(const uint32_t* w, int fmt, bool grad, int ls_exp) {
  Screen s;
  if (fmt != kFmtBf16 && fmt != kFmtFp32) return s;
  s.numeric = true;
  int bound = kOvfExp + 127 + ls_exp;
  int values = fmt == kFmtBf16 ? 16 : 8;
  for (int i = 0; i < values; i++) {
    int field;
    if (fmt == kFmtBf16) {
      uint32_t v = (w[i / 2] >> (16 * (i % 2))) & 0xFFFF;
      field = (v >> 7) & 0xFF;
    } else {
      field = (w[i] >> 23) & 0xFF;
    }
    if (field == 0xFF) s.nonfinite++;
    else if (grad && field >= bound) s.overflow = true;
  }
  return s;
}

struct Desc {
  uint64_t after_mode_b = 0;
  int base, row_stride, phase_stride;
  bool fp32;
  int words, rows, phases, cols;
  int lane_tile = 0;
  bool complete = true;
  bool combine, discard, grad, last;
  bool transpose = false;
  int tag;
};

struct DrainVec {
  uint32_t data[kN];
  uint32_t full;
  uint64_t after_mode_b = 0;
};

// One mode B word column of FC_BWD: up to 16 features of up to N images. Vectors come group by
// group, each holding one feature's sums for the N images, and the words at C come image by image.
struct BColumn {
  int base, stride, feats, cols, groups;
  bool fp32, acc, first, last;
  int tag;
  std::vector<std::vector<uint32_t>> vecs;
  std::vector<std::vector<uint32_t>> old_words;
  uint64_t after_descs = 0;
  uint64_t after_drains = 0;
  uint64_t head_cycle = 0;
  int written = 0;
  uint64_t first_write = 0, last_write = 0;
};

struct ExpWrite {
  int addr;
  uint32_t data[kWordU32];
  int cmd;
  Source src;
  int fmt;
  bool grad;
  int column = -1;
};

struct Cmd {
  int tag;
  int outstanding = 0;
  bool closed = false;
  bool mode_b = false;
  bool done = false;
  uint64_t last_grant = 0;
};

struct WordIn {
  int addr;
  uint32_t data[kWordU32];
  int fmt;
  bool grad, last;
  int tag;
};

struct Knobs {
  int groups_per_cmd_max;
  int arr_gap_pct;
  int desc_delay_max;
  int vec_pct;
  int upd_pct;
  int grant_pct[kWbPorts];
  int freeze_port;
  int special_pct;
  bool fp32_two_words;
  int transpose_pct;
};

struct BKnobs {
  int fp32_pct;
  int acc_pct;
  int partial_pct;
  int vec_gap_pct;
  int channel_pct;
  bool command_gap = true;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {}
  ~Bench() { delete top_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->upd_wb_ls_exp = uint8_t(ls_exp_);
    top_->arr_wb_b_valid = 0;
    top_->dist_wb_b_valid = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
  }

  void set_ls_exp(int e) { ls_exp_ = e; }

  // Generates traffic, runs it to completion and checks everything was written. Mode B commands
  // are placed at random among the mode A commands.
  void run(int array_cmds, int vec_cmds, int upd_words, const Knobs& k, int b_cmds = 0,
           const BKnobs& bk = BKnobs{}) {
    knobs_ = k;
    bknobs_ = bk;
    int a_left = array_cmds, b_left = b_cmds;
    while (a_left + b_left > 0) {
      if (b_left > 0 && (a_left == 0 || rnd(a_left + b_left) < b_left)) {
        gen_b_cmd();
        b_left--;
      } else {
        gen_array_cmd();
        a_left--;
      }
    }
    for (int c = 0; c < vec_cmds; c++) gen_vec_cmd();
    for (int i = 0; i < upd_words; i++) gen_upd_word();
    uint64_t start = cycle_;
    while (!idle()) {
      step();
      if (cycle_ - start > kWatchdog) {
        fail("watchdog expired");
        dump_state();
        break;
      }
      if (errors_ > 50) break;
    }
    for (int i = 0; i < 8; i++) step();
    if (!exp_.empty()) fail("expected writes never happened");
  }

  // FC_BWD pairs for a run without the command gap. The older command of a pair ends in the
  // group adders and the younger one takes fewer groups and 1 to 16 features, so at N < 16 some
  // pairs finish two columns in the same cycle.
  void gen_b_pairs() {
    int max_groups = kN == 16 ? 0 : 3;
    for (int older = std::min(1, max_groups); older <= max_groups; older++) {
      for (int younger = 0; younger <= std::max(0, older - 1); younger++) {
        for (int features = 1; features <= 16; features++) {
          add_b_cmd(rnd(2), false, kN, 16, (older + 1) * kN);
          add_b_cmd(rnd(2), false, kN, features, (younger + 1) * kN);
        }
      }
    }
  }

  int errors() const { return errors_; }

  // cycles in which both tiles of the mode B buffer were set, counted by the bound checker
  int both_tiles_done() const {
    return top_->rootp->qn_wb__DOT__u_b__DOT__u_chk__DOT__same_cycle;
  }

  void dump_state() const {
    std::printf("  descriptors %zu (taken %llu), drains %zu (taken %llu), expected addresses %zu\n",
                descs_.size(), (unsigned long long)descs_taken_, drains_.size(),
                (unsigned long long)drains_taken_, exp_.size());
    std::printf("  mode B columns %zu, headers sent %zu, vectors of column %zu at %zu, words of "
                "column %zu at %zu, credits %d and %d, vectors sent %llu\n",
                b_cols_.size(), b_head_next_, b_vec_col_, b_vec_idx_, b_word_col_, b_word_idx_,
                b_col_credits_, b_word_credits_, (unsigned long long)b_vecs_sent_);
    if (b_vec_col_ < b_cols_.size()) {
      const BColumn& col = b_cols_[b_vec_col_];
      std::printf("  column: feats %d cols %d groups %d fp32 %d acc %d last %d, waits for %llu "
                  "descriptors and %llu drains\n",
                  col.feats, col.cols, col.groups, col.fp32, col.acc, col.last,
                  (unsigned long long)col.after_descs, (unsigned long long)col.after_drains);
    }
    if (!descs_.empty())
      std::printf("  next descriptor waits for %llu mode B vectors\n",
                  (unsigned long long)descs_.front().first.after_mode_b);
    std::printf("  open commands (tag, mode, writes owed):");
    for (size_t j = arr_next_done_; j < arr_cmds_.size() && j < arr_next_done_ + 8; j++)
      std::printf(" (%d %c %d%s)", arr_cmds_[j].tag, arr_cmds_[j].mode_b ? 'B' : 'A',
                  arr_cmds_[j].outstanding, arr_cmds_[j].done ? " done" : "");
    std::printf("\n  write requests 0x%x\n", unsigned(top_->wb_spad_wr_req));
  }

  // drained vectors accepted per cycle since the last call
  // Lowest write rate of a mode B column since the last call, in words a cycle from its first
  // write to its last
  double column_rate() {
    double rate = 1.0;
    for (; b_rated_ < b_cols_.size(); b_rated_++) {
      const BColumn& col = b_cols_[b_rated_];
      if (col.written < 2) continue;
      rate = std::min(rate, double(col.written - 1) / double(col.last_write - col.first_write));
    }
    return rate;
  }

  double drain_rate() {
    double rate = accepted_ > 1 ? double(accepted_ - 1) / double(last_accept_ - first_accept_) : 0;
    accepted_ = 0;
    return rate;
  }
  void report() const {
    std::printf("cycles %llu array words %llu vector words %llu update words %llu\n",
                (unsigned long long)cycle_, (unsigned long long)arr_writes_,
                (unsigned long long)vec_writes_, (unsigned long long)upd_writes_);
    std::printf("array commands %d vector commands %d nonfinite %llu overflow cycles %llu\n",
                arr_done_, vec_done_, (unsigned long long)nonfinite_seen_,
                (unsigned long long)overflow_seen_);
    std::printf("mode B commands %d columns %d (FP32 %d, ACC %d, partial %d), words %llu, "
                "completions ahead of an older mode B command %d\n",
                b_cmds_, int(b_cols_.size()), b_fp32_cols_, b_acc_cols_, b_partial_cols_,
                (unsigned long long)b_words_, b_passed_);
  }

 private:
  void fail(const char* what) {
    if (errors_ < 30) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
    errors_++;
  }

  int rnd(int n) { return int(rng_() % uint32_t(n)); }

  uint32_t random_value() {
    int kind = rnd(100);
    if (kind < knobs_.special_pct) {
      switch (rnd(6)) {
        case 0: return 0x7F800000u | (rnd(2) << 31);
        case 1: return 0x7FC00000u;
        case 2: return 0x7F800001u | (rng_() & 0x3FFFFF);
        case 3: return rng_() & 0x807FFFFFu;
        case 4: return 0x80000000u;
        default: return 0x7F7FFFFFu | (rnd(2) << 31);
      }
    }
    // exponents spread over a wide range, a quarter of them next to the overflow bound
    int bound = kOvfExp + 127 + ls_exp_;
    uint32_t exp_field = 100 + rnd(120);
    if (rnd(4) == 0 && bound >= 3 && bound <= 254) exp_field = uint32_t(bound - 2 + rnd(4));
    return (uint32_t(rnd(2)) << 31) | (exp_field << 23) | (rng_() & 0x7FFFFF);
  }

  void add_expected(int addr, const uint32_t* data, int cmd, Source src, int fmt, bool grad) {
    ExpWrite w;
    w.addr = addr & kAddrMask;
    std::memcpy(w.data, data, sizeof(w.data));
    w.cmd = cmd;
    w.src = src;
    w.fmt = fmt;
    w.grad = grad;
    exp_[w.addr].push_back(w);
    if (src == kSrcArr) arr_cmds_[cmd].outstanding++;
    if (src == kSrcVec) vec_cmds_[cmd].outstanding++;
  }

  // lane values of one result vector, lanes at or past the limit and empty lanes +0
  static void vector_bits(int limit, const Value* lanes, uint32_t* lane_bits) {
    for (int c = 0; c < kN; c++) {
      uint32_t v = (lanes[c].full && c < limit) ? lanes[c].bits : 0u;
      lane_bits[c] = is_nan32(v) ? kFp32Qnan : v;
    }
  }

  // Result vectors of one swap group by (row, phase). A combine group has one per row, kept at
  // phase 0, and a phase past the count enters the combine as empty.
  struct Results {
    Value v[kN][kPhases][kN];
  };

  static Results group_results(const Desc& d, const std::vector<DrainVec>& vecs) {
    Results res{};
    auto at = [&](int row, int phase) -> const DrainVec& {
      return vecs[(kN - 1 - row) * kPhases + (kPhases - 1 - phase)];
    };
    for (int row = 0; row < kN; row++) {
      for (int l = 0; l < kN; l++) {
        if (d.combine) {
          Value a[kPhases];
          for (int q = 0; q < kPhases; q++) {
            const DrainVec& v = at(row, q);
            a[q] = {((v.full >> l) & 1) && q < d.phases, v.data[l]};
          }
          res.v[row][0][l] = combine2(combine2(a[0], a[1]), combine2(a[2], a[3]));
        } else {
          for (int p = 0; p < kPhases; p++) {
            const DrainVec& v = at(row, p);
            res.v[row][p][l] = {bool((v.full >> l) & 1), v.data[l]};
          }
        }
      }
    }
    return res;
  }

  // Words of one group as (line, phase) keys in write order, highest first. A line is a row, or
  // a column when transposed, and its lane values fill lane_tile × N onwards. Without combine the
  // column count of a transposed group limits only its last phase.
  using WordLanes = std::map<int, std::vector<uint32_t>, std::greater<int>>;

  static void group_words(const Desc& d, const Results& res, WordLanes& words) {
    int limit = d.transpose ? d.rows : d.cols;
    for (int line = kN - 1; line >= 0; line--) {
      for (int p = kPhases - 1; p >= 0; p--) {
        if (d.combine ? p != 0 : p >= d.phases) continue;
        bool whole = d.transpose && !d.combine && p != d.phases - 1;
        int lines = whole ? kN : d.transpose ? d.cols : d.rows;
        if (line >= lines) continue;
        Value lanes[kN];
        for (int l = 0; l < kN; l++) lanes[l] = d.transpose ? res.v[l][p][line] : res.v[line][p][l];
        uint32_t bits[kN];
        vector_bits(limit, lanes, bits);
        std::vector<uint32_t>& w = words[line * kPhases + p];
        if (w.empty()) w.assign(kLanes, 0u);
        for (int l = 0; l < kN; l++) w[d.lane_tile * kN + l] = bits[l];
      }
    }
  }

  void emit_group(const Desc& d, const WordLanes& words, int cmd) {
    for (auto& [key, lanes] : words) {
      int line = key / kPhases, p = key % kPhases;
      int addr = d.base + line * d.row_stride + (d.combine ? 0 : p * d.phase_stride);
      emit_word(d, addr, lanes.data(), cmd);
      if (d.fp32 && d.words == 2) {
        uint32_t word[kWordU32];
        for (int i = 0; i < 8; i++) word[i] = lanes[8 + i];
        add_expected(addr + 1, word, cmd, kSrcArr, kFmtFp32, d.grad);
      }
    }
  }

  void emit_word(const Desc& d, int addr, const uint32_t* lane_bits, int cmd) {
    uint32_t word[kWordU32];
    if (d.fp32) {
      for (int i = 0; i < 8; i++) word[i] = lane_bits[i];
      add_expected(addr, word, cmd, kSrcArr, kFmtFp32, d.grad);
    } else {
      for (int i = 0; i < 8; i++)
        word[i] = uint32_t(f32_to_bf16(lane_bits[2 * i])) |
                  (uint32_t(f32_to_bf16(lane_bits[2 * i + 1])) << 16);
      add_expected(addr, word, cmd, kSrcArr, kFmtBf16, d.grad);
    }
  }

  // drained vectors of one swap group, (row N-1, phase 3) first
  std::vector<DrainVec> gen_drains() {
    std::vector<DrainVec> vecs(kN * kPhases);
    for (auto& v : vecs) {
      uint32_t full_pct = rnd(3) == 0 ? 30 : 85;
      v.full = 0;
      for (int l = 0; l < kN; l++) {
        bool full = uint32_t(rnd(100)) < full_pct;
        v.full |= uint32_t(full) << l;
        v.data[l] = full ? random_value() : 0u;
      }
      v.after_mode_b = b_vecs_generated_;
      drains_.push_back(v);
      drains_generated_++;
    }
    return vecs;
  }

  // Narrow array: the tiles of one word come as consecutive groups with the same addresses, and
  // the group that completes the word writes it. The tiles split the columns, or the rows when
  // transposed.
  void gen_narrow_groups(int cmd, int groups) {
    for (int g = 0; g < groups; g++) {
      Desc d;
      d.base = rnd(1024);
      d.row_stride = rnd(8) == 0 ? 0 : rnd(64);
      d.phase_stride = rnd(64);
      d.fp32 = knobs_.fp32_two_words || rnd(2);
      d.words = 1;
      d.rows = rnd(5) == 0 ? rnd(kN + 1) : kN;
      d.cols = rnd(5) == 0 ? rnd(kN + 1) : kN;
      d.phases = rnd(5) == 0 ? rnd(5) : 4;
      d.combine = !knobs_.fp32_two_words && rnd(3) == 0;
      d.discard = !knobs_.fp32_two_words && rnd(10) == 0;
      d.transpose = rnd(100) < knobs_.transpose_pct;
      d.grad = rnd(2);
      d.tag = arr_cmds_[cmd].tag;
      int max_tiles = (d.fp32 ? 8 : kLanes) / kN;
      int tiles = rnd(4) == 0 ? 1 + rnd(max_tiles) : max_tiles;

      WordLanes words;
      for (int t = 0; t < tiles; t++) {
        d.lane_tile = t;
        d.complete = t == tiles - 1;
        if (d.transpose) d.rows = rnd(4) == 0 ? rnd(kN + 1) : kN;
        else d.cols = rnd(4) == 0 ? rnd(kN + 1) : kN;
        d.last = g == groups - 1 && d.complete;
        d.after_mode_b = b_vecs_generated_;
        descs_.push_back({d, uint64_t(rnd(knobs_.desc_delay_max + 1))});
        descs_generated_++;
        std::vector<DrainVec> vecs = gen_drains();
        if (!d.discard) group_words(d, group_results(d, vecs), words);
      }
      emit_group(d, words, cmd);
    }
  }

  void gen_array_cmd() {
    int cmd = int(arr_cmds_.size());
    Cmd c;
    c.tag = arr_tag_;
    arr_tag_ = (arr_tag_ + 1) % 8;
    arr_cmds_.push_back(c);
    int groups = 1 + rnd(knobs_.groups_per_cmd_max);
    if (kN < kLanes) {
      gen_narrow_groups(cmd, groups);
      arr_cmds_[cmd].closed = true;
      return;
    }
    for (int g = 0; g < groups; g++) {
      Desc d;
      d.base = rnd(1024);
      d.row_stride = rnd(8) == 0 ? 0 : rnd(64);
      d.phase_stride = rnd(64);
      d.fp32 = knobs_.fp32_two_words || rnd(2);
      d.words = knobs_.fp32_two_words ? 2 : (d.fp32 ? 1 + rnd(2) : rnd(4));
      d.rows = rnd(5) == 0 ? rnd(17) : 16;
      d.phases = rnd(5) == 0 ? rnd(5) : 4;
      d.cols = rnd(4) == 0 ? rnd(17) : 16;
      d.combine = !knobs_.fp32_two_words && rnd(3) == 0;
      d.discard = !knobs_.fp32_two_words && rnd(10) == 0;
      d.transpose = rnd(100) < knobs_.transpose_pct;
      d.grad = rnd(2);
      d.last = g == groups - 1;
      d.tag = c.tag;
      d.after_mode_b = b_vecs_generated_;
      descs_.push_back({d, uint64_t(rnd(knobs_.desc_delay_max + 1))});
      descs_generated_++;
      std::vector<DrainVec> vecs = gen_drains();
      if (d.discard) continue;
      WordLanes words;
      group_words(d, group_results(d, vecs), words);
      emit_group(d, words, cmd);
    }
    arr_cmds_[cmd].closed = true;
  }

  // array sums carry only the canonical NaN
  uint32_t array_value() {
    uint32_t v = random_value();
    return is_nan32(v) ? kFp32Qnan : v;
  }

  // FC_BWD of a random shape
  void gen_b_cmd() {
    bool fp32 = rnd(100) < bknobs_.fp32_pct;
    bool acc = fp32 && rnd(100) < bknobs_.acc_pct;
    // partial shapes, half of them next to a word or tile edge
    static const int kEdgeFeatures[] = {1, 7, 8, 9, 15, 17, 24, 25, 31, 33};
    static const int kEdgeImages[] = {1, 2, kN - 1, kN == 16 ? 16 : kN + 1,
                                      kN == 16 ? 9 : 2 * kN - 1};
    bool partial = rnd(100) < bknobs_.partial_pct;
    bool edge = rnd(2);
    int images = !partial ? 16 : edge ? kEdgeImages[rnd(5)] : 1 + rnd(16);
    int features = !partial ? 16 * (1 + rnd(2)) : edge ? kEdgeFeatures[rnd(10)] : 1 + rnd(40);
    int neurons = partial ? 1 + rnd(16) : 16;
    add_b_cmd(fp32, acc, images, features, neurons);
  }

  // FC_BWD: columns of N images by 16 features, image tiles outermost
  void add_b_cmd(bool fp32, bool acc, int images, int features, int neurons) {
    int cmd = int(arr_cmds_.size());
    Cmd c;
    c.tag = arr_tag_;
    c.mode_b = true;
    arr_tag_ = (arr_tag_ + 1) % 8;
    arr_cmds_.push_back(c);
    b_cmds_++;

    int groups = kN == 16 ? 0 : (neurons + kN - 1) / kN - 1;
    int stride = (features + (fp32 ? 7 : 15)) / (fp32 ? 8 : 16);
    int base = kModeBRegion + rnd(kModeBSpan - 16 * stride);
    int tiles = (images + kN - 1) / kN;
    int blocks = (features + 15) / 16;

    for (int t = 0; t < tiles; t++) {
      for (int b = 0; b < blocks; b++) {
        BColumn col;
        col.feats = std::min(16, features - 16 * b);
        col.cols = std::min(kN, images - kN * t);
        col.groups = groups;
        col.fp32 = fp32;
        col.acc = acc;
        col.first = t == 0 && b == 0;
        col.last = t == tiles - 1 && b == blocks - 1;
        col.tag = c.tag;
        col.stride = stride;
        col.base = base + kN * t * stride + b * (fp32 ? 2 : 1);
        col.after_descs = descs_generated_;
        col.after_drains = drains_generated_;
        for (int v = 0; v < (groups + 1) * col.feats; v++) {
          std::vector<uint32_t> lanes(kN);
          for (auto& x : lanes) x = array_value();
          col.vecs.push_back(lanes);
        }
        expect_column(col, cmd);
        b_vecs_generated_ += col.vecs.size();
        b_fp32_cols_ += col.fp32;
        b_acc_cols_ += col.acc;
        b_partial_cols_ += col.feats < 16 || col.cols < kN;
        b_cols_.push_back(col);
      }
    }
    arr_cmds_[cmd].closed = true;
  }

  // Group sums add as ((T0 + T1) + (T2 + T3)) with missing groups empty, then the word at C is
  // added. Features past the column's count are written as +0.
  void expect_column(BColumn& col, int cmd) {
    int words = col.fp32 && col.feats > 8 ? 2 : 1;
    for (int n = 0; n < col.cols; n++) {
      uint32_t sums[16] = {};
      for (int f = 0; f < col.feats; f++) {
        Value t[4] = {};
        for (int g = 0; g <= col.groups; g++) t[g] = {true, col.vecs[g * col.feats + f][n]};
        sums[f] = combine2(combine2(t[0], t[1]), combine2(t[2], t[3])).bits;
      }
      for (int h = 0; h < words; h++) {
        std::vector<uint32_t> old(kWordU32, 0u);
        if (col.acc) {
          for (auto& x : old) x = random_value();
          col.old_words.push_back(old);
        }
        uint32_t word[kWordU32] = {};
        for (int j = 0; j < (col.fp32 ? 8 : 16); j++) {
          int f = (col.fp32 ? 8 * h : 0) + j;
          if (f >= col.feats) continue;
          uint32_t v = col.acc ? fp32_add(old[j], sums[f]) : sums[f];
          if (col.fp32) word[j] = v;
          else word[j / 2] |= uint32_t(f32_to_bf16(v)) << (16 * (j % 2));
        }
        add_expected(col.base + n * col.stride + h, word, cmd, kSrcArr,
                     col.fp32 ? kFmtFp32 : kFmtBf16, true);
        exp_[(col.base + n * col.stride + h) & kAddrMask].back().column = int(b_cols_.size());
        b_words_++;
      }
    }
  }

  void gen_vec_cmd() {
    int cmd = int(vec_cmds_.size());
    Cmd c;
    c.tag = vec_tag_;
    vec_tag_ = (vec_tag_ + 1) % 8;
    vec_cmds_.push_back(c);
    int words = 1 + rnd(6);
    for (int i = 0; i < words; i++) {
      WordIn w;
      w.addr = kVecRegion + rnd(kRegionSize);
      w.fmt = rnd(3);
      w.grad = rnd(2);
      w.last = i == words - 1;
      w.tag = c.tag;
      for (int j = 0; j < kWordU32; j++) {
        if (w.fmt == kFmtFp32) {
          w.data[j] = random_value();
        } else {
          w.data[j] = (random_value() >> 16) | (random_value() & 0xFFFF0000u);
        }
      }
      vec_words_.push_back(w);
      add_expected(w.addr, w.data, cmd, kSrcVec, w.fmt, w.grad);
    }
    vec_cmds_[cmd].closed = true;
  }

  void gen_upd_word() {
    WordIn w;
    w.addr = kUpdRegion + rnd(kRegionSize);
    w.fmt = rnd(3);
    w.grad = false;
    w.last = false;
    w.tag = 0;
    for (int j = 0; j < kWordU32; j++) w.data[j] = random_value();
    upd_words_.push_back(w);
    add_expected(w.addr, w.data, 0, kSrcUpd, kFmtRaw, false);
  }

  bool idle() const {
    if (!descs_.empty() || !drains_.empty() || !vec_words_.empty() || !upd_words_.empty())
      return false;
    if (!exp_.empty()) return false;
    if (b_vec_col_ < b_cols_.size() || b_head_next_ < b_cols_.size()) return false;
    for (size_t i = arr_next_done_; i < arr_cmds_.size(); i++) return false;
    for (size_t i = vec_next_done_; i < vec_cmds_.size(); i++) return false;
    return true;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  void drive() {
    top_->upd_wb_ls_exp = uint8_t(ls_exp_);

    // Descriptors, some held back to let vectors arrive first. Descriptors and drained vectors
    // wait for the mode B vectors of earlier commands.
    bool desc_valid = !descs_.empty() && descs_.front().second == 0 &&
                      descs_.front().first.after_mode_b <= b_vecs_sent_;
    top_->dist_wb_desc_valid = desc_valid;
    if (!descs_.empty()) {
      const Desc& d = descs_.front().first;
      top_->dist_wb_desc_base = d.base;
      top_->dist_wb_desc_row_stride = d.row_stride;
      top_->dist_wb_desc_phase_stride = d.phase_stride;
      top_->dist_wb_desc_fp32 = d.fp32;
      top_->dist_wb_desc_words = d.words;
      top_->dist_wb_desc_rows = d.rows;
      top_->dist_wb_desc_phases = d.phases;
      top_->dist_wb_desc_cols = d.cols;
      top_->dist_wb_desc_lane_tile = d.lane_tile;
      top_->dist_wb_desc_complete = d.complete;
      top_->dist_wb_desc_combine = d.combine;
      top_->dist_wb_desc_transpose = d.transpose;
      top_->dist_wb_desc_discard = d.discard;
      top_->dist_wb_desc_grad = d.grad;
      top_->dist_wb_desc_last = d.last;
      top_->dist_wb_desc_tag = d.tag;
    }

    // drained vectors with random gaps, held until accepted
    if (!arr_valid_ && !drains_.empty() && drains_.front().after_mode_b <= b_vecs_sent_ &&
        rnd(100) >= knobs_.arr_gap_pct)
      arr_valid_ = true;
    top_->arr_wb_valid = arr_valid_;
    if (!drains_.empty()) {
      const DrainVec& v = drains_.front();
      for (int l = 0; l < kN; l++) top_->arr_wb_data[l] = v.data[l];
      top_->arr_wb_full = v.full;
    }

    drive_mode_b();

    if (!vec_valid_ && !vec_words_.empty() && rnd(100) < knobs_.vec_pct) vec_valid_ = true;
    top_->vec_wb_valid = vec_valid_;
    if (!vec_words_.empty()) {
      const WordIn& w = vec_words_.front();
      top_->vec_wb_addr = w.addr;
      for (int j = 0; j < kWordU32; j++) top_->vec_wb_data[j] = w.data[j];
      top_->vec_wb_fmt = w.fmt;
      top_->vec_wb_grad = w.grad;
      top_->vec_wb_last = w.last;
      top_->vec_wb_tag = w.tag;
    }

    if (!upd_valid_ && !upd_words_.empty() && rnd(100) < knobs_.upd_pct) upd_valid_ = true;
    top_->upd_wb_valid = upd_valid_;
    if (!upd_words_.empty()) {
      const WordIn& w = upd_words_.front();
      top_->upd_wb_addr = w.addr;
      for (int j = 0; j < kWordU32; j++) top_->upd_wb_data[j] = w.data[j];
      top_->upd_wb_fmt = w.fmt;
    }
    top_->spad_wb_wr_gnt = 0;
  }

  // One header or word at C a cycle on the distributor channel, each within its credits. A column's
  // words and vectors follow its header, and its vectors come with random gaps after the tree
  // latency. A mode B command waits for the mode A traffic of earlier commands, and its vectors
  // keep the command gap of the distributor after those of the previous mode B command unless the
  // knobs drop it.
  void drive_mode_b() {
    top_->dist_wb_b_valid = 0;
    top_->dist_wb_b_head = 0;
    top_->arr_wb_b_valid = 0;
    while (b_word_col_ < b_cols_.size() && b_word_idx_ >= b_cols_[b_word_col_].old_words.size()) {
      b_word_col_++;
      b_word_idx_ = 0;
    }
    bool head_ok = b_head_next_ < b_cols_.size() && b_col_credits_ > 0 &&
                   descs_taken_ >= b_cols_[b_head_next_].after_descs;
    bool word_ok = b_word_col_ < b_head_next_ && b_word_credits_ > 0;
    if ((head_ok || word_ok) && rnd(100) < bknobs_.channel_pct) {
      if (head_ok && (!word_ok || rnd(2))) {
        BColumn& col = b_cols_[b_head_next_];
        top_->dist_wb_b_valid = 1;
        top_->dist_wb_b_head = 1;
        top_->dist_wb_b_base = col.base;
        top_->dist_wb_b_stride = col.stride;
        top_->dist_wb_b_feats = col.feats;
        top_->dist_wb_b_cols = col.cols;
        top_->dist_wb_b_groups = col.groups;
        top_->dist_wb_b_fp32 = col.fp32;
        top_->dist_wb_b_acc = col.acc;
        top_->dist_wb_b_last = col.last;
        top_->dist_wb_b_tag = col.tag;
        col.head_cycle = cycle_;
        b_head_next_++;
        b_col_credits_--;
      } else {
        const std::vector<uint32_t>& old = b_cols_[b_word_col_].old_words[b_word_idx_];
        top_->dist_wb_b_valid = 1;
        for (int j = 0; j < kWordU32; j++) top_->dist_wb_b_data[j] = old[j];
        b_word_idx_++;
        b_word_credits_--;
      }
    }

    if (b_vec_col_ < b_head_next_) {
      const BColumn& col = b_cols_[b_vec_col_];
      bool due = cycle_ >= col.head_cycle + kModeBLatency && drains_taken_ >= col.after_drains;
      if (bknobs_.command_gap && col.first && b_vec_idx_ == 0 && b_vecs_sent_ > 0)
        due = due && cycle_ >= b_last_vector_ + kModeBCommandGap;
      if (due && rnd(100) >= bknobs_.vec_gap_pct) {
        top_->arr_wb_b_valid = 1;
        b_last_vector_ = cycle_;
        for (int l = 0; l < kN; l++) top_->arr_wb_b_data[l] = col.vecs[b_vec_idx_][l];
        b_vecs_sent_++;
        if (++b_vec_idx_ == col.vecs.size()) {
          b_vec_col_++;
          b_vec_idx_ = 0;
        }
      }
    }
  }

  // Commands complete in order, except that younger mode A commands may pass mode B commands,
  // because a mode B fence waits for every mode A fence the writeback has been promised.
  void complete_array(int tag) {
    size_t i = arr_next_done_;
    for (size_t j = arr_next_done_; j < arr_cmds_.size(); j++) {
      const Cmd& open = arr_cmds_[j];
      if (open.done) continue;
      if (open.tag == tag) {
        if (j == arr_next_done_ || !open.mode_b) i = j;
        break;
      }
      if (!open.mode_b) break;
    }
    if (i >= arr_cmds_.size()) {
      fail("array completion without a command");
      return;
    }
    Cmd& c = arr_cmds_[i];
    if (c.tag != tag || !c.closed || c.outstanding != 0) {
      fail(c.tag != tag ? "array completion tag out of order"
                        : "array completion before its last write");
      std::printf("  tag %d, open commands (tag, mode, writes owed):", tag);
      for (size_t j = arr_next_done_; j < arr_cmds_.size() && j < arr_next_done_ + 6; j++)
        std::printf(" (%d %c %d%s)", arr_cmds_[j].tag, arr_cmds_[j].mode_b ? 'B' : 'A',
                    arr_cmds_[j].outstanding, arr_cmds_[j].done ? " done" : "");
      std::printf("\n");
    }
    if (i != arr_next_done_) b_passed_++;
    c.done = true;
    arr_done_++;
    while (arr_next_done_ < arr_cmds_.size() && arr_cmds_[arr_next_done_].done) arr_next_done_++;
  }

  void check_outputs() {
    // screening and update reports lag the grants by one cycle
    if (top_->wb_upd_scr_words != prev_scr_.words || top_->wb_upd_scr_nonfinite != prev_scr_.nf ||
        bool(top_->wb_upd_scr_overflow) != prev_scr_.ovf) {
      fail("screening report differs");
      std::printf("  words %d/%d nonfinite %d/%d overflow %d/%d\n", top_->wb_upd_scr_words,
                  prev_scr_.words, top_->wb_upd_scr_nonfinite, prev_scr_.nf,
                  top_->wb_upd_scr_overflow, prev_scr_.ovf);
    }
    nonfinite_seen_ += top_->wb_upd_scr_nonfinite;
    overflow_seen_ += top_->wb_upd_scr_overflow;
    if (bool(top_->wb_upd_written) != prev_upd_granted_) fail("wb_upd_written differs");

    if (top_->wb_cmd_arr_done) complete_array(top_->wb_cmd_arr_tag);

    // credits come back one cycle late to the distributor side of this bench
    if (top_->wb_dist_b_credit) {
      if (b_col_credits_ >= kColumnCredits) fail("column credit without a column");
      else b_col_credits_++;
    }
    if (top_->wb_dist_b_word_credit) {
      if (b_word_credits_ >= kWordCredits) fail("word credit without a word at C");
      else b_word_credits_++;
    }
    if (top_->wb_cmd_vec_done) {
      if (vec_next_done_ >= vec_cmds_.size()) {
        fail("vector completion without a command");
      } else {
        const Cmd& c = vec_cmds_[vec_next_done_];
        if (c.tag != top_->wb_cmd_vec_tag) fail("vector completion tag out of order");
        if (c.outstanding != 0) fail("vector completion before its last write");
        if (cycle_ > c.last_grant + 2) fail("vector completion late");
        vec_next_done_++;
        vec_done_++;
      }
    }
    for (size_t i = vec_next_done_; i < vec_cmds_.size(); i++) {
      const Cmd& c = vec_cmds_[i];
      if (c.outstanding == 0 && cycle_ > c.last_grant + 2) {
        fail("vector completion missing");
        vec_next_done_++;
      }
      break;
    }
  }

  void grant_and_check() {
    uint32_t req = top_->wb_spad_wr_req;
    uint32_t gnt = 0;
    for (int p = 0; p < kWbPorts; p++) {
      if (!((req >> p) & 1)) continue;
      if (freeze_left_ > 0 && p == knobs_.freeze_port) continue;
      if (rnd(100) < knobs_.grant_pct[p]) gnt |= 1u << p;
    }
    if (freeze_left_ > 0) freeze_left_--;
    else if (knobs_.freeze_port >= 0 && rnd(400) == 0) freeze_left_ = 20 + rnd(60);
    top_->spad_wb_wr_gnt = gnt;
    top_->eval();

    Scr scr;
    bool upd_granted = false;
    for (int p = 0; p < kWbPorts; p++) {
      if (!((gnt >> p) & 1)) continue;
      int addr = int((top_->wb_spad_wr_addr >> (13 * p)) & kAddrMask);
      uint32_t data[kWordU32];
      for (int j = 0; j < kWordU32; j++) data[j] = top_->wb_spad_wr_data[p * kWordU32 + j];
      auto it = exp_.find(addr);
      if (it == exp_.end()) {
        fail("unexpected write");
        std::printf("  port %d addr 0x%04x\n", p, addr);
        continue;
      }
      ExpWrite e = it->second.front();
      it->second.pop_front();
      if (it->second.empty()) exp_.erase(it);
      bool arr_port = p < kPortV;
      if (arr_port != (e.src == kSrcArr)) fail("write on the wrong port");
      if (std::memcmp(data, e.data, sizeof(data)) != 0) {
        fail("write data mismatch");
        std::printf("  port %d addr 0x%04x src %d fmt %d\n", p, addr, int(e.src), e.fmt);
        for (int j = 0; j < kWordU32; j++) std::printf("   %08x %08x\n", data[j], e.data[j]);
      }
      if (e.src != kSrcUpd) {
        Screen s = screen_word(e.data, e.fmt, e.grad, ls_exp_);
        scr.words += s.numeric;
        scr.nf += s.nonfinite;
        scr.ovf = scr.ovf || s.overflow;
      }
      if (e.column >= 0) {
        BColumn& col = b_cols_[e.column];
        if (col.written++ == 0) col.first_write = cycle_;
        col.last_write = cycle_;
      }
      if (e.src == kSrcArr) {
        arr_cmds_[e.cmd].outstanding--;
        arr_writes_++;
      } else if (e.src == kSrcVec) {
        vec_cmds_[e.cmd].outstanding--;
        vec_cmds_[e.cmd].last_grant = cycle_;
        vec_writes_++;
      } else {
        upd_granted = true;
        upd_writes_++;
      }
    }
    prev_scr_ = scr;
    prev_upd_granted_ = upd_granted;
  }

  void handshakes() {
    if (top_->dist_wb_desc_valid && top_->wb_dist_desc_ready) {
      descs_.pop_front();
      descs_taken_++;
    }
    if (!descs_.empty() && descs_.front().second > 0) descs_.front().second--;
    if (arr_valid_ && top_->wb_arr_ready) {
      if (accepted_ == 0) first_accept_ = cycle_;
      accepted_++;
      last_accept_ = cycle_;
      drains_.pop_front();
      drains_taken_++;
      arr_valid_ = false;
    }
    if (vec_valid_ && top_->wb_vec_ready) {
      vec_words_.pop_front();
      vec_valid_ = false;
    }
    if (upd_valid_ && top_->wb_upd_ready) {
      upd_words_.pop_front();
      upd_valid_ = false;
    }
  }

  void step() {
    drive();
    top_->eval();
    check_outputs();
    grant_and_check();
    handshakes();
    tick();
    cycle_++;
  }

  struct Scr {
    int words = 0;
    int nf = 0;
    bool ovf = false;
  };

  Vqn_wb* top_ = new Vqn_wb;
  std::mt19937 rng_;
  Knobs knobs_{};
  BKnobs bknobs_{};
  int ls_exp_ = 16;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::deque<std::pair<Desc, uint64_t>> descs_;
  std::deque<DrainVec> drains_;
  std::deque<WordIn> vec_words_;
  std::deque<WordIn> upd_words_;
  std::map<int, std::deque<ExpWrite>> exp_;
  std::vector<Cmd> arr_cmds_;
  std::vector<Cmd> vec_cmds_;
  size_t arr_next_done_ = 0;
  size_t vec_next_done_ = 0;
  int arr_tag_ = 0;
  int vec_tag_ = 0;
  bool arr_valid_ = false;
  bool vec_valid_ = false;
  bool upd_valid_ = false;
  int freeze_left_ = 0;
  Scr prev_scr_;
  bool prev_upd_granted_ = false;
  uint64_t accepted_ = 0, first_accept_ = 0, last_accept_ = 0;
  uint64_t arr_writes_ = 0, vec_writes_ = 0, upd_writes_ = 0;
  uint64_t nonfinite_seen_ = 0, overflow_seen_ = 0;
  int arr_done_ = 0, vec_done_ = 0;
  uint64_t descs_generated_ = 0, descs_taken_ = 0;
  uint64_t drains_generated_ = 0, drains_taken_ = 0;
  std::vector<BColumn> b_cols_;
  size_t b_head_next_ = 0;
  size_t b_word_col_ = 0, b_word_idx_ = 0;
  size_t b_vec_col_ = 0, b_vec_idx_ = 0;
  uint64_t b_vecs_generated_ = 0, b_vecs_sent_ = 0, b_last_vector_ = 0;
  int b_col_credits_ = kColumnCredits;
  int b_word_credits_ = kWordCredits;
  int b_cmds_ = 0, b_fp32_cols_ = 0, b_acc_cols_ = 0, b_partial_cols_ = 0, b_passed_ = 0;
  uint64_t b_words_ = 0;
  size_t b_rated_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 11;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 0));
  std::printf("seed %u\n", seed);
  Bench bench(seed);
  bench.reset();

  // full speed, then random stalls everywhere, then one port frozen at times
  Knobs drain{4, 0, 0, 0, 0, {100, 100, 100}, -1, 2, true, 0};
  Knobs drain_transposed{4, 0, 0, 0, 0, {100, 100, 100}, -1, 2, true, 100};
  Knobs fast{3, 0, 0, 100, 100, {100, 100, 100}, -1, 2, false, 30};
  Knobs transposed{3, 0, 10, 50, 50, {100, 100, 100}, -1, 2, false, 100};
  Knobs stalls{3, 30, 80, 40, 40, {50, 60, 40}, -1, 4, false, 40};
  Knobs frozen{2, 10, 20, 70, 70, {90, 90, 80}, 0, 2, false, 40};
  Knobs frozen_odd{2, 10, 20, 70, 70, {100, 100, 100}, 1, 2, false, 40};
  Knobs slow_ports{2, 0, 0, 50, 50, {5, 10, 100}, -1, 2, false, 20};

  // FP32 drain of 16 values a cycle, every grant given
  bench.run(8, 0, 0, drain);
  double rate = bench.drain_rate();
  std::printf("FP32 drain rate %.3f vectors per cycle\n", rate);
  if (rate < 0.99) std::printf("ERROR: FP32 drain not sustained\n");

  // The tile store loses two cycles at every group change.
  bench.run(8, 0, 0, drain_transposed);
  double transposed_rate = bench.drain_rate();
  std::printf("FP32 transposed drain rate %.3f vectors per cycle\n", transposed_rate);
  if (transposed_rate < 0.95) std::printf("ERROR: FP32 transposed drain not sustained\n");

  bench.run(6, 10, 20, fast);
  bench.run(8, 10, 10, transposed);
  bench.set_ls_exp(-40);
  bench.run(10, 30, 40, stalls);
  bench.set_ls_exp(-128);
  bench.run(8, 30, 30, frozen);
  bench.set_ls_exp(127);
  bench.run(6, 20, 20, stalls);
  bench.set_ls_exp(16);
  bench.run(10, 20, 20, fast);

  // Mode B: full columns back to back with every grant, one word a cycle, then partial columns
  // and ACC among mode A commands with stalled, frozen and slow ports
  BKnobs b_full{50, 0, 0, 0, 100};
  BKnobs b_mixed{60, 50, 60, 20, 70};
  BKnobs b_acc{100, 100, 50, 10, 50};
  bench.run(0, 0, 0, drain, 6, b_full);
  double column_rate = bench.column_rate();
  std::printf("mode B column write rate %.3f words per cycle\n", column_rate);
  if (column_rate < 0.99) std::printf("ERROR: mode B column rate not sustained\n");
  bench.run(4, 10, 10, stalls, 8, b_mixed);
  bench.set_ls_exp(-40);
  bench.run(3, 6, 6, frozen, 6, b_acc);
  bench.set_ls_exp(16);
  bench.run(4, 4, 4, fast, 6, b_mixed);
  bench.run(2, 4, 4, frozen, 10, b_full);
  bench.run(2, 0, 0, frozen_odd, 8, b_mixed);
  bench.run(1, 0, 0, slow_ports, 8, b_full);

  // Mode B without the distributor's command gap, first FC_BWD pairs whose columns finish
  // together at N < 16 with every grant given, then random shapes among mode A commands
  BKnobs b_no_gap{50, 0, 0, 0, 100, false};
  BKnobs b_mixed_no_gap{60, 50, 60, 0, 80, false};
  bench.column_rate();  // drops the rates of the stalled runs
  bench.gen_b_pairs();
  bench.run(0, 0, 0, drain, 0, b_no_gap);
  double no_gap_rate = bench.column_rate();
  std::printf("mode B column write rate without the command gap %.3f words per cycle\n",
              no_gap_rate);
  if (no_gap_rate < 0.99) std::printf("ERROR: mode B column rate not sustained without the gap\n");
  bench.run(4, 4, 4, stalls, 12, b_mixed_no_gap);

  // Only the directed pairs reach this case, so we hold it to a floor below N = 16.
  int both_done = bench.both_tiles_done();
  std::printf("mode B columns finished in both tiles in one cycle %d times\n", both_done);
  bool both_missing = kN < 16 && both_done < kBothDoneMin;
  if (both_missing) std::printf("ERROR: too few mode B columns finished in the same cycle\n");

  bench.report();
  if (bench.errors() || rate < 0.99 || transposed_rate < 0.95 || column_rate < 0.99 ||
      no_gap_rate < 0.99 || both_missing) {
    std::printf("FAIL tb_wb: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS tb_wb\n");
  return 0;
}
