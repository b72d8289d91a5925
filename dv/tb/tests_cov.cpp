// Directed cases for cover points the other tests leave open

#include <algorithm>
#include <cmath>
#include <cstring>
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
  bool preset;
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
  return low + (high - low) * qn_random_unit(tb.rng);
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
  constexpr uint32_t kSpGrad = 0, kSpCopy = kCases * kSlots, kSpTable = kSpCopy + kCases * 2;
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
    entry.preset = false;
    entry.ls_exp = exponents[tb.rng() % 4];
    entry.entries = tb.rng() % 4 == 0 ? 2 : 1;
    int exponent = 2 * int(tb.rng() % 61) - 60 + index / 64;
    entry.grads = gradients_for(tb, index, exponent, entry.ls_exp, 16 * entry.entries);
    cases.push_back(entry);
  }
  for (int i = 0; i < 6; i++) {
    SeedCase entry;
    entry.index = int(tb.rng() % 128);
    entry.preset = false;
    entry.ls_exp = exponents[tb.rng() % 4];
    entry.entries = 1 + i % 2;
    entry.grads = gradients_for(tb, entry.index, -138 + 2 * i + entry.index / 64, entry.ls_exp,
                                16 * entry.entries);
    cases.push_back(entry);
  }
  SeedCase zero;
  zero.index = -1;
  zero.preset = false;
  zero.ls_exp = 16;
  zero.entries = 1;
  zero.grads.assign(16, 0);
  for (size_t j = 0; j < 16; j += 3) zero.grads[j] = 0x80000000u;
  cases.push_back(zero);

  // Subnormal sums at e = 16 with CLIP at +infinity. Every u of the first is 2^-70, so
  // x = 2^-136 and the norm is 2^-68. The second mixes 3 x 2^-56 and 2^-54 for an odd exponent
  // after the prescale.
  for (int mixed = 0; mixed < 2; mixed++) {
    SeedCase entry;
    entry.preset = true;
    entry.ls_exp = 16;
    entry.entries = 1;
    entry.clip = kInfinity;
    entry.etas = {0x3F000000u};
    for (uint32_t j = 0; j < 16; j++)
      entry.grads.push_back((mixed && j % 2 ? 0x24400000u : 0x24800000u) | (tb.rng() & 1) << 31);
    entry.index = seed_index(sum_of_squares(entry.grads, entry.ls_exp));
    cases.push_back(entry);
  }
  tb.check(cases.size() <= kCases, "more cases than buffer slots");

  // clip threshold around the norm, so q falls on both sides of 1
  for (size_t i = 0; i < cases.size(); i++) {
    auto& entry = cases[i];
    if (entry.preset) continue;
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
    if (entry.preset) tb.note(name + ": subnormal sum, H_NORM " + hex(read(tb, QN_REG_H_NORM)));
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

// Non-finite value in the top lane of the last word a command writes

namespace {

constexpr uint16_t kInfinity16 = 0x7F80, kNan16 = 0x7FC0;

struct Words {
  std::vector<uint8_t> bytes;

  explicit Words(uint32_t count = 0) : bytes(32 * count, 0) {}
  uint32_t count() const { return uint32_t(bytes.size() / 32); }
  void bf16(uint32_t word, uint32_t lane, uint16_t value) {
    memcpy(&bytes[32 * word + 2 * lane], &value, 2);
  }
  void fp32(uint32_t word, uint32_t lane, uint32_t value) {
    memcpy(&bytes[32 * word + 4 * lane], &value, 4);
  }
};

// nonzero finite values, so a non-finite operand always reaches its result
uint16_t nonzero_bf16(Harness& tb, float scale) {
  uint16_t value;
  do value = tb.random_bf16(scale);
  while ((value & 0x7FFF) == 0);
  return value;
}

Words random_bf16_words(Harness& tb, uint32_t count, float scale = 1.0f) {
  Words words(count);
  for (uint32_t i = 0; i < 16 * count; i++) words.bf16(i / 16, i % 16, nonzero_bf16(tb, scale));
  return words;
}

Words random_fp32_words(Harness& tb, uint32_t count, float scale = 1.0f) {
  Words words(count);
  for (uint32_t i = 0; i < 8 * count; i++)
    words.fp32(i / 8, i % 8, qn_f32_bits(qn_bf16_to_f32(nonzero_bf16(tb, scale))));
  return words;
}

struct LaneCase {
  std::string name;
  Words a, b, c;
  QnCmd cmd;
  uint32_t out_words;
};

constexpr uint32_t kSpA = 64, kSpB = 192, kSpC = 320;

// The operands are loaded before STEP_BEGIN, so only the command's own writes are screened.
void run_lane_case(Harness& tb, const LaneCase& entry, uint32_t table, uint64_t out) {
  constexpr uint64_t kOperands = kData + 0x20000;
  const Words* operands[] = {&entry.a, &entry.b, &entry.c};
  const uint32_t addresses[] = {kSpA, kSpB, kSpC};
  std::vector<QnCmd> loads;
  for (int i = 0; i < 3; i++) {
    if (!operands[i]->count()) continue;
    uint64_t mem = kOperands + 0x2000ull * i;
    tb.write_mem(mem, operands[i]->bytes.data(), operands[i]->bytes.size());
    loads.push_back(qn_dma_block(QN_OP_LOAD, QN_FMT_RAW, addresses[i], mem, operands[i]->count()));
  }
  tb.push(loads);
  settle(tb, "the operands of " + entry.name);

  tb.push({qn_step_begin(), entry.cmd, qn_commit(table, 1),
           qn_dma_block(QN_OP_STORE, 0, kSpC, out, entry.out_words)});
  settle(tb, "the step with " + entry.name);
  expect_outcome(tb, true, QN_SKIP_NONFINITE, entry.name);
  tb.check(read(tb, QN_REG_H_NONFINITE) > 0, entry.name + ": nothing counted");
  clear_faults(tb);
}

// At N = 4 the word an array command writes last is not its highest word, because every block
// leaves the array last row first. We therefore put the value in the top lane of every output
// word where the shape allows.
std::vector<LaneCase> lane_cases(Harness& tb) {
  std::vector<LaneCase> cases;
  auto add = [&](const std::string& name, Words a, Words b, Words c, QnCmd cmd, uint32_t out_words) {
    cases.push_back({name, std::move(a), std::move(b), std::move(c), cmd, out_words});
  };

  // OUTER, one word and then one word a row with every top lane hit
  {
    Words s(1), x = random_bf16_words(tb, 1);
    s.bf16(0, 0, 0x3F80);
    x.bf16(0, 7, kInfinity16);
    add("OUTER IN 8 OUT 1", s, x, Words(), qn_outer(kSpA, kSpB, kSpC, false, 1, 8, 1), 1);
  }
  {
    Words s = random_bf16_words(tb, 2), x = random_bf16_words(tb, 4);
    for (uint32_t n = 0; n < 2; n++)
      for (uint32_t f = 7; f < 32; f += 8) x.bf16(2 * n + f / 16, f % 16, n ? kNan16 : kInfinity16);
    add("OUTER IMG 2 IN 32 OUT 5", s, x, Words(), qn_outer(kSpA, kSpB, kSpC, false, 2, 32, 5), 20);
    add("OUTER IMG 2 IN 32 OUT 5 ACC", s, x, random_fp32_words(tb, 20),
        qn_outer(kSpA, kSpB, kSpC, true, 2, 32, 5), 20);
  }

  // FC_BWD: W[0][i] non-finite at the top lane of every output word
  for (bool fp32 : {false, true}) {
    uint32_t lanes = fp32 ? 8 : 16;
    Words weights = random_bf16_words(tb, 4 * 2), errors = random_bf16_words(tb, 3);
    for (uint32_t i = lanes - 1; i < 32; i += lanes) weights.bf16(i / 16, i % 16, kInfinity16);
    add(std::string("FC_BWD IMG 3 IN 32 OUT 4 ") + (fp32 ? "FP32" : "BF16"), weights, errors, Words(),
        qn_fc_bwd(fp32, kSpA, kSpB, kSpC, false, 3, 32, 4), 3 * (32 / lanes));
  }
  {
    Words weights = random_bf16_words(tb, 1), errors = random_bf16_words(tb, 1);
    weights.bf16(0, 7, kNan16);
    add("FC_BWD IN 8 OUT 1 FP32 ACC", weights, errors, random_fp32_words(tb, 1),
        qn_fc_bwd(true, kSpA, kSpB, kSpC, true, 1, 8, 1), 1);
  }

  // FC_FWD: W[o][0] non-finite for the top neuron of every output word
  for (bool fp32 : {false, true}) {
    uint32_t lanes = fp32 ? 8 : 16;
    Words weights = random_bf16_words(tb, 16), x = random_bf16_words(tb, 4);
    for (uint32_t o = lanes - 1; o < 16; o += lanes) weights.bf16(o, 0, kInfinity16);
    add(std::string("FC_FWD IMG 4 IN 16 OUT 16 ") + (fp32 ? "FP32" : "BF16"), weights, x, Words(),
        qn_fc_fwd(fp32, kSpA, kSpB, kSpC, false, 4, 16, 16), 4 * (16 / lanes));
  }

  // convolutions with K = 1 and the input column of the top lane non-finite
  for (bool fp32 : {false, true}) {
    uint32_t width = fp32 ? 8 : 16;
    Words map = random_bf16_words(tb, 2), kernel = random_bf16_words(tb, 1);
    map.bf16(0, width - 1, kInfinity16);
    map.bf16(1, width - 1, kNan16);
    std::string format = fp32 ? " FP32" : " BF16";
    add("CONV_FWD H 2 W " + std::to_string(width) + format, map, kernel, Words(),
        qn_conv_fwd(0, 0, fp32, kSpA, kSpB, kSpC, 1, 1, 2, width, 1), 2);
    add("CONV_BWD H 2 W " + std::to_string(width) + format, map, kernel, Words(),
        qn_conv_bwd(0, 0, fp32, kSpA, kSpB, kSpC, 1, 1, 2, width, 1), 2);
  }

  // CONV_WGRAD: error channels 7 and 15 non-finite, so both words of every pair are hit
  {
    Words input = random_bf16_words(tb, 2), error = random_bf16_words(tb, 16);
    error.bf16(7, 0, kInfinity16);
    error.bf16(15, 0, kInfinity16);
    add("CONV_WGRAD CIN 2 COUT 16 K 1", input, error, Words(),
        qn_conv_wgrad(0, 0, kSpA, kSpB, kSpC, false, 2, 16, 1, 1, 1), 4);
    add("CONV_WGRAD CIN 2 COUT 16 K 1 ACC", input, error, random_fp32_words(tb, 4),
        qn_conv_wgrad(0, 0, kSpA, kSpB, kSpC, true, 2, 16, 1, 1, 1), 4);
  }

  // vector commands, top lane of every output row
  {
    Words a = random_bf16_words(tb, 2), ones(2), zeros(2);
    for (uint32_t i = 0; i < 32; i++) ones.bf16(i / 16, i % 16, 0x3F80);
    a.bf16(0, 15, kInfinity16);
    a.bf16(1, 15, kNan16);
    const QnMap in{kSpA, false}, other{kSpB, false}, bf16{kSpC, false}, fp32{kSpC, true};
    add("ADD BF16", a, random_bf16_words(tb, 2), Words(), qn_add(in, other, bf16, 1, 2, 16), 2);
    add("RELU_BWD BF16", a, ones, Words(), qn_relu_bwd(in, other, bf16, 1, 2, 16), 2);
    add("MSE_GRAD BF16", a, random_bf16_words(tb, 2), Words(),
        qn_mse_grad(in, other, bf16, 1, 2, 16, 0x3F800000u), 2);
    add("SIGMOID_BWD BF16", a, zeros, Words(), qn_sigmoid_bwd(in, other, bf16, 1, 2, 16), 2);
    add("SCALE FP32", a, Words(), Words(), qn_scale(in, fp32, 1, 2, 16, 0x40000000u), 4);

    Words wide = random_bf16_words(tb, 4);
    for (uint32_t word = 0; word < 4; word++) wide.bf16(word, 15, kInfinity16);
    add("RELU_BWD FP32", wide, ones, Words(), qn_relu_bwd({kSpA, true}, other, fp32, 1, 2, 16), 4);
  }
  {
    Words a = random_bf16_words(tb, 16), b = random_bf16_words(tb, 1);
    a.bf16(15, 3, kInfinity16);
    add("BIAS_GRAD CH 16", a, b, Words(),
        qn_bias_grad({kSpA, false}, {kSpB, false}, {kSpC, false}, 16, 1, 16), 1);
  }
  {
    Words pooled = random_bf16_words(tb, 1), mask(1);
    pooled.bf16(0, 7, kInfinity16);
    pooled.bf16(0, 15, kInfinity16);
    for (uint32_t j = 0; j < 16; j++) mask.bf16(0, j, 3);
    add("MAXPOOL_BWD H 2 W 32", pooled, mask, Words(),
        qn_maxpool_bwd({kSpA, false}, {kSpB, false}, {kSpC, false}, 1, 2, 32), 4);
    add("AVGPOOL_BWD H 2 W 32", pooled, Words(), Words(),
        qn_avgpool_bwd({kSpA, false}, {kSpC, false}, 1, 2, 32), 4);
  }
  return cases;
}

}  // namespace

// Each case runs in a step of its own, which must skip on the non-finite count alone.
QN_TEST(cov_nonfinite_last_lane) {
  constexpr uint32_t kSpGrad = 0, kSpCopy = 2, kSpTable = 3, kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x100, kTableMem = kData + 0x200;
  tb.watchdog = 20000000;
  setup(tb, 6, 4);

  std::vector<uint32_t> grads(16), masters(16);
  for (auto& value : grads) value = random_fp32(tb, 1.0f);
  for (auto& value : masters) value = random_fp32(tb, 1.0f);
  tb.write_mem(kGradMem, grads.data(), 64);
  tb.write_mem(kMasterMem, masters.data(), 64);
  write_table(tb, kTableMem, {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, 16, 0x3C23D70Au)});
  tb.push({qn_load(QN_FMT_FP32, kSpGrad, kGradMem, 2), qn_load(QN_FMT_FP32, kSpMaster, kMasterMem, 2),
           qn_load(QN_FMT_RAW, kSpTable, kTableMem, 1)});
  settle(tb, "the loads");

  std::vector<LaneCase> cases = lane_cases(tb);
  for (size_t i = 0; i < cases.size(); i++) {
    run_lane_case(tb, cases[i], kSpTable, kOut + 0x800 * i);
    tb.check_memory();
  }
  tb.push({qn_store(kSpMaster, kOut + 0xF000, 2)});
  settle(tb, "the master store");
  tb.check(same_bytes(tb, kOut + 0xF000, kMasterMem, 64), "masters changed by a skipped step");
  tb.check_all();
}

