// Whole training steps of a convolution layer and a fully connected pair

#include <string>
#include <vector>

#include "qn_conv.h"
#include "qn_step.h"
#include "qn_tb.h"

using namespace step;

namespace {

// convolution layer
namespace layer {

using conv::kChannels;
using conv::kKernel;
using conv::kKernelWords;
using conv::kMapBytes;
using conv::kPad;
using conv::kSize;

constexpr int kImages = 2;
constexpr uint32_t kTaps = kKernelWords;
constexpr uint32_t kKernelElements = kTaps * 16;

constexpr uint64_t kRing = 0x00C0000000ull;
constexpr uint64_t kData = 0x00C1000000ull;
constexpr uint64_t kKernelMasterMem = kData + 0x200000;
constexpr uint64_t kKernelCopyMem = kData + 0x204000;
constexpr uint64_t kBiasMasterMem = kData + 0x206000;
constexpr uint64_t kBiasCopyMem = kData + 0x206100;
constexpr uint64_t kTableMem = kData + 0x206200;
constexpr uint64_t kZeroMem = kData + 0x206300;
constexpr uint64_t kOut = 0x00C2000000ull;
constexpr uint64_t kRecords = 0x00C3000000ull;

// per-image results, then the step results
constexpr uint64_t kOutY = 0x0;
constexpr uint64_t kOutZ = 0x8000;
constexpr uint64_t kOutE = 0x10000;
constexpr uint64_t kOutDx = 0x18000;
constexpr uint64_t kImageBytes = 0x20000;
constexpr uint64_t kOutStep = kImageBytes * kImages;
constexpr uint64_t kOutKernelGrad = kOutStep;
constexpr uint64_t kOutBiasGrad = kOutStep + 0x3000;
constexpr uint64_t kOutKernelMaster = kOutStep + 0x4000;
constexpr uint64_t kOutKernelCopy = kOutStep + 0x8000;
constexpr uint64_t kOutBiasMaster = kOutStep + 0xA000;
constexpr uint64_t kOutBiasCopy = kOutStep + 0xA100;
constexpr uint64_t kOutBytes = kOutStep + 0xA200;

inline uint64_t input_mem(int image) { return kData + uint64_t(image) * 0x8000; }
inline uint64_t target_mem(int image) { return kData + 0x100000 + uint64_t(image) * 0x8000; }
inline uint64_t image_out(int image) { return kOut + uint64_t(image) * kImageBytes; }

// scratchpad words
constexpr uint32_t kSpKernel = 0;
constexpr uint32_t kSpBiasCopy = 144;
constexpr uint32_t kSpTable = 145;
constexpr uint32_t kSpKernelGrad = 148;
constexpr uint32_t kSpBiasGradA = 436;
constexpr uint32_t kSpBiasGradB = 438;
constexpr uint32_t kSpZero = 440;
constexpr uint32_t kSpX = 448;
constexpr uint32_t kSpY = 768;
constexpr uint32_t kSpYB = 1024;
constexpr uint32_t kSpZ = 1280;
constexpr uint32_t kSpT = 1536;
constexpr uint32_t kSpE = 1792;
constexpr uint32_t kSpE2 = 2048;
constexpr uint32_t kSpEBand = 2304;
constexpr uint32_t kSpDx = 2624;
constexpr uint32_t kSpKernelMaster = kMasterRegion;
constexpr uint32_t kSpBiasMaster = kMasterRegion + 288;

constexpr uint32_t kMseScale = 0x39800000u;  // 2^-12
constexpr uint32_t kEta = 0x3C23D70Au;       // 0.01

void write_data(Harness& tb) {
  std::vector<uint16_t> map(kMapBytes / 2);
  for (int image = 0; image < kImages; image++) {
    for (auto& value : map) value = tb.random_bf16(1.0f);
    tb.write_mem(input_mem(image), map.data(), kMapBytes);
    for (auto& value : map) value = tb.random_bf16(0.5f);
    tb.write_mem(target_mem(image), map.data(), kMapBytes);
  }

  // element j = 16 tap + co in both the FP32 masters and the BF16 kernel
  std::vector<uint32_t> masters(kKernelElements);
  std::vector<uint16_t> copies(kKernelElements);
  for (uint32_t j = 0; j < kKernelElements; j++) {
    masters[j] = random_fp32(tb, 0.15f);
    copies[j] = qn_f32_to_bf16(to_float(masters[j]));
  }
  tb.write_mem(kKernelMasterMem, masters.data(), masters.size() * 4);
  tb.write_mem(kKernelCopyMem, copies.data(), copies.size() * 2);
  for (uint32_t c = 0; c < kChannels; c++) {
    masters[c] = random_fp32(tb, 0.2f);
    copies[c] = qn_f32_to_bf16(to_float(masters[c]));
  }
  tb.write_mem(kBiasMasterMem, masters.data(), 64);
  tb.write_mem(kBiasCopyMem, copies.data(), 32);

  std::vector<uint8_t> zero(64, 0);
  tb.write_mem(kZeroMem, zero.data(), zero.size());
  write_table(tb, kTableMem,
              {qn_table_entry(kSpKernelGrad, kSpKernelMaster, kSpKernel, kKernelElements, kEta),
               qn_table_entry(kSpBiasGradB, kSpBiasMaster, kSpBiasCopy, kChannels, kEta)});
}

std::vector<QnCmd> prologue() {
  return {
      qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpKernelMaster, kKernelMasterMem, kTaps * 2),
      qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kKernelCopyMem, kTaps),
      qn_load(QN_FMT_FP32, kSpBiasMaster, kBiasMasterMem, 2),
      qn_load(QN_FMT_BF16, kSpBiasCopy, kBiasCopyMem, 1),
      qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2),
      qn_load(QN_FMT_FP32, kSpZero, kZeroMem, 2),
  };
}

