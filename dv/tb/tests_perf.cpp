// Throughput of convolution and fully connected commands from the PERF counters

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x00E0000000ull;
constexpr uint64_t kData = 0x00E1000000ull;
constexpr uint64_t kOut = 0x00E4000000ull;
constexpr uint32_t kSize = 32;
constexpr uint32_t kMapRowWords = kSize / 16;
constexpr double kSlots = double(QN_ARRAY_DIM) * QN_ARRAY_DIM;

uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

struct Counters {
  uint64_t cycles = 0;
  uint64_t busy = 0;
  uint64_t macs = 0;

  double rate() const { return cycles ? macs / (kSlots * cycles) : 0.0; }
  double busy_rate() const { return busy ? macs / (kSlots * busy) : 0.0; }
};

// Runs one command alone on an idle engine, between a CLEAR and the counter reads. Every other
// command is left out of the counters, so PERF_CYC is the command from doorbell to idle.
Counters measure(Harness& tb, const QnCmd& cmd, uint64_t expected_macs, const std::string& what) {
  tb.apb->write(QN_REG_PERF_CTRL, 1);
  tb.push({cmd});
  tb.wait_idle_or_fail(40000000, what);
  tb.run_model();

  Counters seen;
  seen.cycles = step::counter(tb, QN_REG_PERF_CYC_LO);
  seen.busy = step::counter(tb, QN_REG_PERF_BUSY_LO);
  seen.macs = step::counter(tb, QN_REG_PERF_MAC_LO);
  char text[200];
  snprintf(text, sizeof text,
           "PERF_MAC %" PRIu64 " (expected %" PRIu64 "), PERF_CYC %" PRIu64 ", PERF_BUSY %" PRIu64,
           seen.macs, expected_macs, seen.cycles, seen.busy);
  tb.check(seen.macs == expected_macs, what + ": " + text);
  tb.check(seen.busy <= seen.cycles, what + ": PERF_BUSY above PERF_CYC, " + text);
  tb.check(seen.macs <= uint64_t(kSlots) * seen.busy,
           what + ": above N^2 MACs a busy cycle, " + text);
  return seen;
}

void settle(Harness& tb, const std::vector<QnCmd>& cmds, const std::string& what) {
  tb.push(cmds);
  tb.wait_idle_or_fail(4000000, what);
  tb.run_model();
}

uint64_t same_conv_macs(uint32_t cin, uint32_t cout, uint32_t k) {
  uint64_t taps = step::valid_taps(kSize, k, (k - 1) / 2, (k - 1) / 2);
  return taps * taps * cin * cout;
}

std::vector<uint16_t> random_block(Harness& tb, size_t values, float scale) {
  std::vector<uint16_t> data(values);
  for (auto& value : data) value = tb.random_bf16(scale);
  return data;
}

template <typename T>
std::vector<T> read_block(Harness& tb, uint64_t addr, size_t count) {
  std::vector<T> values(count);
  tb.mem->read(addr, values.data(), count * sizeof(T));
  return values;
}

// The kernel and its FP32 gradient hold (ci, ky, kx, co) in memory for 16 output channels, and
// the reference script wants (co, ci, ky, kx).
template <typename T>
std::vector<T> channels_first(const std::vector<T>& values, uint32_t cin, uint32_t k) {
  std::vector<T> out(values.size());
  for (uint32_t co = 0; co < 16; co++)
    for (uint32_t position = 0; position < cin * k * k; position++)
      out[size_t(co) * cin * k * k + position] = values[size_t(position) * 16 + co];
  return out;
}

}  // namespace

// CONV_FWD and CONV_BWD of a 16-to-16 channel layer on 32x32 maps with 'same' padding

