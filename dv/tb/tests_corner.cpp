// Corner cases of steps, kernels, errors and resets

#include <algorithm>
#include <string>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

using namespace step;

namespace {

constexpr uint64_t kRing = 0x00E0000000ull;
constexpr uint64_t kData = 0x00E1000000ull;
constexpr uint64_t kOut = 0x00E2000000ull;
constexpr uint64_t kOutBytes = 0x100000;
constexpr uint64_t kRecords = 0x00E3000000ull;
constexpr uint32_t kRecordLog2 = 4;

constexpr uint32_t kEta = 0x3C23D70Au;   // 0.01
constexpr uint32_t kOne = 0x3F800000u;
constexpr uint16_t kBig = 0x7180;        // 2^100
constexpr uint16_t kMinusBig = 0xF180;

// The output area holds a known pattern, so a stray or dropped store is seen.
void setup(Harness& tb, uint32_t ring_log2) {
  configure(tb, kRing, ring_log2, kRecords, kRecordLog2);
  std::vector<uint8_t> pattern(kOutBytes);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 29 + 5);
  tb.write_mem(kOut, pattern.data(), pattern.size());
  tb.store_region(kOut, kOutBytes);
  tb.enable();
}

std::vector<uint16_t> random_bf16(Harness& tb, size_t count, float scale) {
  std::vector<uint16_t> values(count);
  for (auto& value : values) value = tb.random_bf16(scale);
  return values;
}

std::vector<uint32_t> random_words(Harness& tb, size_t count, float scale) {
  std::vector<uint32_t> values(count);
  for (auto& value : values) value = random_fp32(tb, scale);
  return values;
}

// word address of element (c, y, x) of a map with lanes per word
uint32_t map_word(uint32_t h, uint32_t w, uint32_t lanes, uint32_t c, uint32_t y, uint32_t x) {
  return (c * h + y) * ((w + lanes - 1) / lanes) + x / lanes;
}

// Unpacks a map from memory words into (C, H, W) order for the script.
template <typename T>
std::vector<T> unpack_map(Harness& tb, uint64_t addr, uint32_t channels, uint32_t h, uint32_t w) {
  uint32_t lanes = 32 / sizeof(T);
  std::vector<T> values(channels * h * w);
  for (uint32_t c = 0; c < channels; c++)
    for (uint32_t y = 0; y < h; y++)
      for (uint32_t x = 0; x < w; x++)
        tb.mem->read(addr + 32ull * map_word(h, w, lanes, c, y, x) + sizeof(T) * (x % lanes),
                     &values[(c * h + y) * w + x], sizeof(T));
  return values;
}

// Kernel words (tap, lane co) to (COUT, CIN, K, K), at most 16 output channels.
std::vector<uint16_t> unpack_kernel(Harness& tb, uint64_t addr, uint32_t cin, uint32_t cout,
                                    uint32_t k) {
  std::vector<uint16_t> values(cout * cin * k * k);
  for (uint32_t co = 0; co < cout; co++)
    for (uint32_t tap = 0; tap < cin * k * k; tap++)
      tb.mem->read(addr + 32ull * tap + 2 * co, &values[co * cin * k * k + tap], 2);
  return values;
}

// FP32 kernel gradient words (2 tap + co div 8, lane co mod 8) to (COUT, CIN, K, K)
std::vector<uint32_t> unpack_gradient(Harness& tb, uint64_t addr, uint32_t cin, uint32_t cout,
                                      uint32_t k) {
  std::vector<uint32_t> values(cout * cin * k * k);
  for (uint32_t co = 0; co < cout; co++)
    for (uint32_t tap = 0; tap < cin * k * k; tap++)
      values[co * cin * k * k + tap] = tb.mem->read32(addr + 32ull * (2 * tap + co / 8) + 4 * (co % 8));
  return values;
}

}  // namespace

// NaN in the last lane of the last word of a gradient command

namespace {

struct NanCase {
  const char* name;
  QnCmd cmd;
  uint32_t last_word;
};

// The sum that gives the NaN is +2^200 + -2^200, so every other output stays small and
// finite and the overflow flag stays clear.
void place_nan_operands(Harness& tb, uint64_t a_mem, uint64_t b_mem) {
  std::vector<uint8_t> zero(0x6000, 0);
  tb.write_mem(a_mem, zero.data(), zero.size());
  tb.write_mem(b_mem, zero.data(), zero.size());

  // CONV_BWD: A error 16 x 4 x 32, B kernel K = 1
  std::vector<uint16_t> error = random_bf16(tb, 16 * 4 * 32, 1.0f);
  std::fill(error.begin(), error.begin() + 2 * 128, 0);
  error[0 * 128 + 127] = kBig;
  error[1 * 128 + 127] = kBig;
  std::vector<uint16_t> kernel = random_bf16(tb, 16 * 16, 0.5f);
  for (uint32_t ci = 0; ci < 16; ci++) kernel[ci * 16 + 0] = kernel[ci * 16 + 1] = 0;
  kernel[15 * 16 + 0] = kBig;
  kernel[15 * 16 + 1] = kMinusBig;
  tb.write_mem(a_mem, error.data(), error.size() * 2);
  tb.write_mem(b_mem, kernel.data(), kernel.size() * 2);

  // OUTER: s 4 images of 16, x 4 images of 32
  std::vector<uint16_t> s = random_bf16(tb, 4 * 16, 1.0f), x = random_bf16(tb, 4 * 32, 1.0f);
  std::fill(s.begin(), s.begin() + 32, 0);
  std::fill(x.begin(), x.begin() + 64, 0);
  s[0 * 16 + 15] = s[1 * 16 + 15] = kBig;
  x[0 * 32 + 31] = kBig;
  x[1 * 32 + 31] = kMinusBig;
  tb.write_mem(a_mem + 0x2000, s.data(), s.size() * 2);
  tb.write_mem(b_mem + 0x2000, x.data(), x.size() * 2);

  // CONV_WGRAD: A input 16 x 4 x 32, B error 16 x 4 x 32, K = 1, positions 0 and 1
  std::vector<uint16_t> input = random_bf16(tb, 16 * 128, 1.0f), grad = random_bf16(tb, 16 * 128, 1.0f);
  for (uint32_t c = 0; c < 16; c++) input[c * 128] = input[c * 128 + 1] = grad[c * 128] = grad[c * 128 + 1] = 0;
  grad[15 * 128] = grad[15 * 128 + 1] = kBig;
  input[15 * 128] = kBig;
  input[15 * 128 + 1] = kMinusBig;
  tb.write_mem(a_mem + 0x4000, input.data(), input.size() * 2);
  tb.write_mem(b_mem + 0x4000, grad.data(), grad.size() * 2);
}

}  // namespace

