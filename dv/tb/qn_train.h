// Two-convolution, two-layer fully connected network trained for train200

#ifndef QN_TRAIN_H
#define QN_TRAIN_H

#include <cmath>
#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "qn_bits.h"
#include "qn_npy.h"
#include "qn_ring.h"

namespace train {

// input 4x8x16, conv1 to 8 channels, conv2 to 4 channels (3x3, padding 1), fc1 512 to 16,
// fc2 16 to 8, ReLU after all but the last, mini-batch 4 out of 16 images
constexpr uint32_t kImages = 16, kBatch = 4, kSteps = 200;
constexpr uint32_t kIn = 4, kMid = 8, kOutCh = 4, kH = 8, kW = 16, kK = 3;
constexpr uint32_t kFeatures = kOutCh * kH * kW, kHidden = 16, kOutputs = 8;
constexpr uint32_t kEta = 0x3E000000u;  // 0.125
constexpr uint32_t kImm = 0x3D000000u;  // 2^-5, one over batch times outputs

// system memory
constexpr uint64_t kRingBase = 0x00F0000000ull;
constexpr uint64_t kDataMem = 0x00F1000000ull;
constexpr uint64_t kImagesMem = kDataMem;                // 32 words an image
constexpr uint64_t kTargetsMem = kDataMem + 0x10000;     // one FP32 word an image
constexpr uint64_t kCopiesMem = kDataMem + 0x20000;      // BF16 weights, as in the scratchpad
constexpr uint64_t kMastersMem = kDataMem + 0x40000;     // FP32 masters
constexpr uint64_t kTableMem = kDataMem + 0x80000;
constexpr uint64_t kOutputsMem = 0x00F2000000ull;        // y of every step, 128 bytes each
constexpr uint64_t kFinalMem = 0x00F3000000ull;          // masters and copies after the run
constexpr uint64_t kRecordMem = 0x00F4000000ull;

// scratchpad, batch buffers
constexpr uint32_t kSpX = 0, kSpA1 = 128, kSpA2 = 384, kSpH1 = 512, kSpY = 516, kSpT = 520;
constexpr uint32_t kSpE2 = 524, kSpD1 = 528, kSpD2 = 532, kSpD1Map = 660;
// gradients, weights and masters, in table order
constexpr uint32_t kSpGrad[4] = {1000, 1072, 1216, 2240};
constexpr uint32_t kSpCopy[4] = {2256, 2292, 2364, 2876};
constexpr uint32_t kSpMaster[4] = {6144, 6216, 6360, 7384};
constexpr uint32_t kCopyWords[4] = {36, 72, 512, 8};
constexpr uint32_t kSpTable = 2884;
constexpr uint32_t kCopyWordsTotal = 628;

inline uint32_t copy_offset(int layer) {
  uint32_t offset = 0;
  for (int i = 0; i < layer; i++) offset += kCopyWords[i];
  return offset;
}

// Weights as float32 arrays in NumPy order, each exactly a BF16 value.
struct Params {
  std::vector<float> conv1, conv2, fc1, fc2;
};

// BF16 copy words of all four layers, then the FP32 masters with the same element order
template <typename Bench>
Params write_data(Bench& tb) {
  std::vector<uint16_t> images(kImages * 32 * 16);
  for (auto& value : images) value = tb.random_bf16(1.0f);
  tb.write_mem(kImagesMem, images.data(), images.size() * 2);
  std::vector<float> targets(kImages * kOutputs);
  for (auto& value : targets) value = qn_bf16_to_f32(tb.random_bf16(0.5f));
  tb.write_mem(kTargetsMem, targets.data(), targets.size() * 4);

  Params params;
  params.conv1.resize(kMid * kIn * kK * kK);
  params.conv2.resize(kOutCh * kMid * kK * kK);
  params.fc1.resize(kHidden * kFeatures);
  params.fc2.resize(kOutputs * kHidden);
  std::vector<uint16_t> copies(kCopyWordsTotal * 16, 0);

  // kernel word (ci * K + ky) * K + kx, lane co
  auto kernel = [&](std::vector<float>& out, uint32_t cout, uint32_t cin, uint32_t base,
                    float scale) {
    for (uint32_t co = 0; co < cout; co++)
      for (uint32_t ci = 0; ci < cin; ci++)
        for (uint32_t tap = 0; tap < kK * kK; tap++) {
          uint16_t raw = tb.random_bf16(scale);
          out[(co * cin + ci) * kK * kK + tap] = qn_bf16_to_f32(raw);
          copies[(base + ci * kK * kK + tap) * 16 + co] = raw;
        }
  };
  kernel(params.conv1, kMid, kIn, copy_offset(0), 0.3f);
  kernel(params.conv2, kOutCh, kMid, copy_offset(1), 0.2f);
  for (uint32_t i = 0; i < params.fc1.size(); i++) {
    uint16_t raw = tb.random_bf16(0.06f);
    params.fc1[i] = qn_bf16_to_f32(raw);
    copies[copy_offset(2) * 16 + i] = raw;
  }
  for (uint32_t o = 0; o < kOutputs; o++)
    for (uint32_t i = 0; i < kHidden; i++) {
      uint16_t raw = tb.random_bf16(0.3f);
      params.fc2[o * kHidden + i] = qn_bf16_to_f32(raw);
      copies[(copy_offset(3) + o) * 16 + i] = raw;
    }
  tb.write_mem(kCopiesMem, copies.data(), copies.size() * 2);

  std::vector<float> masters(kCopyWordsTotal * 16);
  for (size_t i = 0; i < copies.size(); i++) masters[i] = qn_bf16_to_f32(copies[i]);
  tb.write_mem(kMastersMem, masters.data(), masters.size() * 4);

  uint8_t table[4 * 32] = {};
  for (int layer = 0; layer < 4; layer++)
    qn_table_entry(kSpGrad[layer], kSpMaster[layer], kSpCopy[layer], kCopyWords[layer] * 16,
                   kEta)
        .bytes(table + 32 * layer);
  tb.write_mem(kTableMem, table, sizeof table);
  return params;
}

// one transfer per layer, because the totals have no split into DMA rows
inline std::vector<QnCmd> prologue() {
  std::vector<QnCmd> cmds;
  for (int layer = 0; layer < 4; layer++) {
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpCopy[layer],
                                kCopiesMem + 32ull * copy_offset(layer), kCopyWords[layer]));
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster[layer],
                                kMastersMem + 64ull * copy_offset(layer), 2 * kCopyWords[layer]));
  }
  cmds.push_back(qn_load(QN_FMT_RAW, kSpTable, kTableMem, 4));
  return cmds;
}