namespace {

constexpr uint32_t kChannels = 16;
constexpr uint32_t kMapWords = kChannels * kSize * kMapRowWords;
constexpr uint32_t kSpX = 0;
constexpr uint32_t kSpE = 1024;
constexpr uint32_t kSpKernel = 2048;
constexpr uint32_t kSpY = 3072;
constexpr uint32_t kSpDx = 4096;
constexpr uint64_t kMemX = kData;
constexpr uint64_t kMemE = kData + 0x10000;
constexpr uint64_t kOutStride = 0x20000;

// CONV_BWD at K = 3 measured 0.954 at N = 4 and 0.909 at N = 16 (seed 1) before the transposer
// rework. The floor is that less 0.02, so the rework may not cost the 3x3 layer.
constexpr double kBackwardK3Floor = QN_ARRAY_DIM == 4 ? 0.934 : 0.889;

}  // namespace

QN_TEST(perf_conv_bwd_large_k) {
  tb.watchdog = 400000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  step::NumpyCheck numpy("perf_conv_bwd_large_k");

  auto x = random_block(tb, kMapWords * 16, 1.0f);
  auto e = random_block(tb, kMapWords * 16, 1.0f);
  tb.write_mem(kMemX, x.data(), x.size() * 2);
  tb.write_mem(kMemE, e.data(), e.size() * 2);
  settle(tb,
         {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpX, kMemX, kMapWords),
          qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpE, kMemE, kMapWords)},
         "the map loads");
  std::string x_path = numpy.save("x", "<u2", {kChannels, kSize, kSize}, x.data(), x.size() * 2);
  std::string e_path = numpy.save("e", "<u2", {kChannels, kSize, kSize}, e.data(), e.size() * 2);

  std::vector<std::string> misses;
  const uint32_t kernels[] = {3, 5, 7};
  for (uint32_t index = 0; index < 3; index++) {
    uint32_t k = kernels[index];
    uint32_t pad = (k - 1) / 2;
    uint32_t kernel_words = kChannels * k * k;
    uint64_t kernel_mem = kData + 0x20000 + 0x10000ull * index;
    uint64_t out = kOut + kOutStride * index;
    auto kernel = random_block(tb, kernel_words * 16, 0.15f);
    tb.write_mem(kernel_mem, kernel.data(), kernel.size() * 2);
    tb.store_region(out, 2ull * kMapWords * 32);
    settle(tb, {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kernel_mem, kernel_words)},
           "the kernel load");

    // forward and backward data of the same layer
    uint64_t macs = same_conv_macs(kChannels, kChannels, k);
    std::string shape = "K " + std::to_string(k);
    Counters forward = measure(tb,
                               qn_conv_fwd(0xF, pad, false, kSpX, kSpKernel, kSpY, kChannels,
                                           kChannels, kSize, kSize, k),
                               macs, "CONV_FWD " + shape);
    settle(tb, {qn_dma_block(QN_OP_STORE, 0, kSpY, out, kMapWords)}, "the forward store");
    Counters backward = measure(tb,
                                qn_conv_bwd(0xF, k - 1 - pad, false, kSpE, kSpKernel, kSpDx,
                                            kChannels, kChannels, kSize, kSize, k),
                                macs, "CONV_BWD " + shape);
    settle(tb, {qn_dma_block(QN_OP_STORE, 0, kSpDx, out + kMapWords * 32, kMapWords)},
           "the backward store");

    auto report = [&](const char* name, const Counters& seen) {
      tb.note(std::string(name) + " " + shape + ": " + std::to_string(seen.macs) + " MACs, " +
              std::to_string(seen.cycles) + " PERF_CYC, " + std::to_string(seen.busy) +
              " PERF_BUSY, rate " + step::fixed(seen.rate()) + " (" + step::fixed(seen.busy_rate()) +
              " over PERF_BUSY)");
    };
    report("CONV_FWD", forward);
    report("CONV_BWD", backward);
    double ratio = backward.rate() / forward.rate();
    tb.note("CONV_BWD / CONV_FWD at " + shape + ": " + step::fixed(ratio));
    if (k == 3 && backward.rate() < kBackwardK3Floor)
      misses.push_back("CONV_BWD K 3 rate " + step::fixed(backward.rate()) + " below " +
                       step::fixed(kBackwardK3Floor));
    if (k > 3 && ratio < 0.8)
      misses.push_back("CONV_BWD " + shape + " at " + step::fixed(ratio) + " of the CONV_FWD rate");

    // every output against the float64 reference
    std::string tag = std::to_string(k);
    std::string w_path =
        numpy.save("w" + tag, "<u2", {kChannels, kChannels, k, k},
                   channels_first(kernel, kChannels, k).data(), kernel.size() * 2);
    std::string pads = std::to_string(pad) + " " + std::to_string(pad) + " " +
                       std::to_string(pad) + " " + std::to_string(pad);
    auto y = read_block<uint16_t>(tb, out, kMapWords * 16);
    auto dx = read_block<uint16_t>(tb, out + kMapWords * 32, kMapWords * 16);
    numpy.run("conv_fwd", x_path, w_path,
              numpy.save("y" + tag, "<u2", {kChannels, kSize, kSize}, y.data(), y.size() * 2),
              "--pad " + pads + " --bf16-out");
    numpy.run("conv_bwd", e_path, w_path,
              numpy.save("dx" + tag, "<u2", {kChannels, kSize, kSize}, dx.data(), dx.size() * 2),
              "--pad " + pads + " --bf16-out");
  }

  tb.check_all();
  numpy.finish(tb);
  std::string failed;
  for (const auto& miss : misses) failed += (failed.empty() ? "" : ", ") + miss;
  tb.check(misses.empty(), failed);
}

