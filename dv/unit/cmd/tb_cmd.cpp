// Unit testbench for qn_cmd
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqn_cmd.h"
#include "verilated.h"

namespace {

// command bits and opcodes, written from doc/interface.rst
enum : int {
  OP_NOP = 0x00,
  OP_LOAD = 0x01,
  OP_LOAD_CVT = 0x02,
  OP_STORE = 0x03,
  OP_STORE_CVT = 0x04,
  OP_CONV_FWD = 0x10,
  OP_CONV_BWD = 0x11,
  OP_CONV_WGRAD = 0x12,
  OP_FC_FWD = 0x18,
  OP_FC_BWD = 0x19,
  OP_OUTER = 0x1A,
  OP_BIAS_ADD = 0x20,
  OP_BIAS_GRAD = 0x21,
  OP_RELU = 0x22,
  OP_RELU_BWD = 0x23,
  OP_SIGMOID = 0x24,
  OP_SIGMOID_BWD = 0x25,
  OP_MAXPOOL = 0x26,
  OP_MAXPOOL_BWD = 0x27,
  OP_AVGPOOL = 0x28,
  OP_AVGPOOL_BWD = 0x29,
  OP_MSE_GRAD = 0x2A,
  OP_SCALE = 0x2B,
  OP_CVT = 0x2C,
  OP_ADD = 0x2D,
  OP_STEP_BEGIN = 0x30,
  OP_COMMIT = 0x31,
};

enum : int {
  C_NONE = 0x00,
  C_OPCODE = 0x01,
  C_SPAD_EXTENT = 0x02,
  C_MEM_EXTENT = 0x03,
  C_KERNEL = 0x04,
  C_ALIGN = 0x05,
  C_MASTER_WRITE = 0x06,
  C_FIELD = 0x07,
  C_STEP_NESTED = 0x08,
  C_COMMIT_NOSTEP = 0x09,
  C_AXI_SLVERR = 0x10,
  C_AXI_DECERR = 0x11,
  C_FETCH_SLVERR = 0x12,
  C_FETCH_DECERR = 0x13,
  C_ABORT = 0x18,
};

enum Unit { U_DMA = 0, U_ARR = 1, U_VEC = 2, U_UPD = 3, U_NONE = 4 };
const char* kUnitName[] = {"dma", "dist", "vseq", "upd", "none"};

constexpr int64_t kDataLast = 6143;
constexpr int64_t kMasterFirst = 6144;
constexpr int64_t kMasterLast = 8191;

struct Cmd {
  uint32_t w[4] = {0, 0, 0, 0};
  uint64_t get(int lsb, int width) const {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1u) << i;
    }
    return v;
  }
  void set(int lsb, int width, uint64_t v) {
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      w[b / 32] &= ~(1u << (b % 32));
      w[b / 32] |= (uint32_t)((v >> i) & 1u) << (b % 32);
    }
  }
  int op() const { return (int)get(0, 8); }
  bool operator==(const Cmd& o) const { return memcmp(w, o.w, sizeof w) == 0; }
};

Cmd commit_cmd(int64_t table, int64_t last) {
  Cmd c;
  c.set(0, 8, OP_COMMIT);
  c.set(16, 13, table);
  c.set(32, 8, last);
  return c;
}

struct Hull {
  int64_t lo, hi;
  bool write;
};

// static judgement of a command, step rules added by the caller
struct Judge {
  int unit = U_NONE;
  bool nop = false, step = false, commit = false, master_load = false;
  bool opcode = false, spad = false, mem = false, kernel = false, align = false, field = false;
  std::vector<Hull> hulls;
  int cause(bool in_step) const {
    if (opcode) return C_OPCODE;
    if (spad) return C_SPAD_EXTENT;
    if (mem) return C_MEM_EXTENT;
    if (kernel) return C_KERNEL;
    if (align) return C_ALIGN;
    if (master_load && in_step) return C_MASTER_WRITE;
    if (field) return C_FIELD;
    if (step && in_step) return C_STEP_NESTED;
    if (commit && !in_step) return C_COMMIT_NOSTEP;
    return C_NONE;
  }
};

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

// The DMA forms fetching on from ENABLE and the run term of qn_cmd, and takes a request only then.
bool fetch_on(const Vqn_cmd* d) { return d->regs_cmd_enable && d->cmd_dma_fetch_run; }
bool fetch_take(const Vqn_cmd* d) {
  return d->cmd_dma_fetch_valid && d->dma_cmd_fetch_ready && fetch_on(d);
}

Judge judge(const Cmd& c) {
  Judge j;
  int op = c.op();
  auto range = [&](int64_t base, int64_t words, bool write, int64_t limit) {
    if (words <= 0) return;
    Hull h{base, base + words - 1, write};
    if (h.hi > limit) j.spad = true;
    j.hulls.push_back(h);
  };
  switch (op) {
    case OP_NOP:
      j.nop = true;
      return j;
    case OP_LOAD:
    case OP_LOAD_CVT:
    case OP_STORE:
    case OP_STORE_CVT: {
      j.unit = U_DMA;
      bool load = op == OP_LOAD || op == OP_LOAD_CVT;
      bool cvt = op == OP_LOAD_CVT || op == OP_STORE_CVT;
      int64_t fmt = c.get(8, 2), len0 = c.get(10, 6), spad = c.get(16, 13);
      int64_t mem = c.get(32, 35), len1 = c.get(67, 6), len2 = c.get(73, 6);
      int64_t mstr1 = c.get(79, 16), mstr2 = c.get(95, 16);
      int64_t sstr1 = c.get(111, 8), sstr2 = c.get(119, 9);
      // hull over every word w of row r of plane p
      int64_t last = spad + len2 * sstr2 + len1 * sstr1 + len0;
      bool master = spad >= kMasterFirst;
      int64_t limit = master ? kMasterLast : kDataLast;
      if (last > limit) j.spad = true;
      j.hulls.push_back(Hull{spad, last, load});
      // last byte of memory
      int64_t last_byte = mem * 32 + (len2 * mstr2 + len1 * mstr1) * 32 +
                          (cvt ? len0 * 64 + 63 : len0 * 32 + 31);
      if (last_byte > ((int64_t)1 << 40) - 1) j.mem = true;
      if (cvt && ((mem & 1) || (mstr1 & 1) || (mstr2 & 1))) j.align = true;
      if (load) {
        if (fmt == 3) j.field = true;
        if (op == OP_LOAD_CVT && fmt != 0) j.field = true;
        if (master && (fmt != 1 || op == OP_LOAD_CVT)) j.field = true;
        j.master_load = master;
      }
      return j;
    }
    case OP_CONV_FWD:
    case OP_CONV_BWD:
    case OP_CONV_WGRAD: {
      j.unit = U_ARR;
      int64_t edge = c.get(8, 4), p = c.get(12, 3);
      bool fp32 = c.get(15, 1);
      int64_t a = c.get(16, 13), b = c.get(29, 13), cc = c.get(42, 13);
      int64_t cin = c.get(56, 6) + 1, cout = c.get(62, 6) + 1;
      int64_t h = c.get(68, 6) + 1, w = c.get(74, 6) + 1, k = c.get(80, 4) + 1;
      int64_t pt = (edge & 1) ? p : 0, pb = (edge & 2) ? p : 0;
      int64_t pl = (edge & 4) ? p : 0, pr = (edge & 8) ? p : 0;
      int64_t oh = h + pt + pb - k + 1, ow = w + pl + pr - k + 1;
      if (k > h + pt + pb || k > w + pl + pr) j.kernel = true;
      if (p > k - 1 || oh > 64 || ow > 64) j.field = true;
      auto map = [&](int64_t ch, int64_t rows, int64_t cols, int64_t lanes) {
        if (rows <= 0 || cols <= 0) return (int64_t)0;
        return ch * rows * ceil_div(cols, lanes);
      };
      // kernel: base + ((co div 16 * CIN + ci) * K + ky) * K + kx
      int64_t kern_last = 0, grad_last = 0;
      for (int64_t co = 0; co < cout; co++) {
        int64_t pos = ((co / 16 * cin + cin - 1) * k + k - 1) * k + k - 1;
        kern_last = std::max(kern_last, pos);
        grad_last = std::max(grad_last, 2 * pos + 1);
      }
      int64_t out_lanes = fp32 ? 8 : 16;
      if (op == OP_CONV_FWD) {
        range(a, map(cin, h, w, 16), false, kDataLast);
        range(b, kern_last + 1, false, kDataLast);
        range(cc, map(cout, oh, ow, out_lanes), true, kDataLast);
      } else if (op == OP_CONV_BWD) {
        range(a, map(cout, h, w, 16), false, kDataLast);
        range(b, kern_last + 1, false, kDataLast);
        range(cc, map(cin, oh, ow, out_lanes), true, kDataLast);
      } else {
        range(a, map(cin, h, w, 16), false, kDataLast);
        range(b, map(cout, oh, ow, 16), false, kDataLast);
        range(cc, grad_last + 1, true, kDataLast);
      }
      return j;
    }
    case OP_FC_FWD:
    case OP_FC_BWD:
    case OP_OUTER: {
      j.unit = U_ARR;
      bool fp32 = c.get(15, 1), acc = c.get(55, 1);
      int64_t a = c.get(16, 13), b = c.get(29, 13), cc = c.get(42, 13);
      int64_t img = c.get(56, 4) + 1, in = c.get(60, 10) + 1, out = c.get(70, 10) + 1;
      int64_t lanes = fp32 ? 8 : 16;
      if (op == OP_FC_FWD) {
        range(a, out * ceil_div(in, 16), false, kDataLast);
        range(b, img * ceil_div(in, 16), false, kDataLast);
        range(cc, img * ceil_div(out, lanes), true, kDataLast);
      } else if (op == OP_FC_BWD) {
        range(a, out * ceil_div(in, 16), false, kDataLast);
        range(b, img * ceil_div(out, 16), false, kDataLast);
        range(cc, img * ceil_div(in, lanes), true, kDataLast);
        if (out > 16) j.field = true;
      } else {
        range(a, img * ceil_div(out, 16), false, kDataLast);
        range(b, img * ceil_div(in, 16), false, kDataLast);
        range(cc, out * ceil_div(in, 8), true, kDataLast);
      }
      if (op != OP_OUTER && acc && !fp32) j.field = true;
      return j;
    }
    case OP_STEP_BEGIN:
      j.unit = U_UPD;
      j.step = true;
      return j;
    case OP_COMMIT: {
      j.unit = U_UPD;
      j.commit = true;
      int64_t table = c.get(16, 13), entries = c.get(32, 8) + 1;
      range(table, entries, false, kDataLast);
      return j;
    }
    default:
      break;
  }
  if (op >= OP_BIAS_ADD && op <= OP_ADD) {
    j.unit = U_VEC;
    int64_t la = c.get(8, 1) ? 8 : 16, lb = c.get(9, 1) ? 8 : 16, lc = c.get(10, 1) ? 8 : 16;
    int64_t a = c.get(16, 13), b = c.get(29, 13), cc = c.get(42, 13);
    int64_t ch = c.get(56, 8) + 1, h = c.get(64, 6) + 1, w = c.get(70, 6) + 1;
    // pooled shape rounds up, so an odd (malformed) size still covers every window
    int64_t ph = (h + 1) / 2, pw = (w + 1) / 2;
    auto map = [&](int64_t lanes) { return ch * h * ceil_div(w, lanes); };
    auto pooled = [&](int64_t lanes) { return ch * ph * ceil_div(pw, lanes); };
    auto vec = [&](int64_t lanes) { return ceil_div(ch, lanes); };
    switch (op) {
      case OP_BIAS_ADD:
        range(a, map(la), false, kDataLast);
        range(b, vec(lb), false, kDataLast);
        range(cc, map(lc), true, kDataLast);
        break;
      case OP_BIAS_GRAD:
        range(a, map(la), false, kDataLast);
        range(b, vec(lb), false, kDataLast);
        range(cc, vec(lc), true, kDataLast);
        break;
      case OP_RELU_BWD:
      case OP_SIGMOID_BWD:
      case OP_MSE_GRAD:
      case OP_ADD:
        range(a, map(la), false, kDataLast);
        range(b, map(lb), false, kDataLast);
        range(cc, map(lc), true, kDataLast);
        break;
      case OP_MAXPOOL:
        range(a, map(la), false, kDataLast);
        range(cc, pooled(lc), true, kDataLast);
        range(b, pooled(16), true, kDataLast);
        break;
      case OP_MAXPOOL_BWD:
        range(a, pooled(la), false, kDataLast);
        range(b, pooled(16), false, kDataLast);
        range(cc, map(lc), true, kDataLast);
        break;
      case OP_AVGPOOL:
        range(a, map(la), false, kDataLast);
        range(cc, pooled(lc), true, kDataLast);
        break;
      case OP_AVGPOOL_BWD:
        range(a, pooled(la), false, kDataLast);
        range(cc, map(lc), true, kDataLast);
        break;
      default:
        range(a, map(la), false, kDataLast);
        range(cc, map(lc), true, kDataLast);
        break;
    }
    if (op >= OP_MAXPOOL && op <= OP_AVGPOOL_BWD && ((h & 1) || (w & 1))) j.field = true;
    return j;
  }
  j.opcode = true;
  j.hulls.clear();
  return j;
}

