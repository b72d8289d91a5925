// CONV_WGRAD with a ragged last pass, against the model and the float64 reference

#include <sys/stat.h>
#include <unistd.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0091000000ull;
constexpr uint64_t kInput = 0x0092000000ull;
constexpr uint64_t kError = 0x0093000000ull;
constexpr uint64_t kInit = 0x0094000000ull;
constexpr uint64_t kOutput = 0x0095000000ull;
constexpr uint64_t kOutputStride = 0x40000;
constexpr uint64_t kBandStride = 0x40000;
constexpr uint32_t kDataWords = 6144;
constexpr uint32_t kDim = QN_ARRAY_DIM;
constexpr uint32_t kPassSlots = 4 * kDim;
constexpr double kArraySlots = double(kDim) * kDim;

// FP32 words loaded on both sides of the gradient and stored with it. The words after it cover
// one whole pass, so a ragged pass issued as a full one cannot write past them unseen.
constexpr uint32_t kGuardBefore = 16;
constexpr uint32_t kGuardAfter = 2 * kPassSlots;

// Directed cases at N = 16, N = 4 or both
enum Target { kBoth, kWide, kNarrow };

struct Shape {
  uint32_t cin, cout, h, w, k, pad, edge;
  bool acc;
  uint32_t bands;
  bool signed_zero;
  bool streamed;
  Target target;
};

// one CONV_WGRAD command, a row band of the map or the whole map
struct Band {
  uint32_t edge, pt, pb, first_row, h, first_out, oh;
};

struct Geometry {
  uint32_t pt, pb, pl, pr, oh, ow;
  uint32_t a_words, b_words, c_words;
  std::vector<Band> bands;
};

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

uint32_t map_words(uint32_t channels, uint32_t rows, uint32_t width) {
  return channels * rows * ceil_div(width, 16);
}

uint32_t slots(const Shape& s) { return s.cin * s.k * s.k; }

uint32_t last_pass(uint32_t count) { return count - (count - 1) / kPassSlots * kPassSlots; }

bool ragged(uint32_t count) {
  uint32_t last = last_pass(count);
  return last > kDim && last % kDim != 0;
}

std::string pass_kind(uint32_t count) {
  uint32_t last = last_pass(count);
  const char* kind = last <= kDim           ? "split"
                     : last == kPassSlots   ? "full"
                     : last % kDim == 0     ? "whole blocks"
                                            : "ragged";
  char text[96];
  snprintf(text, sizeof text, "%u slots, last pass %u of %u (%s)", count, last, kPassSlots, kind);
  return text;
}

std::string describe(const Shape& s) {
  char text[160];
  snprintf(text, sizeof text, "CONV_WGRAD CIN %u COUT %u H %u W %u K %u PAD %u EDGE 0x%x%s", s.cin,
           s.cout, s.h, s.w, s.k, s.pad, s.edge, s.acc ? " ACC" : "");
  std::string out = text;
  if (s.bands > 1) out += ", " + std::to_string(s.bands) + " bands";
  if (s.signed_zero) out += ", signed zeros";
  if (s.streamed) out += ", streamed";
  return out;
}