// CONV_WGRAD rates for a few input channel counts

QN_TEST(perf_conv_wgrad) {
  constexpr uint32_t kOutputs = 16;
  constexpr uint32_t kSpInput = 0;
  constexpr uint32_t kSpError = 1536;
  constexpr uint32_t kSpGrad = 2560;
  tb.watchdog = 400000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  step::NumpyCheck numpy("perf_conv_wgrad");

  auto error = random_block(tb, kOutputs * kSize * kSize, 1.0f);
  tb.write_mem(kData, error.data(), error.size() * 2);
  uint32_t error_words = kOutputs * kSize * kMapRowWords;
  settle(tb, {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpError, kData, error_words)},
         "the error load");
  std::string e_path =
      numpy.save("e", "<u2", {kOutputs, kSize, kSize}, error.data(), error.size() * 2);

  int index = 0;
  for (uint32_t cin : {3u, 8u, 24u})
    for (uint32_t k : {3u, 5u}) {
      uint32_t pad = (k - 1) / 2;
      uint32_t input_words = cin * kSize * kMapRowWords;
      uint32_t grad_words = 2 * cin * k * k;
      uint64_t input_mem = kData + 0x10000 + 0x10000ull * index;
      uint64_t out = kOut + 0x10000ull * index;
      std::string shape = "CIN " + std::to_string(cin) + " K " + std::to_string(k);
      auto input = random_block(tb, size_t(cin) * kSize * kSize, 1.0f);
      tb.write_mem(input_mem, input.data(), input.size() * 2);
      tb.store_region(out, grad_words * 32ull);
      settle(tb, {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpInput, input_mem, input_words)},
             "the input load");

      Counters seen = measure(tb,
                              qn_conv_wgrad(0xF, pad, kSpInput, kSpError, kSpGrad, false, cin,
                                            kOutputs, kSize, kSize, k),
                              same_conv_macs(cin, kOutputs, k), "CONV_WGRAD " + shape);
      settle(tb, {qn_dma_block(QN_OP_STORE, 0, kSpGrad, out, grad_words)}, "the gradient store");
      tb.note("CONV_WGRAD " + shape + ": " + std::to_string(seen.macs) + " MACs, " +
              std::to_string(seen.cycles) + " PERF_CYC, " + std::to_string(seen.busy) +
              " PERF_BUSY, rate " + step::fixed(seen.rate()) + " (" + step::fixed(seen.busy_rate()) +
              " over PERF_BUSY)");
      tb.check(seen.rate() > 0.0, "CONV_WGRAD " + shape + " made no progress");

      std::string tag = std::to_string(index);
      std::string pads = std::to_string(pad) + " " + std::to_string(pad) + " " +
                         std::to_string(pad) + " " + std::to_string(pad);
      auto grad = channels_first(read_block<uint32_t>(tb, out, size_t(grad_words) * 8), cin, k);
      numpy.run("conv_wgrad",
                numpy.save("x" + tag, "<u2", {cin, kSize, kSize}, input.data(), input.size() * 2),
                e_path, numpy.save("g" + tag, "<u4", {kOutputs, cin, k, k}, grad.data(),
                                   grad.size() * 4),
                "--pad " + pads);
      index++;
    }

  tb.check_all();
  numpy.finish(tb);
}

