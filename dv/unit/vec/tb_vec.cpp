// Unit testbench for qn_vseq and qn_vec
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <regex>
#include <sstream>
#include <random>
#include <string>
#include <vector>

#include "Vqn_vec_unit_top.h"
#include "verilated.h"

namespace {

constexpr int kWords = 8192;
constexpr int kDataLast = 6143;
constexpr int kRdLat = 4;
constexpr int kTags = 8;
constexpr uint32_t kQnan32 = 0x7FC00000u;
constexpr uint16_t kQnan16 = 0x7FC0u;

enum Op : uint8_t {
  BIAS_ADD = 0x20,
  BIAS_GRAD = 0x21,
  RELU = 0x22,
  RELU_BWD = 0x23,
  SIGMOID = 0x24,
  SIGMOID_BWD = 0x25,
  MAXPOOL = 0x26,
  MAXPOOL_BWD = 0x27,
  AVGPOOL = 0x28,
  AVGPOOL_BWD = 0x29,
  MSE_GRAD = 0x2A,
  SCALE = 0x2B,
  CVT = 0x2C,
  ADD = 0x2D,
};
constexpr uint8_t kOps[] = {BIAS_ADD, BIAS_GRAD, RELU,        RELU_BWD, SIGMOID,     SIGMOID_BWD, MAXPOOL,
                            MAXPOOL_BWD, AVGPOOL, AVGPOOL_BWD, MSE_GRAD, SCALE, CVT, ADD};
constexpr int kOpCount = sizeof(kOps) / sizeof(kOps[0]);
constexpr uint8_t kNewOps[] = {SIGMOID, SIGMOID_BWD, MAXPOOL, MAXPOOL_BWD, AVGPOOL, AVGPOOL_BWD};
enum Fmt { FMT_BF16 = 0, FMT_FP32 = 1, FMT_RAW = 2 };

struct Word {
  uint32_t w[8];
};

uint32_t f2u(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}
float u2f(uint32_t u) {
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}
bool is_nan32(uint32_t u) { return (u & 0x7F800000u) == 0x7F800000u && (u & 0x7FFFFFu); }
uint32_t canon(float f) { return std::isnan(f) ? kQnan32 : f2u(f); }
uint16_t to_bf16(uint32_t u) {
  if (is_nan32(u)) return kQnan16;
  uint32_t round = 0x7FFFu + ((u >> 16) & 1u);
  return static_cast<uint16_t>((u + round) >> 16);
}

// element access in a scratchpad word
uint32_t get_elem(const Word &word, int fmt, int lane) {
  if (fmt == FMT_FP32) return word.w[lane];
  return (word.w[lane / 2] >> (16 * (lane % 2))) & 0xFFFFu;
}
void set_elem(Word &word, int fmt, int lane, uint32_t value) {
  if (fmt == FMT_FP32) {
    word.w[lane] = value;
  } else {
    uint32_t &slot = word.w[lane / 2];
    int shift = 16 * (lane % 2);
    slot = (slot & ~(0xFFFFu << shift)) | ((value & 0xFFFFu) << shift);
  }
}
float widen(uint32_t raw, int fmt) { return u2f(fmt == FMT_FP32 ? raw : raw << 16); }
uint32_t narrow(float f, int fmt) {
  uint32_t u = canon(f);
  return fmt == FMT_FP32 ? u : to_bf16(u);
}
int lanes_of(int fmt) { return fmt == FMT_FP32 ? 8 : 16; }

struct Cmd {
  uint8_t op;
  int a_fmt, b_fmt, c_fmt;
  int a, b, c;
  int ch, h, w;
  uint32_t imm;
  int tag;
  int index;
  int a_lo, a_hi, b_lo, b_hi, c_lo, c_hi;  // operand hulls, b_lo > b_hi when unused
  bool b_out;                              // B is written (the MAXPOOL mask)
};

struct Expect {
  int addr;
  Word data;
  int fmt;
  bool grad;
  bool last;
  int tag;
  int cmd;
};

bool uses_b(uint8_t op) {
  return op == BIAS_ADD || op == BIAS_GRAD || op == RELU_BWD || op == MSE_GRAD || op == ADD ||
         op == SIGMOID_BWD || op == MAXPOOL_BWD;
}
bool is_bias(uint8_t op) { return op == BIAS_ADD || op == BIAS_GRAD; }
bool is_grad(uint8_t op) {
  return op == BIAS_GRAD || op == RELU_BWD || op == MSE_GRAD || op == SIGMOID_BWD ||
         op == MAXPOOL_BWD || op == AVGPOOL_BWD;
}
bool is_pool_fwd(uint8_t op) { return op == MAXPOOL || op == AVGPOOL; }
bool is_pool_bwd(uint8_t op) { return op == MAXPOOL_BWD || op == AVGPOOL_BWD; }
bool is_pool(uint8_t op) { return is_pool_fwd(op) || is_pool_bwd(op); }
int row_words(int w, int fmt) { return (w + lanes_of(fmt) - 1) / lanes_of(fmt); }
int map_words(int ch, int h, int w, int fmt) { return ch * h * row_words(w, fmt); }
int map_words(const Cmd &c, int fmt) { return map_words(c.ch, c.h, c.w, fmt); }
int vec_words(int ch, int fmt) { return (ch + lanes_of(fmt) - 1) / lanes_of(fmt); }

// operand sizes in words
int a_size(const Cmd &c) {
  return is_pool_bwd(c.op) ? map_words(c.ch, c.h / 2, c.w / 2, c.a_fmt) : map_words(c, c.a_fmt);
}
int b_size(const Cmd &c) {
  if (is_bias(c.op)) return vec_words(c.ch, c.b_fmt);
  if (c.op == MAXPOOL || c.op == MAXPOOL_BWD) return map_words(c.ch, c.h / 2, c.w / 2, FMT_RAW);
  return map_words(c, c.b_fmt);
}
int c_size(const Cmd &c) {
  if (c.op == BIAS_GRAD) return vec_words(c.ch, c.c_fmt);
  if (is_pool_fwd(c.op)) return map_words(c.ch, c.h / 2, c.w / 2, c.c_fmt);
  return map_words(c, c.c_fmt);
}

// the sigmoid of the generated table: lower bound of |x|, then c0 to c5 per segment
struct Segment {
  float lower;
  float coeff[6];
};
std::vector<Segment> g_sigmoid;

bool load_sigmoid(const std::string &path) {
  std::ifstream file(path);
  if (!file) return false;
  std::stringstream text;
  text << file.rdbuf();
  std::string content = text.str();
  std::regex literal("32'[hH]([0-9a-fA-F_]+)");
  std::vector<uint32_t> values;
  for (auto it = std::sregex_iterator(content.begin(), content.end(), literal);
       it != std::sregex_iterator(); ++it) {
    std::string digits;
    for (char ch : (*it)[1].str())
      if (ch != '_') digits += ch;
    values.push_back(static_cast<uint32_t>(std::stoul(digits, nullptr, 16)));
  }
  if (values.empty() || values.size() % 7 != 0) return false;
  for (size_t i = 0; i < values.size(); i += 7) {
    Segment segment;
    segment.lower = u2f(values[i]);
    for (int k = 0; k < 6; k++) segment.coeff[k] = u2f(values[i + 1 + k]);
    g_sigmoid.push_back(segment);
  }
  return true;
}

// s(x) in FP32: Horner on |x| in the segment with the largest lower bound <= |x|, then 1 - p for
// x < 0, saturated to 1 and 0 for |x| >= 16
float sigmoid(float x) {
  if (std::isnan(x)) return u2f(kQnan32);
  float magnitude = std::fabs(x);
  bool negative = x < 0.0f;
  if (magnitude >= 16.0f) return negative ? 0.0f : 1.0f;
  const Segment *segment = &g_sigmoid[0];
  for (const Segment &candidate : g_sigmoid)
    if (candidate.lower <= magnitude) segment = &candidate;
  float p = segment->coeff[5];
  for (int k = 4; k >= 0; k--) {
    float product = p * magnitude;
    p = product + segment->coeff[k];
  }
  return negative ? 1.0f - p : p;
}
float sigmoid_bwd(float a, float b) {
  float s = sigmoid(b);
  float d = 1.0f - s;
  float q = s * d;
  return a * q;
}

// reference model of the vector commands, written from the interface specification
class Reference {
 public:
  std::vector<Word> spad = std::vector<Word>(kWords);
  int ls_exp = 0;

