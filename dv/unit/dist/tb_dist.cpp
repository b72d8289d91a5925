// Unit testbench of qn_dist with scratchpad, array and writeback models
#include "Vqn_dist.h"
#include "verilated.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#ifndef TB_N
#define TB_N 16
#endif
static const int N = TB_N;
static const int WORDS = 8192;
static const int DATA_WORDS = 6144;
static const int RD_LAT = 4;
static const uint32_t FP32_QNAN = 0x7FC00000u;
static const uint16_t BF16_QNAN = 0x7FC0;

static std::mt19937 rng(12345);
static int urand(int lo, int hi) { return lo + (int)(rng() % (uint32_t)(hi - lo + 1)); }
static bool chance(double p) { return (rng() % 1000000) < p * 1000000.0; }

// numerics
static float f_of(uint32_t b) { float f; memcpy(&f, &b, 4); return f; }
static uint32_t b_of(float f) { uint32_t b; memcpy(&b, &f, 4); return b; }
static uint32_t canon(float f) { return std::isnan(f) ? FP32_QNAN : b_of(f); }
static float bf16_to_f(uint16_t h) { return f_of((uint32_t)h << 16); }
static uint16_t f_to_bf16(uint32_t b) {
  if ((b & 0x7F800000u) == 0x7F800000u && (b & 0x7FFFFFu)) return BF16_QNAN;
  uint32_t r = b + 0x7FFFu + ((b >> 16) & 1u);
  return (uint16_t)(r >> 16);
}
static uint32_t mul_bf16(uint16_t a, uint16_t b) { return canon(bf16_to_f(a) * bf16_to_f(b)); }
static uint32_t add_f32(uint32_t a, uint32_t b) { return canon(f_of(a) + f_of(b)); }

// scratchpad image, 16 lanes of 16 bits per word
struct Word { uint16_t lane[16]; };
static std::vector<Word> spad(WORDS);

static uint16_t rand_bf16(bool specials) {
  if (specials) {
    int s = urand(0, 19);
    if (s == 0) return 0x0000;
    if (s == 1) return 0x8000;
    if (s == 2) return 0x7F80;
    if (s == 3) return 0xFF80;
    if (s == 4) return 0x7FC1;
    if (s == 5) return (uint16_t)(urand(0, 1) << 15 | urand(1, 127));
    if (s == 6) return (uint16_t)(urand(0, 1) << 15 | (urand(240, 253) << 7) | urand(0, 127));
  } else if (urand(0, 15) == 0) {
    return urand(0, 1) ? 0x8000 : 0x0000;
  }
  int e = 127 + urand(-10, 10);
  return (uint16_t)((urand(0, 1) << 15) | (e << 7) | urand(0, 127));
}

