// Self-check of the reference model against hand-worked cases
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "qn_model.h"
#include "qn_model_fp.h"

using namespace qn;

static int checks = 0;
static int failures = 0;

static void check(bool condition, const std::string& name) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

static void check_eq(uint64_t got, uint64_t want, const std::string& name) {
  checks++;
  if (got != want) {
    failures++;
    std::printf("FAIL %s: got 0x%llx want 0x%llx\n", name.c_str(), static_cast<unsigned long long>(got),
                static_cast<unsigned long long>(want));
  }
}

// memory map of the tests
constexpr uint64_t kRing = 0x10000;
constexpr uint64_t kData = 0x20000;
constexpr uint64_t kRecords = 0x30000;

constexpr uint16_t kBf16One = 0x3F80;

static uint16_t bf(float value) { return f32_to_bf16(value); }

struct Bench {
  QnModel model;

  explicit Bench(int dim = 16) : model(dim) {
    model.apb_write(QN_REG_RING_BASE_LO, static_cast<uint32_t>(kRing));
    model.apb_write(QN_REG_RING_LOG2, 8);
    model.apb_write(QN_REG_REC_BASE_LO, static_cast<uint32_t>(kRecords));
    model.apb_write(QN_REG_REC_LOG2, 4);
    model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  }

  void issue(const Command& cmd) {
    model.push_command(cmd);
    model.run();
  }

  uint32_t reg(uint32_t offset) { return model.apb_read(offset); }
  uint32_t head() { return reg(QN_REG_RING_HEAD); }

  void clear_irq() { model.apb_write(QN_REG_IRQ_STATUS, 0x3F); }

  // scratchpad preload through memory and LOAD, as firmware would
  void load_words(int spad, const std::vector<Word>& words, int format = QN_FMT_RAW,
                  uint64_t mem = kData + 0x8000) {
    for (size_t i = 0; i < words.size(); i++) model.mem_write(mem + 32 * i, words[i].data(), 32);
    Command cmd;
    cmd.set(QN_F_OP, QN_OP_LOAD).set(QN_F_DMA_FMT, format).set(QN_F_DMA_LEN0, words.size() - 1);
    cmd.set(QN_F_DMA_SPAD, spad).set(QN_F_DMA_MEM, mem / 32);
    issue(cmd);
  }

  float lane32(int addr, int lane) {
    const Word& word = model.spad_word(addr);
    uint32_t raw;
    std::memcpy(&raw, &word[4 * lane], 4);
    return from_bits(raw);
  }

  uint16_t lane16(int addr, int lane) {
    const Word& word = model.spad_word(addr);
    return static_cast<uint16_t>(word[2 * lane] | word[2 * lane + 1] << 8);
  }
};

static Word bf16_word(const std::vector<float>& values) {
  Word word{};
  for (size_t i = 0; i < values.size(); i++) {
    uint16_t raw = bf(values[i]);
    word[2 * i] = static_cast<uint8_t>(raw);
    word[2 * i + 1] = static_cast<uint8_t>(raw >> 8);
  }
  return word;
}

static Word raw16_word(const std::vector<uint16_t>& values) {
  Word word{};
  for (size_t i = 0; i < values.size(); i++) {
    word[2 * i] = static_cast<uint8_t>(values[i]);
    word[2 * i + 1] = static_cast<uint8_t>(values[i] >> 8);
  }
  return word;
}

static Word fp32_word(const std::vector<float>& values) {
  Word word{};
  for (size_t i = 0; i < values.size(); i++) {
    uint32_t raw = bits(values[i]);
    std::memcpy(&word[4 * i], &raw, 4);
  }
  return word;
}

static Command op(uint32_t opcode) {
  Command cmd;
  cmd.set(QN_F_OP, opcode);
  return cmd;
}

static Command conv(uint32_t opcode, int a, int b, int c, int cin, int cout, int h, int w, int k,
                    int edge = 0, int pad = 0, bool fp32 = false) {
  Command cmd = op(opcode);
  cmd.set(QN_F_ARR_A, a).set(QN_F_ARR_B, b).set(QN_F_ARR_C, c);
  cmd.set(QN_F_CONV_CIN, cin - 1).set(QN_F_CONV_COUT, cout - 1);
  cmd.set(QN_F_CONV_H, h - 1).set(QN_F_CONV_W, w - 1).set(QN_F_CONV_K, k - 1);
  cmd.set(QN_F_ARR_EDGE, edge).set(QN_F_ARR_PAD, pad).set(QN_F_ARR_FP32, fp32);
  return cmd;
}

static Command fc(uint32_t opcode, int a, int b, int c, int img, int in, int out, bool fp32,
                  bool acc = false) {
  Command cmd = op(opcode);
  cmd.set(QN_F_ARR_A, a).set(QN_F_ARR_B, b).set(QN_F_ARR_C, c);
  cmd.set(QN_F_FC_IMG, img - 1).set(QN_F_FC_IN, in - 1).set(QN_F_FC_OUT, out - 1);
  cmd.set(QN_F_ARR_FP32, fp32).set(QN_F_ARR_ACC, acc);
  return cmd;
}

static Command vec(uint32_t opcode, int a, int b, int c, int ch, int h, int w, bool a_fp32 = false,
                   bool b_fp32 = false, bool c_fp32 = false, float imm = 0.0f) {
  Command cmd = op(opcode);
  cmd.set(QN_F_VEC_A, a).set(QN_F_VEC_B, b).set(QN_F_VEC_C, c);
  cmd.set(QN_F_VEC_CH, ch - 1).set(QN_F_VEC_H, h - 1).set(QN_F_VEC_W, w - 1);
  cmd.set(QN_F_VEC_A_FP32, a_fp32).set(QN_F_VEC_B_FP32, b_fp32).set(QN_F_VEC_C_FP32, c_fp32);
  cmd.set(QN_F_VEC_IMM, bits(imm));
  return cmd;
}

static Command dma(uint32_t opcode, int spad, uint64_t mem, int len0, int fmt = QN_FMT_RAW) {
  Command cmd = op(opcode);
  cmd.set(QN_F_DMA_SPAD, spad).set(QN_F_DMA_MEM, mem / 32).set(QN_F_DMA_LEN0, len0 - 1);
  cmd.set(QN_F_DMA_FMT, fmt);
  return cmd;
}

static Command commit_cmd(int table, int entries) {
  Command cmd = op(QN_OP_COMMIT);
  cmd.set(QN_F_COMMIT_TABLE, table).set(QN_F_COMMIT_COUNT, entries - 1);
  return cmd;
}

static Word table_entry(int grad, int master, int copy, int count, float eta) {
  Word word{};
  auto put = [&](int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      if ((value >> i) & 1u) word[bit / 8] |= static_cast<uint8_t>(1u << (bit % 8));
    }
  };
  put(QN_F_TAB_GRAD, grad);
  put(QN_F_TAB_MASTER, master);
  put(QN_F_TAB_COPY, copy);
  put(QN_F_TAB_COUNT, count);
  put(QN_F_TAB_ETA, bits(eta));
  return word;
}

// registers

