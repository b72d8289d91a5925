// Writeback tile store unit test: transposed groups and passed vectors against a model of the
// transpose, with stalls, and the output rate of back-to-back groups
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "Vqn_wb_transpose.h"
#include "verilated.h"

namespace {

#ifndef TB_N
#define TB_N 16
#endif

#ifndef TB_META_W
#define TB_META_W 20
#endif

constexpr int kN = TB_N;
constexpr int kPhases = 4;
constexpr int kPhaseW = 2;
constexpr uint32_t kMetaMask = (1u << TB_META_W) - 1;
constexpr uint32_t kFullAll = kN == 32 ? 0xFFFFFFFFu : (1u << kN) - 1;
constexpr uint64_t kWatchdog = 20000;

struct Vec {
  int line = 0;
  int phase = 0;
  uint32_t data[kN] = {};
  uint32_t full = 0;
  uint32_t meta = 0;
  bool transpose = false;
  bool combine = false;
  bool group_end = false;
};

enum Kind { kWide, kCombine, kPass };

struct Knobs {
  int en_low_pct;
  int gap_pct;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {}
  ~Bench() { delete top_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->en = 1;
    top_->in_valid = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
  }

  // Queues a group and the vectors it must produce. A transposed group comes as the sequencer
  // sends it, line N-1 first and phase 3 first within a line, and leaves column by column in the
  // same order with every lane full.
  void add_group(Kind kind, int pass_count = 0) {
    if (kind == kPass) {
      for (int i = 0; i < pass_count; i++) {
        Vec v = random_vec();
        v.line = rnd(kN);
        v.phase = rnd(kPhases);
        v.combine = rnd(2);
        v.group_end = rnd(2);
        inputs_.push_back(v);
        expected_.push_back(v);
      }
      passed_ += pass_count;
      return;
    }

    bool combine = kind == kCombine;
    int phase_first = combine ? 0 : kPhases - 1;
    std::vector<Vec> rows;
    for (int line = kN - 1; line >= 0; line--) {
      for (int phase = phase_first; phase >= 0; phase--) {
        Vec v = random_vec();
        v.line = line;
        v.phase = phase;
        v.transpose = true;
        v.combine = combine;
        v.group_end = line == 0 && phase == 0;
        rows.push_back(v);
      }
    }
    inputs_.insert(inputs_.end(), rows.begin(), rows.end());

    auto row_at = [&](int line, int phase) -> const Vec& {
      return rows[(kN - 1 - line) * (phase_first + 1) + (phase_first - phase)];
    };
    for (int line = kN - 1; line >= 0; line--) {
      for (int phase = phase_first; phase >= 0; phase--) {
        Vec out;
        out.line = line;
        out.phase = phase;
        out.full = kFullAll;
        out.meta = row_at(line, phase).meta;
        for (int lane = 0; lane < kN; lane++) {
          const Vec& row = row_at(lane, phase);
          out.data[lane] = ((row.full >> line) & 1) ? row.data[line] : 0u;
        }
        expected_.push_back(out);
      }
    }
    groups_[kind]++;
  }

  // Runs until every queued vector has left the output.
  void run(const Knobs& k) {
    knobs_ = k;
    uint64_t idle = 0;
    first_out_ = last_out_ = 0;
    outputs_ = 0;
    while (!expected_.empty()) {
      bool out = step();
      idle = out ? 0 : idle + 1;
      if (idle > kWatchdog) fail("no output for too long");
      if (errors_ > 20) break;
    }
    if (presented_ || !inputs_.empty()) fail("vectors left at the input");
    for (int i = 0; i < 8; i++) {
      if (step()) fail("output beyond the expected vectors");
    }
  }

  // cycles from the first output of the last run to its last output, both counted
  uint64_t span() const { return outputs_ ? last_out_ - first_out_ + 1 : 0; }
  uint64_t outputs() const { return outputs_; }
  int errors() const { return errors_; }
  uint64_t cycles() const { return cycle_; }
  uint64_t passed() const { return passed_; }
  int groups(Kind kind) const { return groups_[kind]; }

  void fail(const char* what) {
    errors_++;
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
  }

 private:
  uint32_t rnd(uint32_t n) { return n ? uint32_t(rng_() % n) : 0; }

