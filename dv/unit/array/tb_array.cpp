// Unit testbench for the floating-point modules and the PE array
#include <verilated.h>

#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <vector>

#if defined(TB_FP)
#include "Vtb_fp_top.h"
#else
#include "Vqn_array.h"
#endif

namespace {

std::mt19937_64 rng(0x51A7E5EEDull);
long errors = 0;
const long kMaxReports = 20;

uint64_t rand_bits() { return rng(); }
uint32_t rand_below(uint32_t n) { return static_cast<uint32_t>(rng() % n); }
bool chance(uint32_t percent) { return rand_below(100) < percent; }

void report(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
void report(const char *fmt, ...) {
  errors++;
  if (errors > kMaxReports) return;
  va_list args;
  va_start(args, fmt);
  std::vfprintf(stdout, fmt, args);
  va_end(args);
}

// Reference arithmetic
uint32_t f2u(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float u2f(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t canonical(float value) { return std::isnan(value) ? 0x7FC00000u : f2u(value); }

uint32_t ref_add(uint32_t a, uint32_t b) { return canonical(u2f(a) + u2f(b)); }

uint32_t ref_mul(uint32_t a, uint32_t b) { return canonical(u2f(a) * u2f(b)); }

// The product of two BF16 values is exact in double, so one conversion rounds it once.
uint32_t ref_bmul(uint16_t a, uint16_t b) {
  double product = static_cast<double>(u2f(uint32_t(a) << 16)) *
                   static_cast<double>(u2f(uint32_t(b) << 16));
  return canonical(static_cast<float>(product));
}

// Nearest BF16 by comparing the distances to both neighbours in double
uint16_t ref_to_bf16(uint32_t x) {
  float value = u2f(x);
  if (std::isnan(value)) return 0x7FC0;
  uint16_t sign = x >> 31 << 15;
  uint32_t mag = x & 0x7FFFFFFFu;
  if (mag >= 0x7F800000u) return sign | 0x7F80;
  uint32_t low = mag >> 16;
  double low_value = u2f(low << 16);
  double high_value = (low + 1 == 0x7F80) ? std::ldexp(1.0, 128) : double(u2f((low + 1) << 16));
  double exact = u2f(mag);
  double below = exact - low_value;
  double above = high_value - exact;
  uint32_t pick = low;
  if (above < below || (above == below && (low & 1))) pick = low + 1;
  return sign | static_cast<uint16_t>(pick);
}

// Operand generators
uint32_t rand_f32() {
  uint32_t sign = uint32_t(rand_below(2)) << 31;
  uint32_t mant = uint32_t(rand_bits()) & 0x7FFFFFu;
  switch (rand_below(12)) {
    case 0: return uint32_t(rand_bits());
    case 1: return sign;
    case 2: return sign | mant;
    case 3: return sign | 0x7F800000u;
    case 4: return sign | 0x7F800000u | (mant ? mant : 1);
    case 5: return sign | (uint32_t(rand_below(8)) << 23) | mant;
    case 6: return sign | (uint32_t(247 + rand_below(8)) << 23) | mant;
    case 7: return sign | (uint32_t(1 + rand_below(254)) << 23) | (mant & 0x7F0000u);
    case 8: return sign | (uint32_t(1 + rand_below(254)) << 23) | (mant & ~0xFFu) | 0x80u;
    default: return sign | (uint32_t(1 + rand_below(254)) << 23) | mant;
  }
}

uint32_t near_f32(uint32_t a) {
  uint32_t sign = (chance(50) ? a : ~a) & 0x80000000u;
  int exp = int((a >> 23) & 0xFF) + int(rand_below(7)) - 3;
  if (chance(30)) exp = int((a >> 23) & 0xFF) + int(rand_below(61)) - 30;
  if (exp < 0) exp = 0;
  if (exp > 254) exp = 254;
  uint32_t mant = a & 0x7FFFFFu;
  if (chance(50)) mant ^= uint32_t(rand_bits()) & ((1u << rand_below(24)) - 1);
  else mant = uint32_t(rand_bits()) & 0x7FFFFFu;
  return sign | (uint32_t(exp) << 23) | mant;
}

uint16_t rand_bf16() {
  uint16_t sign = uint16_t(rand_below(2) << 15);
  uint16_t mant = uint16_t(rand_bits() & 0x7F);
  switch (rand_below(10)) {
    case 0: return uint16_t(rand_bits());
    case 1: return sign;
    case 2: return sign | mant;
    case 3: return sign | 0x7F80;
    case 4: return sign | 0x7F80 | (mant ? mant : 1);
    case 5: return sign | uint16_t(rand_below(16) << 7) | mant;
    case 6: return sign | uint16_t((160 + rand_below(95)) << 7) | mant;
    default: return sign | uint16_t((1 + rand_below(254)) << 7) | mant;
  }
}

const uint32_t kDirectedF32[] = {
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
    0x80800000, 0x00800001, 0x00400000, 0x3F800000, 0xBF800000, 0x3F800001, 0xBF7FFFFF,
    0x3F7FFFFF, 0x33800000, 0x33800001, 0xB3800000, 0x34000000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F000000, 0x7F7FFFFE, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
    0xFFFFFFFF, 0x7FA00000, 0x4B000000, 0x4B000001, 0xCB000001, 0x40000000, 0x3F000000,
    0x1F800000, 0x20000000, 0x5F800000, 0x00000003, 0x3FFFFFFF, 0x3FC00000, 0x3FC00001,
};

const uint16_t kDirectedBf16[] = {
    0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x0081, 0x3F80, 0xBF80, 0x3F81, 0x3FFF,
    0x7F7F, 0xFF7F, 0x7F00, 0x5F80, 0x1F80, 0x2000, 0x2080, 0x7F80, 0xFF80, 0x7FC0, 0xFFC1,
    0x7F81, 0x0040, 0x00FF, 0x3F00, 0x4000, 0x1C80, 0x1C00, 0x1B80, 0x6000, 0x5F00,
};

#if defined(TB_FP)

struct FpPair {
  uint32_t a;
  uint32_t b;
};

// Each FP module gets its own operand stream, directed pairs first, then random.
struct FpStream {
  std::vector<FpPair> directed;
  size_t next = 0;
  bool bf16 = false;

  FpPair draw() {
    if (next < directed.size()) return directed[next++];
    FpPair pair;
    if (bf16) {
      pair.a = rand_bf16();
      pair.b = rand_bf16();
    } else {
      pair.a = rand_f32();
      pair.b = chance(50) ? near_f32(pair.a) : rand_f32();
      if (chance(5)) pair.b = pair.a ^ 0x80000000u;
    }
    return pair;
  }
};

int run_fp(long cycles) {
  Vtb_fp_top top;
  FpStream bmul_stream, add_stream, mul_stream, cvt_stream;
  bmul_stream.bf16 = true;
  for (uint16_t a : kDirectedBf16)
    for (uint16_t b : kDirectedBf16) bmul_stream.directed.push_back({a, b});
  for (uint32_t a : kDirectedF32)
    for (uint32_t b : kDirectedF32) {
      add_stream.directed.push_back({a, b});
      mul_stream.directed.push_back({a, b});
    }
  for (uint32_t a : kDirectedF32) cvt_stream.directed.push_back({a, 0});
  for (uint32_t high : {0x3F80u, 0x3F81u, 0x7F7Fu, 0xFF7Fu, 0x0000u, 0x007Fu, 0x7F80u, 0xFF80u})
    for (uint32_t low : {0x0000u, 0x0001u, 0x4000u, 0x7FFFu, 0x8000u, 0x8001u, 0xFFFFu})
      cvt_stream.directed.push_back({(high << 16) | low, 0});

  std::vector<FpPair> bmul_edges, add_edges, mul_edges;
  long checked_bmul = 0, checked_add = 0, checked_mul = 0, checked_cvt = 0;

  top.clk = 0;
  top.en = 0;
  top.eval();
  for (long cycle = 0; cycle < cycles; cycle++) {
    bool enable = (cycle < cycles / 2) ? true : chance(80);
    FpPair bmul_in = bmul_stream.draw();
    FpPair add_in = add_stream.draw();
    FpPair mul_in = mul_stream.draw();
    FpPair cvt_in = cvt_stream.draw();
    if (cvt_stream.next >= cvt_stream.directed.size() && chance(50)) cvt_in.a = near_f32(cvt_in.a);
    top.bmul_a = uint16_t(bmul_in.a);
    top.bmul_b = uint16_t(bmul_in.b);
    top.add_a = add_in.a;
    top.add_b = add_in.b;
    top.mul_a = mul_in.a;
    top.mul_b = mul_in.b;
    top.cvt_in = cvt_in.a;
    top.en = enable;
    top.eval();

    uint16_t cvt_expect = ref_to_bf16(cvt_in.a);
    if (top.cvt_out != cvt_expect)
      report("FAIL f32_to_bf16(%08x) = %04x, expected %04x\n", cvt_in.a, top.cvt_out,
             cvt_expect);
    checked_cvt++;

    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();

    if (!enable) continue;
    bmul_edges.push_back(bmul_in);
    add_edges.push_back(add_in);
    mul_edges.push_back(mul_in);

    if (bmul_edges.size() >= top.bmul_latency) {
      FpPair in = bmul_edges[bmul_edges.size() - top.bmul_latency];
      uint32_t expect = ref_bmul(uint16_t(in.a), uint16_t(in.b));
      if (top.bmul_product != expect)
        report("FAIL bf16_mul(%04x, %04x) = %08x, expected %08x\n", in.a, in.b,
               top.bmul_product, expect);
      checked_bmul++;
    }
    if (add_edges.size() >= top.add_latency) {
      FpPair in = add_edges[add_edges.size() - top.add_latency];
      uint32_t expect = ref_add(in.a, in.b);
      if (top.add_sum != expect)
        report("FAIL fp_add(%08x, %08x) = %08x, expected %08x\n", in.a, in.b, top.add_sum,
               expect);
      checked_add++;
    }
    if (mul_edges.size() >= top.mul_latency) {
      FpPair in = mul_edges[mul_edges.size() - top.mul_latency];
      uint32_t expect = ref_mul(in.a, in.b);
      if (top.mul_product != expect)
        report("FAIL fp_mul(%08x, %08x) = %08x, expected %08x\n", in.a, in.b, top.mul_product,
               expect);
      checked_mul++;
    }
    if (bmul_edges.size() > 8) {
      bmul_edges.erase(bmul_edges.begin());
      add_edges.erase(add_edges.begin());
      mul_edges.erase(mul_edges.begin());
    }
  }
  top.final();
  std::printf("fp: %ld bf16_mul, %ld fp_add, %ld fp_mul, %ld f32_to_bf16 results checked\n",
              checked_bmul, checked_add, checked_mul, checked_cvt);
  return 0;
}

#else

// Array test: the testbench plays the distributor and the writeback.
constexpr int N = TB_ARRAY_N;
constexpr int PHASES = 4;
constexpr int CHAIN = PHASES * N;
constexpr int LOG2N = (N == 16) ? 4 : (N == 8) ? 3 : 2;
constexpr int B_LAT = 2 + 2 + 4 + 4 * LOG2N + 1;
constexpr int B_GAP = 4 * LOG2N + 1;

template <typename T>
void put(T &sig, int lsb, int width, uint32_t value) {
  uint64_t mask = ((width >= 32) ? 0xFFFFFFFFull : ((1ull << width) - 1)) << lsb;
  uint64_t now = static_cast<uint64_t>(sig);
  sig = static_cast<T>((now & ~mask) | ((uint64_t(value) << lsb) & mask));
}

template <std::size_t W>
void put(VlWide<W> &sig, int lsb, int width, uint32_t value) {
  uint32_t mask = ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1)) << (lsb % 32);
  sig[lsb / 32] = (sig[lsb / 32] & ~mask) | ((value << (lsb % 32)) & mask);
}

template <typename T>
uint32_t get(const T &sig, int lsb, int width) {
  uint64_t mask = (width >= 32) ? 0xFFFFFFFFull : ((1ull << width) - 1);
  return static_cast<uint32_t>((static_cast<uint64_t>(sig) >> lsb) & mask);
}

template <std::size_t W>
uint32_t get(const VlWide<W> &sig, int lsb, int width) {
  uint32_t mask = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1);
  return (sig[lsb / 32] >> (lsb % 32)) & mask;
}

struct Lane {
  uint32_t value = 0;
  bool full = false;
};

using Vector = std::vector<Lane>;

Lane combine(const Lane &x, const Lane &y) {
  if (!x.full) return y;
  if (!y.full) return x;
  return {ref_add(x.value, y.value), true};
}

struct Slot {
  bool valid = false;
  bool mode = false;
  bool last = false;
  uint16_t row[N] = {};
  bool row_act[N] = {};
  uint16_t col[N] = {};
  bool col_act[N] = {};
  bool stat_load = false;
  int stat_row = 0;
};

// Reference model of the array, written from the slot, phase and chain rules
struct Model {
  Lane acc[N][N][PHASES];
  Lane shadow[N][N][PHASES];
  Lane b_acc[N][PHASES];
  uint16_t stat[N][N] = {};
  int swaps = 0;
  int preloads = CHAIN;
  std::deque<Vector> wb_expect;
  std::deque<std::pair<long, Vector>> b_expect;