QN_TEST(corner_nan_last_lane) {
  constexpr uint32_t kSpA = 0, kSpB = 256, kSpC = 512, kSpTable = 1024, kSpGrad = 1026;
  constexpr uint32_t kSpCopy = 1028, kSpMaster = kMasterRegion;
  constexpr uint64_t kAMem = kData, kBMem = kData + 0x10000, kMasterMem = kData + 0x20000;
  constexpr uint64_t kGradMem = kData + 0x20100, kTableMem = kData + 0x20200;
  tb.watchdog = 20000000;
  setup(tb, 6);

  place_nan_operands(tb, kAMem, kBMem);
  std::vector<uint32_t> masters = random_words(tb, 16, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  std::vector<uint32_t> grads = random_words(tb, 16, 65536.0f);
  tb.write_mem(kGradMem, grads.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_FP32, kSpMaster, kMasterMem, 2), qn_load(QN_FMT_FP32, kSpGrad, kGradMem, 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  // last word: CONV_BWD (15*4+3)*2+1, OUTER row 15 of 4 words, CONV_WGRAD 2*15+1
  const NanCase cases[] = {
      {"CONV_BWD", qn_conv_bwd(0, 0, false, kSpA, kSpB, kSpC, 16, 16, 4, 32, 1), 127},
      {"OUTER", qn_outer(kSpA, kSpB, kSpC, false, 4, 32, 16), 63},
      {"CONV_WGRAD", qn_conv_wgrad(0, 0, kSpA, kSpB, kSpC, false, 16, 16, 4, 32, 1), 31},
  };
  const uint64_t offsets[] = {0, 0x2000, 0x4000};
  int slot = 0;
  for (const auto& entry : cases) {
    std::string name = entry.name;
    uint64_t offset = offsets[slot];
    uint64_t out = kOut + 0x1000 * uint64_t(slot++);
    tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpA, kAMem + offset, 256),
             qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpB, kBMem + offset, 256), qn_step_begin()});
    settle(tb, "STEP_BEGIN before " + name);
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
    tb.write_reg(QN_REG_IRQ_ENABLE, QN_IRQ_STEP_SKIPPED | QN_IRQ_STEP_DONE);
    tb.run_cycles(2);
    tb.check(!tb.top->irq, "irq high before " + name);

    // The one-word STORE waits for the last gradient word, so its AW comes after that write.
    queue(tb, {entry.cmd, qn_store(kSpC + entry.last_word, out, 1), qn_commit(kSpTable, 1),
               qn_store(kSpMaster, out + 0x100, 2), qn_store(kSpCopy, out + 0x200, 1)});
    uint64_t aw_before = tb.mem->stats.aw_count;
    tb.ring->doorbell();
    int64_t write = -1, flag = -1;
    uint32_t irq_at_flag = 0;
    uint64_t end = tb.cycles + 100000;
    while (tb.cycles < end && (flag < 0 || write < 0)) {
      tb.tick();
      if (write < 0 && tb.mem->stats.aw_count != aw_before) write = int64_t(tb.cycles);
      if (flag < 0 && tb.top->irq) {
        flag = int64_t(tb.cycles) - 1;
        irq_at_flag = read(tb, QN_REG_IRQ_STATUS);
      }
    }
    tb.check(write >= 0, name + ": the STORE of the last gradient word never started");
    tb.check(flag >= 0, name + ": STEP_SKIPPED never raised");
    settle(tb, "the step with " + name);

    int64_t after = flag - write;
    tb.note(name + ": STEP_SKIPPED set " + std::to_string(after < 0 ? -after : after) +
            (after < 0 ? " cycles before" : " cycles after") +
            " the AW of the STORE that reads the last gradient word");
    tb.check(irq_at_flag & QN_IRQ_STEP_SKIPPED, name + ": irq rose for " + hex(irq_at_flag));
    tb.check(after <= 16, name + ": STEP_SKIPPED came " + std::to_string(after) +
                              " cycles after the STORE behind the last gradient word started");
    uint16_t last;
    tb.mem->read(out + 30, &last, 2);
    tb.check((last & 0x7F80) == 0x7F80 || (tb.mem->read32(out + 28) & 0x7F800000u) == 0x7F800000u,
             name + ": the last lane holds no NaN");
    expect_outcome(tb, true, QN_SKIP_NONFINITE, "step with a NaN from " + name);
    expect(tb, read(tb, QN_REG_H_NONFINITE), 1, name + ": H_NONFINITE");
    expect(tb, read(tb, QN_REG_SKIP_STEP), read(tb, QN_REG_STEP_COUNT), name + ": SKIP_STEP");
    tb.check(same_bytes(tb, out + 0x100, kMasterMem, 64), name + ": masters changed");
    tb.write_reg(QN_REG_IRQ_ENABLE, kAllCauses);
  }
  tb.check_all();
}

// Mode A and mode B commands back to back with no dependence between them