  // result classes seen, to show the corners were reached
  uint64_t seen_nan = 0, seen_inf = 0, seen_subnormal = 0, seen_neg_zero = 0;
  uint64_t seen_odd_w = 0, seen_odd_ch = 0, seen_in_place = 0;
  uint64_t seen_tie = 0, seen_nan_window = 0, seen_sig_sat = 0, seen_sig_neg = 0;
  uint64_t seen_mask_hit = 0, seen_pool_upper = 0;

  std::vector<Expect> run(const Cmd &cmd) {
    std::vector<Expect> out;
    if (cmd.op == BIAS_GRAD) {
      bias_grad(cmd, out);
    } else if (is_pool_fwd(cmd.op)) {
      pool_forward(cmd, out);
    } else {
      element_wise(cmd, out);
    }
    for (auto &e : out) {
      spad[e.addr] = e.data;
      if (e.fmt == FMT_RAW) continue;
      for (int l = 0; l < lanes_of(e.fmt); l++) {
        uint32_t v = get_elem(e.data, e.fmt, l);
        if (e.fmt == FMT_BF16) v <<= 16;
        if (is_nan32(v)) seen_nan++;
        if ((v & 0x7FFFFFFFu) == 0x7F800000u) seen_inf++;
        if ((v & 0x7F800000u) == 0 && (v & 0x7FFFFFu)) seen_subnormal++;
        if (v == 0x80000000u) seen_neg_zero++;
      }
    }
    seen_odd_w += (cmd.w % 16) != 0;
    seen_odd_ch += (cmd.ch % 8) != 0;
    seen_in_place += cmd.c == cmd.a;
    return out;
  }

 private:
  float pow2e() const { return std::ldexp(1.0f, ls_exp); }

  // element of a map of h rows and w columns
  uint32_t raw(int base, int fmt, int h, int w, int c, int y, int x) const {
    int L = lanes_of(fmt);
    const Word &word = spad[(base + (c * h + y) * row_words(w, fmt) + x / L) & (kWords - 1)];
    return get_elem(word, fmt, x % L);
  }
  float elem(int base, int fmt, const Cmd &cmd, int c, int y, int x) const {
    return widen(raw(base, fmt, cmd.h, cmd.w, c, y, x), fmt);
  }
  float bias(const Cmd &cmd, int c) const {
    int L = lanes_of(cmd.b_fmt);
    return widen(get_elem(spad[(cmd.b + c / L) & (kWords - 1)], cmd.b_fmt, c % L), cmd.b_fmt);
  }