bool hulls_conflict(const std::vector<Hull>& young, const std::vector<Hull>& old) {
  for (const Hull& y : young)
    for (const Hull& o : old)
      if ((y.write || o.write) && y.lo <= o.hi && o.lo <= y.hi) return true;
  return false;
}

// ---------------------------------------------------------------------------------------------
// command generator

struct GenConfig {
  int bad_percent = 10;    // commands built to break one rule
  int step_percent = 30;   // chance to open a step at a command boundary
  int window = 768;        // scratchpad window for operand bases
};

class Generator {
 public:
  Generator(uint32_t seed, GenConfig cfg) : rng_(seed), cfg_(cfg) {}

  std::vector<Cmd> program(int count) {
    std::vector<Cmd> prog;
    bool in_step = false;
    int step_left = 0;
    while ((int)prog.size() < count) {
      if (!in_step && pct(cfg_.step_percent)) {
        prog.push_back(simple(OP_STEP_BEGIN));
        in_step = true;
        step_left = range(2, 14);
        continue;
      }
      if (in_step && step_left-- <= 0) {
        prog.push_back(commit());
        in_step = false;
        continue;
      }
      if (pct(2)) {
        prog.push_back(simple(OP_STEP_BEGIN));  // nested when in a step
        if (!in_step) {
          in_step = true;
          step_left = range(2, 10);
        }
        continue;
      }
      if (pct(2)) {
        prog.push_back(commit());  // COMMIT_NOSTEP outside a step
        in_step = false;
        continue;
      }
      prog.push_back(random_cmd(in_step));
    }
    if (in_step) prog.push_back(commit());
    return prog;
  }

 private:
  std::mt19937 rng_;
  GenConfig cfg_;

  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool pct(int p) { return range(0, 99) < p; }
  int64_t base() { return pct(5) ? range(0, 8191) : range(0, cfg_.window); }

  Cmd simple(int op) {
    Cmd c;
    c.set(0, 8, op);
    if (pct(20)) c.set(64, 32, rng_());  // reserved bits are ignored
    return c;
  }

  // ENTRIES over its whole field, TABLE often at the ends of the data region
  Cmd commit() {
    int last = range(0, 9);
    last = last < 2 ? 0 : (last < 4 ? 255 : range(0, 255));
    int kind = range(0, 99);
    if (kind >= 35 && kind < 45 && pct(50)) last = 255;
    int64_t table;
    if (kind < 20) table = kDataLast - last;  // ends on the last data word
    else if (kind < 30) table = kDataLast + 1 - last;  // one word past it
    else if (kind < 35) table = range(6100, 8191);
    else if (kind < 45) table = 0;
    else if (kind < 60) table = range(0, cfg_.window);
    else table = range(0, kDataLast);
    return commit_cmd(table, last);
  }

  Cmd random_cmd(bool in_step) {
    bool bad = pct(cfg_.bad_percent);
    int kind = range(0, 99);
    if (kind < 4) return simple(OP_NOP);
    if (kind < 6 || (bad && pct(10))) {
      int op;
      do op = range(0, 255);
      while (op <= 4 || (op >= 0x10 && op <= 0x12) || (op >= 0x18 && op <= 0x1A) ||
             (op >= 0x20 && op <= 0x2D) || op == 0x30 || op == 0x31);
      Cmd c;
      c.set(0, 8, op);
      c.set(8, 32, rng_());
      return c;
    }
    if (kind < 38) return dma(bad, in_step);
    if (kind < 52) return conv(bad);
    if (kind < 64) return fc(bad);
    return vec(bad);
  }

  Cmd dma(bool bad, bool in_step) {
    Cmd c;
    int op = range(OP_LOAD, OP_STORE_CVT);
    bool load = op <= OP_LOAD_CVT;
    bool cvt = op == OP_LOAD_CVT || op == OP_STORE_CVT;
    c.set(0, 8, op);
    int64_t spad = base();
    bool master = load ? pct(in_step ? 8 : 15) : pct(5);
    if (master) spad = range(6144, 6144 + 400);
    c.set(8, 2, master ? 1 : (cvt ? 0 : range(0, 2)));
    c.set(10, 6, range(0, 7));
    c.set(16, 13, spad);
    uint64_t mem = ((uint64_t)rng_() << 3) & ((1ull << 30) - 1);
    if (cvt) mem &= ~1ull;
    c.set(32, 35, mem);
    c.set(67, 6, range(0, 3));
    c.set(73, 6, range(0, 2));
    c.set(79, 16, (range(0, 64) & (cvt ? ~1 : ~0)));
    c.set(95, 16, (range(0, 512) & (cvt ? ~1 : ~0)));
    c.set(111, 8, range(0, 16));
    c.set(119, 9, range(0, 64));
    if (bad) {
      switch (range(0, 5)) {
        case 0:  // leaves its region
          c.set(16, 13, master ? range(8100, 8191) : range(6050, 6143));
          c.set(10, 6, 63);
          break;
        case 1:  // passes 2^40
          c.set(32, 35, ((1ull << 35) - 1) - range(0, 40));
          break;
        case 2:  // misaligned FP32 side
          if (cvt) c.set(pct(50) ? 32 : (pct(50) ? 79 : 95), 1, 1);
          else c.set(8, 2, 3);
          break;
        case 3:  // wrong format
          c.set(8, 2, range(0, 3));
          break;
        default:  // master region
          if (load) {
            c.set(16, 13, range(6144, 6500));
            c.set(8, 2, pct(50) ? 1 : range(0, 3));
          }
          break;
      }
    }
    return c;
  }

  Cmd conv(bool bad) {
    Cmd c;
    int op = range(OP_CONV_FWD, OP_CONV_WGRAD);
    c.set(0, 8, op);
    int k = range(1, op == OP_CONV_BWD ? 4 : 5);
    int p = range(0, k - 1);
    c.set(8, 4, range(0, 15));
    c.set(12, 3, p);
    c.set(15, 1, range(0, 1));
    c.set(16, 13, base());
    c.set(29, 13, base());
    c.set(42, 13, base());
    c.set(55, 1, range(0, 1));
    c.set(56, 6, range(0, 3));
    c.set(62, 6, pct(30) ? range(0, 40) : range(0, 7));
    c.set(68, 6, range(k - 1, k + 8));
    c.set(74, 6, range(k - 1, k + 20));
    c.set(80, 4, k - 1);
    if (bad) {
      switch (range(0, 4)) {
        case 0:  // kernel larger than the padded map
          c.set(80, 4, range(8, 15));
          c.set(68, 6, range(0, 5));
          break;
        case 1:  // padding too wide
          c.set(12, 3, range(k, 7));
          break;
        case 2:  // output map too large
          c.set(68, 6, 63);
          c.set(74, 6, 63);
          c.set(8, 4, 15);
          c.set(12, 3, range(1, 7));
          c.set(80, 4, range(1, 7));
          break;
        case 3:  // CONV_BWD with a big kernel
          c.set(0, 8, OP_CONV_BWD);
          c.set(80, 4, range(4, 8));
          c.set(68, 6, 20);
          c.set(74, 6, 20);
          break;
        default:  // out of the data region
          c.set(42, 13, range(6000, 8191));
          break;
      }
    }
    return c;
  }

  Cmd fc(bool bad) {
    Cmd c;
    int op = range(OP_FC_FWD, OP_OUTER);
    c.set(0, 8, op);
    bool fp32 = pct(50);
    c.set(15, 1, fp32);
    c.set(16, 13, base());
    c.set(29, 13, base());
    c.set(42, 13, base());
    c.set(55, 1, fp32 ? range(0, 1) : 0);
    c.set(56, 4, range(0, 15));
    c.set(60, 10, pct(20) ? range(0, 1023) : range(0, 100));
    c.set(70, 10, op == OP_FC_BWD ? range(0, 15) : range(0, 100));
    if (bad) {
      switch (range(0, 2)) {
        case 0:
          c.set(55, 1, 1);
          c.set(15, 1, 0);
          if (op == OP_OUTER) c.set(0, 8, OP_FC_FWD);
          break;
        case 1:
          c.set(0, 8, OP_FC_BWD);
          c.set(70, 10, range(16, 1023));
          break;
        default:
          c.set(16, 13, range(6000, 8191));
          break;
      }
    }
    return c;
  }

  Cmd vec(bool bad) {
    Cmd c;
    int op = range(OP_BIAS_ADD, OP_ADD);
    c.set(0, 8, op);
    c.set(8, 3, range(0, 7));
    c.set(16, 13, base());
    c.set(29, 13, base());
    c.set(42, 13, base());
    c.set(56, 8, pct(10) ? range(0, 255) : range(0, 7));
    bool pool = op >= OP_MAXPOOL && op <= OP_AVGPOOL_BWD;
    int h = range(0, 15), w = range(0, 40);
    if (pool) {
      h |= 1;
      w |= 1;
    }
    c.set(64, 6, h);
    c.set(70, 6, w);
    c.set(96, 32, rng_());
    if (bad) {
      if (pool && pct(70)) c.set(pct(50) ? 64 : 70, 1, 0);
      else c.set(42, 13, range(5800, 8191));
    }
    return c;
  }
};

// ---------------------------------------------------------------------------------------------
// testbench