// A fully connected training step, measured one command at a time

namespace {

struct FcLayers {
  uint32_t in, hidden, outputs, images;
};

// scratchpad words handed out in order
struct Arena {
  uint32_t next = 0;
  uint32_t take(uint32_t words) {
    uint32_t at = next;
    next += words;
    return at;
  }
};

struct Measured {
  std::string name;
  Counters seen;
};

}  // namespace

QN_TEST(perf_fc_step) {
  constexpr uint32_t kMseScale = 0x3C800000u;  // 2^-6
  constexpr uint32_t kBlockSlots = 4 * QN_ARRAY_DIM;
  tb.watchdog = 40000000;
  tb.setup_ring(kRing, 6);
  tb.enable();
  step::NumpyCheck numpy("perf_fc_step");

  uint64_t memory = kData;
  uint64_t out_memory = kOut;
  auto place = [](uint64_t& cursor, uint64_t bytes) {
    uint64_t at = cursor;
    cursor += (bytes + 0xFFF) & ~0xFFFull;
    return at;
  };

  const FcLayers layers[] = {{256, 64, 16, 16}, {32, 32, 16, 8}};
  for (const FcLayers& l : layers) {
    std::string label = std::to_string(l.in) + "-" + std::to_string(l.hidden) + "-" +
                        std::to_string(l.outputs) + " x" + std::to_string(l.images);
    tb.note("layers " + label);
    Arena arena;
    uint32_t in_words = ceil_div(l.in, 16), hidden_words = ceil_div(l.hidden, 16);
    uint32_t out_words = ceil_div(l.outputs, 16);
    uint32_t sp_w1 = arena.take(l.hidden * in_words), sp_w2 = arena.take(l.outputs * hidden_words);
    uint32_t sp_x = arena.take(l.images * in_words), sp_t = arena.take(l.images * out_words);
    uint32_t sp_h = arena.take(l.images * hidden_words), sp_a = arena.take(l.images * hidden_words);
    uint32_t sp_y = arena.take(l.images * 2 * out_words);
    uint32_t sp_e2 = arena.take(l.images * out_words);
    uint32_t sp_d1 = arena.take(l.images * hidden_words);
    uint32_t sp_d1_fp32 = arena.take(l.images * 2 * hidden_words);
    uint32_t sp_e1 = arena.take(l.images * hidden_words);
    uint32_t sp_g2 = arena.take(l.outputs * 2 * hidden_words);
    uint32_t sp_g1 = arena.take(l.hidden * 2 * in_words);
    tb.check(arena.next <= 6144, "the layers of " + label + " do not fit the data region");

    // operands, targets and the gradients the OUTER commands add to
    auto w1 = random_block(tb, size_t(l.hidden) * l.in, 0.1f);
    auto w2 = random_block(tb, size_t(l.outputs) * l.hidden, 0.25f);
    auto x = random_block(tb, size_t(l.images) * l.in, 1.0f);
    auto t = random_block(tb, size_t(l.images) * l.outputs, 0.5f);
    std::vector<uint32_t> g1(size_t(l.hidden) * l.in), g2(size_t(l.outputs) * l.hidden);
    for (auto& value : g1) value = step::random_fp32(tb, 0.5f);
    for (auto& value : g2) value = step::random_fp32(tb, 0.5f);
    uint64_t mem_w1 = place(memory, w1.size() * 2), mem_w2 = place(memory, w2.size() * 2);
    uint64_t mem_x = place(memory, x.size() * 2), mem_t = place(memory, t.size() * 2);
    uint64_t mem_g1 = place(memory, g1.size() * 4), mem_g2 = place(memory, g2.size() * 4);
    tb.write_mem(mem_w1, w1.data(), w1.size() * 2);
    tb.write_mem(mem_w2, w2.data(), w2.size() * 2);
    tb.write_mem(mem_x, x.data(), x.size() * 2);
    tb.write_mem(mem_t, t.data(), t.size() * 2);
    tb.write_mem(mem_g1, g1.data(), g1.size() * 4);
    tb.write_mem(mem_g2, g2.data(), g2.size() * 4);
    settle(tb,
           {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_w1, mem_w1, l.hidden * in_words),
            qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_w2, mem_w2, l.outputs * hidden_words),
            qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_x, mem_x, l.images * in_words),
            qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_t, mem_t, l.images * out_words),
            qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, sp_g1, mem_g1, l.hidden * 2 * in_words),
            qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, sp_g2, mem_g2, l.outputs * 2 * hidden_words)},
           "the operand loads of " + label);

    // the step, one command at a time
    const QnMap h{sp_h, false}, a{sp_a, false}, y{sp_y, true}, tm{sp_t, false};
    const QnMap e2{sp_e2, false}, d1{sp_d1, false}, e1{sp_e1, false};
    uint64_t fc1 = uint64_t(l.images) * l.in * l.hidden;
    uint64_t fc2 = uint64_t(l.images) * l.hidden * l.outputs;
    std::vector<Measured> step;
    auto run = [&](const std::string& name, const QnCmd& cmd, uint64_t macs) {
      step.push_back({name, measure(tb, cmd, macs, name + " of " + label)});
      return step.back().seen;
    };
    run("FC_FWD 1", qn_fc_fwd(false, sp_w1, sp_x, sp_h, false, l.images, l.in, l.hidden), fc1);
    run("RELU", qn_relu(h, a, 1, l.images, l.hidden), 0);
    run("FC_FWD 2", qn_fc_fwd(true, sp_w2, sp_a, sp_y, false, l.images, l.hidden, l.outputs), fc2);
    run("MSE_GRAD", qn_mse_grad(y, tm, e2, 1, l.images, l.outputs, kMseScale), 0);
    Counters bwd_bf16 = run(
        "FC_BWD BF16", qn_fc_bwd(false, sp_w2, sp_e2, sp_d1, false, l.images, l.hidden, l.outputs),
        fc2);
    Counters bwd_fp32 = measure(
        tb, qn_fc_bwd(true, sp_w2, sp_e2, sp_d1_fp32, false, l.images, l.hidden, l.outputs), fc2,
        "FC_BWD FP32 of " + label);
    run("RELU_BWD", qn_relu_bwd(d1, h, e1, 1, l.images, l.hidden), 0);
    run("OUTER 2 ACC", qn_outer(sp_e2, sp_a, sp_g2, true, l.images, l.hidden, l.outputs), fc2);
    run("OUTER 1 ACC", qn_outer(sp_e1, sp_x, sp_g1, true, l.images, l.in, l.hidden), fc1);

    // every result goes to memory for the model comparison and the reference script
    std::vector<uint64_t> results;
    std::vector<QnCmd> stores;
    for (const auto& [spad, words] : std::vector<std::pair<uint32_t, uint32_t>>{
             {sp_h, l.images * hidden_words},
             {sp_a, l.images * hidden_words},
             {sp_y, l.images * 2 * out_words},
             {sp_e2, l.images * out_words},
             {sp_d1, l.images * hidden_words},
             {sp_d1_fp32, l.images * 2 * hidden_words},
             {sp_e1, l.images * hidden_words},
             {sp_g2, l.outputs * 2 * hidden_words},
             {sp_g1, l.hidden * 2 * in_words}}) {
      results.push_back(place(out_memory, words * 32ull));
      tb.store_region(results.back(), words * 32ull);
      stores.push_back(qn_dma_block(QN_OP_STORE, 0, spad, results.back(), words));
    }
    settle(tb, stores, "the result stores of " + label);

    uint64_t step_cycles = 0, step_busy = 0;
    for (const auto& command : step) {
      step_cycles += command.seen.cycles;
      step_busy += command.seen.busy;
      tb.note("  " + command.name + ": " + std::to_string(command.seen.cycles) + " PERF_CYC, " +
              std::to_string(command.seen.busy) + " PERF_BUSY, rate " +
              step::fixed(command.seen.rate()));
    }
    tb.note("  FC_BWD FP32: " + std::to_string(bwd_fp32.cycles) + " PERF_CYC, " +
            std::to_string(bwd_fp32.busy) + " PERF_BUSY, rate " + step::fixed(bwd_fp32.rate()));
    // The step with FP32 output swaps one FC_BWD for the other.
    int64_t fp32_loss = int64_t(bwd_fp32.cycles) - int64_t(bwd_bf16.cycles);
    uint64_t fp32_step = step_cycles + bwd_fp32.cycles - bwd_bf16.cycles;
    tb.note("  step " + std::to_string(step_cycles) + " cycles with FC_BWD BF16 and " +
            std::to_string(fp32_step) + " with FP32, which costs " + std::to_string(fp32_loss) +
            " cycles (" + step::fixed(100.0 * fp32_loss / fp32_step, 2) + "% of the step)");
    int64_t fp32_busy_loss = int64_t(bwd_fp32.busy) - int64_t(bwd_bf16.busy);
    tb.note("  array time " + std::to_string(step_busy) + " PERF_BUSY cycles with FC_BWD BF16, " +
            "FP32 output costs " + std::to_string(fp32_busy_loss) + " of them (" +
            step::fixed(100.0 * fp32_busy_loss / (step_busy + fp32_busy_loss), 2) + "%)");

    // Short FC_FWD blocks against blocks of 4N and 8N features with the same outputs and
    // images. The 8N command gives the cost of 4N features and the rest is fixed, so a command
    // of fewer features should take the fixed part plus its share. What it takes above that is
    // counted as waiting (over PERF_BUSY, which leaves out the ring fetch).
    struct Forward {
      const char* name;
      uint32_t in, outputs;
    };
    uint64_t waiting_total = 0;
    const Forward forwards[] = {{"FC_FWD 1", l.in, l.hidden}, {"FC_FWD 2", l.hidden, l.outputs}};
    for (const Forward& f : forwards) {
      if (f.in >= kBlockSlots) continue;
      Counters short_block;
      for (const auto& command : step)
        if (command.name == f.name) short_block = command.seen;
      Counters reference[2];
      for (uint32_t scale = 1; scale <= 2; scale++) {
        uint32_t features = scale * kBlockSlots;
        uint32_t words = ceil_div(features, 16);
        auto weights = random_block(tb, size_t(f.outputs) * features, 0.1f);
        auto inputs = random_block(tb, size_t(l.images) * features, 1.0f);
        uint64_t mem_weights = place(memory, weights.size() * 2);
        uint64_t mem_inputs = place(memory, inputs.size() * 2);
        uint64_t result = place(out_memory, l.images * ceil_div(f.outputs, 16) * 32ull);
        tb.write_mem(mem_weights, weights.data(), weights.size() * 2);
        tb.write_mem(mem_inputs, inputs.data(), inputs.size() * 2);
        uint32_t sp_weights = arena.next, sp_inputs = sp_weights + f.outputs * words;
        uint32_t sp_result = sp_inputs + l.images * words;
        tb.check(sp_result + l.images * ceil_div(f.outputs, 16) <= 6144,
                 "the FC_FWD reference does not fit the data region");
        settle(tb,
               {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_weights, mem_weights, f.outputs * words),
                qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, sp_inputs, mem_inputs, l.images * words)},
               "the reference loads");
        std::string name = "FC_FWD of " + std::to_string(features) + " features";
        QnCmd forward = qn_fc_fwd(false, sp_weights, sp_inputs, sp_result, false, l.images,
                                  features, f.outputs);
        reference[scale - 1] = measure(tb, forward, uint64_t(l.images) * features * f.outputs,
                                       name + " for " + label);
        tb.store_region(result, l.images * ceil_div(f.outputs, 16) * 32ull);
        settle(tb,
               {qn_dma_block(QN_OP_STORE, 0, sp_result, result,
                             l.images * ceil_div(f.outputs, 16))},
               "the reference store");
        std::string tag = label.substr(0, label.find(' ')) + "_" + std::to_string(features);
        auto seen = read_block<uint16_t>(tb, result, size_t(l.images) * f.outputs);
        numpy.run("fc_fwd",
                  numpy.save("rw" + tag, "<u2", {f.outputs, features}, weights.data(),
                             weights.size() * 2),
                  numpy.save("rx" + tag, "<u2", {l.images, features}, inputs.data(),
                             inputs.size() * 2),
                  numpy.save("ry" + tag, "<u2", {l.images, f.outputs}, seen.data(),
                             seen.size() * 2),
                  "--bf16-out");
      }
      double per_block = double(reference[1].busy) - double(reference[0].busy);
      double fixed_part = double(reference[0].busy) - per_block;
      double expected = fixed_part + per_block * f.in / kBlockSlots;
      int64_t waiting = std::llround(double(short_block.busy) - expected);
      if (waiting > 0) waiting_total += uint64_t(waiting);
      tb.note("  " + std::string(f.name) + " of " + std::to_string(f.in) + " features: " +
              std::to_string(short_block.busy) + " PERF_BUSY against " +
              std::to_string(reference[0].busy) + " at " + std::to_string(kBlockSlots) + " and " +
              std::to_string(reference[1].busy) + " at " + std::to_string(2 * kBlockSlots) +
              " features, " + std::to_string(waiting) + " cycles waiting");
    }
    tb.note("  short FC_FWD blocks wait " + std::to_string(waiting_total) + " cycles (" +
            step::fixed(100.0 * waiting_total / step_cycles, 2) + "% of the step with FC_BWD BF16, " +
            step::fixed(100.0 * waiting_total / step_busy, 2) + "% of its array time)");

    std::string prefix = label.substr(0, label.find(' ')) + "_";
    auto save16 = [&](const std::string& name, std::vector<uint32_t> shape, uint64_t addr) {
      auto values = read_block<uint16_t>(tb, addr, size_t(shape[0]) * shape[1]);
      return numpy.save(prefix + name, "<u2", shape, values.data(), values.size() * 2);
    };
    auto save32 = [&](const std::string& name, std::vector<uint32_t> shape, uint64_t addr) {
      auto values = read_block<uint32_t>(tb, addr, size_t(shape[0]) * shape[1]);
      return numpy.save(prefix + name, "<u4", shape, values.data(), values.size() * 4);
    };
    std::string w1_path = save16("w1", {l.hidden, l.in}, mem_w1);
    std::string w2_path = save16("w2", {l.outputs, l.hidden}, mem_w2);
    std::string x_path = save16("x", {l.images, l.in}, mem_x);
    std::string a_path = save16("a", {l.images, l.hidden}, results[1]);
    std::string e2_path = save16("e2", {l.images, l.outputs}, results[3]);
    numpy.run("fc_fwd", w1_path, x_path, save16("h", {l.images, l.hidden}, results[0]),
              "--bf16-out");
    numpy.run("fc_fwd", w2_path, a_path, save32("y", {l.images, l.outputs}, results[2]), "");
    numpy.run("fc_bwd", w2_path, e2_path, save16("d1", {l.images, l.hidden}, results[4]),
              "--bf16-out");
    numpy.run("fc_bwd", w2_path, e2_path, save32("d1f", {l.images, l.hidden}, results[5]), "");
    numpy.run("outer", e2_path, a_path, save32("g2", {l.outputs, l.hidden}, results[7]),
              "--init " + save32("g2i", {l.outputs, l.hidden}, mem_g2));
    numpy.run("outer", save16("e1", {l.images, l.hidden}, results[6]), x_path,
              save32("g1", {l.hidden, l.in}, results[8]),
              "--init " + save32("g1i", {l.hidden, l.in}, mem_g1));
  }

  tb.check_all();
  numpy.finish(tb);
}
