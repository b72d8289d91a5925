// Step closure, screening, loss scale and ring corner cases

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "qn_tb.h"

namespace {

constexpr uint64_t kRing = 0x00B0000000ull;
constexpr uint64_t kData = 0x00B1000000ull;
constexpr uint64_t kOut = 0x00B2000000ull;
constexpr uint64_t kOutBytes = 0x80000;
constexpr uint64_t kRecords = 0x00B3000000ull;
constexpr uint32_t kRecordLog2 = 4;
constexpr uint32_t kAllCauses = 0x3F;
constexpr uint32_t kMaster = 6144;
constexpr uint32_t kEta = 0x3C23D70Au;      // 0.01
constexpr uint32_t kOne = 0x3F800000u;      // 1.0
constexpr uint32_t kSmall = 0x3D800000u;    // 2^-4
constexpr uint32_t kHuge = 0x5B800000u;     // 2^56
constexpr uint32_t kBelowHuge = 0x5B7FFFFFu;
constexpr int kRingId = 32;

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

uint32_t read(Harness& tb, uint32_t offset) { return tb.apb->read(offset); }

void expect(uint64_t seen, uint64_t expected, const std::string& what) {
  if (seen != expected)
    throw TestFailure(what + ": expected " + hex(expected) + ", seen " + hex(seen));
}

// Output area holds a known pattern, so a stray or discarded store shows up in the comparison.
void configure(Harness& tb, uint32_t ring_log2) {
  tb.setup_ring(kRing, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecords >> 32));
  tb.write_reg(QN_REG_REC_LOG2, kRecordLog2);
  tb.write_reg(QN_REG_IRQ_ENABLE, kAllCauses);
  std::vector<uint8_t> pattern(kOutBytes);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 29 + 5);
  tb.write_mem(kOut, pattern.data(), pattern.size());
  tb.store_region(kOut, kOutBytes);
  tb.store_region(kRecords, 32u << kRecordLog2);
  tb.enable();
}

uint8_t pattern_byte(uint64_t addr) { return uint8_t((addr - kOut) * 29 + 5); }

void settle(Harness& tb, const std::string& what, uint64_t limit = 2000000) {
  tb.wait_idle_or_fail(limit, what);
  tb.run_model();
  tb.check_regs();
}

void clear_faults(Harness& tb) {
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
}

// Both rings get the commands and nobody runs them yet.
std::vector<uint32_t> queue(Harness& tb, const std::vector<QnCmd>& cmds) {
  std::vector<uint32_t> indices;
  for (const auto& cmd : cmds) {
    tb.model->push_command(Harness::to_model(cmd));
    indices.push_back(tb.ring->write(cmd));
  }
  return indices;
}

uint32_t causes(uint32_t flags) { return (flags >> QN_HF_CAUSE_SHIFT) & QN_HF_CAUSE_MASK; }
int step_exp(uint32_t flags) { return int8_t(flags >> QN_HF_EXP_SHIFT); }
int next_exp(uint32_t flags) { return int8_t(flags >> QN_HF_NEXT_EXP_SHIFT); }

void expect_outcome(Harness& tb, bool skipped, uint32_t cause_bits, const std::string& what) {
  uint32_t flags = read(tb, QN_REG_H_FLAGS);
  char text[240];
  snprintf(text, sizeof text, "%s: expected %s with causes 0x%02x, seen H_FLAGS 0x%08x",
           what.c_str(), skipped ? "skipped" : "committed", cause_bits, flags);
  if (bool(flags & QN_HF_SKIPPED) != skipped || causes(flags) != cause_bits)
    throw TestFailure(text);
}

uint64_t record_addr(uint32_t step) {
  return kRecords + 32ull * (step & ((1u << kRecordLog2) - 1));
}

bool same_bytes(Harness& tb, uint64_t a, uint64_t b, size_t bytes) {
  std::vector<uint8_t> x(bytes), y(bytes);
  tb.mem->read(a, x.data(), bytes);
  tb.mem->read(b, y.data(), bytes);
  return x == y;
}

// two master words at +0 and one copy word at +0x80
bool same_update(Harness& tb, uint64_t a, uint64_t b) {
  return same_bytes(tb, a, b, 64) && same_bytes(tb, a + 0x80, b + 0x80, 32);
}

size_t differing_words(Harness& tb, uint64_t a, uint64_t b, size_t words) {
  size_t count = 0;
  for (size_t i = 0; i < words; i++) count += tb.mem->read32(a + 4 * i) != tb.mem->read32(b + 4 * i);
  return count;
}

float to_float(uint32_t raw) {
  float value;
  memcpy(&value, &raw, 4);
  return value;
}

uint32_t random_fp32(Harness& tb, float scale) {
  return qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(scale))) ^ uint32_t(tb.rng() & 0xFFFF);
}

std::vector<uint16_t> random_words_bf16(Harness& tb, size_t words, float scale) {
  std::vector<uint16_t> values(words * 16);
  for (auto& value : values) value = tb.random_bf16(scale);
  return values;
}

// 2^exponent as FP32 bits, normal range only
uint32_t pow2_bits(int exponent) { return uint32_t(exponent + 127) << 23; }

// Single-beat bursts over a strided memory range keep the DMA busy for thousands of cycles.
QnCmd slow_load(uint32_t spad, uint64_t mem, uint32_t planes) {
  return qn_dma(QN_OP_LOAD, QN_FMT_BF16, spad, mem, 1, 64, planes, 2, 128, 1, 64);
}
uint64_t slow_word_addr(uint64_t mem, uint32_t word) {
  return mem + (uint64_t(word / 64) * 128 + uint64_t(word % 64) * 2) * 32;
}

// commit table word: the entry in the low 128 bits, the upper lanes as given
void table_word(uint8_t out[32], const QnCmd& entry, const uint16_t upper[8]) {
  entry.bytes(out);
  for (int lane = 0; lane < 8; lane++) {
    out[16 + 2 * lane] = uint8_t(upper[lane]);
    out[17 + 2 * lane] = uint8_t(upper[lane] >> 8);
  }
}

void write_table(Harness& tb, uint64_t addr, const std::vector<QnCmd>& entries) {
  const uint16_t zero[8] = {};
  std::vector<uint8_t> bytes(32 * entries.size());
  for (size_t i = 0; i < entries.size(); i++) table_word(&bytes[32 * i], entries[i], zero);
  tb.write_mem(addr, bytes.data(), bytes.size());
}

}  // namespace

// COMMIT of 16384 elements with a late fault in pass 2 and a failing record write