// Splits the output rows into bands. An inner band edge must not need padding rows, so the first
// band holds at least pt output rows and the last at least pb.
bool plan(const Shape& s, Geometry& g) {
  if (s.cin < 1 || s.cin > 64 || s.cout < 1 || s.cout > 64 || s.h < 1 || s.h > 64 || s.w < 1 ||
      s.w > 64 || s.k < 1 || s.k > 16 || s.pad >= s.k || s.pad > 7 || s.bands < 1)
    return false;
  g.pt = s.edge & QN_EDGE_TOP ? s.pad : 0;
  g.pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
  g.pl = s.edge & QN_EDGE_LEFT ? s.pad : 0;
  g.pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
  if (s.k > s.h + g.pt + g.pb || s.k > s.w + g.pl + g.pr) return false;
  g.oh = s.h + g.pt + g.pb - s.k + 1;
  g.ow = s.w + g.pl + g.pr - s.k + 1;
  if (g.oh > 64 || g.ow > 64 || s.bands > g.oh) return false;

  g.bands.clear();
  g.a_words = g.b_words = 0;
  uint32_t first = 0;
  for (uint32_t b = 0; b < s.bands; b++) {
    bool top = b == 0;
    bool bottom = b + 1 == s.bands;
    Band band;
    band.first_out = first;
    band.oh = g.oh / s.bands + (b < g.oh % s.bands);
    band.pt = top ? g.pt : 0;
    band.pb = bottom ? g.pb : 0;
    int low = int(first) - int(g.pt);
    int high = int(first + band.oh) - 1 - int(g.pt) + int(s.k) - 1;
    if ((!top && low < 0) || (!bottom && high >= int(s.h))) return false;
    band.first_row = uint32_t(std::max(low, 0));
    band.h = uint32_t(std::min(high, int(s.h) - 1)) - band.first_row + 1;
    band.edge = (s.edge & (QN_EDGE_LEFT | QN_EDGE_RIGHT)) | (top ? s.edge & QN_EDGE_TOP : 0) |
                (bottom ? s.edge & QN_EDGE_BOTTOM : 0);
    if (band.h + band.pt + band.pb - s.k + 1 != band.oh) return false;
    g.a_words = std::max(g.a_words, map_words(s.cin, band.h, s.w));
    g.b_words = std::max(g.b_words, map_words(s.cout, band.oh, g.ow));
    g.bands.push_back(band);
    first += band.oh;
  }
  g.c_words = 2 * ceil_div(s.cout, 16) * slots(s);
  return g.a_words + g.b_words + kGuardBefore + g.c_words + kGuardAfter <= kDataWords;
}

uint64_t band_macs(const Shape& s, const Geometry& g, const Band& band) {
  return uint64_t(s.cout) * s.cin * step::valid_taps(band.h, s.k, band.pt, band.pb) *
         step::valid_taps(s.w, s.k, g.pl, g.pr);
}

uint64_t case_macs(const Shape& s, const Geometry& g) {
  uint64_t macs = 0;
  for (const auto& band : g.bands) macs += band_macs(s, g, band);
  return macs;
}

// BF16 with exponents from 2^-6 to 2^6 and some zeros, so that a change of summation order
// changes the rounded sum
uint16_t spread_bf16(Harness& tb) {
  if (tb.rng() % 16 == 0) return 0;
  uint32_t sign = tb.rng() & 1;
  uint32_t exponent = 121 + tb.rng() % 13;
  uint32_t fraction = tb.rng() & 0x7F;
  return uint16_t(sign << 15 | exponent << 7 | fraction);
}

// Contiguous words as rows of 64 and a short last row
std::vector<QnCmd> transfer(uint32_t op, uint32_t fmt, uint32_t spad, uint64_t mem,
                            uint32_t words) {
  std::vector<QnCmd> cmds;
  while (words >= 64) {
    uint32_t rows = std::min(words / 64, 64u);
    cmds.push_back(qn_dma(op, fmt, spad, mem, 64, rows, 1, 64, 0, 64, 0));
    spad += rows * 64;
    mem += rows * 64 * 32ull;
    words -= rows * 64;
  }
  if (words) cmds.push_back(qn_dma(op, fmt, spad, mem, words, 1, 1, 0, 0, 0, 0));
  return cmds;
}

// rows [first, first + rows) of every channel of a (channels, height, width) map
std::vector<uint16_t> slice_rows(const std::vector<uint16_t>& map, uint32_t channels,
                                 uint32_t height, uint32_t width, uint32_t first, uint32_t rows) {
  std::vector<uint16_t> out;
  out.reserve(size_t(channels) * rows * width);
  for (uint32_t c = 0; c < channels; c++)
    for (uint32_t y = first; y < first + rows; y++)
      out.insert(out.end(), map.begin() + (size_t(c) * height + y) * width,
                 map.begin() + (size_t(c) * height + y + 1) * width);
  return out;
}

