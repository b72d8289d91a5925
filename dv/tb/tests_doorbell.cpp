// Ring fetches around ENABLE, soft resets and ring size changes, and STATUS.BUSY around a doorbell
// and ENABLE

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

namespace {

using step::hex;
using step::write_command;

constexpr uint64_t kRing = 0x190000;
constexpr uint64_t kMovedRing = 0x191000;
constexpr uint64_t kResetRing = 0x192000;
constexpr uint64_t kBusyRing = 0x193000;
constexpr uint64_t kData = 0x1A0000;
constexpr uint64_t kOut = 0x1A1000;
constexpr uint32_t kFirst = 12;
constexpr uint32_t kFetchLatency = 100;
constexpr uint32_t kResetLatency = 300;
constexpr uint64_t kDisableDelay = 30;

std::string describe(const QnAxiMem::ReadRecord& fetch) {
  return "AR at " + hex(fetch.addr) + " of " + std::to_string(fetch.len + 1) +
         " beats accepted at cycle " + std::to_string(fetch.cycle);
}

// ring fetches accepted after edge `from` up to edge `to`
std::vector<QnAxiMem::ReadRecord> ring_fetches(Harness& tb, uint64_t from, uint64_t to) {
  std::vector<QnAxiMem::ReadRecord> fetches;
  for (const auto& record : tb.mem->read_log)
    if (record.id == tb.mem->config.ring_id && record.cycle > from && record.cycle <= to)
      fetches.push_back(record);
  return fetches;
}

void print_fetches(Harness& tb, uint64_t from) {
  for (const auto& fetch : ring_fetches(tb, from, UINT64_MAX))
    tb.note("ring fetch " + describe(fetch));
}

// An AR accepted at the edge where a CTRL write takes effect was presented while the old value
// still held, so the window leaves out its first edge and takes in its last.
void expect_no_fetch(Harness& tb, uint64_t from, uint64_t to, const std::string& when) {
  auto fetches = ring_fetches(tb, from, to);
  if (!fetches.empty())
    throw TestFailure("ring fetch " + when + ": " + describe(fetches.front()) + ", " +
                      std::to_string(fetches.front().cycle - from) + " cycles after edge " +
                      std::to_string(from));
}

// Every ring fetch after edge `from` up to edge `to` lies inside the ring, and the first one
// reads the beat of the tail.
void expect_fetches_in_ring(Harness& tb, uint64_t from, uint64_t to, uint64_t base,
                            uint32_t log2, uint32_t tail, const std::string& when) {
  auto fetches = ring_fetches(tb, from, to);
  tb.check(!fetches.empty(), "no ring fetch " + when);
  uint64_t end = base + (16ull << log2);
  uint64_t tail_beat = base + 16ull * (tail & ~1u);
  tb.check(fetches.front().addr == tail_beat,
           "first ring fetch " + when + ": expected the beat of RING_TAIL " +
               std::to_string(tail) + " at " + hex(tail_beat) + ", seen " +
               describe(fetches.front()));
  for (const auto& fetch : fetches) {
    uint64_t last = fetch.addr + 32ull * (fetch.len + 1);
    tb.check(fetch.addr >= base && last <= end, "ring fetch " + when + " outside the ring at " +
                                                    hex(base) + ": " + describe(fetch));
  }
}

// Rings the doorbell on both sides and waits for the ring fetch it starts, which must still be
// outstanding kDisableDelay cycles after the doorbell.
uint64_t doorbell_and_wait(Harness& tb, uint32_t head, int latency) {
  tb.mem->config.read_latency = latency;
  tb.mem->config.ar_stall = 0;
  tb.mem->config.latency_jitter = 0;
  tb.mem->config.log_reads = true;
  tb.write_reg(QN_REG_RING_HEAD, head);
  uint64_t doorbell = tb.cycles;
  while (ring_fetches(tb, doorbell, UINT64_MAX).empty()) {
    tb.check(tb.cycles < doorbell + kDisableDelay, "no ring fetch within " +
                                                       std::to_string(kDisableDelay) +
                                                       " cycles of the doorbell");
    tb.tick();
  }
  tb.run_cycles(doorbell + kDisableDelay - tb.cycles);
  tb.check(tb.mem->stats.outstanding_reads > 0, "the first ring fetch returned too early");
  return doorbell;
}

}  // namespace

