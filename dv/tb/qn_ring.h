// Command builders and the command ring writer

#ifndef QN_RING_H
#define QN_RING_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "qn_regs.h"

struct QnCmd {
  uint64_t lo = 0;
  uint64_t hi = 0;

  // Fields are addressed with the QN_F_* pairs, e.g. cmd.set(QN_F_DMA_LEN0, 3).
  QnCmd& set(int pos, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = pos + i;
      uint64_t& word = bit < 64 ? lo : hi;
      uint64_t mask = 1ull << (bit % 64);
      word = ((value >> i) & 1) ? (word | mask) : (word & ~mask);
    }
    return *this;
  }
  uint64_t get(int pos, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = pos + i;
      uint64_t word = bit < 64 ? lo : hi;
      value |= ((word >> (bit % 64)) & 1) << i;
    }
    return value;
  }
  uint32_t opcode() const { return uint32_t(lo & 0xFF); }
  void bytes(uint8_t out[16]) const {
    for (int i = 0; i < 8; i++) {
      out[i] = uint8_t(lo >> (8 * i));
      out[8 + i] = uint8_t(hi >> (8 * i));
    }
  }
  void words(uint32_t out[4]) const {
    out[0] = uint32_t(lo);
    out[1] = uint32_t(lo >> 32);
    out[2] = uint32_t(hi);
    out[3] = uint32_t(hi >> 32);
  }
};

// Sizes below are plain counts; the builders store them less one.

inline QnCmd qn_nop() { return QnCmd().set(QN_F_OP, QN_OP_NOP); }

inline QnCmd qn_dma(uint32_t op, uint32_t fmt, uint32_t spad, uint64_t mem_addr, uint32_t words,
                    uint32_t rows, uint32_t planes, uint32_t mem_row_stride,
                    uint32_t mem_plane_stride, uint32_t spad_row_stride,
                    uint32_t spad_plane_stride) {
  QnCmd cmd;
  cmd.set(QN_F_OP, op);
  cmd.set(QN_F_DMA_FMT, fmt);
  cmd.set(QN_F_DMA_LEN0, words - 1);
  cmd.set(QN_F_DMA_SPAD, spad);
  cmd.set(QN_F_DMA_MEM, mem_addr >> 5);
  cmd.set(QN_F_DMA_LEN1, rows - 1);
  cmd.set(QN_F_DMA_LEN2, planes - 1);
  cmd.set(QN_F_DMA_MSTR1, mem_row_stride);
  cmd.set(QN_F_DMA_MSTR2, mem_plane_stride);
  cmd.set(QN_F_DMA_SSTR1, spad_row_stride);
  cmd.set(QN_F_DMA_SSTR2, spad_plane_stride);
  return cmd;
}

// contiguous transfers of whole words
inline QnCmd qn_load(uint32_t fmt, uint32_t spad, uint64_t mem_addr, uint32_t words) {
  return qn_dma(QN_OP_LOAD, fmt, spad, mem_addr, words, 1, 1, 0, 0, 0, 0);
}
inline QnCmd qn_load_cvt(uint32_t spad, uint64_t mem_addr, uint32_t words) {
  return qn_dma(QN_OP_LOAD_CVT, QN_FMT_BF16, spad, mem_addr, words, 1, 1, 0, 0, 0, 0);
}
inline QnCmd qn_store(uint32_t spad, uint64_t mem_addr, uint32_t words) {
  return qn_dma(QN_OP_STORE, 0, spad, mem_addr, words, 1, 1, 0, 0, 0, 0);
}
inline QnCmd qn_store_cvt(uint32_t spad, uint64_t mem_addr, uint32_t words) {
  return qn_dma(QN_OP_STORE_CVT, 0, spad, mem_addr, words, 1, 1, 0, 0, 0, 0);
}

