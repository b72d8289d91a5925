// Vector path at the top level: sigmoid sweep and pooling

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x00D0000000ull;
constexpr uint64_t kData = 0x00D1000000ull;
constexpr uint64_t kOut = 0x00D2000000ull;

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

float to_float(uint32_t raw) {
  float value;
  memcpy(&value, &raw, 4);
  return value;
}

// A map in memory with whole words per row. Values are raw BF16 or FP32 bits.
struct Map {
  uint32_t ch, h, w;
  bool fp32;

  uint32_t lanes() const { return fp32 ? 8 : 16; }
  uint32_t row_words() const { return ceil_div(w, lanes()); }
  uint32_t words() const { return ch * h * row_words(); }
  uint64_t offset(uint32_t c, uint32_t y, uint32_t x) const {
    return 32ull * ((c * h + y) * row_words() + x / lanes()) + (fp32 ? 4 : 2) * (x % lanes());
  }
};

// Pad lanes of an input get junk, which the engine must ignore.
void write_map(Harness& tb, uint64_t base, const Map& map, const std::vector<uint32_t>& values) {
  std::vector<uint8_t> bytes(size_t(map.words()) * 32);
  for (auto& byte : bytes) byte = uint8_t(tb.rng());
  for (uint32_t c = 0; c < map.ch; c++)
    for (uint32_t y = 0; y < map.h; y++)
      for (uint32_t x = 0; x < map.w; x++) {
        uint32_t value = values[(c * map.h + y) * map.w + x];
        memcpy(&bytes[map.offset(c, y, x)], &value, map.fp32 ? 4 : 2);
      }
  tb.write_mem(base, bytes.data(), bytes.size());
}

uint32_t read_value(Harness& tb, uint64_t base, const Map& map, uint32_t c, uint32_t y,
                    uint32_t x) {
  uint32_t value = 0;
  tb.mem->read(base + map.offset(c, y, x), &value, map.fp32 ? 4 : 2);
  return value;
}

void run_and_compare(Harness& tb, const std::vector<QnCmd>& cmds, const std::string& what) {
  tb.push(cmds);
  tb.wait_idle_or_fail(8000000, what);
  tb.run_model();
  tb.check_all();
  tb.check(!(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR),
           what + ": ERROR raised, ERR_CAUSE " + std::to_string(tb.apb->read(QN_REG_ERR_CAUSE)));
}

}  // namespace

