// Register file wrapper test: write, read with one cycle latency, read data held while re is low
#include <cstdint>
#include <cstdio>
#include <random>

#include "Vqn_ram_rf.h"
#include "verilated.h"

namespace {

#ifndef TB_AW
#define TB_AW 6
#endif

#ifndef TB_DW
#define TB_DW 64
#endif

constexpr int kWords = 1 << TB_AW;
constexpr uint64_t kDataMask = TB_DW == 64 ? ~uint64_t(0) : (uint64_t(1) << TB_DW) - 1;

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    top_->clk = 0;
    top_->we = 0;
    top_->re = 0;
    top_->eval();
  }
  ~Bench() { delete top_; }

  // One clock edge with the given ports. The model reads before it writes, and a read of the
  // word being written is never asked for.
  void cycle(bool we, int waddr, uint64_t wdata, bool re, int raddr) {
    top_->we = we;
    top_->waddr = waddr;
    top_->wdata = wdata & kDataMask;
    top_->re = re;
    top_->raddr = raddr;
    top_->eval();
    if (re) rdata_ = mem_[raddr];
    if (we) {
      mem_[waddr] = wdata & kDataMask;
      written_[waddr] = true;
    }
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    if (rdata_valid_ || re) {
      rdata_valid_ = true;
      if (uint64_t(top_->rdata) != rdata_) {
        errors_++;
        std::printf("ERROR: read data %016llx, expected %016llx\n",
                    (unsigned long long)top_->rdata, (unsigned long long)rdata_);
      }
    }
  }

  uint64_t value() { return ((uint64_t(rng_()) << 32) | rng_()) & kDataMask; }
  int rnd(int n) { return int(rng_() % uint32_t(n)); }
  bool written(int addr) const { return written_[addr]; }
  int errors() const { return errors_; }

 private:
  Vqn_ram_rf* top_ = new Vqn_ram_rf;
  std::mt19937 rng_;
  uint64_t mem_[kWords] = {};
  bool written_[kWords] = {};
  uint64_t rdata_ = 0;
  bool rdata_valid_ = false;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(3);

  // fill every word, then read it back
  for (int a = 0; a < kWords; a++) bench.cycle(true, a, bench.value(), false, 0);
  for (int a = kWords - 1; a >= 0; a--) bench.cycle(false, 0, 0, true, a);

  // Hold: read one word, then rewrite it and its neighbours with re low. The old value stays on
  // rdata until the next read.
  bench.cycle(false, 0, 0, true, 5);
  for (int i = 0; i < 6; i++) bench.cycle(true, 3 + i % 4, bench.value(), false, 5);
  bench.cycle(false, 0, 0, false, 9);
  bench.cycle(false, 0, 0, true, 5);

  // a read and a write of different words in the same cycle
  for (int i = 0; i < 32; i++) {
    int waddr = bench.rnd(kWords);
    int raddr = (waddr + 1 + bench.rnd(kWords - 1)) % kWords;
    bench.cycle(true, waddr, bench.value(), true, raddr);
  }

  // random traffic with idle read cycles
  for (int i = 0; i < 4000; i++) {
    bool we = bench.rnd(3) != 0;
    bool re = bench.rnd(3) != 0;
    int waddr = bench.rnd(kWords);
    int raddr = bench.rnd(kWords);
    if (we && re && waddr == raddr) raddr = (raddr + 1) % kWords;
    bench.cycle(we, waddr, bench.value(), re, raddr);
  }

  if (bench.errors()) {
    std::printf("FAIL tb_ram_rf: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS tb_ram_rf\n");
  return 0;
}
