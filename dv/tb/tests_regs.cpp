// Register reset values, access types and address decoding

#include <cstdio>
#include <string>

#include "qn_tb.h"

namespace {

struct RegSpec {
  uint32_t offset;
  const char* name;
  uint32_t reset;
  uint32_t writable;  // bits that read back what was written
  bool read_only;
};

// LS_EXP, RING_LOG2, REC_LOG2, RING_HEAD, RING_TAIL, CTRL and the W1C/W1 registers have rules
// of their own and are exercised separately.
const RegSpec kRegs[] = {
    {QN_REG_ID, "ID", QN_ID_VALUE, 0, true},
    {QN_REG_CTRL, "CTRL", 0, 0, false},
    {QN_REG_STATUS, "STATUS", 0, 0, true},
    {QN_REG_RING_BASE_LO, "RING_BASE_LO", 0, 0xFFFFFF00u, false},
    {QN_REG_RING_BASE_HI, "RING_BASE_HI", 0, 0xFFu, false},
    {QN_REG_RING_LOG2, "RING_LOG2", QN_RING_LOG2_RESET, 0, false},
    {QN_REG_RING_HEAD, "RING_HEAD", 0, 0, false},
    {QN_REG_RING_TAIL, "RING_TAIL", 0, 0, false},
    {QN_REG_ERR_INDEX, "ERR_INDEX", 0, 0, true},
    {QN_REG_ERR_CAUSE, "ERR_CAUSE", 0, 0, true},
    {QN_REG_IRQ_STATUS, "IRQ_STATUS", 0, 0, false},
    {QN_REG_IRQ_ENABLE, "IRQ_ENABLE", 0, 0x3Fu, false},
    {QN_REG_LS_EXP, "LS_EXP", QN_LS_EXP_RESET, 0, false},
    {QN_REG_LS_MIN, "LS_MIN", QN_LS_MIN_RESET, 0xFFu, false},
    {QN_REG_LS_MAX, "LS_MAX", QN_LS_MAX_RESET, 0xFFu, false},
    {QN_REG_LS_INTERVAL, "LS_INTERVAL", QN_LS_INTERVAL_RESET, 0xFFFFu, false},
    {QN_REG_LS_CLEAN, "LS_CLEAN", 0, 0, true},
    {QN_REG_CLIP, "CLIP", QN_CLIP_RESET, 0xFFFFFFFFu, false},
    {QN_REG_REC_BASE_LO, "REC_BASE_LO", 0, 0xFFFFFFE0u, false},
    {QN_REG_REC_BASE_HI, "REC_BASE_HI", 0, 0xFFu, false},
    {QN_REG_REC_LOG2, "REC_LOG2", 0, 0, false},
    {QN_REG_STEP_COUNT, "STEP_COUNT", 0, 0, true},
    {QN_REG_SKIP_STEP, "SKIP_STEP", 0, 0, true},
    {QN_REG_H_STEP, "H_STEP", 0, 0, true},
    {QN_REG_H_NORM, "H_NORM", 0, 0, true},
    {QN_REG_H_NONFINITE, "H_NONFINITE", 0, 0, true},
    {QN_REG_H_FLAGS, "H_FLAGS", 0, 0, true},
    {QN_REG_PERF_CTRL, "PERF_CTRL", 0, 0, false},
    {QN_REG_PERF_CYC_LO, "PERF_CYC_LO", 0, 0, true},
    {QN_REG_PERF_CYC_HI, "PERF_CYC_HI", 0, 0, true},
    {QN_REG_PERF_BUSY_LO, "PERF_BUSY_LO", 0, 0, true},
    {QN_REG_PERF_BUSY_HI, "PERF_BUSY_HI", 0, 0, true},
    {QN_REG_PERF_MAC_LO, "PERF_MAC_LO", 0, 0, true},
    {QN_REG_PERF_MAC_HI, "PERF_MAC_HI", 0, 0, true},
};

bool mapped(uint32_t offset) {
  for (const auto& reg : kRegs)
    if (reg.offset == offset) return true;
  return false;
}

std::string hex(uint32_t value) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_reg(Harness& tb, uint32_t offset, const char* name, uint32_t expected,
                const std::string& when) {
  uint32_t seen = tb.apb->read(offset);
  if (seen != expected)
    throw TestFailure(std::string(name) + " " + when + ": expected " + hex(expected) + ", seen " +
                      hex(seen));
}

}  // namespace