inline std::vector<QnCmd> step(uint32_t index) {
  uint32_t first = (index * kBatch) % kImages;
  std::vector<QnCmd> cmds = {
      qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpX, kImagesMem + first * 1024ull, 32 * kBatch),
      qn_load(QN_FMT_FP32, kSpT, kTargetsMem + first * 32ull, kBatch),
      qn_step_begin(),
  };

  // forward
  for (uint32_t n = 0; n < kBatch; n++)
    cmds.push_back(qn_conv_fwd(0xF, 1, false, kSpX + 32 * n, kSpCopy[0], kSpA1 + 64 * n, kIn, kMid,
                               kH, kW, kK));
  cmds.push_back(qn_relu({kSpA1, false}, {kSpA1, false}, kMid * kBatch, kH, kW));
  for (uint32_t n = 0; n < kBatch; n++)
    cmds.push_back(qn_conv_fwd(0xF, 1, false, kSpA1 + 64 * n, kSpCopy[1], kSpA2 + 32 * n, kMid,
                               kOutCh, kH, kW, kK));
  cmds.push_back(qn_relu({kSpA2, false}, {kSpA2, false}, kOutCh * kBatch, kH, kW));
  cmds.push_back(qn_fc_fwd(false, kSpCopy[2], kSpA2, kSpH1, false, kBatch, kFeatures, kHidden));
  cmds.push_back(qn_relu({kSpH1, false}, {kSpH1, false}, 1, kBatch, kHidden));
  cmds.push_back(qn_fc_fwd(true, kSpCopy[3], kSpH1, kSpY, false, kBatch, kHidden, kOutputs));
  cmds.push_back(qn_store(kSpY, kOutputsMem + 128ull * index, kBatch));

  // loss gradient and the fully connected layers
  cmds.push_back(qn_mse_grad({kSpY, true}, {kSpT, true}, {kSpE2, false}, 1, kBatch, kOutputs, kImm));
  cmds.push_back(qn_outer(kSpE2, kSpH1, kSpGrad[3], false, kBatch, kHidden, kOutputs));
  cmds.push_back(qn_fc_bwd(false, kSpCopy[3], kSpE2, kSpD1, false, kBatch, kHidden, kOutputs));
  cmds.push_back(qn_relu_bwd({kSpD1, false}, {kSpH1, false}, {kSpD1, false}, 1, kBatch, kHidden));
  cmds.push_back(qn_outer(kSpD1, kSpA2, kSpGrad[2], false, kBatch, kFeatures, kHidden));
  cmds.push_back(qn_fc_bwd(false, kSpCopy[2], kSpD1, kSpD2, false, kBatch, kFeatures, kHidden));
  cmds.push_back(qn_relu_bwd({kSpD2, false}, {kSpA2, false}, {kSpD2, false}, kOutCh * kBatch, kH,
                             kW));

  // convolutions
  for (uint32_t n = 0; n < kBatch; n++) {
    cmds.push_back(qn_conv_wgrad(0xF, 1, kSpA1 + 64 * n, kSpD2 + 32 * n, kSpGrad[1], n > 0, kMid,
                                 kOutCh, kH, kW, kK));
    cmds.push_back(qn_conv_bwd(0xF, 1, false, kSpD2 + 32 * n, kSpCopy[1], kSpD1Map + 64 * n, kMid,
                               kOutCh, kH, kW, kK));
  }
  cmds.push_back(qn_relu_bwd({kSpD1Map, false}, {kSpA1, false}, {kSpD1Map, false}, kMid * kBatch,
                             kH, kW));
  for (uint32_t n = 0; n < kBatch; n++)
    cmds.push_back(qn_conv_wgrad(0xF, 1, kSpX + 32 * n, kSpD1Map + 64 * n, kSpGrad[0], n > 0, kIn,
                                 kMid, kH, kW, kK));
  cmds.push_back(qn_commit(kSpTable, 4));
  return cmds;
}

