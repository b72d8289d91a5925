// Directed cases for cover points the other tests leave open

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

void setup(Harness& tb, uint32_t ring_log2) {
  configure(tb, kRing, ring_log2, kRecords, 2);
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