QN_TEST(regs) {
  // reset values
  for (const auto& reg : kRegs) expect_reg(tb, reg.offset, reg.name, reg.reset, "after reset");
  tb.check(!tb.top->irq, "irq high after reset");

  // address decoding over the whole APB window
  for (uint32_t addr = 0; addr < 0x1000; addr++) {
    bool error;
    uint32_t value = tb.apb->access(addr, false, 0, &error);
    bool expected_error = (addr % 4) || !mapped(addr);
    if (error != expected_error)
      throw TestFailure("PSLVERR " + std::to_string(error) + " on read of " + hex(addr));
    if (error && value)
      throw TestFailure("read of unmapped " + hex(addr) + " returned " + hex(value));
  }
  for (uint32_t addr : {0x005u, 0x00Cu, 0x02Cu, 0x03Cu, 0x06Cu, 0x09Cu, 0xFFCu, 0x011u}) {
    bool error;
    tb.apb->access(addr, true, 0xFFFFFFFFu, &error);
    tb.check(error, "no PSLVERR on write of " + hex(addr));
  }
  for (const auto& reg : kRegs)
    expect_reg(tb, reg.offset, reg.name, reg.reset, "after writes to unmapped addresses");

  // plain read-write fields
  for (const auto& reg : kRegs) {
    if (!reg.writable) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      tb.write_reg(reg.offset, pattern);
      expect_reg(tb, reg.offset, reg.name, pattern & reg.writable, "after writing " + hex(pattern));
    }
    tb.write_reg(reg.offset, reg.reset);
  }

  // read-only registers ignore writes without an error
  for (const auto& reg : kRegs) {
    if (!reg.read_only) continue;
    uint32_t before = tb.apb->read(reg.offset);
    tb.apb->write(reg.offset, ~before);
    expect_reg(tb, reg.offset, reg.name, before, "after a write");
  }

  // ring size limits
  tb.write_reg(QN_REG_RING_LOG2, 8);
  expect_reg(tb, QN_REG_RING_LOG2, "RING_LOG2", 8, "after writing 8");
  tb.write_reg(QN_REG_RING_LOG2, 3);
  expect_reg(tb, QN_REG_RING_LOG2, "RING_LOG2", 8, "after writing 3");
  tb.write_reg(QN_REG_RING_LOG2, 17);
  expect_reg(tb, QN_REG_RING_LOG2, "RING_LOG2", 8, "after writing 17");
  tb.write_reg(QN_REG_RING_LOG2, 16);
  expect_reg(tb, QN_REG_RING_LOG2, "RING_LOG2", 16, "after writing 16");
  tb.write_reg(QN_REG_RING_LOG2, 4);
  tb.write_reg(QN_REG_REC_LOG2, 12);
  expect_reg(tb, QN_REG_REC_LOG2, "REC_LOG2", 12, "after writing 12");
  tb.write_reg(QN_REG_REC_LOG2, 0);

  // LS_EXP holds a write until the next STEP_BEGIN
  tb.write_reg(QN_REG_LS_EXP, 5);
  expect_reg(tb, QN_REG_LS_EXP, "LS_EXP", QN_LS_EXP_RESET, "after a write with no step");

  // RING_TAIL is writable only with ENABLE clear
  tb.write_reg(QN_REG_RING_TAIL, 3);
  expect_reg(tb, QN_REG_RING_TAIL, "RING_TAIL", 3, "after writing 3");
  tb.write_reg(QN_REG_RING_HEAD, 3);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE);
  expect_reg(tb, QN_REG_CTRL, "CTRL", QN_CTRL_ENABLE, "after setting ENABLE");
  tb.write_reg(QN_REG_RING_TAIL, 7);
  expect_reg(tb, QN_REG_RING_TAIL, "RING_TAIL", 3, "after a write with ENABLE set");
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR | QN_CTRL_PEND_CLEAR);
  expect_reg(tb, QN_REG_CTRL, "CTRL", QN_CTRL_ENABLE, "after HALT_CLEAR and PEND_CLEAR");
  tb.write_reg(QN_REG_CTRL, 0);
  tb.write_reg(QN_REG_RING_TAIL, 0);
  tb.write_reg(QN_REG_RING_HEAD, 0);

  // a few NOPs for the counters
  tb.setup_ring(0x0077000000ull, 4);
  tb.enable();
  tb.push(std::vector<QnCmd>(6, qn_nop()));
  tb.wait_idle_or_fail(100000, "six NOPs");
  tb.run_model();
  uint32_t cycles_lo = tb.apb->read(QN_REG_PERF_CYC_LO);
  uint32_t cycles_hi = tb.apb->read(QN_REG_PERF_CYC_HI);
  tb.check(cycles_lo > 0 && cycles_hi == 0, "PERF_CYC after six NOPs: " + hex(cycles_hi) + "_" +
                                                hex(cycles_lo));
  tb.check(tb.apb->read(QN_REG_PERF_CYC_LO) == cycles_lo, "PERF_CYC moved while idle");
  tb.write_reg(QN_REG_PERF_CTRL, 1);
  expect_reg(tb, QN_REG_PERF_CTRL, "PERF_CTRL", 0, "after CLEAR");
  expect_reg(tb, QN_REG_PERF_CYC_LO, "PERF_CYC_LO", 0, "after CLEAR");
  expect_reg(tb, QN_REG_PERF_CYC_HI, "PERF_CYC_HI", 0, "after CLEAR");
  expect_reg(tb, QN_REG_PERF_MAC_LO, "PERF_MAC_LO", 0, "after CLEAR");

  // abort while idle: error cause, pending flag, W1C and the interrupt line
  tb.write_reg(QN_REG_IRQ_STATUS, 0x3F);
  tb.write_reg(QN_REG_IRQ_ENABLE, QN_IRQ_ERROR);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  tb.run_cycles(20);
  tb.model->run();
  expect_reg(tb, QN_REG_ERR_CAUSE, "ERR_CAUSE", QN_CAUSE_ABORT, "after ABORT");
  expect_reg(tb, QN_REG_ERR_INDEX, "ERR_INDEX", tb.ring->head(), "after ABORT");
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR, "ERROR not raised by ABORT");
  tb.check(tb.apb->read(QN_REG_STATUS) & QN_STAT_PENDING, "pending flag not set by ABORT");
  tb.check(tb.top->irq, "irq low with ERROR pending and enabled");
  tb.check_regs();
  uint32_t irq_status = tb.apb->read(QN_REG_IRQ_STATUS);
  tb.write_reg(QN_REG_IRQ_STATUS, 0);
  expect_reg(tb, QN_REG_IRQ_STATUS, "IRQ_STATUS", irq_status, "after writing 0");
  tb.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ERROR);
  expect_reg(tb, QN_REG_IRQ_STATUS, "IRQ_STATUS", irq_status & ~QN_IRQ_ERROR,
             "after clearing ERROR");
  tb.run_cycles(2);
  tb.check(!tb.top->irq, "irq high after its only cause was cleared");
  // The specification gives no latency for the W1 actions, so the flag only has to fall soon.
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  uint32_t status = tb.apb->read(QN_REG_STATUS);
  tb.run_cycles(16);
  uint32_t later = tb.apb->read(QN_REG_STATUS);
  if (status & QN_STAT_PENDING)
    tb.note("STATUS.PENDING still set on the read right after PEND_CLEAR");
  tb.check(!(later & QN_STAT_PENDING),
           "PEND_CLEAR left the flag set (STATUS " + hex(status) + ", 16 cycles later " +
               hex(later) + ")");

  // soft reset while idle
  tb.write_reg(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  uint64_t end = tb.cycles + 10000;
  while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET)
    tb.check(tb.cycles < end, "soft reset while idle never finished");
  tb.model->run();
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET cause not raised");
  expect_reg(tb, QN_REG_CTRL, "CTRL", 0, "after a soft reset");
  expect_reg(tb, QN_REG_CLIP, "CLIP", QN_CLIP_RESET, "after a soft reset");
  tb.check_regs();
}

