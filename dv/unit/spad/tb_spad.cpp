// Scratchpad unit test: random traffic on every port against a shadow memory
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "Vqn_spad.h"
#include "verilated.h"

namespace {

constexpr int kRdPorts = 6;
constexpr int kWrPorts = 4;
constexpr int kPorts = kRdPorts + kWrPorts;
constexpr int kAddrW = 13;
constexpr int kWords = 1 << kAddrW;
constexpr int kWordU32 = 8;
constexpr int kBanks = 16;
constexpr int kRdLat = 4;
constexpr int kMaxWait = kPorts;
constexpr uint64_t kWatchdog = 400000;

using Word = std::vector<uint32_t>;

int bank_of(int addr) {
  return (addr & 15) ^ ((addr >> 4) & 15) ^ ((addr >> 8) & 15) ^ ((addr >> 12) & 1);
}

struct Requester {
  bool active = false;
  int addr = 0;
  Word data = Word(kWordU32, 0);
  int waited = 0;
};

struct Pending {
  uint64_t due;
  int addr;
  Word data;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), mem_(kWords, Word(kWordU32, 0)) {}

  ~Bench() { delete top_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
  }

  // One phase of traffic. pool > 0 limits addresses to a small hot set.
  void run(uint64_t cycles, int rd_pct, int wr_pct, int pool, bool fill) {
    std::vector<int> hot;
    for (int i = 0; i < pool; i++) hot.push_back(rng_() % kWords);
    int fill_next = 0;
    uint64_t end = cycle_ + cycles;
    while (fill || cycle_ < end || busy()) {
      bool issuing = fill || cycle_ < end;
      for (int p = 0; p < kPorts; p++) {
        Requester& r = req_[p];
        if (r.active || !issuing) continue;
        bool is_wr = p >= kRdPorts;
        if (fill) {
          if (!is_wr || fill_next >= kWords) continue;
          r.addr = fill_next++;
        } else {
          int pct = is_wr ? wr_pct : rd_pct;
          if (int(rng_() % 100) >= pct) continue;
          r.addr = pool > 0 ? hot[rng_() % pool] : int(rng_() % kWords);
        }
        for (auto& w : r.data) w = rng_();
        r.active = true;
        r.waited = 0;
      }
      if (fill && fill_next >= kWords && !busy()) break;
      step();
      if (cycle_ > kWatchdog) {
        fail("watchdog expired");
        return;
      }
    }
  }

  int errors() const { return errors_; }
  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }
  int max_wait() const { return max_wait_; }
  uint64_t cycles() const { return cycle_; }

 private:
  bool busy() const {
    for (const auto& r : req_)
      if (r.active) return true;
    for (const auto& q : pending_)
      if (!q.empty()) return true;
    return false;
  }

  void fail(const char* what) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
    errors_++;
  }

  void clear_inputs() {
    top_->rd_req = 0;
    top_->wr_req = 0;
    for (int i = 0; i < (kRdPorts * kAddrW + 31) / 32; i++) top_->rd_addr[i] = 0;
    top_->wr_addr = 0;
    for (int i = 0; i < kWrPorts * kWordU32; i++) top_->wr_data[i] = 0;
  }

  void drive() {
    uint32_t rd_req = 0;
    uint32_t wr_req = 0;
    uint64_t wr_addr = 0;
    for (int i = 0; i < (kRdPorts * kAddrW + 31) / 32; i++) top_->rd_addr[i] = 0;
    for (int p = 0; p < kRdPorts; p++) {
      if (req_[p].active) rd_req |= 1u << p;
      for (int bit = 0; bit < kAddrW; bit++) {
        int pos = p * kAddrW + bit;
        if ((req_[p].addr >> bit) & 1) top_->rd_addr[pos / 32] |= 1u << (pos % 32);
      }
    }
    for (int k = 0; k < kWrPorts; k++) {
      const Requester& r = req_[kRdPorts + k];
      if (r.active) wr_req |= 1u << k;
      wr_addr |= uint64_t(r.addr) << (k * kAddrW);
      for (int i = 0; i < kWordU32; i++) top_->wr_data[k * kWordU32 + i] = r.data[i];
    }
    top_->rd_req = rd_req;
    top_->wr_req = wr_req;
    top_->wr_addr = wr_addr;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  void step() {
    drive();
    top_->eval();

    // read return of this cycle
    for (int p = 0; p < kRdPorts; p++) {
      bool valid = (top_->rd_valid >> p) & 1;
      bool due = !pending_[p].empty() && pending_[p].front().due == cycle_;
      if (valid != due) {
        fail(valid ? "read data without a grant 4 cycles before" : "read data missing");
        std::printf("  port %d\n", p);
      }
      if (valid && due) {
        const Pending& e = pending_[p].front();
        for (int i = 0; i < kWordU32; i++) {
          if (top_->rd_data[p * kWordU32 + i] != e.data[i]) {
            fail("read data mismatch");
            std::printf("  port %d addr 0x%04x word %d got %08x want %08x\n", p, e.addr, i,
                        top_->rd_data[p * kWordU32 + i], e.data[i]);
            break;
          }
        }
      }
      if (due) pending_[p].pop_front();
    }

    // grants of this cycle
    uint32_t rd_gnt = top_->rd_gnt;
    uint32_t wr_gnt = top_->wr_gnt;
    int bank_grants[kBanks] = {0};
    for (int p = 0; p < kPorts; p++) {
      Requester& r = req_[p];
      bool is_wr = p >= kRdPorts;
      bool gnt = is_wr ? ((wr_gnt >> (p - kRdPorts)) & 1) : ((rd_gnt >> p) & 1);
      if (gnt && !r.active) {
        fail("grant without request");
        continue;
      }
      if (!r.active) continue;
      if (!gnt) {
        r.waited++;
        if (r.waited > max_wait_) max_wait_ = r.waited;
        if (r.waited >= kMaxWait) fail("request starved");
        continue;
      }
      bank_grants[bank_of(r.addr)]++;
      if (is_wr) {
        mem_[r.addr] = r.data;
        writes_++;
      } else {
        pending_[p].push_back({cycle_ + kRdLat, r.addr, mem_[r.addr]});
        reads_++;
      }
      r.active = false;
    }
    for (int b = 0; b < kBanks; b++)
      if (bank_grants[b] > 1) fail("two grants in one bank");

    // Reads granted this cycle saw memory before this cycle's writes. Same address means same
    // bank, so a read and a write of one address are never granted together.
    tick();
    cycle_++;
  }

  Vqn_spad* top_ = new Vqn_spad;
  std::mt19937 rng_;
  std::vector<Word> mem_;
  Requester req_[kPorts];
  std::deque<Pending> pending_[kRdPorts];
  uint64_t cycle_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
  int max_wait_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 20240611;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed = uint32_t(std::strtoul(seed_arg + 6, nullptr, 0));
  std::printf("seed %u\n", seed);
  Bench bench(seed);
  bench.reset();

  // fill, then uniform, hot-set and saturated traffic
  bench.run(0, 0, 100, 0, true);
  bench.run(20000, 50, 50, 0, false);
  bench.run(20000, 70, 70, 24, false);
  bench.run(20000, 100, 100, 6, false);
  bench.run(20000, 100, 100, 0, false);
  bench.run(10000, 30, 90, 3, false);

  std::printf("cycles %llu reads %llu writes %llu max wait %d\n",
              (unsigned long long)bench.cycles(), (unsigned long long)bench.reads(),
              (unsigned long long)bench.writes(), bench.max_wait());
  if (bench.errors()) {
    std::printf("FAIL tb_spad: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS tb_spad\n");
  return 0;
}
