// Convolution weight gradient against the model and the float64 reference

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_npy.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0081000000ull;
constexpr uint64_t kInput = 0x0082000000ull;
constexpr uint64_t kError = 0x0083000000ull;
constexpr uint64_t kInit = 0x0084000000ull;
constexpr uint64_t kOutput = 0x0085000000ull;
constexpr uint32_t kSpadA = 0;
constexpr uint32_t kSpadB = 1536;
constexpr uint32_t kSpadC = 3072;

struct WgradCase {
  uint32_t cin, cout, h, w, k, pad, edge;
  bool acc;
  uint32_t pt, pb, pl, pr, oh, ow;

  void derive() {
    pt = edge & QN_EDGE_TOP ? pad : 0;
    pb = edge & QN_EDGE_BOTTOM ? pad : 0;
    pl = edge & QN_EDGE_LEFT ? pad : 0;
    pr = edge & QN_EDGE_RIGHT ? pad : 0;
    oh = h + pt + pb - k + 1;
    ow = w + pl + pr - k + 1;
  }
  uint32_t a_words() const { return cin * h * ((w + 15) / 16); }
  uint32_t b_words() const { return cout * oh * ((ow + 15) / 16); }
  uint32_t c_words() const { return 2 * ((cout + 15) / 16) * cin * k * k; }
  std::string describe() const {
    char text[160];
    snprintf(text, sizeof text, "CONV_WGRAD CIN %u COUT %u H %u W %u K %u PAD %u EDGE 0x%x%s", cin,
             cout, h, w, k, pad, edge, acc ? " ACC" : "");
    return text;
  }
};

WgradCase make_case(uint32_t cin, uint32_t cout, uint32_t h, uint32_t w, uint32_t k, uint32_t pad,
                    uint32_t edge, bool acc) {
  WgradCase c{cin, cout, h, w, k, pad, edge, acc, 0, 0, 0, 0, 0, 0};
  c.derive();
  return c;
}

WgradCase random_case(Harness& tb) {
  for (;;) {
    WgradCase c = make_case(1 + tb.rng() % 20, 1 + tb.rng() % 36, 1 + tb.rng() % 12,
                            1 + tb.rng() % 30, 1 + tb.rng() % 5, 0, tb.rng() % 16, tb.rng() % 2);
    c.pad = tb.rng() % c.k;
    c.derive();
    if (c.k > c.h + c.pt + c.pb || c.k > c.w + c.pl + c.pr) continue;
    if (c.a_words() > kSpadB || c.b_words() > kSpadC - kSpadB || c.c_words() > 2048) continue;
    return c;
  }
}

uint32_t grad_word(const WgradCase& c, uint32_t co, uint32_t ci, uint32_t tap) {
  return 2 * ((co / 16 * c.cin + ci) * c.k * c.k + tap) + (co % 16) / 8;
}

// Unpacks the operands, the initial gradient and the result, and runs dv/numpy/qn_ref.py.
bool numpy_agrees(Harness& tb, int index, const WgradCase& c, uint64_t out) {
  std::string dir = "build/tb/numpy_wgrad_n" + std::to_string(QN_ARRAY_DIM) + "_" +
                    std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);

  std::vector<uint16_t> x(size_t(c.cin) * c.h * c.w);
  uint32_t rin = (c.w + 15) / 16;
  for (uint32_t ch = 0; ch < c.cin; ch++)
    for (uint32_t y = 0; y < c.h; y++)
      for (uint32_t v = 0; v < c.w; v++)
        tb.mem->read(kInput + 32ull * ((ch * c.h + y) * rin + v / 16) + 2 * (v % 16),
                     &x[(ch * c.h + y) * c.w + v], 2);

  std::vector<uint16_t> e(size_t(c.cout) * c.oh * c.ow);
  uint32_t rerr = (c.ow + 15) / 16;
  for (uint32_t ch = 0; ch < c.cout; ch++)
    for (uint32_t y = 0; y < c.oh; y++)
      for (uint32_t v = 0; v < c.ow; v++)
        tb.mem->read(kError + 32ull * ((ch * c.oh + y) * rerr + v / 16) + 2 * (v % 16),
                     &e[(ch * c.oh + y) * c.ow + v], 2);

  size_t count = size_t(c.cout) * c.cin * c.k * c.k;
  std::vector<uint32_t> result(count), init(count);
  for (uint32_t co = 0; co < c.cout; co++)
    for (uint32_t ci = 0; ci < c.cin; ci++)
      for (uint32_t tap = 0; tap < c.k * c.k; tap++) {
        uint64_t offset = 32ull * grad_word(c, co, ci, tap) + 4 * (co % 8);
        size_t at = (size_t(co) * c.cin + ci) * c.k * c.k + tap;
        tb.mem->read(out + offset, &result[at], 4);
        tb.mem->read(kInit + offset, &init[at], 4);
      }

  write_npy(dir + "/x.npy", "<u2", {c.cin, c.h, c.w}, x.data(), x.size() * 2);
  write_npy(dir + "/e.npy", "<u2", {c.cout, c.oh, c.ow}, e.data(), e.size() * 2);
  write_npy(dir + "/g.npy", "<u4", {c.cout, c.cin, c.k, c.k}, result.data(), result.size() * 4);
  write_npy(dir + "/init.npy", "<u4", {c.cout, c.cin, c.k, c.k}, init.data(), init.size() * 4);
  std::string command = "python3 dv/numpy/qn_ref.py check conv_wgrad " + dir + "/x.npy " + dir +
                        "/e.npy " + dir + "/g.npy --pad " + std::to_string(c.pt) + " " +
                        std::to_string(c.pb) + " " + std::to_string(c.pl) + " " +
                        std::to_string(c.pr) + (c.acc ? " --init " + dir + "/init.npy" : "") +
                        " > " + dir + "/case" + std::to_string(index) + ".log 2>&1";
  return system(command.c_str()) == 0;
}

}  // namespace