QN_TEST(review_commit_late_fault) {
  constexpr uint32_t kWords = 2048;
  constexpr uint32_t kSpGrad = 0, kSpCopy = 2048, kSpTable = 3072;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x10000, kTableMem = kData + 0x20000;
  constexpr uint64_t kPhase = 0x20000, kPhaseBytes = 0x18000;
  tb.watchdog = 40000000;
  configure(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  // gradients scaled by 2^16 (the reset exponent), masters near one
  std::vector<uint32_t> values(kWords * 8);
  for (auto& value : values) value = qn_f32_bits(to_float(random_fp32(tb, 1.0f)) * 65536.0f);
  tb.write_mem(kGradMem, values.data(), values.size() * 4);
  for (auto& value : values) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, values.data(), values.size() * 4);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpGrad, kMaster, kSpCopy, 8192, kEta),
               qn_table_entry(kSpGrad + 1024, kMaster + 1024, kSpCopy + 512, 8192, kEta)});
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kMaster, kMasterMem, kWords)});
  settle(tb, "the loads");

  // Gradients and table are loaded again before every step and the table is stored after it,
  // so a COMMIT that writes outside its ranges is seen and cannot spoil the next step.
  constexpr uint32_t kCommitAt = 3;
  auto step = [&](uint32_t phase) {
    uint64_t out = kOut + phase * kPhase;
    return std::vector<QnCmd>{qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpGrad, kGradMem, kWords),
                              qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2), qn_step_begin(),
                              qn_commit(kSpTable, 2),
                              qn_dma_block(QN_OP_STORE, 0, kMaster, out, kWords),
                              qn_dma_block(QN_OP_STORE, 0, kSpCopy, out + 0x10000, kWords / 2),
                              qn_store(kSpTable, out + 0x18000, 2)};
  };
  auto wait_committing = [&](bool level) {
    uint64_t end = tb.cycles + 1000000;
    while (bool(read(tb, QN_REG_STATUS) & QN_STAT_COMMITTING) != level)
      tb.check(tb.cycles < end, std::string("STATUS.COMMITTING never ") + (level ? "rose" : "fell"));
  };

  // record write of step 1 gets SLVERR
  uint64_t bad_record = record_addr(1);
  tb.mem->add_error(bad_record, 32, QnAxiMem::SLVERR, false, true);
  tb.model->add_error_range(bad_record, bad_record + 31, QnAxiMem::SLVERR, false, true);
  std::vector<uint32_t> indices = queue(tb, step(0));
  tb.ring->doorbell();
  wait_committing(true);
  uint64_t start = tb.cycles;
  wait_committing(false);
  uint64_t duration = tb.cycles - start;
  tb.note("COMMIT of 16384 elements held STATUS.COMMITTING for about " + std::to_string(duration) +
          " cycles");
  settle(tb, "the step with a failing record write");
  expect_outcome(tb, false, 0, "step 1 with a failing record write");
  expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_REC_WRITE, "ERR_CAUSE after the failed record write");
  expect(read(tb, QN_REG_ERR_INDEX), indices[kCommitAt], "ERR_INDEX after the failed record write");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, "STATUS.PENDING not set by REC_WRITE");
  tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, "STEP_DONE not raised");
  std::vector<std::string> deferred;
  auto count_moved = [&](uint64_t out, uint64_t before, const std::string& what) {
    size_t first_entry = differing_words(tb, out, before, 8192);
    size_t second_entry = differing_words(tb, out + 0x8000, before + 0x8000, 8192);
    if (first_entry < 8192 * 9 / 10 || second_entry < 8192 * 9 / 10)
      deferred.push_back(what + " moved " + std::to_string(first_entry) + " of 8192 masters of entry 0 and " +
                         std::to_string(second_entry) + " of entry 1");
  };
  count_moved(kOut, kMasterMem, "step 1");

  // step 2 is faulted by the pending flag
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  queue(tb, step(1));
  tb.ring->doorbell();
  settle(tb, "the step after REC_WRITE");
  expect_outcome(tb, true, QN_SKIP_PENDING, "step 2 after REC_WRITE");
  tb.check(same_bytes(tb, kOut, kOut + kPhase, kPhaseBytes),
           "masters or copies changed by the step skipped for REC_WRITE");
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  clear_faults(tb);

  // ABORT late in the COMMIT of step 3. Pass 2 reads twice the words pass 1 reads and writes
  // more, so three quarters into COMMITTING lies past the decision.
  std::vector<QnCmd> cmds = step(2);
  uint32_t commit_index = (tb.ring->head() + kCommitAt) & mask;
  for (uint32_t i = 0; i <= kCommitAt; i++) tb.model->push_command(Harness::to_model(cmds[i]));
  tb.model->run();
  for (const auto& cmd : cmds) tb.ring->write(cmd);
  tb.ring->doorbell();
  wait_committing(true);
  start = tb.cycles;
  bool committing = true;
  while (committing && tb.cycles < start + duration * 3 / 4) {
    tb.run_cycles(30);
    committing = read(tb, QN_REG_STATUS) & QN_STAT_COMMITTING;
  }
  uint64_t abort_cycle = tb.cycles;
  tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  if (!committing) {
    tb.wait_idle_or_fail(2000000, "the step with a late abort");
    throw TestFailure("COMMIT of step 3 ended after " + std::to_string(abort_cycle - start) +
                      " cycles, before the abort (H_FLAGS " + hex(read(tb, QN_REG_H_FLAGS)) +
                      ", H_NORM " + hex(read(tb, QN_REG_H_NORM)) + ", STATUS " +
                      hex(read(tb, QN_REG_STATUS)) + ")");
  }
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  for (size_t i = kCommitAt + 1; i < cmds.size(); i++)
    tb.model->push_command(Harness::to_model(cmds[i]));
  tb.wait_idle_or_fail(2000000, "the step with a late abort");
  tb.run_model();
  tb.note("ABORT written " + std::to_string(abort_cycle - start) + " cycles into the run");

  // Whether a fault after the decision counts as the step's first fault is left open, so the
  // fault word of this record is noted and not compared.
  uint32_t record_fault = tb.mem->read32(record_addr(3) + 16);
  tb.model->mem_forget(record_addr(3) + 16, 4);
  tb.note("health record of step 3 carries fault cause " + hex(record_fault));
  uint32_t flags = read(tb, QN_REG_H_FLAGS);
  tb.check(!(flags & QN_HF_SKIPPED),
           "step 3 skipped by an abort written late in its COMMIT (H_FLAGS " + hex(flags) + ")");
  expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_ABORT, "ERR_CAUSE after the late abort");
  expect(read(tb, QN_REG_ERR_INDEX), (commit_index + 1) & mask, "ERR_INDEX after the late abort");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, "STATUS.PENDING not set by the late abort");
  tb.check_regs();
  count_moved(kOut + 2 * kPhase, kOut + kPhase, "step 3");

  // step 4 is faulted by the pending flag
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  queue(tb, step(3));
  tb.ring->doorbell();
  settle(tb, "the step after the late abort");
  expect_outcome(tb, true, QN_SKIP_PENDING, "step 4 after the late abort");
  tb.check(same_bytes(tb, kOut + 2 * kPhase, kOut + 3 * kPhase, kPhaseBytes),
           "masters or copies changed by the step skipped for the abort");
  for (const auto& text : deferred) tb.note("FAILED " + text);
  tb.check_all();
  tb.check(deferred.empty(), deferred.empty() ? "" : deferred.front());
}

// A NaN or oversized gradient left in a buffer that the step does not rewrite