// One step over both images. The kernel gradient accumulates with ACC from the first band of
// the first image on, and the bias gradient alternates between two buffers to end in B.
std::vector<QnCmd> training_step() {
  using conv::band;
  using conv::map_rows;
  std::vector<QnCmd> cmds = {qn_step_begin()};
  const QnMap y{kSpY, false}, yb{kSpYB, false}, z{kSpZ, false}, t{kSpT, false};
  const QnMap e{kSpE, false}, e2{kSpE2, false}, bias{kSpBiasCopy, false};
  uint32_t chain = 0;

  for (int image = 0; image < kImages; image++) {
    uint64_t out = image_out(image);

    // forward, loss and weight gradient per band
    for (uint32_t index = 0; index < conv::kBands; index++) {
      conv::Band in = band(index);
      uint32_t out_row = index * conv::kBandRows;
      uint32_t rows = conv::kBandRows;
      cmds.push_back(map_rows(QN_OP_LOAD, kSpX, input_mem(image), in.first_row, in.rows));
      cmds.push_back(map_rows(QN_OP_LOAD, kSpT, target_mem(image), out_row, rows));
      cmds.push_back(qn_conv_fwd(in.edge, kPad, false, kSpX, kSpKernel, kSpY, kChannels,
                                 kChannels, in.rows, kSize, kKernel));
      cmds.push_back(qn_bias_add(y, bias, yb, kChannels, rows, kSize));
      cmds.push_back(qn_relu(yb, z, kChannels, rows, kSize));
      cmds.push_back(qn_mse_grad(z, t, e, kChannels, rows, kSize, kMseScale));
      cmds.push_back(qn_relu_bwd(e, yb, e2, kChannels, rows, kSize));
      cmds.push_back(qn_conv_wgrad(in.edge, kPad, kSpX, kSpE2, kSpKernelGrad, chain > 0,
                                   kChannels, kChannels, in.rows, kSize, kKernel));
      uint32_t grad_in = chain == 0 ? kSpZero : (chain % 2 ? kSpBiasGradA : kSpBiasGradB);
      uint32_t grad_out = chain % 2 ? kSpBiasGradB : kSpBiasGradA;
      cmds.push_back(qn_bias_grad(e2, QnMap{grad_in, true}, QnMap{grad_out, true}, kChannels,
                                  rows, kSize));
      cmds.push_back(map_rows(QN_OP_STORE, kSpY, out + kOutY, out_row, rows));
      cmds.push_back(map_rows(QN_OP_STORE, kSpZ, out + kOutZ, out_row, rows));
      cmds.push_back(map_rows(QN_OP_STORE, kSpE2, out + kOutE, out_row, rows));
      chain++;
    }

    // backward data from the stored error with its halo rows
    for (uint32_t index = 0; index < conv::kBands; index++) {
      conv::Band in = band(index);
      cmds.push_back(map_rows(QN_OP_LOAD, kSpEBand, out + kOutE, in.first_row, in.rows));
      cmds.push_back(qn_conv_bwd(in.edge, kKernel - 1 - kPad, false, kSpEBand, kSpKernel, kSpDx,
                                 kChannels, kChannels, in.rows, kSize, kKernel));
      cmds.push_back(map_rows(QN_OP_STORE, kSpDx, out + kOutDx, index * conv::kBandRows,
                              conv::kBandRows));
    }
  }

  // gradients, update, new weights
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpKernelGrad, kOut + kOutKernelGrad, kTaps * 2));
  cmds.push_back(qn_store(kSpBiasGradB, kOut + kOutBiasGrad, 2));
  cmds.push_back(qn_commit(kSpTable, 2));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpKernelMaster, kOut + kOutKernelMaster, kTaps * 2));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpKernel, kOut + kOutKernelCopy, kTaps));
  cmds.push_back(qn_store(kSpBiasMaster, kOut + kOutBiasMaster, 2));
  cmds.push_back(qn_store(kSpBiasCopy, kOut + kOutBiasCopy, 1));
  return cmds;
}