// a dense (channels, rows, width) map in the tensor layout, +0 in the pad lanes
void write_map(Harness& tb, uint64_t base, const std::vector<uint16_t>& map, uint32_t channels,
               uint32_t rows, uint32_t width) {
  uint32_t row_words = ceil_div(width, 16);
  std::vector<uint16_t> image(size_t(channels) * rows * row_words * 16, 0);
  for (uint32_t line = 0; line < channels * rows; line++)
    std::copy(map.begin() + size_t(line) * width, map.begin() + size_t(line + 1) * width,
              image.begin() + size_t(line) * row_words * 16);
  tb.write_mem(base, image.data(), image.size() * 2);
}

// the gradient values of an image of C in memory, as (COUT, CIN, K, K)
std::vector<uint32_t> read_gradient(Harness& tb, uint64_t base, const Shape& s) {
  uint32_t taps = s.k * s.k;
  std::vector<uint32_t> values;
  values.reserve(size_t(s.cout) * s.cin * taps);
  for (uint32_t co = 0; co < s.cout; co++)
    for (uint32_t ci = 0; ci < s.cin; ci++)
      for (uint32_t tap = 0; tap < taps; tap++) {
        uint32_t word = 2 * ((co / 16 * s.cin + ci) * taps + tap) + co % 16 / 8;
        values.push_back(tb.mem->read32(base + 32ull * word + 4 * (co % 8)));
      }
  return values;
}

// The NumPy checks of a test run in one Python process at its end, because on a loaded machine
// the interpreter and its imports take about a second for every check.
class NumpyBatch {
 public:
  explicit NumpyBatch(const std::string& name) {
    dir_ = "build/tb/numpy_" + name + "_n" + std::to_string(QN_ARRAY_DIM) + "_" +
           std::to_string(getpid());
    mkdir("build", 0755);
    mkdir("build/tb", 0755);
    mkdir(dir_.c_str(), 0755);
  }

  std::string save(const std::string& name, const char* dtype, std::vector<uint32_t> shape,
                   const void* data, size_t bytes) {
    std::string path = dir_ + "/" + name + ".npy";
    if (!write_npy(path, dtype, shape, data, bytes)) unwritten_++;
    return path;
  }

  void add(const std::string& arguments) { checks_.push_back(arguments); }

  void finish(Harness& tb) {
    tb.check(unwritten_ == 0, std::to_string(unwritten_) + " NumPy operands not written");
    tb.check(access(kScript, R_OK) == 0, std::string(kScript) + " is missing");
    std::ofstream list(dir_ + "/checks.txt");
    for (const auto& check : checks_) list << check << "\n";
    list.close();
    std::ofstream driver(dir_ + "/batch.py");
    driver << "import sys\n"
              "sys.path.insert(0, 'dv/numpy')\n"
              "import qn_ref\n"
              "failed = 0\n"
              "for line in open(sys.argv[1]):\n"
              "    print(line.strip(), flush=True)\n"
              "    sys.argv = ['qn_ref.py'] + line.split()\n"
              "    try:\n"
              "        failed += qn_ref.main() != 0\n"
              "    except SystemExit as error:\n"
              "        print(error)\n"
              "        failed += 1\n"
              "sys.exit(1 if failed else 0)\n";
    driver.close();
    int status = system(("python3 " + dir_ + "/batch.py " + dir_ + "/checks.txt").c_str());
    tb.note("NumPy: " + std::to_string(checks_.size()) + " checks in " + dir_ +
            (status == 0 ? ", every one passed" : ", some failed"));
    tb.check(!checks_.empty(), "no NumPy check ran");
    tb.check(status == 0, "NumPy reference disagrees, see " + dir_ + "/checks.txt");
  }

 private:
  static constexpr const char* kScript = "dv/numpy/qn_ref.py";
  std::string dir_;
  std::vector<std::string> checks_;
  int unwritten_ = 0;
};

void settle(Harness& tb, const std::vector<QnCmd>& cmds, const std::string& what) {
  tb.push(cmds);
  tb.wait_idle_or_fail(4000000, what);
  tb.run_model();
}

class Runner {
 public:
  Runner(Harness& tb, const std::string& name, bool quick_transfers)
      : tb_(tb), numpy_(name), quick_transfers_(quick_transfers) {
    tb_.watchdog = 400000000;
    tb_.setup_ring(kRing, 6);
    tb_.enable();
  }

