// Fully connected passes: FC_FWD, FC_BWD (chained for more than 16 neurons) and mode switches

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_npy.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0081000000ull;
constexpr uint64_t kWeights = 0x0082000000ull;
constexpr uint64_t kActs = 0x0082100000ull;
constexpr uint64_t kInit = 0x0082200000ull;
constexpr uint64_t kOutput = 0x0084000000ull;

constexpr uint32_t kSpW = 0;
constexpr uint32_t kSpX = 2048;
constexpr uint32_t kSpC = 4096;
constexpr const char* kScript = "dv/numpy/qn_ref.py";

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

struct Case {
  bool bwd;
  uint32_t images, in, out;
  bool fp32, acc;
};

std::string describe(const Case& c) {
  char text[160];
  snprintf(text, sizeof text, "%s IMG %u IN %u OUT %u %s%s", c.bwd ? "FC_BWD" : "FC_FWD", c.images,
           c.in, c.out, c.fp32 ? "FP32" : "BF16", c.acc ? " ACC" : "");
  return text;
}

// row-major BF16 matrix padded to whole words, pad lanes +0
std::vector<uint16_t> random_matrix(Harness& tb, uint32_t rows, uint32_t cols, float scale) {
  uint32_t stride = ceil_div(cols, 16) * 16;
  std::vector<uint16_t> data(size_t(rows) * stride, 0);
  for (uint32_t r = 0; r < rows; r++)
    for (uint32_t c = 0; c < cols; c++) data[size_t(r) * stride + c] = tb.random_bf16(scale);
  return data;
}

std::vector<uint32_t> random_fp32(Harness& tb, uint32_t rows, uint32_t cols) {
  uint32_t stride = ceil_div(cols, 8) * 8;
  std::vector<uint32_t> data(size_t(rows) * stride, 0);
  for (uint32_t r = 0; r < rows; r++)
    for (uint32_t c = 0; c < cols; c++)
      data[size_t(r) * stride + c] =
          qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(2.0f))) ^ uint32_t(tb.rng() & 0xFFFF);
  return data;
}

// Reads a padded row-major tensor back from memory without its pad lanes.
template <typename T>
std::vector<T> read_rows(Harness& tb, uint64_t base, uint32_t rows, uint32_t cols) {
  uint32_t lanes = 32 / sizeof(T);
  uint32_t stride = ceil_div(cols, lanes) * lanes;
  std::vector<T> data(size_t(rows) * cols);
  for (uint32_t r = 0; r < rows; r++)
    tb.mem->read(base + uint64_t(r) * stride * sizeof(T), &data[size_t(r) * cols], cols * sizeof(T));
  return data;
}

// The float64 check of dv/numpy/qn_ref.py. A missing script or Python fails the case.
bool numpy_agrees(Harness& tb, const std::string& tag, bool bwd, uint32_t images, uint32_t in,
                  uint32_t neurons, bool fp32, bool with_init, uint64_t out) {
  if (access(kScript, R_OK) != 0) {
    tb.note(std::string("NumPy check cannot run: ") + kScript + " is missing");
    return false;
  }
  std::string dir = "build/tb/numpy_fc_n" + std::to_string(QN_ARRAY_DIM) + "_" + std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  uint32_t out_cols = bwd ? in : neurons;
  std::vector<uint16_t> w = read_rows<uint16_t>(tb, kWeights, neurons, in);
  std::vector<uint16_t> x = read_rows<uint16_t>(tb, kActs, images, bwd ? neurons : in);
  write_npy(dir + "/w.npy", "<u2", {neurons, in}, w.data(), w.size() * 2);
  write_npy(dir + "/x.npy", "<u2", {images, bwd ? neurons : in}, x.data(), x.size() * 2);
  if (fp32) {
    std::vector<uint32_t> y = read_rows<uint32_t>(tb, out, images, out_cols);
    write_npy(dir + "/y.npy", "<u4", {images, out_cols}, y.data(), y.size() * 4);
  } else {
    std::vector<uint16_t> y = read_rows<uint16_t>(tb, out, images, out_cols);
    write_npy(dir + "/y.npy", "<u2", {images, out_cols}, y.data(), y.size() * 2);
  }
  std::string command = std::string("python3 ") + kScript + " check " + (bwd ? "fc_bwd " : "fc_fwd ") +
                        dir + "/w.npy " + dir + "/x.npy " + dir + "/y.npy";
  if (with_init) {
    std::vector<uint32_t> init = read_rows<uint32_t>(tb, kInit, images, out_cols);
    write_npy(dir + "/c.npy", "<u4", {images, out_cols}, init.data(), init.size() * 4);
    command += " --init " + dir + "/c.npy";
  }
  if (!fp32) command += " --bf16-out";
  command += " > " + dir + "/" + tag + ".log 2>&1";
  return system(command.c_str()) == 0;
}