// Firmware clears ENABLE about 30 cycles after the doorbell, with the first ring fetch still
// outstanding, moves RING_BASE and sets ENABLE again. The old ring holds NOPs at the tail and
// the moved ring holds one-word stores, so the memory comparison shows which commands ran.
QN_TEST(ring_fetch_enable) {
  constexpr uint32_t kRingLog2 = 6, kCommands = 12;
  tb.setup_ring(kRing, kRingLog2);
  tb.write_reg(QN_REG_RING_TAIL, kFirst - 1);
  tb.write_reg(QN_REG_RING_HEAD, kFirst - 1);
  tb.ring->set_head(kFirst - 1);

  // source words for the stores, loaded by a LOAD at index 11 so the tail ends at 12
  std::vector<uint16_t> data(16 * kCommands);
  for (auto& value : data) value = tb.random_bf16(1.0f);
  tb.write_mem(kData, data.data(), data.size() * 2);
  tb.store_region(kOut, 32 * kCommands);
  tb.enable();
  tb.push({qn_load(QN_FMT_BF16, 0, kData, kCommands)});
  tb.wait_idle_or_fail(200000, "the load");

  for (uint32_t i = 0; i < kCommands; i++) {
    write_command(tb, kRing + 16 * (kFirst + i), qn_nop());
    write_command(tb, kMovedRing + 16 * (kFirst + i), qn_store(i, kOut + 32 * i, 1));
  }

  uint32_t first_tail = tb.model->apb_read(QN_REG_RING_TAIL);
  uint64_t doorbell = doorbell_and_wait(tb, kFirst + kCommands, kFetchLatency);
  tb.write_reg(QN_REG_CTRL, 0);
  uint64_t disabled = tb.cycles;
  tb.write_reg(QN_REG_RING_BASE_LO, uint32_t(kMovedRing));
  tb.enable();
  uint64_t enabled = tb.cycles;
  uint32_t tail = tb.model->apb_read(QN_REG_RING_TAIL);
  tb.wait_idle_or_fail(200000, "ENABLE set again");

  print_fetches(tb, doorbell);
  expect_fetches_in_ring(tb, doorbell, disabled, kRing, kRingLog2, first_tail,
                         "after the doorbell");
  expect_no_fetch(tb, disabled, enabled, "while ENABLE was 0");
  expect_fetches_in_ring(tb, enabled, UINT64_MAX, kMovedRing, kRingLog2, tail,
                         "after ENABLE was set again");

  tb.run_model();
  tb.check_all();
}

// The same with CTRL.SOFT_RESET about 30 cycles after the doorbell. The 14 NOPs wrap round the
// ring of 16, so they take at least two bursts.
QN_TEST(ring_fetch_soft_reset) {
  constexpr uint32_t kRingLog2 = 4, kCommands = 14;
  constexpr uint32_t kMask = (1u << kRingLog2) - 1;
  tb.setup_ring(kResetRing, kRingLog2);
  tb.write_reg(QN_REG_RING_TAIL, kFirst);
  tb.write_reg(QN_REG_RING_HEAD, kFirst);
  tb.ring->set_head(kFirst);
  for (uint32_t i = 0; i < kCommands; i++)
    write_command(tb, tb.ring->slot_addr(kFirst + i), qn_nop());
  tb.enable();

  uint64_t doorbell = doorbell_and_wait(tb, (kFirst + kCommands) & kMask, kResetLatency);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  uint64_t reset = tb.cycles;
  uint64_t limit = reset + 20000;
  while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
    tb.check(tb.cycles < limit, "soft reset never finished");
    tb.run_cycles(8);
  }
  tb.note("soft reset took " + std::to_string(tb.cycles - reset) + " cycles");
  tb.check(tb.mem->idle(), "AXI transactions outstanding after the soft reset finished");
  print_fetches(tb, doorbell);
  expect_fetches_in_ring(tb, doorbell, reset, kResetRing, kRingLog2, kFirst, "after the doorbell");
  expect_no_fetch(tb, reset, tb.cycles, "during the soft reset");

  // BUSY fell when the soft reset cleared ENABLE, which the model does not see
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET cause not raised");
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.check_regs();

  uint32_t tail = tb.model->apb_read(QN_REG_RING_TAIL);
  tb.enable();
  uint64_t enabled = tb.cycles;
  tb.wait_idle_or_fail(200000, "ENABLE set after the soft reset");

  print_fetches(tb, reset);
  expect_no_fetch(tb, reset, enabled, "between the soft reset and ENABLE");
  expect_fetches_in_ring(tb, enabled, UINT64_MAX, kResetRing, kRingLog2, tail,
                         "after the soft reset");

  tb.run_model();
  tb.check_all();
}