  void slot(long t, const Slot &s) {
    int phase = int(t % PHASES);
    if (!s.mode) {
      for (int r = 0; r < N; r++)
        for (int c = 0; c < N; c++)
          if (s.valid && s.row_act[r] && s.col_act[c])
            acc[r][c][phase] = combine({ref_bmul(s.row[r], s.col[c]), true}, acc[r][c][phase]);
      if (s.last) {
        for (int r = 0; r < N; r++)
          for (int c = 0; c < N; c++) std::swap(acc[r][c][phase], shadow[r][c][phase]);
        if (++swaps == PHASES) {
          swaps = 0;
          if (preloads != CHAIN) report("FAIL testbench: block end before the chain drained\n");
          preloads = 0;
          for (int k = 0; k < CHAIN; k++) {
            Vector out(N);
            for (int c = 0; c < N; c++) {
              out[c] = shadow[N - 1 - k / PHASES][c][PHASES - 1 - k % PHASES];
              if (!out[c].full) out[c].value = 0;
            }
            wb_expect.push_back(out);
          }
        }
      }
    } else {
      Vector result(N);
      for (int c = 0; c < N; c++) {
        std::vector<Lane> level(N);
        for (int r = 0; r < N; r++)
          if (s.valid && s.row_act[r] && s.col_act[c]) level[r] = {ref_bmul(s.row[r], stat[r][c]), true};
        while (level.size() > 1) {
          std::vector<Lane> next;
          for (size_t i = 0; i < level.size(); i += 2) next.push_back(combine(level[i], level[i + 1]));
          level = next;
        }
        b_acc[c][phase] = combine(level[0], b_acc[c][phase]);
        result[c] = b_acc[c][phase];
        if (!result[c].full) result[c].value = 0;
        if (s.last) b_acc[c][phase] = Lane();
      }
      if (s.last) b_expect.push_back({t + B_LAT, result});
    }
    if (s.stat_load)
      for (int c = 0; c < N; c++) stat[s.stat_row][c] = s.col[c];
  }