// one convolution command
struct Conv {
  bool bwd = false, fp32 = false, outer = false, acc = false, wgrad = false;
  int fc = 0;  // 1 FC_FWD, 2 FC_BWD
  int img = 1, nin = 1, nout = 1, rs = 1, rx = 1, rc = 1;
  int cin = 1, cout = 1, h = 1, w = 1, k = 1, pad = 0, edge = 0;
  int a = 0, b = 0, c = 0, tag = 0;
  bool specials = false;
  // derived
  int pt, pb, pl, pr, oh, ow, rin, rout, cr, co, rerr, slots;
  std::vector<Word> expect;
  void derive() {
    pt = (edge & 1) ? pad : 0;
    pb = (edge & 2) ? pad : 0;
    pl = (edge & 4) ? pad : 0;
    pr = (edge & 8) ? pad : 0;
    oh = h + pt + pb - k + 1;
    ow = w + pl + pr - k + 1;
    rin = (w + 15) / 16;
    rout = fp32 ? (ow + 7) / 8 : (ow + 15) / 16;
    cr = bwd ? cout : cin;
    co = bwd ? cin : cout;
    rerr = (ow + 15) / 16;
    slots = cin * k * k;
    if (wgrad) fp32 = true;
    if (outer) {
      fp32 = true;
      rs = (nout + 15) / 16;
      rx = (nin + 15) / 16;
      rc = (nin + 7) / 8;
    }
    if (fc) {
      rx = (nin + 15) / 16;
      int span = fc == 1 ? nout : nin;
      rc = fp32 ? (span + 7) / 8 : (span + 15) / 16;
    }
  }
  int in_words() const { return fc ? nout * rx : outer ? img * rx : cr * h * rin; }
  int kern_words() const {
    if (wgrad) return cout * oh * rerr;
    return fc == 1 ? img * rx : fc == 2 ? img : outer ? img * rs : ((cout + 15) / 16) * cin * k * k;
  }
  int out_words() const {
    if (wgrad) return 2 * ((cout + 15) / 16) * slots;
    return fc ? img * rc : outer ? nout * rc : co * oh * rout;
  }
  // lanes of the A and B regions that hold values, the rest are pad lanes
  bool a_lane(int word, int lane) const {
    if (fc) return (word % rx) * 16 + lane < nin;
    return outer ? (word % rx) * 16 + lane < nin : (word % rin) * 16 + lane < w;
  }
  bool b_lane(int word, int lane) const {
    if (wgrad) return (word % rerr) * 16 + lane < ow;
    if (fc == 1) return (word % rx) * 16 + lane < nin;
    if (fc == 2) return lane < nout;
    return outer ? (word % rs) * 16 + lane < nout : true;
  }
  std::string name() const {
    char s[200];
    if (fc) {
      snprintf(s, sizeof s, "%s img=%d in=%d out=%d %s%s", fc == 1 ? "FC_FWD" : "FC_BWD", img, nin, nout,
               fp32 ? "fp32" : "bf16", acc ? " acc" : "");
      return s;
    }
    if (outer) {
      snprintf(s, sizeof s, "OUTER img=%d in=%d out=%d%s", img, nin, nout, acc ? " acc" : "");
      return s;
    }
    if (wgrad) {
      snprintf(s, sizeof s, "CONV_WGRAD cin=%d cout=%d h=%d w=%d k=%d p=%d edge=%x%s", cin, cout, h, w, k, pad, edge,
               acc ? " acc" : "");
      return s;
    }
    snprintf(s, sizeof s, "%s cin=%d cout=%d h=%d w=%d k=%d p=%d edge=%x %s", bwd ? "CONV_BWD" : "CONV_FWD",
             cin, cout, h, w, k, pad, edge, fp32 ? "fp32" : "bf16");
    return s;
  }
  void encode(uint32_t* words) const {
    unsigned __int128 v = 0;
    auto put = [&](int lsb, int width, uint64_t val) {
      v |= ((unsigned __int128)(val & ((1ull << width) - 1))) << lsb;
    };
    if (fc) {
      put(0, 8, fc == 1 ? 0x18 : 0x19);
      put(15, 1, fp32);
      put(55, 1, acc);
      put(16, 13, a);
      put(29, 13, b);
      put(42, 13, c);
      put(56, 4, img - 1);
      put(60, 10, nin - 1);
      put(70, 10, nout - 1);
      for (int i = 0; i < 4; i++) words[i] = (uint32_t)(v >> (32 * i));
      return;
    }
    if (outer) {
      put(0, 8, 0x1A);
      put(15, 1, 1);
      put(55, 1, acc);
      put(16, 13, b + 0);
      put(29, 13, a);
      put(42, 13, c);
      put(56, 4, img - 1);
      put(60, 10, nin - 1);
      put(70, 10, nout - 1);
      for (int i = 0; i < 4; i++) words[i] = (uint32_t)(v >> (32 * i));
      return;
    }
    put(0, 8, wgrad ? 0x12 : bwd ? 0x11 : 0x10);
    put(55, 1, wgrad && acc);
    put(8, 4, edge);
    put(12, 3, pad);
    put(15, 1, fp32);
    put(16, 13, a);
    put(29, 13, b);
    put(42, 13, c);
    put(56, 6, cin - 1);
    put(62, 6, cout - 1);
    put(68, 6, h - 1);
    put(74, 6, w - 1);
    put(80, 4, k - 1);
    for (int i = 0; i < 4; i++) words[i] = (uint32_t)(v >> (32 * i));
  }
  uint16_t kern(int o, int i, int y, int x) const {
    int addr = b + (((o / 16) * cin + i) * k + y) * k + x;
    return spad[addr].lane[o % 16];
  }
  uint16_t in(int ch, int y, int x) const { return spad[a + (ch * h + y) * rin + x / 16].lane[x % 16]; }
  // outer product, x is placed in the first region and s in the second
  void reference_outer() {
    expect.assign(out_words(), Word{});
    for (auto& wd : expect) memset(wd.lane, 0, sizeof wd.lane);
    for (int o = 0; o < nout; o++)
      for (int i = 0; i < nin; i++) {
        const Word& old = spad[c + o * rc + i / 8];
        uint32_t sum = (uint32_t)old.lane[2 * (i % 8)] | ((uint32_t)old.lane[2 * (i % 8) + 1] << 16);
        for (int n = 0; n < img; n++) {
          uint16_t sv = spad[b + n * rs + o / 16].lane[o % 16];
          uint16_t xv = spad[a + n * rx + i / 16].lane[i % 16];
          uint32_t t = mul_bf16(sv, xv);
          sum = (n || acc) ? add_f32(sum, t) : t;
        }
        uint32_t acc = sum;
        Word& wd = expect[o * rc + i / 8];
        wd.lane[2 * (i % 8)] = (uint16_t)acc;
        wd.lane[2 * (i % 8) + 1] = (uint16_t)(acc >> 16);
      }
  }
  // weight gradient: B is the error map and C the FP32 kernel gradient
  uint16_t err(int ch, int y, int x) const { return spad[b + (ch * oh + y) * rerr + x / 16].lane[x % 16]; }
  void reference_wgrad() {
    expect.assign(out_words(), Word{});
    for (auto& wd : expect) memset(wd.lane, 0, sizeof wd.lane);
    int pass = 4 * N;
    int last_first = (slots - 1) / pass * pass;
    bool split = slots - last_first <= N;
    for (int o = 0; o < cout; o++)
      for (int s = 0; s < slots; s++) {
        int ci = s / (k * k), ky = s / k % k, kx = s % k;
        int word = 2 * (((o / 16) * cin) * k * k + s) + (o % 16) / 8;
        int lane = o % 8;
        bool full[4] = {false, false, false, false};
        uint32_t sum[4] = {0, 0, 0, 0};
        if (acc) {
          const Word& old = spad[c + word];
          sum[0] = (uint32_t)old.lane[2 * lane] | ((uint32_t)old.lane[2 * lane + 1] << 16);
          full[0] = true;
        }
        bool phased = split && s >= last_first;
        for (int q = 0; q < oh * ow; q++) {
          int oy = q / ow, ox = q % ow;
          int iy = oy + ky - pt, ix = ox + kx - pl;
          if (iy < 0 || iy >= h || ix < 0 || ix >= w) continue;
          uint32_t t = mul_bf16(err(o, oy, ox), in(ci, iy, ix));
          int p = phased ? q % 4 : 0;
          sum[p] = full[p] ? add_f32(sum[p], t) : t;
          full[p] = true;
        }
        auto comb = [](bool fa, uint32_t a, bool fb, uint32_t b, bool& f) {
          f = fa || fb;
          if (fa && fb) return add_f32(a, b);
          return fa ? a : fb ? b : 0u;
        };
        bool f01, f23, fall;
        uint32_t s01 = comb(full[0], sum[0], full[1], sum[1], f01);
        uint32_t s23 = comb(full[2], sum[2], full[3], sum[3], f23);
        uint32_t total = comb(f01, s01, f23, s23, fall);
        if (!fall) total = 0;
        expect[word].lane[2 * lane] = (uint16_t)total;
        expect[word].lane[2 * lane + 1] = (uint16_t)(total >> 16);
      }
  }
  uint32_t old32(int n, int j) const {
    const Word& wd = spad[c + n * rc + j / 8];
    return (uint32_t)wd.lane[2 * (j % 8)] | ((uint32_t)wd.lane[2 * (j % 8) + 1] << 16);
  }
  void put_result(int n, int j, bool full, uint32_t v) {
    if (!full) v = 0;
    Word& wd = expect[n * rc + (fp32 ? j / 8 : j / 16)];
    if (fp32) {
      wd.lane[2 * (j % 8)] = (uint16_t)v;
      wd.lane[2 * (j % 8) + 1] = (uint16_t)(v >> 16);
    } else {
      wd.lane[j % 16] = f_to_bf16(v);
    }
  }
  // fully connected passes, from the interface formulas
  void reference_fc() {
    expect.assign(out_words(), Word{});
    for (auto& wd : expect) memset(wd.lane, 0, sizeof wd.lane);
    auto wgt = [&](int o, int i) { return spad[a + o * rx + i / 16].lane[i % 16]; };
    auto add = [](bool& full, uint32_t& acc, uint32_t t) {
      acc = full ? add_f32(acc, t) : t;
      full = true;
    };
    for (int n = 0; n < img; n++) {
      if (fc == 1) {
        for (int o = 0; o < nout; o++) {
          bool pf[4] = {false, false, false, false};
          uint32_t pv[4] = {0, 0, 0, 0};
          if (acc) {
            pf[0] = true;
            pv[0] = old32(n, o);
          }
          for (int i = 0; i < nin; i++)
            add(pf[i % 4], pv[i % 4], mul_bf16(wgt(o, i), spad[b + n * rx + i / 16].lane[i % 16]));
          bool lf = pf[0], hf = pf[2];
          uint32_t lv = pv[0], hv = pv[2];
          if (pf[1]) add(lf, lv, pv[1]);
          if (pf[3]) add(hf, hv, pv[3]);
          if (hf) add(lf, lv, hv);
          put_result(n, o, lf, lv);
        }
      } else {
        for (int i = 0; i < nin; i++) {
          bool tf[16];
          uint32_t tv[16];
          for (int o = 0; o < 16; o++) {
            tf[o] = o < nout;
            tv[o] = tf[o] ? mul_bf16(wgt(o, i), spad[b + n].lane[o]) : 0;
          }
          for (int width = 16; width > 1; width /= 2)
            for (int x = 0; x < width / 2; x++) {
              bool f = tf[2 * x];
              uint32_t v = tv[2 * x];
              if (tf[2 * x + 1]) add(f, v, tv[2 * x + 1]);
              tf[x] = f;
              tv[x] = v;
            }
          uint32_t v = tv[0];
          if (acc) v = add_f32(old32(n, i), v);
          put_result(n, i, tf[0] || acc, v);
        }
      }
    }
  }
  // direct evaluation of the interface formulas
  void reference() {
    if (fc) {
      reference_fc();
      return;
    }
    if (outer) {
      reference_outer();
      return;
    }
    if (wgrad) {
      reference_wgrad();
      return;
    }
    expect.assign(out_words(), Word{});
    for (auto& wd : expect) memset(wd.lane, 0, sizeof wd.lane);
    for (int o = 0; o < co; o++)
      for (int oy = 0; oy < oh; oy++)
        for (int ox = 0; ox < ow; ox++) {
          bool full = false;
          uint32_t acc = 0;
          for (int r = 0; r < cr; r++)
            for (int ky = 0; ky < k; ky++)
              for (int kx = 0; kx < k; kx++) {
                int iy = oy + ky - pt, ix = ox + kx - pl;
                if (iy < 0 || iy >= h || ix < 0 || ix >= w) continue;
                uint16_t wt = bwd ? kern(r, o, k - 1 - ky, k - 1 - kx) : kern(o, r, ky, kx);
                uint32_t t = mul_bf16(wt, in(r, iy, ix));
                acc = full ? add_f32(acc, t) : t;
                full = true;
              }
          if (!full) acc = 0;
          int word = (o * oh + oy) * rout;
          if (fp32) {
            Word& wd = expect[word + ox / 8];
            wd.lane[2 * (ox % 8)] = (uint16_t)acc;
            wd.lane[2 * (ox % 8) + 1] = (uint16_t)(acc >> 16);
          } else {
            expect[word + ox / 16].lane[ox % 16] = f_to_bf16(acc);
          }
        }
  }
};

// array model state
struct Acc { bool full; uint32_t v; };
struct Drain { int tag; bool last; std::vector<std::vector<Acc>> vec; };

struct Desc {
  int base, row_stride, phase_stride, fp32, words, rows, phases, cols, lane_tile, complete, combine, transpose,
      discard, grad, last, tag;
};

// 32-bit pieces of a port, which Verilator packs into a wide array or one integer by width
template <std::size_t W>
static uint32_t piece(const VlWide<W>& v, int i) {
  return v[i];
}
static uint32_t piece(uint64_t v, int i) { return (uint32_t)(v >> (32 * i)); }

struct Bench {
  Vqn_dist* top;
  uint64_t cycle = 0;
  int errors = 0;
  double p_grant = 0.7, p_desc = 0.5, p_wb = 0.7;
  int credit_delay_max = 8;

  Acc acc[4][N][N];
  Acc shadow[4][N][N];
  Acc chain_pre[4][N][N];
  // chain: after the four swaps it holds 4N results
  std::vector<std::vector<Acc>> chain;
  // whether a non-empty preload went into an accumulator, carried along with its result
  bool pre_any[4][N] = {};
  bool acc_pre[4][N] = {};
  bool shadow_pre[4][N] = {};
  std::deque<bool> chain_pre_any;
  bool chain_busy = false;
  int chain_shifts = 0;
  int credit_timer = -1;
  int swaps_seen = 0;
  int last_phase_mask = 0;
  uint64_t last_slot_cycle = 0;
  std::deque<std::vector<std::vector<Acc>>> results;
  std::deque<Desc> descs;
  int pre_stalls = 0;
  uint64_t macs_total = 0;
  uint64_t blocks = 0;
  std::vector<int> written;
  // words that wait for their remaining column tiles, by address
  struct Partial { Word word; int next_tile; };
  std::map<int, Partial> partial;
  // transposed blocks: the drained vectors of one block, and word pairs that wait for row tiles
  std::vector<std::vector<Acc>> block_vec[4];
  struct PairPartial { uint32_t lane[16]; int next_tile; };
  std::map<int, PairPartial> pair_partial;

  // mode B: stationary registers, final-row accumulators, word columns of the writeback
  uint16_t stat[N][N] = {};
  Acc b_acc[4][N];
  uint64_t last_b_slot = 0;
  bool b_seen = false;
  struct Column {
    int base, stride, feats, cols, groups, fp32, acc, last, tag;
    std::vector<std::vector<Acc>> vec;
    bool ready;
    int next;
    std::vector<uint32_t> val;
  };
  std::deque<Column> columns;
  std::deque<Word> acc_words;
  std::deque<uint64_t> tile_credits, word_credits;
  long b_vectors = 0;
  // combined rows of the block being drained, for transposed descriptors
  Acc tile[N][N];
  Acc row_phase[4][N];