struct Scenario {
  const char* name;
  uint32_t seed;
  int commands;
  int ring_log2;
  GenConfig gen;
  int fetch_err_permille = 0;
  int axi_err_percent = 0;
  int abort_permille = 0;
  int soft_reset_permille = 0;
  int enable_toggle_permille = 0;
  int ready_percent = 60;
  int max_latency = 30;
  std::vector<Cmd> program;  // replaces the generated one when given
};

struct Running {
  int64_t abs;
  int unit;
  int tag;
  bool store;
  uint64_t due;
  int err;
  int held;
};

struct InFlight {
  int64_t abs;
  int unit;
  bool barrier;
  std::vector<Hull> hulls;
  uint64_t seen_cycle;
  uint64_t seq;
};

struct Burst {
  uint64_t addr;
  int beats;
  int sent;
  uint64_t ready_at;
  int error_beat;
  int error_resp;
};

class Bench {
 public:
  Bench(const Scenario& s, VerilatedContext* ctx)
      : sc_(s), ctx_(ctx), rng_(s.seed * 7919u + 17u), gen_(s.seed, s.gen) {
    dut_ = std::make_unique<Vqn_cmd>(ctx_);
    size_ = 1 << s.ring_log2;
    ring_.resize(size_);
    base_ = ((uint64_t)(rng_() & 0xFFFFFF) << 8) | ((uint64_t)(rng_() & 0x3F) << 32);
    prog_ = s.program.empty() ? gen_.program(s.commands) : s.program;
  }

  int run();
  int cause_count(int cause) const {
    auto it = causes_.find(cause);
    return it == causes_.end() ? 0 : it->second;
  }

 private:
  Scenario sc_;
  VerilatedContext* ctx_;
  std::mt19937 rng_;
  Generator gen_;
  std::unique_ptr<Vqn_cmd> dut_;

  int size_ = 16;
  uint64_t base_ = 0;
  std::vector<Cmd> ring_;
  std::vector<Cmd> prog_;

  uint64_t cycle_ = 0;
  int errors_ = 0;

  // firmware and register model
  int64_t head_abs_ = 0;
  int64_t tail_abs_ = 0;
  bool enable_ = false;
  int enable_off_left_ = 0;
  int halt_clear_in_ = -1;
  bool halted_seen_ = false;

  // reference state
  int64_t ref_p_ = 0;
  bool ref_in_step_ = false;
  bool ref_discard_ = false;
  int64_t malformed_commit_ = -1;
  int aborts_pending_ = 0;
  uint64_t last_abort_cycle_ = ~0ull;
  struct ExpectedFault {
    int64_t abs;
    int cause;
  };
  std::vector<ExpectedFault> axi_expected_;
  std::deque<ExpectedFault> fetch_expected_;

  // unit and fetch models
  std::deque<Burst> bursts_;
  int last_beat_resp_ = 0;
  int64_t last_beat_pair_ = -1;
  bool beat_driven_ = false;
  bool seen_[4] = {false, false, false, false};
  std::vector<Running> running_;
  std::map<int, InFlight> inflight_;  // by tag
  uint64_t dispatch_seq_ = 0;

  // soft reset
  bool sr_active_ = false;
  uint64_t sr_cycle_ = 0;
  bool sr_loaded_ = false;
  int64_t sr_tail_abs_ = 0;

  // coverage
  std::map<int, int> causes_;
  int dispatches_ = 0, discarded_ = 0, skipped_commits_ = 0, fetch_halts_ = 0, soft_resets_ = 0;
  int error_pairs_ = 0;

  int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool pct(int p) { return rnd(0, 99) < p; }
  bool permille(int p) { return rnd(0, 999) < p; }

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  int64_t to_abs(int index, int64_t from) const {
    int64_t diff = ((int64_t)index - from) & (size_ - 1);
    return from + diff;
  }
  int ring_index(int64_t abs) const { return (int)(abs & (size_ - 1)); }
  Cmd prog_at(int64_t abs) const {
    return abs < (int64_t)prog_.size() ? prog_[abs] : Cmd{};
  }

  void tick();
  void reset_dut();
  void skip_silent(int64_t to, const char* why);
  void on_error(int index, int cause);
  void on_dispatch(int unit, const Cmd& bits, int tag, int index, bool skip);
  void sample();
  void drive();
  void check_fetch_request();
  void clear_inputs();
  int64_t firmware_limit();
};

void Bench::fail(const char* fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  if (errors_ < 10) printf("  [%s seed %u] cycle %llu: %s\n", sc_.name, sc_.seed,
                           (unsigned long long)cycle_, buf);
  errors_++;
}

void Bench::tick() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  cycle_++;
}

void Bench::reset_dut() {
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < 4; i++) tick();
  dut_->rst_n = 1;
  dut_->eval();
}

// commands the engine retires without any visible event
void Bench::skip_silent(int64_t to, const char* why) {
  for (; ref_p_ < to; ref_p_++) {
    Cmd c = prog_at(ref_p_);
    Judge j = judge(c);
    if (j.nop) continue;
    if (ref_discard_ && !j.commit) {
      discarded_++;
      continue;
    }
    fail("command %lld (op %02x, cause %02x) retired without an event before %s %lld",
         (long long)ref_p_, c.op(), j.cause(ref_in_step_), why, (long long)to);
    return;
  }
}

void Bench::on_error(int index, int cause) {
  causes_[cause]++;
  if (cause == C_AXI_SLVERR || cause == C_AXI_DECERR) {
    bool found = false;
    for (size_t i = 0; i < axi_expected_.size(); i++) {
      if (ring_index(axi_expected_[i].abs) == index && axi_expected_[i].cause == cause) {
        axi_expected_.erase(axi_expected_.begin() + i);
        found = true;
        break;
      }
    }
    if (!found) fail("unexpected AXI error record index %d cause %02x", index, cause);
    if (ref_in_step_) ref_discard_ = true;
    return;
  }
  int64_t abs = to_abs(index, ref_p_);
  if (cause == C_ABORT) {
    // an abort written while another waits for the dispatch point joins it
    if (aborts_pending_ <= 0) fail("ABORT record without an abort");
    aborts_pending_ = (last_abort_cycle_ + 1 == cycle_) ? 1 : 0;
    skip_silent(abs, "abort at");
    if (ref_in_step_) ref_discard_ = true;
    return;
  }
  if (cause == C_FETCH_SLVERR || cause == C_FETCH_DECERR) {
    if (fetch_expected_.empty()) {
      fail("fetch error record without a fetch error");
    } else {
      ExpectedFault want = fetch_expected_.front();
      fetch_expected_.pop_front();
      if (abs != want.abs || cause != want.cause)
        fail("fetch error record index %lld cause %02x, expected %lld cause %02x",
             (long long)abs, cause, (long long)want.abs, want.cause);
    }
    skip_silent(abs, "fetch error at");
    if (ref_in_step_) ref_discard_ = true;
    return;
  }
  skip_silent(abs, "error record");
  Cmd c = prog_at(abs);
  Judge j = judge(c);
  int want = j.cause(ref_in_step_);
  if (ref_discard_) fail("error record for command %lld inside a discarded step", (long long)abs);
  if (want != cause)
    fail("command %lld op %02x: error cause %02x, reference %02x", (long long)abs, c.op(), cause,
         want);
  if (j.commit && ref_in_step_) {
    malformed_commit_ = abs;  // the COMMIT still goes out with skip
    return;
  }
  ref_p_ = abs + 1;
  if (ref_in_step_) ref_discard_ = true;
}

void Bench::on_dispatch(int unit, const Cmd& bits, int tag, int index, bool skip) {
  dispatches_++;
  if (sr_active_ && cycle_ >= sr_cycle_ + 2) fail("dispatch during soft reset");
  int64_t abs = to_abs(index, ref_p_);
  if (malformed_commit_ >= 0) {
    if (abs != malformed_commit_ || unit != U_UPD || !skip)
      fail("malformed COMMIT %lld not dispatched with skip", (long long)malformed_commit_);
    malformed_commit_ = -1;
  } else {
    skip_silent(abs, "dispatch of");
  }
  Cmd c = prog_at(abs);
  Judge j = judge(c);
  if (!(c == bits)) fail("dispatched bits of command %lld differ from the ring", (long long)abs);
  if (j.unit != unit)
    fail("command %lld op %02x went to %s, expected %s", (long long)abs, c.op(), kUnitName[unit],
         kUnitName[j.unit]);
  bool want_skip = false;
  if (ref_discard_) {
    if (!j.commit) fail("command %lld dispatched inside a discarded step", (long long)abs);
    want_skip = true;
  } else {
    int cause = j.cause(ref_in_step_);
    if (cause != C_NONE && !(j.commit && ref_in_step_))
      fail("malformed command %lld (cause %02x) dispatched", (long long)abs, cause);
    want_skip = j.commit && cause != C_NONE;
  }
  if (unit == U_UPD && skip != want_skip)
    fail("COMMIT %lld skip %d, expected %d", (long long)abs, skip, want_skip);
  if (unit == U_UPD && skip) skipped_commits_++;
  if (unit == U_UPD && (int)dut_->cmd_upd_index != index)
    fail("cmd_upd_index %d, expected %d", (int)dut_->cmd_upd_index, index);
  if (j.step) ref_in_step_ = true;
  if (j.commit) {
    ref_in_step_ = false;
    ref_discard_ = false;
  }
  ref_p_ = abs + 1;

  // ordering against every older command still in flight
  bool barrier = j.step || j.commit;
  for (auto& kv : inflight_) {
    if (kv.second.barrier)
      fail("command %lld dispatched while barrier %lld in flight", (long long)abs,
           (long long)kv.second.abs);
    if (barrier)
      fail("barrier %lld dispatched with %lld in flight", (long long)abs, (long long)kv.second.abs);
    if (hulls_conflict(j.hulls, kv.second.hulls))
      fail("command %lld overlaps in-flight command %lld", (long long)abs,
           (long long)kv.second.abs);
  }
  if (inflight_.count(tag)) fail("tag %d reused while in flight", tag);
  inflight_[tag] = InFlight{abs, unit, barrier, j.hulls, cycle_, dispatch_seq_++};
}

