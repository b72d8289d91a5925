// Random convolutions, each compared with the model and with the NumPy reference

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_npy.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0071000000ull;
constexpr uint64_t kInput = 0x0072000000ull;
constexpr uint64_t kKernelMem = kInput + 0x80000;
constexpr uint64_t kInputBytes = 0x100000;
constexpr uint64_t kOutput = 0x0074000000ull;
constexpr uint64_t kOutputStride = 0x40000;
constexpr uint32_t kDataWords = 6144;
constexpr const char* kScript = "dv/numpy/qn_ref.py";

// Products per case, which keeps a case under about 10,000 cycles at N = 4
constexpr uint64_t kMacBudget = 150000;

struct Shape {
  uint32_t op, cin, cout, h, w, k, pad, edge;
  bool fp32;
};

struct Geometry {
  uint32_t pt, pb, pl, pr, oh, ow, in_channels, out_channels;
  uint32_t a_words, b_words, c_words;
  uint64_t macs;
};

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

Geometry geometry(const Shape& s) {
  Geometry g;
  g.pt = s.edge & QN_EDGE_TOP ? s.pad : 0;
  g.pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
  g.pl = s.edge & QN_EDGE_LEFT ? s.pad : 0;
  g.pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
  bool fits = s.k <= s.h + g.pt + g.pb && s.k <= s.w + g.pl + g.pr;
  g.oh = fits ? s.h + g.pt + g.pb - s.k + 1 : 0;
  g.ow = fits ? s.w + g.pl + g.pr - s.k + 1 : 0;
  g.in_channels = s.op == QN_OP_CONV_BWD ? s.cout : s.cin;
  g.out_channels = s.op == QN_OP_CONV_BWD ? s.cin : s.cout;
  g.a_words = g.in_channels * s.h * ceil_div(s.w, 16);
  g.b_words = ceil_div(s.cout, 16) * s.cin * s.k * s.k;
  g.c_words = g.out_channels * g.oh * ceil_div(g.ow, s.fp32 ? 8 : 16);
  g.macs = uint64_t(g.out_channels) * g.oh * g.ow * g.in_channels * s.k * s.k;
  return g;
}

// A shape whose kernel does not fit has no output words, and qn_dma_block would take a remainder
// by zero for it (undefined, and a trap at -O1). legal() rejects such a shape in any case.
bool splits(uint32_t words) {
  return words > 0 && qn_dma_block(QN_OP_LOAD, 0, 0, 0, words).opcode() != QN_OP_NOP;
}

bool legal(const Shape& s) {
  Geometry g = geometry(s);
  return splits(g.a_words) && splits(g.b_words) && splits(g.c_words) && s.h >= 1 && s.h <= 64 && s.w >= 1 && s.w <= 64 && s.k >= 1 && s.k <= 16 &&
         s.pad < s.k && s.pad <= 7 && g.oh >= 1 && g.oh <= 64 && g.ow >= 1 && g.ow <= 64 &&
         g.a_words + g.b_words + g.c_words <= kDataWords && g.macs <= kMacBudget;
}

std::string describe(const Shape& s) {
  char text[160];
  snprintf(text, sizeof text, "%s CIN %u COUT %u H %u W %u K %u PAD %u EDGE 0x%x %s",
           s.op == QN_OP_CONV_FWD ? "CONV_FWD" : "CONV_BWD", s.cin, s.cout, s.h, s.w, s.k, s.pad,
           s.edge, s.fp32 ? "FP32" : "BF16");
  return text;
}

// A shape with the given kernel size. With full set, the kernel covers the padded map exactly.
Shape random_shape(Harness& tb, uint32_t op, uint32_t k, bool full) {
  for (;;) {
    Shape s;
    s.op = op;
    s.k = k;
    s.cin = 1 + tb.rng() % 20;
    s.cout = 1 + tb.rng() % 20;
    s.pad = tb.rng() % std::min(k, 8u);
    s.edge = tb.rng() % 16;
    s.fp32 = tb.rng() % 2;
    uint32_t pt = s.edge & QN_EDGE_TOP ? s.pad : 0, pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
    uint32_t pl = s.edge & QN_EDGE_LEFT ? s.pad : 0, pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
    if (full) {
      if (k <= pt + pb || k <= pl + pr) continue;
      s.h = k - pt - pb;
      s.w = k - pl - pr;
    } else {
      // wide maps are drawn often, tall ones less so to keep the products in budget
      s.w = tb.rng() % 3 ? 1 + tb.rng() % 64 : 1 + tb.rng() % 24;
      s.h = 1 + tb.rng() % (tb.rng() % 4 ? 16 : 64);
    }
    if (legal(s)) return s;
  }
}