// SIGMOID and SIGMOID_BWD on every multiple of 2^-12 in [-16, 16] and a little beyond,
// bit-exact against the model and within 1e-6 and 2e-6 of double precision.
QN_TEST(sigmoid_sweep) {
  constexpr uint32_t kChunkWords = 512, kChunkPoints = 4096, kChunks = 33;
  constexpr uint32_t kPoints = 131073;
  constexpr double kStep = 1.0 / 4096.0;
  constexpr uint64_t kInput = kData, kOnes = kData + 0x100000;
  constexpr uint64_t kSig = kOut, kDer = kOut + 0x100000;
  constexpr uint32_t kSpOnes = 0, kSpBuffers = 256;
  const Map chunk{1, 64, 64, true};
  const Map ones_map{1, 64, 64, false};
  tb.watchdog = 20000000;
  tb.setup_ring(kRing, 8);
  tb.store_region(kSig, uint64_t(kChunks) * kChunkWords * 32);
  tb.store_region(kDer, uint64_t(kChunks) * kChunkWords * 32);

  std::vector<uint32_t> points(kChunks * kChunkPoints);
  for (uint32_t i = 0; i < points.size(); i++) points[i] = qn_f32_bits(float(-16.0 + i * kStep));
  tb.write_mem(kInput, points.data(), points.size() * 4);
  write_map(tb, kOnes, ones_map, std::vector<uint32_t>(kChunkPoints, 0x3F80));
  tb.enable();

  // The upstream gradient of SIGMOID_BWD is 1, so C is the derivative itself.
  std::vector<QnCmd> cmds = {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpOnes, kOnes, 256)};
  for (uint32_t i = 0; i < kChunks; i++) {
    uint32_t x = kSpBuffers + (i % 2) * 3 * kChunkWords, s = x + kChunkWords, d = s + kChunkWords;
    uint64_t offset = uint64_t(i) * kChunkWords * 32;
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, x, kInput + offset, kChunkWords));
    cmds.push_back(qn_sigmoid({x, true}, {s, true}, 1, 64, 64));
    cmds.push_back(qn_sigmoid_bwd({kSpOnes, false}, {x, true}, {d, true}, 1, 64, 64));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, s, kSig + offset, kChunkWords));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, d, kDer + offset, kChunkWords));
  }
  uint64_t start = tb.cycles;
  run_and_compare(tb, cmds, "the sigmoid sweep");
  uint64_t cycles = tb.cycles - start;

  double sig_max = 0, der_max = 0, sig_at = 0, der_at = 0;
  for (uint32_t i = 0; i < points.size(); i++) {
    double x = -16.0 + i * kStep;
    uint32_t c = i / kChunkPoints, p = i % kChunkPoints;
    uint64_t offset = uint64_t(c) * kChunkWords * 32 + chunk.offset(0, p / 64, p % 64);
    double sig = to_float(tb.mem->read32(kSig + offset));
    double der = to_float(tb.mem->read32(kDer + offset));
    double ref = 1.0 / (1.0 + std::exp(-x));
    double ref_der = ref * (1.0 - ref);
    // beyond 16 the result is exactly 1 or +0
    if (i >= kPoints) {
      tb.check(sig == 1.0 && der == 0.0 && !std::signbit(der),
               "sigmoid at " + std::to_string(x) + " is not exactly 1 with derivative +0");
      continue;
    }
    if (!(std::fabs(sig - ref) <= sig_max)) sig_max = std::fabs(sig - ref), sig_at = x;
    if (!(std::fabs(der - ref_der) <= der_max)) der_max = std::fabs(der - ref_der), der_at = x;
  }

  char text[200];
  snprintf(text, sizeof text,
           "%u points on [-16, 16]: max sigmoid error %.3g at %.6f, max derivative error %.3g at "
           "%.6f, %" PRIu64 " cycles",
           kPoints, sig_max, sig_at, der_max, der_at, cycles);
  tb.note(text);
  tb.check(sig_max <= 1e-6, "sigmoid error above 1e-6");
  tb.check(der_max <= 2e-6, "derivative error above 2e-6");
}

namespace {

// BF16 values with many ties, signed zeros, infinities and now and then a NaN
uint16_t pool_value(Harness& tb) {
  static const uint16_t kTies[] = {0x3F80, 0x3F80, 0x3F00, 0x0000, 0x8000, 0xBF80,
                                   0x7F80, 0xFF80, 0x3F80, 0x0000, 0x8000, 0x4000};
  uint32_t pick = tb.rng() % 64;
  if (pick == 0) return 0x7FC0;
  if (pick == 1) return 0xFFC1;
  if (pick < 40) return kTies[tb.rng() % 12];
  return tb.random_bf16(2.0f);
}

struct PoolCase {
  uint32_t ch, h, w;
  bool a_fp32, c_fp32;
};

// window index of the first maximum, or of the first NaN
uint16_t first_max(const float window[4]) {
  int best = 0;
  for (int i = 0; i < 4; i++)
    if (std::isnan(window[i])) return uint16_t(i);
  for (int i = 1; i < 4; i++)
    if (window[i] > window[best]) best = i;
  return uint16_t(best);
}

}  // namespace