// registered outputs at the start of the cycle
void Bench::sample() {
  Vqn_cmd* d = dut_.get();

  if (d->cmd_regs_err_valid) on_error(d->cmd_regs_err_index, d->cmd_regs_err_cause);

  int news = 0;
  const bool valid[4] = {(bool)d->cmd_dma_valid, (bool)d->cmd_dist_valid,
                         (bool)d->cmd_vseq_valid, (bool)d->cmd_upd_valid};
  for (int u = 0; u < 4; u++) {
    if (!valid[u] || seen_[u]) continue;
    seen_[u] = true;
    news++;
    Cmd bits;
    int tag = 0;
    const uint32_t* src = nullptr;
    switch (u) {
      case U_DMA: src = d->cmd_dma_cmd.data(); tag = d->cmd_dma_tag; break;
      case U_ARR: src = d->cmd_dist_cmd.data(); tag = d->cmd_dist_tag; break;
      case U_VEC: src = d->cmd_vseq_cmd.data(); tag = d->cmd_vseq_tag; break;
      default: src = d->cmd_upd_cmd.data(); tag = d->cmd_upd_tag; break;
    }
    for (int i = 0; i < 4; i++) bits.w[i] = src[i];
    int index = -1;
    // the ring index comes from the reference stream: the next command that matches
    int64_t abs = ref_p_;
    if (malformed_commit_ >= 0) abs = malformed_commit_;
    while (abs < (int64_t)prog_.size() && !(prog_at(abs) == bits)) abs++;
    index = ring_index(abs);
    if (u == U_UPD) index = d->cmd_upd_index;
    on_dispatch(u, bits, tag, index, u == U_UPD ? (bool)d->cmd_upd_skip : false);
  }
  if (news > 1) fail("%d dispatches in one cycle", news);

  // tail moves forward only, up to the head
  int64_t tail_abs = to_abs(d->cmd_regs_tail, tail_abs_);
  if (tail_abs != tail_abs_ && !sr_active_) {
    if (tail_abs > head_abs_) fail("tail passed the head");
    tail_abs_ = tail_abs;
  }

  if (d->cmd_regs_fetch_halt) {
    fetch_halts_++;
    if (!beat_driven_ || last_beat_resp_ < 2) fail("fetch halt without an error beat");
    if (!d->cmd_regs_halted) fail("halted not set with the halt pulse");
    int64_t lost = to_abs(d->cmd_regs_tail, tail_abs_);
    if (last_beat_pair_ >= 0 && (ring_index(lost) >> 1) != (last_beat_pair_ >> 1))
      fail("lost command %lld is not in the failing beat", (long long)lost);
    fetch_expected_.push_back(
        ExpectedFault{lost, last_beat_resp_ == 2 ? C_FETCH_SLVERR : C_FETCH_DECERR});
    halt_clear_in_ = pct(30) ? rnd(1, 3) : rnd(5, 200);
  }

  // soft reset handshake, qn_regs side
  if (d->cmd_regs_enable_clear) {
    if (!sr_active_) fail("enable clear without a soft reset");
    enable_ = false;
  }
  if (sr_active_ && !d->cmd_regs_soft_reset_busy && cycle_ >= sr_cycle_ + 1)
    fail("soft reset busy fell before done");
  if (d->cmd_regs_tail_load) {
    if (!sr_active_) fail("tail load without a soft reset");
    sr_loaded_ = true;
    sr_tail_abs_ = to_abs(d->cmd_regs_tail_value, ref_p_);
    if (sr_tail_abs_ > head_abs_) fail("soft reset tail past the head");
    skip_silent(sr_tail_abs_, "soft reset tail");
    if (!inflight_.empty()) fail("soft reset drained with commands in flight");
    if (!axi_expected_.empty()) fail("soft reset drained with an AXI error not recorded");
  }
  if (d->cmd_upd_set_pending) {
    if (!sr_loaded_ || !ref_in_step_) fail("set_pending without an open step");
    ref_in_step_ = false;  // the step is abandoned
  }
  if (d->cmd_regs_soft_reset_done) {
    if (!sr_loaded_) fail("soft reset done without a tail load");
    if (ref_in_step_) fail("step open at soft reset without set_pending");
    soft_resets_++;
    // the top resets the units, and qn_regs hands the tail back
    clear_inputs();
    reset_dut();
    for (int u = 0; u < 4; u++) seen_[u] = false;
    bursts_.clear();
    running_.clear();
    inflight_.clear();
    aborts_pending_ = 0;
    fetch_expected_.clear();
    halt_clear_in_ = -1;
    ref_p_ = sr_tail_abs_;
    ref_discard_ = false;
    ref_in_step_ = false;
    malformed_commit_ = -1;
    tail_abs_ = sr_tail_abs_;
    dut_->regs_cmd_tail_wr = 1;
    dut_->regs_cmd_tail_wdata = ring_index(sr_tail_abs_);
    tick();
    dut_->regs_cmd_tail_wr = 0;
    sr_active_ = false;
    sr_loaded_ = false;
    enable_ = true;
  }

  // busy covers every command in flight
  if (!d->cmd_regs_busy) {
    for (auto& kv : inflight_)
      if (cycle_ > kv.second.seen_cycle + 3)
        fail("busy low with command %lld in flight", (long long)kv.second.abs);
  }
}

void Bench::clear_inputs() {
  Vqn_cmd* d = dut_.get();
  d->regs_cmd_tail_wr = 0;
  d->regs_cmd_abort = 0;
  d->regs_cmd_halt_clear = 0;
  d->regs_cmd_soft_reset = 0;
  d->dma_cmd_fetch_valid = 0;
  d->dma_cmd_fetch_last = 0;
  d->dma_cmd_fetch_resp = 0;
  d->dma_cmd_fetch_ready = 0;
  d->dma_cmd_fetch_withdraw = 0;
  d->dma_cmd_ready = d->dist_cmd_ready = d->vseq_cmd_ready = d->upd_cmd_ready = 0;
  d->dma_cmd_rd_done = d->dma_cmd_wr_done = d->wb_cmd_arr_done = 0;
  d->wb_cmd_vec_done = d->upd_cmd_done = 0;
  d->dma_cmd_rd_err = d->dma_cmd_wr_err = 0;
  d->dma_idle = 1;
  d->upd_idle = 1;
}

// Firmware may only reuse ring slots the engine can no longer read again. Without soft reset that
// is everything below the tail that retires silently (NOP, or discarded in the current step).
// With soft reset the tail can move back, so only commands the reference has matched count.
int64_t Bench::firmware_limit() {
  int64_t e = malformed_commit_ >= 0 ? malformed_commit_ : ref_p_;
  if (sc_.soft_reset_permille == 0 && malformed_commit_ < 0) {
    while (e < tail_abs_) {
      Judge j = judge(prog_at(e));
      if (!(j.nop || (ref_discard_ && !j.commit))) break;
      e++;
    }
  }
  return std::min(e, tail_abs_);
}

void Bench::check_fetch_request() {
  Vqn_cmd* d = dut_.get();
  uint64_t addr = d->cmd_dma_fetch_addr;
  int beats = d->cmd_dma_fetch_beats;
  uint64_t off = addr - base_;
  if (addr < base_ || off >= (uint64_t)size_ * 16) fail("fetch outside the ring");
  if (addr % 32) fail("fetch not beat aligned");
  if (beats < 1 || beats > 8) fail("fetch of %d beats", beats);
  if ((addr % 256) + beats * 32 > 256) fail("fetch crosses a 256-byte boundary");
  Burst b{addr, beats, 0, cycle_ + rnd(2, 25), -1, 0};
  if (permille(sc_.fetch_err_permille * beats)) {
    b.error_beat = rnd(0, beats - 1);
    b.error_resp = rnd(2, 3);
  }
  bursts_.push_back(b);
}

void Bench::drive() {
  Vqn_cmd* d = dut_.get();

  // firmware writes commands and rings the doorbell
  if (head_abs_ < (int64_t)prog_.size() && pct(60)) {
    if (head_abs_ - firmware_limit() < size_ - 1) {
      ring_[ring_index(head_abs_)] = prog_[head_abs_];
      head_abs_++;
    }
  }
  d->regs_cmd_head = ring_index(head_abs_);

  // enable toggling while no soft reset is running
  if (!sr_active_) {
    if (enable_off_left_ > 0) {
      if (--enable_off_left_ == 0) enable_ = true;
    } else if (permille(sc_.enable_toggle_permille)) {
      enable_ = false;
      enable_off_left_ = rnd(1, 60);
    }
  }
  d->regs_cmd_enable = enable_;

  // halt clear some time after a fetch halt
  d->regs_cmd_halt_clear = 0;
  if (halt_clear_in_ > 0 && --halt_clear_in_ == 0) {
    d->regs_cmd_halt_clear = 1;
    halt_clear_in_ = -1;
  }

  // abort and soft reset pulses
  d->regs_cmd_abort = 0;
  d->regs_cmd_soft_reset = 0;
  bool winding_down = head_abs_ == (int64_t)prog_.size();
  if (!sr_active_ && head_abs_ > 0 && !winding_down && permille(sc_.soft_reset_permille)) {
    d->regs_cmd_soft_reset = 1;
    sr_active_ = true;
    sr_cycle_ = cycle_;
  } else if (!sr_active_ && !winding_down && permille(sc_.abort_permille)) {
    d->regs_cmd_abort = 1;
    aborts_pending_ = 1;
    last_abort_cycle_ = cycle_;
  }

  // fetch beats, in order, with gaps
  beat_driven_ = false;
  d->dma_cmd_fetch_valid = 0;
  d->dma_cmd_fetch_last = 0;
  d->dma_cmd_fetch_resp = 0;
  if (!bursts_.empty() && bursts_.front().ready_at <= cycle_ && pct(80)) {
    Burst& b = bursts_.front();
    uint64_t addr = b.addr + 32 * b.sent;
    int first = (int)((addr - base_) / 16);
    for (int half = 0; half < 2; half++)
      for (int i = 0; i < 4; i++) d->dma_cmd_fetch_data[half * 4 + i] = ring_[first + half].w[i];
    int resp = (b.sent == b.error_beat) ? b.error_resp : 0;
    d->dma_cmd_fetch_valid = 1;
    d->dma_cmd_fetch_resp = resp;
    d->dma_cmd_fetch_last = (b.sent == b.beats - 1);
    beat_driven_ = true;
    last_beat_resp_ = resp;
    last_beat_pair_ = first;
    if (++b.sent == b.beats) bursts_.pop_front();
  }
  d->dma_cmd_fetch_ready = pct(70);

  // unit readies
  d->dma_cmd_ready = pct(sc_.ready_percent);
  d->dist_cmd_ready = pct(sc_.ready_percent);
  d->vseq_cmd_ready = pct(sc_.ready_percent);
  d->upd_cmd_ready = pct(sc_.ready_percent);

  // completions, one per port, random order among the due ones
  d->dma_cmd_rd_done = d->dma_cmd_wr_done = d->wb_cmd_arr_done = 0;
  d->wb_cmd_vec_done = d->upd_cmd_done = 0;
  d->dma_cmd_rd_err = d->dma_cmd_wr_err = 0;
  int port_used[5] = {0, 0, 0, 0, 0};
  std::vector<Running> errs_now;
  // an error completion may wait a little for one on the other DMA port, so both land together
  bool error_due[2] = {false, false};
  for (auto& r : running_)
    if (r.unit == U_DMA && r.err && r.due <= cycle_) error_due[r.store ? 1 : 0] = true;
  for (size_t i = 0; i < running_.size();) {
    Running& r = running_[i];
    int port = r.unit == U_DMA ? (r.store ? 1 : 0) : r.unit + 1;
    bool pair_now = r.unit == U_DMA && r.err && error_due[port ^ 1];
    bool wait_pair = r.unit == U_DMA && r.err && !pair_now && r.held < 12 && pct(50);
    if (wait_pair) r.held++;
    if (r.due > cycle_ || port_used[port] || wait_pair || (!pair_now && pct(30))) {
      i++;
      continue;
    }
    port_used[port] = 1;
    switch (port) {
      case 0:
        d->dma_cmd_rd_done = 1;
        d->dma_cmd_rd_tag = r.tag;
        d->dma_cmd_rd_err = r.err;
        break;
      case 1:
        d->dma_cmd_wr_done = 1;
        d->dma_cmd_wr_tag = r.tag;
        d->dma_cmd_wr_err = r.err;
        break;
      case 2:
        d->wb_cmd_arr_done = 1;
        d->wb_cmd_arr_tag = r.tag;
        break;
      case 3:
        d->wb_cmd_vec_done = 1;
        d->wb_cmd_vec_tag = r.tag;
        break;
      default:
        d->upd_cmd_done = 1;
        d->upd_cmd_tag = r.tag;
        break;
    }
    if (r.err >= 2) errs_now.push_back(r);
    inflight_.erase(r.tag);
    running_.erase(running_.begin() + i);
  }
  // two error completions in one cycle record the older command only
  if (errs_now.size() == 2 && errs_now[1].abs < errs_now[0].abs) std::swap(errs_now[0], errs_now[1]);
  if (!errs_now.empty())
    axi_expected_.push_back(
        ExpectedFault{errs_now[0].abs, errs_now[0].err == 2 ? C_AXI_SLVERR : C_AXI_DECERR});
  if (errs_now.size() == 2) error_pairs_++;

  int busy_units = 0;
  for (auto& r : running_) busy_units |= 1 << r.unit;
  d->dma_idle = !(busy_units & 1) && bursts_.empty() && !(d->cmd_dma_fetch_valid && fetch_on(d));
  d->upd_idle = !(busy_units & 8);

  d->eval();

  // handshakes of this cycle
  if (fetch_take(d)) check_fetch_request();
  const bool valid[4] = {(bool)d->cmd_dma_valid, (bool)d->cmd_dist_valid,
                         (bool)d->cmd_vseq_valid, (bool)d->cmd_upd_valid};
  const bool ready[4] = {(bool)d->dma_cmd_ready, (bool)d->dist_cmd_ready,
                         (bool)d->vseq_cmd_ready, (bool)d->upd_cmd_ready};
  const int tags[4] = {d->cmd_dma_tag, d->cmd_dist_tag, d->cmd_vseq_tag, d->cmd_upd_tag};
  for (int u = 0; u < 4; u++) {
    if (!valid[u] || !ready[u]) continue;
    seen_[u] = false;
    auto it = inflight_.find(tags[u]);
    if (it == inflight_.end()) {
      fail("accepted %s command with unknown tag %d", kUnitName[u], tags[u]);
      continue;
    }
    Running r{it->second.abs, u, tags[u], false, cycle_ + rnd(1, sc_.max_latency), 0, 0};
    if (u == U_DMA) {
      int op = dut_->cmd_dma_cmd[0] & 0xFF;
      r.store = (op == OP_STORE || op == OP_STORE_CVT);
      if (pct(sc_.axi_err_percent)) r.err = rnd(2, 3);
    }
    running_.push_back(r);
  }
}