QN_TEST(corner_mode_switch) {
  constexpr uint32_t kImages = 8, kIn = 32, kNeurons = 32;
  constexpr uint32_t kSpKernel = 0, kSpMap = 144, kSpW = 400, kSpX = 464, kSpELow = 480;
  constexpr uint32_t kSpEHigh = 488, kSpConv1 = 512, kSpConv2 = 1024, kSpConv3 = 1536;
  constexpr uint32_t kSpFwd1 = 2048, kSpFwd2 = 2080, kSpBwd1 = 2112, kSpBwd2 = 2144;
  constexpr uint32_t kSpOuter = 2176;
  constexpr uint64_t kMem = kData;
  tb.watchdog = 20000000;
  setup(tb, 6);

  std::vector<uint16_t> data = random_bf16(tb, 496 * 16, 0.5f);
  tb.write_mem(kMem, data.data(), data.size() * 2);
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kMem, 496)});
  settle(tb, "the loads");

  // 16 channels of 8 x 32, full map with padding 1
  auto conv = [&](uint32_t op, uint32_t c) {
    return qn_conv(op, 0xF, 1, true, kSpMap, kSpKernel, c, false, 16, 16, 8, 32, 3);
  };
  const QnCmd bwd_low = qn_fc_bwd(true, kSpW, kSpELow, kSpBwd1, false, kImages, kIn, 16);
  const QnCmd bwd_high = qn_fc_bwd(true, kSpW + 32, kSpEHigh, kSpBwd1, true, kImages, kIn, 16);
  std::vector<QnCmd> cmds = {
      conv(QN_OP_CONV_FWD, kSpConv1),
      bwd_low,
      conv(QN_OP_CONV_FWD, kSpConv2),
      qn_fc_fwd(true, kSpW, kSpX, kSpFwd1, false, kImages, kIn, kNeurons),
      bwd_high,
      qn_outer(kSpELow, kSpX, kSpOuter, false, kImages, kIn, 16),
      qn_fc_bwd(true, kSpW, kSpELow, kSpBwd2, false, kImages, kIn, 16),
      qn_fc_fwd(true, kSpW, kSpX, kSpFwd2, false, kImages, kIn, kNeurons),
      conv(QN_OP_CONV_BWD, kSpConv3),
      qn_fc_bwd(true, kSpW + 32, kSpEHigh, kSpBwd2, true, kImages, kIn, 16),
      qn_dma_block(QN_OP_STORE, 0, kSpConv1, kOut, 1536),
      qn_dma_block(QN_OP_STORE, 0, kSpFwd1, kOut + 0x10000, 192),
  };
  tb.push(cmds);
  settle(tb, "the mixed array commands");

  // every result against the script
  NumpyCheck numpy("mode_switch");
  auto map = unpack_map<uint16_t>(tb, kMem + 32ull * kSpMap, 16, 8, 32);
  auto kernel = unpack_kernel(tb, kMem + 32ull * kSpKernel, 16, 16, 3);
  std::string map_path = numpy.save("map", "<u2", {16, 8, 32}, map.data(), map.size() * 2);
  std::string kernel_path = numpy.save("kernel", "<u2", {16, 16, 3, 3}, kernel.data(), kernel.size() * 2);
  const char* conv_names[] = {"conv_fwd", "conv_fwd", "conv_bwd"};
  for (int i = 0; i < 3; i++) {
    auto result = unpack_map<uint32_t>(tb, kOut + 0x4000ull * i, 16, 8, 32);
    numpy.run(conv_names[i], map_path, kernel_path,
              numpy.save("conv" + std::to_string(i), "<u4", {16, 8, 32}, result.data(), result.size() * 4),
              "--pad 1 1 1 1");
  }
  auto weights = unpack_map<uint16_t>(tb, kMem + 32ull * kSpW, 1, kNeurons, kIn);
  auto x = unpack_map<uint16_t>(tb, kMem + 32ull * kSpX, 1, kImages, kIn);
  auto low = unpack_map<uint16_t>(tb, kMem + 32ull * kSpELow, 1, kImages, 16);
  auto high = unpack_map<uint16_t>(tb, kMem + 32ull * kSpEHigh, 1, kImages, 16);
  std::vector<uint16_t> error;
  for (uint32_t n = 0; n < kImages; n++) {
    error.insert(error.end(), low.begin() + 16 * n, low.begin() + 16 * n + 16);
    error.insert(error.end(), high.begin() + 16 * n, high.begin() + 16 * n + 16);
  }
  std::string w_path = numpy.save("w", "<u2", {kNeurons, kIn}, weights.data(), weights.size() * 2);
  std::string x_path = numpy.save("x", "<u2", {kImages, kIn}, x.data(), x.size() * 2);
  std::string e_path = numpy.save("e", "<u2", {kImages, kNeurons}, error.data(), error.size() * 2);
  std::string low_path = numpy.save("e_low", "<u2", {kImages, 16}, low.data(), low.size() * 2);
  uint64_t fc_out = kOut + 0x10000;
  for (int i = 0; i < 2; i++) {
    std::string name = std::to_string(i);
    auto fwd = unpack_map<uint32_t>(tb, fc_out + 32ull * (kSpFwd1 - kSpFwd1 + 32 * i), 1, kImages, kNeurons);
    numpy.run("fc_fwd", w_path, x_path,
              numpy.save("fwd" + name, "<u4", {kImages, kNeurons}, fwd.data(), fwd.size() * 4), "");
    auto bwd = unpack_map<uint32_t>(tb, fc_out + 32ull * (kSpBwd1 - kSpFwd1 + 32 * i), 1, kImages, kIn);
    numpy.run("fc_bwd", w_path, e_path,
              numpy.save("bwd" + name, "<u4", {kImages, kIn}, bwd.data(), bwd.size() * 4), "");
  }
  auto outer = unpack_map<uint32_t>(tb, fc_out + 32ull * (kSpOuter - kSpFwd1), 1, 16, kIn);
  numpy.run("outer", low_path, x_path,
            numpy.save("outer", "<u4", {16, kIn}, outer.data(), outer.size() * 4), "");
  numpy.finish(tb);
  tb.check_all();
}

// Kernels exactly as large as the padded map, and one larger

namespace {

struct KernelCase {
  uint32_t op, cin, cout, h, w, k, pad, edge;
};

uint32_t padded(uint32_t size, uint32_t pad, bool low, bool high) {
  return size + (low ? pad : 0) + (high ? pad : 0);
}

}  // namespace