static void test_registers() {
  QnModel model;
  bool error = false;
  check_eq(model.apb_read(QN_REG_ID), QN_ID_VALUE, "ID");
  check_eq(model.apb_read(QN_REG_LS_EXP), 16, "LS_EXP reset");
  check_eq(model.apb_read(QN_REG_LS_MAX), 24, "LS_MAX reset");
  check_eq(model.apb_read(QN_REG_LS_INTERVAL), 1000, "LS_INTERVAL reset");
  check_eq(model.apb_read(QN_REG_CLIP), 0x7F800000u, "CLIP reset");
  check_eq(model.apb_read(QN_REG_RING_LOG2), 4, "RING_LOG2 reset");

  for (uint32_t offset : {0x00Cu, 0x02Cu, 0x038u, 0x03Cu, 0x06Cu, 0x09Cu, 0x100u, 0x002u, 0x041u}) {
    model.apb_read(offset, &error);
    check(error, "PSLVERR read " + std::to_string(offset));
    check(model.apb_write(offset, 1), "PSLVERR write " + std::to_string(offset));
  }
  model.apb_read(QN_REG_PERF_MAC_HI, &error);
  check(!error, "PERF_MAC_HI mapped");

  model.apb_write(QN_REG_ID, 0);
  check_eq(model.apb_read(QN_REG_ID), QN_ID_VALUE, "ID read-only");
  model.apb_write(QN_REG_RING_LOG2, 3);
  model.apb_write(QN_REG_RING_LOG2, 17);
  check_eq(model.apb_read(QN_REG_RING_LOG2), 4, "RING_LOG2 range");
  model.apb_write(QN_REG_RING_LOG2, 16);
  check_eq(model.apb_read(QN_REG_RING_LOG2), 16, "RING_LOG2 16");
  model.apb_write(QN_REG_RING_BASE_LO, 0x123456FFu);
  check_eq(model.apb_read(QN_REG_RING_BASE_LO), 0x12345600u, "RING_BASE_LO alignment");
  model.apb_write(QN_REG_REC_BASE_LO, 0x1234567Fu);
  check_eq(model.apb_read(QN_REG_REC_BASE_LO), 0x12345660u, "REC_BASE_LO alignment");

  // CTRL pulses read as 0
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR | QN_CTRL_PEND_CLEAR);
  check_eq(model.apb_read(QN_REG_CTRL), QN_CTRL_ENABLE, "CTRL pulses");

  // RING_TAIL only while disabled
  model.apb_write(QN_REG_RING_TAIL, 5);
  check_eq(model.apb_read(QN_REG_RING_TAIL), 0, "RING_TAIL locked while enabled");
  model.apb_write(QN_REG_CTRL, 0);
  model.apb_write(QN_REG_RING_TAIL, 5);
  check_eq(model.apb_read(QN_REG_RING_TAIL), 5, "RING_TAIL write");

  // held loss-scale writes
  model.apb_write(QN_REG_LS_EXP, 0xFE);
  model.apb_write(QN_REG_LS_MIN, 0xF0);
  check_eq(model.apb_read(QN_REG_LS_EXP), 16, "LS_EXP held");
  check_eq(model.apb_read(QN_REG_LS_MIN), 0xF0, "LS_MIN reads written value");

  // W1C and irq
  model.apb_write(QN_REG_CTRL, QN_CTRL_ABORT);
  check_eq(model.apb_read(QN_REG_IRQ_STATUS), QN_IRQ_ERROR, "abort raises ERROR");
  check_eq(model.apb_read(QN_REG_ERR_CAUSE), QN_CAUSE_ABORT, "abort cause");
  check_eq(model.apb_read(QN_REG_ERR_INDEX), 5, "abort index is next command");
  check(model.apb_read(QN_REG_STATUS) & QN_STAT_PENDING, "abort outside a step sets PENDING");
  check(!model.irq(), "irq masked");
  model.apb_write(QN_REG_IRQ_ENABLE, QN_IRQ_ERROR);
  check(model.irq(), "irq enabled");
  model.apb_write(QN_REG_IRQ_STATUS, QN_IRQ_ERROR);
  check(!model.irq(), "irq cleared");
  model.apb_write(QN_REG_CTRL, QN_CTRL_PEND_CLEAR);
  check(!(model.apb_read(QN_REG_STATUS) & QN_STAT_PENDING), "PEND_CLEAR");
  check_eq(model.reg_known_mask(QN_REG_PERF_CYC_LO), 0, "perf counters not modelled");
}

// ring size changes

static void test_ring_size() {
  Bench bench;
  QnModel& model = bench.model;
  model.apb_write(QN_REG_CTRL, 0);
  model.apb_write(QN_REG_RING_LOG2, 6);
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  std::vector<uint8_t> source(32);
  for (int i = 0; i < 32; i++) source[i] = static_cast<uint8_t>(i * 5 + 3);
  model.mem_write(kData, source.data(), 32);
  bench.issue(dma(QN_OP_LOAD, 40, kData, 1));
  for (int i = 1; i < 47; i++) bench.issue(op(QN_OP_NOP));
  check_eq(bench.reg(QN_REG_RING_TAIL), 47, "RING_TAIL after 47 commands");

  // shrink to 16 commands with the tail above the new size
  model.apb_write(QN_REG_CTRL, 0);
  model.apb_write(QN_REG_RING_LOG2, 3);
  check_eq(bench.reg(QN_REG_RING_TAIL), 47, "RING_TAIL kept by an ignored RING_LOG2 write");
  model.apb_write(QN_REG_RING_LOG2, 4);
  check_eq(bench.reg(QN_REG_RING_TAIL), 15, "RING_TAIL reduced by RING_LOG2 4");
  check_eq(bench.head(), 47, "RING_HEAD reads back as written");

  // head 47 is index 15 of the smaller ring, so the ring is empty
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  check_eq(bench.reg(QN_REG_STATUS) & QN_STAT_BUSY, 0, "no BUSY with RING_HEAD 47 and RING_TAIL 15");
  check_eq(model.run(), 0, "nothing runs with RING_HEAD 47 and RING_TAIL 15");
  model.apb_write(QN_REG_CTRL, 0);

  // stores at indices 15, 0, 1 and 2
  model.clear_events();
  for (int i = 0; i < 4; i++) model.push_command(dma(QN_OP_STORE, 40, kData + 0x100 + 32 * i, 1));
  Command slot;
  model.mem_read(kRing + 16 * 15, slot.bytes.data(), 16);
  check_eq(slot.get(QN_F_OP), QN_OP_STORE, "first store written at slot 15");
  check_eq(bench.head(), 3, "RING_HEAD after four commands");
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  check_eq(model.run(), 4, "four stores run");
  std::vector<uint32_t> indices;
  for (const auto& event : model.events())
    if (event.kind == EventKind::Dispatched) indices.push_back(event.index);
  check(indices == std::vector<uint32_t>({15, 0, 1, 2}), "stores dispatched at 15, 0, 1 and 2");
  for (int i = 0; i < 4; i++) {
    std::vector<uint8_t> copy(32);
    model.mem_read(kData + 0x100 + 32 * i, copy.data(), 32);
    check(copy == source, "store " + std::to_string(i) + " after the shrink");
  }
  check_eq(bench.reg(QN_REG_RING_TAIL), 3, "RING_TAIL after the stores");
  check_eq(bench.reg(QN_REG_ERR_CAUSE), 0, "no error after the shrink");

  // a larger ring keeps the tail
  model.apb_write(QN_REG_CTRL, 0);
  model.apb_write(QN_REG_RING_LOG2, 6);
  check_eq(bench.reg(QN_REG_RING_TAIL), 3, "RING_TAIL kept by RING_LOG2 6");

  // the tail kept over a soft reset, then the shrink
  model.apb_write(QN_REG_RING_TAIL, 44);
  model.apb_write(QN_REG_RING_HEAD, 44);
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  model.apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  check_eq(bench.reg(QN_REG_RING_TAIL), 44, "RING_TAIL kept by a soft reset");
  model.apb_write(QN_REG_RING_LOG2, 4);
  check_eq(bench.reg(QN_REG_RING_TAIL), 12, "RING_TAIL reduced after the soft reset");
}

// DMA

static void test_dma() {
  Bench bench;
  QnModel& model = bench.model;

  // LOAD then STORE copies bits
  std::vector<uint8_t> source(64);
  for (int i = 0; i < 64; i++) source[i] = static_cast<uint8_t>(i * 7 + 1);
  model.mem_write(kData, source.data(), 64);
  bench.issue(dma(QN_OP_LOAD, 100, kData, 2));
  bench.issue(dma(QN_OP_STORE, 100, kData + 0x1000, 2));
  std::vector<uint8_t> copy(64);
  model.mem_read(kData + 0x1000, copy.data(), 64);
  check(copy == source, "LOAD/STORE round trip");
  check(model.mem_known(kData + 0x1000 + 63), "stored bytes known");
  check(!model.mem_known(kData + 0x1000 + 64), "unwritten memory unknown");

  // strided rows and planes
  Command strided = dma(QN_OP_LOAD, 200, kData, 1);
  strided.set(QN_F_DMA_LEN1, 1).set(QN_F_DMA_MSTR1, 1).set(QN_F_DMA_SSTR1, 4);
  bench.issue(strided);
  check(model.spad_known(200) && model.spad_known(204) && !model.spad_known(201), "row stride");
  check_eq(model.spad_word(204)[0], source[32], "row stride data");

  // LOAD_CVT rounds to nearest even
  std::vector<uint32_t> fp32 = {0x3F800000u, 0x3F808000u, 0x3F818000u, 0x3F808001u,
                                0x7F7FFFFFu, 0x7F800001u, 0x00010000u, 0x80008000u,
                                0xFF800000u, 0x3F7FFFFFu, 0x00018000u, 0xC0000000u,
                                0x00000000u, 0x80000000u, 0x7FFFFFFFu, 0x477FE000u};
  std::vector<uint16_t> want = {0x3F80, 0x3F80, 0x3F82, 0x3F81, 0x7F80, 0x7FC0, 0x0001, 0x8000,
                                0xFF80, 0x3F80, 0x0002, 0xC000, 0x0000, 0x8000, 0x7FC0, 0x4780};
  model.mem_write(kData + 0x2000, fp32.data(), 64);
  bench.issue(dma(QN_OP_LOAD_CVT, 300, kData + 0x2000, 1, QN_FMT_BF16));
  for (int lane = 0; lane < 16; lane++)
    check_eq(bench.lane16(300, lane), want[lane], "LOAD_CVT lane " + std::to_string(lane));

  // STORE_CVT widens
  bench.issue(dma(QN_OP_STORE_CVT, 300, kData + 0x3000, 1));
  uint32_t widened[16];
  model.mem_read(kData + 0x3000, widened, 64);
  check_eq(widened[0], 0x3F800000u, "STORE_CVT lane 0");
  check_eq(widened[2], 0x3F820000u, "STORE_CVT lane 2");
  check_eq(widened[6], 0x00010000u, "STORE_CVT subnormal");
  check_eq(widened[15], 0x47800000u, "STORE_CVT lane 15");

  // load error: command fails, words unknown
  model.mem_write(kData + 0x4000, source.data(), 64);
  model.add_error_range(kData + 0x4020, kData + 0x4020, 3, true, false);
  bench.clear_irq();
  uint32_t index = bench.head();
  bench.issue(dma(QN_OP_LOAD, 400, kData + 0x4000, 2));
  check_eq(bench.reg(QN_REG_ERR_CAUSE), QN_CAUSE_AXI_DECERR, "load DECERR cause");
  check_eq(bench.reg(QN_REG_ERR_INDEX), index, "load DECERR index");
  check(!model.spad_known(400) && !model.spad_known(401), "failed load words unknown");
  check(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR, "load error raises ERROR");

  // store error
  model.clear_error_ranges();
  model.add_error_range(kData + 0x5000, kData + 0x5000, 2, false, true);
  bench.issue(dma(QN_OP_STORE, 100, kData + 0x5000, 2));
  check_eq(bench.reg(QN_REG_ERR_CAUSE), QN_CAUSE_AXI_SLVERR, "store SLVERR cause");
  check(!model.mem_known(kData + 0x5020), "failed store bytes unknown");
  model.clear_error_ranges();
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
}