// kernel in memory order (tap, co) to the (COUT, CIN, K, K) order of the script
std::vector<uint16_t> kernel_for_numpy(Harness& tb) {
  std::vector<uint16_t> packed(kKernelElements), kernel(kKernelElements);
  tb.mem->read(kKernelCopyMem, packed.data(), packed.size() * 2);
  for (uint32_t co = 0; co < kChannels; co++)
    for (uint32_t tap = 0; tap < kTaps; tap++) kernel[co * kTaps + tap] = packed[tap * 16 + co];
  return kernel;
}

}  // namespace layer

}  // namespace

QN_TEST(step_conv) {
  using namespace layer;
  tb.watchdog = 4000000;
  configure(tb, kRing, 7, kRecords, 2);
  write_data(tb);
  tb.store_region(kOut, kOutBytes);
  tb.enable();

  std::vector<QnCmd> cmds = prologue();
  std::vector<QnCmd> body = training_step();
  cmds.insert(cmds.end(), body.begin(), body.end());
  tb.note(std::to_string(cmds.size()) + " commands");
  uint64_t start = tb.cycles;
  tb.push(cmds);
  tb.wait_idle_or_fail(2000000, "the training step");
  tb.note("step ran in " + std::to_string(tb.cycles - start) + " cycles");
  tb.run_model();

  uint32_t flags = tb.model->apb_read(QN_REG_H_FLAGS);
  tb.check(!(flags & QN_HF_SKIPPED), "the model skipped the step, so the test is wrong (H_FLAGS " +
                                         hex(flags) + ")");

  // dot products of the weight gradient over both images and of every backward band
  NumpyCheck numpy("step_conv");
  std::vector<uint16_t> inputs(kImages * kMapBytes / 2), errors(inputs.size());
  for (int image = 0; image < kImages; image++) {
    tb.mem->read(input_mem(image), &inputs[image * kMapBytes / 2], kMapBytes);
    tb.mem->read(image_out(image) + kOutE, &errors[image * kMapBytes / 2], kMapBytes);
  }
  std::vector<uint32_t> grad(kKernelElements), grad_order(kKernelElements);
  tb.mem->read(kOut + kOutKernelGrad, grad.data(), grad.size() * 4);
  for (uint32_t co = 0; co < kChannels; co++)
    for (uint32_t tap = 0; tap < kTaps; tap++) grad_order[co * kTaps + tap] = grad[tap * 16 + co];
  std::vector<uint32_t> map_shape = {kImages, kChannels, kSize, kSize};
  std::vector<uint32_t> kernel_shape = {kChannels, kChannels, kKernel, kKernel};
  std::string x = numpy.save("x", "<u2", map_shape, inputs.data(), inputs.size() * 2);
  std::string e = numpy.save("e", "<u2", map_shape, errors.data(), errors.size() * 2);
  std::string g = numpy.save("g", "<u4", kernel_shape, grad_order.data(), grad_order.size() * 4);
  numpy.run("conv_wgrad", x, e, g, "--pad 1 1 1 1");

  std::vector<uint16_t> kernel = kernel_for_numpy(tb);
  std::string w = numpy.save("w", "<u2", kernel_shape, kernel.data(), kernel.size() * 2);
  std::vector<uint16_t> map(kMapBytes / 2);
  for (int image = 0; image < kImages; image++) {
    std::string name = std::to_string(image);
    std::vector<uint32_t> shape = {kChannels, kSize, kSize};
    std::string ei = numpy.save("e" + name, "<u2", shape, &errors[image * kMapBytes / 2], kMapBytes);
    tb.mem->read(image_out(image) + kOutDx, map.data(), kMapBytes);
    std::string dx = numpy.save("dx" + name, "<u2", shape, map.data(), kMapBytes);
    numpy.run("conv_bwd", ei, w, dx, "--pad 1 1 1 1 --bf16-out");
    std::string xi = numpy.save("x" + name, "<u2", shape, &inputs[image * kMapBytes / 2], kMapBytes);
    tb.mem->read(image_out(image) + kOutY, map.data(), kMapBytes);
    std::string y = numpy.save("y" + name, "<u2", shape, map.data(), kMapBytes);
    numpy.run("conv_fwd", xi, w, y, "--pad 1 1 1 1 --bf16-out");
  }
  numpy.finish(tb);

  // updated masters and copies
  tb.check_all();
  check_copies(tb, kOut + kOutKernelMaster, kOut + kOutKernelCopy, kKernelElements, "kernel");
  check_copies(tb, kOut + kOutBiasMaster, kOut + kOutBiasCopy, kChannels, "bias");
  size_t moved = moved_words(tb, kOut + kOutKernelMaster, kKernelMasterMem, kKernelElements);
  tb.note(std::to_string(moved) + " of " + std::to_string(kKernelElements) + " kernel masters moved");
  tb.check(moved > kKernelElements * 9 / 10, "the kernel masters barely moved");
  expect(tb, read(tb, QN_REG_STEP_COUNT), 1, "STEP_COUNT");
  tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, "STEP_DONE not raised");
}