QN_TEST(corner_kernel_map) {
  constexpr uint32_t kSpKernel = 0, kSpA = 1024, kSpB = 1536, kSpC = 2048, kSpCBytes = 512 * 32;
  constexpr uint64_t kMem = kData, kWitnessMem = kData + 0x40000;
  tb.watchdog = 20000000;
  setup(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint16_t> data = random_bf16(tb, 2048 * 16, 0.5f);
  tb.write_mem(kMem, data.data(), data.size() * 2);
  std::vector<uint8_t> witness(kSpCBytes);
  for (size_t i = 0; i < witness.size(); i++) witness[i] = uint8_t(i * 13 + 7);
  tb.write_mem(kWitnessMem, witness.data(), witness.size());
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kMem, 2048)});
  settle(tb, "the loads");

  const KernelCase fits[] = {
      {QN_OP_CONV_FWD, 3, 5, 6, 6, 6, 0, 0},
      {QN_OP_CONV_FWD, 2, 3, 4, 8, 6, 1, 0xF},
      {QN_OP_CONV_FWD, 4, 16, 5, 7, 6, 1, QN_EDGE_TOP},
      {QN_OP_CONV_FWD, 2, 3, 16, 16, 16, 0, 0},
      {QN_OP_CONV_BWD, 3, 5, 4, 4, 4, 0, 0},
      {QN_OP_CONV_BWD, 2, 3, 2, 6, 4, 1, 0xF},
      {QN_OP_CONV_BWD, 2, 3, 4, 8, 6, 1, 0xF},
      {QN_OP_CONV_BWD, 2, 3, 16, 16, 16, 0, 0},
      {QN_OP_CONV_WGRAD, 3, 5, 6, 6, 6, 0, 0},
      {QN_OP_CONV_WGRAD, 2, 3, 4, 8, 6, 1, 0xF},
      {QN_OP_CONV_WGRAD, 16, 16, 3, 3, 3, 0, 0},
  };
  const KernelCase too_large[] = {
      {QN_OP_CONV_FWD, 3, 5, 6, 6, 7, 0, 0},
      {QN_OP_CONV_FWD, 2, 3, 4, 8, 7, 1, 0xF},
      {QN_OP_CONV_FWD, 2, 3, 8, 4, 5, 0, 0},
      {QN_OP_CONV_BWD, 3, 5, 4, 4, 5, 0, 0},
      {QN_OP_CONV_BWD, 2, 3, 15, 16, 16, 0, 0},
      {QN_OP_CONV_BWD, 2, 3, 2, 6, 4, 1, QN_EDGE_TOP | QN_EDGE_LEFT | QN_EDGE_RIGHT},
      {QN_OP_CONV_WGRAD, 3, 5, 6, 6, 7, 0, 0},
      {QN_OP_CONV_WGRAD, 2, 3, 4, 8, 6, 1, QN_EDGE_BOTTOM | QN_EDGE_LEFT | QN_EDGE_RIGHT},
  };

  // Rejected commands leave C as loaded from the witness pattern.
  uint64_t out = kOut;
  int index = 0;
  for (const auto& c : too_large) {
    std::string name = "case" + std::to_string(index++) + " (K " + std::to_string(c.k) + ")";
    bool wgrad = c.op == QN_OP_CONV_WGRAD;
    tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpC, kWitnessMem, 512)});
    uint32_t bad = tb.ring->head();
    QnCmd cmd = qn_conv(c.op, c.edge, c.pad, true, kSpA, wgrad ? kSpB : kSpKernel, kSpC, false,
                        c.cin, c.cout, c.h, c.w, c.k);
    tb.push({cmd, qn_dma_block(QN_OP_STORE, 0, kSpC, out, 512)});
    settle(tb, name);
    expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_KERNEL, name + ": ERR_CAUSE");
    expect(tb, read(tb, QN_REG_ERR_INDEX), bad & mask, name + ": ERR_INDEX");
    tb.check(same_bytes(tb, out, kWitnessMem, kSpCBytes), name + ": C changed");
    clear_faults(tb);
    out += 0x4000;
  }

  NumpyCheck numpy("kernel_map");
  for (const auto& c : fits) {
    std::string name = "case" + std::to_string(index++);
    uint32_t pt = c.edge & QN_EDGE_TOP ? c.pad : 0, pb = c.edge & QN_EDGE_BOTTOM ? c.pad : 0;
    uint32_t pl = c.edge & QN_EDGE_LEFT ? c.pad : 0, pr = c.edge & QN_EDGE_RIGHT ? c.pad : 0;
    uint32_t oh = padded(c.h, c.pad, pt, pb) - c.k + 1, ow = padded(c.w, c.pad, pl, pr) - c.k + 1;
    bool wgrad = c.op == QN_OP_CONV_WGRAD;
    uint32_t in_channels = c.op == QN_OP_CONV_BWD ? c.cout : c.cin;
    uint32_t out_channels = c.op == QN_OP_CONV_BWD ? c.cin : c.cout;
    uint32_t out_words = wgrad ? 2 * c.cin * c.k * c.k : out_channels * oh * ((ow + 7) / 8);
    QnCmd cmd = qn_conv(c.op, c.edge, c.pad, true, kSpA, wgrad ? kSpB : kSpKernel, kSpC, false,
                        c.cin, c.cout, c.h, c.w, c.k);
    tb.push({cmd, qn_dma_block(QN_OP_STORE, 0, kSpC, out, out_words)});
    settle(tb, name);
    tb.check(!(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_ERROR), name + ": rejected");

    std::string pads = "--pad " + std::to_string(pt) + " " + std::to_string(pb) + " " +
                       std::to_string(pl) + " " + std::to_string(pr);
    auto a = unpack_map<uint16_t>(tb, kMem + 32ull * kSpA, in_channels, c.h, c.w);
    std::string a_path = numpy.save(name + "_a", "<u2", {in_channels, c.h, c.w}, a.data(), a.size() * 2);
    if (wgrad) {
      auto e = unpack_map<uint16_t>(tb, kMem + 32ull * kSpB, c.cout, oh, ow);
      auto g = unpack_gradient(tb, out, c.cin, c.cout, c.k);
      numpy.run("conv_wgrad", a_path,
                numpy.save(name + "_e", "<u2", {c.cout, oh, ow}, e.data(), e.size() * 2),
                numpy.save(name + "_g", "<u4", {c.cout, c.cin, c.k, c.k}, g.data(), g.size() * 4), pads);
    } else {
      auto kernel = unpack_kernel(tb, kMem + 32ull * kSpKernel, c.cin, c.cout, c.k);
      auto result = unpack_map<uint32_t>(tb, out, out_channels, oh, ow);
      numpy.run(c.op == QN_OP_CONV_FWD ? "conv_fwd" : "conv_bwd", a_path,
                numpy.save(name + "_w", "<u2", {c.cout, c.cin, c.k, c.k}, kernel.data(), kernel.size() * 2),
                numpy.save(name + "_c", "<u4", {out_channels, oh, ow}, result.data(), result.size() * 4),
                pads);
    }
    out += 0x8000;
  }
  numpy.finish(tb);
  tb.check_all();
}