QN_TEST(review_stale_nan_gradient) {
  constexpr uint32_t kSpA = 0, kSpB = 1, kSpClean = 2, kSpGrad = 8, kSpGrad2 = 10, kSpOther = 12;
  constexpr uint32_t kSpTable = 16, kSpCopy = 20;
  constexpr uint64_t kMaps = kData, kGrads = kData + 0x100, kMasterMem = kData + 0x400;
  constexpr uint64_t kTableMem = kData + 0x500;
  tb.watchdog = 20000000;
  configure(tb, 6);

  // A holds a NaN in lane 15
  std::vector<uint16_t> maps = random_words_bf16(tb, 3, 1.0f);
  maps[15] = 0x7FC1;
  tb.write_mem(kMaps, maps.data(), maps.size() * 2);
  std::vector<uint32_t> grads(32);
  for (auto& value : grads) value = random_fp32(tb, 4.0f);
  tb.write_mem(kGrads, grads.data(), grads.size() * 4);
  std::vector<uint32_t> masters(32);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta),
               qn_table_entry(kSpGrad2, kMaster + 2, kSpCopy + 1, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpA, kMaps, 3), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 4),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2), qn_load(QN_FMT_FP32, kSpGrad, kGrads, 4)});
  settle(tb, "the loads");

  uint32_t slot = 0;
  auto close = [&]() {
    uint64_t out = kOut + 0x100 * slot++;
    return std::vector<QnCmd>{qn_commit(kSpTable, 2), qn_store(kMaster, out, 4),
                              qn_store(kSpCopy, out + 0x80, 2)};
  };
  auto unchanged = [&](const std::string& what) {
    uint64_t out = kOut + 0x100 * (slot - 1);
    tb.check(same_bytes(tb, out, kMasterMem, 128), what + ": masters changed");
    if (slot >= 2) tb.check(same_bytes(tb, out + 0x80, out - 0x80, 64), what + ": copies changed");
  };
  auto expect_skip_step = [&](const std::string& what) {
    expect(read(tb, QN_REG_SKIP_STEP), read(tb, QN_REG_STEP_COUNT), what + ": SKIP_STEP");
    tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_STEP_SKIPPED, what + ": STEP_SKIPPED not raised");
  };

  // step A writes the NaN into the first gradient buffer
  std::vector<QnCmd> cmds = {qn_step_begin(),
                             qn_mse_grad({kSpA, false}, {kSpB, false}, {kSpGrad, true}, 1, 1, 16, kOne)};
  std::vector<QnCmd> tail = close();
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "step A");
  expect_outcome(tb, true, QN_SKIP_NONFINITE, "step A with a NaN gradient");
  expect(read(tb, QN_REG_H_NONFINITE), 1, "H_NONFINITE of step A");
  expect_skip_step("step A");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // step B writes another buffer only, and its table still names the stale one
  cmds = {qn_step_begin(),
          qn_mse_grad({kSpClean, false}, {kSpB, false}, {kSpOther, true}, 1, 1, 16, kOne)};
  tail = close();
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "step B");
  expect_outcome(tb, true, QN_SKIP_GRAD_READ, "step B reading the stale NaN");
  expect(read(tb, QN_REG_H_NONFINITE), 0, "H_NONFINITE of step B");
  expect(read(tb, QN_REG_H_NORM), 0, "H_NORM of step B");
  expect_skip_step("step B");
  unchanged("step B");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // Gradients loaded before STEP_BEGIN are never screened, so only pass 1 can catch them. The
  // last variant is exactly 2^(56+e), the smallest value pass 1 must refuse.
  struct Variant {
    const char* name;
    bool second_entry;
    int exponent_offset;
    uint32_t raw;
  };
  const Variant variants[] = {
      {"signalling NaN", false, 0, 0x7F800001u},
      {"-inf", false, 0, 0xFF800000u},
      {"2^(56+e)", true, 56, 0},
  };
  for (const auto& variant : variants) {
    int e = int8_t(read(tb, QN_REG_LS_EXP));
    std::vector<uint32_t> bad(grads);
    bad[variant.second_entry ? 31 : 15] =
        variant.exponent_offset ? pow2_bits(variant.exponent_offset + e) | 0x80000000u : variant.raw;
    uint64_t addr = kData + 0x1000 + 0x100 * slot;
    tb.write_mem(addr, bad.data(), bad.size() * 4);
    cmds = {qn_load(QN_FMT_FP32, kSpGrad, addr, 4), qn_step_begin()};
    tail = close();
    cmds.insert(cmds.end(), tail.begin(), tail.end());
    tb.push(cmds);
    settle(tb, std::string("the step with a loaded ") + variant.name);
    expect_outcome(tb, true, QN_SKIP_GRAD_READ, std::string("gradient loaded as ") + variant.name);
    expect(read(tb, QN_REG_H_NONFINITE), 0, std::string("H_NONFINITE with ") + variant.name);
    expect_skip_step(variant.name);
    unchanged(variant.name);
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  }

  // one step below the limit commits
  int e = int8_t(read(tb, QN_REG_LS_EXP));
  std::vector<uint32_t> near(grads);
  near[31] = pow2_bits(56 + e) - 1;
  uint64_t addr = kData + 0x1000 + 0x100 * slot;
  tb.write_mem(addr, near.data(), near.size() * 4);
  cmds = {qn_load(QN_FMT_FP32, kSpGrad, addr, 4), qn_step_begin()};
  tail = close();
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "the step just below the limit");
  expect_outcome(tb, false, 0, "gradient just below 2^(56+e)");
  tb.check_all();
}

// STEP_BEGIN inside a step and COMMIT outside one

QN_TEST(review_step_order) {
  constexpr uint32_t kSpOne = 0, kSpZero = 1, kSpBad = 2, kSpWitness = 3, kSpGrad = 8;
  constexpr uint32_t kSpTable = 16, kSpCopy = 20;
  constexpr uint64_t kMaps = kData, kMasterMem = kData + 0x100, kTableMem = kData + 0x200;
  tb.watchdog = 20000000;
  configure(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  // one, zero, two non-finite lanes, witness data
  std::vector<uint16_t> maps(64, 0);
  maps[0] = 0x3F80;
  std::vector<uint16_t> noise = random_words_bf16(tb, 2, 1.0f);
  std::copy(noise.begin(), noise.end(), maps.begin() + 32);
  maps[32 + 3] = 0xFFC0;
  maps[32 + 9] = 0x7F80;
  tb.write_mem(kMaps, maps.data(), maps.size() * 2);
  std::vector<uint32_t> masters(16);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpOne, kMaps, 2), qn_load(QN_FMT_BF16, kSpWitness, kMaps + 0x60, 1),
           qn_load(QN_FMT_FP32, kMaster, kMasterMem, 2), qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  const QnCmd overflow =
      qn_mse_grad({kSpOne, false}, {kSpZero, false}, {kSpGrad, true}, 1, 1, 16, kHuge);
  const QnCmd clean = qn_mse_grad({kSpOne, false}, {kSpZero, false}, {kSpGrad, true}, 1, 1, 16, kOne);
  auto close = [&](uint64_t out) {
    return std::vector<QnCmd>{qn_commit(kSpTable, 1), qn_store(kMaster, out, 2),
                              qn_store(kSpCopy, out + 0x80, 1)};
  };

  // two non-finite loads and an overflow, then LS_EXP is written while the step is open
  tb.push({qn_step_begin(), qn_load(QN_FMT_BF16, kSpBad, kMaps + 0x40, 1), overflow});
  settle(tb, "the first half of step 1");
  tb.write_reg(QN_REG_LS_EXP, 5);

  // The nested STEP_BEGIN must keep the flags, the count and the exponent of step 1.
  std::vector<QnCmd> cmds = {qn_step_begin(), qn_load(QN_FMT_BF16, kSpWitness, kMaps + 0x40, 1),
                             qn_store(kSpWitness, kOut + 0x1000, 1), clean};
  std::vector<QnCmd> tail = close(kOut);
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  uint32_t nested = tb.ring->head();
  tb.push(cmds);
  settle(tb, "step 1 with a nested STEP_BEGIN");
  expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_STEP_NESTED, "ERR_CAUSE of the nested STEP_BEGIN");
  expect(read(tb, QN_REG_ERR_INDEX), nested, "ERR_INDEX of the nested STEP_BEGIN");
  expect(read(tb, QN_REG_STEP_COUNT), 1, "STEP_COUNT after a nested STEP_BEGIN");
  expect_outcome(tb, true, QN_SKIP_NONFINITE | QN_SKIP_OVERFLOW | QN_SKIP_FAULT,
                 "step 1 with a nested STEP_BEGIN");
  expect(read(tb, QN_REG_H_NONFINITE), 2, "H_NONFINITE of step 1");
  uint32_t flags = read(tb, QN_REG_H_FLAGS);
  expect(step_exp(flags), 16, "exponent of step 1");
  expect(next_exp(flags), 15, "exponent after step 1");
  expect(tb.mem->read32(record_addr(1) + 16), QN_CAUSE_STEP_NESTED, "fault cause in record 1");
  for (uint64_t addr = kOut + 0x1000; addr < kOut + 0x1020; addr++) {
    uint8_t byte;
    tb.mem->read(addr, &byte, 1);
    tb.check(byte == pattern_byte(addr), "discarded STORE after the nested STEP_BEGIN wrote memory");
  }
  tb.check(same_bytes(tb, kOut, kMasterMem, 64), "masters changed by step 1");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // step 2 takes the held exponent
  cmds = {qn_step_begin(), clean};
  tail = close(kOut + 0x100);
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "step 2");
  expect_outcome(tb, false, 0, "step 2");
  flags = read(tb, QN_REG_H_FLAGS);
  expect(step_exp(flags), 5, "exponent of step 2 after LS_EXP was written in step 1");
  expect(read(tb, QN_REG_STEP_COUNT), 2, "STEP_COUNT after step 2");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // COMMIT with no step open leaves every step register alone
  const uint32_t kept[] = {QN_REG_H_STEP,   QN_REG_H_NORM,   QN_REG_H_NONFINITE, QN_REG_H_FLAGS,
                           QN_REG_LS_EXP,   QN_REG_LS_CLEAN, QN_REG_STEP_COUNT,  QN_REG_SKIP_STEP};
  uint32_t before[8];
  for (int i = 0; i < 8; i++) before[i] = read(tb, kept[i]);
  uint32_t lone = tb.ring->head();
  tb.push(close(kOut + 0x200));
  settle(tb, "COMMIT outside a step");
  expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_COMMIT_NOSTEP, "ERR_CAUSE of COMMIT outside a step");
  expect(read(tb, QN_REG_ERR_INDEX), lone & mask, "ERR_INDEX of COMMIT outside a step");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, "STATUS.PENDING not set by COMMIT_NOSTEP");
  uint32_t irq = read(tb, QN_REG_IRQ_STATUS);
  tb.check((irq & QN_IRQ_ERROR) && !(irq & (QN_IRQ_STEP_DONE | QN_IRQ_STEP_SKIPPED)),
           "IRQ_STATUS after COMMIT outside a step: " + hex(irq));
  for (int i = 0; i < 8; i++)
    expect(read(tb, kept[i]), before[i], "register " + hex(kept[i]) + " after COMMIT_NOSTEP");
  tb.check(same_update(tb, kOut + 0x200, kOut + 0x100), "masters changed by COMMIT_NOSTEP");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // step 3 pays for the pending flag, step 4 is clean again
  cmds = {qn_step_begin(), clean};
  tail = close(kOut + 0x300);
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "step 3");
  expect_outcome(tb, true, QN_SKIP_PENDING, "step 3 after COMMIT_NOSTEP");
  tb.check(same_update(tb, kOut + 0x300, kOut + 0x100), "masters changed by step 3");
  clear_faults(tb);
  cmds = {qn_step_begin(), clean};
  tail = close(kOut + 0x400);
  cmds.insert(cmds.end(), tail.begin(), tail.end());
  tb.push(cmds);
  settle(tb, "step 4");
  expect_outcome(tb, false, 0, "step 4 after PEND_CLEAR");
  tb.check_all();
}