inline std::vector<QnCmd> epilogue() {
  std::vector<QnCmd> cmds;
  for (int layer = 0; layer < 4; layer++) {
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpMaster[layer],
                                kFinalMem + 64ull * copy_offset(layer), 2 * kCopyWords[layer]));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpCopy[layer],
                                kFinalMem + 0x10000 + 32ull * copy_offset(layer),
                                kCopyWords[layer]));
  }
  return cmds;
}

// The loss whose gradient MSE_GRAD forms, (IMM / 2) sum (y - t)^2, from the stored outputs.
template <typename Read>
std::vector<double> losses(Read read, uint32_t steps) {
  std::vector<double> out;
  for (uint32_t index = 0; index < steps; index++) {
    uint32_t first = (index * kBatch) % kImages;
    double sum = 0;
    for (uint32_t n = 0; n < kBatch; n++)
      for (uint32_t o = 0; o < kOutputs; o++) {
        float y, t;
        read(kOutputsMem + 128ull * index + 32 * n + 4 * o, &y, 4);
        read(kTargetsMem + 32ull * (first + n) + 4 * o, &t, 4);
        sum += (double(y) - t) * (double(y) - t);
      }
    out.push_back(0.5 / 32.0 * sum);
  }
  return out;
}

// Writes the NumPy inputs and runs dv/numpy/qn_train.py. Returns the command on failure.
template <typename Read>
std::string numpy_check(const std::string& dir, const Params& params, Read read,
                        const std::vector<double>& curve) {
  std::vector<float> images(kImages * kIn * kH * kW), targets(kImages * kOutputs);
  for (uint32_t n = 0; n < kImages; n++)
    for (uint32_t i = 0; i < kIn * kH * kW; i++) {
      uint16_t raw;
      read(kImagesMem + 1024ull * n + 2 * i, &raw, 2);
      images[n * kIn * kH * kW + i] = qn_bf16_to_f32(raw);
    }
  read(kTargetsMem, targets.data(), targets.size() * 4);
  write_npy(dir + "/conv1.npy", "<f4", {kMid, kIn, kK, kK}, params.conv1.data(),
            params.conv1.size() * 4);
  write_npy(dir + "/conv2.npy", "<f4", {kOutCh, kMid, kK, kK}, params.conv2.data(),
            params.conv2.size() * 4);
  write_npy(dir + "/fc1.npy", "<f4", {kHidden, kFeatures}, params.fc1.data(), params.fc1.size() * 4);
  write_npy(dir + "/fc2.npy", "<f4", {kOutputs, kHidden}, params.fc2.data(), params.fc2.size() * 4);
  write_npy(dir + "/images.npy", "<f4", {kImages, kIn, kH, kW}, images.data(), images.size() * 4);
  write_npy(dir + "/targets.npy", "<f4", {kImages, kOutputs}, targets.data(), targets.size() * 4);
  write_npy(dir + "/losses.npy", "<f8", {uint32_t(curve.size())}, curve.data(), curve.size() * 8);
  std::string command = "python3 dv/numpy/qn_train.py check " + dir +
                        " --eta 0.125 --imm 0.03125 --rtol 0.1";
  return system(command.c_str()) == 0 ? "" : command;
}

}  // namespace train