  float compute(const Cmd &cmd, float a, float b) const {
    float imm = u2f(cmd.imm);
    switch (cmd.op) {
      case BIAS_ADD:
      case ADD:
        return a + b;
      case RELU:
        if (std::isnan(a)) return u2f(kQnan32);
        return a > 0.0f ? a : 0.0f;
      case RELU_BWD:
        return b > 0.0f ? a : 0.0f;
      case MSE_GRAD: {
        float d = a - b;
        float s = d * imm;
        return s * pow2e();
      }
      case SCALE:
        return a * imm;
      case SIGMOID:
        return sigmoid(a);
      case SIGMOID_BWD:
        return sigmoid_bwd(a, b);
      default:
        return a;
    }
  }

  // full-size result of the pooling backward commands
  float pool_back(const Cmd &cmd, int c, int y, int x) {
    int ph = cmd.h / 2, pw = cmd.w / 2;
    float a = widen(raw(cmd.a, cmd.a_fmt, ph, pw, c, y / 2, x / 2), cmd.a_fmt);
    if (cmd.op == AVGPOOL_BWD) return a * 0.25f;
    uint32_t chosen = raw(cmd.b, FMT_RAW, ph, pw, c, y / 2, x / 2) & 3u;
    if (static_cast<int>(chosen) != (y % 2) * 2 + x % 2) return 0.0f;
    seen_mask_hit++;
    return a;
  }

  void element_wise(const Cmd &cmd, std::vector<Expect> &out) {
    int rw_c = row_words(cmd.w, cmd.c_fmt);
    int Lc = lanes_of(cmd.c_fmt);
    for (int c = 0; c < cmd.ch; c++) {
      for (int y = 0; y < cmd.h; y++) {
        for (int k = 0; k < rw_c; k++) {
          Expect e{};
          e.addr = (cmd.c + (c * cmd.h + y) * rw_c + k) & (kWords - 1);
          e.fmt = cmd.c_fmt;
          e.grad = is_grad(cmd.op);
          e.tag = cmd.tag;
          e.cmd = cmd.index;
          for (int l = 0; l < Lc; l++) {
            int x = k * Lc + l;
            if (x >= cmd.w) continue;
            if (is_pool_bwd(cmd.op)) {
              set_elem(e.data, cmd.c_fmt, l, narrow(pool_back(cmd, c, y, x), cmd.c_fmt));
              continue;
            }
            float a = elem(cmd.a, cmd.a_fmt, cmd, c, y, x);
            float b = 0.0f;
            if (is_bias(cmd.op))
              b = bias(cmd, c);
            else if (uses_b(cmd.op))
              b = elem(cmd.b, cmd.b_fmt, cmd, c, y, x);
            if (cmd.op == SIGMOID || cmd.op == SIGMOID_BWD) {
              float arg = cmd.op == SIGMOID ? a : b;
              seen_sig_sat += std::fabs(arg) >= 16.0f;
              seen_sig_neg += arg < 0.0f;
            }
            set_elem(e.data, cmd.c_fmt, l, narrow(compute(cmd, a, b), cmd.c_fmt));
          }
          out.push_back(e);
        }
      }
    }
    out.back().last = true;
  }

  // Pooling forward. Words leave in walk order: per pooled row and group of 16 input columns, the
  // output word when the group completes it (every group for FP32) and then the mask word.
  void pool_forward(const Cmd &cmd, std::vector<Expect> &out) {
    int ph = cmd.h / 2, pw = cmd.w / 2;
    int groups = (cmd.w + 15) / 16;
    int rw_c = row_words(pw, cmd.c_fmt);
    int rw_m = row_words(pw, FMT_RAW);
    for (int c = 0; c < cmd.ch; c++) {
      for (int y = 0; y < ph; y++) {
        Word value_word{}, mask_word{};
        for (int g = 0; g < groups; g++) {
          bool complete = (g % 2 == 1) || g == groups - 1;
          for (int j = 0; j < 8; j++) {
            int x = 8 * g + j;
            if (x >= pw) break;
            float window[4];
            for (int i = 0; i < 4; i++)
              window[i] = elem(cmd.a, cmd.a_fmt, cmd, c, 2 * y + i / 2, 2 * x + i % 2);
            float value;
            int best = 0;
            if (cmd.op == AVGPOOL) {
              float top = window[0] + window[1];
              float bottom = window[2] + window[3];
              value = (top + bottom) * 0.25f;
            } else {
              for (int i = 1; i < 4 && !std::isnan(window[best]); i++)
                if (std::isnan(window[i]) || window[i] > window[best]) best = i;
              value = window[best];
              bool nan = false, tie = false;
              for (int i = 0; i < 4; i++) {
                nan |= std::isnan(window[i]);
                if (i != best && window[i] == window[best]) tie = true;
              }
              seen_nan_window += nan;
              seen_tie += tie;
            }
            int lane_c = cmd.c_fmt == FMT_FP32 ? j : 8 * (g % 2) + j;
            set_elem(value_word, cmd.c_fmt, lane_c, narrow(value, cmd.c_fmt));
            set_elem(mask_word, FMT_RAW, 8 * (g % 2) + j, static_cast<uint32_t>(best));
          }
          seen_pool_upper += g % 2;
          if (cmd.c_fmt == FMT_FP32 || complete) {
            Expect e{};
            int word = cmd.c_fmt == FMT_FP32 ? g : g / 2;
            e.addr = (cmd.c + (c * ph + y) * rw_c + word) & (kWords - 1);
            e.data = value_word;
            e.fmt = cmd.c_fmt;
            e.tag = cmd.tag;
            e.cmd = cmd.index;
            out.push_back(e);
            value_word = Word{};
          }
          if (cmd.op == MAXPOOL && complete) {
            Expect e{};
            e.addr = (cmd.b + (c * ph + y) * rw_m + g / 2) & (kWords - 1);
            e.data = mask_word;
            e.fmt = FMT_RAW;
            e.tag = cmd.tag;
            e.cmd = cmd.index;
            out.push_back(e);
            mask_word = Word{};
          }
        }
      }
    }
    out.back().last = true;
  }