// fully connected pair
namespace {
namespace fc {

constexpr uint32_t kImages = 8;
constexpr uint32_t kBatches = 2;
constexpr uint32_t kIn = 32;
constexpr uint32_t kHidden = 32;
constexpr uint32_t kOutputs = 16;
constexpr uint32_t kW1Elements = kHidden * kIn;
constexpr uint32_t kW2Elements = kOutputs * kHidden;

constexpr uint64_t kRing = 0x00D0000000ull;
constexpr uint64_t kData = 0x00D1000000ull;
constexpr uint64_t kW1Master = kData + 0x10000;
constexpr uint64_t kW1Copy = kData + 0x11000;
constexpr uint64_t kW2Master = kData + 0x12000;
constexpr uint64_t kW2Copy = kData + 0x13000;
constexpr uint64_t kTableMem = kData + 0x14000;
constexpr uint64_t kOut = 0x00D2000000ull;
constexpr uint64_t kRecords = 0x00D3000000ull;

inline uint64_t input_mem(uint32_t batch) { return kData + batch * 0x1000; }
inline uint64_t target_mem(uint32_t batch) { return kData + 0x8000 + batch * 0x1000; }

// per batch: hidden, output, output error, hidden error before and after RELU_BWD
constexpr uint64_t kOutH = 0x0;
constexpr uint64_t kOutY = 0x200;
constexpr uint64_t kOutE2 = 0x400;
constexpr uint64_t kOutD1 = 0x600;
constexpr uint64_t kOutE1 = 0x800;
constexpr uint64_t kBatchBytes = 0x1000;
inline uint64_t batch_out(uint32_t batch) { return kOut + batch * kBatchBytes; }
constexpr uint64_t kOutG1 = 0x4000;
constexpr uint64_t kOutG2 = 0x6000;
constexpr uint64_t kOutW1Master = 0x8000;
constexpr uint64_t kOutW1Copy = 0xA000;
constexpr uint64_t kOutW2Master = 0xC000;
constexpr uint64_t kOutW2Copy = 0xD000;
constexpr uint64_t kOutBytes = 0xE000;

constexpr uint32_t kSpW1 = 0;
constexpr uint32_t kSpW2 = 64;
constexpr uint32_t kSpX = 96;
constexpr uint32_t kSpT = 112;
constexpr uint32_t kSpH = 120;
constexpr uint32_t kSpA = 136;
constexpr uint32_t kSpY = 152;
constexpr uint32_t kSpE2 = 168;
constexpr uint32_t kSpD1 = 176;
constexpr uint32_t kSpE1 = 192;
constexpr uint32_t kSpG1 = 208;
constexpr uint32_t kSpG2 = 336;
constexpr uint32_t kSpTable = 400;
constexpr uint32_t kSpW1Master = kMasterRegion;
constexpr uint32_t kSpW2Master = kMasterRegion + 128;

constexpr uint32_t kMseScale = 0x3C800000u;  // 2^-6
constexpr uint32_t kEta = 0x3C23D70Au;       // 0.01

void write_weights(Harness& tb, uint64_t master_mem, uint64_t copy_mem, uint32_t count, float scale) {
  std::vector<uint32_t> masters(count);
  std::vector<uint16_t> copies(count);
  for (uint32_t j = 0; j < count; j++) {
    masters[j] = random_fp32(tb, scale);
    copies[j] = qn_f32_to_bf16(to_float(masters[j]));
  }
  tb.write_mem(master_mem, masters.data(), count * 4);
  tb.write_mem(copy_mem, copies.data(), count * 2);
}

void write_data(Harness& tb) {
  for (uint32_t batch = 0; batch < kBatches; batch++) {
    std::vector<uint16_t> x(kImages * kIn), t(kImages * kOutputs);
    for (auto& value : x) value = tb.random_bf16(1.0f);
    for (auto& value : t) value = tb.random_bf16(0.5f);
    tb.write_mem(input_mem(batch), x.data(), x.size() * 2);
    tb.write_mem(target_mem(batch), t.data(), t.size() * 2);
  }
  write_weights(tb, kW1Master, kW1Copy, kW1Elements, 0.25f);
  write_weights(tb, kW2Master, kW2Copy, kW2Elements, 0.25f);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpG1, kSpW1Master, kSpW1, kW1Elements, kEta),
               qn_table_entry(kSpG2, kSpW2Master, kSpW2, kW2Elements, kEta)});
}

