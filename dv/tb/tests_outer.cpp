// Outer products and backward convolutions with large kernels

#include <cstdio>
#include <cstdlib>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_npy.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0081000000ull;
constexpr uint64_t kSource = 0x0082000000ull;
constexpr uint64_t kOutput = 0x0084000000ull;
constexpr uint64_t kCaseStride = 0x40000;
constexpr const char* kScript = "dv/numpy/qn_ref.py";

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

// one folder per process, so runs in parallel do not share files
std::string numpy_dir(const char* test) {
  std::string dir = std::string("build/tb/numpy_") + test + "_n" + std::to_string(QN_ARRAY_DIM) +
                    "_" + std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  return dir;
}

// Reads a map of rows of values from memory, each row starting on a 32-byte word.
template <typename T>
std::vector<T> read_rows(Harness& tb, uint64_t base, uint32_t rows, uint32_t values) {
  const uint32_t lanes = 32 / sizeof(T);
  std::vector<T> data(size_t(rows) * values);
  for (uint32_t row = 0; row < rows; row++)
    for (uint32_t i = 0; i < values; i++)
      tb.mem->read(base + 32ull * (row * ceil_div(values, lanes) + i / lanes) +
                       sizeof(T) * (i % lanes),
                   &data[size_t(row) * values + i], sizeof(T));
  return data;
}

bool run_numpy(const std::string& command) { return system(command.c_str()) == 0; }

struct Outer {
  uint32_t images, in, out;
  bool acc;
};

std::string describe(const Outer& c) {
  char text[120];
  snprintf(text, sizeof text, "OUTER IMG %u IN %u OUT %u%s", c.images, c.in, c.out,
           c.acc ? " ACC" : "");
  return text;
}

struct Backward {
  uint32_t cin, cout, h, w, k, pad, edge;
  bool fp32;
};

std::string describe(const Backward& s) {
  char text[160];
  snprintf(text, sizeof text, "CONV_BWD CIN %u COUT %u H %u W %u K %u PAD %u EDGE 0x%x %s", s.cin,
           s.cout, s.h, s.w, s.k, s.pad, s.edge, s.fp32 ? "FP32" : "BF16");
  return text;
}

// Runs one case against the model and keeps its store region for the final stray check.
void finish_case(Harness& tb, const std::string& what, std::vector<Region>& all_regions) {
  all_regions.push_back(tb.regions.front());
  tb.wait_idle_or_fail(8000000, what);
  tb.run_model();
  try {
    tb.check_memory(false);
    tb.check_regs();
  } catch (const TestFailure& failure) {
    throw TestFailure(what + ": " + failure.what());
  }
}

}  // namespace

// OUTER with and without ACC, partial column tiles and 1 to 16 images, at either array size.
QN_TEST(outer) {
  tb.watchdog = 60000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  tb.check(access(kScript, R_OK) == 0, std::string(kScript) + " is missing");

  // Pad lanes hold random values too, since readers must ignore them.
  std::vector<uint32_t> data(0x40000 / 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kSource, data.data(), data.size() * 4);

  const Outer cases[] = {
      {1, 1, 1, false},    {16, 64, 16, false}, {5, 40, 20, true},  {16, 100, 33, false},
      {3, 7, 40, true},    {2, 13, 6, true},    {7, 9, 50, false},  {9, 23, 19, true},
      {4, 125, 130, false}, {12, 33, 5, true},  {1, 200, 3, false}, {16, 17, 17, true},
      {2, 60, 129, true},
  };
  std::string dir = numpy_dir("outer");
  std::vector<Region> all_regions;
  int numpy_failed = 0;
  int index = 0;
  for (const Outer& c : cases) {
    uint32_t s_words = c.images * ceil_div(c.out, 16);
    uint32_t x_words = c.images * ceil_div(c.in, 16);
    uint32_t c_words = c.out * ceil_div(c.in, 8);
    uint32_t s = 0, x = s + s_words, target = x + x_words;
    uint64_t s_mem = kSource + 0x1000ull * index, x_mem = s_mem + 0x10000;
    uint64_t init_mem = kSource + 0x20000 + 0x1000ull * index;
    uint64_t out = kOutput + kCaseStride * index;

    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, s, s_mem, s_words),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, x, x_mem, x_words),
    };
    if (c.acc) cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, target, init_mem, c_words));
    cmds.push_back(qn_outer(s, x, target, c.acc, c.images, c.in, c.out));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, target, out, c_words));
    for (const auto& cmd : cmds)
      tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + describe(c));

    tb.regions.clear();
    tb.store_region(out, uint64_t(c_words) * 32);
    tb.push(cmds);
    finish_case(tb, describe(c), all_regions);

    // NumPy gets the initial FP32 values of an ACC case as they were loaded
    std::string tag = dir + "/case" + std::to_string(index);
    auto s_values = read_rows<uint16_t>(tb, s_mem, c.images, c.out);
    auto x_values = read_rows<uint16_t>(tb, x_mem, c.images, c.in);
    auto result = read_rows<uint32_t>(tb, out, c.out, c.in);
    write_npy(tag + "_s.npy", "<u2", {c.images, c.out}, s_values.data(), s_values.size() * 2);
    write_npy(tag + "_x.npy", "<u2", {c.images, c.in}, x_values.data(), x_values.size() * 2);
    write_npy(tag + "_c.npy", "<u4", {c.out, c.in}, result.data(), result.size() * 4);
    std::string command = std::string("python3 ") + kScript + " check outer " + tag + "_s.npy " +
                          tag + "_x.npy " + tag + "_c.npy";
    if (c.acc) {
      auto init = read_rows<uint32_t>(tb, init_mem, c.out, c.in);
      write_npy(tag + "_init.npy", "<u4", {c.out, c.in}, init.data(), init.size() * 4);
      command += " --init " + tag + "_init.npy";
    }
    bool agrees = run_numpy(command + " > " + tag + ".log 2>&1");
    tb.note(describe(c) + ": NumPy " + (agrees ? "agrees" : "disagrees"));
    numpy_failed += !agrees;
    index++;
  }
  tb.check(numpy_failed == 0, std::to_string(numpy_failed) + " cases disagree with NumPy");
  tb.regions = all_regions;
  tb.check_memory();
  tb.check_axi_quiet();
}