// SLVERR inside a burst of the master writeback after COMMIT

QN_TEST(corner_slverr_weight_wb) {
  constexpr uint32_t kElements = 2304, kWords = kElements / 8;
  constexpr uint32_t kSpGrad = 0, kSpCopy = 288, kSpTable = 432, kSpWork = 440;
  constexpr uint32_t kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x4000, kCopyMem = kData + 0x8000;
  constexpr uint64_t kTableMem = kData + 0xA000, kWorkMem = kData + 0xB000;
  tb.watchdog = 20000000;
  setup(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint32_t> grads = random_words(tb, kElements, 65536.0f);
  tb.write_mem(kGradMem, grads.data(), grads.size() * 4);
  std::vector<uint32_t> masters = random_words(tb, kElements, 1.0f);
  std::vector<uint16_t> copies(kElements);
  for (uint32_t j = 0; j < kElements; j++) copies[j] = qn_f32_to_bf16(to_float(masters[j]));
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  tb.write_mem(kCopyMem, copies.data(), copies.size() * 2);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, kElements, kEta)});
  std::vector<uint16_t> work = random_bf16(tb, 64, 1.0f);
  tb.write_mem(kWorkMem, work.data(), work.size() * 2);
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpGrad, kGradMem, kWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, kWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpCopy, kCopyMem, kWords / 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1), qn_load(QN_FMT_BF16, kSpWork, kWorkMem, 4)});
  settle(tb, "the loads");

  // one beat in the fifth 256-byte block of the master store
  uint64_t masters_out = kOut, bad_beat = masters_out + 4 * 256 + 3 * 32;
  tb.mem->add_error(bad_beat, 32, QnAxiMem::SLVERR, false, true);
  tb.model->add_error_range(bad_beat, bad_beat + 31, QnAxiMem::SLVERR, false, true);
  uint32_t store_index = (tb.ring->head() + 2) & mask;
  const QnMap w{kSpWork, false};
  tb.push({qn_step_begin(), qn_commit(kSpTable, 1),
           qn_dma_block(QN_OP_STORE, 0, kSpMaster, masters_out, kWords),
           qn_dma_block(QN_OP_STORE, 0, kSpCopy, kOut + 0x4000, kWords / 2),
           qn_add(w, w, w, 1, 4, 16), qn_store(kSpWork, kOut + 0x6000, 4)});
  settle(tb, "the step with a failing master store");
  expect_outcome(tb, false, 0, "step before the failing store");
  expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_AXI_SLVERR, "ERR_CAUSE");
  expect(tb, read(tb, QN_REG_ERR_INDEX), store_index, "ERR_INDEX");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, "STATUS.PENDING not set by the store error");
  tb.check(tb.mem->stats.write_errors > 0, "no write burst saw the SLVERR");
  tb.note("master store: first beat " + std::string(tb.mem->dut_written(masters_out) ? "" : "not ") +
          "written, failing beat " + (tb.mem->dut_written(bad_beat) ? "" : "not ") + "written");
  tb.check(!tb.mem->dut_written(bad_beat), "the failing beat reached memory");
  tb.check_memory();

  // the next step pays for the pending flag, then a clean step stores its masters
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  tb.push({qn_step_begin(), qn_commit(kSpTable, 1),
           qn_dma_block(QN_OP_STORE, 0, kSpMaster, kOut + 0x8000, kWords)});
  settle(tb, "the step after the store error");
  expect_outcome(tb, true, QN_SKIP_PENDING, "step after the store error");
  clear_faults(tb);
  tb.push({qn_step_begin(), qn_commit(kSpTable, 1),
           qn_dma_block(QN_OP_STORE, 0, kSpMaster, kOut + 0xC000, kWords),
           qn_dma_block(QN_OP_STORE, 0, kSpCopy, kOut + 0x10000, kWords / 2)});
  settle(tb, "the clean step");
  expect_outcome(tb, false, 0, "clean step after PEND_CLEAR");
  tb.check(same_bytes(tb, kOut + 0x8000, kOut + 0xC000, 0x100) == false,
           "the clean step left the masters where the skipped step had them");
  tb.check_all();
  check_copies(tb, kOut + 0xC000, kOut + 0x10000, kElements, "masters after the clean step");
}

// rst_n while COMMIT runs, then a reload and a clean step