// CONV_WGRAD on directed and random shapes. Every case is compared bit for bit with the model and
// every gradient value with the NumPy bound. A missing reference script fails the test.
QN_TEST(conv_wgrad) {
  tb.watchdog = 40000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  tb.check(access("dv/numpy/qn_ref.py", R_OK) == 0, "dv/numpy/qn_ref.py is missing");

  std::vector<uint32_t> data(0x10000 / 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kInput, data.data(), data.size() * 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kError, data.data(), data.size() * 4);
  for (auto& word : data) {
    float value = float(int32_t(tb.rng() % 2001) - 1000) / 256.0f;
    memcpy(&word, &value, 4);
  }
  tb.write_mem(kInit, data.data(), data.size() * 4);

  // pad lanes of the input and error rows are +0 as the layout requires, so the operands are
  // written row by row for each case below
  std::vector<WgradCase> cases = {
      make_case(16, 16, 8, 8, 3, 1, 0xF, false),  make_case(16, 16, 8, 8, 3, 1, 0xF, true),
      make_case(3, 5, 7, 9, 2, 1, 0x5, false),    make_case(20, 18, 6, 6, 1, 0, 0x0, false),
      make_case(4, 17, 6, 10, 3, 1, 0xF, true),   make_case(2, 3, 5, 5, 5, 0, 0x0, false),
      make_case(5, 7, 9, 9, 4, 2, 0xA, true),     make_case(1, 32, 4, 20, 3, 1, 0xC, false),
      make_case(2, 2, 6, 6, 6, 0, 0x0, true),     make_case(7, 9, 5, 17, 7, 3, 0xF, false),
  };
  std::string forced = Verilated::commandArgsPlusMatch("wgrad=");
  if (!forced.empty()) {
    WgradCase c{};
    unsigned acc = 0;
    sscanf(forced.c_str(), "+wgrad=%u,%u,%u,%u,%u,%u,%x,%u", &c.cin, &c.cout, &c.h, &c.w, &c.k,
           &c.pad, &c.edge, &acc);
    c.acc = acc;
    c.derive();
    cases = {c};
  } else {
    for (int i = 0; i < 6; i++) cases.push_back(random_case(tb));
  }

  int numpy_failed = 0;
  std::vector<Region> all_regions;
  for (size_t i = 0; i < cases.size(); i++) {
    const WgradCase& c = cases[i];
    uint64_t out = kOutput + uint64_t(i) * 0x20000;

    // operands with +0 in the pad lanes
    std::vector<uint16_t> row;
    auto clean_rows = [&](uint64_t base, uint32_t rows, uint32_t width) {
      uint32_t words = (width + 15) / 16;
      row.assign(size_t(words) * 16, 0);
      for (uint32_t r = 0; r < rows; r++) {
        tb.mem->read(base + 32ull * r * words, row.data(), row.size() * 2);
        for (uint32_t v = width; v < words * 16; v++) row[v] = 0;
        tb.write_mem(base + 32ull * r * words, row.data(), row.size() * 2);
      }
    };
    clean_rows(kInput, c.cin * c.h, c.w);
    clean_rows(kError, c.cout * c.oh, c.ow);

    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpadA, kInput, c.a_words()),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpadB, kError, c.b_words()),
    };
    if (c.acc) cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpadC, kInit, c.c_words()));
    cmds.push_back(qn_conv_wgrad(c.edge, c.pad, kSpadA, kSpadB, kSpadC, c.acc, c.cin, c.cout, c.h,
                                 c.w, c.k));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpadC, out, c.c_words()));
    for (const auto& cmd : cmds)
      tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + c.describe());

    tb.regions.clear();
    tb.store_region(out, uint64_t(c.c_words()) * 32);
    all_regions.push_back(tb.regions.front());
    tb.push(cmds);
    tb.wait_idle_or_fail(4000000, c.describe());
    tb.run_model();

    bool agrees = numpy_agrees(tb, int(i), c, out);
    tb.note("case " + std::to_string(i) + " " + c.describe() + ": NumPy " +
            (agrees ? "agrees" : "disagrees"));
    numpy_failed += !agrees;
    try {
      tb.check_memory(false);
      tb.check_regs();
    } catch (const TestFailure& failure) {
      throw TestFailure("case " + std::to_string(i) + " (" + c.describe() + "): " + failure.what());
    }
  }
  tb.check(numpy_failed == 0, std::to_string(numpy_failed) + " cases disagree with NumPy");
  tb.regions = all_regions;
  tb.check_memory();
  tb.check_axi_quiet();
}