  Vec random_vec() {
    Vec v;
    uint32_t full_pct = rnd(4) == 0 ? 30 : 90;
    for (int lane = 0; lane < kN; lane++) {
      v.data[lane] = uint32_t(rng_());
      if (rnd(100) < full_pct) v.full |= 1u << lane;
    }
    v.meta = uint32_t(rng_()) & kMetaMask;
    return v;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  // An offered vector stays on the input until it is taken, as the combine stage holds it.
  void drive() {
    bool en = rnd(100) >= uint32_t(knobs_.en_low_pct);
    top_->en = en;
    if (!presented_ && !inputs_.empty() && rnd(100) >= uint32_t(knobs_.gap_pct)) presented_ = true;
    top_->in_valid = presented_;
    if (presented_) {
      const Vec& v = inputs_.front();
      top_->in_transpose = v.transpose;
      top_->in_combine = v.combine;
      top_->in_group_end = v.group_end;
      top_->in_index = uint32_t(v.line << kPhaseW | v.phase);
      for (int lane = 0; lane < kN; lane++) top_->in_data[lane] = v.data[lane];
      top_->in_full = v.full;
      top_->in_meta = v.meta;
    } else {
      top_->in_transpose = rnd(2);
      top_->in_combine = rnd(2);
      top_->in_group_end = rnd(2);
      top_->in_index = rnd(kN * kPhases);
      for (int lane = 0; lane < kN; lane++) top_->in_data[lane] = uint32_t(rng_());
      top_->in_full = uint32_t(rng_()) & kFullAll;
      top_->in_meta = uint32_t(rng_()) & kMetaMask;
    }
  }

  // The next stage takes the output register at every cycle with en high.
  bool check_output() {
    if (!top_->en || !top_->out_valid) return false;
    if (expected_.empty()) {
      fail("unexpected output");
      return true;
    }
    const Vec& e = expected_.front();
    uint32_t index = uint32_t(e.line << kPhaseW | e.phase);
    bool ok = top_->out_index == index && top_->out_full == e.full && top_->out_meta == e.meta;
    for (int lane = 0; lane < kN; lane++) ok = ok && top_->out_data[lane] == e.data[lane];
    if (!ok) {
      char what[160];
      std::snprintf(what, sizeof what,
                    "output %llu: index %u full %x meta %x, expected index %u full %x meta %x",
                    (unsigned long long)total_outputs_, unsigned(top_->out_index),
                    unsigned(top_->out_full), unsigned(top_->out_meta), index, e.full, e.meta);
      fail(what);
      for (int lane = 0; lane < kN; lane++) {
        if (top_->out_data[lane] != e.data[lane])
          std::printf("  lane %d: %08x, expected %08x\n", lane, top_->out_data[lane], e.data[lane]);
      }
    }
    expected_.pop_front();
    if (outputs_ == 0) first_out_ = cycle_;
    last_out_ = cycle_;
    outputs_++;
    total_outputs_++;
    return true;
  }

  bool step() {
    drive();
    top_->eval();
    bool out = check_output();
    if (presented_ && top_->en && top_->in_ready) {
      inputs_.pop_front();
      presented_ = false;
    }
    tick();
    cycle_++;
    return out;
  }

  Vqn_wb_transpose* top_ = new Vqn_wb_transpose;
  std::mt19937 rng_;
  Knobs knobs_{0, 0};
  std::deque<Vec> inputs_;
  std::deque<Vec> expected_;
  bool presented_ = false;
  uint64_t cycle_ = 0;
  uint64_t first_out_ = 0, last_out_ = 0, outputs_ = 0, total_outputs_ = 0;
  uint64_t passed_ = 0;
  int groups_[3] = {};
  int errors_ = 0;
};

// Lines a group reads out, one a cycle. The vectors of a group that follows at full rate come in
// while the previous group is read, so the output stays busy from the first read to the last.
constexpr int kWideLines = kN * kPhases;
constexpr int kCombineLines = kN;

void check_span(Bench& bench, const char* what, uint64_t expected_outputs) {
  std::printf("%s: %llu vectors in %llu cycles\n", what, (unsigned long long)bench.outputs(),
              (unsigned long long)bench.span());
  if (bench.outputs() != expected_outputs) bench.fail("wrong output count");
  if (bench.span() != bench.outputs()) bench.fail("bubble in back-to-back groups");
}

void random_groups(Bench& bench, std::mt19937& rng, int count) {
  for (int i = 0; i < count; i++) {
    int pick = int(rng() % 100);
    if (pick < 45) bench.add_group(kWide);
    else if (pick < 75) bench.add_group(kCombine);
    else bench.add_group(kPass, 1 + int(rng() % (2 * kN)));
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 5;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 0));
  std::printf("seed %u\n", seed);
  Bench bench(seed);
  std::mt19937 rng(seed + 1);
  bench.reset();

  Knobs full_rate{0, 0};
  Knobs stalls{25, 30};
  Knobs heavy{60, 10};
  Knobs gaps{5, 70};

  // Full rate: wide groups, then combine groups, each filling while the one before is read, and
  // passed vectors right behind them. The first combine read meets the last row it depends on.
  bench.add_group(kWide);
  bench.add_group(kWide);
  bench.add_group(kWide);
  bench.add_group(kCombine);
  bench.add_group(kCombine);
  bench.add_group(kCombine);
  bench.add_group(kPass, 2 * kN);
  bench.run(full_rate);
  check_span(bench, "back-to-back groups", 3 * kWideLines + 3 * kCombineLines + 2 * kN);

  // a lone group and a lone passed vector
  bench.add_group(kCombine);
  bench.run(full_rate);
  bench.add_group(kPass, 1);
  bench.run(full_rate);

  // random mixes with stalls on both sides
  random_groups(bench, rng, 120);
  bench.run(stalls);
  random_groups(bench, rng, 60);
  bench.run(heavy);
  random_groups(bench, rng, 60);
  bench.run(gaps);
  random_groups(bench, rng, 120);
  bench.run(full_rate);

  std::printf("cycles %llu, wide groups %d, combine groups %d, passed vectors %llu\n",
              (unsigned long long)bench.cycles(), bench.groups(kWide), bench.groups(kCombine),
              (unsigned long long)bench.passed());
  if (bench.errors()) {
    std::printf("FAIL tb_wbt: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS tb_wbt\n");
  return 0;
}