// MAXPOOL with its mask, MAXPOOL_BWD, AVGPOOL and AVGPOOL_BWD over several formats, bit-exact
// against the model. The mask is also checked against the tie rule here.
QN_TEST(pooling) {
  tb.watchdog = 20000000;
  tb.setup_ring(kRing, 6);
  tb.store_region(kOut, 0x100000);
  tb.enable();

  const PoolCase cases[] = {
      {3, 6, 36, false, false}, {2, 4, 64, true, true}, {1, 8, 18, false, true},
      {4, 2, 2, true, false},   {2, 64, 8, false, false},
  };
  int index = 0;
  for (const auto& pool : cases) {
    Map input{pool.ch, pool.h, pool.w, pool.a_fp32};
    Map pooled{pool.ch, pool.h / 2, pool.w / 2, pool.c_fp32};
    Map mask{pool.ch, pool.h / 2, pool.w / 2, false};
    Map grad{pool.ch, pool.h / 2, pool.w / 2, pool.a_fp32};
    Map full{pool.ch, pool.h, pool.w, pool.c_fp32};

    std::vector<uint32_t> values(pool.ch * pool.h * pool.w);
    for (auto& value : values) {
      uint16_t raw = pool_value(tb);
      value = pool.a_fp32 ? (uint32_t(raw) << 16) | (tb.rng() % 4 == 0 ? tb.rng() & 0xFFFF : 0)
                          : raw;
    }
    std::vector<uint32_t> gradients(pool.ch * (pool.h / 2) * (pool.w / 2));
    for (auto& value : gradients) {
      uint16_t raw = tb.random_bf16(1.0f);
      value = pool.a_fp32 ? qn_f32_bits(qn_bf16_to_f32(raw)) ^ (tb.rng() & 0xFFFF) : raw;
    }
    uint64_t in_mem = kData + 0x40000ull * index, grad_mem = in_mem + 0x20000;
    write_map(tb, in_mem, input, values);
    write_map(tb, grad_mem, grad, gradients);

    uint32_t sp_in = 0, sp_pool = sp_in + input.words(), sp_mask = sp_pool + pooled.words();
    uint32_t sp_grad = sp_mask + mask.words(), sp_back = sp_grad + grad.words();
    uint32_t sp_avg = sp_back + full.words(), sp_avg_back = sp_avg + pooled.words();
    uint64_t out = kOut + 0x20000ull * index;
    uint64_t out_pool = out, out_mask = out + 0x4000, out_back = out + 0x6000;
    uint64_t out_avg = out + 0xE000, out_avg_back = out + 0x12000;
    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, pool.a_fp32 ? QN_FMT_FP32 : QN_FMT_BF16, sp_in, in_mem,
                     input.words()),
        qn_dma_block(QN_OP_LOAD, pool.a_fp32 ? QN_FMT_FP32 : QN_FMT_BF16, sp_grad, grad_mem,
                     grad.words()),
        qn_maxpool({sp_in, pool.a_fp32}, {sp_mask, false}, {sp_pool, pool.c_fp32}, pool.ch, pool.h,
                   pool.w),
        qn_maxpool_bwd({sp_grad, pool.a_fp32}, {sp_mask, false}, {sp_back, pool.c_fp32}, pool.ch,
                       pool.h, pool.w),
        qn_avgpool({sp_in, pool.a_fp32}, {sp_avg, pool.c_fp32}, pool.ch, pool.h, pool.w),
        qn_avgpool_bwd({sp_grad, pool.a_fp32}, {sp_avg_back, pool.c_fp32}, pool.ch, pool.h,
                       pool.w),
        qn_dma_block(QN_OP_STORE, 0, sp_pool, out_pool, pooled.words()),
        qn_dma_block(QN_OP_STORE, 0, sp_mask, out_mask, mask.words()),
        qn_dma_block(QN_OP_STORE, 0, sp_back, out_back, full.words()),
        qn_dma_block(QN_OP_STORE, 0, sp_avg, out_avg, pooled.words()),
        qn_dma_block(QN_OP_STORE, 0, sp_avg_back, out_avg_back, full.words()),
    };
    for (const auto& cmd : cmds)
      tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for pooling case " + std::to_string(index));
    std::string what = "pooling case " + std::to_string(index);
    run_and_compare(tb, cmds, what);

    // the tie rule, independently of the model
    for (uint32_t c = 0; c < pool.ch; c++)
      for (uint32_t y = 0; y < pool.h / 2; y++)
        for (uint32_t x = 0; x < pool.w / 2; x++) {
          float window[4];
          for (int i = 0; i < 4; i++) {
            uint32_t raw = values[(c * pool.h + 2 * y + i / 2) * pool.w + 2 * x + i % 2];
            window[i] = pool.a_fp32 ? to_float(raw) : qn_bf16_to_f32(uint16_t(raw));
          }
          uint32_t seen = read_value(tb, out_mask, mask, c, y, x);
          uint16_t expected = first_max(window);
          tb.check(seen == expected, what + ": mask of window (" + std::to_string(c) + ", " +
                                         std::to_string(y) + ", " + std::to_string(x) + ") is " +
                                         std::to_string(seen) + ", expected " +
                                         std::to_string(expected));
        }
    index++;
  }
}