// The comparison itself must catch a wrong byte and a stray write.
QN_TEST(checker_sanity) {
  const uint64_t source = 0x0061000000ull, target = 0x0062000000ull;
  std::vector<uint32_t> data(64);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(source, data.data(), data.size() * 4);
  tb.store_region(target, 256);
  tb.setup_ring(0x0063000000ull, 4);
  tb.enable();
  tb.push({qn_load(QN_FMT_BF16, 10, source, 8), qn_store(10, target, 8)});
  tb.wait_idle_or_fail(100000, "one load and one store");
  tb.run_model();
  tb.check_all();

  uint8_t byte;
  tb.mem->read(target + 77, &byte, 1);
  uint8_t flipped = byte ^ 0x10;
  tb.mem->write(target + 77, &flipped, 1);
  bool caught = false;
  try {
    tb.check_memory();
  } catch (const TestFailure&) {
    caught = true;
  }
  tb.check(caught, "a flipped byte went unnoticed");
  tb.mem->write(target + 77, &byte, 1);

  tb.regions.clear();
  tb.store_region(target, 128);
  caught = false;
  try {
    tb.check_memory();
  } catch (const TestFailure&) {
    caught = true;
  }
  tb.check(caught, "a write outside the store regions went unnoticed");
}

// Interrupt causes, their enables and the irq line