// every K once per command, every third one with the kernel as large as its map
std::vector<Shape> case_list(Harness& tb, bool wide_backward) {
  std::vector<Shape> cases;
  for (uint32_t k = 1; k <= 16; k++) {
    if (!wide_backward) cases.push_back(random_shape(tb, QN_OP_CONV_FWD, k, k % 3 == 0));
    if (wide_backward == (k > 4)) cases.push_back(random_shape(tb, QN_OP_CONV_BWD, k, k % 3 == 0));
  }
  if (wide_backward) return cases;
  for (int i = 0; i < 8; i++) {
    uint32_t op = tb.rng() % 2 ? QN_OP_CONV_FWD : QN_OP_CONV_BWD;
    uint32_t k = 1 + tb.rng() % (op == QN_OP_CONV_FWD ? 16 : 4);
    cases.push_back(random_shape(tb, op, k, tb.rng() % 8 == 0));
  }
  return cases;
}

std::string file_text(const std::string& path) {
  std::ifstream file(path);
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

// Unpacks the operands and the result of one case from memory and runs the NumPy checker.
// Returns an empty string when every dot product is within its bound.
std::string numpy_check(Harness& tb, int index, const Shape& s, const Geometry& g, uint64_t out) {
  std::string dir = "build/tb/numpy_random_n" + std::to_string(QN_ARRAY_DIM) + "_" +
                    std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);

  std::vector<uint16_t> map(size_t(g.in_channels) * s.h * s.w);
  uint32_t row_words = ceil_div(s.w, 16);
  for (uint32_t c = 0; c < g.in_channels; c++)
    for (uint32_t y = 0; y < s.h; y++)
      for (uint32_t x = 0; x < s.w; x++)
        tb.mem->read(kInput + 32ull * ((c * s.h + y) * row_words + x / 16) + 2 * (x % 16),
                     &map[(c * s.h + y) * s.w + x], 2);

  std::vector<uint16_t> kernel(size_t(s.cout) * s.cin * s.k * s.k);
  for (uint32_t co = 0; co < s.cout; co++)
    for (uint32_t ci = 0; ci < s.cin; ci++)
      for (uint32_t tap = 0; tap < s.k * s.k; tap++) {
        uint32_t word = (co / 16 * s.cin + ci) * s.k * s.k + tap;
        tb.mem->read(kKernelMem + 32ull * word + 2 * (co % 16),
                     &kernel[(co * s.cin + ci) * s.k * s.k + tap], 2);
      }

  // FP32 results as raw FP32, BF16 results as raw BF16
  uint32_t lanes = s.fp32 ? 8 : 16, bytes = s.fp32 ? 4 : 2;
  std::vector<uint8_t> result(size_t(g.out_channels) * g.oh * g.ow * bytes);
  uint32_t out_row_words = ceil_div(g.ow, lanes);
  for (uint32_t c = 0; c < g.out_channels; c++)
    for (uint32_t y = 0; y < g.oh; y++)
      for (uint32_t x = 0; x < g.ow; x++)
        tb.mem->read(out + 32ull * ((c * g.oh + y) * out_row_words + x / lanes) +
                         bytes * (x % lanes),
                     &result[((c * g.oh + y) * g.ow + x) * bytes], bytes);

  std::string prefix = dir + "/case" + std::to_string(index);
  write_npy(prefix + "_a.npy", "<u2", {g.in_channels, s.h, s.w}, map.data(), map.size() * 2);
  write_npy(prefix + "_w.npy", "<u2", {s.cout, s.cin, s.k, s.k}, kernel.data(),
            kernel.size() * 2);
  write_npy(prefix + "_y.npy", s.fp32 ? "<u4" : "<u2", {g.out_channels, g.oh, g.ow},
            result.data(), result.size());
  std::string command = std::string("python3 ") + kScript +
                        (s.op == QN_OP_CONV_BWD ? " check conv_bwd " : " check conv_fwd ") +
                        prefix + "_a.npy " + prefix + "_w.npy " + prefix + "_y.npy --pad " +
                        std::to_string(g.pt) + " " + std::to_string(g.pb) + " " +
                        std::to_string(g.pl) + " " + std::to_string(g.pr) +
                        (s.fp32 ? "" : " --bf16-out") + " > " + prefix + ".log 2>&1";
  if (system(command.c_str()) == 0) return "";
  return command + "\n" + file_text(prefix + ".log");
}