namespace {

// A NOP at RING_HEAD and the doorbell. The model is left unrun, so its STATUS is the one right
// after the write.
void ring_nop(Harness& tb) {
  QnCmd nop = qn_nop();
  tb.model->push_command(Harness::to_model(nop));
  tb.ring->write(nop);
  tb.ring->doorbell();
}

// STATUS read `distance` cycles after the write just finished, against the model. A mismatch
// is kept, so one run shows every distance.
void expect_busy(Harness& tb, int distance, const std::string& after,
                 std::vector<std::string>& mismatches) {
  uint64_t written = tb.cycles;
  uint32_t status = tb.apb->read_after(QN_REG_STATUS, distance);
  tb.check(tb.cycles == written + distance + 1, "the STATUS read after " + after + " took " +
                                                    std::to_string(tb.cycles - written) +
                                                    " cycles");
  uint32_t expected = tb.model->apb_read(QN_REG_STATUS);
  tb.check(expected & QN_STAT_BUSY, "the model has no unfetched command after " + after);
  if (status != expected)
    mismatches.push_back("STATUS read with its setup cycle " + std::to_string(distance) +
                         " cycles after the access cycle of " + after + ": expected " +
                         hex(expected) + ", seen " + hex(status));
}

// BUSY falls and IDLE is raised once the NOP has run
void expect_idle(Harness& tb, const std::string& after) {
  tb.wait_idle_or_fail(200000, after);
  tb.run_model();
  uint32_t status = tb.apb->read(QN_REG_STATUS);
  tb.check(!(status & QN_STAT_BUSY), "BUSY still set after " + after);
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE, "IDLE not raised after " + after);
  tb.check_regs();
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
}

}  // namespace

// A doorbell, a CTRL.ENABLE write and a CTRL.HALT_CLEAR write, each followed by a STATUS read
// 1 to 4 cycles behind it
QN_TEST(busy_after_doorbell) {
  constexpr uint32_t kRingLog2 = 4;
  tb.setup_ring(kBusyRing, kRingLog2);
  tb.enable();
  std::vector<std::string> mismatches;

  for (int distance = 1; distance <= 4; distance++) {
    ring_nop(tb);
    expect_busy(tb, distance, "the RING_HEAD write", mismatches);
    expect_idle(tb, "the doorbell");
  }

  // PERF_CYC counts the cycles with BUSY set, so it matches the reads above
  for (int distance = 1; distance <= 4; distance++) {
    tb.apb->write(QN_REG_PERF_CTRL, 1);
    ring_nop(tb);
    uint32_t busy_cycles = tb.apb->read_after(QN_REG_PERF_CYC_LO, distance);
    if (busy_cycles != uint32_t(distance - 1))
      mismatches.push_back("PERF_CYC_LO read with its setup cycle " + std::to_string(distance) +
                           " cycles after the access cycle of the RING_HEAD write: expected " +
                           std::to_string(distance - 1) + ", seen " +
                           std::to_string(busy_cycles));
    expect_idle(tb, "the doorbell");
  }

  for (int distance = 1; distance <= 4; distance++) {
    tb.write_reg(QN_REG_CTRL, 0);
    ring_nop(tb);
    tb.run_cycles(16);
    tb.check(!(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY), "BUSY set with ENABLE 0");
    tb.check_regs();
    tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE);
    expect_busy(tb, distance, "the CTRL.ENABLE write", mismatches);
    expect_idle(tb, "ENABLE");
  }

  // A ring fetch error halts fetching with the NOP still unfetched.
  for (int distance = 1; distance <= 4; distance++) {
    uint64_t beat = tb.ring->slot_addr(tb.ring->head()) & ~31ull;
    tb.mem->add_error(beat, 32, QnAxiMem::SLVERR, true, false);
    tb.model->add_error_range(beat, beat + 31, QnAxiMem::SLVERR, true, false);
    ring_nop(tb);
    tb.wait_idle_or_fail(200000, "the ring fetch error");
    tb.run_model();
    uint32_t status = tb.apb->read(QN_REG_STATUS);
    tb.check((status & QN_STAT_HALTED) && !(status & QN_STAT_BUSY),
             "expected HALTED without BUSY after the ring fetch error, seen STATUS " + hex(status));
    tb.check_regs();
    tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);

    tb.mem->clear_errors();
    tb.model->clear_error_ranges();
    tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
    expect_busy(tb, distance, "the CTRL.HALT_CLEAR write", mismatches);
    expect_idle(tb, "HALT_CLEAR");
    tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  }

  tb.check_all();
  for (const auto& mismatch : mismatches) tb.note(mismatch);
  tb.check(mismatches.empty(), std::to_string(mismatches.size()) + " reads differ, first: " +
                                   (mismatches.empty() ? "" : mismatches.front()));
}

// Ring size changes with the tail above the new size