// FC_BWD right behind a mode A command whose results are still on their way to the scratchpad.
// A load and a vector command run beside them, so the writeback competes for the banks.
QN_TEST(cov_mode_a_to_b) {
  constexpr uint32_t kSpWeights = 0, kSpActs = 1024, kSpKernel = 1536, kSpFwd = 2048;
  constexpr uint32_t kSpBwd = 3072, kSpVec = 3328, kSpLoad = 4096, kSpWide = 4608;
  constexpr uint64_t kArena = kData, kBackground = kData + 0x10000;
  tb.watchdog = 40000000;
  setup(tb, 6);
  tb.mem->config.read_latency = 12;
  tb.mem->config.latency_jitter = 4;
  tb.mem->config.ar_stall = 0;

  std::vector<uint32_t> arena(2048 * 8), background(512 * 8);
  for (auto& word : arena) word = tb.random_bf16_pair(0.5f);
  for (auto& word : background) word = tb.random_bf16_pair(0.5f);
  tb.write_mem(kArena, arena.data(), arena.size() * 4);
  tb.write_mem(kBackground, background.data(), background.size() * 4);
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kArena, 2048)});
  settle(tb, "the arena load");

  struct Variant {
    std::string name;
    QnCmd mode_a;
    uint32_t a_words;
  };
  const Variant variants[] = {
      {"CONV_FWD 1x16 K 1", qn_conv_fwd(0, 0, false, kSpActs, kSpKernel, kSpFwd, 1, 1, 1, 16, 1), 1},
      {"CONV_FWD 4x4x8 K 1", qn_conv_fwd(0, 0, false, kSpActs, kSpKernel, kSpFwd, 4, 4, 4, 8, 1), 16},
      {"CONV_FWD 16x8x32 K 3 FP32",
       qn_conv(QN_OP_CONV_FWD, 0xF, 1, true, kSpActs, kSpKernel, kSpFwd, false, 16, 16, 8, 32, 3), 512},
      {"CONV_BWD 8x4x16 K 3",
       qn_conv_bwd(0xF, 1, false, kSpActs, kSpKernel, kSpFwd, 8, 8, 4, 16, 3), 32},
      {"CONV_WGRAD 4x8x8 K 3",
       qn_conv_wgrad(0xF, 1, kSpActs, kSpActs + 64, kSpFwd, false, 4, 16, 8, 8, 3), 72},
      {"OUTER IMG 1 IN 16 OUT 4", qn_outer(kSpWeights, kSpActs, kSpFwd, false, 1, 16, 4), 8},
      {"OUTER IMG 16 IN 64 OUT 16", qn_outer(kSpWeights, kSpActs, kSpFwd, false, 16, 64, 16), 128},
      {"FC_FWD IMG 16 IN 64 OUT 16",
       qn_fc_fwd(false, kSpWeights, kSpActs, kSpFwd, false, 16, 64, 16), 16},
      {"FC_FWD IMG 4 IN 16 OUT 4 FP32",
       qn_fc_fwd(true, kSpWeights, kSpActs, kSpFwd, false, 4, 16, 4), 4},
  };
  const QnCmd fc_bwds[] = {
      qn_fc_bwd(false, kSpWeights + 256, kSpActs + 256, kSpBwd, false, 1, 16, 1),
      qn_fc_bwd(true, kSpWeights + 256, kSpActs + 256, kSpBwd, false, 16, 64, 16),
  };
  const uint32_t bwd_words[] = {1, 128};

  int run = 0;
  for (const auto& variant : variants) {
    for (int size = 0; size < 2; size++) {
      for (int busy = 0; busy < 3; busy++) {
        const char* const besides[] = {"", ", with a load and ADD before", ", with traffic between"};
        std::string name = variant.name + ", FC_BWD case " + std::to_string(size) + besides[busy];
        const QnMap first{kSpWeights + 512, false}, second{kSpWeights + 768, false};
        const QnMap left{kSpWeights, false}, right{kSpActs, false};
        std::vector<QnCmd> cmds;
        if (busy == 1)
          cmds = {qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpLoad, kBackground, 512),
                  qn_add(first, second, {kSpVec, false}, 1, 64, 64)};
        cmds.push_back(variant.mode_a);

        // A store, a load and a long ADD between the two, so reads and writes of the other units
        // meet the writeback at the banks while the array drains.
        if (busy == 2)
          cmds.insert(cmds.end(),
                      {qn_dma_block(QN_OP_STORE, 0, kSpWeights + 512, kOut + 0xC000, 512),
                       qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpLoad, kBackground, 512),
                       qn_add(left, right, {kSpWide, false}, 4, 64, 64)});
        cmds.push_back(fc_bwds[size]);
        cmds.push_back(variant.mode_a);
        cmds.push_back(fc_bwds[size]);
        queue(tb, cmds);
        tb.ring->doorbell();
        settle(tb, name, 4000000);

        uint64_t out = kOut;
        tb.push({qn_dma_block(QN_OP_STORE, 0, kSpFwd, out, variant.a_words),
                 qn_dma_block(QN_OP_STORE, 0, kSpBwd, out + 0x4000, bwd_words[size])});
        if (busy)
          tb.push({qn_dma_block(QN_OP_STORE, 0, busy == 1 ? kSpVec : kSpWide, out + 0x8000, 256),
                   qn_dma_block(QN_OP_STORE, 0, kSpLoad, out + 0xA000, 64)});
        settle(tb, "the stores of " + name);
        try {
          tb.check_memory();
        } catch (const TestFailure& failure) {
          throw TestFailure(name + ": " + failure.what());
        }
        run++;
      }
    }
  }
  tb.note(std::to_string(run) + " mode switches run twice each");
  tb.check_all();
}