namespace {

constexpr uint64_t kIrqRing = 0x0078000000ull;
constexpr uint64_t kIrqRecords = 0x0079000000ull;
constexpr uint64_t kIrqData = 0x007A000000ull;
constexpr uint32_t kAllCauses = 0x3F;

const char* const kCauseNames[] = {"STEP_DONE", "STEP_SKIPPED", "ERROR",
                                   "FETCH_HALT", "IDLE",         "SOFT_RESET"};

// A one-entry commit table at word 4 over zero gradients (words 0 and 1), zero masters and a
// zero BF16 copy (word 2), so a clean step changes nothing.
void write_step_data(Harness& tb) {
  uint8_t bytes[128] = {};
  qn_table_entry(0, 6144, 2, 16, 0x3C23D70Au).bytes(bytes + 64);
  tb.write_mem(kIrqData, bytes, sizeof bytes);
}

std::vector<QnCmd> step_data_loads() {
  return {qn_load(QN_FMT_FP32, 0, kIrqData, 2), qn_load(QN_FMT_BF16, 2, kIrqData, 1),
          qn_load(QN_FMT_FP32, 6144, kIrqData, 2), qn_load(QN_FMT_RAW, 4, kIrqData + 64, 1)};
}

// With every cause pending, irq follows the enables one at a time.
void check_enables(Harness& tb, uint32_t pending, const std::string& when) {
  for (int bit = 0; bit < 6; bit++) {
    uint32_t cause = 1u << bit;
    tb.write_reg(QN_REG_IRQ_ENABLE, cause);
    tb.run_cycles(2);
    bool expected = pending & cause;
    tb.check(bool(tb.top->irq) == expected, std::string("irq ") + (expected ? "low" : "high") +
                                                " with only " + kCauseNames[bit] + " enabled " +
                                                when);
    tb.write_reg(QN_REG_IRQ_ENABLE, kAllCauses & ~cause);
    tb.run_cycles(2);
    expected = pending & ~cause;
    tb.check(bool(tb.top->irq) == expected, std::string("irq ") + (expected ? "low" : "high") +
                                                " with all but " + kCauseNames[bit] + " enabled " +
                                                when);
  }
  tb.write_reg(QN_REG_IRQ_ENABLE, 0);
  tb.run_cycles(2);
  tb.check(!tb.top->irq, "irq high with every enable clear " + when);
}

// Clears everything, runs the event and expects the cause among those raised.
void expect_cause(Harness& tb, uint32_t cause, const std::string& event,
                  const std::function<void()>& run) {
  tb.write_reg(QN_REG_IRQ_ENABLE, 0);
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  tb.run_cycles(2);
  tb.check(!tb.top->irq, "irq high before " + event);
  run();
  tb.check_regs();
  uint32_t pending = tb.apb->read(QN_REG_IRQ_STATUS);
  tb.check(pending & cause, event + " did not raise its cause, IRQ_STATUS " + hex(pending));
  tb.check(!tb.top->irq, "irq high with every enable clear after " + event);
  check_enables(tb, pending, "after " + event);

  // W1C of this cause alone
  tb.write_reg(QN_REG_IRQ_STATUS, cause);
  expect_reg(tb, QN_REG_IRQ_STATUS, "IRQ_STATUS", pending & ~cause, "after clearing " + event);
  tb.write_reg(QN_REG_IRQ_ENABLE, cause);
  tb.run_cycles(2);
  tb.check(!tb.top->irq, "irq high after the cause of " + event + " was cleared");
  tb.write_reg(QN_REG_IRQ_ENABLE, 0);
}

}  // namespace