// Soft reset with a long queue behind a slow load inside a step

QN_TEST(review_soft_reset_queue) {
  constexpr uint32_t kSlowWords = 1024, kSpOnes = 2000, kSpTable = 2001, kSpGrad = 2002;
  constexpr uint32_t kSpCopy = 2004, kSpSideCounter = 2005;
  constexpr uint32_t kPairs = 40;
  constexpr uint64_t kSlowMem = kData, kOnesMem = kData + 0x40000, kMasterMem = kData + 0x40100;
  constexpr uint64_t kTableMem = kData + 0x40200, kZeroMem = kData + 0x40300;
  tb.watchdog = 40000000;
  configure(tb, 8);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint16_t> slow = random_words_bf16(tb, 16 * 128, 1.0f);
  tb.write_mem(kSlowMem, slow.data(), slow.size() * 2);
  std::vector<uint8_t> zero(64, 0);
  tb.write_mem(slow_word_addr(kSlowMem, kSlowWords - 1), zero.data(), 32);
  tb.write_mem(kZeroMem, zero.data(), 64);
  std::vector<uint16_t> ones(16, 0x3F80);
  tb.write_mem(kOnesMem, ones.data(), 32);
  std::vector<uint32_t> masters(16);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta)});

  // one clean step at e = 10 leaves LS_CLEAN at 1
  tb.write_reg(QN_REG_LS_EXP, 10);
  tb.push({qn_load(QN_FMT_BF16, kSpOnes, kOnesMem, 1), qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1),
           qn_load(QN_FMT_FP32, kSpGrad, kZeroMem, 2), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 2),
           qn_load(QN_FMT_BF16, kSpSideCounter, kZeroMem, 1), qn_step_begin(),
           qn_commit(kSpTable, 1)});
  settle(tb, "the clean step");
  expect(read(tb, QN_REG_LS_CLEAN), 1, "LS_CLEAN after the clean step");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // Every ADD bumps one counter word and the STORE after it records the count, so a command run
  // twice or not at all leaves a wrong slot. In the first round the counter is the last word of
  // the slow load, so the whole chain waits behind it. In the second it is a word of its own and
  // the chain runs beside the load until the reset cuts it.
  auto slot_value = [](uint32_t j) { return qn_f32_to_bf16(float(j + 1)); };
  uint32_t clean = 1;
  auto round = [&](uint32_t counter_word, uint64_t slots, uint32_t stores_before_reset) {
    const QnMap counter{counter_word, false};
    std::vector<QnCmd> stream = {qn_step_begin(), slow_load(0, kSlowMem, kSlowWords / 64)};
    for (uint32_t j = 0; j < kPairs; j++) {
      stream.push_back(qn_add(counter, {kSpOnes, false}, counter, 1, 1, 16));
      stream.push_back(qn_store(counter_word, slots + 32 * j, 1));
    }
    stream.push_back(qn_commit(kSpTable, 1));
    stream.push_back(qn_store(kMaster, slots + 0x2000, 2));
    uint32_t first = tb.ring->head();
    for (const auto& cmd : stream) {
      tb.model->push_command(Harness::to_model(cmd));
      tb.ring->write(cmd);
    }
    tb.ring->doorbell();

    // reset with the slow load in flight, after the given number of slots were written
    uint64_t end = tb.cycles + 200000;
    while (((read(tb, QN_REG_RING_TAIL) - first) & mask) < 6 ||
           tb.mem->stats.outstanding_reads == 0)
      tb.check(tb.cycles < end, "the queue never filled behind the slow load");
    if (stores_before_reset) {
      uint64_t last = slots + 32 * (stores_before_reset - 1);
      while (!tb.mem->dut_written(last)) {
        tb.check(tb.cycles < end, "the chain beside the slow load never reached its slot");
        tb.run_cycles(8);
      }
    } else {
      tb.run_cycles(400);
    }
    tb.check(tb.mem->stats.outstanding_reads > 0, "the slow load finished before the reset");
    uint32_t fetched = (read(tb, QN_REG_RING_TAIL) - first) & mask;
    tb.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
    end = tb.cycles + 2000000;
    while (read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
      tb.check(tb.cycles < end, "soft reset never finished");
      tb.run_cycles(16);
    }
    tb.check(tb.mem->idle(), "AXI transactions outstanding after the soft reset");
    uint32_t tail = read(tb, QN_REG_RING_TAIL);
    uint32_t dispatched = (tail - first) & mask;
    tb.note(std::to_string(fetched) + " commands fetched shortly before the reset, " +
            std::to_string(dispatched) + " of " + std::to_string(stream.size()) + " dispatched");
    tb.check(dispatched < stream.size(), "the soft reset dropped nothing, so it came too late");
    tb.check(dispatched >= 2, "the slow load was not dispatched before the reset");

    // slots of dispatched STOREs hold their count, the others still hold the pattern
    for (uint32_t j = 0; j < kPairs; j++) {
      bool ran = 3 + 2 * j < dispatched;
      for (uint32_t lane = 0; lane < 16; lane++) {
        uint64_t addr = slots + 32 * j + 2 * lane;
        uint16_t seen;
        tb.mem->read(addr, &seen, 2);
        uint16_t expected =
            ran ? slot_value(j) : uint16_t(pattern_byte(addr) | pattern_byte(addr + 1) << 8);
        if (seen != expected)
          throw TestFailure("slot " + std::to_string(j) + " lane " + std::to_string(lane) +
                            (ran ? " (STORE dispatched)" : " (STORE dropped)") + ": expected " +
                            hex(expected) + ", seen " + hex(seen));
      }
    }
    uint32_t status = read(tb, QN_REG_STATUS);
    tb.check(status & QN_STAT_PENDING, "pending flag not set by a soft reset inside a step");
    tb.check(!(status & QN_STAT_IN_STEP), "STATUS.IN_STEP still set after the soft reset");
    tb.check(!(read(tb, QN_REG_CTRL) & QN_CTRL_ENABLE), "CTRL.ENABLE still set after the soft reset");
    tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET cause not raised");
    expect(read(tb, QN_REG_LS_EXP), 10, "LS_EXP after the soft reset");
    expect(read(tb, QN_REG_LS_CLEAN), clean, "LS_CLEAN after the soft reset");

    // The model never sees BUSY fall in the drain, so IDLE is cleared on the DUT side only.
    tb.run_model(int(dispatched));
    tb.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
    tb.model->run();
    tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_IDLE, "IDLE not raised by the drain");
    if (!(tb.model->apb_read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE))
      tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_IDLE);
    tb.check_regs();
    tb.check_memory();

    // resume at the first dropped command, whose step is gone, so COMMIT meets no step
    tb.write_reg(QN_REG_RING_TAIL, tail);
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
    tb.enable();
    settle(tb, "the resumed stream", 4000000);
    for (uint32_t j = 0; j < kPairs; j++) {
      uint16_t seen;
      tb.mem->read(slots + 32 * j, &seen, 2);
      if (seen != slot_value(j))
        throw TestFailure("after the resume slot " + std::to_string(j) + " holds " + hex(seen) +
                          ", expected " + hex(slot_value(j)));
    }
    expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_COMMIT_NOSTEP, "ERR_CAUSE of the resumed COMMIT");
    tb.check_memory();

    // recovery
    clear_faults(tb);
    tb.push({qn_step_begin(), qn_commit(kSpTable, 1), qn_store(kMaster, slots + 0x2100, 2)});
    settle(tb, "the step after recovery");
    expect_outcome(tb, false, 0, "step after the soft reset");
    expect(step_exp(read(tb, QN_REG_H_FLAGS)), 10, "exponent of the step after the soft reset");
    expect(read(tb, QN_REG_LS_CLEAN), ++clean, "LS_CLEAN after the step after the soft reset");
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  };

  round(kSlowWords - 1, kOut, 0);
  round(kSpSideCounter, kOut + 0x4000, 8);
  tb.check_all();
}