std::vector<QnCmd> stream() {
  std::vector<QnCmd> cmds = {
      qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpW1Master, kW1Master, kW1Elements / 8),
      qn_load(QN_FMT_BF16, kSpW1, kW1Copy, kW1Elements / 16),
      qn_load(QN_FMT_FP32, kSpW2Master, kW2Master, kW2Elements / 8),
      qn_load(QN_FMT_BF16, kSpW2, kW2Copy, kW2Elements / 16),
      qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2),
      qn_step_begin(),
  };
  const QnMap h{kSpH, false}, a{kSpA, false}, y{kSpY, true}, t{kSpT, false};
  const QnMap e2{kSpE2, false}, d1{kSpD1, false}, e1{kSpE1, false};

  for (uint32_t batch = 0; batch < kBatches; batch++) {
    uint64_t out = batch_out(batch);
    bool acc = batch > 0;
    std::vector<QnCmd> pass = {
        qn_load(QN_FMT_BF16, kSpX, input_mem(batch), kImages * kIn / 16),
        qn_load(QN_FMT_BF16, kSpT, target_mem(batch), kImages * kOutputs / 16),
        qn_fc_fwd(false, kSpW1, kSpX, kSpH, false, kImages, kIn, kHidden),
        qn_relu(h, a, 1, kImages, kHidden),
        qn_fc_fwd(true, kSpW2, kSpA, kSpY, false, kImages, kHidden, kOutputs),
        qn_mse_grad(y, t, e2, 1, kImages, kOutputs, kMseScale),
        qn_fc_bwd(false, kSpW2, kSpE2, kSpD1, false, kImages, kHidden, kOutputs),
        qn_relu_bwd(d1, h, e1, 1, kImages, kHidden),
        qn_outer(kSpE2, kSpA, kSpG2, acc, kImages, kHidden, kOutputs),
        qn_outer(kSpE1, kSpX, kSpG1, acc, kImages, kIn, kHidden),
        qn_store(kSpH, out + kOutH, kImages * kHidden / 16),
        qn_store(kSpY, out + kOutY, kImages * kOutputs / 8),
        qn_store(kSpE2, out + kOutE2, kImages * kOutputs / 16),
        qn_store(kSpD1, out + kOutD1, kImages * kHidden / 16),
        qn_store(kSpE1, out + kOutE1, kImages * kHidden / 16),
    };
    cmds.insert(cmds.end(), pass.begin(), pass.end());
  }

  std::vector<QnCmd> close = {
      qn_dma_block(QN_OP_STORE, 0, kSpG1, kOut + kOutG1, kW1Elements / 8),
      qn_store(kSpG2, kOut + kOutG2, kW2Elements / 8),
      qn_commit(kSpTable, 2),
      qn_dma_block(QN_OP_STORE, 0, kSpW1Master, kOut + kOutW1Master, kW1Elements / 8),
      qn_store(kSpW1, kOut + kOutW1Copy, kW1Elements / 16),
      qn_store(kSpW2Master, kOut + kOutW2Master, kW2Elements / 8),
      qn_store(kSpW2, kOut + kOutW2Copy, kW2Elements / 16),
  };
  cmds.insert(cmds.end(), close.begin(), close.end());
  return cmds;
}