namespace {

using step::expect;

constexpr uint64_t kSizeRing = 0x100000;
constexpr uint64_t kSizeData = 0x110000;
constexpr uint64_t kSizeOut = 0x111000;
constexpr uint32_t kLargeLog2 = 6, kSmallLog2 = 4;
constexpr uint32_t kOutWords = 24;
constexpr uint32_t kSlowSpad = 8;

// one-word STOREs of the loaded words, each to its own output word
std::vector<QnCmd> stores(uint32_t first_out, uint32_t count) {
  std::vector<QnCmd> cmds;
  for (uint32_t j = first_out; j < first_out + count; j++)
    cmds.push_back(qn_store(j % 4, kSizeOut + 32 * j, 1));
  return cmds;
}

void use_ring(Harness& tb, uint32_t log2, uint32_t head) {
  tb.ring = std::make_unique<Harness::Ring>(*tb.mem, *tb.apb, Harness::Tick([&tb] { tb.tick(); }),
                                            kSizeRing, log2);
  tb.ring->set_head(head);
}

// back to 64 commands with RING_TAIL and RING_HEAD at `first`, while ENABLE is clear
void grow_to(Harness& tb, uint32_t first) {
  tb.write_reg(QN_REG_RING_LOG2, kLargeLog2);
  tb.write_reg(QN_REG_RING_TAIL, first);
  tb.write_reg(QN_REG_RING_HEAD, first);
  use_ring(tb, kLargeLog2, first);
  tb.check_regs();
}

// a known pattern in the output words and `words` random BF16 source words
void fill_memory(Harness& tb, int scale, int offset, size_t words) {
  std::vector<uint8_t> pattern(32 * kOutWords);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * scale + offset);
  tb.write_mem(kSizeOut, pattern.data(), pattern.size());
  tb.store_region(kSizeOut, pattern.size());
  std::vector<uint16_t> data(words);
  for (auto& value : data) value = tb.random_bf16(1.0f);
  tb.write_mem(kSizeData, data.data(), data.size() * 2);
}

void expect_no_error(Harness& tb, const std::string& when) {
  expect(tb, tb.apb->read(QN_REG_ERR_CAUSE), 0, "ERR_CAUSE " + when);
  tb.check(!(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR), "ERROR raised " + when);
}

// The STOREs written from `tail` of the ring of 1 << log2 run once each, with every ring fetch
// after edge `from` inside that ring. `which` goes in front of STOREs in the messages.
void run_stores(Harness& tb, uint32_t log2, uint32_t tail, const std::vector<QnCmd>& cmds,
                uint64_t from, const std::string& which, const std::string& when) {
  use_ring(tb, log2, tail);
  tb.model->apb_write(QN_REG_RING_HEAD, tail);
  step::queue(tb, cmds);
  tb.ring->doorbell();
  uint64_t writes = tb.mem->stats.aw_count;
  tb.enable();
  tb.wait_idle_or_fail(200000, "the " + which + "STOREs " + when);

  print_fetches(tb, from);
  expect_fetches_in_ring(tb, from, UINT64_MAX, kSizeRing, log2, tail, when);
  expect(tb, tb.mem->stats.aw_count - writes, cmds.size(), which + "STORE bursts " + when);
  tb.run_model();
  expect_no_error(tb, when);
  tb.check_all();
}

// ticks until a read other than a ring fetch is accepted after edge `from`
void wait_data_read(Harness& tb, uint64_t from, uint64_t end, const std::string& failure) {
  for (bool issued = false; !issued;) {
    tb.check(tb.cycles < end, failure);
    tb.tick();
    for (const auto& record : tb.mem->read_log)
      issued |= record.cycle > from && record.id != tb.mem->config.ring_id;
  }
}

// With ENABLE clear, RING_LOG2 shrinks the ring to 16 commands. RING_TAIL must read reduced,
// and the STOREs written from there on run once each, with every ring fetch inside the 256
// bytes of the smaller ring.
void shrink_and_run(Harness& tb, const std::vector<QnCmd>& cmds, const std::string& when) {
  uint64_t from = tb.cycles;
  uint32_t before = tb.apb->read(QN_REG_RING_TAIL);
  tb.write_reg(QN_REG_RING_LOG2, kSmallLog2);
  uint32_t tail = tb.apb->read(QN_REG_RING_TAIL);
  uint32_t expected = tb.model->apb_read(QN_REG_RING_TAIL);
  expect(tb, tail, expected,
         "RING_TAIL " + when + ", read after RING_LOG2 " + std::to_string(kSmallLog2) +
             " with the tail at " + std::to_string(before));

  run_stores(tb, kSmallLog2, tail, cmds, from, "", when);
}

// CTRL.SOFT_RESET on the DUT alone, up to the end of its drain
void soft_reset_dut(Harness& tb) {
  tb.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  uint64_t end = tb.cycles + 100000;
  while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
    tb.check(tb.cycles < end, "soft reset never finished");
    tb.run_cycles(8);
  }
  tb.check(tb.mem->idle(), "AXI transactions outstanding after the soft reset finished");
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET cause not raised");
  tb.check(!(tb.apb->read(QN_REG_CTRL) & QN_CTRL_ENABLE), "CTRL.ENABLE set after the soft reset");
}

}  // namespace

