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

constexpr uint64_t kRing = 0x00E0000000ull;
constexpr uint64_t kData = 0x00E1000000ull;
constexpr uint64_t kOut = 0x00E8000000ull;
constexpr uint64_t kRecords = 0x00EF000000ull;
constexpr uint32_t kEta = 0x3C23D70Au;  // 0.01

uint64_t counter(Harness& tb, uint32_t lo_offset) {
  uint32_t lo = tb.apb->read(lo_offset);
  return (uint64_t(tb.apb->read(lo_offset + 4)) << 32) | lo;
}

void configure(Harness& tb, uint32_t ring_log2) {
  tb.setup_ring(kRing, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecords >> 32));
  tb.write_reg(QN_REG_REC_LOG2, 4);
  tb.store_region(kRecords, 32u << 4);
}

uint32_t random_fp32(Harness& tb, float scale) {
  return qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(scale))) ^ uint32_t(tb.rng() & 0xFFFF);
}

}  // namespace

// One training step of a 16-to-16 channel 3x3 layer on 32x32 maps over 16 images: forward,
// MSE gradient, weight gradient accumulated over the images, backward data, COMMIT. The input
// and forward buffers alternate between two sets, so image i + 1 can start while image i
// finishes its backward passes.
QN_TEST(util_step) {
  constexpr uint32_t kImages = 16, kChannels = 16, kSize = 32, kK = 3;
  constexpr uint32_t kMapWords = kChannels * kSize * 2, kKernelWords = kChannels * kK * kK;
  constexpr uint32_t kElements = kKernelWords * 16;
  constexpr uint32_t kSpX[2] = {0, 1024}, kSpY[2] = {2048, 3072}, kSpTarget = 4096;
  constexpr uint32_t kSpKernel = 5120, kSpGrad = 5264, kSpTable = 5552, kSpMaster = 6144;
  constexpr uint64_t kKernelMem = kData + 0x400000, kMasterMem = kData + 0x402000;
  constexpr uint64_t kTableMem = kData + 0x404000;
  constexpr uint32_t kMseScale = 0x39800000u;  // 2^-12
  tb.watchdog = 200000000;
  configure(tb, 8);

  // images, targets, kernel with its FP32 masters, table
  std::vector<uint16_t> map(kMapWords * 16);
  for (uint32_t image = 0; image < kImages; image++) {
    for (auto& value : map) value = tb.random_bf16(1.0f);
    tb.write_mem(kData + uint64_t(image) * 0x10000, map.data(), map.size() * 2);
    for (auto& value : map) value = tb.random_bf16(0.5f);
    tb.write_mem(kData + 0x200000 + uint64_t(image) * 0x10000, map.data(), map.size() * 2);
  }
  std::vector<uint32_t> masters(kElements);
  std::vector<uint16_t> kernel(kElements);
  for (uint32_t i = 0; i < kElements; i++) {
    masters[i] = random_fp32(tb, 0.15f);
    float value;
    memcpy(&value, &masters[i], 4);
    kernel[i] = qn_f32_to_bf16(value);
  }
  tb.write_mem(kKernelMem, kernel.data(), kernel.size() * 2);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  uint8_t table[32] = {};
  qn_table_entry(kSpGrad, kSpMaster, kSpKernel, kElements, kEta).bytes(table);
  tb.write_mem(kTableMem, table, sizeof table);
  tb.store_region(kOut, 0x200000);
  tb.enable();

  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kKernelMem, kKernelWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, 2 * kKernelWords),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  tb.wait_idle_or_fail(1000000, "the loads");
  tb.run_model();

  std::vector<QnCmd> cmds = {qn_step_begin()};
  for (uint32_t image = 0; image < kImages; image++) {
    uint32_t x = kSpX[image % 2], y = kSpY[image % 2];
    uint64_t input = kData + uint64_t(image) * 0x10000;
    uint64_t target = kData + 0x200000 + uint64_t(image) * 0x10000;
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, x, input, kMapWords));
    cmds.push_back(qn_conv_fwd(0xF, 1, false, x, kSpKernel, y, kChannels, kChannels, kSize, kSize,
                               kK));
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpTarget, target, kMapWords));
    cmds.push_back(qn_mse_grad({y, false}, {kSpTarget, false}, {kSpTarget, false}, kChannels,
                               kSize, kSize, kMseScale));
    cmds.push_back(qn_conv_wgrad(0xF, 1, x, kSpTarget, kSpGrad, image > 0, kChannels, kChannels,
                                 kSize, kSize, kK));
    cmds.push_back(qn_conv_bwd(0xF, 1, false, kSpTarget, kSpKernel, y, kChannels, kChannels,
                               kSize, kSize, kK));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, y, kOut + uint64_t(image) * 0x10000, kMapWords));
  }
  cmds.push_back(qn_commit(kSpTable, 1));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpMaster, kOut + 0x100000, 2 * kKernelWords));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpKernel, kOut + 0x110000, kKernelWords));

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
           "training step over %u images: PERF_CYC %" PRIu64 ", PERF_MAC %" PRIu64
           ", %" PRIu64 " cycles, utilization %.3f",
           kImages, cyc, mac, elapsed, utilization);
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