// (rows, columns) block of memory as an array for the script
template <typename T>
std::vector<T> block(Harness& tb, uint64_t addr, uint32_t count) {
  std::vector<T> values(count);
  tb.mem->read(addr, values.data(), count * sizeof(T));
  return values;
}

}  // namespace fc
}  // namespace

QN_TEST(step_fc) {
  using namespace fc;
  tb.watchdog = 2000000;
  configure(tb, kRing, 6, kRecords, 2);
  write_data(tb);
  tb.store_region(kOut, kOutBytes);
  tb.enable();

  tb.push(stream());
  tb.wait_idle_or_fail(1000000, "the fully connected step");
  tb.run_model();
  uint32_t flags = tb.model->apb_read(QN_REG_H_FLAGS);
  tb.check(!(flags & QN_HF_SKIPPED), "the model skipped the step, so the test is wrong (H_FLAGS " +
                                         hex(flags) + ")");

  // every array result of both batches, and the gradients summed over them
  NumpyCheck numpy("step_fc");
  auto w1 = block<uint16_t>(tb, kW1Copy, kW1Elements);
  auto w2 = block<uint16_t>(tb, kW2Copy, kW2Elements);
  std::string w1_path = numpy.save("w1", "<u2", {kHidden, kIn}, w1.data(), w1.size() * 2);
  std::string w2_path = numpy.save("w2", "<u2", {kOutputs, kHidden}, w2.data(), w2.size() * 2);
  std::vector<uint16_t> all_x, all_a, all_e2, all_e1;
  for (uint32_t batch = 0; batch < kBatches; batch++) {
    std::string name = std::to_string(batch);
    uint64_t out = batch_out(batch);
    auto x = block<uint16_t>(tb, input_mem(batch), kImages * kIn);
    auto h = block<uint16_t>(tb, out + kOutH, kImages * kHidden);
    auto y = block<uint32_t>(tb, out + kOutY, kImages * kOutputs);
    auto e2 = block<uint16_t>(tb, out + kOutE2, kImages * kOutputs);
    auto d1 = block<uint16_t>(tb, out + kOutD1, kImages * kHidden);
    auto e1 = block<uint16_t>(tb, out + kOutE1, kImages * kHidden);
    std::vector<uint16_t> a(h.size());
    for (size_t i = 0; i < h.size(); i++) a[i] = (h[i] & 0x8000) || h[i] == 0 ? 0 : h[i];
    std::string x_path = numpy.save("x" + name, "<u2", {kImages, kIn}, x.data(), x.size() * 2);
    std::string a_path = numpy.save("a" + name, "<u2", {kImages, kHidden}, a.data(), a.size() * 2);
    std::string e2_path = numpy.save("e2" + name, "<u2", {kImages, kOutputs}, e2.data(), e2.size() * 2);
    numpy.run("fc_fwd", w1_path, x_path,
              numpy.save("h" + name, "<u2", {kImages, kHidden}, h.data(), h.size() * 2), "--bf16-out");
    numpy.run("fc_fwd", w2_path, a_path,
              numpy.save("y" + name, "<u4", {kImages, kOutputs}, y.data(), y.size() * 4), "");
    numpy.run("fc_bwd", w2_path, e2_path,
              numpy.save("d1" + name, "<u2", {kImages, kHidden}, d1.data(), d1.size() * 2),
              "--bf16-out");
    all_x.insert(all_x.end(), x.begin(), x.end());
    all_a.insert(all_a.end(), a.begin(), a.end());
    all_e2.insert(all_e2.end(), e2.begin(), e2.end());
    all_e1.insert(all_e1.end(), e1.begin(), e1.end());
  }
  uint32_t images = kImages * kBatches;
  auto g1 = block<uint32_t>(tb, kOut + kOutG1, kW1Elements);
  auto g2 = block<uint32_t>(tb, kOut + kOutG2, kW2Elements);
  numpy.run("outer", numpy.save("e1", "<u2", {images, kHidden}, all_e1.data(), all_e1.size() * 2),
            numpy.save("x", "<u2", {images, kIn}, all_x.data(), all_x.size() * 2),
            numpy.save("g1", "<u4", {kHidden, kIn}, g1.data(), g1.size() * 4), "");
  numpy.run("outer", numpy.save("e2", "<u2", {images, kOutputs}, all_e2.data(), all_e2.size() * 2),
            numpy.save("a", "<u2", {images, kHidden}, all_a.data(), all_a.size() * 2),
            numpy.save("g2", "<u4", {kOutputs, kHidden}, g2.data(), g2.size() * 4), "");
  numpy.finish(tb);

  tb.check_all();
  check_copies(tb, kOut + kOutW1Master, kOut + kOutW1Copy, kW1Elements, "W1");
  check_copies(tb, kOut + kOutW2Master, kOut + kOutW2Copy, kW2Elements, "W2");
  size_t moved = moved_words(tb, kOut + kOutW1Master, kW1Master, kW1Elements) +
                 moved_words(tb, kOut + kOutW2Master, kW2Master, kW2Elements);
  tb.note(std::to_string(moved) + " of " + std::to_string(kW1Elements + kW2Elements) +
          " weight masters moved");
  tb.check(moved > (kW1Elements + kW2Elements) / 2, "the weight masters barely moved");
  expect(tb, read(tb, QN_REG_STEP_COUNT), 1, "STEP_COUNT");
}