// A ring of 64 commands runs to index 47 and shrinks to 16 commands with ENABLE clear, so the
// tail of 47 becomes 15 and the next STOREs sit at 15, 0, 1 and 2. Two soft resets follow with
// the tail above 16, one idle and one that drops a STORE held behind a slow LOAD, each followed
// by the same shrink. Every slot of the large ring starts as an unknown opcode, so a fetch from
// the old slots records OPCODE.
QN_TEST(ring_size_shrink) {
  tb.mem->config.log_reads = true;
  tb.setup_ring(kSizeRing, kLargeLog2);
  for (uint32_t i = 0; i < (1u << kLargeLog2); i++) {
    QnCmd junk;
    junk.lo = tb.rng() << 8 | 0xEE;
    junk.hi = tb.rng();
    uint8_t bytes[16];
    junk.bytes(bytes);
    tb.mem->write(kSizeRing + 16 * i, bytes, 16);
  }
  // four words for the first LOAD and four for the slow one
  fill_memory(tb, 23, 7, 16 * 8);

  // a LOAD and 46 NOPs, indices 0 to 46
  uint64_t from = tb.cycles;
  tb.enable();
  std::vector<QnCmd> first(47, qn_nop());
  first[0] = qn_load(QN_FMT_BF16, 0, kSizeData, 4);
  tb.push(first);
  tb.wait_idle_or_fail(200000, "the first 47 commands");
  tb.run_model();
  expect(tb, tb.apb->read(QN_REG_RING_TAIL), 47, "RING_TAIL after the first 47 commands");
  expect_fetches_in_ring(tb, from, UINT64_MAX, kSizeRing, kLargeLog2, 0, "in the ring of 64");
  tb.check_regs();

  // tail 47 in a ring of 16
  tb.write_reg(QN_REG_CTRL, 0);
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  shrink_and_run(tb, stores(0, 4), "after the shrink from 64");

  // idle soft reset with the tail at 44, kept
  tb.write_reg(QN_REG_CTRL, 0);
  grow_to(tb, 40);
  from = tb.cycles;
  tb.enable();
  tb.push(std::vector<QnCmd>(4, qn_nop()));
  tb.wait_idle_or_fail(200000, "four NOPs in the ring of 64");
  tb.run_model();
  expect_fetches_in_ring(tb, from, UINT64_MAX, kSizeRing, kLargeLog2, 40, "from index 40");
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.check_regs();
  soft_reset_dut(tb);
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  tb.check_regs();
  shrink_and_run(tb, stores(4, 6), "after the idle soft reset");

  // Soft reset while a slow LOAD runs. The STORE of its first word waits for it, so the soft
  // reset drops that STORE and the NOPs behind it and restores the tail to the first of them.
  constexpr uint32_t kHeld = 58, kHeldCommands = 6;
  tb.write_reg(QN_REG_CTRL, 0);
  grow_to(tb, kHeld);
  std::vector<QnCmd> held(kHeldCommands, qn_nop());
  held[0] = qn_load(QN_FMT_BF16, kSlowSpad, kSizeData + 128, 4);
  held[1] = qn_store(kSlowSpad, kSizeOut + 32 * 10, 1);
  step::queue(tb, held);
  int latency = tb.mem->config.read_latency;
  tb.mem->config.read_latency = 1500;
  tb.ring->doorbell();
  from = tb.cycles;
  tb.enable();
  wait_data_read(tb, from, tb.cycles + 20000, "the slow LOAD never issued its read");
  soft_reset_dut(tb);
  tb.mem->config.read_latency = latency;
  uint32_t tail = tb.apb->read(QN_REG_RING_TAIL);
  tb.note("soft reset behind the slow LOAD restored RING_TAIL " + std::to_string(tail));
  tb.check(tail > kHeld && tail < kHeld + kHeldCommands,
           "RING_TAIL " + std::to_string(tail) + " after the soft reset lies outside " +
               std::to_string(kHeld + 1) + " to " + std::to_string(kHeld + kHeldCommands - 1) +
               ", so the soft reset dropped nothing or more than it may");
  expect_fetches_in_ring(tb, from, UINT64_MAX, kSizeRing, kLargeLog2, kHeld,
                         "from index " + std::to_string(kHeld));

  // BUSY fell in the drain, which the model stopped short of
  tb.run_model(int(tail - kHeld));
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE, "IDLE not raised by the drain");
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.check_regs();
  shrink_and_run(tb, stores(11, 8), "after the soft reset behind the slow LOAD");
}

