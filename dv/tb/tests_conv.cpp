// Convolution layer tests: training steps in row bands, FP32 forward, speed

#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_tb.h"
#include "qn_conv.h"
#include "qn_npy.h"

namespace {

using namespace conv;

void configure_common(Harness& tb, uint32_t ring_log2) {
  tb.setup_ring(kRingBase, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecordBase));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecordBase >> 32));
  tb.write_reg(QN_REG_REC_LOG2, kRecordLog2);
  tb.write_reg(QN_REG_IRQ_ENABLE, 0x3F);
  tb.store_region(kRecordBase, 32u << kRecordLog2);
}

void run_layer(Harness& tb, int images) {
  configure_common(tb, 6);
  tb.write_reg(QN_REG_LS_INTERVAL, 1);
  write_layer_data(tb, images);
  for (int image = 0; image < images; image++) tb.store_region(output_base(image), kOutputBytes);
  tb.enable();

  std::vector<QnCmd> cmds = layer_prologue();
  for (int image = 0; image < images; image++) {
    std::vector<QnCmd> step = layer_step(image);
    cmds.insert(cmds.end(), step.begin(), step.end());
  }
  tb.note(std::to_string(cmds.size()) + " commands");
  tb.push(cmds);
  tb.wait_idle_or_fail(4000000ull * images, "the layer commands");
  tb.run_model();

  // a skipped step here means the test itself is wrong
  uint32_t flags = tb.model->apb_read(QN_REG_H_FLAGS);
  tb.check(!(flags & QN_HF_SKIPPED), "model skipped a step of the layer test (H_FLAGS " +
                                         std::to_string(flags) + ")");
  tb.check(tb.model->apb_read(QN_REG_STEP_COUNT) == uint32_t(images), "model step count");
  tb.check_all();
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, "STEP_DONE not raised");
  tb.check(tb.top->irq, "irq low with causes pending and enabled");
}

}  // namespace

QN_TEST(conv_layer) {
  tb.watchdog = 20000000;
  run_layer(tb, 2);
}

QN_TEST(conv_layer_long) {
  tb.watchdog = 200000000;
  run_layer(tb, 8);
}

// Forward pass over a whole map with FP32 output, also dumped for the NumPy reference.
QN_TEST(conv_fwd_fp32) {
  tb.watchdog = 20000000;
  configure_common(tb, 6);
  write_layer_data(tb, 1);
  tb.store_region(kFp32Out, kFp32OutBytes);
  tb.enable();

  std::vector<QnCmd> cmds = forward_fp32();
  tb.push(cmds);
  tb.wait_idle_or_fail(4000000, "the FP32 forward pass");
  tb.run_model();

  // every dot product against the float64 reference within its rounding bound
  std::string dir = "build/tb/numpy_n" + std::to_string(QN_ARRAY_DIM) + "_" +
                    std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  std::vector<uint16_t> input(kMapBytes / 2), packed(kKernelWords * 16), kernel(packed.size());
  std::vector<uint32_t> output(kFp32OutBytes / 4);
  tb.mem->read(input_base(0), input.data(), kMapBytes);
  tb.mem->read(kKernelMem, packed.data(), packed.size() * 2);
  tb.mem->read(kFp32Out, output.data(), kFp32OutBytes);
  for (uint32_t co = 0; co < kChannels; co++)
    for (uint32_t tap = 0; tap < kKernelWords; tap++)
      kernel[co * kKernelWords + tap] = packed[tap * 16 + co];
  write_npy(dir + "/x.npy", "<u2", {kChannels, kSize, kSize}, input.data(), kMapBytes);
  write_npy(dir + "/w.npy", "<u2", {kChannels, kChannels, kKernel, kKernel}, kernel.data(),
            kernel.size() * 2);
  write_npy(dir + "/y.npy", "<u4", {kChannels, kSize, kSize}, output.data(), kFp32OutBytes);

  // The NumPy check runs first, so a model mismatch still tells how far off the values are.
  const char* script = "dv/numpy/qn_ref.py";
  std::ifstream probe(script);
  int status = 0;
  std::string command = std::string("python3 ") + script + " check conv_fwd " + dir + "/x.npy " +
                        dir + "/w.npy " + dir + "/y.npy --pad 1 1 1 1";
  if (probe) {
    status = system(command.c_str());
  } else {
    command = "dv/numpy/qn_ref.py is missing";
    status = -1;
  }
  tb.check_all();
  tb.check(status == 0, "NumPy reference disagrees: " + command);
}

QN_TEST(speed) {
  tb.watchdog = 50000000;
  configure_common(tb, 6);
  write_layer_data(tb, 1);
  tb.store_region(kFp32Out, kFp32OutBytes);
  tb.enable();

  tb.push(speed_setup());
  tb.wait_idle_or_fail(2000000, "the speed test loads");

  const int repeats = 8;
  tb.write_reg(QN_REG_PERF_CTRL, 1);
  uint64_t start_cycles = tb.cycles;
  auto start = std::chrono::steady_clock::now();
  // the model runs after the timed window
  std::vector<QnCmd> body = speed_body(repeats);
  for (const auto& cmd : body) tb.model->push_command(Harness::to_model(cmd));
  tb.ring->push(body);
  tb.wait_idle_or_fail(4000000, "the timed convolutions");
  auto stop = std::chrono::steady_clock::now();
  uint64_t cycles = tb.cycles - start_cycles;

  uint32_t cyc_lo = tb.apb->read(QN_REG_PERF_CYC_LO);
  uint64_t busy = (uint64_t(tb.apb->read(QN_REG_PERF_CYC_HI)) << 32) | cyc_lo;
  uint32_t mac_lo = tb.apb->read(QN_REG_PERF_MAC_LO);
  uint64_t macs = (uint64_t(tb.apb->read(QN_REG_PERF_MAC_HI)) << 32) | mac_lo;
  double seconds = std::chrono::duration<double>(stop - start).count();

  tb.run_model();

  uint64_t expected_macs = uint64_t(repeats) * forward_macs();
  char text[256];
  snprintf(text, sizeof text,
           "speed: %" PRIu64 " cycles in %.2f s = %.0f cycles/s (ARRAY_DIM %d), "
           "PERF_CYC %" PRIu64 ", PERF_MAC %" PRIu64 " (expected %" PRIu64 "), utilization %.3f",
           cycles, seconds, cycles / seconds, QN_ARRAY_DIM, busy, macs, expected_macs,
           busy ? double(macs) / (double(QN_ARRAY_DIM) * QN_ARRAY_DIM * busy) : 0.0);
  tb.note(text);
  tb.check_all();
  tb.check(macs == expected_macs, "PERF_MAC differs from the count of active products");
}
