// Ring corner cases from the second review of the command, update and vector units

#include <cstdint>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

namespace {

using step::write_command;

constexpr uint64_t kRing = 0x00C0000000ull;
constexpr uint64_t kData = 0x00C1000000ull;
constexpr uint64_t kOut = 0x00C2000000ull;
constexpr uint32_t kWords = 8;
constexpr uint32_t kStores = 4;
constexpr uint32_t kTailStep = 8;

// output words preset with a pattern, and kWords of random data loaded into words 0 and up
void load_words(Harness& tb, uint8_t multiplier, uint8_t offset) {
  tb.setup_ring(kRing, 4);
  std::vector<uint8_t> pattern(32 * kWords);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * multiplier + offset);
  tb.write_mem(kOut, pattern.data(), pattern.size());
  tb.store_region(kOut, pattern.size());
  std::vector<uint16_t> data(16 * kWords);
  for (auto& value : data) value = tb.random_bf16(1.0f);
  tb.write_mem(kData, data.data(), data.size() * 2);
  tb.enable();
  tb.push({qn_load(QN_FMT_BF16, 0, kData, kWords)});
  tb.wait_idle_or_fail(200000, "the load");
}

// The doorbell goes to the DUT alone, because the model never fetches the old slots. Fetching
// is disabled once the burst is on its way and still outstanding.
void stop_with_fetch_in_flight(Harness& tb, uint32_t head) {
  tb.mem->config.read_latency = 400;
  tb.apb->write(QN_REG_RING_HEAD, head);
  uint64_t end = tb.cycles + 2000;
  while (tb.mem->stats.outstanding_reads == 0) {
    tb.check(tb.cycles < end, "the ring fetch never started");
    tb.tick();
  }
  tb.write_reg(QN_REG_CTRL, 0);
}

}  // namespace

// Firmware stops fetching while a ring fetch is still on its way, moves RING_TAIL on and starts
// again before the old burst has returned. The late beats belong to the old tail, so only the
// stores at the new tail may run.
QN_TEST(review_tail_move_in_flight) {
  load_words(tb, 37, 11);

  // stores of words 0 to 3 at the old tail, of words 4 to 7 eight slots further on
  uint32_t first = tb.ring->head();
  uint32_t mask = tb.ring->size() - 1;
  for (uint32_t i = 0; i < kStores; i++) {
    write_command(tb, tb.ring->slot_addr(first + i), qn_store(i, kOut + 32 * i, 1));
    write_command(tb, tb.ring->slot_addr(first + kTailStep + i),
                  qn_store(kStores + i, kOut + 32 * (kStores + i), 1));
  }

  stop_with_fetch_in_flight(tb, (first + kStores) & mask);
  tb.write_reg(QN_REG_RING_TAIL, (first + kTailStep) & mask);
  tb.write_reg(QN_REG_RING_HEAD, (first + kTailStep + kStores) & mask);
  tb.check(tb.mem->stats.outstanding_reads > 0, "the ring fetch returned before the tail moved");
  tb.enable();
  tb.ring->set_head(first + kTailStep + kStores);
  tb.wait_idle_or_fail(200000, "the moved tail");

  tb.run_model();
  tb.check_all();
}

// The same with RING_BASE moved instead of the tail. The slots of the old ring hold stores of
// words 0 to 3, those of the new ring at the same indices stores of words 4 to 7.
QN_TEST(review_base_move_in_flight) {
  constexpr uint64_t kNewRing = kRing + 0x10000;
  load_words(tb, 41, 3);

  uint32_t first = tb.ring->head();
  uint32_t mask = tb.ring->size() - 1;
  for (uint32_t i = 0; i < kStores; i++) {
    write_command(tb, tb.ring->slot_addr(first + i), qn_store(i, kOut + 32 * i, 1));
    write_command(tb, kNewRing + 16ull * ((first + i) & mask),
                  qn_store(kStores + i, kOut + 32 * (kStores + i), 1));
  }

  stop_with_fetch_in_flight(tb, (first + kStores) & mask);
  tb.write_reg(QN_REG_RING_BASE_LO, uint32_t(kNewRing) & 0xFFFFFF00u);
  tb.model->apb_write(QN_REG_RING_HEAD, (first + kStores) & mask);
  tb.check(tb.mem->stats.outstanding_reads > 0, "the ring fetch returned before the base moved");
  tb.enable();
  tb.wait_idle_or_fail(200000, "the moved base");

  tb.run_model();
  tb.check_all();
}
