// Command decode and operand geometry shared by the model units
#ifndef QN_MODEL_CMD_H
#define QN_MODEL_CMD_H

#include <algorithm>
#include <cstdint>
#include <vector>

#include "qn_model.h"
#include "qn_model_fp.h"

namespace qn {

inline int ceil_div(int a, int b) { return (a + b - 1) / b; }
inline int lanes(bool fp32) { return fp32 ? 8 : 16; }

// lane access
inline uint16_t get16(const Word& word, int lane) {
  return static_cast<uint16_t>(word[2 * lane] | (word[2 * lane + 1] << 8));
}

inline void put16(Word& word, int lane, uint16_t value) {
  word[2 * lane] = static_cast<uint8_t>(value);
  word[2 * lane + 1] = static_cast<uint8_t>(value >> 8);
}

inline uint32_t get32(const Word& word, int lane) {
  uint32_t value = 0;
  for (int b = 3; b >= 0; b--) value = (value << 8) | word[4 * lane + b];
  return value;
}

inline void put32(Word& word, int lane, uint32_t value) {
  for (int b = 0; b < 4; b++) word[4 * lane + b] = static_cast<uint8_t>(value >> (8 * b));
}

inline uint64_t word_bits(const Word& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((word[bit / 8] >> (bit % 8)) & 1u) << i;
  }
  return value;
}

// DMA
struct DmaFields {
  int op, fmt, len0, spad, len1, len2, sstr1, sstr2;
  uint64_t mem, mstr1, mstr2;
  bool load, cvt;

  explicit DmaFields(const Command& cmd) {
    op = static_cast<int>(cmd.get(QN_F_OP));
    fmt = static_cast<int>(cmd.get(QN_F_DMA_FMT));
    len0 = static_cast<int>(cmd.get(QN_F_DMA_LEN0)) + 1;
    spad = static_cast<int>(cmd.get(QN_F_DMA_SPAD));
    mem = cmd.get(QN_F_DMA_MEM);
    len1 = static_cast<int>(cmd.get(QN_F_DMA_LEN1)) + 1;
    len2 = static_cast<int>(cmd.get(QN_F_DMA_LEN2)) + 1;
    mstr1 = cmd.get(QN_F_DMA_MSTR1);
    mstr2 = cmd.get(QN_F_DMA_MSTR2);
    sstr1 = static_cast<int>(cmd.get(QN_F_DMA_SSTR1));
    sstr2 = static_cast<int>(cmd.get(QN_F_DMA_SSTR2));
    load = op == QN_OP_LOAD || op == QN_OP_LOAD_CVT;
    cvt = op == QN_OP_LOAD_CVT || op == QN_OP_STORE_CVT;
  }

  int spad_word(int p, int r, int w) const { return spad + p * sstr2 + r * sstr1 + w; }
  int spad_last() const { return spad_word(len2 - 1, len1 - 1, len0 - 1); }

  uint64_t mem_row(int p, int r) const {
    return mem * 32 + (static_cast<uint64_t>(p) * mstr2 + static_cast<uint64_t>(r) * mstr1) * 32;
  }
  int beat_span() const { return cvt ? 64 : 32; }
  uint64_t mem_beat(int p, int r, int w) const {
    return mem_row(p, r) + static_cast<uint64_t>(w) * beat_span();
  }
  uint64_t mem_last() const { return mem_row(len2 - 1, len1 - 1) + len0 * (cvt ? 64u : 32u) - 1; }

  // Calls visit(scratchpad word, first memory beat) for every word in plane, row, word order.
  template <typename Visit>
  void for_each_beat(Visit visit) const {
    for (int p = 0; p < len2; p++)
      for (int r = 0; r < len1; r++)
        for (int w = 0; w < len0; w++) visit(spad_word(p, r, w), mem_beat(p, r, w));
  }
};

// convolution
struct ConvFields {
  int op, edge, pad, a, b, c, cin, cout, h, w, k;
  bool fp32, acc;
  int pt, pb, pl, pr, oh, ow;

  explicit ConvFields(const Command& cmd) {
    op = static_cast<int>(cmd.get(QN_F_OP));
    edge = static_cast<int>(cmd.get(QN_F_ARR_EDGE));
    pad = static_cast<int>(cmd.get(QN_F_ARR_PAD));
    fp32 = cmd.get(QN_F_ARR_FP32) != 0 || op == QN_OP_CONV_WGRAD;
    a = static_cast<int>(cmd.get(QN_F_ARR_A));
    b = static_cast<int>(cmd.get(QN_F_ARR_B));
    c = static_cast<int>(cmd.get(QN_F_ARR_C));
    acc = op == QN_OP_CONV_WGRAD && cmd.get(QN_F_ARR_ACC) != 0;
    cin = static_cast<int>(cmd.get(QN_F_CONV_CIN)) + 1;
    cout = static_cast<int>(cmd.get(QN_F_CONV_COUT)) + 1;
    h = static_cast<int>(cmd.get(QN_F_CONV_H)) + 1;
    w = static_cast<int>(cmd.get(QN_F_CONV_W)) + 1;
    k = static_cast<int>(cmd.get(QN_F_CONV_K)) + 1;
    pt = (edge & QN_EDGE_TOP) ? pad : 0;
    pb = (edge & QN_EDGE_BOTTOM) ? pad : 0;
    pl = (edge & QN_EDGE_LEFT) ? pad : 0;
    pr = (edge & QN_EDGE_RIGHT) ? pad : 0;
    oh = h + pt + pb - k + 1;
    ow = w + pl + pr - k + 1;
  }