  // scratchpad port model
  struct Pending { uint64_t due; int addr; };
  std::deque<Pending> rd_pipe[2];
  bool req_prev[2] = {false, false};
  uint32_t addr_prev[2] = {0, 0};

  // command stream
  std::vector<Conv>* cmds = nullptr;
  size_t next_cmd = 0;
  size_t desc_cmd = 0;
  int desc_count = 0;
  uint64_t first_accept = 0, busy_cycles = 0;

  // an outer product block covers N features of up to four column tiles of 16
  static int blocks_of(const Conv& c) {
    if (c.wgrad) {
      int passes = (c.slots + 4 * N - 1) / (4 * N), n = 0;
      for (int t = 0; t < (c.cout + 15) / 16; t++) {
        int rows = std::min(16, c.cout - 16 * t);
        n += passes * ((rows + N - 1) / N + (N == 4 && rows <= 8 ? 1 : 0));
      }
      return n;
    }
    if (c.fc == 1) return ((c.nout + N - 1) / N) * ((c.img + N - 1) / N);
    if (c.fc == 2) return 0;
    if (c.outer) return (c.nout + N - 1) / N * ((c.nin / 16 + 3) / 4 * (16 / N) + (c.nin % 16 + N - 1) / N);
    return ((c.co + N - 1) / N) * ((c.oh + 3) / 4) * ((c.ow + N - 1) / N);
  }

  explicit Bench(Vqn_dist* t) : top(t) {
    for (int p = 0; p < 4; p++)
      for (int r = 0; r < N; r++)
        for (int c = 0; c < N; c++) acc[p][r][c] = chain_pre[p][r][c] = {false, 0};
    for (int p = 0; p < 4; p++)
      for (int c = 0; c < N; c++) b_acc[p][c] = {false, 0};
    written.assign(WORDS, 0);
  }

  template <typename T>
  static uint16_t lane16(const T& w, int lane) {
    return (uint16_t)(piece(w, lane / 2) >> (16 * (lane % 2)));
  }

