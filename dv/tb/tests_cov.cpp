// Directed cases for cover points the other tests leave open

#include <algorithm>
#include <cmath>
#include <set>
#include <string>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

using namespace step;

namespace {

constexpr uint64_t kRing = 0x00F0000000ull;
constexpr uint64_t kData = 0x00F1000000ull;
constexpr uint64_t kOut = 0x00F2000000ull;
constexpr uint64_t kOutBytes = 0x10000;
constexpr uint64_t kRecords = 0x00F3000000ull;

void setup(Harness& tb, uint32_t ring_log2, uint32_t record_log2 = 2) {
  configure(tb, kRing, ring_log2, kRecords, record_log2);
  std::vector<uint8_t> pattern(kOutBytes);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 41 + 3);
  tb.write_mem(kOut, pattern.data(), pattern.size());
  tb.store_region(kOut, kOutBytes);
  tb.enable();
}

void queue(Harness& tb, const std::vector<QnCmd>& cmds) {
  for (const auto& cmd : cmds) {
    tb.model->push_command(Harness::to_model(cmd));
    tb.ring->write(cmd);
  }
}

}  // namespace

// A long load holds back every later command, so the fetch fills the command queue.
QN_TEST(cov_queue_full) {
  constexpr uint32_t kWords = 2048, kSpResults = 4096, kCommands = 56;
  tb.watchdog = 4000000;
  setup(tb, 7);

  std::vector<uint32_t> data(kWords * 8);
  for (auto& word : data) word = tb.random_bf16_pair(2.0f);
  tb.write_mem(kData, data.data(), data.size() * 4);

  // Every RELU reads the last loaded word, so none can start before the load ends.
  std::vector<QnCmd> cmds = {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kData, kWords)};
  for (uint32_t i = 0; i < kCommands; i++)
    cmds.push_back(qn_relu({kWords - 1 - i % 4, false}, {kSpResults + i, false}, 1, 1, 16));
  cmds.push_back(qn_store(kSpResults, kOut, kCommands));
  queue(tb, cmds);
  tb.ring->doorbell();

  settle(tb, "the load and the queued RELUs", 1000000);
  tb.check_all();
}

// The health record of a small step gets SLVERR, so the step records REC_WRITE.
QN_TEST(cov_record_error) {
  constexpr uint32_t kElements = 64, kSpGrad = 0, kSpCopy = 16, kSpTable = 32;
  constexpr uint32_t kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x1000, kTableMem = kData + 0x2000;
  constexpr uint32_t kEta = 0x3C23D70Au;
  tb.watchdog = 4000000;
  setup(tb, 5);

  std::vector<uint32_t> grads(kElements), masters(kElements);
  for (auto& value : grads) value = random_fp32(tb, 4.0f);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kGradMem, grads.data(), grads.size() * 4);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, kElements, kEta)});
  tb.push({qn_load(QN_FMT_FP32, kSpGrad, kGradMem, kElements / 8),
           qn_load(QN_FMT_FP32, kSpMaster, kMasterMem, kElements / 8),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  uint32_t step = read(tb, QN_REG_STEP_COUNT) + 1;
  uint64_t bad_record = kRecords + 32ull * (step & 3);
  tb.mem->add_error(bad_record, 32, QnAxiMem::SLVERR, false, true);
  tb.model->add_error_range(bad_record, bad_record + 31, QnAxiMem::SLVERR, false, true);
  tb.push({qn_step_begin(), qn_commit(kSpTable, 1), qn_store(kSpMaster, kOut, kElements / 8),
           qn_store(kSpCopy, kOut + 0x400, kElements / 16)});
  settle(tb, "the step with a failing record write");
  expect(tb, read(tb, QN_REG_ERR_CAUSE), QN_CAUSE_REC_WRITE, "ERR_CAUSE");
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_PENDING, "STATUS.PENDING not set by REC_WRITE");
  tb.check_all();
}

// Norm clipping through every entry of the reciprocal square root seed table