QN_TEST(regs_irq) {
  tb.watchdog = 4000000;
  tb.setup_ring(kIrqRing, 4);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kIrqRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kIrqRecords >> 32));
  tb.store_region(kIrqRecords, 32);
  write_step_data(tb);
  tb.enable();
  auto settle = [&](const std::string& what) {
    tb.wait_idle_or_fail(400000, what);
    tb.run_model();
  };
  tb.push(step_data_loads());
  settle("the table load");

  expect_cause(tb, QN_IRQ_IDLE, "a NOP", [&] {
    tb.push({qn_nop()});
    settle("a NOP");
  });
  expect_cause(tb, QN_IRQ_ERROR, "a malformed command", [&] {
    tb.push({QnCmd().set(QN_F_OP, 0x05)});
    settle("a malformed command");
  });

  // the pending flag left by the malformed command skips the next step at once
  expect_cause(tb, QN_IRQ_STEP_SKIPPED, "a step behind the pending flag", [&] {
    tb.push({qn_step_begin(), qn_commit(4, 1)});
    settle("a step behind the pending flag");
  });
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  tb.run_cycles(4);
  expect_cause(tb, QN_IRQ_STEP_DONE, "a clean step", [&] {
    tb.push({qn_step_begin(), qn_commit(4, 1)});
    settle("a clean step");
  });
  tb.check(!(tb.apb->read(QN_REG_H_FLAGS) & QN_HF_SKIPPED), "the clean step was skipped");

  expect_cause(tb, QN_IRQ_FETCH_HALT, "a ring fetch error", [&] {
    uint32_t lost = tb.ring->head() & ~1u;
    uint64_t slot = tb.ring->slot_addr(lost);
    tb.mem->add_error(slot, 32, QnAxiMem::SLVERR, true, false);
    tb.model->add_error_range(slot, slot + 31, QnAxiMem::SLVERR, true, false);
    tb.push({qn_nop(), qn_nop()});
    settle("a ring fetch error");
  });
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR | QN_CTRL_PEND_CLEAR);
  tb.model->run();
  settle("HALT_CLEAR");

  expect_cause(tb, QN_IRQ_SOFT_RESET, "a soft reset", [&] {
    tb.write_reg(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
    uint64_t end = tb.cycles + 10000;
    while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET)
      tb.check(tb.cycles < end, "soft reset while idle never finished");
    tb.model->run();
  });
  tb.check_all();
}

// Held loss-scale writes, ENABLE against a soft reset, RING_TAIL while disabled

QN_TEST(regs_held) {
  tb.watchdog = 4000000;
  tb.setup_ring(kIrqRing, 4);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kIrqRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kIrqRecords >> 32));
  tb.write_reg(QN_REG_REC_LOG2, 2);
  tb.store_region(kIrqRecords, 128);
  write_step_data(tb);
  auto settle = [&](const std::string& what) {
    tb.wait_idle_or_fail(400000, what);
    tb.run_model();
    tb.check_regs();
  };

  // with ENABLE clear the doorbell moves nothing
  std::vector<QnCmd> loads = step_data_loads();
  loads.push_back(qn_nop());
  tb.push(loads);
  tb.run_cycles(2000);
  expect_reg(tb, QN_REG_RING_TAIL, "RING_TAIL", 0, "after a doorbell with ENABLE clear");
  tb.check(!(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY), "BUSY set with ENABLE clear");
  tb.enable();
  settle("the table load");

  // a later write replaces an earlier one, and every value is applied at STEP_BEGIN
  tb.write_reg(QN_REG_LS_EXP, 5);
  tb.write_reg(QN_REG_LS_EXP, 7);
  tb.write_reg(QN_REG_LS_MIN, 0xFE);
  tb.write_reg(QN_REG_LS_MAX, 9);
  tb.write_reg(QN_REG_LS_INTERVAL, 3);
  tb.write_reg(QN_REG_LS_INTERVAL, 2);
  expect_reg(tb, QN_REG_LS_EXP, "LS_EXP", QN_LS_EXP_RESET, "before STEP_BEGIN");
  expect_reg(tb, QN_REG_LS_MIN, "LS_MIN", 0xFE, "after a held write");
  expect_reg(tb, QN_REG_LS_INTERVAL, "LS_INTERVAL", 2, "after two held writes");
  for (int step = 0; step < 5; step++) {
    tb.push({qn_step_begin(), qn_commit(4, 1)});
    settle("step " + std::to_string(step));
  }
  // two clean steps per growth, capped at LS_MAX
  expect_reg(tb, QN_REG_LS_EXP, "LS_EXP", 9, "after five clean steps from 7 with interval 2");

  // the engine takes a written exponent below -126 as -126
  tb.write_reg(QN_REG_LS_MIN, 0x80);
  tb.write_reg(QN_REG_LS_EXP, 0x80);
  tb.push({qn_step_begin()});
  settle("STEP_BEGIN after writing -128");
  expect_reg(tb, QN_REG_LS_EXP, "LS_EXP", 0x82, "after writing -128");
  tb.push({qn_commit(4, 1)});
  settle("the COMMIT at e = -126");

  // ENABLE written as 1 together with SOFT_RESET ends up 0
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_SOFT_RESET);
  uint64_t end = tb.cycles + 10000;
  while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET)
    tb.check(tb.cycles < end, "soft reset never finished");
  tb.model->run();
  expect_reg(tb, QN_REG_CTRL, "CTRL", 0, "after SOFT_RESET written with ENABLE");
  tb.check_all();
}

// Performance counters