  void run(size_t index, const Shape& s);
  void finish();
  void report(const std::string& what, uint64_t expected_macs);

 private:
  Harness& tb_;
  NumpyBatch numpy_;
  std::vector<Region> regions_;
  uint32_t stores_ = 0;
  uint32_t commands_ = 0;
  bool quick_transfers_;
};

void Runner::run(size_t index, const Shape& s) {
  Geometry g;
  std::string label = "case " + std::to_string(index) + " (" + describe(s) + ")";
  tb_.check(plan(s, g), label + ": the shape does not fit");

  // case data from a seed of its own, so that +case=N sees the same values
  tb_.rng.seed(tb_.seed * 1000003 + index);
  std::vector<uint16_t> input(size_t(s.cin) * s.h * s.w);
  std::vector<uint16_t> error(size_t(s.cout) * g.oh * g.ow);
  for (auto& value : input) value = spread_bf16(tb_);
  for (auto& value : error) value = spread_bf16(tb_);

  // The first error channel is all -0 and the last input channel non-negative, so every valid
  // term of their slots is -0. A padding tap added as +0 would turn the sum into +0.
  if (s.signed_zero) {
    std::fill(error.begin(), error.begin() + size_t(g.oh) * g.ow, uint16_t(0x8000));
    for (size_t i = input.size() - size_t(s.h) * s.w; i < input.size(); i++) input[i] &= 0x7FFF;
  }

  // C with its guards, loaded also without ACC so that a stray read of C shows
  uint32_t c_span = kGuardBefore + g.c_words + kGuardAfter;
  std::vector<uint32_t> init(size_t(c_span) * 8);
  for (auto& value : init) value = step::random_fp32(tb_, 4.0f);
  tb_.write_mem(kInit, init.data(), init.size() * 4);

  uint32_t spad_a = 0;
  uint32_t spad_b = g.a_words;
  uint32_t spad_c = spad_b + g.b_words + kGuardBefore;

  // A streamed case with one band runs it twice, the second time with ACC.
  std::vector<const Band*> order;
  for (const auto& band : g.bands) order.push_back(&band);
  if (s.streamed && order.size() == 1) order.push_back(&g.bands[0]);

  struct Done {
    std::vector<uint16_t> x, e;
    const Band* band;
    bool acc;
    uint64_t start, out;
  };
  std::vector<Done> done;
  std::vector<Region> case_regions;
  std::vector<QnCmd> pending =
      transfer(QN_OP_LOAD, QN_FMT_FP32, spad_c - kGuardBefore, kInit, c_span);
  uint64_t start = kInit;
  uint64_t stream_macs = 0;

  // A command measured alone runs at the latency of the case, and with quick transfers its loads
  // and stores run at 20 cycles to shorten the test.
  auto& config = tb_.mem->config;
  const int read_latency = config.read_latency;
  const int write_latency = config.write_latency;
  auto set_latency = [&](bool quick) {
    config.read_latency = quick && quick_transfers_ ? 20 : read_latency;
    config.write_latency = quick && quick_transfers_ ? 20 : write_latency;
  };
  if (s.streamed) tb_.apb->write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  for (size_t step = 0; step < order.size(); step++) {
    const Band& band = *order[step];
    std::string what = label + (order.size() > 1 ? " command " + std::to_string(step) : "");

    // operands of the band, in memory of their own so that a stream can hold every band
    std::vector<uint16_t> x = slice_rows(input, s.cin, s.h, s.w, band.first_row, band.h);
    std::vector<uint16_t> e = slice_rows(error, s.cout, g.oh, g.ow, band.first_out, band.oh);
    uint64_t input_mem = kInput + kBandStride * step;
    uint64_t error_mem = kError + kBandStride * step;
    write_map(tb_, input_mem, x, s.cin, band.h, s.w);
    write_map(tb_, error_mem, e, s.cout, band.oh, g.ow);
    for (const auto& cmd :
         transfer(QN_OP_LOAD, QN_FMT_BF16, spad_a, input_mem, map_words(s.cin, band.h, s.w)))
      pending.push_back(cmd);
    for (const auto& cmd :
         transfer(QN_OP_LOAD, QN_FMT_BF16, spad_b, error_mem, map_words(s.cout, band.oh, g.ow)))
      pending.push_back(cmd);

    bool acc = s.acc || step > 0;
    QnCmd wgrad = qn_conv_wgrad(band.edge, s.pad, spad_a, spad_b, spad_c, acc, s.cin, s.cout,
                                band.h, s.w, s.k);
    uint64_t out = kOutput + kOutputStride * stores_++;
    std::vector<QnCmd> store = transfer(QN_OP_STORE, 0, spad_c - kGuardBefore, out, c_span);
    if (s.streamed) {
      pending.push_back(wgrad);
      pending.insert(pending.end(), store.begin(), store.end());
      stream_macs += band_macs(s, g, band);
    } else {
      // The command runs alone between a counter clear and the counter reads. Its store goes
      // out with the loads of the next band, to save an idle wait.
      set_latency(true);
      settle(tb_, pending, what + ", the loads");
      set_latency(false);
      tb_.apb->write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
      settle(tb_, {wgrad}, what);
      report(what + ", " + pass_kind(slots(s)), band_macs(s, g, band));
      pending = store;
    }
    commands_++;
    case_regions.push_back({out, uint64_t(c_span) * 32});
    done.push_back({x, e, &band, acc, start, out});
    start = out;
  }
  if (!s.streamed) set_latency(true);
  settle(tb_, pending, label + (s.streamed ? ", the stream" : ", the store of C"));
  set_latency(false);
  if (s.streamed)
    report(label + ", " + pass_kind(slots(s)) + ", stream of " + std::to_string(order.size()) +
               " commands with their loads and stores",
           stream_macs);

  // every dot product of every command, from the C it started with
  for (const auto& result : done) {
    const Band& band = *result.band;
    std::string tag = std::to_string((result.out - kOutput) / kOutputStride);
    std::vector<uint32_t> grad = read_gradient(tb_, result.out + 32ull * kGuardBefore, s);
    std::string options = "--pad " + std::to_string(band.pt) + " " + std::to_string(band.pb) +
                          " " + std::to_string(g.pl) + " " + std::to_string(g.pr);
    if (result.acc) {
      std::vector<uint32_t> initial = read_gradient(tb_, result.start + 32ull * kGuardBefore, s);
      options += " --init " + numpy_.save("init" + tag, "<u4", {s.cout, s.cin, s.k, s.k},
                                          initial.data(), initial.size() * 4);
    }
    std::string x_path = numpy_.save("x" + tag, "<u2", {s.cin, band.h, s.w}, result.x.data(),
                                     result.x.size() * 2);
    std::string e_path = numpy_.save("e" + tag, "<u2", {s.cout, band.oh, g.ow},
                                     result.e.data(), result.e.size() * 2);
    std::string g_path = numpy_.save("g" + tag, "<u4", {s.cout, s.cin, s.k, s.k}, grad.data(),
                                     grad.size() * 4);
    numpy_.add("check conv_wgrad " + x_path + " " + e_path + " " + g_path + " " + options);
  }

  tb_.regions = case_regions;
  try {
    tb_.check_memory(false);
    tb_.check_regs();
  } catch (const TestFailure& failure) {
    throw TestFailure(label + ": " + failure.what());
  }
  regions_.insert(regions_.end(), case_regions.begin(), case_regions.end());
}