int Bench::run() {
  Vqn_cmd* d = dut_.get();
  d->clk = 0;
  d->regs_cmd_ring_base = (uint32_t)(base_ >> 8);
  d->regs_cmd_ring_log2 = sc_.ring_log2;
  d->regs_cmd_head = 0;
  d->regs_cmd_tail_wr = 0;
  d->regs_cmd_enable = 0;
  clear_inputs();
  reset_dut();
  // ENABLE resets with qn_regs, so it is 0 in the first cycle out of a hard reset
  tick();
  enable_ = true;

  const uint64_t limit = 400000 + (uint64_t)sc_.commands * 400;
  int quiet = 0;
  while (true) {
    sample();
    drive();
    tick();
    bool done = head_abs_ == (int64_t)prog_.size() && tail_abs_ == head_abs_ &&
                inflight_.empty() && !sr_active_ && halt_clear_in_ < 0 && enable_ &&
                !d->cmd_regs_busy && bursts_.empty() && aborts_pending_ == 0 &&
                fetch_expected_.empty();
    quiet = done ? quiet + 1 : 0;
    if (quiet > 40) break;
    if (cycle_ > limit) {
      fail("watchdog: no progress (ref at %lld of %zu, head %lld, tail %lld, in flight %zu)",
           (long long)ref_p_, prog_.size(), (long long)head_abs_, (long long)tail_abs_,
           inflight_.size());
      break;
    }
    if (errors_ >= 10) break;
  }
  skip_silent((int64_t)prog_.size(), "end of program");
  if (malformed_commit_ >= 0) fail("malformed COMMIT never dispatched");
  if (!axi_expected_.empty()) fail("%zu AXI errors never recorded", axi_expected_.size());
  d->final();

  printf("%-10s seed %2u: %s  cycles %7llu  commands %5zu  dispatched %5d  discarded %4d  "
         "skip-commits %3d  fetch halts %2d  soft resets %2d  AXI error pairs %d  causes",
         sc_.name, sc_.seed, errors_ ? "FAIL" : "PASS", (unsigned long long)cycle_, prog_.size(),
         dispatches_, discarded_, skipped_commits_, fetch_halts_, soft_resets_, error_pairs_);
  for (auto& kv : causes_) printf(" %02x:%d", kv.first, kv.second);
  printf("\n");
  return errors_;
}

// Ports, reset and ring fetch model shared by the directed cases. The ring holds RELUs whose A
// address tells their ring slot, plus size on a moved ring at second_base.
struct DirectedBench {
  struct Pending {
    uint64_t addr;
    int beats;
    uint64_t issue_at;
    uint64_t ready_at;
  };
  struct Beat {
    bool valid = false;
    bool last = false;
    uint64_t addr = 0;
  };

  std::unique_ptr<Vqn_cmd> dut;
  Vqn_cmd* d;
  const char* name;
  const uint64_t first_base, second_base;
  const int size;
  uint64_t cycle = 0;
  int errors = 0;
  std::vector<Cmd> ring;
  std::deque<Pending> bursts;
  std::deque<std::pair<uint64_t, int>> completions;
  std::vector<int> dispatched;
  bool withdraw = false, dma_busy = false, left_ring = false;
  int withdrawn = 0;

  DirectedBench(VerilatedContext* ctx, const char* name, uint64_t base, uint64_t second_base,
                int log2, int head, bool enable)
      : dut(std::make_unique<Vqn_cmd>(ctx)), d(dut.get()), name(name), first_base(base),
        second_base(second_base), size(1 << log2), ring(second_base ? 2 * size : size) {
    for (int i = 0; i < (int)ring.size(); i++) {
      ring[i].set(0, 8, OP_RELU);
      ring[i].set(16, 13, 32 * i);
      ring[i].set(42, 13, 32 * i + 16);
    }

    d->clk = 0;
    d->regs_cmd_ring_base = (uint32_t)(base >> 8);
    d->regs_cmd_ring_log2 = log2;
    d->regs_cmd_head = head;
    d->regs_cmd_tail_wr = 0;
    d->regs_cmd_tail_wdata = 0;
    d->regs_cmd_enable = enable;
    d->regs_cmd_abort = 0;
    d->regs_cmd_halt_clear = 0;
    d->regs_cmd_soft_reset = 0;
    d->dma_cmd_fetch_valid = 0;
    d->dma_cmd_fetch_last = 0;
    d->dma_cmd_fetch_resp = 0;
    d->dma_cmd_fetch_ready = 1;
    d->dma_cmd_fetch_withdraw = 0;
    d->dma_cmd_ready = d->dist_cmd_ready = d->upd_cmd_ready = 0;
    d->vseq_cmd_ready = 1;
    d->dma_cmd_rd_done = d->dma_cmd_wr_done = d->wb_cmd_arr_done = 0;
    d->wb_cmd_vec_done = d->upd_cmd_done = 0;
    d->dma_cmd_rd_err = d->dma_cmd_wr_err = 0;
    d->dma_idle = 1;
    d->upd_idle = 1;

    // reset, released without a clock edge
    d->rst_n = 0;
    d->eval();
    for (int i = 0; i < 4; i++) tick();
    d->rst_n = 1;
    d->eval();
  }

  void tick() {
    d->clk = 1;
    d->eval();
    d->clk = 0;
    d->eval();
    cycle++;
  }

  void write_tail(int tail) {
    tick();
    d->regs_cmd_tail_wr = 1;
    d->regs_cmd_tail_wdata = tail;
    tick();
    d->regs_cmd_tail_wr = 0;
    tick();
  }

  int slot_of(uint64_t addr) const {
    if (second_base && addr >= second_base) return size + (int)((addr - second_base) / 16);
    return (int)((addr - first_base) / 16);
  }

  // beats of the oldest burst, response OKAY
  Beat drive_beat() {
    Beat beat;
    d->dma_cmd_fetch_valid = 0;
    d->dma_cmd_fetch_last = 0;
    d->dma_cmd_fetch_resp = 0;
    if (!bursts.empty() && bursts.front().ready_at <= cycle) {
      Pending& b = bursts.front();
      int first = slot_of(b.addr);
      for (int half = 0; half < 2; half++)
        for (int i = 0; i < 4; i++) d->dma_cmd_fetch_data[half * 4 + i] = ring[first + half].w[i];
      d->dma_cmd_fetch_valid = 1;
      d->dma_cmd_fetch_last = (b.beats == 1);
      beat = Beat{true, b.beats == 1, b.addr};
      b.addr += 32;
      if (--b.beats == 0) bursts.pop_front();
    }
    return beat;
  }

  void drive_withdraw() {
    d->dma_cmd_fetch_withdraw = withdraw;
    withdraw = false;
  }

  void drive_completion() {
    d->wb_cmd_vec_done = 0;
    if (!completions.empty() && completions.front().first <= cycle) {
      d->wb_cmd_vec_done = 1;
      d->wb_cmd_vec_tag = completions.front().second;
      completions.pop_front();
    }
  }

  // A burst not yet on AR is dropped when fetching is off and reported withdrawn next cycle.
  bool drop_waiting() {
    if (bursts.empty() || cycle > bursts.back().issue_at || fetch_on(d)) return false;
    bursts.pop_back();
    dma_busy = false;
    withdraw = true;
    withdrawn++;
    return true;
  }

  // false once more than limit commands have gone out
  bool take_dispatch(size_t limit) {
    if (!(d->cmd_vseq_valid && d->vseq_cmd_ready)) return true;
    dispatched.push_back((int)((d->cmd_vseq_cmd[0] >> 16) & 0x1FFF) / 32);
    if (dispatched.size() > limit) return false;
    completions.push_back({cycle + 2, (int)d->cmd_vseq_tag});
    return true;
  }

  void check_no_error() {
    if (!d->cmd_regs_err_valid) return;
    printf("  [%s] cycle %llu: unexpected error cause %02x\n", name, (unsigned long long)cycle,
           (int)d->cmd_regs_err_cause);
    errors++;
  }

  void check_withdrawn(int want) {
    if (withdrawn == want) return;
    printf("  [%s] %d bursts withdrawn, expected %d\n", name, withdrawn, want);
    errors++;
  }

  void check_slots(const std::vector<int>& want) {
    if (dispatched == want) return;
    printf("  [%s] dispatched slots", name);
    for (int i : dispatched) printf(" %d", i);
    printf(", expected");
    for (int i : want) printf(" %d", i);
    printf("\n");
    errors++;
  }