namespace {

// products with both operands inside the map, for a padded forward convolution
uint64_t conv_products(uint32_t cin, uint32_t cout, uint32_t h, uint32_t w, uint32_t k,
                       uint32_t pad) {
  auto taps = [&](uint32_t size) {
    uint64_t count = 0;
    for (int o = 0; o < int(size + 2 * pad - k + 1); o++)
      for (int t = 0; t < int(k); t++) {
        int i = o + t - int(pad);
        if (i >= 0 && i < int(size)) count++;
      }
    return count;
  };
  return taps(h) * taps(w) * cin * cout;
}

uint64_t counter(Harness& tb, uint32_t lo_offset) {
  uint32_t lo = tb.apb->read(lo_offset);
  return (uint64_t(tb.apb->read(lo_offset + 4)) << 32) | lo;
}

// Edges from an idle ABORT to ERROR in IRQ_STATUS, seen through irq one edge later.
int64_t abort_delay(Harness& tb) {
  tb.apb->write(QN_REG_IRQ_ENABLE, QN_IRQ_ERROR);
  tb.apb->write(QN_REG_IRQ_STATUS, kAllCauses);
  tb.run_cycles(4);
  tb.check(!tb.top->irq, "irq high before ABORT");
  tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  uint64_t written = tb.cycles;
  while (!tb.top->irq) {
    tb.check(tb.cycles < written + 1000, "ERROR never raised by ABORT");
    tb.tick();
  }
  return int64_t(tb.cycles) - 1 - int64_t(written);
}

}  // namespace

QN_TEST(regs_perf) {
  constexpr uint32_t kCin = 16, kCout = 16, kSize = 32, kK = 3;
  constexpr uint32_t kMapWords = kCin * kSize * 2, kKernelWords = kCin * kK * kK;
  tb.watchdog = 8000000;
  tb.setup_ring(kIrqRing, 4);
  std::vector<uint32_t> data((kMapWords + kKernelWords) * 8);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kIrqData, data.data(), data.size() * 4);
  tb.enable();
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kIrqData, kMapWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kMapWords, kIrqData + kMapWords * 32,
                        kKernelWords)});
  tb.wait_idle_or_fail(400000, "the loads");
  tb.run_model();
  QnCmd conv = qn_conv_fwd(0xF, 1, false, 0, kMapWords, 2048, kCin, kCout, kSize, kSize, kK);

  // counts over one convolution
  tb.write_reg(QN_REG_PERF_CTRL, 1);
  uint64_t start = tb.cycles;
  tb.push({conv});
  tb.wait_idle_or_fail(4000000, "the convolution");
  uint64_t elapsed = tb.cycles - start;
  uint64_t cyc = counter(tb, QN_REG_PERF_CYC_LO), busy = counter(tb, QN_REG_PERF_BUSY_LO);
  uint64_t mac = counter(tb, QN_REG_PERF_MAC_LO);
  uint64_t expected_mac = conv_products(kCin, kCout, kSize, kSize, kK, 1);
  char text[200];
  snprintf(text, sizeof text, "PERF_CYC %llu, PERF_BUSY %llu, PERF_MAC %llu (expected %llu), %llu cycles",
           (unsigned long long)cyc, (unsigned long long)busy, (unsigned long long)mac,
           (unsigned long long)expected_mac, (unsigned long long)elapsed);
  tb.note(text);
  tb.check(mac == expected_mac, "PERF_MAC differs from the active products");
  tb.check(busy > 0 && busy <= cyc && cyc <= elapsed, "PERF_BUSY and PERF_CYC out of order");
  tb.check(mac <= uint64_t(QN_ARRAY_DIM) * QN_ARRAY_DIM * busy, "PERF_MAC above N^2 per busy cycle");
  tb.run_cycles(100);
  tb.check(counter(tb, QN_REG_PERF_CYC_LO) == cyc && counter(tb, QN_REG_PERF_MAC_LO) == mac &&
               counter(tb, QN_REG_PERF_BUSY_LO) == busy,
           "a counter moved while idle");

  // CLEAR in the middle of the convolution, with every counter moving each cycle
  tb.model->push_command(Harness::to_model(conv));
  tb.ring->push({conv});
  tb.run_cycles(600);
  tb.check(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY, "not busy during the convolution");
  tb.apb->write(QN_REG_PERF_CTRL, 1);
  uint32_t first = tb.apb->read(QN_REG_PERF_CYC_LO);
  uint32_t second = tb.apb->read(QN_REG_PERF_CYC_LO);
  uint32_t busy_first = tb.apb->read(QN_REG_PERF_BUSY_LO);
  snprintf(text, sizeof text, "PERF_CYC_LO %u and %u on the two reads after CLEAR, PERF_BUSY_LO %u",
           first, second, busy_first);
  tb.note(text);
  // A read returns the value of its setup cycle. The first read starts right after the clear,
  // when every counter reads 0, and the third one four cycles later.
  tb.check(first == 0, "PERF_CYC after CLEAR counts the cycle of the clear");
  tb.check(second == first + 2, "PERF_CYC does not count every busy cycle");
  tb.check(busy_first == 4, "PERF_BUSY after CLEAR counts the cycle of the clear");
  tb.wait_idle_or_fail(4000000, "the second convolution");
  tb.check(tb.apb->read(QN_REG_PERF_CYC_HI) == 0, "PERF_CYC_HI not 0");
}

