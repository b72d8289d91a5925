// Random small convolutions, each compared with the model on its own

#include <cstdio>
#include <string>

#include <cstdlib>
#include <sys/stat.h>
#include <unistd.h>

#include "qn_npy.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x0071000000ull;
constexpr uint64_t kInput = 0x0072000000ull;
constexpr uint64_t kOutput = 0x0074000000ull;

struct Shape {
  uint32_t op, cin, cout, h, w, k, pad, edge;
  bool fp32;
};

std::string describe(const Shape& s) {
  char text[160];
  snprintf(text, sizeof text,
           "%s CIN %u COUT %u H %u W %u K %u PAD %u EDGE 0x%x %s",
           s.op == QN_OP_CONV_FWD ? "CONV_FWD" : "CONV_BWD", s.cin, s.cout, s.h, s.w, s.k, s.pad,
           s.edge, s.fp32 ? "FP32" : "BF16");
  return text;
}

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

Shape random_shape(Harness& tb) {
  for (;;) {
    Shape s;
    s.op = tb.rng() % 2 ? QN_OP_CONV_FWD : QN_OP_CONV_BWD;
    s.cin = 1 + tb.rng() % 20;
    s.cout = 1 + tb.rng() % 20;
    s.h = 1 + tb.rng() % 12;
    s.w = 1 + tb.rng() % 24;
    s.k = 1 + tb.rng() % 4;
    s.pad = tb.rng() % s.k;
    s.edge = tb.rng() % 16;
    s.fp32 = tb.rng() % 2;
    uint32_t pt = s.edge & QN_EDGE_TOP ? s.pad : 0, pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
    uint32_t pl = s.edge & QN_EDGE_LEFT ? s.pad : 0, pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
    if (s.k <= s.h + pt + pb && s.k <= s.w + pl + pr) return s;
  }
}

// Unpacks the operands and the FP32 result of one case and runs dv/numpy/qn_ref.py on them.
bool numpy_agrees(Harness& tb, int index, const Shape& s, uint64_t out, uint32_t oh, uint32_t ow,
                  const uint32_t pads[4]) {
  // one folder per process, so runs in parallel do not share files
  std::string dir = "build/tb/numpy_random_n" + std::to_string(QN_ARRAY_DIM) + "_" +
                    std::to_string(getpid());
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  uint32_t in_channels = s.op == QN_OP_CONV_BWD ? s.cout : s.cin;
  uint32_t out_channels = s.op == QN_OP_CONV_BWD ? s.cin : s.cout;

  std::vector<uint16_t> map(size_t(in_channels) * s.h * s.w);
  uint32_t row_words = ceil_div(s.w, 16);
  for (uint32_t c = 0; c < in_channels; c++)
    for (uint32_t y = 0; y < s.h; y++)
      for (uint32_t x = 0; x < s.w; x++)
        tb.mem->read(kInput + 32ull * ((c * s.h + y) * row_words + x / 16) + 2 * (x % 16),
                     &map[(c * s.h + y) * s.w + x], 2);

  std::vector<uint16_t> kernel(size_t(s.cout) * s.cin * s.k * s.k);
  for (uint32_t co = 0; co < s.cout; co++)
    for (uint32_t ci = 0; ci < s.cin; ci++)
      for (uint32_t tap = 0; tap < s.k * s.k; tap++) {
        uint32_t word = (co / 16 * s.cin + ci) * s.k * s.k + tap;
        tb.mem->read(kInput + 0x10000 + 32ull * word + 2 * (co % 16),
                     &kernel[(co * s.cin + ci) * s.k * s.k + tap], 2);
      }

  std::vector<uint32_t> result(size_t(out_channels) * oh * ow);
  uint32_t out_row_words = ceil_div(ow, 8);
  for (uint32_t c = 0; c < out_channels; c++)
    for (uint32_t y = 0; y < oh; y++)
      for (uint32_t x = 0; x < ow; x++)
        tb.mem->read(out + 32ull * ((c * oh + y) * out_row_words + x / 8) + 4 * (x % 8),
                     &result[(c * oh + y) * ow + x], 4);

  write_npy(dir + "/a.npy", "<u2", {in_channels, s.h, s.w}, map.data(), map.size() * 2);
  write_npy(dir + "/w.npy", "<u2", {s.cout, s.cin, s.k, s.k}, kernel.data(), kernel.size() * 2);
  write_npy(dir + "/y.npy", "<u4", {out_channels, oh, ow}, result.data(), result.size() * 4);
  std::string command = std::string("python3 dv/numpy/qn_ref.py check ") +
                        (s.op == QN_OP_CONV_BWD ? "conv_bwd " : "conv_fwd ") + dir + "/a.npy " +
                        dir + "/w.npy " + dir + "/y.npy --pad " + std::to_string(pads[0]) + " " +
                        std::to_string(pads[1]) + " " + std::to_string(pads[2]) + " " +
                        std::to_string(pads[3]) + " > " + dir + "/case" + std::to_string(index) +
                        ".log 2>&1";
  return system(command.c_str()) == 0;
}

}  // namespace