// Loads W (neurons x in), the activations or errors and the initial C, runs the commands and
// stores C. FC_BWD with more than 16 neurons becomes one command per 16 neurons, each later one
// adding into the FP32 result of the one before.
void run_case(Harness& tb, int index, const Case& c) {
  uint32_t rw = ceil_div(c.in, 16);
  uint32_t x_cols = c.bwd ? c.out : c.in;
  uint32_t out_cols = c.bwd ? c.in : c.out;
  uint32_t x_words = ceil_div(x_cols, 16);
  uint32_t c_words = ceil_div(out_cols, c.fp32 ? 8 : 16);
  uint32_t init_words = ceil_div(out_cols, 8);

  std::vector<uint16_t> w = random_matrix(tb, c.out, c.in, 0.25f);
  std::vector<uint16_t> x = random_matrix(tb, c.images, x_cols, 1.0f);
  tb.write_mem(kWeights, w.data(), w.size() * 2);
  tb.write_mem(kActs, x.data(), x.size() * 2);
  if (c.acc) {
    std::vector<uint32_t> init = random_fp32(tb, c.images, out_cols);
    tb.write_mem(kInit, init.data(), init.size() * 4);
  }

  std::vector<QnCmd> cmds;
  cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpW, kWeights, c.out * rw));
  if (c.acc) cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpC, kInit, c.images * init_words));
  if (!c.bwd) {
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpX, kActs, c.images * x_words));
    cmds.push_back(qn_fc_fwd(c.fp32, kSpW, kSpX, kSpC, c.acc, c.images, c.in, c.out));
  } else {
    // error chunks of 16 neurons, one word per image each
    uint32_t chunks = ceil_div(c.out, 16);
    for (uint32_t k = 0; k < chunks; k++) {
      uint32_t neurons = std::min(16u, c.out - 16 * k);
      uint32_t err = kSpX + k * 16;
      cmds.push_back(qn_dma(QN_OP_LOAD, QN_FMT_BF16, err, kActs + 32ull * k, 1, c.images, 1, x_words,
                            c.images * x_words, 1, c.images));
      cmds.push_back(qn_fc_bwd(c.fp32, kSpW + k * 16 * rw, err, kSpC, c.acc || k > 0, c.images, c.in,
                               neurons));
    }
  }
  uint64_t out = kOutput + uint64_t(index) * 0x10000;
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpC, out, c.images * c_words));
  for (const auto& cmd : cmds) tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + describe(c));

  tb.regions.clear();
  tb.store_region(out, uint64_t(c.images) * c_words * 32);
  tb.push(cmds);
  tb.wait_idle_or_fail(4000000, describe(c));
  tb.run_model();
  bool agrees = numpy_agrees(tb, "case" + std::to_string(index), c.bwd, c.images, c.in, c.out, c.fp32,
                             c.acc, out);
  tb.note("case " + std::to_string(index) + " " + describe(c) + ": NumPy " +
          (agrees ? "agrees" : "disagrees"));
  try {
    tb.check_memory(false);
    tb.check_regs();
  } catch (const TestFailure& failure) {
    throw TestFailure("case " + std::to_string(index) + " (" + describe(c) + "): " + failure.what());
  }
  tb.check(agrees, "NumPy reference disagrees with case " + std::to_string(index) + " (" +
                       describe(c) + ")");
}