QN_TEST(corner_reset_commit) {
  constexpr uint32_t kElements = 8192, kWords = kElements / 8;
  constexpr uint32_t kSpGrad = 0, kSpCopy = 2048, kSpTable = 3100, kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x10000, kCopyMem = kData + 0x20000;
  constexpr uint64_t kTableMem = kData + 0x28000;
  tb.watchdog = 40000000;
  setup(tb, 6);

  std::vector<uint32_t> grads = random_words(tb, kElements * 2, 65536.0f);
  tb.write_mem(kGradMem, grads.data(), grads.size() * 4);
  std::vector<uint32_t> masters = random_words(tb, kElements * 2, 1.0f);
  std::vector<uint16_t> copies(masters.size());
  for (size_t j = 0; j < masters.size(); j++) copies[j] = qn_f32_to_bf16(to_float(masters[j]));
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  tb.write_mem(kCopyMem, copies.data(), copies.size() * 2);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, kElements, kEta),
               qn_table_entry(kSpGrad + kWords, kSpMaster + kWords, kSpCopy + kWords / 2, kElements, kEta)});
  auto reload = [&]() {
    return std::vector<QnCmd>{
        qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpGrad, kGradMem, 2 * kWords),
        qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, 2 * kWords),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpCopy, kCopyMem, kWords),
        qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2)};
  };
  auto step = [&](uint64_t out) {
    return std::vector<QnCmd>{
        qn_step_begin(), qn_commit(kSpTable, 2),
        qn_dma_block(QN_OP_STORE, 0, kSpMaster, out, 2 * kWords),
        qn_dma_block(QN_OP_STORE, 0, kSpCopy, out + 0x10000, kWords)};
  };

  // a clean step measures the COMMIT
  tb.push(reload());
  settle(tb, "the loads");
  std::vector<QnCmd> first = step(kOut);
  queue(tb, first);
  tb.ring->doorbell();
  wait_committing(tb, true);
  uint64_t start = tb.cycles;
  wait_committing(tb, false);
  uint64_t duration = tb.cycles - start;
  settle(tb, "the clean step");
  expect_outcome(tb, false, 0, "the clean step");
  tb.note("COMMIT of 16384 elements held COMMITTING for about " + std::to_string(duration) + " cycles");

  // the same step again, seen only by the DUT, reset halfway through COMMIT
  tb.ring->push(reload());
  tb.ring->push(step(kOut + 0x40000));
  wait_committing(tb, true);
  tb.run_cycles(duration / 2);
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_COMMITTING, "COMMIT ended before the reset");
  tb.assert_reset();
  tb.run_cycles(8);
  tb.release_reset();
  tb.model->hard_reset();
  tb.run_cycles(8);
  tb.check(tb.mem->idle(), "AXI transactions outstanding after the reset");
  expect(tb, read(tb, QN_REG_STATUS), 0, "STATUS after the reset");
  expect(tb, read(tb, QN_REG_STEP_COUNT), 0, "STEP_COUNT after the reset");

  // firmware reloads the masters from the checkpoint of the clean step and steps again
  configure(tb, kRing, 6, kRecords, kRecordLog2);
  tb.enable();
  std::vector<uint32_t> checkpoint(kElements * 2);
  tb.mem->read(kOut, checkpoint.data(), checkpoint.size() * 4);
  tb.write_mem(kMasterMem, checkpoint.data(), checkpoint.size() * 4);
  tb.mem->read(kOut + 0x10000, copies.data(), copies.size() * 2);
  tb.write_mem(kCopyMem, copies.data(), copies.size() * 2);
  tb.push(reload());
  tb.push(step(kOut + 0x80000));
  settle(tb, "the step after the reset", 4000000);
  expect_outcome(tb, false, 0, "the step after the reset");
  expect(tb, read(tb, QN_REG_STEP_COUNT), 1, "STEP_COUNT after the reset and one step");
  tb.check_all();
  check_copies(tb, kOut + 0x80000, kOut + 0x90000, kElements * 2, "masters after the reset");
  tb.check(!same_bytes(tb, kOut + 0x80000, kOut, 0x100), "the step after the reset did not move the masters");
}

// Malformed commit tables and COMMIT commands keep the masters, and tables at the ends of the data
// region commit