// CONV_BWD with kernels past 4, up to a kernel as large as its map.
QN_TEST(conv_bwd_large_k) {
  tb.watchdog = 200000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  tb.check(access(kScript, R_OK) == 0, std::string(kScript) + " is missing");

  std::vector<uint32_t> data(0x40000 / 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kSource, data.data(), data.size() * 4);

  const Backward cases[] = {
      {6, 20, 9, 12, 5, 2, 0xF, true},   {3, 18, 10, 10, 7, 3, 0xF, false},
      {5, 17, 16, 16, 16, 0, 0x0, true}, {2, 3, 16, 20, 16, 7, 0xF, true},
      {4, 6, 11, 11, 9, 4, 0x5, true},   {2, 5, 12, 12, 12, 6, 0xF, false},
      {1, 1, 5, 5, 5, 0, 0x0, true},
  };
  std::string dir = numpy_dir("conv_bwd_large_k");
  std::vector<Region> all_regions;
  int numpy_failed = 0;
  int index = 0;
  for (const Backward& s : cases) {
    if (!tb.in_shard(index)) {
      index++;
      continue;
    }
    uint32_t pt = s.edge & QN_EDGE_TOP ? s.pad : 0, pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
    uint32_t pl = s.edge & QN_EDGE_LEFT ? s.pad : 0, pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
    uint32_t oh = s.h + pt + pb - s.k + 1, ow = s.w + pl + pr - s.k + 1;
    uint32_t a_words = s.cout * s.h * ceil_div(s.w, 16);
    uint32_t b_words = ceil_div(s.cout, 16) * s.cin * s.k * s.k;
    uint32_t c_words = s.cin * oh * ceil_div(ow, s.fp32 ? 8 : 16);
    uint32_t a = 0, b = a_words, c = b + b_words;
    uint64_t a_mem = kSource, b_mem = kSource + 0x10000;
    uint64_t out = kOutput + kCaseStride * index;

    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, a, a_mem, a_words),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, b, b_mem, b_words),
        qn_conv_bwd(s.edge, s.pad, s.fp32, a, b, c, s.cin, s.cout, s.h, s.w, s.k),
        qn_dma_block(QN_OP_STORE, 0, c, out, c_words),
    };
    for (const auto& cmd : cmds)
      tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + describe(s));

    tb.regions.clear();
    tb.store_region(out, uint64_t(c_words) * 32);
    tb.push(cmds);
    finish_case(tb, describe(s), all_regions);

    std::string tag = dir + "/case" + std::to_string(index);
    auto error = read_rows<uint16_t>(tb, a_mem, s.cout * s.h, s.w);
    std::vector<uint16_t> kernel(size_t(s.cout) * s.cin * s.k * s.k);
    for (uint32_t co = 0; co < s.cout; co++)
      for (uint32_t ci = 0; ci < s.cin; ci++)
        for (uint32_t tap = 0; tap < s.k * s.k; tap++) {
          uint32_t word = (co / 16 * s.cin + ci) * s.k * s.k + tap;
          tb.mem->read(b_mem + 32ull * word + 2 * (co % 16),
                       &kernel[(size_t(co) * s.cin + ci) * s.k * s.k + tap], 2);
        }
    write_npy(tag + "_e.npy", "<u2", {s.cout, s.h, s.w}, error.data(), error.size() * 2);
    write_npy(tag + "_w.npy", "<u2", {s.cout, s.cin, s.k, s.k}, kernel.data(), kernel.size() * 2);
    std::string command = std::string("python3 ") + kScript + " check conv_bwd " + tag + "_e.npy " +
                          tag + "_w.npy " + tag + "_y.npy --pad " + std::to_string(pt) + " " +
                          std::to_string(pb) + " " + std::to_string(pl) + " " + std::to_string(pr);
    if (s.fp32) {
      auto result = read_rows<uint32_t>(tb, out, s.cin * oh, ow);
      write_npy(tag + "_y.npy", "<u4", {s.cin, oh, ow}, result.data(), result.size() * 4);
    } else {
      auto result = read_rows<uint16_t>(tb, out, s.cin * oh, ow);
      write_npy(tag + "_y.npy", "<u2", {s.cin, oh, ow}, result.data(), result.size() * 2);
      command += " --bf16-out";
    }
    bool agrees = run_numpy(command + " > " + tag + ".log 2>&1");
    tb.note(describe(s) + ": NumPy " + (agrees ? "agrees" : "disagrees"));
    numpy_failed += !agrees;
    index++;
  }
  tb.check(numpy_failed == 0, std::to_string(numpy_failed) + " cases disagree with NumPy");
  tb.regions = all_regions;
  tb.check_memory();
  tb.check_axi_quiet();
}