  // empty accumulators: a flag next to the value
  struct Acc {
    bool full = false;
    float v = 0.0f;
  };
  static Acc combine(Acc x, Acc y) {
    if (!x.full) return y;
    if (!y.full) return x;
    return Acc{true, x.v + y.v};
  }

  void bias_grad(const Cmd &cmd, std::vector<Expect> &out) const {
    int La = lanes_of(cmd.a_fmt);
    int rw = row_words(cmd.w, cmd.a_fmt);
    int Lc = lanes_of(cmd.c_fmt);
    std::vector<float> result(cmd.ch);
    for (int c = 0; c < cmd.ch; c++) {
      Acc part[32];
      for (int y = 0; y < cmd.h; y++) {
        for (int k = 0; k < rw; k++) {
          int m = y * rw + k;
          for (int l = 0; l < La; l++) {
            if (k * La + l >= cmd.w) continue;
            int j = La * m + l;
            float v = elem(cmd.a, cmd.a_fmt, cmd, c, y, k * La + l);
            part[j % 32] = combine(part[j % 32], Acc{true, v});
          }
        }
      }
      Acc level[32];
      for (int p = 0; p < 32; p++) level[p] = part[p];
      for (int n = 16; n >= 1; n /= 2)
        for (int p = 0; p < n; p++) level[p] = combine(level[2 * p], level[2 * p + 1]);
      float t = level[0].full ? level[0].v : 0.0f;
      result[c] = bias(cmd, c) + t;
    }
    int nw = vec_words(cmd.ch, cmd.c_fmt);
    for (int k = 0; k < nw; k++) {
      Expect e{};
      e.addr = (cmd.c + k) & (kWords - 1);
      e.fmt = cmd.c_fmt;
      e.grad = true;
      e.tag = cmd.tag;
      e.cmd = cmd.index;
      for (int l = 0; l < Lc; l++) {
        int c = k * Lc + l;
        if (c < cmd.ch) set_elem(e.data, cmd.c_fmt, l, narrow(result[c], cmd.c_fmt));
      }
      out.push_back(e);
    }
    out.back().last = true;
  }
};

// value generator with corner cases
class Values {
 public:
  explicit Values(uint32_t seed) : rng(seed) {}
  std::mt19937 rng;

  uint32_t bits(uint32_t n) { return n >= 32 ? rng() : rng() & ((1u << n) - 1u); }
  int range(int lo, int hi) { return lo + static_cast<int>(rng() % static_cast<uint32_t>(hi - lo + 1)); }
  bool chance(int percent) { return static_cast<int>(rng() % 100u) < percent; }

  uint32_t fp32() {
    uint32_t sign = bits(1) << 31;
    int pick = range(0, 99);
    if (pick < 35) return sign | (static_cast<uint32_t>(range(110, 140)) << 23) | bits(23);
    if (pick < 50) return sign | (static_cast<uint32_t>(range(1, 254)) << 23) | bits(23);
    if (pick < 58) return sign | (bits(23) | 1u);
    if (pick < 64) return sign;
    if (pick < 68) return sign | 0x7F800000u;
    if (pick < 72) return sign | 0x7F800000u | (bits(23) | (bits(1) ? 0x400000u : 1u));
    if (pick < 78) return sign | (static_cast<uint32_t>(range(250, 254)) << 23) | bits(23);
    if (pick < 84) return sign | (static_cast<uint32_t>(range(1, 3)) << 23) | bits(23);
    if (pick < 92) return f2u(static_cast<float>(range(-4, 4)) * 0.5f);
    return sign | (static_cast<uint32_t>(range(120, 135)) << 23) | (bits(4) << 19);
  }
  uint32_t bf16() {
    uint32_t u = fp32();
    uint16_t h = static_cast<uint16_t>(u >> 16);
    if (is_nan32(u) && !(h & 0x7F)) h |= static_cast<uint16_t>(bits(1) ? 0x40 : 1);
    return h;
  }
  uint32_t elem(int fmt) { return fmt == FMT_FP32 ? fp32() : bf16(); }

  // sigmoid arguments: the working range, segment edges and their neighbours, saturation
  uint32_t sigmoid_arg() {
    int pick = range(0, 99);
    float x;
    if (pick < 55) {
      x = std::ldexp(static_cast<float>(bits(24)), -19) - 16.5f;
    } else if (pick < 80) {
      x = static_cast<float>(range(-33, 33)) * 0.5f;
      if (bits(1)) x = std::nextafter(x, bits(1) ? 20.0f : -20.0f);
    } else if (pick < 88) {
      x = (bits(1) ? -1.0f : 1.0f) * std::ldexp(1.0f + std::ldexp(static_cast<float>(bits(23)), -23),
                                                 range(-140, -1));
    } else {
      return fp32();
    }
    return f2u(x);
  }

  // few distinct values, so pooling windows hold ties, signed zeros and NaNs
  uint32_t pool_value() {
    static const uint32_t kSet[] = {0x00000000u, 0x80000000u, 0x3F800000u, 0xBF800000u,
                                    0x40000000u, 0x00000001u, 0x80000001u, 0x7F800000u,
                                    0xFF800000u, 0x7FC00000u, 0xFFA00001u, 0x3F800000u};
    return kSet[range(0, 11)];
  }