QN_TEST(review_raw_not_screened) {
  constexpr uint32_t kSpTable = 0, kSpMask = 2, kSpDy = 3, kSpDx = 4, kSpX = 8, kSpPool = 12;
  constexpr uint32_t kSpMask2 = 13, kSpGrad = 16, kSpCopy = 20, kSpView = 24;
  constexpr uint32_t kMasterHigh = 8064;  // bits 12:7 set, so the MASTER lane reads as 0x7F8x
  constexpr uint64_t kTableMem = kData, kMaskMem = kData + 0x40, kDyMem = kData + 0x60;
  constexpr uint64_t kXMem = kData + 0x80, kGradMem = kData + 0x100, kMasterMem = kData + 0x200;
  tb.watchdog = 20000000;
  configure(tb, 6);

  // Reserved table bits 29 and 30 make the MASTER lane an infinity or NaN, the low half of each
  // eta is a NaN or infinity pattern, reserved lanes 3, 5 and 8 to 15 hold more of them.
  uint8_t table[64];
  QnCmd entry0 = qn_table_entry(kSpGrad, kMasterHigh, kSpCopy, 16, 0x3C23FF80u);
  entry0.set(29, 2, 3).set(48, 16, 0x7FC0).set(80, 16, 0xFFFF);
  QnCmd entry1 = qn_table_entry(kSpGrad + 2, kMasterHigh + 2, kSpCopy + 1, 16, 0x3A83FFC1u);
  entry1.set(29, 2, 3).set(48, 16, 0xFF80).set(80, 16, 0x7F81);
  const uint16_t upper0[8] = {0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7F81, 0xFFFF, 0x7FFF, 0xFF80};
  const uint16_t upper1[8] = {0xFFC0, 0x7F80, 0x0000, 0x7FC0, 0x3F80, 0xFF81, 0x7F80, 0xFFFF};
  table_word(table, entry0, upper0);
  table_word(table + 32, entry1, upper1);
  tb.write_mem(kTableMem, table, sizeof table);

  // mask of a 2x20 map pooled to 1x10, pad lanes 10 to 15 as non-finite patterns
  const uint16_t mask_lanes[16] = {0, 1, 2, 3, 3, 2, 1, 0, 2, 1,
                                   0xFF80, 0x7FC0, 0x7F80, 0xFFFF, 0x7F81, 0xFFC0};
  tb.write_mem(kMaskMem, mask_lanes, 32);
  std::vector<uint16_t> dy = random_words_bf16(tb, 1, 2.0f);
  std::fill(dy.begin() + 10, dy.end(), 0);
  tb.write_mem(kDyMem, dy.data(), 32);
  std::vector<uint16_t> x = random_words_bf16(tb, 4, 2.0f);
  for (int row = 0; row < 2; row++) std::fill(x.begin() + 32 * row + 20, x.begin() + 32 * row + 32, 0);
  tb.write_mem(kXMem, x.data(), 128);
  std::vector<uint32_t> grads(32);
  for (auto& value : grads) value = qn_f32_bits(to_float(random_fp32(tb, 1.0f)) * 65536.0f);
  tb.write_mem(kGradMem, grads.data(), 128);
  std::vector<uint32_t> masters(32);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 128);
  tb.push({qn_load(QN_FMT_FP32, kMasterHigh, kMasterMem, 4)});
  settle(tb, "the master load");

  // step 1 loads the RAW words inside the step and must commit
  tb.push({qn_step_begin(), qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2),
           qn_load(QN_FMT_RAW, kSpMask, kMaskMem, 1), qn_load(QN_FMT_BF16, kSpDy, kDyMem, 1),
           qn_load(QN_FMT_BF16, kSpX, kXMem, 4), qn_load(QN_FMT_FP32, kSpGrad, kGradMem, 4),
           qn_maxpool({kSpX, false}, {kSpMask2, false}, {kSpPool, false}, 1, 2, 20),
           qn_maxpool_bwd({kSpDy, false}, {kSpMask, false}, {kSpDx, false}, 1, 2, 20),
           qn_commit(kSpTable, 2), qn_store(kMasterHigh, kOut, 4),
           qn_store(kSpCopy, kOut + 0x80, 2), qn_store(kSpDx, kOut + 0x100, 4),
           qn_store(kSpPool, kOut + 0x180, 2), qn_store(kSpMask, kOut + 0x1C0, 1)});
  settle(tb, "step 1 with RAW words");
  expect_outcome(tb, false, 0, "step 1 with non-finite patterns in RAW words");
  expect(read(tb, QN_REG_H_NONFINITE), 0, "H_NONFINITE of step 1");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

  // The same bytes loaded as BF16 and as FP32 in step 2 are counted lane by lane.
  uint32_t expected_count = 0;
  for (int i = 0; i < 32; i++) {
    uint16_t lane = uint16_t(table[2 * i] | table[2 * i + 1] << 8);
    expected_count += (lane & 0x7F80) == 0x7F80;
  }
  for (int i = 0; i < 16; i++) expected_count += (mask_lanes[i] & 0x7F80) == 0x7F80;
  for (int i = 0; i < 16; i++) {
    uint32_t lane;
    memcpy(&lane, table + 4 * i, 4);
    expected_count += (lane & 0x7F800000u) == 0x7F800000u;
  }
  tb.push({qn_step_begin(), qn_load(QN_FMT_BF16, kSpView, kTableMem, 2),
           qn_load(QN_FMT_BF16, kSpView + 2, kMaskMem, 1),
           qn_load(QN_FMT_FP32, kSpView + 3, kTableMem, 2), qn_commit(kSpTable, 2),
           qn_store(kMasterHigh, kOut + 0x200, 4), qn_store(kSpCopy, kOut + 0x280, 2)});
  settle(tb, "step 2 with the same bytes as BF16 and FP32");
  expect_outcome(tb, true, QN_SKIP_NONFINITE, "step 2 with the bytes loaded as numbers");
  expect(read(tb, QN_REG_H_NONFINITE), expected_count, "H_NONFINITE of step 2");
  tb.check(same_bytes(tb, kOut, kOut + 0x200, 0xC0), "masters changed by step 2");
  size_t first_entry = differing_words(tb, kOut, kMasterMem, 16);
  size_t second_entry = differing_words(tb, kOut + 0x40, kMasterMem + 0x40, 16);
  tb.check(first_entry >= 14 && second_entry >= 14,
           "step 1 moved " + std::to_string(first_entry) + " of 16 masters of entry 0 and " +
               std::to_string(second_entry) + " of 16 of entry 1");
  tb.check_all();
}

// STEP_SKIPPED latency after a NaN in the last lane of a gradient command