namespace {

struct SeedCase {
  int index;
  int ls_exp;
  int entries;
  uint32_t clip;
  std::vector<uint32_t> grads;
  std::vector<uint32_t> etas;
};

// x as pass 1 forms it, with partial sum j mod 4 over the whole table
float sum_of_squares(const std::vector<uint32_t>& grads, int ls_exp) {
  float partial[4] = {0.0f, 0.0f, 0.0f, 0.0f};
  float scale = std::ldexp(1.0f, -ls_exp);
  for (size_t j = 0; j < grads.size(); j++) {
    float u = to_float(grads[j]) * scale;
    partial[j % 4] += u * u;
  }
  return (partial[0] + partial[1]) + (partial[2] + partial[3]);
}

// (E mod 2, top 6 fraction bits), -1 for x = +0
int seed_index(float x) {
  uint32_t raw = qn_f32_bits(x);
  if (raw == 0) return -1;
  if ((raw & 0x7F800000u) == 0) raw = qn_f32_bits(x * std::ldexp(1.0f, 64));
  int exponent = int((raw >> 23) & 0xFF) - 127;
  int parity = ((exponent % 2) + 2) % 2;
  return parity * 64 + int((raw >> 17) & 0x3F);
}

double uniform(Harness& tb, double low, double high) {
  return low + (high - low) * double(tb.rng() >> 11) * 0x1.0p-53;
}

// Gradients whose sum of squares lands in the middle of the seed bucket at 2^exponent. Most of x
// comes from one element, sized last from the others so that rounding cannot leave the bucket.
std::vector<uint32_t> gradients_for(Harness& tb, int index, int exponent, int ls_exp, int count) {
  int fraction = index % 64;
  double target = std::ldexp(1.0 + (fraction + 0.5) / 64.0, exponent);
  for (int attempt = 0; attempt < 16; attempt++) {
    std::vector<float> u(count);
    size_t big = tb.rng() % count;
    double share = uniform(tb, 0.05, 0.9), rest = 0.0;
    for (int j = 0; j < count; j++) {
      if (size_t(j) == big) continue;
      u[j] = float(std::sqrt(target * share / (count - 1)) * uniform(tb, 0.5, 1.5));
      rest += double(u[j]) * double(u[j]);
    }
    u[big] = float(std::sqrt(target - rest));

    std::vector<uint32_t> grads(count);
    for (int j = 0; j < count; j++)
      grads[j] = qn_f32_bits(std::ldexp(u[j], ls_exp)) | uint32_t(tb.rng() & 1) << 31;
    if (seed_index(sum_of_squares(grads, ls_exp)) == index) return grads;
  }
  throw TestFailure("no gradients found for seed index " + std::to_string(index));
}

}  // namespace

