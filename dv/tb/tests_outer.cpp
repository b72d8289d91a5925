// Outer products at either array size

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

    // The FP32 initial value is read from the FP32 rows, so it goes to NumPy as it was loaded.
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