QN_TEST(corner_commit_table) {
  constexpr uint32_t kSpGrad = 0, kSpCopy = 8, kSpTable = 16, kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x100, kTables = kData + 0x1000;
  tb.watchdog = 20000000;
  setup(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint32_t> grads = random_words(tb, 32, 65536.0f);
  tb.write_mem(kGradMem, grads.data(), 128);
  std::vector<uint32_t> masters = random_words(tb, 32, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 128);
  tb.push({qn_load(QN_FMT_FP32, kSpGrad, kGradMem, 4), qn_load(QN_FMT_FP32, kSpMaster, kMasterMem, 4)});
  settle(tb, "the loads");

  const QnCmd good = qn_table_entry(kSpGrad, kSpMaster, kSpCopy, 16, kEta);
  struct Case {
    const char* name;
    QnCmd entry;
  };
  const Case tables[] = {
      {"eta +inf", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16, 0x7F800000u)},
      {"eta -inf", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16, 0xFF800000u)},
      {"eta NaN", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16, 0x7FC00000u)},
      {"eta signalling NaN", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16, 0xFF800001u)},
      {"COUNT 0", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 0, kEta)},
      {"COUNT 24", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 24, kEta)},
      {"COUNT 16400", qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16400, kEta)},
      {"gradient past the data region", qn_table_entry(6140, kSpMaster + 2, kSpCopy + 1, 64, kEta)},
      {"masters in the data region", qn_table_entry(kSpGrad + 2, 100, kSpCopy + 1, 16, kEta)},
      {"copy past the data region", qn_table_entry(kSpGrad + 2, kSpMaster + 2, 6143, 32, kEta)},
      {"masters past the master region", qn_table_entry(kSpGrad + 2, 8190, kSpCopy + 1, 32, kEta)},
  };
  uint64_t out = kOut;
  uint64_t table_mem = kTables;
  for (const auto& entry : tables) {
    std::string name = entry.name;
    write_table(tb, table_mem, {good, entry.entry});
    uint32_t commit = (tb.ring->head() + 2) & mask;
    tb.push({qn_step_begin(), qn_load(QN_FMT_RAW, kSpTable, table_mem, 2), qn_commit(kSpTable, 2),
             qn_store(kSpMaster, out, 4), qn_store(kSpCopy, out + 0x80, 2)});
    settle(tb, "table with " + name);
    uint32_t flags = read(tb, QN_REG_H_FLAGS);
    tb.check((flags & QN_HF_SKIPPED) && (skip_causes(flags) & QN_SKIP_TABLE),
             name + ": not skipped with cause TABLE (H_FLAGS " + hex(flags) + ")");
    expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_COMMIT_TABLE, name + ": ERR_CAUSE");
    expect(tb, read(tb, QN_REG_ERR_INDEX), commit, name + ": ERR_INDEX");
    expect(tb, read(tb, QN_REG_H_NORM), 0, name + ": H_NORM");
    tb.check(same_bytes(tb, out, kMasterMem, 128), name + ": masters changed");
    clear_faults(tb);
    out += 0x100;
    table_mem += 0x40;
  }

  // COMMIT whose table leaves the data region, or sits in the master region
  const QnCmd second = qn_table_entry(kSpGrad + 2, kSpMaster + 2, kSpCopy + 1, 16, kEta);
  write_table(tb, table_mem, {good, second});
  const uint32_t bad_tables[] = {6143, kMasterRegion + 100};
  for (uint32_t table : bad_tables) {
    std::string name = "COMMIT with its table at " + std::to_string(table);
    uint32_t commit = (tb.ring->head() + 1) & mask;
    tb.push({qn_step_begin(), qn_commit(table, 2), qn_store(kSpMaster, out, 4)});
    settle(tb, name);
    expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_SPAD_EXTENT, name + ": ERR_CAUSE");
    expect(tb, read(tb, QN_REG_ERR_INDEX), commit, name + ": ERR_INDEX");
    tb.check(read(tb, QN_REG_H_FLAGS) & QN_HF_SKIPPED, name + ": step not skipped");
    tb.check(!(read(tb, QN_REG_STATUS) & QN_STAT_IN_STEP), name + ": step still open");
    tb.check(same_bytes(tb, out, kMasterMem, 128), name + ": masters changed");
    clear_faults(tb);
    out += 0x100;
  }

  // a good table commits both entries
  tb.push({qn_step_begin(), qn_load(QN_FMT_RAW, kSpTable, table_mem, 2), qn_commit(kSpTable, 2),
           qn_store(kSpMaster, out, 4), qn_store(kSpCopy, out + 0x80, 2)});
  settle(tb, "the good table");
  expect_outcome(tb, false, 0, "the good table");
  tb.check(!same_bytes(tb, out, kMasterMem, 64), "the good table did not move the first masters");
  tb.check(!same_bytes(tb, out + 64, kMasterMem + 64, 64), "the good table did not move the second masters");
  tb.check_memory();
  uint64_t before = out;
  out += 0x100;

  // small tables ending on the last data word
  for (uint32_t entries : {1u, 2u}) {
    uint32_t table = kMasterRegion - entries;
    std::string name = std::to_string(entries) + "-entry table at " + std::to_string(table);
    table_mem += 0x40;
    write_table(tb, table_mem, entries == 1 ? std::vector<QnCmd>{good} : std::vector<QnCmd>{good, second});
    tb.push({qn_step_begin(), qn_load(QN_FMT_RAW, table, table_mem, entries), qn_commit(table, entries),
             qn_store(kSpMaster, out, 4), qn_store(kSpCopy, out + 0x80, 2)});
    settle(tb, name);
    expect_outcome(tb, false, 0, name);
    tb.check(!same_bytes(tb, out, before, 64), name + ": first masters kept");
    if (entries == 1)
      tb.check(same_bytes(tb, out + 64, before + 64, 64), name + ": masters of no entry moved");
    else
      tb.check(!same_bytes(tb, out + 64, before + 64, 64), name + ": second masters kept");
    tb.check_memory();
    before = out;
    out += 0x100;
  }

  // tables of 256 disjoint entries
  constexpr uint32_t kFull = 256, kFullGrad = 1024, kFullCopy = 2048, kFullMaster = kMasterRegion + 1024;
  constexpr uint64_t kFullGradMem = kData + 0x10000, kFullMasterMem = kData + 0x20000;
  constexpr uint64_t kFullTableMem = kData + 0x30000, kFullCopyOut = 0x4000;
  constexpr uint32_t kEtaDouble = 0x3CA3D70Au;  // 0.02
  std::vector<uint32_t> full_grads = random_words(tb, 16 * kFull, 65536.0f);
  tb.write_mem(kFullGradMem, full_grads.data(), full_grads.size() * 4);
  std::vector<uint32_t> full_masters = random_words(tb, 16 * kFull, 1.0f);
  tb.write_mem(kFullMasterMem, full_masters.data(), full_masters.size() * 4);
  std::vector<QnCmd> full_table;
  for (uint32_t i = 0; i < kFull; i++)
    full_table.push_back(qn_table_entry(kFullGrad + 2 * i, kFullMaster + 2 * i, kFullCopy + i, 16,
                                        i % 2 ? kEtaDouble : kEta));
  write_table(tb, kFullTableMem, full_table);
  // qn_dma_block gives a NOP for a block it cannot split
  auto push_blocks = [&](const std::vector<QnCmd>& cmds, const std::string& what) {
    for (const auto& cmd : cmds) tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split in " + what);
    tb.push(cmds);
  };
  push_blocks({qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kFullGrad, kFullGradMem, 2 * kFull),
               qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kFullMaster, kFullMasterMem, 2 * kFull)},
              "the loads of the 256-entry tables");
  settle(tb, "the loads of the 256-entry tables");

  auto full_step = [&](uint32_t table, uint32_t loaded, uint64_t at) {
    uint32_t commit = (tb.ring->head() + 2) & mask;
    push_blocks({qn_step_begin(), qn_dma_block(QN_OP_LOAD, QN_FMT_RAW, table, kFullTableMem, loaded),
                 qn_commit(table, kFull), qn_dma_block(QN_OP_STORE, 0, kFullMaster, at, 2 * kFull),
                 qn_dma_block(QN_OP_STORE, 0, kFullCopy, at + kFullCopyOut, kFull)},
                "the step of the table at " + std::to_string(table));
    return commit;
  };

  // 256 entries from word 0 and up to the last data word
  uint64_t full_before = kFullMasterMem;
  out = kOut + 0x10000;
  for (uint32_t table : {kMasterRegion - kFull, 0u}) {
    std::string name = "256-entry table at " + std::to_string(table);
    full_step(table, kFull, out);
    settle(tb, name);
    expect_outcome(tb, false, 0, name);
    uint32_t kept = 0;
    for (uint32_t i = 0; i < kFull; i++) kept += same_bytes(tb, out + 64 * i, full_before + 64 * i, 64);
    tb.check(kept == 0, name + ": " + std::to_string(kept) + " entries kept their masters");
    check_copies(tb, out, out + kFullCopyOut, 16 * kFull, name);
    tb.check_memory();
    full_before = out;
    out += 0x8000;
  }

  // 256 entries one word past the data region
  {
    uint32_t table = kMasterRegion - kFull + 1;
    std::string name = "256-entry table at " + std::to_string(table);
    uint32_t commit = full_step(table, kFull - 1, out);
    settle(tb, name);
    expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_SPAD_EXTENT, name + ": ERR_CAUSE");
    expect(tb, read(tb, QN_REG_ERR_INDEX), commit, name + ": ERR_INDEX");
    expect_outcome(tb, true, QN_SKIP_FAULT, name);
    tb.check(!(read(tb, QN_REG_STATUS) & QN_STAT_IN_STEP), name + ": step still open");
    tb.check(same_bytes(tb, out, full_before, 64 * kFull), name + ": masters changed");
    tb.check(same_bytes(tb, out + kFullCopyOut, full_before + kFullCopyOut, 32 * kFull),
             name + ": copies changed");
    clear_faults(tb);
  }
  tb.check_all();
}