// An APB write and a hardware update of one register in the same cycle. The model has no
// notion of cycles, so this test drives APB directly and compares nothing with it.
QN_TEST(regs_collide) {
  tb.watchdog = 4000000;
  int64_t delay = abort_delay(tb);
  tb.check(delay >= 2, "ERROR set " + std::to_string(delay) + " edges after ABORT");
  tb.note("ERROR set " + std::to_string(delay) + " edges after an idle ABORT");

  // W1C of ERROR at the edges around the one that sets it
  for (int64_t offset = delay - 1; offset <= delay + 1; offset++) {
    if (offset < 2) continue;
    tb.apb->write(QN_REG_IRQ_STATUS, kAllCauses);
    tb.run_cycles(4);
    tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
    tb.run_cycles(offset - 2);
    tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_ERROR);
    tb.run_cycles(4);
    bool set = tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR;
    bool expected = offset <= delay;
    tb.check(set == expected, "W1C " + std::to_string(offset) + " edges after ABORT, ERROR set " +
                                  std::to_string(delay) + " edges after it: ERROR " +
                                  (set ? "set" : "clear"));
  }

  // PEND_CLEAR against the flag set by ABORT. The clear takes effect within three cycles, so an
  // ABORT three or more edges after it must leave the flag set, one long before it must not,
  // and in between the outcome may change only once.
  std::string outcomes;
  bool previous = false;
  for (int64_t offset = -40; offset <= 8; offset++) {
    if (offset > -2 && offset < 2) continue;
    tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
    tb.run_cycles(8);
    tb.check(!(tb.apb->read(QN_REG_STATUS) & QN_STAT_PENDING), "PEND_CLEAR did not clear the flag");
    if (offset < 0) {
      tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
      tb.run_cycles(-offset - 2);
      tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
    } else {
      tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
      tb.run_cycles(offset - 2);
      tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
    }
    tb.run_cycles(40);
    bool pending = tb.apb->read(QN_REG_STATUS) & QN_STAT_PENDING;
    outcomes += pending ? '1' : '0';
    tb.check(!(previous && !pending),
             "pending flag lost for an ABORT " + std::to_string(offset) +
                 " edges after PEND_CLEAR while an earlier ABORT kept it");
    if (offset >= 3) tb.check(pending, "ABORT " + std::to_string(offset) +
                                           " edges after PEND_CLEAR left no pending flag");
    if (offset == -40) tb.check(!pending, "PEND_CLEAR 40 edges after ABORT left the flag set");
    previous = pending;
  }
  tb.note("pending flag for ABORT at -40 to 8 edges from PEND_CLEAR: " + outcomes);

  // idle CLEAR
  tb.apb->write(QN_REG_PERF_CTRL, 1);
  tb.check(counter(tb, QN_REG_PERF_CYC_LO) == 0, "PERF_CYC not 0 after an idle CLEAR");
}

// Reads against hardware updates next to their capture edge. The read value is taken at the edge
// that ends the setup cycle, so an update at that edge or later is not seen. The model has no
// cycles, so these tests drive APB directly, like regs_collide.

