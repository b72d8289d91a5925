// 16-to-16-channel 3x3 layer on 32x32 maps: memory image, scratchpad plan, command streams

#ifndef QN_CONV_H
#define QN_CONV_H

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "qn_bits.h"
#include "qn_ring.h"

namespace conv {

constexpr uint32_t kChannels = 16;
constexpr uint32_t kSize = 32;
constexpr uint32_t kKernel = 3;
constexpr uint32_t kPad = 1;
constexpr uint32_t kBandRows = 8;
constexpr uint32_t kBands = kSize / kBandRows;
constexpr uint32_t kRowWords = 2;
constexpr uint32_t kRowBeats = 2;
constexpr uint32_t kMapBytes = kChannels * kSize * kSize * 2;
constexpr uint32_t kKernelWords = kChannels * kKernel * kKernel;

// system memory
constexpr uint64_t kRingBase = 0x8000000000ull;
constexpr uint64_t kDataBase = 0x1234000000ull;
constexpr uint64_t kKernelMem = kDataBase + 0x200000;
constexpr uint64_t kBiasMasterMem = kDataBase + 0x202000;
constexpr uint64_t kBiasCopyMem = kDataBase + 0x202100;
constexpr uint64_t kTableMem = kDataBase + 0x202200;
constexpr uint64_t kZeroMem = kDataBase + 0x202300;
constexpr uint64_t kOutputMem = kDataBase + 0x400000;
constexpr uint64_t kRecordBase = kDataBase + 0x800000;
constexpr uint32_t kRecordLog2 = 3;
constexpr uint64_t kFp32Out = kDataBase + 0xA00000;
constexpr uint32_t kFp32OutBytes = kChannels * kSize * kSize * 4;

// per-image output block
constexpr uint64_t kOutY = 0x0;
constexpr uint64_t kOutZ = 0x8000;
constexpr uint64_t kOutE = 0x10000;
constexpr uint64_t kOutDx = 0x18000;
constexpr uint64_t kOutYCvt = 0x20000;
constexpr uint64_t kOutGrad = 0x28000;
constexpr uint64_t kOutMaster = 0x28100;
constexpr uint64_t kOutCopy = 0x28200;
constexpr uint64_t kOutputBytes = 0x28300;

inline uint64_t input_base(int image) { return kDataBase + uint64_t(image) * 0x8000; }
inline uint64_t target_base(int image) { return kDataBase + 0x100000 + uint64_t(image) * 0x8000; }
inline uint64_t output_base(int image) { return kOutputMem + uint64_t(image) * 0x40000; }

// scratchpad words
constexpr uint32_t kSpKernel = 0;
constexpr uint32_t kSpCopy = 144;
constexpr uint32_t kSpTable = 145;
constexpr uint32_t kSpZero = 146;
constexpr uint32_t kSpGradA = 148;
constexpr uint32_t kSpGradB = 150;
constexpr uint32_t kSpX = 160;
constexpr uint32_t kSpY = 480;
constexpr uint32_t kSpZ = 736;
constexpr uint32_t kSpT = 992;
constexpr uint32_t kSpE = 1248;
constexpr uint32_t kSpE2 = 1504;
constexpr uint32_t kSpEBand = 1760;
constexpr uint32_t kSpDx = 2080;
constexpr uint32_t kSpFullX = 2400;
constexpr uint32_t kSpFullY = 3424;
constexpr uint32_t kSpMaster = 6144;

// loss scale, learning rate
constexpr uint32_t kMseScale = 0x39800000u;  // 2^-12
constexpr uint32_t kEta = 0x3C23D70Au;       // 0.01

struct Band {
  uint32_t first_row;
  uint32_t rows;
  uint32_t edge;
};

// Input rows for output rows 8b..8b+7 with one halo row where the map goes on.
inline Band band(uint32_t index) {
  uint32_t out_first = index * kBandRows;
  uint32_t first = out_first == 0 ? 0 : out_first - 1;
  uint32_t last = std::min(kSize - 1, out_first + kBandRows);
  uint32_t edge = QN_EDGE_LEFT | QN_EDGE_RIGHT;
  if (index == 0) edge |= QN_EDGE_TOP;
  if (index == kBands - 1) edge |= QN_EDGE_BOTTOM;
  return {first, last - first + 1, edge};
}

// rows of a BF16 map, all channels
inline QnCmd map_rows(uint32_t op, uint32_t spad, uint64_t map, uint32_t first_row, uint32_t rows) {
  return qn_dma(op, QN_FMT_BF16, spad, map + uint64_t(first_row) * kRowWords * 32, kRowWords,
                rows, kChannels, kRowBeats, kSize * kRowBeats, kRowWords, rows * kRowWords);
}

// BF16 band widened to a packed FP32 band with rows of 128 bytes
inline QnCmd band_cvt(uint32_t spad, uint64_t mem, uint32_t rows) {
  return qn_dma(QN_OP_STORE_CVT, 0, spad, mem, kRowWords, rows, kChannels, 2 * kRowBeats,
                2 * kRowBeats * rows, kRowWords, rows * kRowWords);
}

// Bench provides rng, random_bf16() and write_mem() for the DUT, the model or both.
template <typename Bench>
void write_layer_data(Bench& tb, int images) {
  std::vector<uint16_t> map(kMapBytes / 2);
  for (int image = 0; image < images; image++) {
    for (auto& value : map) value = tb.random_bf16(1.0f);
    tb.write_mem(input_base(image), map.data(), kMapBytes);
    for (auto& value : map) value = tb.random_bf16(0.5f);
    tb.write_mem(target_base(image), map.data(), kMapBytes);
  }

  std::vector<uint16_t> kernel(kKernelWords * 16);
  for (auto& value : kernel) value = tb.random_bf16(0.15f);
  tb.write_mem(kKernelMem, kernel.data(), kernel.size() * 2);

  float master[kChannels];
  uint16_t copy[kChannels];
  for (uint32_t c = 0; c < kChannels; c++) {
    uint32_t raw = qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(0.2f))) ^ uint32_t(tb.rng() & 0xFFFF);
    memcpy(&master[c], &raw, 4);
    copy[c] = qn_f32_to_bf16(master[c]);
  }
  tb.write_mem(kBiasMasterMem, master, sizeof master);
  tb.write_mem(kBiasCopyMem, copy, sizeof copy);

  uint8_t zero[64] = {};
  tb.write_mem(kZeroMem, zero, sizeof zero);

  uint8_t entry[16];
  uint8_t table[32] = {};
  qn_table_entry(kSpGradB, kSpMaster, kSpCopy, kChannels, kEta).bytes(entry);
  memcpy(table, entry, 16);
  tb.write_mem(kTableMem, table, sizeof table);
}