// PERF_MAC must count exactly the products inside the map. The rate has no limit.
void Runner::report(const std::string& what, uint64_t expected_macs) {
  uint64_t cycles = step::counter(tb_, QN_REG_PERF_CYC_LO);
  uint64_t busy = step::counter(tb_, QN_REG_PERF_BUSY_LO);
  uint64_t macs = step::counter(tb_, QN_REG_PERF_MAC_LO);
  char text[200];
  snprintf(text, sizeof text,
           "PERF_MAC %" PRIu64 ", PERF_CYC %" PRIu64 ", PERF_BUSY %" PRIu64
           ", rate %s (%s over PERF_BUSY)",
           macs, cycles, busy, step::fixed(cycles ? macs / (kArraySlots * cycles) : 0.0).c_str(),
           step::fixed(busy ? macs / (kArraySlots * busy) : 0.0).c_str());
  tb_.note(what + ": " + text);
  tb_.check(macs == expected_macs, what + ": PERF_MAC " + std::to_string(macs) + ", expected " +
                                       std::to_string(expected_macs) +
                                       " products inside the map");
}

void Runner::finish() {
  tb_.check(commands_ > 0, "no case ran");
  tb_.regions = regions_;
  tb_.check_all();
  numpy_.finish(tb_);
}

Shape shape(uint32_t cin, uint32_t cout, uint32_t h, uint32_t w, uint32_t k, uint32_t pad,
            uint32_t edge, bool acc, Target target, uint32_t bands = 1, bool signed_zero = false,
            bool streamed = false) {
  return Shape{cin, cout, h, w, k, pad, edge, acc, bands, signed_zero, streamed, target};
}