// CONV_FWD and CONV_BWD on random shapes, stopping at the first mismatch.
QN_TEST(conv_random) {
  tb.watchdog = 40000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  std::vector<uint32_t> data(0x20000 / 4);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kInput, data.data(), data.size() * 4);

  // +keep_going lists every failing case instead of stopping at the first
  int count = 40, failed = 0;
  std::vector<Region> all_regions;
  int numpy_failed = 0;
  bool keep_going = std::string(Verilated::commandArgsPlusMatch("keep_going")) == "+keep_going";
  bool with_numpy = std::string(Verilated::commandArgsPlusMatch("no_numpy")) != "+no_numpy";
  tb.check(!with_numpy || access("dv/numpy/qn_ref.py", R_OK) == 0, "dv/numpy/qn_ref.py is missing");
  // +shape=OP,CIN,COUT,H,W,K,PAD,EDGE,FP32 runs that one case (OP 16 forward, 17 backward)
  std::string forced = Verilated::commandArgsPlusMatch("shape=");
  if (!forced.empty()) count = 1;

  for (int i = 0; i < count; i++) {
    Shape s = random_shape(tb);
    if (!forced.empty()) {
      unsigned fp32 = 0;
      sscanf(forced.c_str(), "+shape=%u,%u,%u,%u,%u,%u,%u,%u,%u", &s.op, &s.cin, &s.cout, &s.h,
             &s.w, &s.k, &s.pad, &s.edge, &fp32);
      s.fp32 = fp32;
    }
    uint32_t pt = s.edge & QN_EDGE_TOP ? s.pad : 0, pb = s.edge & QN_EDGE_BOTTOM ? s.pad : 0;
    uint32_t pl = s.edge & QN_EDGE_LEFT ? s.pad : 0, pr = s.edge & QN_EDGE_RIGHT ? s.pad : 0;
    uint32_t oh = s.h + pt + pb - s.k + 1, ow = s.w + pl + pr - s.k + 1;
    uint32_t in_channels = s.op == QN_OP_CONV_BWD ? s.cout : s.cin;
    uint32_t out_channels = s.op == QN_OP_CONV_BWD ? s.cin : s.cout;
    uint32_t a_words = in_channels * s.h * ceil_div(s.w, 16);
    uint32_t b_words = ceil_div(s.cout, 16) * s.cin * s.k * s.k;
    uint32_t c_words = out_channels * oh * ceil_div(ow, s.fp32 ? 8 : 16);
    uint32_t a = 0, b = 1024, c = 2048;
    uint64_t out = kOutput + uint64_t(i) * 0x40000;

    std::vector<QnCmd> cmds = {
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, a, kInput, a_words),
        qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, b, kInput + 0x10000, b_words),
        qn_conv(s.op, s.edge, s.pad, s.fp32, a, b, c, false, s.cin, s.cout, s.h, s.w, s.k),
        qn_dma_block(QN_OP_STORE, 0, c, out, c_words),
    };
    for (const auto& cmd : cmds)
      tb.check(cmd.opcode() != QN_OP_NOP, "no DMA split for " + describe(s));
    tb.regions.clear();
    tb.store_region(out, uint64_t(c_words) * 32);
    all_regions.push_back(tb.regions.front());
    tb.push(cmds);
    tb.wait_idle_or_fail(2000000, describe(s));
    tb.run_model();
    // FP32 results also go to the float64 reference as a second opinion (+no_numpy skips it)
    if (s.fp32 && with_numpy) {
      const uint32_t pads[4] = {pt, pb, pl, pr};
      bool agrees = numpy_agrees(tb, i, s, out, oh, ow, pads);
      tb.note("case " + std::to_string(i) + " " + describe(s) + ": NumPy " +
              (agrees ? "agrees" : "disagrees"));
      numpy_failed += !agrees;
    }

    try {
      tb.check_memory(false);
      tb.check_regs();
    } catch (const TestFailure& failure) {
      std::string text = "case " + std::to_string(i) + " (" + describe(s) + "): " + failure.what();
      if (!keep_going) throw TestFailure(text);
      tb.note("FAILED " + text);
      failed++;
    }
  }
  tb.check(numpy_failed == 0, std::to_string(numpy_failed) + " cases disagree with NumPy");
  tb.check(failed == 0, std::to_string(failed) + " of " + std::to_string(count) + " cases failed");
  tb.regions = all_regions;
  tb.check_memory();
  tb.check_axi_quiet();
}
