// STEP_SKIPPED latency measured from the scratchpad write that first sets a health flag

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "Vqn_top___024root.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x00C0000000ull;
constexpr uint64_t kData = 0x00C1000000ull;
constexpr uint64_t kOut = 0x00C2000000ull;
constexpr uint64_t kOutBytes = 0x40000;
constexpr uint64_t kRecords = 0x00C3000000ull;
constexpr uint32_t kRecordLog2 = 4;
constexpr uint32_t kAllCauses = 0x3F;
constexpr uint32_t kMaster = 6144;
constexpr uint32_t kSpTable = 4000, kSpCopy = 4001, kSpCleanGrad = 4002;
constexpr uint32_t kEta = 0x3C23D70Au;  // 0.01

// The customer's target. The interface specification asks for 16 cycles.
constexpr int64_t kTarget = 64;
constexpr int64_t kSpecBound = 16;

// write port numbers of qn_spad (QN_SPWR_* in rtl/include/qn_params.vh)
constexpr int kPortDma = 0, kPortArray0 = 1, kPortArray1 = 2, kPortVector = 3;

constexpr uint16_t kBf16Max = 0x7F7F;
constexpr uint16_t kBf16Two = 0x4000;
constexpr uint16_t kBf16Nan = 0x7FC0;

// Scratchpad writes seen on the ports of qn_spad. A write is counted in the cycle its grant is
// high, so it lands at the next rising edge, which is the cycle number recorded.
struct SpadWrites {
  uint32_t word;
  int64_t cycle = -1;
  int port = -1;
  int count = 0;

  void sample(Harness& tb) {
    const auto* root = tb.top->rootp;
    uint32_t fire = root->qn_top__DOT__u_spad__DOT__wr_req & root->qn_top__DOT__u_spad__DOT__wr_gnt;
    uint64_t addresses = root->qn_top__DOT__u_spad__DOT__wr_addr;
    for (int p = 0; p < 4; p++) {
      if (!((fire >> p) & 1)) continue;
      if (((addresses >> (13 * p)) & 0x1FFF) != word) continue;
      cycle = int64_t(tb.cycles) + 1;
      port = p;
      count++;
    }
  }
};

struct Case {
  std::string name;
  std::vector<QnCmd> setup;  // runs before STEP_BEGIN
  std::vector<QnCmd> step;   // the last command writes the flagged word
  uint32_t flagged_word;     // last word of the output
  uint32_t out_words;
  uint32_t cause;
  uint32_t ports;            // write ports that may carry the flagged word
};

void configure(Harness& tb) {
  tb.setup_ring(kRing, 6);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecords >> 32));
  tb.write_reg(QN_REG_REC_LOG2, kRecordLog2);
  tb.store_region(kOut, kOutBytes);
  tb.store_region(kRecords, 32u << kRecordLog2);
  tb.enable();

  // a clean 16-element table entry, so COMMIT has something to decide on
  std::vector<uint32_t> words(16);
  for (auto& value : words) value = qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(1.0f)));
  tb.write_mem(kData + 0xF000, words.data(), 64);
  for (auto& value : words) value = 0;
  tb.write_mem(kData + 0xF040, words.data(), 64);
  uint8_t table[32] = {};
  qn_table_entry(kSpCleanGrad, kMaster, kSpCopy, 16, kEta).bytes(table);
  tb.write_mem(kData + 0xF080, table, sizeof table);
  tb.push({qn_load(QN_FMT_FP32, kMaster, kData + 0xF000, 2),
           qn_load(QN_FMT_FP32, kSpCleanGrad, kData + 0xF040, 2),
           qn_load(QN_FMT_RAW, kSpTable, kData + 0xF080, 1)});
}

void settle(Harness& tb, const std::string& what) {
  tb.wait_idle_or_fail(4000000, what);
  tb.run_model();
  tb.check_regs();
}

