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