namespace {

// A slow LOAD at `first` and STOREs of its words to one output word behind it, all fetched
// before the ring size changes with ENABLE clear. The STOREs wait for the LOAD, so they retire
// with their old indices after the RING_LOG2 write, and the output word shows their order.
void resize_queued(Harness& tb, uint32_t old_log2, uint32_t new_log2, uint32_t first,
                   uint32_t store_count, uint32_t out_word, const std::string& label) {
  tb.write_reg(QN_REG_CTRL, 0);
  tb.write_reg(QN_REG_RING_LOG2, old_log2);
  tb.write_reg(QN_REG_RING_TAIL, first);
  tb.write_reg(QN_REG_RING_HEAD, first);
  use_ring(tb, old_log2, first);
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.check_regs();

  // the slow LOAD first, so it is in flight before the STOREs arrive
  int latency = tb.mem->config.read_latency;
  tb.mem->config.read_latency = 1500;
  step::queue(tb, {qn_load(QN_FMT_BF16, kSlowSpad, kSizeData, 4)});
  tb.ring->doorbell();
  uint64_t from = tb.cycles;
  tb.enable();
  uint64_t end = tb.cycles + 20000;
  wait_data_read(tb, from, end, label + ": the slow LOAD never issued its read");
  tb.mem->config.read_latency = latency;

  std::vector<QnCmd> held;
  for (uint32_t j = 0; j < store_count; j++)
    held.push_back(qn_store(kSlowSpad + j, kSizeOut + 32 * out_word, 1));
  step::queue(tb, held);
  tb.ring->doorbell();
  uint32_t head = (first + 1 + store_count) & ((1u << old_log2) - 1);
  while (tb.apb->read(QN_REG_RING_TAIL) != head)
    tb.check(tb.cycles < end, label + ": the STOREs were never fetched");
  expect_fetches_in_ring(tb, from, UINT64_MAX, kSizeRing, old_log2, first, label);

  // The model fetches a command only when it runs it, so we run the waiting commands here, in
  // the ring they were fetched from, before the model sees the RING_LOG2 write.
  tb.run_model(int(1 + store_count));

  // ENABLE clear, then the new size with the STOREs still waiting
  uint64_t writes = tb.mem->stats.aw_count;
  tb.write_reg(QN_REG_CTRL, 0);
  tb.write_reg(QN_REG_RING_LOG2, new_log2);
  uint32_t tail = tb.apb->read(QN_REG_RING_TAIL);
  expect(tb, tail, tb.model->apb_read(QN_REG_RING_TAIL),
         "RING_TAIL " + label + ", read after RING_LOG2 " + std::to_string(new_log2));
  tb.check(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY,
           label + ": BUSY clear after the RING_LOG2 write, so no command was left waiting");
  expect(tb, tb.mem->stats.aw_count - writes, 0, "STORE bursts before the LOAD returned " + label);

  tb.wait_idle_or_fail(200000, "the waiting STOREs " + label);
  expect(tb, tb.mem->stats.aw_count - writes, store_count, "STORE bursts " + label);
  expect(tb, tb.apb->read(QN_REG_RING_TAIL), tail, "RING_TAIL after the waiting STOREs " + label);
  expect_no_error(tb, label);
  tb.check_all();

  // the next STOREs from the new tail, each to its own output word
  std::vector<QnCmd> next;
  for (uint32_t j = 0; j < 3; j++)
    next.push_back(qn_store(kSlowSpad + j, kSizeOut + 32 * (out_word + 1 + j), 1));
  run_stores(tb, new_log2, tail, next, tb.cycles, "next ", label);
}

}  // namespace

// Ring size changes with commands fetched and waiting in the command unit. A ring of 64 with
// the LOAD at 15 and STOREs at 16 and 17 shrinks to 16, so RING_TAIL goes from 18 to 2. A ring
// of 16 with the LOAD at 14 and STOREs at 15 and 0 grows to 32, so RING_TAIL stays 1. The
// waiting STOREs must run once each in ring order, and the next STOREs start at the new tail.
QN_TEST(ring_size_shrink_queued) {
  tb.mem->config.log_reads = true;
  tb.setup_ring(kSizeRing, kLargeLog2);
  fill_memory(tb, 29, 3, 16 * 4);

  resize_queued(tb, kLargeLog2, kSmallLog2, 15, 2, 0, "after the shrink from 64");
  resize_queued(tb, kSmallLog2, kSmallLog2 + 1, 14, 2, 4, "after the growth to 32");
}