void run_cases(Harness& tb, bool wide_backward) {
  tb.watchdog = 80000000;
  // A missing checker is a failure, never a skipped check.
  tb.check(access(kScript, R_OK) == 0, std::string("cannot read the NumPy checker ") + kScript);
  tb.setup_ring(kRing, 6);
  tb.enable();
  std::vector<uint32_t> data(kInputBytes / 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kInput, data.data(), data.size() * 4);

  std::vector<Shape> cases = case_list(tb, wide_backward);
  // +shape=OP,CIN,COUT,H,W,K,PAD,EDGE,FP32 reruns one case (OP 16 forward, 17 backward)
  std::string forced = Verilated::commandArgsPlusMatch("shape=");
  if (!forced.empty()) {
    Shape s;
    unsigned fp32 = 0;
    sscanf(forced.c_str(), "+shape=%u,%u,%u,%u,%u,%u,%u,%u,%u", &s.op, &s.cin, &s.cout, &s.h,
           &s.w, &s.k, &s.pad, &s.edge, &fp32);
    s.fp32 = fp32;
    cases.assign(1, s);
  }
  // +keep_going lists every failing case instead of stopping at the first
  bool keep_going = std::string(Verilated::commandArgsPlusMatch("keep_going")) == "+keep_going";

  // Every shard draws the whole list, so a case has the same shape and output address in any
  // shard.
  int failed = 0;
  size_t ran = 0;
  std::vector<Region> all_regions;
  for (size_t i = 0; i < cases.size(); i++) {
    if (!tb.in_shard(i)) continue;
    ran++;
    const Shape& s = cases[i];
    Geometry g = geometry(s);
    std::string name = "case " + std::to_string(i) + " (" + describe(s) + ")";
    uint32_t a = 0, b = g.a_words, c = g.a_words + g.b_words;
    uint64_t out = kOutput + uint64_t(i) * kOutputStride;

    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, a, kInput, g.a_words),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, b, kKernelMem, g.b_words),
        qn_conv(s.op, s.edge, s.pad, s.fp32, a, b, c, false, s.cin, s.cout, s.h, s.w, s.k),
        qn_dma_block(QN_OP_STORE, 0, c, out, g.c_words),
    };
    for (const auto& cmd : cmds) tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + name);
    tb.regions.clear();
    tb.store_region(out, uint64_t(g.c_words) * 32);
    all_regions.push_back(tb.regions.front());
    tb.push(cmds);
    tb.wait_idle_or_fail(4000000, name);
    tb.run_model();

    try {
      if (tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR) {
        uint32_t cause = tb.apb->read(QN_REG_ERR_CAUSE);
        tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ERROR);
        throw TestFailure("rejected with ERR_CAUSE " + std::to_string(cause));
      }
      tb.check_memory(false);
      tb.check_regs();
      std::string numpy = numpy_check(tb, int(i), s, g, out);
      tb.check(numpy.empty(), "NumPy disagrees: " + numpy);
    } catch (const TestFailure& failure) {
      std::string text = name + ": " + failure.what();
      if (!keep_going) throw TestFailure(text);
      tb.note("FAILED " + text);
      failed++;
    }
  }
  tb.note(std::to_string(ran) + " of " + std::to_string(cases.size()) + " cases");
  tb.check(failed == 0, std::to_string(failed) + " of " + std::to_string(ran) + " cases failed");
  tb.regions = all_regions;
  tb.check_memory();
  tb.check_axi_quiet();
}

}  // namespace

// CONV_FWD with K 1 to 16 and CONV_BWD with K 1 to 4, maps up to 64 columns
QN_TEST(conv_random) { run_cases(tb, false); }

// CONV_BWD with K 5 to 16, which CONV_FWD already accepts
QN_TEST(conv_random_bwd_wide) { run_cases(tb, true); }