void run_cases(Harness& tb, const std::vector<Case>& cases) {
  tb.watchdog = 80000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  // +case=N runs that one case
  std::string forced = Verilated::commandArgsPlusMatch("case=");
  int only = -1;
  if (!forced.empty()) sscanf(forced.c_str(), "+case=%d", &only);
  for (size_t i = 0; i < cases.size(); i++)
    if (only < 0 || only == int(i)) run_case(tb, int(i), cases[i]);
  tb.check_axi_quiet();
}

// Mode A and mode B commands back to back with no data between them, so each switch meets the
// accumulations of the command before it still in the array. mode_switch uses convolutions for
// mode A, and mode_switch_fc adds FC_FWD, which needs the transposing writeback.
void run_switches(Harness& tb, bool with_fc_fwd) {
  tb.watchdog = 80000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  std::vector<uint32_t> data(0x10000 / 4);
  for (auto& word : data) word = tb.random_bf16_pair(0.5f);
  tb.write_mem(kWeights, data.data(), data.size() * 4);

  // operands, all BF16 and read only: weights at 0, activations or errors at 1024, kernel at 1536
  const uint32_t w = 0, x = 1024, kern = 1536;
  std::vector<QnCmd> cmds = {
      qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kWeights, 2048),
      qn_conv_fwd(0xF, 1, false, x, kern, 2048, 6, 16, 12, 20, 3),
      qn_fc_bwd(false, w, x, 2450, false, 16, 64, 16),
      with_fc_fwd ? qn_fc_fwd(false, w, x, 2520, false, 16, 64, 16)
                  : qn_conv_fwd(0x0, 0, false, x, kern, 2520, 2, 1, 8, 16, 1),
      qn_fc_bwd(true, w, x, 2540, false, 9, 40, 11),
      qn_fc_bwd(true, w + 33, x + 16, 2540, true, 9, 40, 5),
      qn_conv_bwd(0xF, 1, true, x, kern, 2600, 6, 16, 12, 20, 3),
      with_fc_fwd ? qn_fc_fwd(true, w, x, 2820, false, 5, 30, 20)
                  : qn_fc_bwd(true, w, x, 2820, false, 5, 20, 15),
      qn_conv_fwd(0x5, 0, true, x, kern, 2840, 4, 9, 10, 20, 2),
  };
  const uint32_t stores[][2] = {{2048, 16 * 12 * 2}, {2450, 16 * 4}, {2520, 16}, {2540, 9 * 5},
                                {2600, 6 * 12 * 3}, {2820, 5 * 3}, {2840, 9 * 9 * 3}};
  uint64_t out = kOutput;
  for (const auto& s : stores) {
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, s[0], out, s[1]));
    tb.store_region(out, uint64_t(s[1]) * 32);
    out += 0x10000;
  }
  for (const auto& cmd : cmds) tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split");
  tb.push(cmds);
  tb.wait_idle_or_fail(8000000, "the mode switch stream");
  tb.run_model();
  tb.check_all();
}

}  // namespace

QN_TEST(fc_fwd) {
  run_cases(tb, {
                    {false, 16, 64, 16, false, false},
                    {false, 1, 1, 1, false, false},
                    {false, 5, 37, 20, false, false},
                    {false, 16, 100, 33, true, false},
                    {false, 7, 16, 9, true, false},
                    {false, 3, 5, 40, true, true},
                    {false, 16, 70, 17, true, true},
                    {false, 12, 48, 32, false, false},
                });
}

QN_TEST(fc_bwd) {
  run_cases(tb, {
                    {true, 16, 64, 16, false, false},
                    {true, 1, 1, 1, false, false},
                    {true, 9, 40, 7, true, false},
                    {true, 16, 100, 16, true, true},
                    {true, 4, 9, 3, false, false},
                    {true, 13, 23, 12, false, false},
                    {true, 11, 70, 40, true, false},
                    {true, 16, 33, 20, true, true},
                });
}

QN_TEST(mode_switch) { run_switches(tb, false); }

QN_TEST(mode_switch_fc) { run_switches(tb, true); }