  uint32_t elem(int fmt, int mode) {
    uint32_t u = mode == 1 ? sigmoid_arg() : mode == 2 ? pool_value() : 0;
    if (mode == 0) return elem(fmt);
    if (fmt == FMT_FP32) return u;
    uint16_t h = static_cast<uint16_t>(u >> 16);
    if (is_nan32(u) && !(h & 0x7F)) h |= 1;
    return h;
  }
  Word word() {
    Word w{};
    bool fp = bits(1);
    for (int l = 0; l < lanes_of(fp ? FMT_FP32 : FMT_BF16); l++)
      set_elem(w, fp ? FMT_FP32 : FMT_BF16, l, elem(fp ? FMT_FP32 : FMT_BF16));
    return w;
  }
};

struct Settings {
  const char *name;
  int grant_pct;
  int ready_pct;
  int commands;
  int max_ch;
  int max_h;
  bool new_ops;
};

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext *context)
      : top(new Vqn_vec_unit_top{context}), gen(seed), context_(context) {}

  std::unique_ptr<Vqn_vec_unit_top> top;
  Values gen;
  Reference ref;
  std::vector<Word> spad = std::vector<Word>(kWords);
  std::deque<Cmd> pending;
  std::vector<Cmd> outstanding;
  std::deque<Expect> expect;
  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  int errors = 0;
  int next_tag = 0;
  int cmd_count = 0;
  uint64_t words_checked = 0;
  int grant_pct = 100;
  int ready_pct = 100;

  struct Return {
    uint64_t at;
    int port;
    Word data;
  };
  std::deque<Return> returns;

 private:
  VerilatedContext *context_;

 public:
  void fill_spad() {
    for (int i = 0; i < kWords; i++) spad[i] = ref.spad[i] = gen.word();
  }

  // drive words of a region with values of one format, pad lanes left random
  void fill_map(int base, int words, int fmt, int mode = 0) {
    for (int i = 0; i < words; i++) {
      Word w = gen.word();
      for (int l = 0; l < lanes_of(fmt); l++) set_elem(w, fmt, l, gen.elem(fmt, mode));
      spad[(base + i) & (kWords - 1)] = ref.spad[(base + i) & (kWords - 1)] = w;
    }
  }

  // inclusive ranges, empty when lo > hi
  bool overlap(int lo0, int hi0, int lo1, int hi1) {
    return lo0 <= hi0 && lo1 <= hi1 && lo0 <= hi1 && lo1 <= hi0;
  }

  Cmd random_cmd(const Settings &s) {
    Cmd c{};
    c.op = s.new_ops ? kNewOps[gen.range(0, 5)] : kOps[gen.range(0, kOpCount - 1)];
    c.a_fmt = gen.bits(1);
    c.b_fmt = gen.bits(1);
    c.c_fmt = gen.bits(1);
    c.ch = gen.chance(20) ? 1 : gen.range(1, s.max_ch);
    c.h = gen.chance(20) ? 1 : gen.range(1, s.max_h);
    int pick = gen.range(0, 9);
    if (pick < 2)
      c.w = 16 * gen.range(1, 4);
    else if (pick < 4)
      c.w = gen.range(1, 8);
    else
      c.w = gen.range(1, 64);
    if (is_pool(c.op)) {
      c.h = 2 * ((c.h + 1) / 2);
      c.w = 2 * ((c.w + 1) / 2);
    }
    c.imm = gen.chance(20) ? f2u(static_cast<float>(gen.range(-3, 3))) : gen.fp32();
    return c;
  }

  // place operands, fill inputs and queue the command
  void place(Cmd c, bool fill = true) {
    int a_words = a_size(c);
    int b_words = b_size(c);
    int c_words = c_size(c);
    c.b_out = c.op == MAXPOOL;
    bool in_place = c.op != BIAS_GRAD && !is_pool(c.op) && c.c_fmt == c.a_fmt && gen.chance(25);
    for (int attempt = 0;; attempt++) {
      c.a = gen.range(0, kDataLast - a_words + 1);
      c.b = gen.range(0, kDataLast - b_words + 1);
      c.c = in_place ? c.a : gen.range(0, kDataLast - c_words + 1);
      bool b_used = uses_b(c.op) || c.b_out;
      bool clash = b_used && overlap(c.b, c.b + b_words - 1, c.c, c.c + c_words - 1);
      if (!in_place) clash |= overlap(c.a, c.a + a_words - 1, c.c, c.c + c_words - 1);
      if (c.b_out) clash |= overlap(c.a, c.a + a_words - 1, c.b, c.b + b_words - 1);
      if (!clash) break;
      if (attempt > 1000) {
        std::printf("FAIL: cannot place operands\n");
        std::exit(1);
      }
    }
    c.a_lo = c.a;
    c.a_hi = c.a + a_words - 1;
    c.b_lo = uses_b(c.op) || c.b_out ? c.b : 1;
    c.b_hi = uses_b(c.op) || c.b_out ? c.b + b_words - 1 : 0;
    c.c_lo = c.c;
    c.c_hi = c.c + c_words - 1;
    if (!fill) {
      c.index = cmd_count++;
      pending.push_back(c);
      return;
    }
    int mode_a = c.op == SIGMOID && gen.chance(60) ? 1 : is_pool_fwd(c.op) && gen.chance(50) ? 2 : 0;
    int mode_b = c.op == SIGMOID_BWD && gen.chance(60) ? 1 : 0;
    if (gen.chance(70)) fill_map(c.a, a_words, c.a_fmt, mode_a);
    if (c.op == MAXPOOL_BWD && gen.chance(70)) {
      // mask lanes hold 0 to 3 mostly, sometimes junk above bit 1
      for (int i = 0; i < b_words; i++) {
        Word w{};
        for (int l = 0; l < 16; l++)
          set_elem(w, FMT_RAW, l, gen.chance(80) ? gen.bits(2) : gen.bits(16));
        spad[(c.b + i) & (kWords - 1)] = ref.spad[(c.b + i) & (kWords - 1)] = w;
      }
    } else if (uses_b(c.op) && gen.chance(70)) {
      fill_map(c.b, b_words, c.b_fmt, mode_b);
      // matching and cancelling operands
      if (!is_bias(c.op) && c.op != SIGMOID_BWD && c.a_fmt == c.b_fmt && gen.chance(30)) {
        for (int i = 0; i < std::min(a_words, b_words); i++) {
          Word w = ref.spad[c.a + i];
          if (gen.bits(1)) {
            for (int l = 0; l < lanes_of(c.a_fmt); l++) {
              uint32_t e = get_elem(w, c.a_fmt, l);
              set_elem(w, c.a_fmt, l, e ^ (c.a_fmt == FMT_FP32 ? 0x80000000u : 0x8000u));
            }
          }
          spad[c.b + i] = ref.spad[c.b + i] = w;
        }
      }
    }
    c.index = cmd_count++;
    pending.push_back(c);
  }

  bool hazard(const Cmd &c) {
    for (const Cmd &o : outstanding) {
      // every pair of ranges where one of them is written
      int c_ranges[3][3] = {{c.a_lo, c.a_hi, 0}, {c.b_lo, c.b_hi, c.b_out}, {c.c_lo, c.c_hi, 1}};
      int o_ranges[3][3] = {{o.a_lo, o.a_hi, 0}, {o.b_lo, o.b_hi, o.b_out}, {o.c_lo, o.c_hi, 1}};
      for (auto &x : c_ranges)
        for (auto &y : o_ranges)
          if ((x[2] || y[2]) && overlap(x[0], x[1], y[0], y[1])) return true;
    }
    return false;
  }

  static void set_field(uint32_t *cmd, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t v = (value >> i) & 1u;
      cmd[bit / 32] = (cmd[bit / 32] & ~(1u << (bit % 32))) | (v << (bit % 32));
    }
  }

  void drive_cmd(const Cmd &c) {
    uint32_t w[4] = {0, 0, 0, 0};
    set_field(w, 0, 8, c.op);
    set_field(w, 8, 1, c.a_fmt);
    set_field(w, 9, 1, c.b_fmt);
    set_field(w, 10, 1, c.c_fmt);
    set_field(w, 16, 13, c.a);
    set_field(w, 29, 13, c.b);
    set_field(w, 42, 13, c.c);
    set_field(w, 56, 8, c.ch - 1);
    set_field(w, 64, 6, c.h - 1);
    set_field(w, 70, 6, c.w - 1);
    set_field(w, 96, 32, c.imm);
    // random junk in reserved bits
    set_field(w, 11, 5, gen.bits(5));
    set_field(w, 76, 20, gen.bits(20));
    for (int i = 0; i < 4; i++) top->cmd_vseq_cmd[i] = w[i];
    top->cmd_vseq_tag = c.tag;
  }

  void check_word(const Expect &e) {
    bool ok = true;
    if (top->vec_wb_addr != static_cast<uint32_t>(e.addr)) ok = false;
    if (top->vec_wb_fmt != static_cast<uint32_t>(e.fmt)) ok = false;
    if (top->vec_wb_grad != e.grad) ok = false;
    if (top->vec_wb_last != e.last) ok = false;
    if (top->vec_wb_tag != static_cast<uint32_t>(e.tag)) ok = false;
    for (int i = 0; i < 8; i++)
      if (top->vec_wb_data[i] != e.data.w[i]) ok = false;
    words_checked++;
    if (ok) return;
    errors++;
    if (errors > 20) return;
    std::printf("MISMATCH cycle %llu cmd %d: addr %d/%d fmt %d/%d grad %d/%d last %d/%d tag %d/%d\n",
                static_cast<unsigned long long>(cycle), e.cmd, top->vec_wb_addr, e.addr,
                top->vec_wb_fmt, e.fmt, top->vec_wb_grad, e.grad, top->vec_wb_last, e.last,
                top->vec_wb_tag, e.tag);
    for (int i = 0; i < 8; i++)
      if (top->vec_wb_data[i] != e.data.w[i])
        std::printf("  data[%d] got %08x want %08x\n", i, top->vec_wb_data[i], e.data.w[i]);
  }

  void tick() {
    // inputs for this cycle, from the state after the last edge
    top->clk = 0;
    bool have_cmd = !pending.empty() && outstanding.size() < kTags && !hazard(pending.front());
    top->cmd_vseq_valid = have_cmd;
    if (have_cmd) {
      pending.front().tag = next_tag;
      drive_cmd(pending.front());
    }
    top->wb_vec_ready = gen.chance(ready_pct);
    int gnt = 0;
    for (int p = 0; p < 2; p++)
      if (((top->vseq_spad_rd_req >> p) & 1) && gen.chance(grant_pct)) gnt |= 1 << p;
    top->spad_vseq_rd_gnt = gnt;
    int valid = 0;
    while (!returns.empty() && returns.front().at == cycle) {
      const Return &r = returns.front();
      valid |= 1 << r.port;
      for (int i = 0; i < 8; i++) top->spad_vseq_rd_data[r.port * 8 + i] = r.data.w[i];
      returns.pop_front();
    }
    top->spad_vseq_rd_valid = valid;
    top->eval();

    // handshakes of this cycle
    if (have_cmd && top->vseq_cmd_ready) {
      Cmd c = pending.front();
      pending.pop_front();
      for (auto &e : ref.run(c)) expect.push_back(e);
      outstanding.push_back(c);
      next_tag = (next_tag + 1) % kTags;
      last_progress = cycle;
    }
    for (int p = 0; p < 2; p++) {
      if ((gnt >> p) & 1) {
        int addr = (top->vseq_spad_rd_addr >> (13 * p)) & 0x1FFF;
        returns.push_back(Return{cycle + kRdLat, p, spad[addr]});
      }
    }
    if (top->vec_wb_valid && top->wb_vec_ready) {
      last_progress = cycle;
      if (expect.empty()) {
        errors++;
        std::printf("MISMATCH cycle %llu: unexpected word at %d\n",
                    static_cast<unsigned long long>(cycle), top->vec_wb_addr);
      } else {
        const Expect e = expect.front();
        expect.pop_front();
        check_word(e);
        Word w{};
        for (int i = 0; i < 8; i++) w.w[i] = top->vec_wb_data[i];
        spad[top->vec_wb_addr] = w;
        if (top->vec_wb_last) {
          if (outstanding.empty() || outstanding.front().tag != static_cast<int>(top->vec_wb_tag)) {
            errors++;
            std::printf("MISMATCH cycle %llu: completion out of order\n",
                        static_cast<unsigned long long>(cycle));
          }
          if (!outstanding.empty()) outstanding.erase(outstanding.begin());
        }
      }
    }
    // returns are sorted by time because every grant is pushed in cycle order
    top->clk = 1;
    top->eval();
    cycle++;
    context_->timeInc(1);
  }

  bool drain(uint64_t watchdog) {
    while (!pending.empty() || !outstanding.empty()) {
      tick();
      if (cycle - last_progress > watchdog) {
        std::printf("FAIL: watchdog at cycle %llu, %zu pending, %zu outstanding\n",
                    static_cast<unsigned long long>(cycle), pending.size(), outstanding.size());
        return false;
      }
      if (errors > 20) return false;
    }
    for (int i = 0; i < 20; i++) tick();
    return true;
  }

  void reset() {
    top->rst_n = 0;
    top->cmd_vseq_valid = 0;
    top->wb_vec_ready = 0;
    top->spad_vseq_rd_gnt = 0;
    top->spad_vseq_rd_valid = 0;
    top->upd_vec_ls_exp = 0;
    for (int i = 0; i < 5; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
  }
};

}  // namespace