namespace {

struct SkipTiming {
  int64_t fetch = -1;  // ring beat carrying the command accepted
  int64_t write = -1;  // first AW of the STORE that reads the gradient
  int64_t flag = -1;   // STEP_SKIPPED set in IRQ_STATUS
};

// Cycles are counted in rising edges. irq comes from a register, so the cause was set one edge
// before irq is seen high.
SkipTiming watch_skip(Harness& tb, uint32_t* irq_at_flag, uint64_t limit) {
  SkipTiming timing;
  uint64_t end = tb.cycles + limit;
  uint64_t aw_before = tb.mem->stats.aw_count;
  while (tb.cycles < end && (timing.flag < 0 || timing.write < 0)) {
    tb.settle();
    bool ring_beat = tb.top->axi_rvalid && tb.top->axi_rready && tb.top->axi_rid == kRingId;
    tb.tick();
    if (timing.fetch < 0 && ring_beat) timing.fetch = int64_t(tb.cycles);
    if (timing.write < 0 && tb.mem->stats.aw_count != aw_before) timing.write = int64_t(tb.cycles);
    if (timing.flag < 0 && tb.top->irq) {
      timing.flag = int64_t(tb.cycles) - 1;
      *irq_at_flag = tb.apb->read(QN_REG_IRQ_STATUS);
    }
  }
  return timing;
}

}  // namespace

QN_TEST(review_skip_latency) {
  constexpr uint32_t kSpA = 0, kSpB = 1, kSpPositive = 2, kSpGrad = 8, kSpTable = 16;
  constexpr uint32_t kSpCopy = 20;
  constexpr uint64_t kMaps = kData, kMasterMem = kData + 0x100, kTableMem = kData + 0x200;
  tb.watchdog = 20000000;
  configure(tb, 6);

  std::vector<uint16_t> maps = random_words_bf16(tb, 3, 1.0f);
  maps[15] = 0xFFC0;
  for (int lane = 0; lane < 16; lane++) maps[32 + lane] = 0x3F00 + lane;
  tb.write_mem(kMaps, maps.data(), maps.size() * 2);
  std::vector<uint32_t> masters(16);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpA, kMaps, 3), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  struct Case {
    const char* name;
    QnCmd cmd;
  };
  const Case cases[] = {
      {"MSE_GRAD", qn_mse_grad({kSpA, false}, {kSpB, false}, {kSpGrad, true}, 1, 1, 16, kSmall)},
      {"RELU_BWD", qn_relu_bwd({kSpA, false}, {kSpPositive, false}, {kSpGrad, true}, 1, 1, 16)},
  };
  int slot = 0;
  for (const auto& entry : cases) {
    tb.push({qn_step_begin()});
    settle(tb, std::string("STEP_BEGIN before ") + entry.name);
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
    tb.write_reg(QN_REG_IRQ_ENABLE, QN_IRQ_STEP_SKIPPED | QN_IRQ_STEP_DONE);
    tb.run_cycles(2);
    tb.check(!tb.top->irq, "irq high before the gradient command");

    queue(tb, {entry.cmd, qn_store(kSpGrad, kOut + 0x100 * slot, 2), qn_commit(kSpTable, 1),
               qn_store(kMaster, kOut + 0x100 * slot + 0x80, 2)});
    slot++;
    tb.ring->doorbell();
    uint32_t irq_at_flag = 0;
    SkipTiming timing = watch_skip(tb, &irq_at_flag, 200000);
    tb.check(timing.flag >= 0, std::string("STEP_SKIPPED never raised after ") + entry.name);
    tb.check(timing.fetch >= 0 && timing.write >= 0, "fetch or STORE not observed");
    settle(tb, std::string("the step with ") + entry.name);

    int64_t upper = timing.flag - timing.fetch, lower = timing.flag - timing.write;
    tb.note(std::string(entry.name) + ": STEP_SKIPPED set " + std::to_string(upper) +
            " cycles after the ring beat with the command was accepted and " +
            std::to_string(lower < 0 ? -lower : lower) + (lower < 0 ? " before" : " after") +
            " the AW of the STORE that waits for its last gradient word");
    tb.check((irq_at_flag & QN_IRQ_STEP_SKIPPED) && !(irq_at_flag & QN_IRQ_STEP_DONE),
             "IRQ_STATUS when irq first rose: " + hex(irq_at_flag) +
                 " (STEP_SKIPPED must come before STEP_DONE)");
    tb.check(lower <= 16, std::string("STEP_SKIPPED raised ") + std::to_string(lower) +
                              " cycles after the STORE behind " + entry.name +
                              " started, so more than 16 after the NaN was written");
    expect_outcome(tb, true, QN_SKIP_NONFINITE, std::string("step with ") + entry.name);
    expect(read(tb, QN_REG_SKIP_STEP), read(tb, QN_REG_STEP_COUNT), "SKIP_STEP");
    expect(read(tb, QN_REG_H_NONFINITE), 1, "H_NONFINITE");
    tb.write_reg(QN_REG_IRQ_ENABLE, kAllCauses);
  }
  tb.check_all();
}

// Loss-scale exponent over many short steps, clip factor and zero gradients

namespace {

struct LossScale {
  int e = QN_LS_EXP_RESET, min = QN_LS_MIN_RESET, max = QN_LS_MAX_RESET;
  uint32_t interval = QN_LS_INTERVAL_RESET, clean = 0;
  int next_min = QN_LS_MIN_RESET, next_max = QN_LS_MAX_RESET;
  uint32_t next_interval = QN_LS_INTERVAL_RESET;
  bool held = false;
  int written = 0;
  int step_e = 0;

  void begin() {
    if (held) e = std::max(written, -126);
    held = false;
    min = next_min;
    max = next_max;
    interval = next_interval;
    step_e = e;
  }
  void close(bool skipped) {
    if (skipped) {
      e = std::max(e - 1, std::max(min, -126));
      clean = 0;
      return;
    }
    clean++;
    if (clean >= interval) {
      e = std::min(e + 1, max);
      clean = 0;
    }
  }
};

}  // namespace