// OUTER with ACC over more than four full feature tiles, so the preloads step to the next
// column tile inside one neuron tile
QN_TEST(cov_outer_acc_tiles) {
  constexpr uint32_t kSpS = 0, kSpX = 64, kSpC = 512;
  constexpr uint64_t kSMem = kData, kXMem = kData + 0x1000, kCMem = kData + 0x4000;
  tb.watchdog = 20000000;
  setup(tb, 6);

  struct Shape {
    uint32_t images, in, out;
    bool acc;
  };
  const Shape shapes[] = {{2, 80, 8, true}, {2, 80, 8, false}, {3, 96, 5, true}, {1, 72, 8, true},
                          {4, 144, 12, true}};
  uint64_t out = kOut;
  for (const auto& shape : shapes) {
    std::string name = "OUTER IMG " + std::to_string(shape.images) + " IN " +
                       std::to_string(shape.in) + " OUT " + std::to_string(shape.out) +
                       (shape.acc ? " ACC" : "");
    uint32_t s_words = shape.images * ((shape.out + 15) / 16);
    uint32_t x_words = shape.images * ((shape.in + 15) / 16);
    uint32_t c_words = shape.out * ((shape.in + 7) / 8);
    Words s(s_words), x(x_words), c = random_fp32_words(tb, c_words, 4.0f);
    uint32_t s_row = s_words / shape.images, x_row = x_words / shape.images;
    for (uint32_t n = 0; n < shape.images; n++) {
      for (uint32_t o = 0; o < shape.out; o++)
        s.bf16(n * s_row + o / 16, o % 16, nonzero_bf16(tb, 1.0f));
      for (uint32_t i = 0; i < shape.in; i++)
        x.bf16(n * x_row + i / 16, i % 16, nonzero_bf16(tb, 1.0f));
    }
    tb.write_mem(kSMem, s.bytes.data(), s.bytes.size());
    tb.write_mem(kXMem, x.bytes.data(), x.bytes.size());
    tb.write_mem(kCMem, c.bytes.data(), c.bytes.size());
    tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpS, kSMem, s_words),
             qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpX, kXMem, x_words),
             qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpC, kCMem, c_words),
             qn_outer(kSpS, kSpX, kSpC, shape.acc, shape.images, shape.in, shape.out),
             qn_dma_block(QN_OP_STORE, 0, kSpC, out, c_words)});
    settle(tb, name);
    try {
      tb.check_memory();
    } catch (const TestFailure& failure) {
      throw TestFailure(name + ": " + failure.what());
    }
    tb.check(!same_bytes(tb, out, kCMem, 32ull * c_words), name + ": C unchanged");
    out += 0x2000;
  }
  tb.check_all();
}