  void fail(const char* what) {
    if (errors < 20) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  void reset() {
    top->clk = 0;
    top->rst_n = 0;
    top->cmd_dist_valid = 0;
    top->spad_dist_rd_gnt = 0;
    top->spad_dist_rd_valid = 0;
    top->arr_dist_pre_ready = 0;
    top->arr_dist_chain_credit = 0;
    top->wb_dist_desc_ready = 0;
    top->wb_dist_b_credit = 0;
    top->wb_dist_b_word_credit = 0;
    top->eval();
    for (int i = 0; i < 3; i++) {
      top->clk = 1;
      top->eval();
      top->clk = 0;
      top->eval();
    }
    top->rst_n = 1;
    top->eval();
    cycle = 0;
  }

  // A vector covers N columns starting at lane lane_tile * N of its word. The word is written when
  // the descriptor marks it complete, lanes that no tile covered being +0.
  void put_word(int addr, int first_lane, int lanes, const uint32_t* val, bool fp32, const Desc& d) {
    auto it = partial.find(addr);
    if (d.lane_tile == 0) {
      if (it != partial.end()) fail("column tile 0 of a word that is still open");
      Partial p;
      memset(p.word.lane, 0, sizeof p.word.lane);
      p.next_tile = 0;
      it = partial.emplace(addr, p).first;
      it = partial.find(addr);
    } else if (it == partial.end() || it->second.next_tile != d.lane_tile) {
      fail("column tile out of order");
      return;
    }
    Word& wd = it->second.word;
    for (int l = 0; l < lanes; l++) {
      if (fp32) {
        wd.lane[2 * (first_lane + l)] = (uint16_t)val[l];
        wd.lane[2 * (first_lane + l) + 1] = (uint16_t)(val[l] >> 16);
      } else {
        wd.lane[first_lane + l] = f_to_bf16(val[l]);
      }
    }
    it->second.next_tile = d.lane_tile + 1;
    if (d.complete) {
      spad[addr] = wd;
      written[addr]++;
      partial.erase(it);
    }
  }

  // Transposed write: the word of column c and phase p holds row r of that column in FP32 lane
  // lane_tile * N + r, rows 8 to 15 going to the next word when words is 2. Rows past rows are +0,
  // and phases past phases are not written. Columns past cols are not written in the last phase,
  // the phases before it take all N columns. With combine the four phases of a row and column are
  // added as ((a0 + a1) + (a2 + a3)) and column c goes to base + c * row_stride.
  void write_block_transposed(const Desc& d) {
    if (d.discard) return;
    int span = d.words == 2 ? 16 : 8;
    if (!d.fp32 || d.words < 1 || (d.lane_tile + 1) * N > span) fail("transposed descriptor shape");
    auto put_pair = [&](int addr, int col, const uint32_t* rows_val) {
      auto it = pair_partial.find(addr);
      if (d.lane_tile == 0) {
        if (it != pair_partial.end()) fail("row tile 0 of a word pair that is still open");
        PairPartial pp;
        memset(pp.lane, 0, sizeof pp.lane);
        pp.next_tile = 0;
        it = pair_partial.emplace(addr, pp).first;
      } else if (it == pair_partial.end() || it->second.next_tile != d.lane_tile) {
        fail("row tile out of order");
        return;
      }
      for (int r = 0; r < N && d.lane_tile * N + r < 16; r++)
        it->second.lane[d.lane_tile * N + r] = r < d.rows ? rows_val[r] : 0;
      it->second.next_tile = d.lane_tile + 1;
      if (d.complete) {
        for (int wdi = 0; wdi < d.words; wdi++) {
          int a = (addr + wdi) & (WORDS - 1);
          Word wd;
          for (int l = 0; l < 8; l++) {
            wd.lane[2 * l] = (uint16_t)it->second.lane[8 * wdi + l];
            wd.lane[2 * l + 1] = (uint16_t)(it->second.lane[8 * wdi + l] >> 16);
          }
          spad[a] = wd;
          written[a]++;
        }
        pair_partial.erase(it);
      }
      (void)col;
    };
    uint32_t val[16];
    if (d.combine) {
      if (d.cols > N) fail("combine with more columns than the array");
      for (int c = 0; c < d.cols; c++) {
        for (int r = 0; r < N; r++) {
          auto comb = [](const Acc& a, const Acc& b) {
            if (a.full && b.full) return Acc{true, add_f32(a.v, b.v)};
            return a.full ? a : b;
          };
          Acc t = comb(comb(block_vec[0][r][c], block_vec[1][r][c]), comb(block_vec[2][r][c], block_vec[3][r][c]));
          val[r] = t.full ? t.v : 0;
        }
        put_pair((d.base + c * d.row_stride) & (WORDS - 1), c, val);
      }
      return;
    }
    for (int p = 0; p < d.phases; p++) {
      int cols = p == d.phases - 1 ? d.cols : N;
      for (int c = 0; c < cols; c++) {
        for (int r = 0; r < N; r++) val[r] = block_vec[p][r][c].full ? block_vec[p][r][c].v : 0;
        put_pair((d.base + c * d.row_stride + p * d.phase_stride) & (WORDS - 1), c, val);
      }
    }
  }

  static Acc join(const Acc& x, const Acc& y) {
    if (!x.full) return y;
    if (!y.full) return x;
    return {true, add_f32(x.v, y.v)};
  }

  // Combined and transposed results: the four phases of a row are added as ((a0 + a1) + (a2 + a3)),
  // and word c of the tile holds column c of every row, rows at or past d.rows being +0.
  void write_transposed(const Desc& d, int row, int phase, const std::vector<Acc>& v) {
    if (!d.combine || !d.transpose || d.phases != 4) {
      fail("fully connected descriptor without combine and transpose");
      return;
    }
    for (int c = 0; c < N; c++) row_phase[phase][c] = v[c];
    if (phase != 0) return;
    for (int c = 0; c < N; c++)
      tile[row][c] = join(join(row_phase[0][c], row_phase[1][c]), join(row_phase[2][c], row_phase[3][c]));
    if (row != 0) return;
    for (int c = 0; c < d.cols; c++) {
      uint32_t val[16] = {};
      for (int r = 0; r < N; r++) val[r] = (r < d.rows && tile[r][c].full) ? tile[r][c].v : 0;
      int addr = (d.base + c * d.row_stride) & (WORDS - 1);
      if (d.fp32 && N == 16) {
        for (int h = 0; h < d.words; h++) put_word((addr + h) & (WORDS - 1), 0, 8, val + 8 * h, true, d);
      } else {
        put_word(addr, d.lane_tile * N, N, val, d.fp32, d);
      }
    }
  }

  void write_result(const Desc& d, int row, int phase, const std::vector<Acc>& v) {
    if (d.transpose && d.grad) {
      if (block_vec[phase].size() != (size_t)N) block_vec[phase].assign(N, std::vector<Acc>());
      block_vec[phase][row] = v;
      if (row == 0 && phase == 0) {
        write_block_transposed(d);
        for (int p = 0; p < 4; p++) block_vec[p].clear();
      }
      return;
    }
    if (d.discard) return;
    if (d.combine || d.transpose) {
      write_transposed(d, row, phase, v);
      return;
    }
    if (row >= d.rows || phase >= d.phases) return;
    int addr = (d.base + row * d.row_stride + phase * d.phase_stride) & (WORDS - 1);
    uint32_t val[16];
    for (int col = 0; col < N; col++) val[col] = (col < d.cols && v[col].full) ? v[col].v : 0;
    if (d.fp32) {
      if (N == 16) {
        for (int wdi = 0; wdi < d.words; wdi++) put_word((addr + wdi) & (WORDS - 1), 0, 8, val + 8 * wdi, true, d);
      } else {
        if (d.words != 1) fail("FP32 descriptor with two words for a narrow array");
        put_word(addr, d.lane_tile * N, N, val, true, d);
      }
    } else {
      put_word(addr, d.lane_tile * N, N, val, false, d);
    }
  }

  // A word column collects every vector of its features (group-major when N < 16) and adds the
  // groups as ((T0 + T1) + (T2 + T3)). Its words then go out one per cycle, image by image, each
  // waiting for its partial-sum word when the column accumulates.
  void b_vector(const std::vector<Acc>& v) {
    Column* col = nullptr;
    for (auto& cl : columns)
      if (!cl.ready) {
        col = &cl;
        break;
      }
    if (!col) {
      fail("mode B vector without a word column header");
      return;
    }
    col->vec.push_back(v);
    int groups = N == 16 ? 1 : col->groups;
    if ((int)col->vec.size() < col->feats * groups) return;
    col->val.assign(col->cols * 16, 0);
    for (int c = 0; c < col->cols; c++)
      for (int j = 0; j < col->feats; j++) {
        Acc t[4] = {};
        for (int q = 0; q < groups; q++) t[q] = col->vec[q * col->feats + j][c];
        Acc u = join(join(t[0], t[1]), join(t[2], t[3]));
        col->val[c * 16 + j] = u.full ? u.v : 0;
      }
    col->ready = true;
  }

  void b_drain() {
    if (columns.empty() || !columns.front().ready) return;
    Column& col = columns.front();
    int words = col.fp32 ? (col.feats > 8 ? 2 : 1) : 1;
    int c = col.next / words, h = col.next % words;
    Word old{};
    if (col.acc) {
      if (acc_words.empty()) return;
      old = acc_words.front();
      acc_words.pop_front();
      word_credits.push_back(cycle + urand(1, credit_delay_max));
    }
    Word wd;
    memset(wd.lane, 0, sizeof wd.lane);
    for (int l = 0; l < (col.fp32 ? 8 : 16); l++) {
      int j = (col.fp32 ? 8 * h : 0) + l;
      if (j >= col.feats) continue;
      uint32_t x = col.val[c * 16 + j];
      if (col.acc) x = add_f32((uint32_t)old.lane[2 * l] | ((uint32_t)old.lane[2 * l + 1] << 16), x);
      if (col.fp32) {
        wd.lane[2 * l] = (uint16_t)x;
        wd.lane[2 * l + 1] = (uint16_t)(x >> 16);
      } else {
        wd.lane[l] = f_to_bf16(x);
      }
    }
    int addr = (col.base + c * col.stride + h) & (WORDS - 1);
    spad[addr] = wd;
    written[addr]++;
    if (++col.next == col.cols * words) {
      tile_credits.push_back(cycle + urand(1, credit_delay_max));
      columns.pop_front();
    }
  }

  // one clock cycle
  void step() {
    // scratchpad grants and returns
    uint32_t gnt = 0;
    for (int q = 0; q < 2; q++) {
      bool req = (top->dist_spad_rd_req >> q) & 1;
      uint32_t addr = (top->dist_spad_rd_addr >> (13 * q)) & 0x1FFF;
      if (req_prev[q] && (!req || addr != addr_prev[q])) fail("read request dropped or changed before grant");
      if (req && chance(p_grant)) {
        gnt |= 1u << q;
        if (addr >= (uint32_t)DATA_WORDS) fail("read outside the data region");
        rd_pipe[q].push_back({cycle + RD_LAT, (int)addr});
      }
      req_prev[q] = req && !((gnt >> q) & 1);
      addr_prev[q] = addr;
    }
    top->spad_dist_rd_gnt = gnt;
    uint32_t vld = 0;
    for (int q = 0; q < 2; q++) {
      if (!rd_pipe[q].empty() && rd_pipe[q].front().due == cycle) {
        vld |= 1u << q;
        const Word& wd = spad[rd_pipe[q].front().addr];
        for (int i = 0; i < 8; i++)
          top->spad_dist_rd_data[q * 8 + i] = (uint32_t)wd.lane[2 * i] | ((uint32_t)wd.lane[2 * i + 1] << 16);
        rd_pipe[q].pop_front();
      }
    }
    top->spad_dist_rd_valid = vld;

    // chain and writeback
    bool want_shift = !chain.empty() && !descs.empty() && chance(p_wb);
    top->arr_dist_pre_ready = want_shift;
    top->wb_dist_desc_ready = chance(p_desc);
    top->arr_dist_chain_credit = 0;
    if (credit_timer == 0) {
      top->arr_dist_chain_credit = 1;
      chain_busy = false;
    }
    if (credit_timer >= 0) credit_timer--;
    top->wb_dist_b_credit = !tile_credits.empty() && tile_credits.front() <= cycle;
    if (top->wb_dist_b_credit) tile_credits.pop_front();
    top->wb_dist_b_word_credit = !word_credits.empty() && word_credits.front() <= cycle;
    if (top->wb_dist_b_word_credit) word_credits.pop_front();
    bool offer = cmds && next_cmd < cmds->size();
    top->cmd_dist_valid = offer;
    if (offer) {
      uint32_t wds[4];
      (*cmds)[next_cmd].encode(wds);
      for (int i = 0; i < 4; i++) top->cmd_dist_cmd[i] = wds[i];
      top->cmd_dist_tag = (*cmds)[next_cmd].tag;
    }
    top->eval();
    if (offer && top->dist_cmd_ready) {
      if (next_cmd == 0) first_accept = cycle;
      next_cmd++;
    }
    if (top->dist_regs_busy) busy_cycles++;

    // preloads land where the result of the same shift leaves
    if (want_shift) {
      if (!top->dist_arr_pre_valid) {
        pre_stalls++;
      } else {
        int k = chain_shifts;
        int row = N - 1 - k / 4, phase = 3 - k % 4;
        for (int c = 0; c < N; c++)
          chain_pre[phase][row][c] = {(bool)((top->dist_arr_pre_full >> c) & 1), piece(top->dist_arr_pre_data, c)};
        pre_any[phase][row] = top->dist_arr_pre_full != 0;

        // A row or phase outside the block is not written, and its preload must be empty.
        const Desc& d = descs.front();
        if (!d.discard && (row >= d.rows || phase >= d.phases) && chain_pre_any.front())
          fail("preload for a row or phase outside the block");
        chain_pre_any.pop_front();

        write_result(d, row, phase, chain.front());
        chain.erase(chain.begin());
        chain_shifts++;
        if (chain.empty()) {
          if (chain_shifts != 4 * N) fail("chain length");
          descs.pop_front();
          credit_timer = urand(0, credit_delay_max);
        }
      }
    }

    // mode B channel
    if (chance(p_wb)) b_drain();
    if (top->dist_wb_b_valid) {
      if (top->dist_wb_b_head) {
        Column col{(int)top->dist_wb_b_base, (int)top->dist_wb_b_stride, (int)top->dist_wb_b_feats,
                   (int)top->dist_wb_b_cols, (int)top->dist_wb_b_groups + 1, (int)top->dist_wb_b_fp32,
                   (int)top->dist_wb_b_acc, (int)top->dist_wb_b_last, (int)top->dist_wb_b_tag, {}, false, 0, {}};
        if (columns.size() >= 2) fail("word column header without a credit");
        columns.push_back(col);
      } else {
        Word wd;
        for (int i = 0; i < 8; i++) {
          wd.lane[2 * i] = (uint16_t)top->dist_wb_b_data[i];
          wd.lane[2 * i + 1] = (uint16_t)(top->dist_wb_b_data[i] >> 16);
        }
        acc_words.push_back(wd);
        if (acc_words.size() > 16) fail("partial-sum word without a credit");
      }
    }

    // descriptors
    if (top->dist_wb_desc_valid && top->wb_dist_desc_ready) {
      Desc d{(int)top->dist_wb_desc_base,      (int)top->dist_wb_desc_row_stride, (int)top->dist_wb_desc_phase_stride,
             (int)top->dist_wb_desc_fp32,      (int)top->dist_wb_desc_words,      (int)top->dist_wb_desc_rows,
             (int)top->dist_wb_desc_phases,    (int)top->dist_wb_desc_cols,       (int)top->dist_wb_desc_lane_tile,
             (int)top->dist_wb_desc_complete,  (int)top->dist_wb_desc_combine,    (int)top->dist_wb_desc_transpose,
             (int)top->dist_wb_desc_discard,   (int)top->dist_wb_desc_grad,       (int)top->dist_wb_desc_last,
             (int)top->dist_wb_desc_tag};
      descs.push_back(d);
      while (cmds && desc_cmd < cmds->size() && (*cmds)[desc_cmd].fc == 2) desc_cmd++;
      if (!cmds || desc_cmd >= cmds->size()) {
        fail("descriptor without a command");
      } else if (d.discard) {
        if (d.tag != (*cmds)[desc_cmd].tag || d.last || !(*cmds)[desc_cmd].acc) fail("discard descriptor");
        if ((*cmds)[desc_cmd].wgrad && !d.transpose) fail("weight-gradient discard descriptor not transposed");
      } else {
        const Conv& c = (*cmds)[desc_cmd];
        desc_count++;
        bool last = desc_count == blocks_of(c);
        if (c.fc == 2) fail("descriptor for FC_BWD");
        if (d.tag != c.tag || d.last != (int)last || d.grad != (int)(c.bwd || c.outer || c.wgrad) ||
            d.fp32 != (int)c.fp32 || d.transpose != (int)(c.wgrad || c.fc == 1))
          fail("descriptor tag, last, grad, fp32 or transpose");
        if (last) {
          desc_cmd++;
          desc_count = 0;
        }
      }
    }

    // array slot
    int phase = (int)(cycle % 4);
    int rows_on = 0, cols_on = 0;
    bool mode_b = top->dist_arr_mode;
    if (mode_b && (top->dist_arr_valid || top->dist_arr_last)) {
      if (!b_seen) {
        // first mode B slot after mode A work: nothing of mode A may be left in the adders
        bool empty = !chain_busy && chain.empty() && swaps_seen == 0;
        for (int p = 0; p < 4 && empty; p++)
          for (int r = 0; r < N && empty; r++)
            for (int c = 0; c < N && empty; c++) empty = !acc[p][r][c].full;
        if (!empty) fail("mode B slot with mode A work in flight");
      }
      b_seen = true;
      last_b_slot = cycle;
      for (int r = 0; r < N; r++) rows_on += (top->dist_arr_row_act >> r) & 1;
      for (int c = 0; c < N; c++) cols_on += (top->dist_arr_col_act >> c) & 1;
      std::vector<Acc> out(N);
      for (int c = 0; c < N; c++) {
        std::vector<Acc> level(N);
        for (int r = 0; r < N; r++) {
          bool on = top->dist_arr_valid && ((top->dist_arr_row_act >> r) & 1) && ((top->dist_arr_col_act >> c) & 1);
          level[r] = on ? Acc{true, mul_bf16(lane16(top->dist_arr_row_data, r), stat[r][c])} : Acc{false, 0};
        }
        while (level.size() > 1) {
          std::vector<Acc> next;
          for (size_t i = 0; i < level.size(); i += 2) next.push_back(join(level[i], level[i + 1]));
          level = next;
        }
        b_acc[phase][c] = join(level[0], b_acc[phase][c]);
        out[c] = b_acc[phase][c].full ? b_acc[phase][c] : Acc{false, 0};
        if (top->dist_arr_last) b_acc[phase][c] = {false, 0};
      }
      if (top->dist_arr_last) {
        b_vectors++;
        b_vector(out);
      }
    } else if (!mode_b && (top->dist_arr_valid || top->dist_arr_last) && b_seen) {
      if (cycle - last_b_slot < (uint64_t)(4 * __builtin_ctz(N) + 1)) fail("mode A slot too soon after mode B");
      for (int p = 0; p < 4; p++)
        for (int c = 0; c < N; c++)
          if (b_acc[p][c].full) fail("mode B accumulation left open at the switch to mode A");
      b_seen = false;
    }
    if (top->dist_arr_stat_load) {
      if (top->dist_arr_valid) fail("stationary load in an operation slot");
      for (int c = 0; c < N; c++) stat[top->dist_arr_stat_row][c] = lane16(top->dist_arr_col_data, c);
    }
    if (mode_b) {
      // checked above
    } else if (top->dist_arr_valid) {
      const auto& rd = top->dist_arr_row_data;
      const auto& cd = top->dist_arr_col_data;
      for (int r = 0; r < N; r++) rows_on += (top->dist_arr_row_act >> r) & 1;
      for (int c = 0; c < N; c++) cols_on += (top->dist_arr_col_act >> c) & 1;
      for (int r = 0; r < N; r++) {
        if (!((top->dist_arr_row_act >> r) & 1)) continue;
        for (int c = 0; c < N; c++) {
          if (!((top->dist_arr_col_act >> c) & 1)) continue;
          uint32_t t = mul_bf16(lane16(rd, r), lane16(cd, c));
          Acc& a = acc[phase][r][c];
          a.v = a.full ? add_f32(a.v, t) : t;
          a.full = true;
        }
      }
      if (top->dist_arr_last) {
        if (swaps_seen == 0) {
          if (chain_busy) fail("block end without the chain credit");
          last_phase_mask = 0;
        } else if (last_slot_cycle + 1 != cycle) {
          fail("last slots not consecutive");
        }
        last_phase_mask |= 1 << phase;
        last_slot_cycle = cycle;
        swaps_seen++;
        for (int r = 0; r < N; r++) {
          for (int c = 0; c < N; c++) {
            shadow[phase][r][c] = acc[phase][r][c];
            acc[phase][r][c] = chain_pre[phase][r][c];
            chain_pre[phase][r][c] = {false, 0};
          }
          shadow_pre[phase][r] = acc_pre[phase][r];
          acc_pre[phase][r] = pre_any[phase][r];
          pre_any[phase][r] = false;
        }
        if (swaps_seen == 4) {
          if (last_phase_mask != 0xF) fail("last slots do not cover the four phases");
          swaps_seen = 0;
          chain.clear();
          chain_pre_any.clear();
          for (int k = 0; k < 4 * N; k++) {
            int row = N - 1 - k / 4, ph = 3 - k % 4;
            chain.push_back(std::vector<Acc>(shadow[ph][row], shadow[ph][row] + N));
            chain_pre_any.push_back(shadow_pre[ph][row]);
          }
          chain_busy = true;
          chain_shifts = 0;
          blocks++;
        }
      }
    } else if (top->dist_arr_last) {
      fail("last on an idle slot");
    }
    if ((!top->dist_arr_valid || mode_b) && swaps_seen > 0 && swaps_seen < 4) fail("idle slot inside the last group");
    if (top->dist_regs_macs != (uint32_t)(top->dist_arr_valid ? rows_on * cols_on : 0)) fail("dist_regs_macs");
    macs_total += top->dist_regs_macs;

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }
};

static long long term_count(const Conv& c) {
  if (c.outer || c.fc) return (long long)c.img * c.nin * c.nout;
  long long n = 0;
  for (int oy = 0; oy < c.oh; oy++)
    for (int ox = 0; ox < c.ow; ox++)
      for (int ky = 0; ky < c.k; ky++)
        for (int kx = 0; kx < c.k; kx++) {
          int iy = oy + ky - c.pt, ix = ox + kx - c.pl;
          if (iy >= 0 && iy < c.h && ix >= 0 && ix < c.w) n++;
        }
  return n * c.co * c.cr;
}

// place, fill, run and check a batch of commands issued back to back
// +keep_going runs every case after a failure, otherwise the first failing case ends the run
static bool keep_going = false;

static bool run_batch(Bench& tb, std::vector<Conv>& cmds, const char* label, double* util = nullptr) {
  int ptr = 0;
  for (size_t i = 0; i < cmds.size(); i++) {
    Conv& c = cmds[i];
    c.derive();
    c.tag = (int)(i % 8);
    c.a = ptr;
    ptr += c.in_words();
    c.b = ptr;
    ptr += c.kern_words();
    c.c = ptr;
    ptr += c.out_words();
  }
  if (ptr > DATA_WORDS) {
    printf("batch %s does not fit\n", label);
    tb.fail("test placement");
    return false;
  }
  for (auto& wd : spad)
    for (int l = 0; l < 16; l++) wd.lane[l] = (uint16_t)(0xDEAD + l);
  bool any_acc = false;
  for (auto& c : cmds) {
    if (c.acc) {
      any_acc = true;
      for (int i = 0; i < c.out_words(); i++)
        for (int l = 0; l < 8; l++) {
          uint16_t hi = rand_bf16(c.specials);
          uint16_t lo = ((hi & 0x7F80) == 0x7F80) ? 0 : (uint16_t)rng();
          spad[c.c + i].lane[2 * l] = lo;
          spad[c.c + i].lane[2 * l + 1] = hi;
        }
    }
    for (int i = 0; i < c.in_words(); i++)
      for (int l = 0; l < 16; l++) spad[c.a + i].lane[l] = c.a_lane(i, l) ? rand_bf16(c.specials) : 0;
    for (int i = 0; i < c.kern_words(); i++)
      for (int l = 0; l < 16; l++) spad[c.b + i].lane[l] = c.b_lane(i, l) ? rand_bf16(c.specials) : 0;
  }
  long long terms = 0;
  for (auto& c : cmds) {
    c.reference();
    terms += term_count(c);
  }

  int err0 = tb.errors;
  tb.written.assign(WORDS, 0);
  tb.cmds = &cmds;
  tb.next_cmd = 0;
  tb.desc_cmd = 0;
  tb.desc_count = 0;
  tb.macs_total = 0;
  tb.busy_cycles = 0;
  tb.pre_stalls = 0;
  // The watchdog counts cycles without a new MAC, so a slow shape under heavy stalls (CONV_BWD
  // with a large kernel) is not taken for a hang. MACs past the expected total are no progress, so
  // a fault that keeps issuing slots still ends the case.
  uint64_t start = tb.cycle, limit = 400000ull * (16 / N) * (16 / N);
  uint64_t last_progress = tb.cycle;
  long long seen_macs = 0;
  while (true) {
    tb.step();
    bool done = tb.next_cmd == cmds.size() && !tb.top->dist_regs_busy && tb.chain.empty() && !tb.chain_busy &&
                tb.descs.empty() && tb.swaps_seen == 0 && !tb.top->dist_wb_desc_valid && tb.columns.empty() &&
                tb.acc_words.empty();
    if (done) break;
    if ((long long)tb.macs_total != seen_macs && (long long)tb.macs_total <= terms) {
      seen_macs = (long long)tb.macs_total;
      last_progress = tb.cycle;
    }
    if (tb.cycle - last_progress > limit) {
      printf("  watchdog: accepted %zu/%zu busy %d chain %zu credit_busy %d descs %zu swaps %d desc_valid %d macs %llu\n",
             tb.next_cmd, cmds.size(), tb.top->dist_regs_busy, tb.chain.size(), tb.chain_busy, tb.descs.size(),
             tb.swaps_seen, tb.top->dist_wb_desc_valid, (unsigned long long)tb.macs_total);
      tb.fail("watchdog");
      break;
    }
  }
  tb.cmds = nullptr;
  while (tb.desc_cmd < cmds.size() && cmds[tb.desc_cmd].fc == 2) tb.desc_cmd++;
  if (tb.desc_cmd != cmds.size()) tb.fail("missing descriptors");
  if (!tb.partial.empty() || !tb.pair_partial.empty()) tb.fail("words left without their completing tile");
  tb.partial.clear();
  tb.pair_partial.clear();
  if ((long long)tb.macs_total != terms) {
    char m[120];
    snprintf(m, sizeof m, "dist_regs_macs total %llu, expected %lld", (unsigned long long)tb.macs_total, terms);
    tb.fail(m);
  }
  if (tb.pre_stalls && !any_acc) tb.fail("chain waited for a preload");

  // output words, each written once and bit-exact
  int bad = 0;
  for (auto& c : cmds) {
    for (int i = 0; i < c.out_words(); i++) {
      const Word& got = spad[c.c + i];
      const Word& exp = c.expect[i];
      if (tb.written[c.c + i] != 1 || memcmp(got.lane, exp.lane, sizeof got.lane)) {
        if (bad < 5) {
          printf("  mismatch %s word %d (written %d):\n   got", c.name().c_str(), i, tb.written[c.c + i]);
          for (int l = 0; l < 16; l++) printf(" %04x", got.lane[l]);
          printf("\n   exp");
          for (int l = 0; l < 16; l++) printf(" %04x", exp.lane[l]);
          printf("\n");
        }
        bad++;
      }
      tb.written[c.c + i] = 0;
    }
  }
  for (int i = 0; i < WORDS; i++)
    if (tb.written[i]) {
      bad++;
      if (bad < 5) printf("  stray write at word %d\n", i);
    }
  if (bad) tb.fail("output mismatch");
  double u = tb.busy_cycles ? (double)tb.macs_total / ((double)N * N * tb.busy_cycles) : 0.0;
  if (util) *util = u;
  printf("%-5s %-62s cycles %7llu busy %7llu util %5.1f%%\n", tb.errors == err0 ? "PASS" : "FAIL", label,
         (unsigned long long)(tb.cycle - start), (unsigned long long)tb.busy_cycles, 100.0 * u);
  if (tb.errors != err0 && !keep_going) {
    printf("FAIL errors=%d\n", tb.errors);
    exit(1);
  }
  return tb.errors == err0;
}

static Conv conv(bool bwd, int cin, int cout, int h, int w, int k, int pad, int edge, bool fp32) {
  Conv c;
  c.bwd = bwd;
  c.cin = cin;
  c.cout = cout;
  c.h = h;
  c.w = w;
  c.k = k;
  c.pad = pad;
  c.edge = edge;
  c.fp32 = fp32;
  return c;
}

static bool run_one(Bench& tb, const Conv& c, double* util = nullptr) {
  std::vector<Conv> v{c};
  return run_batch(tb, v, c.name().c_str(), util);
}

// Busy cycles of CONV_WGRAD at one sweep per pass and row tile for K up to 5, a position a quad and
// one fill quad per output row, with 16 cycles a block and 200 a command for the swap quads, the
// first reads and the last drain. Without stalls only.
static uint64_t wgrad_sweep_bound(Conv c) {
  c.derive();
  uint64_t passes = (c.slots + 4 * N - 1) / (4 * N), row_tiles = 0;
  for (int t = 0; t < (c.cout + 15) / 16; t++) row_tiles += (std::min(16, c.cout - 16 * t) + N - 1) / N;
  return passes * row_tiles * (4ull * c.oh * (c.ow + 1) + 16) + 200;
}

static void check_wgrad_sweep(Bench& tb, const Conv& c) {
  uint64_t bound = wgrad_sweep_bound(c);
  if (tb.busy_cycles > bound) {
    char m[160];
    snprintf(m, sizeof m, "%s took %llu busy cycles, more than one sweep a pass (%llu)", c.name().c_str(),
             (unsigned long long)tb.busy_cycles, (unsigned long long)bound);
    tb.fail(m);
  }
}

static Conv outer(int img, int nin, int nout) {
  Conv c;
  c.outer = true;
  c.img = img;
  c.nin = nin;
  c.nout = nout;
  return c;
}

static Conv wgrad(int cin, int cout, int h, int w, int k, int pad, int edge, bool acc) {
  Conv c = conv(false, cin, cout, h, w, k, pad, edge, true);
  c.wgrad = true;
  c.acc = acc;
  return c;
}

// Ragged last passes (more than N slots, not a multiple of N) must come out bit-exact in one sweep.
// The last two cases add ACC and random stalls, so they are checked for the results only.
static void run_ragged_wgrad(Bench& tb) {
  tb.p_grant = 1.0;
  tb.p_wb = 1.0;
  tb.p_desc = 1.0;
  tb.credit_delay_max = 8;
  for (auto c : {wgrad(3, 16, 16, 16, 3, 1, 0xF, false), wgrad(7, 16, 12, 12, 3, 1, 0xF, false),
                 wgrad(2, 16, 12, 20, 5, 2, 0xF, false), wgrad(15, 16, 8, 8, 1, 0, 0x0, false),
                 wgrad(24, 16, 10, 10, 3, 1, 0xF, false), wgrad(3, 32, 9, 14, 3, 1, 0x7, false)}) {
    run_one(tb, c);
    check_wgrad_sweep(tb, c);
  }
  tb.p_grant = 0.7;
  tb.p_wb = 0.7;
  tb.p_desc = 0.5;
  run_one(tb, wgrad(3, 16, 16, 16, 3, 1, 0xF, true));
  run_one(tb, wgrad(5, 7, 9, 11, 3, 1, 0xB, true));
}

static Conv fc(int kind, int img, int nin, int nout, bool fp32, bool acc) {
  Conv c;
  c.fc = kind;
  c.img = img;
  c.nin = nin;
  c.nout = nout;
  c.fp32 = fp32 || acc;
  c.acc = acc;
  return c;
}

static Conv random_wgrad() {
  while (true) {
    Conv c = wgrad(urand(1, 40), urand(1, 40), urand(1, 20), urand(1, 40), urand(1, 5), 0, urand(0, 15), urand(0, 1));
    c.pad = urand(0, c.k - 1);
    c.derive();
    if (c.oh < 1 || c.ow < 1) continue;
    if (c.in_words() + c.kern_words() + c.out_words() > 1500) continue;
    return c;
  }
}

static Conv random_fc() {
  while (true) {
    int kind = urand(1, 2);
    Conv c = fc(kind, urand(1, 16), urand(1, 100), kind == 2 ? urand(1, 16) : urand(1, 60), urand(0, 1), urand(0, 3) == 0);
    c.derive();
    if (c.in_words() + c.kern_words() + c.out_words() <= 1500) return c;
  }
}

static Conv random_conv(bool bwd) {
  if (urand(0, 3) == 0) return random_fc();
  if (urand(0, 5) == 0) {
    while (true) {
      Conv c = outer(urand(1, 16), urand(1, 90), urand(1, 40));
      c.acc = urand(0, 1);
      c.derive();
      if (c.in_words() + c.kern_words() + c.out_words() <= 1500) return c;
    }
  }
  while (true) {
    Conv c;
    c.bwd = bwd;
    c.k = urand(1, 6);
    c.pad = urand(0, c.k - 1);
    c.edge = urand(0, 15);
    c.cin = urand(1, 40);
    c.cout = urand(1, 40);
    c.h = urand(1, 24);
    c.w = urand(1, 50);
    c.fp32 = urand(0, 1);
    c.derive();
    if (c.oh < 1 || c.ow < 1 || c.oh > 64 || c.ow > 64) continue;
    if (c.in_words() + c.kern_words() + c.out_words() > 1500) continue;
    return c;
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  keep_going = std::string(Verilated::commandArgsPlusMatch("keep_going")) == "+keep_going";
  Vqn_dist* top = new Vqn_dist;
  Bench tb(top);
  tb.reset();
  bool only_util = argc > 1 && std::string(argv[argc - 1]) == "util";
  for (int i = 1; i < argc; i++) {
    unsigned seed;
    double grant, desc, wb;
    int delay;
    if (sscanf(argv[i], "seed=%u", &seed) == 1) rng.seed(seed);
    if (sscanf(argv[i], "stall=%lf,%lf,%lf,%d", &grant, &desc, &wb, &delay) == 4) {
      tb.p_grant = grant;
      tb.p_desc = desc;
      tb.p_wb = wb;
      tb.credit_delay_max = delay;
    }
  }
  for (int i = 1; i < argc; i++) {
    int f[6];
    if (sscanf(argv[i], "fc=%d,%d,%d,%d,%d,%d", &f[0], &f[1], &f[2], &f[3], &f[4], &f[5]) == 6) {
      run_one(tb, fc(f[0], f[1], f[2], f[3], f[4], f[5]));
      printf("%s errors=%d\n", tb.errors ? "FAIL" : "PASS", tb.errors);
      return tb.errors ? 1 : 0;
    }
  }
  for (int i = 1; i < argc; i++) {
    int v[9];
    if (sscanf(argv[i], "cfg=%d,%d,%d,%d,%d,%d,%d,%x,%d", &v[0], &v[1], &v[2], &v[3], &v[4], &v[5], &v[6], &v[7],
               &v[8]) == 9) {
      run_one(tb, conv(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8]));
      printf("%s errors=%d\n", tb.errors ? "FAIL" : "PASS", tb.errors);
      return tb.errors ? 1 : 0;
    }
    if (sscanf(argv[i], "wcfg=%d,%d,%d,%d,%d,%d,%x,%d", &v[0], &v[1], &v[2], &v[3], &v[4], &v[5], &v[6], &v[7]) == 8) {
      run_one(tb, wgrad(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]));
      printf("%s errors=%d\n", tb.errors ? "FAIL" : "PASS", tb.errors);
      return tb.errors ? 1 : 0;
    }
    if (sscanf(argv[i], "ocfg=%d,%d,%d,%d", &v[0], &v[1], &v[2], &v[3]) == 4) {
      Conv c = outer(v[0], v[1], v[2]);
      c.acc = v[3];
      run_one(tb, c);
      printf("%s errors=%d\n", tb.errors ? "FAIL" : "PASS", tb.errors);
      return tb.errors ? 1 : 0;
    }
  }
  bool only_wgrad = argc > 1 && std::string(argv[argc - 1]) == "wgrad";