namespace {

constexpr uint64_t kPulseRing = 0x194000;
constexpr uint32_t kPulseLog2 = 8;
constexpr uint32_t kPulseMask = (1u << kPulseLog2) - 1;
constexpr int kPulseLatencies[] = {20, 12, 64};
constexpr int kFetchedPulses = 3;
constexpr int kMaxPulseGap = 32;
constexpr uint64_t kQuiet = 32;
constexpr uint64_t kFallLimit = 2000;

std::string edges(int64_t count) {
  return std::to_string(count) + (count == 1 ? " edge" : " edges");
}

struct BusySample {
  uint64_t edge;
  bool busy;
};

// One ENABLE pulse over a NOP at `index`, with `gap` idle cycles between the CTRL writes of 1
// and 0. Returns whether a ring fetch was issued in the pulse.
bool enable_pulse(Harness& tb, uint32_t index, int gap, int latency, bool fetch_edge,
                  std::vector<std::string>& mismatches) {
  std::string label = "gap " + std::to_string(gap) + ", latency " + std::to_string(latency) +
                      ", index " + std::to_string(index);
  auto mismatch = [&](const std::string& text) {
    tb.note(label + ": " + text);
    mismatches.push_back(label + ": " + text);
  };
  uint32_t next = (index + 1) & kPulseMask;
  uint64_t tail_beat = kPulseRing + 16ull * (index & ~1u);

  // empty ring at index, ENABLE 0, then the NOP and its doorbell
  tb.write_reg(QN_REG_CTRL, 0);
  tb.write_reg(QN_REG_RING_TAIL, index);
  tb.write_reg(QN_REG_RING_HEAD, index);
  tb.ring->set_head(index);
  ring_nop(tb);
  uint32_t status = tb.apb->read(QN_REG_STATUS);
  if (status & QN_STAT_BUSY) mismatch("BUSY set with ENABLE 0 before the pulse");

  tb.write_reg(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) == 0,
           label + ": IRQ_STATUS not clear before the pulse");

  // the pulse
  uint64_t beats = tb.mem->stats.r_beats;
  tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE);
  uint64_t enabled = tb.cycles;
  tb.apb->write_after(QN_REG_CTRL, 0, gap + 1);
  uint64_t cleared = tb.cycles;
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  tb.model->apb_write(QN_REG_CTRL, 0);
  tb.check(cleared == enabled + gap + 2, label + ": the CTRL writes are " +
                                             std::to_string(cleared - enabled) + " edges apart");
  bool early_beats = tb.mem->stats.r_beats != beats;

  // Back-to-back STATUS reads until the memory has been quiet a while and BUSY has read 0. The
  // first read is set up right behind the clearing write and samples at the edge after it.
  std::vector<BusySample> samples;
  uint64_t memory_busy = cleared;
  for (;;) {
    samples.push_back({tb.cycles + 1, bool(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY)});
    if (!tb.mem->idle()) memory_busy = tb.cycles;
    bool quiet = tb.cycles >= memory_busy + kQuiet && tb.cycles >= cleared + latency + kQuiet;
    if (quiet && !samples.back().busy) break;
    if (tb.cycles >= memory_busy + kFallLimit) {
      mismatch("BUSY still set " + std::to_string(kFallLimit) +
               " cycles after the last ring beat");
      break;
    }
  }

  uint32_t irq = tb.apb->read(QN_REG_IRQ_STATUS);
  uint64_t perf_cycles = tb.apb->read(QN_REG_PERF_CYC_LO);
  perf_cycles |= uint64_t(tb.apb->read(QN_REG_PERF_CYC_HI)) << 32;
  uint32_t tail = tb.apb->read(QN_REG_RING_TAIL);

  // No second IDLE may follow
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.run_cycles(kQuiet);
  status = tb.apb->read(QN_REG_STATUS);
  uint32_t late_irq = tb.apb->read(QN_REG_IRQ_STATUS);
  if (status & QN_STAT_BUSY) mismatch("BUSY set again after the pulse had settled");
  if (late_irq) mismatch("IRQ_STATUS " + hex(late_irq) + " raised again after the W1C");

  auto fetches = ring_fetches(tb, enabled, UINT64_MAX);
  bool fetched = !fetches.empty();
  for (const auto& fetch : fetches) {
    if (fetch.cycle <= cleared) continue;
    std::string text = "ring fetch with ENABLE 0, " + describe(fetch) + ", " +
                       edges(fetch.cycle - cleared) + " after the clearing write";
    if (fetch_edge || fetch.cycle > cleared + 1) mismatch(text);
    else tb.note(label + ": " + text);
  }
  if (fetched && fetches.front().addr != tail_beat)
    mismatch("ring fetch not at the beat of RING_TAIL " + hex(tail_beat) + ": " +
             describe(fetches.front()));

  // A read with its setup cycle ending at edge S returns BUSY as it was in the cycle before S,
  // and PERF_CYC counts a busy cycle at the edge that ends it.
  std::string busy_reads;
  uint64_t first_idle = 0;
  bool rose_again = false;
  for (const auto& sample : samples) {
    if (sample.busy && !fetched)
      busy_reads += (busy_reads.empty() ? "" : ", ") + std::to_string(sample.edge - cleared);
    if (!sample.busy && !first_idle) first_idle = sample.edge;
    if (sample.busy && first_idle) rose_again = true;
  }
  uint64_t busy_bound = 0;
  if (!fetched) {
    // BUSY is set from the edge that ends the ENABLE write to the edge that ends the clearing
    // write, which makes cleared - enabled busy cycles at most.
    busy_bound = cleared - enabled;
    if (!busy_reads.empty())
      mismatch("no ring fetch, yet BUSY reads 1 in the STATUS reads set up this many cycles "
               "after the access cycle of the clearing write: " + busy_reads);
  } else {
    // Fetched beats are discarded, so BUSY may hold until then but falls once
    tb.check(!early_beats, label + ": a ring beat arrived before ENABLE was cleared");
    if (rose_again) mismatch("BUSY fell and rose again while the ring beats were discarded");
    if (first_idle) busy_bound = first_idle - 1 - enabled;
  }
  if (!(irq & QN_IRQ_IDLE) || (irq & ~QN_IRQ_IDLE))
    mismatch("IRQ_STATUS after the pulse: expected IDLE alone, seen " + hex(irq));
  if ((!fetched || first_idle) && perf_cycles > busy_bound)
    mismatch("PERF_CYC " + std::to_string(perf_cycles) + " above the " +
             std::to_string(busy_bound) + " cycles BUSY may have been set");
  if (tail != index)
    mismatch("RING_TAIL " + std::to_string(tail) + " after the pulse, expected " +
             std::to_string(index));

  std::string fetch_text = "no ring fetch";
  if (fetched) {
    int64_t offset = int64_t(fetches.front().cycle) - int64_t(cleared);
    fetch_text = "ring fetch accepted " + edges(offset < 0 ? -offset : offset) +
                 (offset < 0 ? " before" : " after") + " the clearing write";
  }
  tb.note(label + ": " + fetch_text + ", BUSY 0 from the read set up " +
          (first_idle ? std::to_string(first_idle - cleared) : std::string("never")) +
          " cycles after it, PERF_CYC " + std::to_string(perf_cycles) + " of at most " +
          std::to_string(busy_bound));

  // ENABLE set again fetches the NOP from RING_TAIL and runs it
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE);
  uint64_t resumed = tb.cycles;
  tb.wait_idle_or_fail(20000, label + ", ENABLE set again");
  tb.run_model();
  auto refetches = ring_fetches(tb, resumed, UINT64_MAX);
  tb.check(!refetches.empty() && refetches.front().addr == tail_beat,
           label + ": after ENABLE was set again the first ring fetch is not at " +
               hex(tail_beat));
  tail = tb.apb->read(QN_REG_RING_TAIL);
  tb.check(tail == next, label + ": RING_TAIL " + std::to_string(tail) +
                             " after the NOP ran, expected " + std::to_string(next));
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE,
           label + ": IDLE not raised once the NOP ran");
  tb.check_regs();
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  return fetched;
}