// One training step of a 16-to-16 channel 3x3 layer on 32x32 maps over 16 images: forward, MSE
// gradient, weight gradient accumulated over the images, backward data, COMMIT. The input and
// forward buffers alternate between two sets, so image i + 1 can start while image i finishes
// its backward passes.
namespace util {

constexpr uint32_t kImages = 16, kChannels = 16, kSize = 32, kK = 3;
constexpr uint32_t kMapWords = kChannels * kSize * 2, kKernelWords = kChannels * kK * kK;
constexpr uint32_t kElements = kKernelWords * 16;
constexpr uint32_t kSpX[2] = {0, 1024}, kSpY[2] = {2048, 3072}, kSpTarget = 4096;
constexpr uint32_t kSpKernel = 5120, kSpGrad = 5264, kSpTable = 5552, kSpMaster = 6144;
constexpr uint64_t kRingBase = 0x00E0000000ull;
constexpr uint64_t kDataMem = 0x00E1000000ull;
constexpr uint64_t kTargetMem = kDataMem + 0x200000;
constexpr uint64_t kKernelMem = kDataMem + 0x400000, kMasterMem = kDataMem + 0x402000;
constexpr uint64_t kTableMem = kDataMem + 0x404000;
constexpr uint64_t kOutMem = 0x00E8000000ull;
constexpr uint64_t kRecordMem = 0x00EF000000ull;
constexpr uint32_t kMseScale = 0x39800000u;  // 2^-12
constexpr uint32_t kEta = 0x3C23D70Au;       // 0.01

// images, targets, kernel with its FP32 masters, table
template <typename Bench>
void write_data(Bench& tb) {
  std::vector<uint16_t> map(kMapWords * 16);
  for (uint32_t image = 0; image < kImages; image++) {
    for (auto& value : map) value = tb.random_bf16(1.0f);
    tb.write_mem(kDataMem + uint64_t(image) * 0x10000, map.data(), map.size() * 2);
    for (auto& value : map) value = tb.random_bf16(0.5f);
    tb.write_mem(kTargetMem + uint64_t(image) * 0x10000, map.data(), map.size() * 2);
  }
  std::vector<float> masters(kElements);
  std::vector<uint16_t> kernel(kElements);
  for (uint32_t i = 0; i < kElements; i++) {
    uint32_t raw = qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(0.15f))) ^ uint32_t(tb.rng() & 0xFFFF);
    memcpy(&masters[i], &raw, 4);
    kernel[i] = qn_f32_to_bf16(masters[i]);
  }
  tb.write_mem(kKernelMem, kernel.data(), kernel.size() * 2);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  uint8_t table[32] = {};
  qn_table_entry(kSpGrad, kSpMaster, kSpKernel, kElements, kEta).bytes(table);
  tb.write_mem(kTableMem, table, sizeof table);
}

inline std::vector<QnCmd> prologue() {
  return {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kKernelMem, kKernelWords),
          qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, 2 * kKernelWords),
          qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)};
}

inline std::vector<QnCmd> step() {
  std::vector<QnCmd> cmds = {qn_step_begin()};
  for (uint32_t image = 0; image < kImages; image++) {
    uint32_t x = kSpX[image % 2], y = kSpY[image % 2];
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, x, kDataMem + uint64_t(image) * 0x10000,
                                kMapWords));
    cmds.push_back(qn_conv_fwd(0xF, 1, false, x, kSpKernel, y, kChannels, kChannels, kSize, kSize,
                               kK));
    cmds.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpTarget,
                                kTargetMem + uint64_t(image) * 0x10000, kMapWords));
    cmds.push_back(qn_mse_grad({y, false}, {kSpTarget, false}, {kSpTarget, false}, kChannels,
                               kSize, kSize, kMseScale));
    cmds.push_back(qn_conv_wgrad(0xF, 1, x, kSpTarget, kSpGrad, image > 0, kChannels, kChannels,
                                 kSize, kSize, kK));
    cmds.push_back(qn_conv_bwd(0xF, 1, false, kSpTarget, kSpKernel, y, kChannels, kChannels,
                               kSize, kSize, kK));
    cmds.push_back(qn_dma_block(QN_OP_STORE, 0, y, kOutMem + uint64_t(image) * 0x10000, kMapWords));
  }
  cmds.push_back(qn_commit(kSpTable, 1));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpMaster, kOutMem + 0x100000, 2 * kKernelWords));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpKernel, kOutMem + 0x110000, kKernelWords));
  return cmds;
}

}  // namespace util

#endif