namespace {

// Reads IRQ_STATUS.ERROR with the read starting `edges` edges after an idle ABORT.
bool error_seen(Harness& tb, int64_t edges) {
  tb.apb->write(QN_REG_IRQ_STATUS, kAllCauses);
  tb.run_cycles(4);
  tb.check(!(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR), "ERROR set before ABORT");
  tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
  tb.run_cycles(uint64_t(edges));
  return tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR;
}

// A 16-to-16 channel 3x3 convolution on 16x16 maps keeps the engine busy for a few thousand
// cycles, and PERF_CYC counts every one of them.
void start_convolution(Harness& tb) {
  constexpr uint32_t kChannels = 16, kSize = 16, kK = 3;
  constexpr uint32_t kMapWords = kChannels * kSize, kKernelWords = kChannels * kK * kK;
  tb.write_reg(QN_REG_CTRL, 0);
  tb.setup_ring(kIrqRing, 4);
  std::vector<uint32_t> data((kMapWords + kKernelWords) * 8);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kIrqData, data.data(), data.size() * 4);
  tb.enable();
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kIrqData, kMapWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kMapWords, kIrqData + kMapWords * 32,
                        kKernelWords)});
  tb.wait_idle_or_fail(400000, "the loads");
  tb.run_model();
  tb.push({qn_conv_fwd(0xF, 1, false, 0, kMapWords, 2048, kChannels, kChannels, kSize, kSize, kK)});
  tb.run_cycles(200);
  tb.check(tb.apb->read(QN_REG_STATUS) & QN_STAT_BUSY, "not busy during the convolution");
}

// PERF_CYC_LO read `edges` edges after a CLEAR while the engine is busy
uint32_t cycles_after_clear(Harness& tb, uint64_t edges) {
  tb.apb->write(QN_REG_PERF_CTRL, 1);
  tb.run_cycles(edges);
  return tb.apb->read(QN_REG_PERF_CYC_LO);
}

}  // namespace

// Updates in the setup cycle of a read and in the cycle before it
QN_TEST(regs_read_setup) {
  tb.watchdog = 4000000;
  int64_t delay = abort_delay(tb);
  tb.check(abort_delay(tb) == delay, "the ABORT to ERROR delay is not fixed");
  tb.check(delay >= 2, "ERROR set " + std::to_string(delay) + " edges after ABORT");
  tb.note("ERROR set " + std::to_string(delay) + " edges after an idle ABORT");

  // A read started k edges after the ABORT write captures at edge k + 1.
  bool in_setup = error_seen(tb, delay - 1);
  bool before_setup = error_seen(tb, delay);
  tb.check(!in_setup, "a read saw ERROR set at the edge that ends its setup cycle");
  tb.check(before_setup, "a read missed ERROR set at the edge that starts its setup cycle");

  // The counters read 0 in the cycle after the clear, which is the setup cycle of a read right
  // behind it, and then count every busy cycle.
  start_convolution(tb);
  for (uint64_t edges : {0u, 1u, 2u, 0u}) {
    uint32_t seen = cycles_after_clear(tb, edges);
    tb.check(seen == edges, "PERF_CYC_LO read " + std::to_string(edges) +
                                " edges after CLEAR: expected " + std::to_string(edges) +
                                ", seen " + std::to_string(seen));
  }
  tb.wait_idle_or_fail(4000000, "the convolution");
  tb.run_model();
}

// Updates in the access cycle of a read, and a write just before it
QN_TEST(regs_read_access) {
  tb.watchdog = 4000000;
  int64_t delay = abort_delay(tb);
  tb.check(abort_delay(tb) == delay, "the ABORT to ERROR delay is not fixed");
  tb.check(delay >= 2, "ERROR set " + std::to_string(delay) + " edges after ABORT");

  bool in_access = error_seen(tb, delay - 2);
  tb.check(!in_access, "a read saw ERROR set at the edge that ends its access cycle");
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_ERROR, "ERROR not set after the read");

  // transfers run back to back, two cycles each
  uint64_t start = tb.cycles;
  tb.apb->write(QN_REG_IRQ_ENABLE, 0x15);
  uint32_t enable = tb.apb->read(QN_REG_IRQ_ENABLE);
  tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_ERROR);
  uint32_t pending = tb.apb->read(QN_REG_IRQ_STATUS);
  tb.check(tb.cycles - start == 4 * QnApb::kTransferCycles,
           "four transfers took " + std::to_string(tb.cycles - start) + " cycles");
  tb.check(enable == 0x15, "a read missed the IRQ_ENABLE write right before it: " + hex(enable));
  tb.check(!(pending & QN_IRQ_ERROR), "a read missed the W1C of ERROR right before it");
  tb.apb->write(QN_REG_IRQ_ENABLE, 0);

  // A read started three edges after the clear returns 3 and the one right behind it 5, without
  // the increments of their own setup and access cycles.
  start_convolution(tb);
  uint32_t first = cycles_after_clear(tb, 3);
  uint32_t second = tb.apb->read(QN_REG_PERF_CYC_LO);
  tb.check(first == 3 && second == 5, "PERF_CYC_LO read 3 and 5 edges after CLEAR: " +
                                          std::to_string(first) + " and " +
                                          std::to_string(second));
  tb.wait_idle_or_fail(4000000, "the convolution");
  tb.run_model();
}