  // One cycle of a DMA that takes one ring burst at a time and returns its beats `latency`
  // cycles after the take, and of a vector unit that completes two cycles after dispatch. False
  // once a request leaves the ring of 1 << log2, which ends the cycle before its edge, or once
  // more than limit commands have gone out. observe runs before the edge.
  bool ring_cycle(bool enable, int log2, int latency, size_t limit,
                  const std::function<void()>& observe = nullptr) {
    d->regs_cmd_enable = enable;
    d->regs_cmd_ring_log2 = log2;
    drive_withdraw();
    bool last_beat = drive_beat().last;
    d->dma_cmd_fetch_ready = !dma_busy;
    d->dma_idle = !dma_busy;
    drive_completion();

    d->eval();
    drop_waiting();
    if (fetch_take(d)) {
      uint64_t addr = d->cmd_dma_fetch_addr;
      int beats = (int)d->cmd_dma_fetch_beats;
      if (addr < first_base || addr + 32 * beats > first_base + (16ull << log2)) {
        printf("  [%s] cycle %llu: request at %llx for %d beats outside the ring of %d at %llx\n",
               name, (unsigned long long)cycle, (unsigned long long)addr, beats, 1 << log2,
               (unsigned long long)first_base);
        errors++;
        left_ring = true;
        return false;
      }
      dma_busy = true;
      bursts.push_back({addr, beats, cycle + 1, cycle + latency});
    }
    if (last_beat) dma_busy = false;
    if (observe) observe();
    bool within = take_dispatch(limit);
    check_no_error();
    tick();
    return within;
  }

  bool settled() const {
    return !d->cmd_regs_busy && bursts.empty() && !dma_busy && completions.empty();
  }

  void check_tail(int want, const char* when) {
    if ((int)d->cmd_regs_tail == want) return;
    printf("  [%s] tail %d %s, expected %d\n", name, (int)d->cmd_regs_tail, when, want);
    errors++;
  }

  int finish() {
    d->final();
    printf("%-15s    %s  dispatched %zu\n", name, errors ? "FAIL" : "PASS", dispatched.size());
    return errors;
  }
};

// Directed cases: firmware disables fetching while a burst is still outstanding, moves the tail
// (or the ring base) and enables again before the burst returns. The late beats belong to the old
// ring position and must be dropped, so exactly the commands at the new position are dispatched.
int run_tail_rewrite(VerilatedContext* ctx, bool move_base) {
  const uint64_t old_base = 0x40000, new_base = 0x48000;
  const int size = 16;
  const int old_tail = 0, new_tail = move_base ? 0 : 8, count = 4;
  DirectedBench tb(ctx, move_base ? "base_move" : "tail_move", old_base, new_base, 4, old_tail,
                   false);
  Vqn_cmd* d = tb.d;
  const uint64_t& cycle = tb.cycle;
  tb.tick();

  // fetch from the old position, then disable, move the tail or the base and enable again
  uint64_t first_request = 0;
  bool requested = false;
  for (int step = 0; step < 400; step++) {
    d->regs_cmd_head = (old_tail + count) % size;
    d->regs_cmd_enable = 1;
    d->regs_cmd_tail_wr = 0;
    if (requested) {
      uint64_t since = cycle - first_request;
      if (since >= 2 && since < 8) d->regs_cmd_enable = 0;
      if (since == 5 && !move_base) {
        d->regs_cmd_tail_wr = 1;
        d->regs_cmd_tail_wdata = new_tail;
      }
      if (since == 5 && move_base) d->regs_cmd_ring_base = (uint32_t)(new_base >> 8);
      if (since >= 5) d->regs_cmd_head = (new_tail + count) % size;
    }

    // the first burst is held until fetching is enabled again
    tb.drive_beat();
    tb.drive_completion();

    d->eval();
    if (fetch_take(d)) {
      uint64_t ready_at = requested ? cycle + 3 : cycle + 12;
      if (!requested) first_request = cycle;
      requested = true;
      tb.bursts.push_back({d->cmd_dma_fetch_addr, (int)d->cmd_dma_fetch_beats, 0, ready_at});
    }
    if (!tb.take_dispatch(2 * (size_t)count)) break;
    tb.check_no_error();
    tb.tick();
  }

  std::vector<int> want;
  for (int i = 0; i < count; i++) want.push_back((move_base ? size : 0) + new_tail + i);
  tb.check_slots(want);
  if ((int)d->cmd_regs_tail != (new_tail + count) % size) {
    printf("  [%s] tail %d, expected %d\n", tb.name, (int)d->cmd_regs_tail,
           (new_tail + count) % size);
    tb.errors++;
  }
  return tb.finish();
}

// Directed cases around a restart of fetching. The DMA model takes one ring burst at a time,
// puts it on AR in the next cycle unless fetching is off then, and returns its beats 100 cycles
// later, so the burst planned after the first one waits at the fetch port. The ring holds RELUs
// from index 12 to 23.
//  - enable: ENABLE falls 30 cycles after the first request, RING_BASE moves, ENABLE rises.
//  - soft_reset: a soft reset starts 30 cycles after the first request.
//  - enable_wait, soft_reset_wait: as enable and soft_reset, but ARREADY is low for the first 40
//    cycles of the taken burst, so fetching stops while it waits for AR. The DMA model drops it
//    and reports it withdrawn in the next cycle, as qn_dma_rd does.
//  - restore_held, restore_write: the unit leaves reset with tail 0 and gets tail 12 written two
//    cycles after the release, as qn_regs does after a soft reset, with ENABLE held at 1 across
//    the reset or written to 1 right behind the tail.
// No request may be taken with fetching off, every request taken must lie in the ring at the
// base of that time, and the slots dispatched must be 12 to 23 of the current ring, each once.
enum Restart {
  R_ENABLE,
  R_SOFT_RESET,
  R_RESTORE_HELD,
  R_RESTORE_WRITE,
  R_ENABLE_WAIT,
  R_SOFT_RESET_WAIT
};

int run_fetch_restart(VerilatedContext* ctx, Restart mode) {
  static const char* const kNames[] = {"enable",        "soft_reset",  "restore_held",
                                       "restore_write", "enable_wait", "soft_reset_wait"};
  const char* name = kNames[mode];
  const uint64_t old_base = 0x190000, new_base = 0x191000;
  const int size = 64, tail = 12, head = 24, latency = 100;
  const bool restore = mode == R_RESTORE_HELD || mode == R_RESTORE_WRITE;
  const bool ar_wait = mode == R_ENABLE_WAIT || mode == R_SOFT_RESET_WAIT;
  const bool toggle = mode == R_ENABLE || mode == R_ENABLE_WAIT;
  const bool soft_reset = mode == R_SOFT_RESET || mode == R_SOFT_RESET_WAIT;
  const uint64_t ar_stall = ar_wait ? 40 : 0;
  DirectedBench tb(ctx, name, old_base, new_base, 6, head, mode == R_RESTORE_HELD);
  Vqn_cmd* d = tb.d;
  const uint64_t& cycle = tb.cycle;
  uint64_t base = old_base;
  if (!restore) tb.write_tail(tail);
  const uint64_t release = cycle;

  uint64_t first_request = 0;
  bool requested = false, soft_reset_done = false;
  int tail_loaded = -1;
  for (int step = 0; step < 1200 && !soft_reset_done; step++) {
    uint64_t since = cycle - first_request;
    bool enable = true;
    if (toggle && requested && since >= 30 && since < 36) enable = false;
    if (toggle && requested && since == 33) base = new_base;
    if (soft_reset && requested && since >= 30) enable = false;
    if (mode == R_RESTORE_WRITE && cycle - release < 3) enable = false;
    d->regs_cmd_enable = enable;
    d->regs_cmd_ring_base = (uint32_t)(base >> 8);
    d->regs_cmd_soft_reset = soft_reset && requested && since == 30;
    tb.drive_withdraw();
    d->regs_cmd_tail_wr = restore && cycle - release == 2;
    d->regs_cmd_tail_wdata = tail;

    bool last_beat = tb.drive_beat().last;
    d->dma_cmd_fetch_ready = !tb.dma_busy;
    d->dma_idle = !tb.dma_busy;
    tb.drive_completion();

    d->eval();
    tb.drop_waiting();

    if (fetch_take(d)) {
      uint64_t addr = d->cmd_dma_fetch_addr;
      bool stopped = d->cmd_regs_soft_reset_busy;
      if (!enable || stopped) {
        printf("  [%s] cycle %llu: request at %llx taken with fetching off\n", name,
               (unsigned long long)cycle, (unsigned long long)addr);
        tb.errors++;
      }
      if (addr < base || addr >= base + 16 * size) {
        printf("  [%s] cycle %llu: request at %llx outside the ring at %llx\n", name,
               (unsigned long long)cycle, (unsigned long long)addr, (unsigned long long)base);
        tb.errors++;
      }
      if (!requested) {
        first_request = cycle;
        if (addr != base + 16 * tail) {
          printf("  [%s] first request at %llx, expected %llx\n", name, (unsigned long long)addr,
                 (unsigned long long)(base + 16 * tail));
          tb.errors++;
        }
      }
      requested = true;
      tb.dma_busy = true;
      tb.bursts.push_back(
          {addr, (int)d->cmd_dma_fetch_beats, cycle + 1 + ar_stall, cycle + ar_stall + latency});
    }
    if (last_beat) tb.dma_busy = false;
    if (!tb.take_dispatch((size_t)(head - tail))) break;
    if (d->cmd_regs_tail_load) tail_loaded = d->cmd_regs_tail_value;
    if (d->cmd_regs_soft_reset_done) soft_reset_done = true;
    tb.check_no_error();
    tb.tick();
  }

  tb.check_withdrawn(ar_wait ? 1 : 0);
  if (soft_reset) {
    // the drain waits for the first burst only if it is on AR
    if (!soft_reset_done || tail_loaded != tail) {
      printf("  [%s] soft reset %s, tail %d\n", name, soft_reset_done ? "done" : "not done",
             tail_loaded);
      tb.errors++;
    } else if (cycle - first_request > (ar_wait ? 30 + ar_stall : (uint64_t)latency + 20)) {
      printf("  [%s] soft reset took %llu cycles after the first request\n", name,
             (unsigned long long)(cycle - first_request));
      tb.errors++;
    }
    if (!tb.dispatched.empty()) {
      printf("  [%s] %zu commands dispatched\n", name, tb.dispatched.size());
      tb.errors++;
    }
  } else {
    std::vector<int> want;
    for (int i = tail; i < head; i++) want.push_back((base == new_base ? size : 0) + i);
    tb.check_slots(want);
  }
  return tb.finish();
}