  void preload(const Vector &lanes) {
    if (preloads >= CHAIN) {
      report("FAIL testbench: preload outside a drain\n");
      return;
    }
    for (int c = 0; c < N; c++)
      shadow[N - 1 - preloads / PHASES][c][PHASES - 1 - preloads % PHASES] = lanes[c];
    preloads++;
  }

  bool accumulators_empty() const {
    for (int r = 0; r < N; r++)
      for (int c = 0; c < N; c++)
        for (int p = 0; p < PHASES; p++)
          if (acc[r][c][p].full) return false;
    return true;
  }
};

uint16_t rand_operand() {
  if (chance(2)) return rand_bf16();
  uint16_t sign = uint16_t(rand_below(2) << 15);
  return sign | uint16_t((112 + rand_below(32)) << 7) | uint16_t(rand_bits() & 0x7F);
}

uint32_t rand_preload() {
  switch (rand_below(20)) {
    case 0: return 0x80000000u;
    case 1: return 0x00000000u;
    case 2: return uint32_t(rand_bits()) & 0x807FFFFFu;
    case 3: return chance(50) ? 0x7F800000u : 0xFF800000u;
    case 4: return 0x7FC00000u;
    default:
      return (uint32_t(rand_below(2)) << 31) | (uint32_t(100 + rand_below(50)) << 23) |
             (uint32_t(rand_bits()) & 0x7FFFFFu);
  }
}

enum class Plan { kRunA, kEndA, kWaitA, kLoadB, kRunB, kEndB, kGapB, kDone };

int run_array(long cycles) {
  Vqn_array top;
  Model model;
  uint32_t act_density = 90;
  uint32_t valid_density = 80;
  uint32_t ready_density = 70;

  // Reset with random inputs
  top.clk = 0;
  top.rst_n = 1;
  top.eval();
  top.rst_n = 0;
  top.eval();
  for (int i = 0; i < 5; i++) {
    top.dist_arr_valid = rand_below(2);
    top.wb_arr_ready = rand_below(2);
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
  }
  top.rst_n = 1;
  top.eval();

  bool credit = true;
  int block_slots = 0;
  int block_target = 8;
  int lasts_left = 0;
  int blocks_a = 0;
  int segments = 0;
  int gap = 0;
  int load_row = 0;
  int b_phase_lasts = 0;
  bool pre_pending = false;
  bool pre_empty_only = false;
  Vector pre_lanes(N);
  int pre_sent = CHAIN;
  bool wb_hold = false;
  uint32_t wb_hold_data[N] = {};
  long credits = 0, groups = 0, wb_checked = 0, b_checked = 0;
  Plan plan = Plan::kRunA;
  long last_progress = 0;

  for (long t = 0;; t++) {
    if (t - last_progress > 20000) {
      report("FAIL watchdog: no progress for 20000 cycles at cycle %ld\n", t);
      break;
    }
    if (plan == Plan::kDone && model.wb_expect.empty() && model.b_expect.empty() &&
        pre_sent == CHAIN && credit && t > cycles)
      break;

    // Distributor slot
    Slot s;
    s.mode = (plan == Plan::kLoadB || plan == Plan::kRunB || plan == Plan::kEndB ||
              plan == Plan::kGapB);
    s.valid = chance(valid_density);
    for (int i = 0; i < N; i++) {
      s.row[i] = rand_operand();
      s.col[i] = rand_operand();
      s.row_act[i] = chance(act_density);
      s.col_act[i] = chance(act_density);
    }
    switch (plan) {
      case Plan::kRunA:
      case Plan::kEndA:
        if (plan == Plan::kEndA) s.valid = false;
        if (lasts_left > 0) {
          s.last = true;
          lasts_left--;
        } else if (++block_slots >= block_target && credit) {
          credit = false;
          s.last = true;
          lasts_left = PHASES - 1;
          block_slots = 0;
          block_target = int(rand_below(3) ? rand_below(12) : rand_below(80));
          groups++;
          if (plan == Plan::kRunA) blocks_a++;
        }
        s.stat_load = chance(5);
        s.stat_row = int(rand_below(N));
        break;
      case Plan::kWaitA:
        s.valid = false;
        break;
      case Plan::kLoadB:
        s.valid = false;
        s.stat_load = true;
        s.stat_row = load_row++;
        break;
      case Plan::kRunB:
        s.last = s.valid && chance(25);
        s.stat_load = chance(20);
        s.stat_row = int(rand_below(N));
        break;
      case Plan::kEndB:
        s.valid = false;
        s.last = true;
        b_phase_lasts++;
        break;
      case Plan::kGapB:
        s.valid = false;
        gap++;
        break;
      case Plan::kDone:
        s.valid = false;
        if (lasts_left > 0) {
          s.last = true;
          lasts_left--;
        } else if (credit && !model.accumulators_empty()) {
          credit = false;
          s.last = true;
          lasts_left = PHASES - 1;
          groups++;
        }
        break;
    }
    top.dist_arr_valid = s.valid;
    top.dist_arr_mode = s.mode;
    top.dist_arr_last = s.last;
    top.dist_arr_stat_load = s.stat_load;
    top.dist_arr_stat_row = s.stat_row;
    for (int i = 0; i < N; i++) {
      put(top.dist_arr_row_data, 16 * i, 16, s.row[i]);
      put(top.dist_arr_col_data, 16 * i, 16, s.col[i]);
      put(top.dist_arr_row_act, i, 1, s.row_act[i]);
      put(top.dist_arr_col_act, i, 1, s.col_act[i]);
    }

    // Preload vector, held until accepted
    if (!pre_pending && pre_sent < CHAIN && chance(70)) {
      pre_pending = true;
      for (int c = 0; c < N; c++) {
        pre_lanes[c].full = !pre_empty_only && chance(60);
        pre_lanes[c].value = pre_lanes[c].full ? rand_preload() : uint32_t(rand_bits());
      }
    }
    top.dist_arr_pre_valid = pre_pending;
    for (int c = 0; c < N; c++) {
      put(top.dist_arr_pre_data, 32 * c, 32, pre_pending ? pre_lanes[c].value : uint32_t(rand_bits()));
      put(top.dist_arr_pre_full, c, 1, pre_pending ? pre_lanes[c].full : chance(50));
    }

    // Writeback with random stalls
    if ((t / 64) % 4 == 3) ready_density = 20;
    else ready_density = 75;
    top.wb_arr_ready = chance(ready_density);
    top.eval();

    if (wb_hold) {
      bool same = top.arr_wb_valid;
      for (int c = 0; c < N && same; c++) same = get(top.arr_wb_data, 32 * c, 32) == wb_hold_data[c];
      if (!same) report("FAIL arr_wb_valid or data changed before acceptance at cycle %ld\n", t);
    }
    wb_hold = top.arr_wb_valid && !top.wb_arr_ready;
    for (int c = 0; c < N; c++) wb_hold_data[c] = get(top.arr_wb_data, 32 * c, 32);

    if (top.arr_wb_valid && top.wb_arr_ready) {
      last_progress = t;
      if (model.wb_expect.empty()) {
        report("FAIL unexpected drained vector at cycle %ld\n", t);
      } else {
        const Vector &want = model.wb_expect.front();
        for (int c = 0; c < N; c++) {
          uint32_t data = get(top.arr_wb_data, 32 * c, 32);
          bool full = get(top.arr_wb_full, c, 1);
          if (data != want[c].value || full != want[c].full)
            report("FAIL drained vector %ld lane %d: %08x full %d, expected %08x full %d\n",
                   wb_checked, c, data, full, want[c].value, want[c].full);
        }
        model.wb_expect.pop_front();
        wb_checked++;
      }
    }

    bool b_due = !model.b_expect.empty() && model.b_expect.front().first == t;
    if (getenv("TB_TRACE") && (top.arr_wb_b_valid || b_due || s.last || top.arr_dist_chain_credit))
      std::printf("t=%ld plan=%d mode=%d valid=%d last=%d bvalid=%d bdue=%d credit=%d next_due=%ld\n", t, int(plan), s.mode, s.valid, s.last,
                  top.arr_wb_b_valid, b_due, top.arr_dist_chain_credit, model.b_expect.empty() ? -1L : model.b_expect.front().first);
    if (top.arr_wb_b_valid != b_due) report("FAIL arr_wb_b_valid %d at cycle %ld\n", top.arr_wb_b_valid, t);
    if (b_due) {
      last_progress = t;
      const Vector &want = model.b_expect.front().second;
      for (int c = 0; c < N; c++) {
        uint32_t data = get(top.arr_wb_b_data, 32 * c, 32);
        if (data != want[c].value)
          report("FAIL mode B result %ld lane %d: %08x, expected %08x\n", b_checked, c, data, want[c].value);
      }
      model.b_expect.pop_front();
      b_checked++;
    }

    bool pre_accepted = pre_pending && top.arr_dist_pre_ready;
    bool credit_pulse = top.arr_dist_chain_credit;

    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();

    // Bookkeeping after the edge
    model.slot(t, s);
    if (s.last && !s.mode && lasts_left == PHASES - 1) pre_sent = 0;
    if (pre_accepted) {
      model.preload(pre_lanes);
      pre_pending = false;
      pre_sent++;
      last_progress = t;
    }
    if (credit_pulse) {
      credits++;
      credit = true;
      last_progress = t;
    }
    if (plan == Plan::kRunA && t >= cycles) {
      plan = Plan::kDone;
      pre_empty_only = true;
    }
    switch (plan) {
      case Plan::kRunA:
        if (blocks_a >= 6 && lasts_left == 0) {
          plan = Plan::kEndA;
          pre_empty_only = true;
        }
        break;
      case Plan::kEndA:
        if (lasts_left == 0 && model.swaps == 0 && model.accumulators_empty() && pre_sent == CHAIN &&
            credit)
          plan = Plan::kWaitA;
        break;
      case Plan::kWaitA:
        plan = (segments == 0) ? Plan::kLoadB : Plan::kRunB;
        load_row = 0;
        break;
      case Plan::kLoadB:
        if (load_row == N) plan = Plan::kRunB;
        break;
      case Plan::kRunB:
        if (chance(1)) {
          plan = Plan::kEndB;
          b_phase_lasts = 0;
        }
        break;
      case Plan::kEndB:
        if (b_phase_lasts == PHASES) {
          plan = Plan::kGapB;
          gap = 0;
        }
        break;
      case Plan::kGapB:
        if (gap >= B_GAP - 1) {
          plan = Plan::kRunA;
          blocks_a = 0;
          segments++;
          pre_empty_only = false;
          act_density = chance(50) ? 90 : 30;
          valid_density = chance(50) ? 80 : 40;
        }
        break;
      default:
        break;
    }
  }

  top.final();
  if (credits != groups) report("FAIL %ld credits for %ld block ends\n", credits, groups);
  if (!model.wb_expect.empty()) report("FAIL %zu drained vectors missing\n", model.wb_expect.size());
  std::printf("array N=%d: %ld block ends, %ld drained vectors, %ld mode B results, %d mode switches\n", N,
              groups, wb_checked, b_checked, 2 * segments);
  return 0;
}

#endif

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
#if defined(TB_FP)
  long cycles = 4000000;
#else
  long cycles = (TB_ARRAY_N > 4) ? 100000 : 200000;
#endif
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+cycles=", 8) == 0) cycles = std::atol(argv[i] + 8);
    else if (std::strncmp(argv[i], "+seed=", 6) == 0) rng.seed(std::strtoull(argv[i] + 6, nullptr, 0));
#if defined(TB_FP)
  run_fp(cycles);
#else
  run_array(cycles);
#endif
  if (errors) {
    std::printf("FAIL: %ld mismatches\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