// accuracy of the sigmoid against double precision, from the words the design wrote
struct Sweep {
  double worst = 0.0;
  float worst_x = 0.0f;
  uint64_t points = 0;
};

bool run_sweep(Bench &bench, bool backward, int first, int count, Sweep &sweep) {
  // one FP32 map of 4 channels of 64 x 64 per command, C written over A
  const int ch = 4, h = 64, w = 64;
  const int elements = ch * h * w;
  const int words = elements / 8;
  for (int done = 0; done < count; done += elements) {
    Cmd c{};
    c.op = backward ? SIGMOID_BWD : SIGMOID;
    c.a_fmt = c.b_fmt = c.c_fmt = FMT_FP32;
    c.ch = ch;
    c.h = h;
    c.w = w;
    c.a = c.c = 0;
    c.b = words;
    c.a_lo = c.c_lo = 0;
    c.a_hi = c.c_hi = words - 1;
    c.b_lo = backward ? words : 1;
    c.b_hi = backward ? 2 * words - 1 : 0;
    std::vector<float> args(elements);
    for (int i = 0; i < elements; i++) {
      int k = std::min(first + done + i, first + count - 1);
      args[i] = -16.0f + std::ldexp(static_cast<float>(k), -12);
    }
    for (int i = 0; i < words; i++) {
      Word arg{}, one{};
      for (int l = 0; l < 8; l++) {
        arg.w[l] = f2u(args[8 * i + l]);
        one.w[l] = f2u(1.0f);
      }
      bench.spad[i] = bench.ref.spad[i] = backward ? one : arg;
      if (backward) bench.spad[words + i] = bench.ref.spad[words + i] = arg;
    }
    c.index = bench.cmd_count++;
    bench.pending.push_back(c);
    if (!bench.drain(20000)) return false;
    for (int i = 0; i < elements && done + i < count; i++) {
      double x = args[i];
      double s = 1.0 / (1.0 + std::exp(-x));
      double want = backward ? s * (1.0 - s) : s;
      double got = u2f(bench.spad[i / 8].w[i % 8]);
      double error = std::fabs(got - want);
      if (!(error <= sweep.worst)) {
        sweep.worst = std::isnan(error) ? 1.0 : error;
        sweep.worst_x = args[i];
      }
      sweep.points++;
    }
  }
  return true;
}

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint32_t seed = 1;
  std::string table = "rtl/vec/qn_sigmoid_table.vh";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = static_cast<uint32_t>(std::atoi(argv[i] + 6));
    if (std::strncmp(argv[i], "+sigmoid_table=", 15) == 0) table = argv[i] + 15;
  }
  if (!load_sigmoid(table)) {
    std::printf("FAIL: cannot read the sigmoid table %s\n", table.c_str());
    return 1;
  }

  Bench bench(seed, context.get());
  bench.reset();
  bench.fill_spad();

  const Settings phases[] = {
      {"full rate", 100, 100, 150, 20, 4, false},
      {"slow grants", 40, 100, 150, 20, 4, false},
      {"slow sink", 100, 30, 150, 20, 4, false},
      {"both random", 60, 60, 200, 24, 5, false},
      {"single channel rows", 70, 80, 150, 3, 2, false},
      {"many channels", 80, 90, 40, 70, 2, false},
      {"new ops full rate", 100, 100, 150, 12, 6, true},
      {"new ops random", 60, 50, 150, 12, 6, true},
  };
  const int exps[] = {0, 16, -126, 127, -3, 40};

  bool ok = true;
  int phase_index = 0;
  for (const Settings &s : phases) {
    bench.grant_pct = s.grant_pct;
    bench.ready_pct = s.ready_pct;
    int e = exps[phase_index % 6];
    bench.ref.ls_exp = e;
    bench.top->upd_vec_ls_exp = static_cast<uint8_t>(e);
    uint64_t start_cycle = bench.cycle;
    for (int i = 0; i < s.commands; i++) bench.place(bench.random_cmd(s));
    uint64_t before = bench.words_checked;
    if (!bench.drain(20000)) {
      ok = false;
      break;
    }
    std::printf("phase %-20s e=%4d: %d commands, %llu words, %llu cycles\n", s.name, e,
                s.commands, static_cast<unsigned long long>(bench.words_checked - before),
                static_cast<unsigned long long>(bench.cycle - start_cycle));
    phase_index++;
  }

  // throughput: one long element-wise command per operand mix, full grants and ready sink
  if (ok && bench.errors == 0) {
    bench.grant_pct = 100;
    bench.ready_pct = 100;
    // SIGMOID shares one multiplier and adder per lane over six loop trips, so its rate is
    // three groups per loop of QN_FMUL_LAT + QN_FADD_LAT = 7 cycles times six trips.
    const uint8_t ops[] = {ADD, ADD, SCALE, BIAS_ADD, BIAS_GRAD, MAXPOOL, AVGPOOL, MAXPOOL_BWD,
                           AVGPOOL_BWD, SIGMOID, SIGMOID_BWD};
    const int fmts[] = {1, 0, 1, 0, 0, 0, 1, 0, 1, 1, 0};
    const double floors[] = {0.45, 0.45, 0.45, 0.45, 0.45, 0.45, 0.45, 0.45, 0.45, 0.068, 0.068};
    for (int k = 0; k < 11; k++) {
      Cmd c{};
      c.op = ops[k];
      c.a_fmt = c.b_fmt = c.c_fmt = fmts[k];
      c.ch = 8;
      c.h = 16;
      c.w = 64;
      c.imm = f2u(1.5f);
      bench.place(c);
      uint64_t start_cycle = bench.cycle;
      if (!bench.drain(20000)) {
        ok = false;
        break;
      }
      double groups = 8.0 * (is_pool_fwd(ops[k]) ? 8 : 16) * 4;
      double cycles = static_cast<double>(bench.cycle - start_cycle - 20);
      double rate = groups / cycles;
      std::printf("throughput op %02x fmt %s: %.0f groups in %.0f cycles, %.3f groups/cycle\n",
                  ops[k], fmts[k] ? "fp32" : "bf16", groups, cycles, rate);
      if (rate < floors[k]) {
        std::printf("FAIL: throughput below %.3f groups per cycle\n", floors[k]);
        ok = false;
      }
    }
  }

  // sigmoid accuracy over [-16, 16] in steps of 2^-12
  const double targets[] = {1e-6, 2e-6};
  for (int backward = 0; backward < 2 && ok && bench.errors == 0; backward++) {
    Sweep sweep;
    if (!run_sweep(bench, backward, 0, (32 << 12) + 1, sweep)) {
      ok = false;
      break;
    }
    std::printf("accuracy %s: max error %.3e at x = %.9g over %llu points (target %.0e)\n",
                backward ? "SIGMOID_BWD" : "SIGMOID", sweep.worst, sweep.worst_x,
                static_cast<unsigned long long>(sweep.points), targets[backward]);
    if (!(sweep.worst <= targets[backward])) {
      std::printf("FAIL: sigmoid accuracy target missed\n");
      ok = false;
    }
  }

  std::printf("pooling: %llu windows with ties, %llu with NaN, %llu upper-half groups, %llu mask "
              "hits; sigmoid: %llu saturated, %llu negative arguments\n",
              static_cast<unsigned long long>(bench.ref.seen_tie),
              static_cast<unsigned long long>(bench.ref.seen_nan_window),
              static_cast<unsigned long long>(bench.ref.seen_pool_upper),
              static_cast<unsigned long long>(bench.ref.seen_mask_hit),
              static_cast<unsigned long long>(bench.ref.seen_sig_sat),
              static_cast<unsigned long long>(bench.ref.seen_sig_neg));
  std::printf("results: %llu NaN, %llu inf, %llu subnormal, %llu -0; commands: %llu W not a "
              "multiple of 16, %llu CH not a multiple of 8, %llu in place\n",
              static_cast<unsigned long long>(bench.ref.seen_nan),
              static_cast<unsigned long long>(bench.ref.seen_inf),
              static_cast<unsigned long long>(bench.ref.seen_subnormal),
              static_cast<unsigned long long>(bench.ref.seen_neg_zero),
              static_cast<unsigned long long>(bench.ref.seen_odd_w),
              static_cast<unsigned long long>(bench.ref.seen_odd_ch),
              static_cast<unsigned long long>(bench.ref.seen_in_place));

  // final scratchpad agrees with the reference
  int spad_diff = 0;
  for (int i = 0; i < kWords; i++)
    if (std::memcmp(&bench.spad[i], &bench.ref.spad[i], sizeof(Word)) != 0) spad_diff++;
  if (spad_diff) {
    std::printf("MISMATCH: %d scratchpad words differ from the reference\n", spad_diff);
    ok = false;
  }

  bench.top->final();
  if (!ok || bench.errors) {
    std::printf("FAIL: %d errors, %llu words checked, seed %u\n", bench.errors,
                static_cast<unsigned long long>(bench.words_checked), seed);
    return 1;
  }
  std::printf("PASS: %d commands, %llu words checked, seed %u\n", bench.cmd_count,
              static_cast<unsigned long long>(bench.words_checked), seed);
  return 0;
}