  // weight gradient
  double util_wgrad = 0, util_wgrad_acc = 0;
  tb.p_grant = 1.0;
  tb.p_wb = 1.0;
  tb.p_desc = 1.0;
  run_one(tb, wgrad(16, 16, 32, 32, 3, 1, 0xF, false), &util_wgrad);
  tb.p_grant = 0.8;
  tb.p_wb = 0.7;
  tb.p_desc = 0.5;
  run_one(tb, wgrad(16, 16, 32, 32, 3, 1, 0xF, true), &util_wgrad_acc);
  if (!only_util) {
    run_one(tb, wgrad(1, 1, 1, 1, 1, 0, 0x0, false));
    run_one(tb, wgrad(1, 1, 4, 4, 1, 0, 0x0, true));
    run_one(tb, wgrad(3, 5, 6, 7, 1, 0, 0x0, false));
    run_one(tb, wgrad(2, 3, 6, 9, 2, 1, 0x5, false));
    run_one(tb, wgrad(4, 16, 8, 8, 3, 1, 0xF, false));
    run_one(tb, wgrad(4, 16, 8, 8, 3, 1, 0xF, true));
    run_one(tb, wgrad(5, 20, 9, 11, 4, 2, 0xA, false));
    run_one(tb, wgrad(2, 7, 10, 10, 5, 2, 0xF, true));
    run_one(tb, wgrad(3, 4, 9, 12, 7, 3, 0x3, false));
    run_one(tb, wgrad(2, 3, 5, 5, 5, 0, 0x0, false));
    run_one(tb, wgrad(3, 17, 6, 6, 6, 0, 0x0, true));
    run_one(tb, wgrad(1, 2, 16, 16, 16, 0, 0x0, false));
    run_one(tb, wgrad(16, 32, 6, 20, 3, 1, 0xF, false));
    run_one(tb, wgrad(17, 33, 5, 18, 3, 1, 0xC, true));
    run_one(tb, wgrad(32, 16, 4, 4, 1, 0, 0x0, false));
    run_one(tb, wgrad(7, 40, 5, 35, 2, 1, 0x9, false));
    run_one(tb, wgrad(9, 9, 3, 64, 3, 1, 0xF, true));
    {
      Conv c = wgrad(6, 9, 9, 19, 3, 1, 0xF, false);
      c.specials = true;
      run_one(tb, c);
    }
    tb.p_grant = 0.25;
    tb.p_wb = 0.3;
    tb.p_desc = 0.2;
    tb.credit_delay_max = 40;
    run_one(tb, wgrad(5, 18, 7, 13, 3, 1, 0x6, true));
    run_one(tb, wgrad(20, 3, 5, 9, 2, 0, 0x0, false));
    tb.p_grant = 0.7;
    tb.p_wb = 0.7;
    tb.p_desc = 0.5;
    tb.credit_delay_max = 8;
    for (int bi = 0; bi < 12; bi++) {
      std::vector<Conv> v{random_wgrad(), random_conv(urand(0, 1)), random_wgrad()};
      char label[64];
      snprintf(label, sizeof label, "random weight-gradient batch %d", bi);
      if (!run_batch(tb, v, label)) {
        for (auto& c : v) printf("    %s\n", c.name().c_str());
      }
    }
  }
  if (only_wgrad) {
    run_ragged_wgrad(tb);
    printf("utilization 16->16 3x3 32x32 CONV_WGRAD: %.1f%% without stalls, %.1f%% with ACC and random stalls\n",
           100.0 * util_wgrad, 100.0 * util_wgrad_acc);
    printf("%s errors=%d cycles=%llu\n", tb.errors ? "FAIL" : "PASS", tb.errors, (unsigned long long)tb.cycle);
    top->final();
    delete top;
    return tb.errors ? 1 : 0;
  }