QN_TEST(review_loss_scale) {
  constexpr uint32_t kSpA = 0, kSpB = 1, kSpUnit = 2, kSpZero = 3, kSpGrad = 8, kSpGrad2 = 10;
  constexpr uint32_t kSpTable = 16, kSpCopy = 20;
  constexpr uint64_t kMaps = kData, kMasterMem = kData + 0x100, kTableMem = kData + 0x200;
  constexpr uint64_t kZeroMem = kData + 0x300;
  tb.watchdog = 40000000;
  configure(tb, 6);

  // A and B random, then a unit in lane 0 and a zero word
  std::vector<uint16_t> maps = random_words_bf16(tb, 4, 1.0f);
  std::fill(maps.begin() + 32, maps.end(), 0);
  maps[32] = 0x3F80;
  tb.write_mem(kMaps, maps.data(), maps.size() * 2);
  // The second entry has zero gradients, so its masters (signed zeros among them) never move.
  std::vector<uint32_t> masters(32);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  const uint32_t fixed[] = {0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u,
                            0x3F800000u, 0xBF800000u, 0x7F7FFFFFu, 0x00800000u};
  for (int i = 0; i < 8; i++) masters[16 + i] = fixed[i];
  tb.write_mem(kMasterMem, masters.data(), 128);
  std::vector<uint8_t> zero(64, 0);
  tb.write_mem(kZeroMem, zero.data(), 64);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta),
               qn_table_entry(kSpGrad2, kMaster + 2, kSpCopy + 1, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpA, kMaps, 4), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 4),
           qn_load(QN_FMT_FP32, kSpGrad2, kZeroMem, 2), qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2)});
  settle(tb, "the loads");

  LossScale scale;
  auto write_scale = [&](uint32_t offset, int value) {
    tb.write_reg(offset, uint32_t(value) & (offset == QN_REG_LS_INTERVAL ? 0xFFFFu : 0xFFu));
    if (offset == QN_REG_LS_EXP) {
      scale.held = true;
      scale.written = value;
    }
    if (offset == QN_REG_LS_MIN) scale.next_min = value;
    if (offset == QN_REG_LS_MAX) scale.next_max = value;
    if (offset == QN_REG_LS_INTERVAL) scale.next_interval = uint32_t(value);
  };
  write_scale(QN_REG_LS_MIN, 12);
  write_scale(QN_REG_LS_MAX, 15);
  write_scale(QN_REG_LS_INTERVAL, 2);
  write_scale(QN_REG_LS_EXP, 14);

  // u = (A - B) x 2^-4 as the engine forms it, for the norm and update checks
  std::vector<float> unscaled(16);
  for (int i = 0; i < 16; i++)
    unscaled[i] = (qn_bf16_to_f32(maps[i]) - qn_bf16_to_f32(maps[16 + i])) * 0.0625f;

  enum Kind { kClean, kOverflow, kBoundary, kZero };
  int step = 0;
  auto run_step = [&](Kind kind, const std::string& what, uint32_t mid_step_exp = 0xFFFFFFFFu) {
    QnCmd gradient;
    if (kind == kClean)
      gradient = qn_mse_grad({kSpA, false}, {kSpB, false}, {kSpGrad, true}, 1, 1, 16, kSmall);
    else if (kind == kZero)
      gradient = qn_mse_grad({kSpA, false}, {kSpA, false}, {kSpGrad, true}, 1, 1, 16, kSmall);
    else
      gradient = qn_mse_grad({kSpUnit, false}, {kSpZero, false}, {kSpGrad, true}, 1, 1, 16,
                             kind == kOverflow ? kHuge : kBelowHuge);
    uint64_t out = kOut + 0x100 * uint64_t(step);
    scale.begin();
    tb.push({qn_step_begin(), gradient});
    if (mid_step_exp != 0xFFFFFFFFu) {
      tb.wait_idle_or_fail(200000, what);
      write_scale(QN_REG_LS_EXP, int(mid_step_exp));
      expect(read(tb, QN_REG_LS_EXP), uint32_t(scale.e) & 0xFF, what + ": LS_EXP right after a write");
    }
    tb.push({qn_commit(kSpTable, 2), qn_store(kMaster, out, 4), qn_store(kSpCopy, out + 0x80, 2)});
    settle(tb, what);
    bool skipped = kind == kOverflow;
    scale.close(skipped);
    uint32_t flags = read(tb, QN_REG_H_FLAGS);
    char text[200];
    snprintf(text, sizeof text,
             "%s: expected e %d then %d, LS_CLEAN %u, seen H_FLAGS 0x%08x LS_EXP %u LS_CLEAN %u",
             what.c_str(), scale.step_e, scale.e, scale.clean, flags, read(tb, QN_REG_LS_EXP),
             read(tb, QN_REG_LS_CLEAN));
    tb.check(bool(flags & QN_HF_SKIPPED) == skipped &&
                 causes(flags) == (skipped ? QN_SKIP_OVERFLOW : 0u) &&
                 step_exp(flags) == scale.step_e && next_exp(flags) == scale.e &&
                 read(tb, QN_REG_LS_EXP) == (uint32_t(scale.e) & 0xFF) &&
                 read(tb, QN_REG_LS_CLEAN) == scale.clean,
             text);
    uint64_t before = step ? out - 0x100 : kMasterMem;
    tb.check(same_bytes(tb, out + 0x40, kMasterMem + 0x40, 64),
             what + ": masters with zero gradients moved");
    if (skipped) tb.check(same_bytes(tb, out, before, 0x40), what + ": masters changed");
    step++;
    return before;
  };

  // Checks H_NORM and the update of the first entry against a double-precision computation.
  auto check_update = [&](uint64_t before, uint32_t clip_register, bool clipped,
                          const std::string& what) {
    double sum = 0;
    for (float u : unscaled) sum += double(u) * double(u);
    double norm = std::sqrt(sum);
    double seen_norm = to_float(read(tb, QN_REG_H_NORM));
    tb.check(std::fabs(seen_norm - norm) <= 1e-5 * norm,
             what + ": H_NORM " + std::to_string(seen_norm) + ", expected " + std::to_string(norm));
    double clip = std::min(1.0, double(to_float(clip_register)) / norm);
    tb.check((clip < 1.0) == clipped, what + ": the norm " + std::to_string(norm) +
                                          " does not sit where the case needs it");
    uint64_t out = kOut + 0x100 * uint64_t(step - 1);
    for (int i = 0; i < 16; i++) {
      double w = to_float(tb.mem->read32(before + 4 * i));
      double updated = to_float(tb.mem->read32(out + 4 * i));
      double delta = -double(to_float(kEta)) * clip * unscaled[i];
      double tolerance = 1e-5 * std::fabs(delta) + 4e-7 * std::max(std::fabs(w), std::fabs(updated));
      if (std::fabs(updated - w - delta) > tolerance)
        throw TestFailure(what + ": master " + std::to_string(i) + " moved by " +
                          std::to_string(updated - w) + ", expected " + std::to_string(delta));
    }
  };

  // down to LS_MIN and up to LS_MAX
  for (int i = 0; i < 4; i++) run_step(kOverflow, "overflow " + std::to_string(i));
  for (int i = 0; i < 8; i++) run_step(kClean, "clean " + std::to_string(i));
  tb.check(scale.e == 15 && int8_t(read(tb, QN_REG_LS_EXP)) == 15, "e did not settle at LS_MAX");

  // LS_EXP written inside a step waits for the next STEP_BEGIN
  run_step(kClean, "clean with LS_EXP written mid-step", 13);
  run_step(kClean, "clean after the mid-step write");
  expect(step_exp(read(tb, QN_REG_H_FLAGS)), 13, "exponent of the step after the mid-step write");

  // LS_INTERVAL lowered below the clean counter
  write_scale(QN_REG_LS_INTERVAL, 5);
  for (int i = 0; i < 3; i++) run_step(kClean, "clean with interval 5, " + std::to_string(i));
  tb.check(scale.clean == 3, "clean counter not at 3 before the interval change");
  write_scale(QN_REG_LS_INTERVAL, 2);
  int e_before = scale.e;
  run_step(kClean, "clean after LS_INTERVAL went below the counter");
  tb.check(scale.e == std::min(e_before + 1, 15) && scale.clean == 0, "tracker did not grow e");

  // clip below and above the norm, then zero gradients
  tb.write_reg(QN_REG_CLIP, 0x3D4CCCCDu);  // 0.05
  uint64_t before = run_step(kClean, "clip below the norm");
  check_update(before, 0x3D4CCCCDu, true, "clip below the norm");
  tb.write_reg(QN_REG_CLIP, 0x42C80000u);  // 100
  before = run_step(kClean, "clip above the norm");
  check_update(before, 0x42C80000u, false, "clip above the norm");
  before = run_step(kZero, "zero gradients");
  expect(read(tb, QN_REG_H_NORM), 0, "H_NORM with zero gradients");
  tb.check(same_bytes(tb, kOut + 0x100 * uint64_t(step - 1), before, 0x40),
           "masters moved with zero gradients");

  // Last, because a gradient near 2^(56+e) makes the masters huge.
  tb.write_reg(QN_REG_CLIP, QN_CLIP_RESET);
  run_step(kBoundary, "gradient just below 2^(56+e)");
  run_step(kOverflow, "gradient at 2^(56+e)");
  tb.check_all();
}

// LOAD_CVT and STORE_CVT alignment

