// Array utilization over a training step and a 200-step training run against NumPy

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <cstdlib>
#include <string>
#include <sys/stat.h>
#include <unistd.h>
#include <vector>

#include "qn_npy.h"
#include "qn_tb.h"
#include "qn_train.h"

namespace {

uint64_t counter(Harness& tb, uint32_t lo_offset) {
  uint32_t lo = tb.apb->read(lo_offset);
  return (uint64_t(tb.apb->read(lo_offset + 4)) << 32) | lo;
}

struct Sample {
  uint64_t cycle, mac;
};

// Where the cycles of util_step go. Every array pass of the step has the same number of active
// MACs, so the sampled PERF_MAC tells which pass owns each sample interval. An interval without
// MACs on a pass boundary is array idle time and is charged to the gap after that pass.
void util_breakdown(Harness& tb, const std::vector<Sample>& samples) {
  using namespace util;
  static const char* const kinds[3] = {"CONV_FWD", "CONV_WGRAD", "CONV_BWD"};
  constexpr uint64_t kValid = kSize * kK - 2;
  constexpr uint64_t kPassMacs = uint64_t(kChannels) * kChannels * kValid * kValid;
  constexpr uint64_t kPasses = 3 * kImages;
  constexpr double kSlots = double(QN_ARRAY_DIM) * QN_ARRAY_DIM;
  uint64_t pass_cycles[3] = {}, gap_cycles[3] = {}, head = 0, tail = 0, stalls = 0;

  for (size_t i = 1; i < samples.size(); i++) {
    uint64_t span = samples[i].cycle - samples[i - 1].cycle;
    uint64_t done = samples[i - 1].mac / kPassMacs;
    bool boundary = samples[i - 1].mac % kPassMacs == 0;
    if (samples[i].mac > samples[i - 1].mac && done < kPasses)
      pass_cycles[done % 3] += span;
    else if (!boundary)
      stalls += span;
    else if (done == 0)
      head += span;
    else if (done >= kPasses)
      tail += span;
    else
      gap_cycles[(done - 1) % 3] += span;
  }

  char text[200];
  for (int kind = 0; kind < 3; kind++) {
    snprintf(text, sizeof text,
             "%s: %u passes, %" PRIu64 " cycles, utilization %.3f within the passes, then %" PRIu64
             " cycles of array idle after them",
             kinds[kind], kImages, pass_cycles[kind],
             pass_cycles[kind] ? double(kImages * kPassMacs) / (kSlots * pass_cycles[kind]) : 0.0,
             gap_cycles[kind]);
    tb.note(text);
  }
  snprintf(text, sizeof text,
           "array idle %" PRIu64 " cycles before the first pass, %" PRIu64
           " after the last (COMMIT, stores), %" PRIu64 " inside passes",
           head, tail, stalls);
  tb.note(text);
  snprintf(text, sizeof text, "PERF_MAC at the end %" PRIu64 ", %" PRIu64 " passes of %" PRIu64,
           samples.back().mac, kPasses, kPassMacs);
  tb.note(text);
}

}  // namespace

// One training step of a 16-to-16 channel 3x3 layer over 16 images (see qn_train.h).
QN_TEST(util_step) {
  using namespace util;
  tb.watchdog = 200000000;
  tb.setup_ring(kRingBase, 8);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecordMem));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecordMem >> 32));
  tb.store_region(kRecordMem, 32);
  tb.store_region(kOutMem, 0x200000);
  write_data(tb);
  tb.enable();
  tb.push(prologue());
  tb.wait_idle_or_fail(1000000, "the loads");
  tb.run_model();
  std::vector<QnCmd> cmds = step();

  tb.write_reg(QN_REG_PERF_CTRL, 1);
  uint64_t start = tb.cycles;
  tb.push(cmds);

  // same idle rule as wait_idle, with PERF_MAC sampled at every poll
  std::vector<Sample> samples = {{0, 0}};
  int quiet = 0;
  while (quiet < 2) {
    if (tb.cycles - start > 100000000)
      tb.check(false, "engine still busy 100000000 cycles after the training step (STATUS " +
                          std::to_string(tb.status()) + ")");
    tb.run_cycles(32);
    bool busy = tb.status() & QN_STAT_BUSY;
    samples.push_back({tb.cycles - start, counter(tb, QN_REG_PERF_MAC_LO)});
    quiet = (!busy && tb.mem->idle()) ? quiet + 1 : 0;
  }
  uint64_t elapsed = tb.cycles - start;
  uint64_t cyc = counter(tb, QN_REG_PERF_CYC_LO), mac = counter(tb, QN_REG_PERF_MAC_LO);
  uint64_t array_busy = counter(tb, QN_REG_PERF_BUSY_LO);
  tb.run_model();
  tb.check(!(tb.model->apb_read(QN_REG_H_FLAGS) & QN_HF_SKIPPED), "the model skipped the step");
  tb.check_all();

  double utilization = cyc ? double(mac) / (double(QN_ARRAY_DIM) * QN_ARRAY_DIM * cyc) : 0.0;
  char text[200];
  snprintf(text, sizeof text,
           "training step over 16 images: PERF_CYC %" PRIu64 ", PERF_MAC %" PRIu64
           ", %" PRIu64 " cycles, utilization %.3f",
           cyc, mac, elapsed, utilization);
  tb.note(text);
  snprintf(text, sizeof text, "PERF_BUSY %" PRIu64 ", array sequencer busy in %.3f of PERF_CYC",
           array_busy, cyc ? double(array_busy) / double(cyc) : 0.0);
  tb.note(text);
  util_breakdown(tb, samples);
  tb.check(utilization >= 0.75, "utilization below the 75% target");
}

// 200 training steps of the network of qn_train.h, bit-exact against the model, with the loss
// curve against a float64 NumPy run from the same weights and data.
QN_TEST(train200) {
  using namespace train;
  tb.watchdog = 400000000;
  tb.setup_ring(kRingBase, 8);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecordMem));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecordMem >> 32));
  tb.write_reg(QN_REG_REC_LOG2, 4);
  tb.store_region(kRecordMem, 32u << 4);
  tb.store_region(kOutputsMem, 128ull * kSteps);
  tb.store_region(kFinalMem, 0x20000);
  Params params = write_data(tb);
  tb.enable();
  tb.push(prologue());

  uint64_t start = tb.cycles;
  for (uint32_t index = 0; index < kSteps; index++) {
    tb.push(step(index));
    if (index % 20 == 19) {
      tb.wait_idle_or_fail(20000000, "step " + std::to_string(index));
      tb.run_model();
      tb.check_regs();
      tb.note("step " + std::to_string(index) + " done at " +
              std::to_string((tb.cycles - start) / (index + 1)) + " cycles a step");
    }
  }
  tb.push(epilogue());
  tb.wait_idle_or_fail(20000000, "the final stores");
  tb.run_model();
  tb.check(tb.apb->read(QN_REG_STEP_COUNT) == kSteps, "STEP_COUNT after the run");
  tb.check_all();

  auto read = [&](uint64_t addr, void* data, size_t bytes) { tb.mem->read(addr, data, bytes); };
  std::vector<double> curve = losses(read, kSteps);
  std::string dir = "build/tb/train200_n" + std::to_string(QN_ARRAY_DIM) + "_" +
                    std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  std::string failed = numpy_check(dir, params, read, curve);
  tb.check(failed.empty(), "loss curve differs from NumPy: " + failed);
}