// A long contiguous block becomes rows of a 2D transfer so LEN0 and LEN1 stay in range.
// Returns an empty command (opcode NOP) when the count has no such split.
inline QnCmd qn_dma_block(uint32_t op, uint32_t fmt, uint32_t spad, uint64_t mem_addr,
                          uint32_t words) {
  if (words == 0) {
    std::fprintf(stderr, "qn_dma_block: a block of zero words\n");
    std::abort();
  }
  uint32_t row = words < 64 ? words : 64;
  while (row > 1 && (words % row || words / row > 64)) row--;
  if (words % row || words / row > 64) return qn_nop();
  uint32_t beats_per_word = op == QN_OP_LOAD_CVT || op == QN_OP_STORE_CVT ? 2 : 1;
  return qn_dma(op, fmt, spad, mem_addr, row, words / row, 1, row * beats_per_word, 0, row, 0);
}

inline QnCmd qn_conv(uint32_t op, uint32_t edge, uint32_t pad, bool fp32, uint32_t a, uint32_t b,
                     uint32_t c, bool acc, uint32_t cin, uint32_t cout, uint32_t h, uint32_t w,
                     uint32_t k) {
  QnCmd cmd;
  cmd.set(QN_F_OP, op);
  cmd.set(QN_F_ARR_EDGE, edge);
  cmd.set(QN_F_ARR_PAD, pad);
  cmd.set(QN_F_ARR_FP32, fp32);
  cmd.set(QN_F_ARR_A, a);
  cmd.set(QN_F_ARR_B, b);
  cmd.set(QN_F_ARR_C, c);
  cmd.set(QN_F_ARR_ACC, acc);
  cmd.set(QN_F_CONV_CIN, cin - 1);
  cmd.set(QN_F_CONV_COUT, cout - 1);
  cmd.set(QN_F_CONV_H, h - 1);
  cmd.set(QN_F_CONV_W, w - 1);
  cmd.set(QN_F_CONV_K, k - 1);
  return cmd;
}

inline QnCmd qn_fc(uint32_t op, bool fp32, uint32_t a, uint32_t b, uint32_t c, bool acc,
                   uint32_t images, uint32_t in, uint32_t out) {
  QnCmd cmd;
  cmd.set(QN_F_OP, op);
  cmd.set(QN_F_ARR_FP32, fp32);
  cmd.set(QN_F_ARR_A, a);
  cmd.set(QN_F_ARR_B, b);
  cmd.set(QN_F_ARR_C, c);
  cmd.set(QN_F_ARR_ACC, acc);
  cmd.set(QN_F_FC_IMG, images - 1);
  cmd.set(QN_F_FC_IN, in - 1);
  cmd.set(QN_F_FC_OUT, out - 1);
  return cmd;
}

inline QnCmd qn_vec(uint32_t op, bool a_fp32, bool b_fp32, bool c_fp32, uint32_t a, uint32_t b,
                    uint32_t c, uint32_t ch, uint32_t h, uint32_t w, uint32_t imm) {
  QnCmd cmd;
  cmd.set(QN_F_OP, op);
  cmd.set(QN_F_VEC_A_FP32, a_fp32);
  cmd.set(QN_F_VEC_B_FP32, b_fp32);
  cmd.set(QN_F_VEC_C_FP32, c_fp32);
  cmd.set(QN_F_VEC_A, a);
  cmd.set(QN_F_VEC_B, b);
  cmd.set(QN_F_VEC_C, c);
  cmd.set(QN_F_VEC_CH, ch - 1);
  cmd.set(QN_F_VEC_H, h - 1);
  cmd.set(QN_F_VEC_W, w - 1);
  cmd.set(QN_F_VEC_IMM, imm);
  return cmd;
}

