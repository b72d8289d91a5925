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
  tb.wait_idle_or_fail(100000000, "the training step");
  uint64_t elapsed = tb.cycles - start;
  uint64_t cyc = counter(tb, QN_REG_PERF_CYC_LO), mac = counter(tb, QN_REG_PERF_MAC_LO);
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