// convolution

static void test_conv() {
  Bench bench;
  QnModel& model = bench.model;

  // 1 channel 4x4 map, 3x3 kernel picking the right neighbour, P = 1 on all edges
  std::vector<Word> map(4);
  for (int y = 0; y < 4; y++) {
    std::vector<float> row;
    for (int x = 0; x < 4; x++) row.push_back(static_cast<float>(4 * y + x + 1));
    map[y] = bf16_word(row);
  }
  bench.load_words(0, map);
  std::vector<Word> kernel(9, Word{});
  kernel[1 * 3 + 2] = bf16_word({1.0f});
  bench.load_words(10, kernel);
  bench.issue(conv(QN_OP_CONV_FWD, 0, 10, 20, 1, 1, 4, 4, 3, 0xF, 1));
  for (int y = 0; y < 4; y++) {
    for (int x = 0; x < 4; x++) {
      float want = x < 3 ? static_cast<float>(4 * y + x + 2) : 0.0f;
      check_eq(bench.lane16(20 + y, x), bf(want), "conv shift y" + std::to_string(y) + " x" + std::to_string(x));
    }
  }
  check_eq(bench.lane16(20, 4), 0, "conv pad lane +0");

  // all-ones kernel, FP32 output: neighbourhood sums
  for (auto& word : kernel) word = bf16_word({1.0f});
  bench.load_words(10, kernel);
  bench.issue(conv(QN_OP_CONV_FWD, 0, 10, 30, 1, 1, 4, 4, 3, 0xF, 1, true));
  check(bench.lane32(30, 0) == 14.0f, "conv sum corner");
  check(bench.lane32(30, 1) == 24.0f, "conv sum edge");
  check(bench.lane32(31, 1) == 54.0f, "conv sum centre");
  check(bench.lane32(33, 3) == 54.0f, "conv sum far corner");

  // top band only: EDGE top, no bottom padding, OH = H + 1 - 3 + 1
  bench.issue(conv(QN_OP_CONV_FWD, 0, 10, 40, 1, 1, 4, 4, 3, QN_EDGE_TOP | QN_EDGE_LEFT | QN_EDGE_RIGHT, 1, true));
  check(bench.lane32(40, 0) == 14.0f && bench.lane32(42, 0) == 9 + 10 + 13 + 14 + 5 + 6.0f, "conv band");

  // reduction order over ci: (2^24 + 1) - 2^24 = 0, any other order gives 1
  bench.load_words(50, {bf16_word({16777216.0f}), bf16_word({1.0f}), bf16_word({-16777216.0f})});
  bench.load_words(60, {bf16_word({1.0f}), bf16_word({1.0f}), bf16_word({1.0f})});
  bench.issue(conv(QN_OP_CONV_FWD, 50, 60, 70, 3, 1, 1, 1, 1, 0, 0, true));
  check_eq(bits(bench.lane32(70, 0)), 0u, "conv ci order");

  // backward data: 1x1 error through a 2x2 kernel with P = 1 gives the kernel, not rotated
  bench.load_words(80, {bf16_word({2.0f})});
  bench.load_words(90, {bf16_word({1.0f}), bf16_word({2.0f}), bf16_word({3.0f}), bf16_word({4.0f})});
  bench.issue(conv(QN_OP_CONV_BWD, 80, 90, 100, 1, 1, 1, 1, 2, 0xF, 1));
  check(bf16_to_f32(bench.lane16(100, 0)) == 2.0f && bf16_to_f32(bench.lane16(100, 1)) == 4.0f &&
            bf16_to_f32(bench.lane16(101, 0)) == 6.0f && bf16_to_f32(bench.lane16(101, 1)) == 8.0f,
        "conv backward data");

  // backward data, channel transpose: CIN 2, COUT 1, kernel lanes hold co
  bench.load_words(110, {bf16_word({3.0f}), bf16_word({5.0f})});
  bench.issue(conv(QN_OP_CONV_BWD, 80, 110, 120, 2, 1, 1, 1, 1));
  check(bf16_to_f32(bench.lane16(120, 0)) == 6.0f && bf16_to_f32(bench.lane16(121, 0)) == 10.0f,
        "conv backward channels");

  model.clear_events();
}

// weight gradient passes

static void wgrad_case(int dim, int cin, bool acc, const std::function<float(int)>& want,
                       const std::string& name) {
  Bench bench(dim);
  QnModel& model = bench.model;
  std::vector<Word> input;
  for (int ci = 0; ci < cin; ci++) input.push_back(bf16_word({1.0f, 1.0f, 1.0f, 1.0f}));
  bench.load_words(0, input);
  bench.load_words(100, {bf16_word({16777216.0f, 0.0f, 1.0f, 1.0f})});
  std::vector<Word> preset(2 * cin, fp32_word({1.0f}));
  bench.load_words(200, preset);
  Command cmd = conv(QN_OP_CONV_WGRAD, 0, 100, 200, cin, 1, 1, 4, 1);
  cmd.set(QN_F_ARR_ACC, acc);
  bench.issue(cmd);
  for (int ci = 0; ci < cin; ci++) {
    check(bench.lane32(200 + 2 * ci, 0) == want(ci), name + " ci " + std::to_string(ci));
    check(bench.lane32(200 + 2 * ci, 1) == 0.0f && bench.lane32(200 + 2 * ci + 1, 0) == 0.0f,
          name + " pad lanes");
  }
  check(model.spad_known(200), name + " known");
}

static void test_wgrad() {
  // terms 2^24, 0, 1, 1: in order 2^24, in phases (2^24 + 0) + (1 + 1) = 2^24 + 2
  auto phased = [](int) { return 16777218.0f; };
  auto ordered = [](int) { return 16777216.0f; };
  wgrad_case(16, 1, false, phased, "wgrad split pass");
  wgrad_case(4, 4, false, phased, "wgrad N=4 4 slots");
  wgrad_case(4, 5, false, ordered, "wgrad N=4 5 slots");
  wgrad_case(4, 17, false, [](int ci) { return ci < 16 ? 16777216.0f : 16777218.0f; },
             "wgrad N=4 17 slots");
  wgrad_case(4, 21, false, ordered, "wgrad N=4 21 slots");
  // ACC: phase 0 starts at 1, (1 + 2^24) + 0 + (1 + 1) gives 2^24 + 2, in order 2^24
  wgrad_case(16, 1, true, phased, "wgrad split acc");
  wgrad_case(4, 5, true, ordered, "wgrad full acc");

  // 16-channel 3x3 layer, N = 16: slots 128 to 143 are split, 127 is not
  Bench bench(16);
  std::vector<Word> wide(16 * 3, bf16_word({1, 1, 1, 1, 1, 1}));
  bench.load_words(0, wide);
  bench.load_words(100, {bf16_word({16777216.0f, 0.0f, 1.0f, 1.0f})});
  bench.issue(conv(QN_OP_CONV_WGRAD, 0, 100, 200, 16, 1, 3, 6, 3));
  auto slot = [&](int s) { return bench.lane32(200 + 2 * s, 0); };
  check(slot(0) == 16777216.0f && slot(127) == 16777216.0f, "wgrad 16ch full passes");
  check(slot(128) == 16777218.0f && slot(143) == 16777218.0f, "wgrad 16ch split pass");
}