// loads before the first step
inline std::vector<QnCmd> layer_prologue() {
  return {
      qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kKernelMem, kKernelWords),
      qn_load(QN_FMT_FP32, kSpMaster, kBiasMasterMem, 2),
      qn_load(QN_FMT_BF16, kSpCopy, kBiasCopyMem, 1),
      qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1),
      qn_load(QN_FMT_FP32, kSpZero, kZeroMem, 2),
  };
}

// One training step on one image. The bias gradient alternates between two FP32 buffers and
// ends in kSpGradB after the four bands, which is what the commit table names.
inline std::vector<QnCmd> layer_step(int image) {
  std::vector<QnCmd> cmds;
  uint64_t out = output_base(image);
  const QnMap y{kSpY, false}, z{kSpZ, false}, t{kSpT, false}, e{kSpE, false}, e2{kSpE2, false};
  const QnMap copy{kSpCopy, false};

  cmds.push_back(qn_step_begin());

  // forward and loss per band
  for (uint32_t index = 0; index < kBands; index++) {
    Band in = band(index);
    uint32_t out_row = index * kBandRows;
    cmds.push_back(map_rows(QN_OP_LOAD, kSpX, input_base(image), in.first_row, in.rows));
    cmds.push_back(map_rows(QN_OP_LOAD, kSpT, target_base(image), out_row, kBandRows));
    cmds.push_back(qn_conv_fwd(in.edge, kPad, false, kSpX, kSpKernel, kSpY, kChannels, kChannels,
                               in.rows, kSize, kKernel));
    cmds.push_back(qn_bias_add(y, copy, y, kChannels, kBandRows, kSize));
    cmds.push_back(qn_relu(y, z, kChannels, kBandRows, kSize));
    cmds.push_back(qn_mse_grad(z, t, e, kChannels, kBandRows, kSize, kMseScale));
    cmds.push_back(qn_relu_bwd(e, y, e2, kChannels, kBandRows, kSize));
    uint32_t grad_in = index == 0 ? kSpZero : (index % 2 ? kSpGradA : kSpGradB);
    uint32_t grad_out = index % 2 ? kSpGradB : kSpGradA;
    cmds.push_back(qn_bias_grad(e2, QnMap{grad_in, true}, QnMap{grad_out, true}, kChannels,
                                kBandRows, kSize));
    cmds.push_back(map_rows(QN_OP_STORE, kSpY, out + kOutY, out_row, kBandRows));
    cmds.push_back(map_rows(QN_OP_STORE, kSpZ, out + kOutZ, out_row, kBandRows));
    cmds.push_back(map_rows(QN_OP_STORE, kSpE2, out + kOutE, out_row, kBandRows));
    if (index == 0) cmds.push_back(band_cvt(kSpY, out + kOutYCvt, kBandRows));
  }

  // Backward data reads the stored error back with its halo rows, so each load depends on
  // stores of two bands.
  for (uint32_t index = 0; index < kBands; index++) {
    Band in = band(index);
    cmds.push_back(map_rows(QN_OP_LOAD, kSpEBand, out + kOutE, in.first_row, in.rows));
    cmds.push_back(qn_conv_bwd(in.edge, kKernel - 1 - kPad, false, kSpEBand, kSpKernel, kSpDx,
                               kChannels, kChannels, in.rows, kSize, kKernel));
    cmds.push_back(map_rows(QN_OP_STORE, kSpDx, out + kOutDx, index * kBandRows, kBandRows));
  }

  cmds.push_back(qn_store(kSpGradB, out + kOutGrad, 2));
  cmds.push_back(qn_commit(kSpTable, 1));
  cmds.push_back(qn_store(kSpMaster, out + kOutMaster, 2));
  cmds.push_back(qn_store(kSpCopy, out + kOutCopy, 1));
  return cmds;
}