  // utilization of the 16->16 3x3 32x32 forward layer
  double util_full = 0, util_stall = 0;
  tb.p_grant = 1.0;
  tb.p_wb = 1.0;
  tb.p_desc = 1.0;
  run_one(tb, conv(false, 16, 16, 32, 32, 3, 1, 0xF, false), &util_full);
  tb.p_grant = 0.8;
  tb.p_wb = 0.7;
  tb.p_desc = 0.5;
  run_one(tb, conv(false, 16, 16, 32, 32, 3, 1, 0xF, false), &util_stall);
  double util_bwd = 0, util_bwd32 = 0;
  run_one(tb, conv(true, 16, 16, 32, 32, 3, 1, 0xF, false), &util_bwd);
  run_one(tb, conv(true, 16, 32, 32, 32, 3, 1, 0xF, false), &util_bwd32);
  // a 32x32 map in four bands of 8 output rows, issued back to back
  double util_bands = 0, util_bands_bwd = 0;
  {
    std::vector<Conv> bands{conv(false, 16, 16, 9, 32, 3, 1, 0xD, false), conv(false, 16, 16, 10, 32, 3, 1, 0xC, false),
                            conv(false, 16, 16, 10, 32, 3, 1, 0xC, false), conv(false, 16, 16, 9, 32, 3, 1, 0xE, false)};
    run_batch(tb, bands, "CONV_FWD 16->16 3x3 32x32 in four bands", &util_bands);
    for (auto& c : bands) c.bwd = true;
    run_batch(tb, bands, "CONV_BWD 16->16 3x3 32x32 in four bands", &util_bands_bwd);
  }
  if (!only_util) {
    // directed forward cases
    run_one(tb, conv(false, 3, 20, 17, 17, 3, 1, 0xF, true));
    run_one(tb, conv(false, 5, 7, 12, 40, 5, 2, 0x5, false));
    run_one(tb, conv(false, 4, 18, 10, 20, 3, 1, 0xC, false));
    run_one(tb, conv(false, 4, 18, 9, 20, 3, 1, 0xD, true));
    run_one(tb, conv(false, 4, 18, 9, 20, 3, 1, 0xE, false));
    run_one(tb, conv(false, 2, 33, 5, 5, 5, 0, 0x0, false));
    run_one(tb, conv(false, 20, 16, 8, 8, 1, 0, 0x0, false));
    run_one(tb, conv(false, 2, 4, 6, 64, 2, 1, 0xA, true));
    run_one(tb, conv(false, 3, 5, 7, 7, 7, 3, 0xF, false));
    run_one(tb, conv(false, 1, 1, 1, 1, 1, 0, 0x0, false));
    run_one(tb, conv(false, 2, 3, 16, 16, 16, 7, 0x5, true));
    run_one(tb, conv(false, 1, 16, 16, 64, 1, 0, 0x0, false));
    run_one(tb, conv(false, 2, 40, 20, 48, 2, 1, 0x3, true));
    {
      Conv c = conv(false, 6, 9, 9, 19, 3, 1, 0xF, false);
      c.specials = true;
      run_one(tb, c);
      c.fp32 = true;
      run_one(tb, c);
    }

    // directed backward cases
    run_one(tb, conv(true, 20, 40, 9, 9, 3, 2, 0xF, true));
    run_one(tb, conv(true, 5, 50, 7, 18, 2, 1, 0x9, false));
    run_one(tb, conv(true, 17, 8, 6, 6, 4, 3, 0xF, false));
    run_one(tb, conv(true, 3, 64, 3, 33, 1, 0, 0x0, false));
    run_one(tb, conv(true, 33, 3, 4, 4, 4, 0, 0x0, true));
    {
      Conv c = conv(true, 7, 5, 8, 21, 3, 1, 0xF, true);
      c.specials = true;
      run_one(tb, c);
    }

    // backward data with kernels past 4, down to one output channel per transposer unit
    run_one(tb, conv(true, 6, 20, 9, 12, 5, 2, 0xF, true));
    run_one(tb, conv(true, 3, 40, 10, 10, 7, 3, 0xF, false));
    run_one(tb, conv(true, 5, 3, 11, 11, 9, 4, 0x5, true));
    run_one(tb, conv(true, 5, 18, 16, 16, 16, 0, 0x0, true));
    run_one(tb, conv(true, 2, 5, 12, 12, 12, 6, 0xF, false));
    {
      Conv c = conv(true, 4, 6, 7, 9, 7, 6, 0xF, true);
      c.specials = true;
      run_one(tb, c);
    }

    // outer products
    run_one(tb, outer(16, 64, 16));
    run_one(tb, outer(1, 1, 1));
    run_one(tb, outer(5, 40, 20));
    run_one(tb, outer(16, 100, 33));
    run_one(tb, outer(3, 16, 17));
    run_one(tb, outer(7, 9, 50));
    {
      Conv c = outer(9, 23, 19);
      c.specials = true;
      run_one(tb, c);
      c.acc = true;
      run_one(tb, c);
    }
    for (auto c : {outer(16, 64, 16), outer(1, 1, 1), outer(5, 40, 20), outer(16, 100, 33), outer(3, 7, 40),
                   outer(2, 13, 6), outer(4, 22, 9)}) {
      c.acc = true;
      run_one(tb, c);
    }
    run_one(tb, outer(2, 13, 6));
    run_one(tb, outer(6, 150, 130));

    // fully connected passes
    run_one(tb, fc(1, 16, 64, 16, false, false));
    run_one(tb, fc(1, 1, 1, 1, false, false));
    run_one(tb, fc(1, 5, 37, 20, false, false));
    run_one(tb, fc(1, 16, 100, 33, true, false));
    run_one(tb, fc(1, 7, 16, 9, true, false));
    run_one(tb, fc(1, 3, 5, 40, false, true));
    run_one(tb, fc(1, 16, 70, 17, true, true));
    run_one(tb, fc(2, 16, 64, 16, false, false));
    run_one(tb, fc(2, 1, 1, 1, false, false));
    run_one(tb, fc(2, 9, 40, 7, true, false));
    run_one(tb, fc(2, 16, 100, 16, true, true));
    run_one(tb, fc(2, 4, 9, 3, false, false));
    run_one(tb, fc(2, 13, 23, 12, true, true));
    {
      Conv c = fc(1, 9, 23, 19, false, false);
      c.specials = true;
      run_one(tb, c);
      c.fc = 2;
      c.nout = 14;
      run_one(tb, c);
      c.acc = c.fp32 = true;
      run_one(tb, c);
    }
    {
      // mode switches back to back: convolution, FC_BWD, FC_FWD, FC_BWD, FC_BWD, convolution
      std::vector<Conv> v{conv(false, 3, 5, 6, 9, 3, 1, 0xF, false), fc(2, 16, 40, 16, false, false),
                          fc(1, 16, 40, 16, false, false), fc(2, 5, 30, 9, true, true), fc(2, 5, 3, 2, false, false),
                          conv(true, 4, 6, 5, 7, 3, 1, 0xF, true)};
      run_batch(tb, v, "mode switches CONV_FWD FC_BWD FC_FWD FC_BWD FC_BWD CONV_BWD");
    }

    // slow scratchpad and writeback
    tb.p_grant = 0.25;
    tb.p_wb = 0.3;
    tb.p_desc = 0.2;
    tb.credit_delay_max = 40;
    run_one(tb, conv(false, 5, 17, 11, 35, 3, 1, 0x6, false));
    run_one(tb, conv(true, 18, 20, 7, 19, 3, 1, 0xF, true));
    run_one(tb, conv(false, 1, 16, 8, 64, 1, 0, 0x0, true));
    run_one(tb, outer(11, 70, 21));
    run_one(tb, conv(true, 9, 20, 8, 8, 6, 2, 0xF, false));
    run_one(tb, fc(1, 11, 70, 21, true, true));
    run_one(tb, fc(2, 11, 70, 15, true, true));
    run_one(tb, fc(2, 16, 33, 16, false, false));
    tb.p_grant = 0.7;
    tb.p_wb = 0.7;
    tb.p_desc = 0.5;
    tb.credit_delay_max = 8;

    // random batches, back to back
    for (int bi = 0; bi < 40; bi++) {
      std::vector<Conv> v;
      for (int i = 0; i < 3; i++) v.push_back(random_conv(urand(0, 1)));
      char label[64];
      auto kind = [](const Conv& c) { return c.fc == 1 ? "fc_fwd" : c.fc == 2 ? "fc_bwd" : c.outer ? "outer" : c.bwd ? "bwd" : "fwd"; };
      snprintf(label, sizeof label, "random batch %d (%s, %s, %s)", bi, kind(v[0]), kind(v[1]), kind(v[2]));
      if (!run_batch(tb, v, label)) {
        for (auto& c : v) printf("    %s\n", c.name().c_str());
      }
    }
  }