// fully connected

static void test_fc() {
  Bench bench;

  // forward phases: (2^24 + 0) + (1 + 1)
  bench.load_words(0, {bf16_word({1, 1, 1, 1, 1, 1, 1, 1})});
  bench.load_words(10, {bf16_word({16777216.0f, 0, 1, 1, 0, 0, 0, 0})});
  bench.issue(fc(QN_OP_FC_FWD, 0, 10, 20, 1, 8, 1, true));
  check(bench.lane32(20, 0) == 16777218.0f, "fc forward phases");
  bench.issue(fc(QN_OP_FC_FWD, 0, 10, 21, 1, 8, 1, false));
  check_eq(bench.lane16(21, 0), bf(16777216.0f), "fc forward bf16");
  bench.load_words(22, {fp32_word({1.0f})});
  bench.issue(fc(QN_OP_FC_FWD, 0, 10, 22, 1, 8, 1, true, true));
  check(bench.lane32(22, 0) == 16777218.0f, "fc forward acc");

  // i mod 4 phases with the big term in phase 1: (0 + (2^24 + 0)) + (1 + 1)
  bench.load_words(12, {bf16_word({0, 16777216.0f, 1, 1, 0, 0, 0, 0})});
  bench.issue(fc(QN_OP_FC_FWD, 0, 12, 23, 1, 8, 1, true));
  check(bench.lane32(23, 0) == 16777218.0f, "fc forward phase 1");

  // two outputs and two images: W = [[1, 2], [3, 4]], X = [[1, 1], [2, 0]]
  bench.load_words(30, {bf16_word({1, 2}), bf16_word({3, 4})});
  bench.load_words(32, {bf16_word({1, 1}), bf16_word({2, 0})});
  bench.issue(fc(QN_OP_FC_FWD, 30, 32, 34, 2, 2, 2, true));
  check(bench.lane32(34, 0) == 3.0f && bench.lane32(34, 1) == 7.0f && bench.lane32(35, 0) == 2.0f &&
            bench.lane32(35, 1) == 6.0f,
        "fc forward matrix");

  // backward data tree: E = [2^24, 0, 1, 1] against W column of ones
  bench.load_words(40, {bf16_word({1}), bf16_word({1}), bf16_word({1}), bf16_word({1})});
  bench.load_words(44, {bf16_word({16777216.0f, 0, 1, 1})});
  bench.issue(fc(QN_OP_FC_BWD, 40, 44, 50, 1, 1, 4, true));
  check(bench.lane32(50, 0) == 16777218.0f, "fc backward tree");
  bench.issue(fc(QN_OP_FC_BWD, 40, 44, 51, 1, 1, 3, true));
  check(bench.lane32(51, 0) == 16777216.0f, "fc backward skipped neuron");
  bench.load_words(52, {fp32_word({0.5f, 0.5f})});
  bench.issue(fc(QN_OP_FC_BWD, 30, 32, 52, 1, 2, 2, true, true));
  check(bench.lane32(52, 0) == 4.5f && bench.lane32(52, 1) == 6.5f, "fc backward acc");

  // outer product: s = [[1], [2]], x = [[3], [4]] gives 11, plus 0.5 with ACC
  bench.load_words(60, {bf16_word({1}), bf16_word({2})});
  bench.load_words(62, {bf16_word({3}), bf16_word({4})});
  bench.issue(fc(QN_OP_OUTER, 60, 62, 64, 2, 1, 1, false));
  check(bench.lane32(64, 0) == 11.0f, "outer");
  bench.load_words(65, {fp32_word({0.5f})});
  bench.issue(fc(QN_OP_OUTER, 60, 62, 65, 2, 1, 1, false, true));
  check(bench.lane32(65, 0) == 11.5f, "outer acc");

  // ACC onto an unknown word gives an unknown word
  bench.model.spad_forget(66, 1);
  bench.issue(fc(QN_OP_OUTER, 60, 62, 66, 2, 1, 1, false, true));
  check(!bench.model.spad_known(66), "outer acc onto unknown");
  bench.model.spad_forget(52, 1);
  bench.issue(fc(QN_OP_FC_BWD, 30, 32, 52, 1, 2, 2, true, true));
  check(!bench.model.spad_known(52), "fc backward acc onto unknown");
}

// vector unit

static void test_vector() {
  Bench bench;
  QnModel& model = bench.model;
  float nan = from_bits(0x7FA00000u);

  bench.load_words(0, {fp32_word({-1.0f, 2.0f, nan, -0.0f, 0.5f, 0, 0, 0})});
  bench.issue(vec(QN_OP_RELU, 0, 0, 10, 1, 1, 5, true, false, false));
  check_eq(bench.lane16(10, 0), 0x0000, "relu negative");
  check_eq(bench.lane16(10, 1), 0x4000, "relu positive");
  check_eq(bench.lane16(10, 2), 0x7FC0, "relu nan");
  check_eq(bench.lane16(10, 3), 0x0000, "relu -0");

  bench.load_words(1, {fp32_word({1.0f, -1.0f, 1.0f, nan, 0, 0, 0, 0})});
  bench.issue(vec(QN_OP_RELU_BWD, 1, 1, 11, 1, 1, 4, true, true, true));
  check(bench.lane32(11, 0) == 1.0f && bits(bench.lane32(11, 1)) == 0 && bits(bench.lane32(11, 3)) == 0,
        "relu_bwd");

  // bias add and in-place add
  bench.load_words(20, {bf16_word({1, 2, 3}), bf16_word({4, 5, 6}), bf16_word({10, 20})});
  bench.issue(vec(QN_OP_BIAS_ADD, 20, 22, 20, 2, 1, 3));
  check(bf16_to_f32(bench.lane16(20, 2)) == 13.0f && bf16_to_f32(bench.lane16(21, 0)) == 24.0f, "bias add in place");
  check(model.spad_known(20), "exact in-place output known");

  // bias gradient: j = 0 holds 2^24, then (2^24 + 0) + (1 + 1)
  bench.load_words(30, {fp32_word({16777216.0f, 0, 1, 1, 0, 0, 0, 0}), fp32_word({0.5f})});
  bench.issue(vec(QN_OP_BIAS_GRAD, 30, 31, 32, 1, 1, 4, true, true, true));
  check(bench.lane32(32, 0) == 16777218.0f, "bias grad tree");

  // bias gradient across words: 40 BF16 ones, pad lanes hold 100 and are skipped
  std::vector<float> row0(16, 1.0f), row1(16, 1.0f), row2(16, 100.0f);
  for (int i = 0; i < 8; i++) row2[i] = 1.0f;
  bench.load_words(40, {bf16_word(row0), bf16_word(row1), bf16_word(row2), fp32_word({0.0f})});
  bench.issue(vec(QN_OP_BIAS_GRAD, 40, 43, 44, 1, 1, 40, false, true, true));
  check(bench.lane32(44, 0) == 40.0f, "bias grad 40 elements");

  // max pooling and its mask
  bench.load_words(50, {fp32_word({1, 3, 5, nan}), fp32_word({3, 2, 5, 1})});
  bench.issue(vec(QN_OP_MAXPOOL, 50, 52, 53, 1, 2, 4, true, false, true));
  check(bench.lane32(53, 0) == 3.0f && bench.lane16(52, 0) == 1, "maxpool first maximum");
  check_eq(bits(bench.lane32(53, 1)), kCanonNan32, "maxpool nan");
  check_eq(bench.lane16(52, 1), 1, "maxpool nan index");

  bench.issue(vec(QN_OP_MAXPOOL_BWD, 53, 52, 54, 1, 2, 4, true, false, true));
  check(bits(bench.lane32(54, 0)) == 0 && bench.lane32(54, 1) == 3.0f && bits(bench.lane32(55, 1)) == 0,
        "maxpool backward");

  bench.load_words(90, {raw16_word({3, 2}), fp32_word({7, 9})});
  bench.issue(vec(QN_OP_MAXPOOL_BWD, 91, 90, 92, 1, 2, 4, true, false, true));
  check(bench.lane32(93, 1) == 7.0f && bench.lane32(93, 2) == 9.0f && bits(bench.lane32(92, 1)) == 0,
        "maxpool backward from a hand mask");

  bench.load_words(56, {fp32_word({1, 2}), fp32_word({3, 4})});
  bench.issue(vec(QN_OP_AVGPOOL, 56, 0, 58, 1, 2, 2, true, false, true));
  check(bench.lane32(58, 0) == 2.5f, "avgpool");
  bench.issue(vec(QN_OP_AVGPOOL_BWD, 58, 0, 59, 1, 2, 2, true, false, true));
  check(bench.lane32(59, 0) == 0.625f && bench.lane32(60, 1) == 0.625f, "avgpool backward");

  // MSE gradient outside a step uses the current exponent (16)
  bench.load_words(61, {fp32_word({3.0f}), fp32_word({1.0f})});
  bench.issue(vec(QN_OP_MSE_GRAD, 61, 62, 63, 1, 1, 1, true, true, true, 0.5f));
  check(bench.lane32(63, 0) == 65536.0f, "mse grad");

  bench.issue(vec(QN_OP_SCALE, 61, 0, 64, 1, 1, 1, true, false, true, -2.0f));
  check(bench.lane32(64, 0) == -6.0f, "scale");
  bench.issue(vec(QN_OP_ADD, 61, 62, 65, 1, 1, 1, true, true, false));
  check_eq(bench.lane16(65, 0), 0x4080, "add");

  bench.load_words(66, {fp32_word({1.00390625f, nan})});
  bench.issue(vec(QN_OP_CVT, 66, 0, 67, 1, 1, 2, true, false, false));
  check_eq(bench.lane16(67, 0), 0x3F80, "cvt tie to even");
  check_eq(bench.lane16(67, 1), 0x7FC0, "cvt nan");

  // partial overlap leaves the whole output unknown
  bench.load_words(70, {fp32_word({1}), fp32_word({2})});
  bench.issue(vec(QN_OP_SCALE, 70, 0, 71, 1, 1, 16, true, false, true, 1.0f));
  check(!model.spad_known(71) && !model.spad_known(72), "partial overlap unknown");
  check(model.spad_known(70), "input below the output untouched");

  // sigmoid without a table, then with a linear test table
  if (!model.has_sigmoid_table()) {
    bench.issue(vec(QN_OP_SIGMOID, 61, 0, 80, 1, 1, 1, true, false, true));
    check(!model.spad_known(80), "sigmoid without table is unknown");
  }
  SigmoidSegment segment{0.0f, {0.5f, 0.25f, 0.0f, 0.0f, 0.0f, 0.0f}};
  model.set_sigmoid_table({segment});
  bench.load_words(81, {fp32_word({1.0f, -1.0f, 20.0f, -20.0f})});
  bench.issue(vec(QN_OP_SIGMOID, 81, 0, 82, 1, 1, 4, true, false, true));
  check(bench.lane32(82, 0) == 0.75f && bench.lane32(82, 1) == 0.25f && bench.lane32(82, 2) == 1.0f &&
            bits(bench.lane32(82, 3)) == 0,
        "sigmoid");
  bench.load_words(83, {fp32_word({2.0f})});
  bench.issue(vec(QN_OP_SIGMOID_BWD, 83, 81, 84, 1, 1, 1, true, true, true));
  check(bench.lane32(84, 0) == 0.375f, "sigmoid backward");
}