inline std::vector<QnCmd> forward_fp32() {
  std::vector<QnCmd> cmds = layer_prologue();
  cmds.push_back(map_rows(QN_OP_LOAD, kSpFullX, input_base(0), 0, kSize));
  cmds.push_back(qn_conv_fwd(0xF, kPad, true, kSpFullX, kSpKernel, kSpFullY, kChannels, kChannels,
                             kSize, kSize, kKernel));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpFullY, kFp32Out, kFp32OutBytes / 32));
  return cmds;
}

inline std::vector<QnCmd> speed_setup() {
  std::vector<QnCmd> cmds = layer_prologue();
  cmds.push_back(map_rows(QN_OP_LOAD, kSpFullX, input_base(0), 0, kSize));
  return cmds;
}

inline std::vector<QnCmd> speed_body(int repeats) {
  std::vector<QnCmd> cmds;
  for (int i = 0; i < repeats; i++)
    cmds.push_back(qn_conv_fwd(0xF, kPad, false, kSpFullX, kSpKernel, kSpFullY, kChannels,
                               kChannels, kSize, kSize, kKernel));
  cmds.push_back(qn_dma_block(QN_OP_STORE, 0, kSpFullY, kFp32Out, kMapBytes / 32));
  return cmds;
}

// products with both operands inside the map, for one padded full-map forward pass
inline uint64_t forward_macs() {
  uint64_t taps = 0;
  for (int o = 0; o < int(kSize); o++)
    for (int k = 0; k < int(kKernel); k++) {
      int i = o + k - int(kPad);
      if (i >= 0 && i < int(kSize)) taps++;
    }
  return taps * taps * kChannels * kChannels;
}

}  // namespace conv

#endif