  int kernel_words() const { return ceil_div(cout, 16) * cin * k * k; }
  int kernel_word(int co, int ci, int ky, int kx) const {
    return ((co / 16 * cin + ci) * k + ky) * k + kx;
  }
};

// fully connected and outer product
struct FcFields {
  int op, a, b, c, img, in, out;
  bool fp32, acc;

  explicit FcFields(const Command& cmd) {
    op = static_cast<int>(cmd.get(QN_F_OP));
    fp32 = cmd.get(QN_F_ARR_FP32) != 0 || op == QN_OP_OUTER;
    a = static_cast<int>(cmd.get(QN_F_ARR_A));
    b = static_cast<int>(cmd.get(QN_F_ARR_B));
    c = static_cast<int>(cmd.get(QN_F_ARR_C));
    acc = cmd.get(QN_F_ARR_ACC) != 0;
    img = static_cast<int>(cmd.get(QN_F_FC_IMG)) + 1;
    in = static_cast<int>(cmd.get(QN_F_FC_IN)) + 1;
    out = static_cast<int>(cmd.get(QN_F_FC_OUT)) + 1;
  }
};

// vector
struct VecFields {
  int op, a, b, c, ch, h, w;
  bool a_fp32, b_fp32, c_fp32;
  uint32_t imm;

  explicit VecFields(const Command& cmd) {
    op = static_cast<int>(cmd.get(QN_F_OP));
    a_fp32 = cmd.get(QN_F_VEC_A_FP32) != 0;
    b_fp32 = cmd.get(QN_F_VEC_B_FP32) != 0;
    c_fp32 = cmd.get(QN_F_VEC_C_FP32) != 0;
    a = static_cast<int>(cmd.get(QN_F_VEC_A));
    b = static_cast<int>(cmd.get(QN_F_VEC_B));
    c = static_cast<int>(cmd.get(QN_F_VEC_C));
    ch = static_cast<int>(cmd.get(QN_F_VEC_CH)) + 1;
    h = static_cast<int>(cmd.get(QN_F_VEC_H)) + 1;
    w = static_cast<int>(cmd.get(QN_F_VEC_W)) + 1;
    imm = static_cast<uint32_t>(cmd.get(QN_F_VEC_IMM));
  }

  bool pooling() const {
    return op == QN_OP_MAXPOOL || op == QN_OP_MAXPOOL_BWD || op == QN_OP_AVGPOOL ||
           op == QN_OP_AVGPOOL_BWD;
  }
};

// map of channels x rows x columns in one format
struct MapShape {
  int base, ch, h, w;
  bool fp32;

  int row_words() const { return ceil_div(w, lanes(fp32)); }
  int words() const { return ch * h * row_words(); }
  int word(int c, int y, int x) const { return base + (c * h + y) * row_words() + x / lanes(fp32); }
  int lane(int x) const { return x % lanes(fp32); }
};

inline float map_value(const std::vector<Word>& spad, const MapShape& map, int c, int y, int x) {
  const Word& word = spad[map.word(c, y, x)];
  if (map.fp32) return from_bits(get32(word, map.lane(x)));
  return bf16_to_f32(get16(word, map.lane(x)));
}

// result map being built, pad lanes stay +0
struct ResultMap {
  MapShape shape;
  std::vector<Word> words;

  explicit ResultMap(const MapShape& map) : shape(map), words(map.words(), Word{}) {}

  void set(int c, int y, int x, float value) {
    Word& word = words[shape.word(c, y, x) - shape.base];
    if (shape.fp32)
      put32(word, shape.lane(x), canon_bits(bits(value)));
    else
      put16(word, shape.lane(x), f32_to_bf16(value));
  }

  void append_to(std::vector<Output>& outputs, int format) const {
    for (size_t i = 0; i < words.size(); i++)
      outputs.push_back({shape.base + static_cast<int>(i), words[i], format, true});
  }

  void set_raw16(int c, int y, int x, uint16_t value) {
    put16(words[shape.word(c, y, x) - shape.base], shape.lane(x), value);
  }
};

// operand of a command: word range, role and format
struct Operand {
  int first = 0;
  int last = 0;
  bool output = false;
  bool fp32 = false;
  bool map = false;  // element-wise map operand, may alias the output exactly
};

inline Operand operand(int base, int words, bool output, bool fp32, bool map = false) {
  Operand result;
  result.first = base;
  result.last = base + std::max(words, 1) - 1;
  result.output = output;
  result.fp32 = fp32;
  result.map = map;
  return result;
}

std::vector<Operand> command_operands(const Command& cmd);

}  // namespace qn

#endif