QN_TEST(review_cvt_align) {
  constexpr uint32_t kSpData = 0, kSpTable = 16, kSpGrad = 8, kSpCopy = 20;
  constexpr uint64_t kSource = kData, kMasterMem = kData + 0x1000, kTableMem = kData + 0x1100;
  tb.watchdog = 20000000;
  configure(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint32_t> source(512);
  for (auto& value : source) value = random_fp32(tb, 3.0f);
  tb.write_mem(kSource, source.data(), source.size() * 4);
  std::vector<uint32_t> masters(16);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpData, kSource, 4), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1), qn_load(QN_FMT_FP32, kSpGrad, kSource, 2)});
  settle(tb, "the loads");

  struct Case {
    const char* name;
    QnCmd cmd;
  };
  const Case cases[] = {
      {"LOAD_CVT 32 bytes past a 64-byte boundary", qn_load_cvt(kSpData, kSource + 32, 2)},
      {"LOAD_CVT with an odd row stride",
       qn_dma(QN_OP_LOAD_CVT, QN_FMT_BF16, kSpData, kSource, 1, 2, 1, 3, 0, 1, 0)},
      {"LOAD_CVT with an odd plane stride",
       qn_dma(QN_OP_LOAD_CVT, QN_FMT_BF16, kSpData, kSource, 1, 1, 2, 0, 5, 0, 1)},
      {"STORE_CVT 32 bytes past a 64-byte boundary", qn_store_cvt(kSpData, kOut + 0x2020, 2)},
      {"STORE_CVT with an odd plane stride",
       qn_dma(QN_OP_STORE_CVT, 0, kSpData, kOut + 0x3000, 1, 1, 2, 0, 5, 0, 1)},
  };
  uint64_t witness = kOut + 0x8000;
  for (const auto& entry : cases) {
    uint32_t index = tb.ring->head();
    tb.push({entry.cmd, qn_store(kSpData, witness, 4)});
    witness += 0x100;
    settle(tb, entry.name);
    expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_ALIGN, std::string(entry.name) + ": ERR_CAUSE");
    expect(read(tb, QN_REG_ERR_INDEX), index & mask, std::string(entry.name) + ": ERR_INDEX");
    tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, std::string(entry.name) + ": no pending flag");
    tb.check(same_bytes(tb, witness - 0x100, kOut + 0x8000, 128),
             std::string(entry.name) + ": scratchpad changed");
    clear_faults(tb);
  }

  // 64 bytes past a 128-byte boundary is aligned
  tb.push({qn_load_cvt(kSpData, kSource + 64, 2), qn_store_cvt(kSpData, kOut + 0x4040, 2),
           qn_dma(QN_OP_LOAD_CVT, QN_FMT_BF16, kSpData + 2, kSource + 0x400, 1, 2, 2, 6, 10, 1, 2),
           qn_store(kSpData, kOut + 0x5000, 6)});
  settle(tb, "the aligned conversions");
  tb.check(!(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_ERROR) &&
               !(read(tb, QN_REG_STATUS) & QN_STAT_PENDING),
           "aligned conversions recorded an error");

  // inside a step the rejected LOAD_CVT skips the step and discards up to COMMIT
  uint32_t index = (tb.ring->head() + 1) & mask;
  tb.push({qn_step_begin(), qn_load_cvt(kSpData, kSource + 32, 2),
           qn_load(QN_FMT_BF16, kSpData, kSource + 0x800, 4), qn_store(kSpData, kOut + 0x6000, 4),
           qn_commit(kSpTable, 1), qn_store(kMaster, kOut + 0x7000, 2)});
  settle(tb, "the step with a misaligned LOAD_CVT");
  expect(read(tb, QN_REG_ERR_INDEX), index, "ERR_INDEX of the misaligned LOAD_CVT in a step");
  expect_outcome(tb, true, QN_SKIP_FAULT, "step with a misaligned LOAD_CVT");
  expect(tb.mem->read32(record_addr(1) + 16), QN_CAUSE_ALIGN, "fault cause in the record");
  tb.check(same_bytes(tb, kOut + 0x7000, kMasterMem, 64), "masters changed");
  for (uint64_t addr = kOut + 0x6000; addr < kOut + 0x6080; addr++) {
    uint8_t byte;
    tb.mem->read(addr, &byte, 1);
    tb.check(byte == pattern_byte(addr), "discarded STORE wrote memory");
  }
  tb.check_all();
}

// A full ring of 255 commands behind one long load

QN_TEST(review_fetch_room) {
  constexpr uint32_t kSlowWords = 1024, kCounter = kSlowWords - 1, kSpOnes = 2000;
  constexpr uint64_t kSlowMem = kData, kOnesMem = kData + 0x40000;
  tb.watchdog = 40000000;
  configure(tb, 8);
  uint32_t size = tb.ring->size();

  std::vector<uint16_t> slow = random_words_bf16(tb, 16 * 128, 1.0f);
  tb.write_mem(kSlowMem, slow.data(), slow.size() * 2);
  std::vector<uint8_t> zero(32, 0);
  tb.write_mem(slow_word_addr(kSlowMem, kCounter), zero.data(), 32);
  std::vector<uint16_t> ones(16, 0x3F80);
  tb.write_mem(kOnesMem, ones.data(), 32);
  tb.push({qn_load(QN_FMT_BF16, kSpOnes, kOnesMem, 1)});
  settle(tb, "the first load");

  // The doorbell is rung once with the ring full.
  const QnMap counter{kCounter, false};
  std::vector<QnCmd> cmds = {slow_load(0, kSlowMem, kSlowWords / 64)};
  uint32_t groups = 0;
  while (cmds.size() + 3 <= size - 1) {
    cmds.push_back(qn_add(counter, {kSpOnes, false}, counter, 1, 1, 16));
    cmds.push_back(qn_store(kCounter, kOut + 32 * groups, 1));
    cmds.push_back(qn_nop());
    groups++;
  }
  while (cmds.size() < size - 1) cmds.push_back(qn_nop());
  queue(tb, cmds);
  uint64_t start = tb.cycles;
  tb.ring->doorbell();
  tb.wait_idle_or_fail(4000000, "a full ring behind a long load");
  tb.note(std::to_string(cmds.size()) + " commands ran in " + std::to_string(tb.cycles - start) +
          " cycles, ring beats held back by RREADY on " +
          std::to_string(tb.mem->stats.ring_backpressure) + " cycles");
  tb.run_model();
  expect(read(tb, QN_REG_RING_TAIL), tb.ring->head(), "RING_TAIL after the full ring");
  for (uint32_t j = 0; j < groups; j++) {
    uint16_t seen;
    tb.mem->read(kOut + 32 * j, &seen, 2);
    expect(seen, qn_f32_to_bf16(float(j + 1)), "count stored by group " + std::to_string(j));
  }
  tb.check_all();
}

// The record keeps the cause of the step's first fault when a ring fetch fault follows it

QN_TEST(review_first_fault) {
  constexpr uint32_t kSpData = 0, kSpTable = 16, kSpGrad = 8, kSpCopy = 20;
  constexpr uint64_t kSource = kData, kMasterMem = kData + 0x1000, kTableMem = kData + 0x1100;
  tb.watchdog = 20000000;
  configure(tb, 6);
  uint32_t mask = tb.ring->size() - 1;

  std::vector<uint32_t> source(512);
  for (auto& value : source) value = random_fp32(tb, 3.0f);
  tb.write_mem(kSource, source.data(), source.size() * 4);
  std::vector<uint32_t> masters(16);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kMaster, kSpCopy, 16, kEta)});
  tb.push({qn_load(QN_FMT_BF16, kSpData, kSource, 4), qn_load(QN_FMT_FP32, kMaster, kMasterMem, 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1), qn_load(QN_FMT_FP32, kSpGrad, kSource, 2)});
  settle(tb, "the loads");

  // misaligned LOAD_CVT, then a lost ring beat before COMMIT
  uint32_t start = tb.ring->head();
  uint32_t lost = (start + 6) & ~1u & mask;
  uint64_t slot = tb.ring->slot_addr(lost);
  tb.mem->add_error(slot, 32, QnAxiMem::SLVERR, true, false);
  tb.model->add_error_range(slot, slot + 31, QnAxiMem::SLVERR, true, false);
  std::vector<QnCmd> cmds = {qn_step_begin(), qn_load_cvt(kSpData, kSource + 32, 2)};
  for (int i = 0; i < 8; i++) cmds.push_back(qn_nop());
  cmds.push_back(qn_commit(kSpTable, 1));
  cmds.push_back(qn_store(kMaster, kOut + 0x7000, 2));
  tb.push(cmds);
  tb.wait_idle_or_fail(400000, "the ring fetch error after the misaligned LOAD_CVT");
  tb.run_model();
  expect(read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_FETCH_SLVERR, "ERR_CAUSE after the lost beat");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_HALTED, "fetching not halted");

  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
  tb.model->run();
  settle(tb, "HALT_CLEAR");
  expect_outcome(tb, true, QN_SKIP_FAULT, "step with two faults");
  expect(tb.mem->read32(record_addr(1) + 16), QN_CAUSE_ALIGN, "first fault cause in the record");
  tb.check(same_bytes(tb, kOut + 0x7000, kMasterMem, 64), "masters changed");
  tb.check_all();
}