// per-opcode shorthands
inline QnCmd qn_conv_fwd(uint32_t edge, uint32_t pad, bool fp32, uint32_t in, uint32_t kernel,
                         uint32_t out, uint32_t cin, uint32_t cout, uint32_t h, uint32_t w,
                         uint32_t k) {
  return qn_conv(QN_OP_CONV_FWD, edge, pad, fp32, in, kernel, out, false, cin, cout, h, w, k);
}
inline QnCmd qn_conv_bwd(uint32_t edge, uint32_t pad, bool fp32, uint32_t err, uint32_t kernel,
                         uint32_t out, uint32_t cin, uint32_t cout, uint32_t h, uint32_t w,
                         uint32_t k) {
  return qn_conv(QN_OP_CONV_BWD, edge, pad, fp32, err, kernel, out, false, cin, cout, h, w, k);
}
inline QnCmd qn_conv_wgrad(uint32_t edge, uint32_t pad, uint32_t in, uint32_t err,
                           uint32_t grad, bool acc, uint32_t cin, uint32_t cout, uint32_t h,
                           uint32_t w, uint32_t k) {
  return qn_conv(QN_OP_CONV_WGRAD, edge, pad, true, in, err, grad, acc, cin, cout, h, w, k);
}
inline QnCmd qn_fc_fwd(bool fp32, uint32_t weights, uint32_t act, uint32_t out, bool acc,
                       uint32_t images, uint32_t in, uint32_t outs) {
  return qn_fc(QN_OP_FC_FWD, fp32, weights, act, out, acc, images, in, outs);
}
inline QnCmd qn_fc_bwd(bool fp32, uint32_t weights, uint32_t err, uint32_t out, bool acc,
                       uint32_t images, uint32_t in, uint32_t outs) {
  return qn_fc(QN_OP_FC_BWD, fp32, weights, err, out, acc, images, in, outs);
}
inline QnCmd qn_outer(uint32_t err, uint32_t act, uint32_t out, bool acc, uint32_t images,
                      uint32_t in, uint32_t outs) {
  return qn_fc(QN_OP_OUTER, true, err, act, out, acc, images, in, outs);
}

struct QnMap {
  uint32_t addr;
  bool fp32;
};

inline QnCmd qn_vec_op(uint32_t op, QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h,
                       uint32_t w, uint32_t imm = 0) {
  return qn_vec(op, a.fp32, b.fp32, c.fp32, a.addr, b.addr, c.addr, ch, h, w, imm);
}
inline QnCmd qn_bias_add(QnMap a, QnMap bias, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_BIAS_ADD, a, bias, c, ch, h, w);
}
inline QnCmd qn_bias_grad(QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_BIAS_GRAD, a, b, c, ch, h, w);
}
inline QnCmd qn_relu(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_RELU, a, QnMap{0, false}, c, ch, h, w);
}
inline QnCmd qn_relu_bwd(QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_RELU_BWD, a, b, c, ch, h, w);
}
inline QnCmd qn_sigmoid(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_SIGMOID, a, QnMap{0, false}, c, ch, h, w);
}
inline QnCmd qn_sigmoid_bwd(QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_SIGMOID_BWD, a, b, c, ch, h, w);
}
inline QnCmd qn_maxpool(QnMap a, QnMap mask, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_MAXPOOL, a, mask, c, ch, h, w);
}
inline QnCmd qn_maxpool_bwd(QnMap a, QnMap mask, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_MAXPOOL_BWD, a, mask, c, ch, h, w);
}
inline QnCmd qn_avgpool(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_AVGPOOL, a, QnMap{0, false}, c, ch, h, w);
}
inline QnCmd qn_avgpool_bwd(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_AVGPOOL_BWD, a, QnMap{0, false}, c, ch, h, w);
}
inline QnCmd qn_mse_grad(QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h, uint32_t w,
                         uint32_t imm) {
  return qn_vec_op(QN_OP_MSE_GRAD, a, b, c, ch, h, w, imm);
}
inline QnCmd qn_scale(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w, uint32_t imm) {
  return qn_vec_op(QN_OP_SCALE, a, QnMap{0, false}, c, ch, h, w, imm);
}
inline QnCmd qn_cvt(QnMap a, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_CVT, a, QnMap{0, false}, c, ch, h, w);
}
inline QnCmd qn_add(QnMap a, QnMap b, QnMap c, uint32_t ch, uint32_t h, uint32_t w) {
  return qn_vec_op(QN_OP_ADD, a, b, c, ch, h, w);
}