// Slot counts of the directed cases, N = 16 (passes of 64) and N = 4 (passes of 16):
//   17, 18, 27, 45, 50, 63, 88, 152, 216 and, for control, 16 and 32 at N = 16
//   5, 6, 9, 10, 14, 25, 27, 45, 63, 75 and, for control, 4 and 24 at N = 4
// The last two cases of each N are streamed. Every command follows the one before it without an
// idle wait, so an ACC command reads C right behind the command that wrote it.
std::vector<Shape> directed_cases() {
  std::vector<Shape> all = {
      shape(2, 16, 8, 8, 3, 1, 0xF, false, kWide),
      shape(2, 20, 16, 16, 3, 1, 0xF, true, kWide),
      shape(3, 16, 32, 32, 3, 1, 0xF, false, kWide),
      shape(3, 16, 32, 32, 3, 1, 0xF, true, kWide, 4),
      shape(3, 16, 16, 16, 3, 1, 0xF, false, kNarrow, 1, true),
      shape(3, 18, 12, 12, 3, 1, 0xF, true, kNarrow, 2),
      shape(5, 16, 12, 12, 3, 1, 0x5, true, kBoth),
      shape(5, 20, 16, 16, 3, 1, 0xF, false, kWide, 1, true),
      shape(2, 16, 16, 16, 5, 2, 0xF, true, kWide),
      shape(2, 20, 12, 12, 5, 2, 0xA, false, kWide, 2),
      shape(24, 16, 8, 8, 3, 1, 0xF, false, kWide),
      shape(24, 36, 8, 8, 3, 1, 0xF, true, kWide),
      shape(22, 16, 10, 10, 2, 1, 0x9, false, kWide),
      shape(38, 20, 8, 8, 2, 0, 0x0, true, kWide),
      shape(17, 20, 16, 16, 1, 0, 0x0, true, kWide),
      shape(7, 16, 8, 8, 3, 1, 0xF, false, kWide),
      shape(7, 21, 8, 8, 3, 1, 0x6, false, kNarrow),
      shape(5, 16, 16, 16, 1, 0, 0x0, true, kNarrow),
      shape(6, 18, 12, 12, 1, 0, 0x0, false, kNarrow),
      shape(1, 16, 32, 32, 3, 1, 0xF, false, kNarrow),
      shape(1, 20, 32, 32, 3, 1, 0xF, true, kNarrow, 4),
      shape(10, 7, 16, 16, 1, 0, 0x0, true, kNarrow),
      shape(14, 20, 8, 8, 1, 0, 0x0, false, kNarrow),
      shape(1, 16, 16, 16, 5, 2, 0xF, true, kNarrow),
      shape(3, 18, 8, 8, 5, 2, 0xF, false, kNarrow),
      shape(16, 20, 8, 8, 1, 0, 0x0, true, kWide),
      shape(2, 16, 8, 8, 4, 1, 0xF, false, kWide),
      shape(4, 18, 8, 8, 1, 0, 0x0, true, kNarrow),
      shape(6, 16, 8, 8, 2, 1, 0x9, false, kNarrow),
      shape(5, 20, 8, 8, 3, 1, 0xF, true, kWide, 2, false, true),
      shape(24, 16, 8, 8, 3, 1, 0xF, false, kWide, 1, false, true),
      shape(3, 18, 8, 8, 3, 1, 0xF, true, kNarrow, 2, false, true),
      shape(7, 16, 8, 8, 3, 1, 0xF, false, kNarrow, 1, false, true),
  };
  Target skipped = kDim == 16 ? kNarrow : kWide;
  std::vector<Shape> cases;
  for (const auto& s : all)
    if (s.target != skipped) cases.push_back(s);
  return cases;
}