// steps and COMMIT

struct StepBench : Bench {
  // 16 gradients, masters and copies with one table entry
  void prepare(const std::vector<float>& grads, float master, float eta) {
    std::vector<float> first(grads.begin(), grads.begin() + 8);
    std::vector<float> second(grads.begin() + 8, grads.end());
    load_words(1000, {fp32_word(first), fp32_word(second)});
    std::vector<float> masters(8, master);
    for (int i = 0; i < 2; i++) {
      model.mem_write(kData + 0x9000 + 32 * i, fp32_word(masters).data(), 32);
    }
    issue(dma(QN_OP_LOAD, 6200, kData + 0x9000, 2, QN_FMT_FP32));
    load_words(1100, {table_entry(1000, 6200, 1010, 16, eta)});
  }

  void record(uint32_t step, uint32_t* words) {
    uint64_t slot = step % 16;
    model.mem_read(kRecords + 32 * slot, words, 32);
  }
};

static void test_commit() {
  StepBench bench;
  QnModel& model = bench.model;
  model.apb_write(QN_REG_LS_EXP, 0);
  std::vector<float> grads(16, 0.0f);
  grads[0] = 1.0f;
  bench.prepare(grads, 2.0f, 0.5f);

  // one entry, x = 1, clip 1, k = -0.5
  bench.clear_irq();
  bench.issue(op(QN_OP_STEP_BEGIN));
  check(bench.reg(QN_REG_STATUS) & QN_STAT_IN_STEP, "IN_STEP");
  check_eq(bench.reg(QN_REG_LS_EXP), 0, "held LS_EXP applied");
  bench.issue(commit_cmd(1100, 1));
  check(!(bench.reg(QN_REG_STATUS) & QN_STAT_IN_STEP), "IN_STEP cleared");
  check(bench.lane32(6200, 0) == 1.5f && bench.lane32(6200, 1) == 2.0f && bench.lane32(6201, 7) == 2.0f,
        "commit masters");
  check_eq(bench.lane16(1010, 0), 0x3FC0, "commit copy 0");
  check_eq(bench.lane16(1010, 15), 0x4000, "commit copy 15");
  check_eq(bench.reg(QN_REG_H_NORM), bits(1.0f), "norm of unit gradient");
  check_eq(bench.reg(QN_REG_H_STEP), 1, "H_STEP");
  check_eq(bench.reg(QN_REG_H_FLAGS), 0, "H_FLAGS committed");
  check_eq(bench.reg(QN_REG_LS_CLEAN), 1, "clean counter");
  check_eq(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, QN_IRQ_STEP_DONE, "STEP_DONE");
  uint32_t record[8];
  bench.record(1, record);
  check(record[0] == 1 && record[1] == bits(1.0f) && record[2] == 0 && record[3] == 0 && record[4] == 0 &&
            record[5] == 0 && record[7] == 0,
        "health record");

  // clip: g = (3, 4) with e = 0 gives norm 5, CLIP 0.5 gives clip 0.1
  NormClip nc = norm_clip(25.0f, bits(0.5f));
  check(std::fabs(nc.norm - 5.0f) <= 5.0f * 2e-7f, "norm 5");
  check(std::fabs(nc.clip - 0.1f) <= 0.1f * 3e-7f, "clip 0.1");
  nc = norm_clip(0.0f, bits(0.5f));
  check(bits(nc.norm) == 0 && nc.clip == 1.0f, "zero sum");
  nc = norm_clip(from_bits(0x00000004u), QN_CLIP_RESET);
  check(std::fabs(nc.norm - std::sqrt(from_bits(0x00000004u))) <= 2e-7f * std::sqrt(from_bits(0x00000004u)),
        "subnormal sum");
  for (float x : {2.0f, 3.0f, 0.37f, 1e-30f, 1e30f, 7.5e-40f}) {
    NormClip r = norm_clip(x, QN_CLIP_RESET);
    double want = std::sqrt(static_cast<double>(x));
    check(std::fabs(r.norm - want) <= 4e-7 * want, "norm accuracy " + std::to_string(x));
  }
  check_eq(bits(rsqrt_seed(0)), 0x3F7F017Eu, "seed 0");
  check_eq(bits(rsqrt_seed(64)), bits(static_cast<float>(1.0 / std::sqrt(2.0 * (1.0 + 0.5 / 64)))), "seed 64");

  // loss-scale growth after LS_INTERVAL clean steps, clamped at LS_MAX
  model.apb_write(QN_REG_LS_INTERVAL, 2);
  model.apb_write(QN_REG_LS_MAX, 1);
  bench.prepare(std::vector<float>(16, 0.0f), 2.0f, 0.5f);
  for (int i = 0; i < 6; i++) {
    bench.issue(op(QN_OP_STEP_BEGIN));
    bench.issue(commit_cmd(1100, 1));
  }
  check_eq(bench.reg(QN_REG_LS_EXP), 1, "loss scale grows and clamps");
  check_eq(bench.reg(QN_REG_STEP_COUNT), 7, "STEP_COUNT");
  check_eq(bench.reg(QN_REG_H_FLAGS) >> 16, 0x0101, "H_FLAGS exponents");
  check(bench.lane32(6200, 0) == 2.0f, "zero gradient keeps masters");

  // skipped by a non-finite load: masters bit-identical, e drops
  model.apb_write(QN_REG_LS_MIN, 0);
  bench.clear_irq();
  bench.issue(op(QN_OP_STEP_BEGIN));
  float inf = from_bits(0x7F800000u);
  bench.load_words(1000, {fp32_word({1.0f, inf}), fp32_word({1.0f})}, QN_FMT_FP32);
  check(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED, "STEP_SKIPPED on non-finite");
  check(bench.reg(QN_REG_STATUS) & QN_STAT_STEP_FAULTED, "STEP_FAULTED");
  check_eq(bench.reg(QN_REG_SKIP_STEP), 8, "SKIP_STEP");
  bench.issue(commit_cmd(1100, 1));
  check(bench.lane32(6200, 0) == 2.0f && bench.lane16(1010, 0) == 0x4000, "skipped step keeps masters");
  check_eq(bench.reg(QN_REG_H_FLAGS),
           QN_HF_SKIPPED | QN_SKIP_NONFINITE << 8 | 1u << 16 | 0u << 24, "H_FLAGS non-finite");
  check_eq(bench.reg(QN_REG_H_NONFINITE), 1, "H_NONFINITE");
  check_eq(bench.reg(QN_REG_H_NORM), 0, "H_NORM of skipped step");
  check_eq(bench.reg(QN_REG_LS_CLEAN), 0, "clean counter cleared");

  // overflow from a gradient command: e = 0, |v| >= 2^56
  bench.clear_irq();
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.load_words(1200, {fp32_word({72057594037927936.0f}), fp32_word({0.0f})}, QN_FMT_FP32);
  check(!(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED), "large load is not an overflow");
  bench.issue(vec(QN_OP_MSE_GRAD, 1200, 1201, 1202, 1, 1, 1, true, true, true, 1.0f));
  check(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED, "overflow skips");
  bench.issue(commit_cmd(1100, 1));
  check_eq((bench.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_OVERFLOW, "overflow cause");

  // gradient read: an overflowing gradient loaded, not produced
  model.apb_write(QN_REG_LS_EXP, 0);
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.load_words(1000, {fp32_word({72057594037927936.0f}), fp32_word({0.0f})}, QN_FMT_FP32);
  bench.issue(commit_cmd(1100, 1));
  check_eq(bench.reg(QN_REG_H_FLAGS) & 0x3FFF, QN_HF_SKIPPED | QN_SKIP_GRAD_READ << 8, "gradient read skip");
  check_eq(bench.reg(QN_REG_H_NORM), 0, "gradient read norm");
  check(bench.lane32(6200, 0) == 2.0f, "gradient read keeps masters");

  // bad table entry: COUNT 8
  bench.load_words(1000, {fp32_word({0.0f}), fp32_word({0.0f})});
  bench.load_words(1100, {table_entry(1000, 6200, 1010, 8, 0.5f)});
  bench.clear_irq();
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.issue(commit_cmd(1100, 1));
  check_eq(bench.reg(QN_REG_H_FLAGS) & 0x3FFF, QN_HF_SKIPPED | QN_SKIP_TABLE << 8, "table skip");
  check(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR, "table skip is an error");
  check_eq(bench.reg(QN_REG_ERR_CAUSE), QN_CAUSE_COMMIT_TABLE, "table skip cause");
  check(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED, "table skip raises STEP_SKIPPED");
  for (int count : {0, 16400, 24}) {
    bench.load_words(1100, {table_entry(1000, 6200, 1010, count, 0.5f)});
    bench.issue(op(QN_OP_STEP_BEGIN));
    bench.issue(commit_cmd(1100, 1));
    check_eq((bench.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_TABLE, "table COUNT " + std::to_string(count));
  }
  bench.load_words(1100, {table_entry(1000, 6000, 1010, 16, 0.5f)});
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.issue(commit_cmd(1100, 1));
  check_eq((bench.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_TABLE, "table master outside region");
  bench.load_words(1100, {table_entry(1000, 6200, 1010, 16, inf)});
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.issue(commit_cmd(1100, 1));
  check_eq((bench.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_TABLE, "table eta infinite");

  // loss-scale floor
  check_eq(bench.reg(QN_REG_LS_EXP), 0, "LS_EXP clamps at LS_MIN");

  // gradient scaling: e = 2, g = 4 gives u = 1, k = -(eta * 1) / 4
  model.apb_write(QN_REG_LS_EXP, 2);
  model.apb_write(QN_REG_LS_MAX, 24);
  std::vector<float> scaled(16, 0.0f);
  scaled[3] = 4.0f;
  bench.prepare(scaled, 2.0f, 1.0f);
  bench.issue(op(QN_OP_STEP_BEGIN));
  bench.issue(commit_cmd(1100, 1));
  check_eq(bench.reg(QN_REG_H_NORM), bits(1.0f), "scaled norm");
  check(bench.lane32(6200, 3) == 1.0f, "scaled update");

  // record slot wraps at 2^REC_LOG2
  uint32_t words[8];
  bench.record(bench.reg(QN_REG_STEP_COUNT), words);
  check_eq(words[0], bench.reg(QN_REG_STEP_COUNT), "record slot");
}

// validation and faults

static uint32_t cause_of(Bench& bench, const Command& cmd) {
  uint32_t before = bench.reg(QN_REG_ERR_INDEX);
  bench.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  uint32_t index = bench.head();
  bench.clear_irq();
  bench.issue(cmd);
  if (!(bench.reg(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR)) return 0;
  if (bench.reg(QN_REG_ERR_INDEX) != index) return 0x100 | before;
  return bench.reg(QN_REG_ERR_CAUSE);
}

static void test_validation() {
  Bench bench;
  QnModel& model = bench.model;

  check_eq(cause_of(bench, op(0x05)), QN_CAUSE_OPCODE, "OPCODE 0x05");
  check_eq(cause_of(bench, op(0x32)), QN_CAUSE_OPCODE, "OPCODE 0x32");
  check_eq(cause_of(bench, op(0x2E)), QN_CAUSE_OPCODE, "OPCODE 0x2E");
  check_eq(cause_of(bench, op(QN_OP_NOP)), 0, "NOP");

  check_eq(cause_of(bench, dma(QN_OP_LOAD, 6140, kData, 5)), QN_CAUSE_SPAD_EXTENT, "SPAD_EXTENT dma");
  check_eq(cause_of(bench, dma(QN_OP_LOAD, 6139, kData, 5)), 0, "dma up to 6143");
  check_eq(cause_of(bench, dma(QN_OP_STORE, 8190, kData, 3)), QN_CAUSE_SPAD_EXTENT, "SPAD_EXTENT master");
  check_eq(cause_of(bench, dma(QN_OP_STORE, 8190, kData, 2)), 0, "store from master region");
  check_eq(cause_of(bench, vec(QN_OP_RELU, 0, 0, 6143, 1, 1, 17)), QN_CAUSE_SPAD_EXTENT, "SPAD_EXTENT vector");
  check_eq(cause_of(bench, vec(QN_OP_RELU, 0, 6200, 6142, 1, 1, 17)), 0, "unused B not checked");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 6144, 0, 100, 1, 1, 1, 1, 1)), QN_CAUSE_SPAD_EXTENT,
           "SPAD_EXTENT conv A");
  check_eq(cause_of(bench, commit_cmd(6140, 5)), QN_CAUSE_SPAD_EXTENT, "SPAD_EXTENT commit before NOSTEP");

  Command far = dma(QN_OP_LOAD, 0, (1ull << 40) - 64, 2);
  check_eq(cause_of(bench, far), 0, "MEM up to 2^40 - 1");
  Command beyond = dma(QN_OP_LOAD, 0, (1ull << 40) - 64, 3);
  check_eq(cause_of(bench, beyond), QN_CAUSE_MEM_EXTENT, "MEM_EXTENT");
  Command cvt_beyond = dma(QN_OP_LOAD_CVT, 0, (1ull << 40) - 64, 2, QN_FMT_BF16);
  check_eq(cause_of(bench, cvt_beyond), QN_CAUSE_MEM_EXTENT, "MEM_EXTENT cvt");

  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 2, 4, 3)), QN_CAUSE_KERNEL, "KERNEL rows");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 4, 2, 3, QN_EDGE_LEFT, 1)),
           0, "kernel fits with left padding");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 4, 1, 3, QN_EDGE_LEFT, 1)),
           QN_CAUSE_KERNEL, "KERNEL columns");

  check_eq(cause_of(bench, dma(QN_OP_LOAD_CVT, 0, kData + 32, 1, QN_FMT_BF16)), QN_CAUSE_ALIGN, "ALIGN mem");
  Command odd_stride = dma(QN_OP_STORE_CVT, 0, kData, 1);
  odd_stride.set(QN_F_DMA_MSTR1, 3);
  check_eq(cause_of(bench, odd_stride), QN_CAUSE_ALIGN, "ALIGN stride");

  check_eq(cause_of(bench, dma(QN_OP_LOAD, 0, kData, 1, 3)), QN_CAUSE_FIELD, "FIELD fmt 3");
  check_eq(cause_of(bench, dma(QN_OP_LOAD_CVT, 0, kData, 1, QN_FMT_FP32)), QN_CAUSE_FIELD, "FIELD cvt fmt");
  check_eq(cause_of(bench, dma(QN_OP_LOAD, 6144, kData, 1, QN_FMT_BF16)), QN_CAUSE_FIELD, "FIELD master fmt");
  check_eq(cause_of(bench, dma(QN_OP_LOAD_CVT, 6144, kData, 1, QN_FMT_BF16)), QN_CAUSE_FIELD, "FIELD master cvt");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 4, 4, 3, 0xF, 3)), QN_CAUSE_FIELD, "FIELD P");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 64, 64, 3, 0xF, 2)), QN_CAUSE_FIELD,
           "FIELD output above 64");
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 64, 64, 3, 0xF, 1)), 0, "64 output ok");
  check_eq(cause_of(bench, conv(QN_OP_CONV_BWD, 0, 100, 200, 1, 1, 8, 8, 5)), 0, "bwd K 5 ok");
  check_eq(cause_of(bench, fc(QN_OP_FC_BWD, 0, 100, 200, 1, 4, 17, true)), QN_CAUSE_FIELD, "FIELD fc_bwd");
  check_eq(cause_of(bench, fc(QN_OP_FC_FWD, 0, 100, 200, 1, 4, 4, false, true)), QN_CAUSE_FIELD, "FIELD acc");
  check_eq(cause_of(bench, fc(QN_OP_OUTER, 0, 100, 200, 1, 4, 4, false, true)), 0, "outer acc");
  check_eq(cause_of(bench, vec(QN_OP_AVGPOOL, 0, 0, 100, 1, 3, 4)), QN_CAUSE_FIELD, "FIELD pool H");
  check_eq(cause_of(bench, vec(QN_OP_MAXPOOL, 0, 50, 100, 1, 4, 5)), QN_CAUSE_FIELD, "FIELD pool W");

  // lowest code wins
  check_eq(cause_of(bench, conv(QN_OP_CONV_FWD, 0, 100, 200, 1, 1, 2, 2, 3, 0, 3)), QN_CAUSE_KERNEL,
           "KERNEL before FIELD");
  check_eq(cause_of(bench, dma(QN_OP_LOAD_CVT, 6140, kData + 32, 8, QN_FMT_FP32)), QN_CAUSE_SPAD_EXTENT,
           "SPAD_EXTENT before ALIGN");

  // step rules
  check_eq(cause_of(bench, commit_cmd(100, 1)), QN_CAUSE_COMMIT_NOSTEP, "COMMIT_NOSTEP");
  check(bench.reg(QN_REG_STATUS) & QN_STAT_PENDING, "fault outside a step sets PENDING");
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  check_eq(cause_of(bench, op(QN_OP_STEP_BEGIN)), 0, "STEP_BEGIN");
  check_eq(cause_of(bench, dma(QN_OP_LOAD, 6144, kData, 1, QN_FMT_FP32)), QN_CAUSE_MASTER_WRITE, "MASTER_WRITE");
  check(model.discarding(), "fault in a step discards");

  // the rest of the step is discarded up to and including COMMIT
  Bench step;
  step.issue(op(QN_OP_STEP_BEGIN));
  uint32_t bad_index = step.head();
  check_eq(cause_of(step, dma(QN_OP_LOAD, 6144, kData, 1, QN_FMT_BF16)), QN_CAUSE_MASTER_WRITE,
           "MASTER_WRITE before FIELD");
  step.model.mem_write(kData, fp32_word({1.0f}).data(), 32);
  step.clear_irq();
  step.issue(dma(QN_OP_LOAD, 500, kData, 1));
  step.issue(op(QN_OP_STEP_BEGIN));
  check(!step.model.spad_known(500), "discarded load has no effect");
  check_eq(step.reg(QN_REG_ERR_INDEX), bad_index, "discarded commands record nothing");
  check(step.reg(QN_REG_STATUS) & QN_STAT_IN_STEP, "nested STEP_BEGIN discarded");
  step.issue(commit_cmd(7000, 1));
  check(!(step.reg(QN_REG_STATUS) & QN_STAT_IN_STEP), "discarded COMMIT closes the step");
  check_eq(step.reg(QN_REG_H_FLAGS) & 0x3FFF, QN_HF_SKIPPED | QN_SKIP_FAULT << 8, "fault skip cause");
  uint32_t record[8];
  step.model.mem_read(kRecords + 32, record, 32);
  check_eq(record[4], QN_CAUSE_MASTER_WRITE, "record holds first fault cause");
  step.issue(dma(QN_OP_LOAD, 500, kData, 1));
  check(step.model.spad_known(500), "commands after COMMIT run");

  // STEP_NESTED keeps the step flags and discards
  Bench nested;
  nested.issue(op(QN_OP_STEP_BEGIN));
  nested.load_words(0, {fp32_word({from_bits(0x7F800000u)})}, QN_FMT_FP32);
  nested.clear_irq();
  nested.issue(op(QN_OP_STEP_BEGIN));
  check_eq(nested.reg(QN_REG_ERR_CAUSE), QN_CAUSE_STEP_NESTED, "STEP_NESTED");
  check_eq(nested.reg(QN_REG_STEP_COUNT), 1, "nested STEP_BEGIN does not count");
  nested.issue(commit_cmd(0, 1));
  check_eq((nested.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_NONFINITE | QN_SKIP_FAULT, "nested keeps flags");
  check_eq(nested.reg(QN_REG_H_NONFINITE), 1, "nested keeps count");

  // malformed COMMIT inside a step closes it
  Bench bad_commit;
  bad_commit.issue(op(QN_OP_STEP_BEGIN));
  bad_commit.issue(commit_cmd(6140, 8));
  check_eq(bad_commit.reg(QN_REG_ERR_CAUSE), QN_CAUSE_SPAD_EXTENT, "malformed COMMIT cause");
  check(!(bad_commit.reg(QN_REG_STATUS) & QN_STAT_IN_STEP), "malformed COMMIT closes step");
  check_eq(bad_commit.reg(QN_REG_H_FLAGS) & 0x3F01, QN_HF_SKIPPED | QN_SKIP_FAULT << 8, "malformed COMMIT skip");

  // pending flag faults the next step at STEP_BEGIN
  Bench pending;
  pending.issue(op(0x7F));
  check(pending.reg(QN_REG_STATUS) & QN_STAT_PENDING, "pending set");
  pending.clear_irq();
  pending.issue(op(QN_OP_STEP_BEGIN));
  check(pending.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED, "pending step skipped at once");
  check(!(pending.reg(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR), "pending step is not a new error");
  pending.issue(commit_cmd(0, 1));
  check_eq(pending.reg(QN_REG_H_FLAGS) & 0x3FFF, QN_HF_SKIPPED | QN_SKIP_PENDING << 8, "pending cause");
  check(pending.reg(QN_REG_STATUS) & QN_STAT_PENDING, "pending kept");
  pending.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  pending.issue(op(QN_OP_STEP_BEGIN));
  check(!(pending.reg(QN_REG_STATUS) & QN_STAT_STEP_FAULTED), "cleared pending gives a clean step");
}

static void test_faults() {
  // error completion in a step: later commands up to COMMIT may have run
  {
    Bench late;
    late.model.mem_write(kData, fp32_word({1.0f}).data(), 32);
    late.model.add_error_range(kData + 0x8000, kData + 0x801F, 2, true, false);
    late.issue(dma(QN_OP_LOAD, 500, kData, 1));
    late.issue(dma(QN_OP_LOAD, 501, kData, 1));
    late.issue(dma(QN_OP_STORE, 500, kData + 0x100, 1));
    late.issue(op(QN_OP_STEP_BEGIN));
    uint32_t load_index = late.head();
    late.issue(dma(QN_OP_LOAD, 400, kData + 0x8000, 1));
    late.issue(dma(QN_OP_LOAD, 500, kData, 1));
    late.issue(dma(QN_OP_STORE, 501, kData + 0x100, 1));
    check(!late.model.spad_known(500) && late.model.spad_known(501), "load behind error unknown");
    check(!late.model.mem_known(kData + 0x100), "store behind error unknown");
    check_eq(late.reg(QN_REG_ERR_INDEX), load_index, "error completion index");
    check_eq(late.model.reg_known_mask(QN_REG_ERR_CAUSE), 0xFFFFFFFFu, "cause known alone");
    late.issue(op(0x7F));
    check_eq(late.model.reg_known_mask(QN_REG_ERR_INDEX), 0, "index order unknown");
    check_eq(late.model.reg_known_mask(QN_REG_ERR_CAUSE), 0, "cause order unknown");
    late.issue(commit_cmd(0, 1));
    check_eq(late.reg(QN_REG_H_FLAGS) & (QN_HF_SKIPPED | QN_SKIP_FAULT << 8),
             QN_HF_SKIPPED | QN_SKIP_FAULT << 8, "step behind error skipped");
    check(!late.model.mem_known(kRecords + 32 + 16), "first fault cause unknown");
    check(late.model.mem_known(kRecords + 32), "record step known");
    late.issue(dma(QN_OP_LOAD, 500, kData, 1));
    check(late.model.spad_known(500), "commands after COMMIT run");
    late.issue(op(0x7F));
    check_eq(late.model.reg_known_mask(QN_REG_ERR_INDEX), 0xFFFFFFFFu, "later fault known");
  }

  // ring fetch error halts at the first command of the failing beat
  Bench bench;
  QnModel& model = bench.model;
  model.apb_write(QN_REG_CTRL, 0);
  for (int i = 0; i < 6; i++) model.push_command(op(QN_OP_NOP));
  model.add_error_range(kRing + 16 * 4 + 8, kRing + 16 * 4 + 8, 2, true, false);
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  model.run();
  check_eq(bench.reg(QN_REG_RING_TAIL), 4, "fetch halt tail");
  check_eq(bench.reg(QN_REG_ERR_INDEX), 4, "fetch ERR_INDEX");
  check_eq(bench.reg(QN_REG_ERR_CAUSE), QN_CAUSE_FETCH_SLVERR, "fetch cause");
  uint32_t irqs = bench.reg(QN_REG_IRQ_STATUS);
  check((irqs & QN_IRQ_FETCH_HALT) && (irqs & QN_IRQ_ERROR) && (irqs & QN_IRQ_IDLE), "fetch irqs");
  check(bench.reg(QN_REG_STATUS) & QN_STAT_HALTED, "HALTED");
  check(!(bench.reg(QN_REG_STATUS) & QN_STAT_BUSY), "halted is not busy");
  model.clear_error_ranges();
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
  model.run();
  check_eq(bench.reg(QN_REG_RING_TAIL), 6, "HALT_CLEAR resumes");

  // fetch error of the odd command loses the even one of the beat
  model.add_error_range(kRing + 16 * 7, kRing + 16 * 7, 3, true, false);
  model.push_command(op(QN_OP_NOP));
  model.push_command(op(QN_OP_NOP));
  model.run();
  check_eq(bench.reg(QN_REG_RING_TAIL), 6, "beat granularity");
  check_eq(bench.reg(QN_REG_ERR_CAUSE), QN_CAUSE_FETCH_DECERR, "fetch DECERR");
  model.clear_error_ranges();

  // record write error sets PENDING
  StepBench step;
  step.model.add_error_range(kRecords + 32, kRecords + 63, 2, false, true);
  step.issue(op(QN_OP_STEP_BEGIN));
  step.issue(commit_cmd(0, 1));
  check_eq(step.reg(QN_REG_ERR_CAUSE), QN_CAUSE_REC_WRITE, "REC_WRITE");
  check(step.reg(QN_REG_STATUS) & QN_STAT_PENDING, "REC_WRITE sets PENDING");
  check(step.reg(QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, "STEP_DONE after failed record");

  // abort inside a step
  Bench abort;
  abort.issue(op(QN_OP_STEP_BEGIN));
  abort.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  check_eq(abort.reg(QN_REG_ERR_INDEX), 1, "abort index");
  check(abort.model.discarding() && !(abort.reg(QN_REG_STATUS) & QN_STAT_PENDING), "abort in step");
  abort.issue(commit_cmd(0, 1));
  check_eq((abort.reg(QN_REG_H_FLAGS) >> 8) & 0x3F, QN_SKIP_FAULT, "abort skip");

  // abort before the COMMIT decision
  StepBench early;
  early.prepare(std::vector<float>(16, 1.0f), 2.0f, 0.5f);
  early.clear_irq();
  early.issue(op(QN_OP_STEP_BEGIN));
  early.model.push_command(commit_cmd(1100, 1));
  early.model.push_command(op(QN_OP_NOP));
  uint32_t commit_at = early.head() - 2;
  early.model.abort_in_commit();
  early.model.run();
  check_eq(early.reg(QN_REG_H_FLAGS) & 0xFFFF, QN_HF_SKIPPED | QN_SKIP_FAULT << QN_HF_CAUSE_SHIFT,
           "abort before the decision skips");
  check_eq(early.reg(QN_REG_ERR_INDEX), commit_at + 1, "abort before the decision, ERR_INDEX");
  check_eq(early.reg(QN_REG_ERR_CAUSE), QN_CAUSE_ABORT, "abort before the decision, ERR_CAUSE");
  check(!(early.reg(QN_REG_STATUS) & QN_STAT_PENDING), "abort before the decision leaves PENDING");
  check(early.lane32(6200, 0) == 2.0f, "abort before the decision keeps the masters");
  check_eq(early.model.reg_known_mask(QN_REG_H_NORM), 0, "norm open after an abort in COMMIT");
  uint32_t early_record[8];
  early.record(early.reg(QN_REG_STEP_COUNT), early_record);
  check_eq(early_record[4], QN_CAUSE_ABORT, "first fault of the aborted step");
  early.issue(op(QN_OP_STEP_BEGIN));
  early.issue(commit_cmd(1100, 1));
  check_eq(early.reg(QN_REG_H_FLAGS) & QN_HF_SKIPPED, 0, "abort in COMMIT is used up");

  // soft reset in two halves ignores ENABLE, SOFT_RESET and RING_TAIL between them
  Bench halves;
  halves.model.begin_soft_reset();
  check(halves.reg(QN_REG_STATUS) & QN_STAT_SOFT_RESET, "STATUS.SOFT_RESET in the drain");
  halves.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  halves.model.apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  halves.model.apb_write(QN_REG_RING_TAIL, 5);
  check_eq(halves.reg(QN_REG_CTRL), 0, "ENABLE ignored in the drain");
  check_eq(halves.reg(QN_REG_RING_TAIL), 0, "RING_TAIL ignored in the drain");
  halves.model.end_soft_reset();
  check_eq(halves.reg(QN_REG_STATUS) & QN_STAT_SOFT_RESET, 0, "STATUS.SOFT_RESET after the drain");
  check(halves.reg(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET raised after the drain");
  halves.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  check_eq(halves.reg(QN_REG_CTRL), QN_CTRL_ENABLE, "ENABLE taken after the drain");

  // soft reset inside a step
  Bench soft;
  soft.issue(op(QN_OP_STEP_BEGIN));
  soft.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_SOFT_RESET);
  uint32_t status = soft.reg(QN_REG_STATUS);
  check(!(status & QN_STAT_IN_STEP) && (status & QN_STAT_PENDING), "soft reset abandons the step");
  check_eq(soft.reg(QN_REG_CTRL), 0, "soft reset clears ENABLE");
  check(soft.reg(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET raised");
  check_eq(soft.reg(QN_REG_STEP_COUNT), 1, "soft reset keeps STEP_COUNT");
}

// sigmoid of the generated table against double precision
void test_sigmoid_accuracy() {
  QnModel model(16);
  check(model.has_sigmoid_table(), "generated sigmoid table loaded");
  if (!model.has_sigmoid_table()) return;
  double worst = 0.0;
  double worst_derivative = 0.0;
  for (int step = -(1 << 16); step <= (1 << 16); step++) {
    float x = static_cast<float>(step) / 4096.0f;
    double exact = 1.0 / (1.0 + std::exp(-static_cast<double>(x)));
    float s = model.sigmoid(x);
    float derivative = s * (1.0f - s);
    worst = std::max(worst, std::fabs(static_cast<double>(s) - exact));
    worst_derivative = std::max(worst_derivative, std::fabs(static_cast<double>(derivative) - exact * (1.0 - exact)));
  }
  std::printf("sigmoid max error %.3g, derivative max error %.3g\n", worst, worst_derivative);
  check(worst <= 1e-6, "sigmoid within 1e-6");
  check(worst_derivative <= 2e-6, "sigmoid derivative within 2e-6");
}

int main() {
  test_sigmoid_accuracy();
  test_registers();
  test_ring_size();
  test_dma();
  test_conv();
  test_wgrad();
  test_fc();
  test_vector();
  test_commit();
  test_validation();
  test_faults();

  std::printf("%s: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