// One step per seed index, plus subnormal sums and a zero sum. Each COMMIT updates 16 or 32
// masters of its own, so every update is compared on its own.
QN_TEST(commit_norm_seeds) {
  constexpr uint32_t kCases = 160, kSlots = 4;
  constexpr uint32_t kSpGrad = 0, kSpCopy = kSpGrad + kCases * kSlots, kSpTable = kSpCopy + kCases * 2;
  constexpr uint32_t kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kCopyMem = kData + 0x8000, kTableMem = kData + 0xC000;
  constexpr uint64_t kMasterMem = kData + 0x10000;
  constexpr uint64_t kMasterOut = kOut, kCopyOut = kOut + 0x8000;
  constexpr uint32_t kInfinity = 0x7F800000u;
  const int exponents[] = {0, 7, 16, 24};
  tb.watchdog = 20000000;
  setup(tb, 6, 8);

  // cases: every seed index at a random exponent, then subnormal sums and a zero sum
  std::vector<int> order(128);
  for (int i = 0; i < 128; i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), tb.rng);
  std::vector<SeedCase> cases;
  for (int index : order) {
    SeedCase entry;
    entry.index = index;
    entry.ls_exp = exponents[tb.rng() % 4];
    entry.entries = tb.rng() % 4 == 0 ? 2 : 1;
    int exponent = 2 * int(tb.rng() % 61) - 60 + index / 64;
    entry.grads = gradients_for(tb, index, exponent, entry.ls_exp, 16 * entry.entries);
    cases.push_back(entry);
  }
  for (int i = 0; i < 6; i++) {
    SeedCase entry;
    entry.index = int(tb.rng() % 128);
    entry.ls_exp = exponents[tb.rng() % 4];
    entry.entries = 1 + i % 2;
    entry.grads = gradients_for(tb, entry.index, -138 + 2 * i + entry.index / 64, entry.ls_exp,
                                16 * entry.entries);
    cases.push_back(entry);
  }
  SeedCase zero;
  zero.index = -1;
  zero.ls_exp = 16;
  zero.entries = 1;
  zero.grads.assign(16, 0);
  for (size_t j = 0; j < 16; j += 3) zero.grads[j] = 0x80000000u;
  cases.push_back(zero);
  tb.check(cases.size() <= kCases, "more cases than buffer slots");

  // clip threshold around the norm, so q falls on both sides of 1
  for (size_t i = 0; i < cases.size(); i++) {
    auto& entry = cases[i];
    float norm = std::sqrt(sum_of_squares(entry.grads, entry.ls_exp));
    const float factors[] = {0.25f, 0.9f, 1.0f, 3.0f};
    switch (i % 6) {
      case 0:
        entry.clip = kInfinity;
        break;
      case 5:
        entry.clip = 0;
        break;
      default:
        entry.clip = qn_f32_bits(norm * factors[i % 6 - 1]);
    }
    for (int k = 0; k < entry.entries; k++)
      entry.etas.push_back(qn_f32_bits(float(uniform(tb, 0x1.0p-10, 0x1.0p-4))));
  }

  // check the stimulus before the run
  std::set<int> reached;
  for (const auto& entry : cases) {
    int index = seed_index(sum_of_squares(entry.grads, entry.ls_exp));
    tb.check(index == entry.index, "case for seed " + std::to_string(entry.index) + " reaches " +
                                       std::to_string(index));
    if (index >= 0) reached.insert(index);
  }
  tb.check(reached.size() == 128, "only " + std::to_string(reached.size()) + " seed indices reached");

  // gradients, copies, tables and masters
  std::vector<uint32_t> grads(kCases * kSlots * 8, 0), masters(kCases * kSlots * 8);
  std::vector<uint32_t> copies(kCases * 2 * 8);
  std::vector<QnCmd> tables(kCases * 2);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  for (auto& value : copies) value = tb.random_bf16_pair(1.0f);
  for (size_t i = 0; i < cases.size(); i++) {
    const auto& entry = cases[i];
    std::copy(entry.grads.begin(), entry.grads.end(), grads.begin() + i * kSlots * 8);
    for (int k = 0; k < entry.entries; k++)
      tables[2 * i + k] = qn_table_entry(kSpGrad + kSlots * i + 2 * k, kSpMaster + kSlots * i + 2 * k,
                                         kSpCopy + 2 * i + k, 16, entry.etas[k]);
  }
  tb.write_mem(kGradMem, grads.data(), grads.size() * 4);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  tb.write_mem(kCopyMem, copies.data(), copies.size() * 4);
  write_table(tb, kTableMem, tables);
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpGrad, kGradMem, kCases * kSlots),
           qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, kCases * kSlots),
           qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpCopy, kCopyMem, kCases * 2),
           qn_dma_block(QN_OP_LOAD, QN_FMT_RAW, kSpTable, kTableMem, kCases * 2)});
  settle(tb, "the loads");

  // one step per case
  for (size_t i = 0; i < cases.size(); i++) {
    const auto& entry = cases[i];
    std::string name = "step " + std::to_string(i) + " (seed " + std::to_string(entry.index) + ")";
    tb.write_reg(QN_REG_LS_EXP, uint32_t(entry.ls_exp) & 0xFF);
    tb.write_reg(QN_REG_CLIP, entry.clip);
    tb.push({qn_step_begin(), qn_commit(kSpTable + 2 * i, entry.entries)});
    settle(tb, name);
    expect_outcome(tb, false, 0, name);
    tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_STEP_DONE, name + ": no STEP_DONE");
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  }

  tb.push({qn_dma_block(QN_OP_STORE, 0, kSpMaster, kMasterOut, kCases * kSlots),
           qn_dma_block(QN_OP_STORE, 0, kSpCopy, kCopyOut, kCases * 2)});
  settle(tb, "the stores");
  for (size_t i = 0; i < cases.size(); i++)
    for (int k = 0; k < cases[i].entries; k++)
      check_copies(tb, kMasterOut + 32 * (kSlots * i + 2 * k), kCopyOut + 32 * (2 * i + k), 16,
                   "step " + std::to_string(i));
  tb.check(moved_words(tb, kMasterOut, kMasterMem, kCases * kSlots * 8) > 0, "no master moved");
  tb.note(std::to_string(cases.size()) + " steps, " + std::to_string(reached.size()) +
          " seed indices");
  tb.check_all();
}