// Runs one case and returns the cycles from the flagged write to STEP_SKIPPED.
int64_t run_case(Harness& tb, const Case& entry, int slot) {
  tb.push(entry.setup);
  tb.push({qn_step_begin()});
  settle(tb, "the setup of " + entry.name);
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  tb.write_reg(QN_REG_IRQ_ENABLE, QN_IRQ_STEP_SKIPPED);
  tb.run_cycles(2);
  tb.check(!tb.top->irq, entry.name + ": irq high before the step ran");

  std::vector<QnCmd> cmds = entry.step;
  cmds.push_back(qn_store(entry.flagged_word + 1 - entry.out_words, kOut + 0x2000ull * slot,
                        entry.out_words));
  cmds.push_back(qn_commit(kSpTable, 1));
  for (const auto& cmd : cmds) {
    tb.model->push_command(Harness::to_model(cmd));
    tb.ring->write(cmd);
  }
  tb.ring->doorbell();

  // watch until the flag is up and the flagged word has been written
  SpadWrites writes{entry.flagged_word};
  int64_t flag = -1;
  uint64_t end = tb.cycles + 300000;
  while (tb.cycles < end && (flag < 0 || writes.cycle < 0)) {
    tb.settle();
    writes.sample(tb);
    tb.tick();
    if (flag < 0 && tb.top->irq) flag = int64_t(tb.cycles) - 1;
  }
  tb.check(flag >= 0, entry.name + ": STEP_SKIPPED never raised");
  tb.check(writes.cycle >= 0, entry.name + ": no write of scratchpad word " +
                                  std::to_string(entry.flagged_word) + " seen");
  settle(tb, "the step with " + entry.name);

  uint32_t flags = tb.apb->read(QN_REG_H_FLAGS);
  tb.check((flags & QN_HF_SKIPPED) &&
               ((flags >> QN_HF_CAUSE_SHIFT) & QN_HF_CAUSE_MASK) == entry.cause,
           entry.name + ": H_FLAGS " + std::to_string(flags) + ", expected a skip with causes " +
               std::to_string(entry.cause));
  tb.check(tb.apb->read(QN_REG_SKIP_STEP) == tb.apb->read(QN_REG_STEP_COUNT),
           entry.name + ": SKIP_STEP differs from STEP_COUNT");
  tb.check((entry.ports >> writes.port) & 1,
           entry.name + ": flagged word written on port " + std::to_string(writes.port));

  int64_t latency = flag - writes.cycle;
  char text[200];
  snprintf(text, sizeof text,
           "%s: STEP_SKIPPED %" PRId64 " cycles after the write of word %u on port %d",
           entry.name.c_str(), latency, entry.flagged_word, writes.port);
  tb.note(text);
  return latency;
}

// maps of BF16 values in [-1, 1) with the given value in the last lane of the last word
std::vector<uint16_t> map_words(Harness& tb, uint32_t words, uint16_t last) {
  std::vector<uint16_t> values(words * 16);
  for (auto& value : values) value = tb.random_bf16(1.0f);
  values.back() = last;
  return values;
}

// CONV_BWD with 3 input and 2 output channels of 4x20, K = 3, FP32 output. The bottom right
// error value is the largest BF16 and meets only the centre tap of kernel (0, 1), which is 2,
// so the one infinity is the last element of the last output word.
Case conv_bwd_case(Harness& tb) {
  constexpr uint32_t kCin = 2, kCout = 3, kH = 4, kW = 20, kK = 3;
  constexpr uint32_t kSpErr = 0, kSpKernel = 64, kSpOut = 128;
  std::vector<uint16_t> error(kCout * kH * 2 * 16, 0);
  for (uint32_t c = 0; c < kCout; c++)
    for (uint32_t y = 0; y < kH; y++)
      for (uint32_t x = 0; x < kW; x++)
        error[((c * kH + y) * 2 + x / 16) * 16 + x % 16] = tb.random_bf16(1.0f);
  error[((0 * kH + kH - 1) * 2 + 1) * 16 + (kW - 1) % 16] = kBf16Max;
  std::vector<uint16_t> kernel(kCin * kK * kK * 16, 0);
  for (uint32_t ci = 0; ci < kCin; ci++)
    for (uint32_t tap = 0; tap < kK * kK; tap++)
      for (uint32_t co = 0; co < kCout; co++)
        kernel[(ci * kK * kK + tap) * 16 + co] = co == 0 ? 0 : tb.random_bf16(0.5f);
  kernel[(1 * kK * kK + 4) * 16 + 0] = kBf16Two;
  tb.write_mem(kData, error.data(), error.size() * 2);
  tb.write_mem(kData + 0x1000, kernel.data(), kernel.size() * 2);
  uint32_t out_words = kCin * kH * 3;
  return {"CONV_BWD",
          {qn_load(QN_FMT_BF16, kSpErr, kData, uint32_t(error.size() / 16)),
           qn_load(QN_FMT_BF16, kSpKernel, kData + 0x1000, uint32_t(kernel.size() / 16))},
          {qn_conv_bwd(0xF, 1, true, kSpErr, kSpKernel, kSpOut, kCin, kCout, kH, kW, kK)},
          kSpOut + out_words - 1,
          out_words,
          QN_SKIP_NONFINITE,
          (1u << kPortArray0) | (1u << kPortArray1)};
}

}  // namespace