inline QnCmd qn_step_begin() { return QnCmd().set(QN_F_OP, QN_OP_STEP_BEGIN); }
inline QnCmd qn_commit(uint32_t table, uint32_t entries) {
  QnCmd cmd;
  cmd.set(QN_F_OP, QN_OP_COMMIT);
  cmd.set(QN_F_COMMIT_TABLE, table);
  cmd.set(QN_F_COMMIT_COUNT, entries - 1);
  return cmd;
}

// One RAW scratchpad word of the commit table.
inline QnCmd qn_table_entry(uint32_t grad, uint32_t master, uint32_t copy, uint32_t count,
                            uint32_t eta) {
  QnCmd entry;
  entry.set(QN_F_TAB_GRAD, grad);
  entry.set(QN_F_TAB_MASTER, master);
  entry.set(QN_F_TAB_COPY, copy);
  entry.set(QN_F_TAB_COUNT, count);
  entry.set(QN_F_TAB_ETA, eta);
  return entry;
}

// Ring writer. Memory and Apb are the harness memory model and APB requester.
template <typename Memory, typename Apb, typename Tick>
class QnRingWriter {
 public:
  QnRingWriter(Memory& mem, Apb& apb, Tick tick, uint64_t base, uint32_t log2)
      : mem_(mem), apb_(apb), tick_(tick), base_(base), log2_(log2) {}

  uint64_t base() const { return base_; }
  uint32_t size() const { return 1u << log2_; }
  uint32_t head() const { return head_; }
  uint64_t slot_addr(uint32_t index) const { return base_ + 16ull * (index & (size() - 1)); }

  // Writes the ring registers while CTRL.ENABLE is 0.
  void configure(uint32_t start_index = 0) {
    apb_.write(QN_REG_RING_BASE_LO, uint32_t(base_) & 0xFFFFFF00u);
    apb_.write(QN_REG_RING_BASE_HI, uint32_t(base_ >> 32) & 0xFF);
    apb_.write(QN_REG_RING_LOG2, log2_);
    apb_.write(QN_REG_RING_TAIL, start_index);
    apb_.write(QN_REG_RING_HEAD, start_index);
    head_ = start_index;
  }

  // for commands placed in memory by the caller
  void set_head(uint32_t index) { head_ = index & (size() - 1); }

  // Takes RING_HEAD from the block, e.g. after a soft reset.
  void resync() { head_ = apb_.read(QN_REG_RING_HEAD) & 0xFFFF; }

  // Blocks while the ring is full. Returns the ring index of the command.
  uint32_t write(const QnCmd& cmd) {
    uint32_t mask = size() - 1;
    while (((head_ + 1) & mask) == (apb_.read(QN_REG_RING_TAIL) & mask)) {
      for (int i = 0; i < 32; i++) tick_();
    }
    uint8_t bytes[16];
    cmd.bytes(bytes);
    mem_.write(slot_addr(head_), bytes, 16);
    uint32_t index = head_;
    head_ = (head_ + 1) & mask;
    return index;
  }

  void doorbell() { apb_.write(QN_REG_RING_HEAD, head_); }

  // Rings the doorbell every few commands so fetching overlaps with writing.
  void push(const std::vector<QnCmd>& cmds, uint32_t batch = 4) {
    uint32_t pending = 0;
    for (const auto& cmd : cmds) {
      uint32_t mask = size() - 1;
      if (((head_ + 1) & mask) == (apb_.read(QN_REG_RING_TAIL) & mask) && pending) {
        doorbell();
        pending = 0;
      }
      write(cmd);
      if (++pending >= batch) {
        doorbell();
        pending = 0;
      }
    }
    if (pending) doorbell();
  }

 private:
  Memory& mem_;
  Apb& apb_;
  Tick tick_;
  uint64_t base_;
  uint32_t log2_;
  uint32_t head_ = 0;
};

#endif