  // CONV_BWD against CONV_FWD of the same 16->16 32x32 layer by kernel size, without stalls. At
  // N = 4 these layers take 16 times as many cycles, so they run at N = 16 only.
  const int rate_kernels[3] = {3, 5, 7};
  double rate_fwd[3] = {0, 0, 0}, rate_bwd[3] = {0, 0, 0};
  if (N == 16) {
    tb.p_grant = 1.0;
    tb.p_wb = 1.0;
    tb.p_desc = 1.0;
    tb.credit_delay_max = 8;
    for (int i = 0; i < 3; i++) {
      int k = rate_kernels[i];
      run_one(tb, conv(false, 16, 16, 32, 32, k, (k - 1) / 2, 0xF, false), &rate_fwd[i]);
      run_one(tb, conv(true, 16, 16, 32, 32, k, (k - 1) / 2, 0xF, false), &rate_bwd[i]);
    }
  }

  // CONV_WGRAD rate of 16 output channels on 32x32 maps by input channels and kernel size, without
  // stalls. The customer gives no target for these shapes, so we print the rates and hold each
  // shape to one sweep a pass.
  const int wgrad_channels[5] = {1, 2, 3, 8, 24};
  const int wgrad_kernels[2] = {3, 5};
  double rate_wgrad[5][2] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}};
  if (N == 16) {
    tb.p_grant = 1.0;
    tb.p_wb = 1.0;
    tb.p_desc = 1.0;
    tb.credit_delay_max = 8;
    for (int i = 0; i < 5; i++)
      for (int j = 0; j < 2; j++) {
        int k = wgrad_kernels[j];
        if (k == 5 && wgrad_channels[i] < 3) continue;
        Conv c = wgrad(wgrad_channels[i], 16, 32, 32, k, (k - 1) / 2, 0xF, false);
        run_one(tb, c, &rate_wgrad[i][j]);
        check_wgrad_sweep(tb, c);
      }
  }
  run_ragged_wgrad(tb);

  printf("utilization 16->16 3x3 32x32 CONV_WGRAD: %.1f%% without stalls, %.1f%% with ACC and random stalls\n",
         100.0 * util_wgrad, 100.0 * util_wgrad_acc);
  for (int i = 0; i < 5 && N == 16; i++) {
    if (wgrad_channels[i] < 3)
      printf("utilization CONV_WGRAD %d->16 32x32 without stalls: %.1f%% at 3x3\n", wgrad_channels[i],
             100.0 * rate_wgrad[i][0]);
    else
      printf("utilization CONV_WGRAD %d->16 32x32 without stalls: %.1f%% at 3x3, %.1f%% at 5x5\n", wgrad_channels[i],
             100.0 * rate_wgrad[i][0], 100.0 * rate_wgrad[i][1]);
  }
  printf("utilization 16->16 3x3 32x32 CONV_FWD: %.1f%% without stalls, %.1f%% with random stalls\n",
         100.0 * util_full, 100.0 * util_stall);
  printf("utilization 3x3 32x32 CONV_BWD with random stalls: %.1f%% (CIN 16, COUT 16), %.1f%% (CIN 16, COUT 32)\n",
         100.0 * util_bwd, 100.0 * util_bwd32);
  printf("utilization 16->16 3x3 32x32 in four row bands with random stalls: CONV_FWD %.1f%%, CONV_BWD %.1f%%\n",
         100.0 * util_bands, 100.0 * util_bands_bwd);
  for (int i = 0; i < 3 && N == 16; i++) {
    double ratio = rate_bwd[i] / rate_fwd[i];
    printf("utilization 16->16 %dx%d 32x32 without stalls: CONV_FWD %.1f%%, CONV_BWD %.1f%% (%.0f%% of CONV_FWD)\n",
           rate_kernels[i], rate_kernels[i], 100.0 * rate_fwd[i], 100.0 * rate_bwd[i], 100.0 * ratio);
    // The 3x3 rate is held to its old level, larger kernels to 80% of the forward rate.
    double minimum = rate_kernels[i] == 3 ? 0.95 : 0.80;
    if (ratio < minimum) {
      char m[120];
      snprintf(m, sizeof m, "CONV_BWD %dx%d rate %.3f of CONV_FWD, below %.2f", rate_kernels[i], rate_kernels[i], ratio,
               minimum);
      tb.fail(m);
    }
  }
  printf("%s errors=%d cycles=%llu\n", tb.errors ? "FAIL" : "PASS", tb.errors, (unsigned long long)tb.cycle);
  top->final();
  delete top;
  return tb.errors ? 1 : 0;
}