QN_TEST(skip_latency) {
  tb.watchdog = 40000000;
  configure(tb);

  // vector unit: NaN in the last lane of B, FP32 output of two words
  std::vector<uint16_t> vec = map_words(tb, 2, kBf16Nan);
  tb.write_mem(kData + 0x2000, vec.data(), vec.size() * 2);

  // overflow: A - B is zero except for a 1 in the last lane, which becomes 2^60 times 2^e
  std::vector<uint16_t> big(64);
  for (int i = 0; i < 16; i++) big[i] = big[16 + i] = tb.random_bf16(1.0f);
  big[15] = 0x3F80;
  big[31] = 0;
  tb.write_mem(kData + 0x3000, big.data(), big.size() * 2);

  // DMA: a BF16 NaN in the last lane of the fourth word
  std::vector<uint16_t> load = map_words(tb, 4, kBf16Nan);
  tb.write_mem(kData + 0x4000, load.data(), load.size() * 2);

  std::vector<Case> cases;
  cases.push_back(conv_bwd_case(tb));
  cases.push_back({"MSE_GRAD NaN",
                   {qn_load(QN_FMT_BF16, 200, kData + 0x2000, 2)},
                   {qn_mse_grad({200, false}, {201, false}, {210, true}, 1, 1, 16, 0x3D800000u)},
                   211,
                   2,
                   QN_SKIP_NONFINITE,
                   1u << kPortVector});
  cases.push_back({"MSE_GRAD overflow",
                   {qn_load(QN_FMT_BF16, 220, kData + 0x3000, 2)},
                   {qn_mse_grad({220, false}, {221, false}, {230, true}, 1, 1, 16, 0x5D800000u)},
                   231,
                   2,
                   QN_SKIP_OVERFLOW,
                   1u << kPortVector});
  cases.push_back({"LOAD NaN",
                   {},
                   {qn_load(QN_FMT_BF16, 240, kData + 0x4000, 4)},
                   243,
                   4,
                   QN_SKIP_NONFINITE,
                   1u << kPortDma});

  std::vector<std::string> failures;
  int slot = 0;
  for (const auto& entry : cases) {
    int64_t latency = run_case(tb, entry, slot++);
    if (latency > kTarget)
      failures.push_back(entry.name + ": " + std::to_string(latency) + " cycles, target " +
                         std::to_string(kTarget));
    else if (latency > kSpecBound)
      failures.push_back(entry.name + ": " + std::to_string(latency) + " cycles, specification " +
                         std::to_string(kSpecBound));
  }
  tb.check_all();
  tb.check(failures.empty(), failures.empty() ? "" : failures.front());
}

// CONV_WGRAD with 2 input and 16 output channels of 6x6, K = 3, no padding. The bottom right
// input value is the largest BF16 and meets only the error of channel 15 at the last position,
// which is 2, so the one infinity is lane 7 of the last gradient word.
QN_TEST(skip_latency_wgrad) {
  constexpr uint32_t kCin = 2, kCout = 16, kH = 6, kW = 6, kK = 3, kOh = 4, kOw = 4;
  constexpr uint32_t kSpIn = 0, kSpErr = 32, kSpGrad = 128;
  tb.watchdog = 40000000;
  configure(tb);

  std::vector<uint16_t> input(kCin * kH * 16, 0), error(kCout * kOh * 16, 0);
  for (uint32_t c = 0; c < kCin; c++)
    for (uint32_t y = 0; y < kH; y++)
      for (uint32_t x = 0; x < kW; x++) input[(c * kH + y) * 16 + x] = tb.random_bf16(1.0f);
  input[((kCin - 1) * kH + kH - 1) * 16 + kW - 1] = kBf16Max;
  for (uint32_t c = 0; c < kCout; c++)
    for (uint32_t y = 0; y < kOh; y++)
      for (uint32_t x = 0; x < kOw; x++) error[(c * kOh + y) * 16 + x] = tb.random_bf16(1.0f);
  for (uint32_t c = 0; c < kCout; c++)
    error[(c * kOh + kOh - 1) * 16 + kOw - 1] = c == kCout - 1 ? kBf16Two : 0;
  tb.write_mem(kData, input.data(), input.size() * 2);
  tb.write_mem(kData + 0x1000, error.data(), error.size() * 2);

  uint32_t grad_words = 2 * kCin * kK * kK;
  Case entry{"CONV_WGRAD",
             {qn_load(QN_FMT_BF16, kSpIn, kData, kCin * kH),
              qn_load(QN_FMT_BF16, kSpErr, kData + 0x1000, kCout * kOh)},
             {qn_conv_wgrad(0, 0, kSpIn, kSpErr, kSpGrad, false, kCin, kCout, kH, kW, kK)},
             kSpGrad + grad_words - 1,
             grad_words,
             QN_SKIP_NONFINITE,
             (1u << kPortArray0) | (1u << kPortArray1)};
  int64_t latency = run_case(tb, entry, 0);
  tb.check_all();
  tb.check(latency <= kTarget, "CONV_WGRAD: " + std::to_string(latency) + " cycles, target " +
                                   std::to_string(kTarget));
  tb.check(latency <= kSpecBound, "CONV_WGRAD: " + std::to_string(latency) +
                                      " cycles, specification " + std::to_string(kSpecBound));
}