// Directed cases around a ring fetch error. The DMA model takes one ring burst at a time, again
// in the cycle that carries the last beat of the one before (as qn_dma_rd does), puts it on AR in
// the next cycle unless fetching is off then, and returns its beats 300 cycles later. Beats at the
// error address get SLVERR until HALT_CLEAR is written, which firmware does once the command
// processor is idle.
//  - halt_first: tail 0, head 40, error on the first beat of the burst of slots 0 to 15. The burst
//    of 16 to 31 waits at the fetch port, untaken, when fetching halts.
//  - halt_last: tail 12, head 40, error on the last beat of the burst of 12 to 15. The DMA takes
//    the burst of 16 to 31 with that beat and must drop it, and the burst of 32 to 39 is planned.
// No request may be taken or put on AR while halted, fetching must resume at the first lost slot
// after HALT_CLEAR, and the slots dispatched must be tail to 39, each once, with one fetch error.
int run_fetch_halt(VerilatedContext* ctx, bool last_beat_error) {
  const char* name = last_beat_error ? "halt_last" : "halt_first";
  const uint64_t base = 0x190000;
  const int head = 40, latency = 300;
  const int tail = last_beat_error ? 12 : 0;
  const int lost = last_beat_error ? 14 : 0;
  const uint64_t error_addr = base + 16 * lost;
  DirectedBench tb(ctx, name, base, 0, 6, head, false);
  Vqn_cmd* d = tb.d;
  const uint64_t& cycle = tb.cycle;
  tb.write_tail(tail);

  std::vector<std::pair<int, int>> faults;
  bool error_armed = true, halt_clear = false, resumed = false;
  int idle_cycles = 0;
  for (int step = 0; step < 4000 && idle_cycles < 20; step++) {
    d->regs_cmd_enable = 1;
    d->regs_cmd_halt_clear = halt_clear;
    if (halt_clear) error_armed = false;
    halt_clear = false;
    tb.drive_withdraw();

    DirectedBench::Beat beat = tb.drive_beat();
    if (beat.valid && error_armed && beat.addr == error_addr) d->dma_cmd_fetch_resp = 2;
    d->dma_cmd_fetch_ready = !tb.dma_busy || beat.last;
    d->dma_idle = !tb.dma_busy;
    tb.drive_completion();

    d->eval();

    // a waiting burst must not go up on AR after the halt
    if (!tb.drop_waiting() && !tb.bursts.empty() && cycle == tb.bursts.back().issue_at &&
        d->cmd_regs_halted) {
      printf("  [%s] cycle %llu: ring fetch at %llx put on AR after the halt\n", name,
             (unsigned long long)cycle, (unsigned long long)tb.bursts.back().addr);
      tb.errors++;
    }

    if (fetch_take(d)) {
      uint64_t addr = d->cmd_dma_fetch_addr;
      if (d->cmd_regs_halted) {
        printf("  [%s] cycle %llu: request at %llx taken while halted\n", name,
               (unsigned long long)cycle, (unsigned long long)addr);
        tb.errors++;
      }
      if (!error_armed && !resumed) {
        resumed = true;
        if (addr != base + 16 * (lost & ~1)) {
          printf("  [%s] first request after HALT_CLEAR at %llx, expected %llx\n", name,
                 (unsigned long long)addr, (unsigned long long)(base + 16 * (lost & ~1)));
          tb.errors++;
        }
      }
      tb.dma_busy = true;
      tb.bursts.push_back({addr, (int)d->cmd_dma_fetch_beats, cycle + 1, cycle + latency});
    } else if (beat.last) {
      tb.dma_busy = false;
    }

    if (!tb.take_dispatch((size_t)(head - tail))) break;
    if (d->cmd_regs_err_valid)
      faults.push_back({(int)d->cmd_regs_err_index, (int)d->cmd_regs_err_cause});

    // firmware clears the halt once the command processor is idle
    bool quiet = !d->cmd_regs_busy && tb.bursts.empty() && tb.completions.empty();
    if (error_armed && d->cmd_regs_halted && quiet && !faults.empty()) halt_clear = true;
    idle_cycles = (!error_armed && quiet) ? idle_cycles + 1 : 0;
    tb.tick();
  }

  tb.check_withdrawn(last_beat_error ? 1 : 0);
  if (faults.size() != 1 || faults[0].first != lost || faults[0].second != C_FETCH_SLVERR) {
    printf("  [%s] %zu faults", name, faults.size());
    for (auto& f : faults) printf(" (index %d cause %02x)", f.first, f.second);
    printf(", expected index %d cause %02x\n", lost, C_FETCH_SLVERR);
    tb.errors++;
  }
  if (error_armed) {
    printf("  [%s] HALT_CLEAR never written\n", name);
    tb.errors++;
  }
  std::vector<int> want;
  for (int i = tail; i < head; i++) want.push_back(i);
  tb.check_slots(want);
  if ((int)d->cmd_regs_tail != head || d->cmd_regs_busy) {
    printf("  [%s] tail %d busy %d at the end, expected tail %d and idle\n", name,
           (int)d->cmd_regs_tail, (int)d->cmd_regs_busy, head);
    tb.errors++;
  }
  return tb.finish();
}

// Directed cases for the command processor's busy flag, its part of STATUS.BUSY. Eight RELUs wait
// at tail 0, and cmd_regs_busy must be 1 exactly while commands of the ring are queued, in decode or
// in flight, that is from the cycle after the beat that carries them is handed over until the
// scoreboard releases the last one. The scoreboard registers a completion pulse and releases the
// entry at the edge after that. The unfetched ring and the ring reads on AXI count in qn_regs.
//  - busy_plan_N: the DMA model takes no request, so ENABLE falls after N cycles with a planned
//    burst or a request offered and not taken. Nothing is queued, so the flag stays 0, in the
//    first cycle with ENABLE 0 too.
//  - busy_drop: the model takes the request and ENABLE falls in the next cycle, so the model
//    drops it before AR and reports it withdrawn.
//  - busy_queue: ENABLE stays set, the beats return 20 cycles after the take, and the vector unit
//    takes nothing until 30 cycles after the last beat. The flag must already be up in the cycle
//    in which the tail reaches the head and qn_regs drops its ring term.
enum BusyMode { B_PLAN, B_DROP, B_QUEUE };

int run_busy(VerilatedContext* ctx, BusyMode mode, int enabled_cycles) {
  std::string name = mode == B_PLAN ? "busy_plan_" + std::to_string(enabled_cycles) :
                     mode == B_DROP ? "busy_drop" : "busy_queue";
  const uint64_t base = 0x190000;
  const int head = 8, latency = 20, hold = 30;
  DirectedBench tb(ctx, name.c_str(), base, 0, 6, head, false);
  Vqn_cmd* d = tb.d;
  const uint64_t& cycle = tb.cycle;
  tb.tick();
  tb.tick();

  const uint64_t on = cycle;
  uint64_t off = mode == B_PLAN ? on + enabled_cycles : UINT64_MAX;
  uint64_t last_beat_at = UINT64_MAX;
  bool requested = false, taken = false, busy_at_head = false;
  int handed = 0, released = 0, wrong = 0;
  std::deque<uint64_t> pulses;
  for (int step = 0; step < 200; step++) {
    bool enable = cycle >= on && cycle < off;
    d->regs_cmd_enable = enable;
    d->vseq_cmd_ready = last_beat_at != UINT64_MAX && cycle > last_beat_at + hold;
    tb.drive_withdraw();
    DirectedBench::Beat beat = tb.drive_beat();
    d->dma_cmd_fetch_ready = mode != B_PLAN && !tb.dma_busy;
    d->dma_idle = !tb.dma_busy;
    tb.drive_completion();

    d->eval();
    tb.drop_waiting();
    if (d->cmd_dma_fetch_valid) requested = true;
    if (fetch_take(d)) {
      taken = true;
      tb.dma_busy = true;
      tb.bursts.push_back(
          {d->cmd_dma_fetch_addr, (int)d->cmd_dma_fetch_beats, cycle + 1, cycle + latency});
      if (mode == B_DROP) off = cycle + 1;
    }

    while (!pulses.empty() && pulses.front() + 2 <= cycle) {
      pulses.pop_front();
      released++;
    }
    bool expected = handed > released;
    if (d->cmd_regs_busy != expected && wrong++ < 4)
      printf("  [%s] cycle %llu with ENABLE %d (set at %llu, cleared at %lld), %d commands "
             "handed over, %d released: busy %d, expected %d\n",
             tb.name, (unsigned long long)cycle, (int)enable, (unsigned long long)on,
             off == UINT64_MAX ? -1ll : (long long)off, handed, released, (int)d->cmd_regs_busy,
             (int)expected);
    if (last_beat_at != UINT64_MAX && (int)d->cmd_regs_tail == head && d->cmd_regs_busy)
      busy_at_head = true;

    // a beat counts from the next cycle and a completion pulse from two cycles on
    if (beat.valid && fetch_on(d))
      for (int slot = tb.slot_of(beat.addr); slot < tb.slot_of(beat.addr) + 2; slot++)
        if (slot < head) handed++;
    if (beat.last) {
      tb.dma_busy = false;
      last_beat_at = cycle;
    }
    if (d->wb_cmd_vec_done) pulses.push_back(cycle);
    if (!tb.take_dispatch(mode == B_QUEUE ? head : 0)) {
      printf("  [%s] cycle %llu: command dispatched\n", tb.name, (unsigned long long)cycle);
      tb.errors++;
      break;
    }
    tb.check_no_error();
    tb.tick();
  }
  tb.errors += wrong;

  // the case reached the state it names
  bool reached = mode == B_PLAN ? !taken && (requested || enabled_cycles < 3) :
                 mode == B_DROP ? taken && tb.withdrawn == 1 && handed == 0 :
                                  handed == head && released == head && busy_at_head;
  if (!reached) {
    printf("  [%s] request %s, %s, %d withdrawn, %d handed over, %d released, busy at the "
           "head %s\n",
           tb.name, requested ? "offered" : "never offered", taken ? "taken" : "not taken",
           tb.withdrawn, handed, released, busy_at_head ? "seen" : "not seen");
    tb.errors++;
  }
  return tb.finish();
}

// Directed cases around a RING_LOG2 write that shrinks the ring under the tail. The ring starts
// with 64 commands, tail 40 and head 47, and the DMA model takes one ring burst at a time and
// returns its beats 20 cycles later. Once the tail is 47, firmware clears ENABLE and writes
// RING_LOG2 = 4, leaving two cycles after each write as APB does. The tail must then be
// 47 mod 16 = 15, and every request taken must lie in the ring of its time, last beat included.
//  - shrink: commands 40 to 46 run first. Then head 3 and ENABLE, and commands 15, 0, 1 and 2 of
//    the small ring must run once each, the first request starting at the beat of index 15.
//  - shrink_reset: commands 40 to 46 stay queued, because the vector unit is not ready, and a
//    soft reset follows the RING_LOG2 write. Command 40 is the first dropped, so the tail becomes
//    40 mod 16 = 8, and head 11 with ENABLE then runs commands 8, 9 and 10.
int run_ring_shrink(VerilatedContext* ctx, bool soft_reset) {
  const char* name = soft_reset ? "shrink_reset" : "shrink";
  const uint64_t base = 0x100000;
  const int old_log2 = 6, new_log2 = 4, first = 40, old_head = 47, latency = 20;
  const int new_size = 1 << new_log2;
  const int new_tail = (soft_reset ? first : old_head) % new_size;
  const int new_head = soft_reset ? new_tail + 3 : 3;
  DirectedBench tb(ctx, name, base, 0, old_log2, old_head, false);
  Vqn_cmd* d = tb.d;
  int log2 = old_log2;
  bool shrunk = false, requested = false, soft_reset_done = false;
  int tail_loaded = -1;
  tb.write_tail(first);
  d->vseq_cmd_ready = !soft_reset;

  // the first request after the shrink, the tail load and the end of the soft reset
  auto observe = [&] {
    if (fetch_take(d) && shrunk && !requested) {
      requested = true;
      uint64_t addr = d->cmd_dma_fetch_addr;
      uint64_t want = base + 32 * (new_tail / 2);
      if (addr != want) {
        printf("  [%s] first request after the shrink at %llx, expected %llx\n", name,
               (unsigned long long)addr, (unsigned long long)want);
        tb.errors++;
      }
    }
    if (d->cmd_regs_tail_load) tail_loaded = d->cmd_regs_tail_value;
    if (d->cmd_regs_soft_reset_done) soft_reset_done = true;
  };
  const size_t limit = (size_t)(old_head - first + new_head - new_tail);
  auto run_cycle = [&](bool enable, bool reset_request) {
    d->regs_cmd_soft_reset = reset_request;
    return tb.ring_cycle(enable, log2, latency, limit, observe);
  };

  // the old ring up to tail 47
  bool ok = true;
  for (int step = 0; ok && step < 400; step++) {
    ok = run_cycle(true, false);
    bool fetched = d->cmd_regs_tail == old_head && tb.bursts.empty() && !tb.dma_busy;
    if (fetched && (soft_reset || tb.settled())) break;
  }
  tb.check_tail(old_head, "before the shrink");

  // ENABLE off, then RING_LOG2
  for (int i = 0; ok && i < 2; i++) ok = run_cycle(false, false);
  log2 = new_log2;
  shrunk = true;
  for (int i = 0; ok && i < 2; i++) ok = run_cycle(false, false);
  tb.check_tail(old_head % new_size, "after the RING_LOG2 write");

  if (soft_reset) {
    ok = ok && run_cycle(false, true);
    for (int step = 0; ok && step < 400 && !soft_reset_done; step++) ok = run_cycle(false, false);
    if (!soft_reset_done || tail_loaded != new_tail) {
      printf("  [%s] soft reset %s, tail loaded %d, expected %d\n", name,
             soft_reset_done ? "done" : "not done", tail_loaded, new_tail);
      tb.errors++;
    }
    tb.check_tail(new_tail, "after the soft reset");
    d->vseq_cmd_ready = 1;
  }

  // the small ring
  d->regs_cmd_head = new_head;
  for (int i = 0; ok && i < 2; i++) ok = run_cycle(false, false);
  for (int step = 0; ok && step < 600; step++) {
    ok = run_cycle(true, false);
    if (requested && !d->cmd_regs_busy && tb.bursts.empty() && tb.completions.empty()) break;
  }

  std::vector<int> want;
  if (!soft_reset)
    for (int i = first; i < old_head; i++) want.push_back(i);
  for (int i = new_tail; i != new_head; i = (i + 1) % new_size) want.push_back(i);
  if (!tb.left_ring) tb.check_slots(want);
  tb.check_tail(new_head, "at the end");
  return tb.finish();
}