// Products per random case, about 15,000 cycles at N = 4
constexpr uint64_t kMacBudget = 160000;

// Fifteen in sixteen shapes drawn with a full last pass, whole blocks or a split pass are thrown
// away. At N = 4 an even K never gives a ragged pass, because S is then a multiple of 4.
Shape random_shape(Harness& tb) {
  static const uint32_t common_cout[] = {16, 20, 32};
  for (;;) {
    Shape s{};
    s.k = 1 + tb.rng() % 6;
    s.cin = 1 + tb.rng() % std::min(48u, std::max(2u, 192 / (s.k * s.k)));
    s.cout = tb.rng() % 2 ? common_cout[tb.rng() % 3] : 1 + tb.rng() % 40;
    s.h = 1 + tb.rng() % 32;
    s.w = 1 + tb.rng() % 32;
    s.pad = tb.rng() % std::min(s.k, 8u);
    s.edge = tb.rng() % 16;
    s.acc = tb.rng() % 2;
    s.bands = tb.rng() % 4 ? 1 : 2 + tb.rng() % 2;
    s.signed_zero = tb.rng() % 8 == 0;
    s.streamed = tb.rng() % 2;
    s.target = kBoth;
    Geometry g;
    if (!plan(s, g) || case_macs(s, g) > kMacBudget) continue;
    if (ragged(slots(s)) || tb.rng() % 16 == 0) return s;
  }
}

void random_axi(Harness& tb) {
  auto pick = [&](int low, int high) { return low + int(tb.rng() % uint64_t(high - low + 1)); };
  auto& config = tb.mem->config;
  config.read_latency = tb.rng() % 10 < 3 ? pick(4, 30) : pick(60, 300);
  config.write_latency = tb.rng() % 10 < 3 ? pick(4, 30) : pick(60, 300);
  config.latency_jitter = pick(0, 40);
  config.ar_stall = pick(0, 60);
  config.r_gap = pick(0, 60);
  config.aw_stall = pick(0, 60);
  config.w_stall = pick(0, 60);
  config.b_gap = pick(0, 60);
  config.interleave = pick(0, 90);
}

}  // namespace

// Directed shapes whose last pass holds more than N slots, not a multiple of N, next to a few
// controls. Every command is compared bit for bit with the model, and every dot product with the
// NumPy bound. PERF_MAC must count exactly the products inside the map, and the rate is printed.
QN_TEST(conv_wgrad_ragged) {
  Runner runner(tb, "conv_wgrad_ragged", true);
  std::vector<Shape> cases = directed_cases();
  int only = step::forced_case();
  for (size_t i = 0; i < cases.size(); i++)
    if (only < 0 || size_t(only) == i) runner.run(i, cases[i]);
  runner.finish();
}

// Random shapes, most with a ragged last pass, under random AXI latencies and stalls. Half of
// them are streamed.
QN_TEST(conv_wgrad_ragged_random) {
  Runner runner(tb, "conv_wgrad_ragged_random", false);
  std::vector<Shape> cases;
  for (int i = 0; i < 12; i++) cases.push_back(random_shape(tb));
  int only = step::forced_case();
  for (size_t i = 0; i < cases.size(); i++) {
    if (only >= 0 && size_t(only) != i) continue;
    tb.rng.seed(tb.seed * 1000033 + i);
    random_axi(tb);
    runner.run(i, cases[i]);
  }
  runner.finish();
}