// Loss-scale exponent at the ends of its range, with subnormal gradients and scale factors

QN_TEST(corner_loss_scale_limits) {
  constexpr uint32_t kSpA = 0, kSpB = 1, kSpGrad = 8, kSpCopy = 12, kSpTable = 16;
  constexpr uint32_t kSpMaster = kMasterRegion;
  constexpr uint64_t kMaps = kData, kMasterMem = kData + 0x100, kTableMem = kData + 0x200;
  constexpr uint32_t kOverflow = 0x5B800000u;  // 2^56
  constexpr uint32_t kGentle = 0x3A800000u;    // 2^-10
  tb.watchdog = 20000000;
  setup(tb, 6);

  // A and B random, B lane 0 zero so that the unit word minus B overflows in lane 0
  std::vector<uint16_t> maps = random_bf16(tb, 32, 1.0f);
  maps[16] = 0;
  std::vector<uint16_t> unit(16, 0);
  unit[0] = 0x3F80;
  tb.write_mem(kMaps, maps.data(), 64);
  tb.write_mem(kMaps + 0x40, unit.data(), 32);
  std::vector<uint32_t> masters = random_words(tb, 16, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpA, kMaps, 2), qn_load(QN_FMT_BF16, 2, kMaps + 0x40, 1),
           qn_load(QN_FMT_FP32, kSpMaster, kMasterMem, 2), qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  // LS_MIN below -126 counts as -126
  tb.write_reg(QN_REG_LS_MIN, 0x80);
  tb.write_reg(QN_REG_LS_MAX, 127);
  tb.write_reg(QN_REG_LS_INTERVAL, 2);
  tb.write_reg(QN_REG_LS_EXP, uint32_t(-124) & 0xFF);

  int slot = 0;
  auto run = [&](bool overflow, int step_e, int next_e, const std::string& what) {
    QnCmd gradient = overflow
        ? qn_mse_grad({2, false}, {kSpB, false}, {kSpGrad, true}, 1, 1, 16, kOverflow)
        : qn_mse_grad({kSpA, false}, {kSpB, false}, {kSpGrad, true}, 1, 1, 16, kGentle);
    uint64_t out = kOut + 0x100 * uint64_t(slot++);
    tb.push({qn_step_begin(), gradient, qn_commit(kSpTable, 1), qn_store(kSpMaster, out, 2),
             qn_store(kSpCopy, out + 0x80, 1)});
    settle(tb, what);
    uint32_t flags = read(tb, QN_REG_H_FLAGS);
    char text[200];
    snprintf(text, sizeof text, "%s: expected e %d then %d, %s, seen H_FLAGS 0x%08x", what.c_str(),
             step_e, next_e, overflow ? "skipped" : "committed", flags);
    tb.check(int8_t(flags >> QN_HF_EXP_SHIFT) == step_e && int8_t(flags >> QN_HF_NEXT_EXP_SHIFT) == next_e &&
                 bool(flags & QN_HF_SKIPPED) == overflow,
             text);
    expect(tb, read(tb, QN_REG_LS_EXP), uint32_t(next_e) & 0xFF, what + ": LS_EXP");
    uint64_t before = slot == 1 ? kMasterMem : out - 0x100;
    if (overflow) tb.check(same_bytes(tb, out, before, 64), what + ": masters changed");
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  };

  // down to the floor, where the gradient is subnormal and 2^-e is 2^126
  run(true, -124, -125, "overflow at -124");
  run(true, -125, -126, "overflow at -125");
  run(true, -126, -126, "overflow at -126");
  run(false, -126, -126, "clean at -126");
  run(false, -126, -125, "second clean at -126");
  tb.write_reg(QN_REG_LS_EXP, 0x81);
  run(false, -126, -126, "clean after LS_EXP -127 was written");

  // up to the ceiling, where 2^-e is the subnormal 2^-127
  tb.write_reg(QN_REG_LS_EXP, 125);
  tb.write_reg(QN_REG_LS_INTERVAL, 1);
  run(false, 125, 126, "clean at 125");
  run(false, 126, 127, "clean at 126");
  run(false, 127, 127, "clean at 127");
  run(true, 127, 126, "overflow at 127");
  tb.check_all();
}