// CTRL.ENABLE set and cleared again over one unfetched NOP, with 0 to 32 idle cycles between
// the writes, at three read latencies. Each latency runs until three pulses have issued a ring
// fetch. With fetch_edge an AR accepted one edge after the clearing write, that is raised at the
// edge that ends it, fails as well. busy_enable_pulse only notes it, and ring_fetch_enable_edge
// fails on it.
void enable_pulses(Harness& tb, bool fetch_edge) {
  tb.setup_ring(kPulseRing, kPulseLog2);
  tb.mem->config.ar_stall = 0;
  tb.mem->config.r_gap = 0;
  tb.mem->config.latency_jitter = 0;
  tb.mem->config.log_reads = true;
  std::vector<std::string> mismatches;

  // The indices run across the wrap of the ring and take both halves of a beat.
  uint32_t index = 250;
  for (int latency : kPulseLatencies) {
    tb.mem->config.read_latency = latency;
    int fetched = 0, first_fetch = -1;
    for (int gap = 0; fetched < kFetchedPulses; gap++) {
      tb.check(gap <= kMaxPulseGap, "fewer than " + std::to_string(kFetchedPulses) +
                                        " ENABLE pulses up to gap " +
                                        std::to_string(kMaxPulseGap) + " issued a ring fetch");
      if (enable_pulse(tb, index, gap, latency, fetch_edge, mismatches)) {
        if (first_fetch < 0) first_fetch = gap;
        fetched++;
      }
      index = (index + 1) & kPulseMask;
    }
    tb.note("latency " + std::to_string(latency) + ": first ring fetch at gap " +
            std::to_string(first_fetch));
  }

  tb.write_reg(QN_REG_CTRL, 0);
  tb.check_all();
  tb.check(mismatches.empty(), std::to_string(mismatches.size()) + " checks failed, first: " +
                                   (mismatches.empty() ? "" : mismatches.front()));
}

}  // namespace

QN_TEST(busy_enable_pulse) { enable_pulses(tb, false); }

QN_TEST(ring_fetch_enable_edge) { enable_pulses(tb, true); }