// Directed cases around RING_LOG2 writes made with ENABLE clear while fetched commands wait in
// the command unit. Those commands keep the index they were fetched with, so they must still
// retire once each in ring order, and the tail must read modulo every size written.
//  - shrink_queued: 64 to 16 with commands 15, 16 and 17 queued, tail 18 becomes 2.
//  - grow_queued: 16 to 32 with commands 14, 15 and 0 queued, tail 1 stays 1.
//  - shrink_grow: 64 to 16 to 64 with commands 40 to 46 already run, tail 47 becomes 15.
// Afterwards, head 4 (or 18) with ENABLE runs the next commands from the reduced tail.
enum Resize { R_SHRINK, R_GROW, R_SHRINK_GROW };

int run_ring_resize(VerilatedContext* ctx, Resize mode) {
  struct Plan {
    const char* name;
    int old_log2;
    std::vector<int> writes;
    int first, head, next_head;
    bool queued;
  };
  const Plan plans[] = {
      {"shrink_queued", 6, {4}, 15, 18, 4, true},
      {"grow_queued", 4, {5}, 14, 1, 3, true},
      {"shrink_grow", 6, {4, 6}, 40, 47, 18, false},
  };
  const Plan& plan = plans[mode];
  const uint64_t base = 0x100000;
  const int latency = 20;
  int largest = plan.old_log2;
  for (int w : plan.writes) largest = std::max(largest, w);
  DirectedBench tb(ctx, plan.name, base, 0, largest, plan.head, false);
  Vqn_cmd* d = tb.d;
  int log2 = plan.old_log2;
  d->regs_cmd_ring_log2 = log2;
  tb.write_tail(plan.first);
  d->vseq_cmd_ready = !plan.queued;

  // commands expected in dispatch order and the tail after each size write
  std::vector<int> want;
  int tail = plan.head;
  for (int i = plan.first; i != plan.head; i = (i + 1) % (1 << plan.old_log2)) want.push_back(i);
  for (int w : plan.writes) tail &= (1 << w) - 1;
  const int new_size = 1 << plan.writes.back();
  for (int i = tail; i != plan.next_head; i = (i + 1) % new_size) want.push_back(i);

  auto run_cycle = [&](bool enable) { return tb.ring_cycle(enable, log2, latency, want.size()); };

  // fetch up to the head, queued behind a stalled vector unit or run to the end
  bool ok = true;
  for (int step = 0; ok && step < 400; step++) {
    ok = run_cycle(true);
    bool fetched = (int)d->cmd_regs_tail == plan.head && tb.bursts.empty() && !tb.dma_busy;
    if (fetched && (plan.queued || tb.settled())) break;
  }
  tb.check_tail(plan.head, "before the size change");
  if (plan.queued && (!tb.dispatched.empty() || !d->cmd_regs_busy)) {
    printf("  [%s] %zu commands dispatched before the size change, busy %d\n", plan.name,
           tb.dispatched.size(), (int)d->cmd_regs_busy);
    tb.errors++;
  }

  // ENABLE off, then each RING_LOG2 write two cycles apart
  for (int i = 0; ok && i < 2; i++) ok = run_cycle(false);
  for (int w : plan.writes) {
    log2 = w;
    for (int i = 0; ok && i < 2; i++) ok = run_cycle(false);
  }
  tb.check_tail(tail, "after the RING_LOG2 writes");

  // the queued commands retire with ENABLE still clear
  d->vseq_cmd_ready = 1;
  for (int step = 0; ok && step < 400 && !tb.settled(); step++) ok = run_cycle(false);
  tb.check_tail(tail, "after the queued commands");

  // the next commands from the reduced tail
  d->regs_cmd_head = plan.next_head;
  for (int i = 0; ok && i < 2; i++) ok = run_cycle(false);
  for (int step = 0; ok && step < 600; step++) {
    ok = run_cycle(true);
    if ((int)d->cmd_regs_tail == plan.next_head && tb.settled()) break;
  }

  if (!tb.left_ring) tb.check_slots(want);
  tb.check_tail(plan.next_head, "at the end");
  return tb.finish();
}

// COMMITs at the ends of the data region, each once in a step and once right after it, where it
// is COMMIT_NOSTEP unless the table leaves the region. The list gives the expected outcome, so the
// judgement of the table range is checked as well as the design.
int run_commit_edges(VerilatedContext* ctx) {
  struct Edge {
    int64_t table, last;
    bool inside;
  };
  const Edge edges[] = {
      {0, 0, true},        {0, 255, true},      {5887, 255, true},  {5888, 255, true},
      {5889, 255, false},  {6016, 127, true},   {6017, 127, false}, {6143, 0, true},
      {6143, 1, false},    {6144, 0, false},    {7936, 255, false}, {8191, 0, false},
      {8191, 255, false},
  };
  const char* name = "commit_edges";
  int errors = 0, inside = 0, outside = 0;
  std::vector<Cmd> program;
  for (const Edge& e : edges) {
    Cmd step;
    step.set(0, 8, OP_STEP_BEGIN);
    Cmd commit = commit_cmd(e.table, e.last);
    Judge j = judge(commit);
    int want_open = e.inside ? C_NONE : C_SPAD_EXTENT;
    int want_closed = e.inside ? C_COMMIT_NOSTEP : C_SPAD_EXTENT;
    if (j.cause(true) != want_open || j.cause(false) != want_closed) {
      printf("  [%s] reference causes %02x and %02x for TABLE %lld ENTRIES %lld, expected %02x "
             "and %02x\n",
             name, j.cause(true), j.cause(false), (long long)e.table, (long long)e.last,
             want_open, want_closed);
      errors++;
    }
    program.push_back(step);
    program.push_back(commit);
    program.push_back(commit);
    (e.inside ? inside : outside)++;
  }

  Scenario s{name, 1, (int)program.size(), 6, GenConfig{0, 0, 768}};
  s.program = program;
  Bench bench(s, ctx);
  errors += bench.run();

  // every COMMIT left the record it should
  int extent = bench.cause_count(C_SPAD_EXTENT), nostep = bench.cause_count(C_COMMIT_NOSTEP);
  if (extent != 2 * outside || nostep != inside) {
    printf("  [%s] %d SPAD_EXTENT and %d COMMIT_NOSTEP records, expected %d and %d\n", name,
           extent, nostep, 2 * outside, inside);
    errors++;
  }
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);

  GenConfig clean{0, 25, 768};
  GenConfig faulty{18, 35, 768};
  GenConfig tight{8, 30, 96};
  GenConfig wide{0, 0, 4000};

  std::vector<Scenario> list;
  for (uint32_t seed = 1; seed <= 3; seed++) {
    list.push_back(Scenario{"basic", seed, 1500, 6, clean});
    list.push_back(Scenario{"tight", seed, 1500, 5, tight, 0, 0, 0, 0, 0, 40, 60});
    list.push_back(Scenario{"faults", seed, 2000, 6, faulty, 0, 6});
    list.push_back(Scenario{"fetch", seed, 1500, 4, faulty, 6, 2});
    list.push_back(Scenario{"axi", seed, 1500, 6, faulty, 0, 35, 0, 0, 0, 80, 8});
    list.push_back(Scenario{"axipairs", seed, 1500, 6, wide, 0, 50, 0, 0, 0, 90, 10});
    list.push_back(Scenario{"abort", seed, 1500, 6, faulty, 0, 2, 3});
    list.push_back(Scenario{"softreset", seed, 1500, 6, faulty, 2, 3, 1, 2});
    list.push_back(Scenario{"enable", seed, 1500, 7, faulty, 2, 3, 1, 0, 5});
  }

  int failed = 0;
  if (run_tail_rewrite(ctx.get(), false)) failed++;
  if (run_tail_rewrite(ctx.get(), true)) failed++;
  const int restarts = 6;
  for (int mode = 0; mode < restarts; mode++)
    if (run_fetch_restart(ctx.get(), (Restart)mode)) failed++;
  if (run_fetch_halt(ctx.get(), false)) failed++;
  if (run_fetch_halt(ctx.get(), true)) failed++;
  const int busy_plans = 6;
  for (int cycles = 1; cycles <= busy_plans; cycles++)
    if (run_busy(ctx.get(), B_PLAN, cycles)) failed++;
  if (run_busy(ctx.get(), B_DROP, 0)) failed++;
  if (run_busy(ctx.get(), B_QUEUE, 0)) failed++;
  const int busy_cases = busy_plans + 2;
  const int shrinks = 2;
  for (int mode = 0; mode < shrinks; mode++)
    if (run_ring_shrink(ctx.get(), mode == 1)) failed++;
  const int resizes = 3;
  for (int mode = 0; mode < resizes; mode++)
    if (run_ring_resize(ctx.get(), (Resize)mode)) failed++;
  if (run_commit_edges(ctx.get())) failed++;
  for (const Scenario& s : list) {
    Bench bench(s, ctx.get());
    if (bench.run()) failed++;
  }
  const size_t runs = list.size() + 5 + restarts + busy_cases + shrinks + resizes;
  if (failed) {
    printf("FAIL: %d of %zu runs failed\n", failed, runs);
    return 1;
  }
  printf("PASS: %zu runs\n", runs);
  return 0;
}
