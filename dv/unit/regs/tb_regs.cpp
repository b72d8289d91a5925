// Register file unit test: reset values, access types and the same-cycle outcomes of the
// interface specification, with the command processor and the update unit played here
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "Vqn_regs.h"
#include "qn_regs.h"
#include "verilated.h"

namespace {

constexpr uint32_t kIrqAll = QN_IRQ_ALL;

struct Reset {
  uint32_t offset;
  const char* name;
  uint32_t value;
};

// LS_EXP reads the exponent the update unit reports, which we hold at its reset value
const Reset kResetValues[] = {
    {QN_REG_ID, "ID", QN_ID_VALUE},
    {QN_REG_CTRL, "CTRL", 0},
    {QN_REG_STATUS, "STATUS", 0},
    {QN_REG_RING_BASE_LO, "RING_BASE_LO", 0},
    {QN_REG_RING_BASE_HI, "RING_BASE_HI", 0},
    {QN_REG_RING_LOG2, "RING_LOG2", QN_RING_LOG2_RESET},
    {QN_REG_RING_HEAD, "RING_HEAD", 0},
    {QN_REG_RING_TAIL, "RING_TAIL", 0},
    {QN_REG_ERR_INDEX, "ERR_INDEX", 0},
    {QN_REG_ERR_CAUSE, "ERR_CAUSE", 0},
    {QN_REG_IRQ_STATUS, "IRQ_STATUS", 0},
    {QN_REG_IRQ_ENABLE, "IRQ_ENABLE", 0},
    {QN_REG_LS_EXP, "LS_EXP", QN_LS_EXP_RESET},
    {QN_REG_LS_MIN, "LS_MIN", QN_LS_MIN_RESET},
    {QN_REG_LS_MAX, "LS_MAX", QN_LS_MAX_RESET},
    {QN_REG_LS_INTERVAL, "LS_INTERVAL", QN_LS_INTERVAL_RESET},
    {QN_REG_LS_CLEAN, "LS_CLEAN", 0},
    {QN_REG_CLIP, "CLIP", QN_CLIP_RESET},
    {QN_REG_REC_BASE_LO, "REC_BASE_LO", 0},
    {QN_REG_REC_BASE_HI, "REC_BASE_HI", 0},
    {QN_REG_REC_LOG2, "REC_LOG2", QN_REC_LOG2_RESET},
    {QN_REG_STEP_COUNT, "STEP_COUNT", 0},
    {QN_REG_SKIP_STEP, "SKIP_STEP", 0},
    {QN_REG_H_STEP, "H_STEP", 0},
    {QN_REG_H_NORM, "H_NORM", 0},
    {QN_REG_H_NONFINITE, "H_NONFINITE", 0},
    {QN_REG_H_FLAGS, "H_FLAGS", 0},
    {QN_REG_PERF_CTRL, "PERF_CTRL", 0},
    {QN_REG_PERF_CYC_LO, "PERF_CYC_LO", 0},
    {QN_REG_PERF_CYC_HI, "PERF_CYC_HI", 0},
    {QN_REG_PERF_BUSY_LO, "PERF_BUSY_LO", 0},
    {QN_REG_PERF_BUSY_HI, "PERF_BUSY_HI", 0},
    {QN_REG_PERF_MAC_LO, "PERF_MAC_LO", 0},
    {QN_REG_PERF_MAC_HI, "PERF_MAC_HI", 0},
};

const uint32_t kUnmapped[] = {0x00C, 0x02C, 0x038, 0x03C, 0x06C, 0x09C, 0x100, 0xFFC,
                              0x005, 0x006, 0x007, 0x041, 0x086};

class Bench {
 public:
  Bench() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    top_->apb_pwrite = 0;
    top_->apb_paddr = 0;
    top_->apb_pwdata = 0;
    top_->cmd_regs_busy = 0;
    top_->cmd_regs_soft_reset_busy = 0;
    top_->dma_regs_fetch_busy = 0;
    top_->cmd_regs_halted = 0;
    top_->cmd_regs_tail = 0;
    top_->unit_rst_n = 1;
    top_->upd_regs_exp = QN_LS_EXP_RESET;
    top_->upd_regs_clean = 0;
    top_->upd_regs_step = 0;
    top_->upd_regs_pending = 0;
    top_->upd_regs_in_step = 0;
    top_->upd_regs_step_faulted = 0;
    top_->upd_regs_committing = 0;
    top_->dist_regs_busy = 0;
    top_->dist_regs_macs = 0;
    clear_pulses();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
    tick();
  }
  ~Bench() { delete top_; }

  int errors() const { return errors_; }

  void check(bool ok, const std::string& what) {
    if (ok) return;
    if (errors_ < 40) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void expect(uint32_t seen, uint32_t expected, const std::string& what) {
    char text[64];
    std::snprintf(text, sizeof(text), ": 0x%08x, expected 0x%08x", seen, expected);
    check(seen == expected, what + text);
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
    clear_pulses();
  }

  uint64_t cycle() const { return cycle_; }

  // One APB transfer. setup_cycle and access_cycle run with their phase driven, before the
  // clock edge that ends it, so hardware inputs can change in that cycle.
  uint32_t access(uint32_t addr, bool write, uint32_t data, bool* error,
                  const std::function<void()>& access_cycle = nullptr,
                  const std::function<void()>& setup_cycle = nullptr) {
    top_->apb_paddr = addr;
    top_->apb_pwrite = write;
    top_->apb_pwdata = write ? data : 0;
    top_->apb_psel = 1;
    top_->apb_penable = 0;
    if (setup_cycle) setup_cycle();
    top_->eval();
    check(!top_->apb_pslverr && top_->apb_prdata == 0, "PSLVERR or PRDATA set in the setup phase");
    tick();
    top_->apb_penable = 1;
    if (access_cycle) access_cycle();
    top_->eval();
    check(top_->apb_pready, "PREADY low in the access phase");
    uint32_t value = top_->apb_prdata;
    *error = top_->apb_pslverr;
    tick();
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    top_->apb_pwrite = 0;
    top_->eval();
    check(!top_->apb_pslverr && top_->apb_prdata == 0, "PSLVERR or PRDATA set after the transfer");
    return value;
  }

  uint32_t read(uint32_t addr, const std::function<void()>& setup_cycle = nullptr,
                const std::function<void()>& access_cycle = nullptr) {
    bool error;
    uint32_t value = access(addr, false, 0, &error, access_cycle, setup_cycle);
    check(!error, "PSLVERR on a read of a mapped register");
    return value;
  }

  void write(uint32_t addr, uint32_t data, const std::function<void()>& access_cycle = nullptr) {
    bool error;
    access(addr, true, data, &error, access_cycle);
    check(!error, "PSLVERR on a write of a mapped register");
  }

  Vqn_regs* top() { return top_; }

 private:
  // event inputs are one-cycle pulses
  void clear_pulses() {
    top_->cmd_regs_err_valid = 0;
    top_->cmd_regs_fetch_halt = 0;
    top_->cmd_regs_tail_load = 0;
    top_->cmd_regs_enable_clear = 0;
    top_->upd_regs_exp_taken = 0;
    top_->upd_regs_step_skipped = 0;
    top_->upd_regs_step_done = 0;
    top_->upd_regs_err_valid = 0;
    top_->eval();
  }

  Vqn_regs* top_ = new Vqn_regs;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

void reset_values(Bench& b) {
  for (const Reset& r : kResetValues) b.expect(b.read(r.offset), r.value, std::string(r.name) + " after reset");
}

void unmapped(Bench& b) {
  for (uint32_t addr : kUnmapped) {
    bool error = false;
    uint32_t value = b.access(addr, false, 0, &error);
    b.check(error, "no PSLVERR on a read of " + std::to_string(addr));
    b.expect(value, 0, "read of unmapped " + std::to_string(addr));
    b.access(addr, true, 0xFFFFFFFFu, &error);
    b.check(error, "no PSLVERR on a write of " + std::to_string(addr));
  }

  // the unaligned writes above must not have reached CTRL, LS_EXP or PERF_CTRL
  b.expect(b.read(QN_REG_CTRL), 0, "CTRL after unaligned writes");
  b.check(!b.top()->regs_upd_exp_held, "LS_EXP held after an unaligned write");
}

void access_types(Bench& b) {
  // read-only registers ignore writes without an error
  b.write(QN_REG_ID, 0);
  b.expect(b.read(QN_REG_ID), QN_ID_VALUE, "ID after a write");
  b.write(QN_REG_ERR_CAUSE, 0xFF);
  b.expect(b.read(QN_REG_ERR_CAUSE), 0, "ERR_CAUSE after a write");
  b.write(QN_REG_H_FLAGS, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_H_FLAGS), 0, "H_FLAGS after a write");

  // read-write fields
  b.write(QN_REG_RING_BASE_LO, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_RING_BASE_LO), QN_RING_BASE_LO_MASK, "RING_BASE_LO");
  b.write(QN_REG_RING_BASE_HI, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_RING_BASE_HI), QN_RING_BASE_HI_MASK, "RING_BASE_HI");
  b.write(QN_REG_REC_BASE_LO, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_REC_BASE_LO), QN_REC_BASE_LO_MASK, "REC_BASE_LO");
  b.write(QN_REG_REC_BASE_HI, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_REC_BASE_HI), QN_REC_BASE_HI_MASK, "REC_BASE_HI");
  b.write(QN_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  b.expect(b.read(QN_REG_IRQ_ENABLE), kIrqAll, "IRQ_ENABLE");
  b.write(QN_REG_IRQ_ENABLE, 0);
  b.write(QN_REG_RING_HEAD, 0x12345u);
  b.expect(b.read(QN_REG_RING_HEAD), 0x2345u, "RING_HEAD");
  b.write(QN_REG_LS_MIN, 0x1F6u);
  b.expect(b.read(QN_REG_LS_MIN), 0xF6u, "LS_MIN");
  b.write(QN_REG_LS_MAX, 30);
  b.expect(b.read(QN_REG_LS_MAX), 30, "LS_MAX");
  b.write(QN_REG_LS_INTERVAL, 0x10007u);
  b.expect(b.read(QN_REG_LS_INTERVAL), 7, "LS_INTERVAL");
  b.write(QN_REG_CLIP, 0x40490FDBu);
  b.expect(b.read(QN_REG_CLIP), 0x40490FDBu, "CLIP");

  // log2 sizes outside their range are ignored
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN - 1);
  b.expect(b.read(QN_REG_RING_LOG2), QN_RING_LOG2_RESET, "RING_LOG2 after a write below 4");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MAX + 1);
  b.expect(b.read(QN_REG_RING_LOG2), QN_RING_LOG2_RESET, "RING_LOG2 after a write above 16");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MAX);
  b.expect(b.read(QN_REG_RING_LOG2), QN_RING_LOG2_MAX, "RING_LOG2 after a write of 16");
  b.write(QN_REG_REC_LOG2, QN_REC_LOG2_MAX + 1);
  b.expect(b.read(QN_REG_REC_LOG2), 0, "REC_LOG2 after a write above 12");
  b.write(QN_REG_REC_LOG2, QN_REC_LOG2_MAX);
  b.expect(b.read(QN_REG_REC_LOG2), QN_REC_LOG2_MAX, "REC_LOG2 after a write of 12");

  // CTRL keeps ENABLE, and the other bits are one-cycle pulses that read as 0
  Vqn_regs* t = b.top();
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT | QN_CTRL_HALT_CLEAR | QN_CTRL_PEND_CLEAR);
  b.check(t->regs_cmd_abort && t->regs_cmd_halt_clear && t->regs_upd_pend_clear,
          "CTRL pulses missing after the write");
  b.check(t->regs_cmd_enable, "CTRL.ENABLE not set");
  b.expect(b.read(QN_REG_CTRL), QN_CTRL_ENABLE, "CTRL read");
  b.check(!t->regs_cmd_abort && !t->regs_cmd_halt_clear && !t->regs_upd_pend_clear,
          "CTRL pulses longer than one cycle");
  b.write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  b.check(t->regs_cmd_soft_reset, "CTRL.SOFT_RESET pulse missing after the write");
  b.expect(b.read(QN_REG_CTRL), 0, "CTRL read after SOFT_RESET");
  b.check(!t->regs_cmd_soft_reset, "CTRL.SOFT_RESET pulse longer than one cycle");
  b.write(QN_REG_CTRL, 0);
  b.expect(b.read(QN_REG_PERF_CTRL), 0, "PERF_CTRL read");
}

void interrupts(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
  b.write(QN_REG_IRQ_ENABLE, QN_IRQ_STEP_DONE);

  // every cause sets its own bit
  struct Cause {
    uint32_t bit;
    std::function<void()> raise;
  } causes[] = {
      {QN_IRQ_STEP_DONE, [t] { t->upd_regs_step_done = 1; }},
      {QN_IRQ_STEP_SKIPPED, [t] { t->upd_regs_step_skipped = 1; }},
      {QN_IRQ_ERROR, [t] { t->cmd_regs_err_valid = 1; }},
      {QN_IRQ_ERROR, [t] { t->upd_regs_err_valid = 1; }},
      {QN_IRQ_FETCH_HALT, [t] { t->cmd_regs_fetch_halt = 1; }},
  };
  for (const Cause& c : causes) {
    c.raise();
    t->eval();
    b.tick();
    b.expect(b.read(QN_REG_IRQ_STATUS), c.bit, "IRQ_STATUS after one cause");
    b.write(QN_REG_IRQ_STATUS, c.bit);
    b.expect(b.read(QN_REG_IRQ_STATUS), 0, "IRQ_STATUS after clearing it");
  }

  // IDLE when BUSY falls
  t->cmd_regs_busy = 1;
  b.tick();
  b.tick();
  t->cmd_regs_busy = 0;
  b.tick();
  b.tick();
  b.expect(b.read(QN_REG_IRQ_STATUS), QN_IRQ_IDLE, "IRQ_STATUS after BUSY fell");
  b.write(QN_REG_IRQ_STATUS, QN_IRQ_IDLE);

  // irq rises one cycle after an enabled cause is set
  t->upd_regs_step_done = 1;
  t->eval();
  b.tick();
  b.check(!t->irq, "irq in the cycle its cause is set");
  b.tick();
  b.check(t->irq, "irq not high one cycle after its cause");

  // a cause set by hardware in the cycle of a write-one-to-clear stays set
  b.write(QN_REG_IRQ_STATUS, kIrqAll, [t] { t->cmd_regs_fetch_halt = 1; });
  b.expect(b.read(QN_REG_IRQ_STATUS), QN_IRQ_FETCH_HALT, "IRQ_STATUS after a clear that met a cause");
  b.tick();
  b.check(!t->irq, "irq high with only a disabled cause");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
  b.write(QN_REG_IRQ_ENABLE, 0);
}

void counters(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  t->cmd_regs_busy = 1;
  t->dist_regs_busy = 1;
  t->dist_regs_macs = 256;
  for (int i = 0; i < 10; i++) b.tick();
  t->cmd_regs_busy = 0;
  t->dist_regs_busy = 0;
  t->dist_regs_macs = 0;
  b.tick();
  b.expect(b.read(QN_REG_PERF_CYC_LO), 10, "PERF_CYC_LO");
  b.expect(b.read(QN_REG_PERF_CYC_HI), 0, "PERF_CYC_HI");
  b.expect(b.read(QN_REG_PERF_BUSY_LO), 10, "PERF_BUSY_LO");
  b.expect(b.read(QN_REG_PERF_MAC_LO), 2560, "PERF_MAC_LO");

  // the clear drops the increment of its own cycle
  b.write(QN_REG_PERF_CTRL, QN_PERF_CLEAR, [t] {
    t->cmd_regs_busy = 1;
    t->dist_regs_busy = 1;
    t->dist_regs_macs = 5;
  });
  t->cmd_regs_busy = 0;
  t->dist_regs_busy = 0;
  t->dist_regs_macs = 0;
  b.expect(b.read(QN_REG_PERF_CYC_LO), 0, "PERF_CYC_LO after a clear in a busy cycle");
  b.expect(b.read(QN_REG_PERF_BUSY_LO), 0, "PERF_BUSY_LO after a clear in a busy cycle");
  b.expect(b.read(QN_REG_PERF_MAC_LO), 0, "PERF_MAC_LO after a clear in a busy cycle");
}

// A read returns the register as it was in its setup cycle. An update that takes effect at the
// edge ending the setup cycle, or later, shows only in the next read.
void read_timing(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // cause set in the cycle before the setup cycle
  t->upd_regs_step_skipped = 1;
  t->eval();
  b.tick();
  b.expect(b.read(QN_REG_IRQ_STATUS), QN_IRQ_STEP_SKIPPED, "IRQ_STATUS set before the setup cycle");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // cause set in the setup cycle
  b.expect(b.read(QN_REG_IRQ_STATUS, [t] { t->upd_regs_step_skipped = 1; }), 0,
           "IRQ_STATUS set in the setup cycle");
  b.expect(b.read(QN_REG_IRQ_STATUS), QN_IRQ_STEP_SKIPPED, "IRQ_STATUS on the read after");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // cause set in the access cycle
  b.expect(b.read(QN_REG_IRQ_STATUS, nullptr, [t] { t->cmd_regs_fetch_halt = 1; }), 0,
           "IRQ_STATUS set in the access cycle");
  b.expect(b.read(QN_REG_IRQ_STATUS), QN_IRQ_FETCH_HALT, "IRQ_STATUS on the read after");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // health record latched before, in and after the setup cycle
  auto step_done = [t](uint32_t step) {
    return [t, step] {
      t->upd_regs_h_step = step;
      t->upd_regs_step_done = 1;
    };
  };
  step_done(40)();
  t->eval();
  b.tick();
  b.expect(b.read(QN_REG_H_STEP), 40, "H_STEP latched before the setup cycle");
  b.expect(b.read(QN_REG_H_STEP, step_done(41)), 40, "H_STEP latched in the setup cycle");
  b.expect(b.read(QN_REG_H_STEP), 41, "H_STEP on the read after");
  b.expect(b.read(QN_REG_H_STEP, nullptr, step_done(42)), 41, "H_STEP latched in the access cycle");
  b.expect(b.read(QN_REG_H_STEP), 42, "H_STEP on the read after");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // back-to-back write then read
  b.write(QN_REG_LS_INTERVAL, 77);
  b.expect(b.read(QN_REG_LS_INTERVAL), 77, "LS_INTERVAL read right after its write");
  b.write(QN_REG_LS_INTERVAL, QN_LS_INTERVAL_RESET);

  // unmapped read has PSLVERR only in its access phase
  bool error = false;
  b.access(0x0FC, false, 0, &error, nullptr, [t] { t->upd_regs_step_done = 1; });
  b.check(error, "no PSLVERR on a read of 0x0FC");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
}

// LO then HI with the carry into the upper half at the edge that ends the LO setup cycle
void counter_pair(Bench& b) {
  Vqn_regs* t = b.top();
  const uint64_t step = 500;
  const uint64_t target = (uint64_t(1) << 32) - step;
  b.write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  uint64_t start = b.cycle();
  t->dist_regs_macs = step;
  while (step * (b.cycle() - start) < target) b.tick();

  uint64_t setup = 0;
  uint32_t low = b.read(QN_REG_PERF_MAC_LO, [&] { setup = b.cycle(); });
  uint32_t high = b.read(QN_REG_PERF_MAC_HI);
  uint64_t expected = step * (setup - start);
  b.check(expected >> 32 == 0 && (expected + step) >> 32 == 1,
          "PERF_MAC did not carry at the LO sampling edge");
  b.expect(low, uint32_t(expected), "PERF_MAC_LO sampled in its setup cycle");
  b.expect(high, uint32_t(expected >> 32), "PERF_MAC_HI after the LO read");

  low = b.read(QN_REG_PERF_MAC_LO, [&] { setup = b.cycle(); });
  high = b.read(QN_REG_PERF_MAC_HI);
  expected = step * (setup - start);
  b.expect(low, uint32_t(expected), "PERF_MAC_LO after the carry");
  b.expect(high, uint32_t(expected >> 32), "PERF_MAC_HI after the carry");
  t->dist_regs_macs = 0;
}

void loss_scale(Bench& b) {
  Vqn_regs* t = b.top();

  // a write is held until a STEP_BEGIN takes it
  b.write(QN_REG_LS_EXP, 5);
  b.check(t->regs_upd_exp_held && t->regs_upd_exp_value == 5, "LS_EXP write not held");
  b.expect(b.read(QN_REG_LS_EXP), QN_LS_EXP_RESET, "LS_EXP read before the STEP_BEGIN");
  t->upd_regs_exp_taken = 1;
  b.tick();
  b.check(!t->regs_upd_exp_held, "LS_EXP still held after the take");

  // The update unit samples in one cycle and reports the take in the next. A write in the
  // sampling cycle belongs to the following STEP_BEGIN.
  b.write(QN_REG_LS_EXP, 6);
  uint32_t sampled = 0;
  b.write(QN_REG_LS_EXP, 9, [&] { sampled = t->regs_upd_exp_value; });
  b.expect(sampled, 6, "value sampled in the cycle of a new write");
  t->upd_regs_exp_taken = 1;
  b.tick();
  b.check(t->regs_upd_exp_held && t->regs_upd_exp_value == 9,
          "LS_EXP written in the sampling cycle was dropped");

  // a write in the cycle of the take report stays held too
  b.write(QN_REG_LS_EXP, 11, [t] { t->upd_regs_exp_taken = 1; });
  b.check(t->regs_upd_exp_held && t->regs_upd_exp_value == 11,
          "LS_EXP written in the take cycle was dropped");
  b.tick();
  t->upd_regs_exp_taken = 1;
  b.tick();
  b.check(!t->regs_upd_exp_held, "LS_EXP still held after the last take");
}

void ring_tail(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_RING_TAIL, 5);
  b.check(t->regs_cmd_tail_wr && t->regs_cmd_tail_wdata == 5, "RING_TAIL write with ENABLE clear");
  b.tick();

  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_RING_TAIL, 6);
  b.check(!t->regs_cmd_tail_wr, "RING_TAIL written while ENABLE is set");
  b.write(QN_REG_CTRL, 0);

  t->cmd_regs_soft_reset_busy = 1;
  b.expect(b.read(QN_REG_STATUS) & QN_STAT_SOFT_RESET, QN_STAT_SOFT_RESET, "STATUS.SOFT_RESET");
  b.write(QN_REG_RING_TAIL, 7);
  b.check(!t->regs_cmd_tail_wr, "RING_TAIL written during a soft reset");
  t->cmd_regs_soft_reset_busy = 0;
  b.tick();

  // The command processor takes the tail one cycle after the write, so a read right behind the
  // write sees the masked value before cmd_regs_tail moves.
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN);
  b.write(QN_REG_RING_TAIL, 0x15);
  b.expect(b.read(QN_REG_RING_TAIL), 5, "RING_TAIL read right after its write");
  t->cmd_regs_tail = 5;
  b.expect(b.read(QN_REG_RING_TAIL), 5, "RING_TAIL read from the command processor");
  t->cmd_regs_tail = 0;
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MAX);

  // STATUS.SOFT_RESET is set for a read right behind the CTRL write
  b.write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  b.expect(b.read(QN_REG_STATUS) & QN_STAT_SOFT_RESET, QN_STAT_SOFT_RESET,
           "STATUS.SOFT_RESET read right after the request");

  // a soft reset clears ENABLE against a write of 1 in the same cycle
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE, [t] { t->cmd_regs_enable_clear = 1; });
  b.expect(b.read(QN_REG_CTRL), 0, "CTRL.ENABLE after a write that met a soft reset");
}

// A write of ENABLE or SOFT_RESET is ignored from the SOFT_RESET request until the kept tail has
// been written back after the unit reset. The command processor is modelled by its flush, drain,
// tail load and the unit reset that follows.
void soft_reset_ctrl(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  b.check(t->regs_cmd_soft_reset, "SOFT_RESET request");

  // flush, then drain
  t->cmd_regs_soft_reset_busy = 1;
  t->cmd_regs_enable_clear = 1;
  b.tick();
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE after the flush");
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE written during the drain");
  b.write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  b.check(!t->regs_cmd_soft_reset, "second SOFT_RESET passed on during the drain");

  // tail load, done, unit reset
  t->cmd_regs_tail_load = 1;
  t->cmd_regs_tail_value = 9;
  b.tick();
  b.tick();
  t->cmd_regs_soft_reset_busy = 0;
  t->unit_rst_n = 0;
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE written during the unit reset");
  b.expect(b.read(QN_REG_STATUS) & QN_STAT_SOFT_RESET, QN_STAT_SOFT_RESET,
           "STATUS.SOFT_RESET during the unit reset");

  // release, with a write whose access phase meets the tail write-back
  t->unit_rst_n = 1;
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_SOFT_RESET);
  b.check(!t->regs_cmd_enable && !t->regs_cmd_soft_reset,
          "CTRL written in the cycle of the tail write-back");
  b.check(t->regs_cmd_tail_wr && t->regs_cmd_tail_wdata == 9, "kept tail written back");
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.check(t->regs_cmd_enable, "CTRL.ENABLE after the soft reset");
  b.write(QN_REG_CTRL, 0);
}

// CTRL = ENABLE | SOFT_RESET writes ENABLE as 0 at the edge of the write, so no ring fetch is
// issued and a CTRL read right behind it returns ENABLE 0, although the command processor clears
// ENABLE only in its flush cycle, the access cycle of that read.
void soft_reset_enable(Bench& b) {
  Vqn_regs* t = b.top();
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_SOFT_RESET);
  b.check(t->regs_cmd_soft_reset, "SOFT_RESET request");
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE set at the edge of ENABLE | SOFT_RESET");
  uint32_t ctrl = b.read(
      QN_REG_CTRL, [&] { b.check(!t->regs_cmd_enable, "CTRL.ENABLE set before the flush"); },
      [t] {
        t->cmd_regs_soft_reset_busy = 1;
        t->cmd_regs_enable_clear = 1;
      });
  b.expect(ctrl, 0, "CTRL read right after ENABLE | SOFT_RESET");
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE after the flush");

  // drain, tail load, unit reset and release
  t->cmd_regs_tail_load = 1;
  t->cmd_regs_tail_value = 3;
  b.tick();
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE during the drain");
  b.tick();
  t->cmd_regs_soft_reset_busy = 0;
  t->unit_rst_n = 0;
  b.tick();
  t->unit_rst_n = 1;
  b.tick();
  b.tick();
  b.check(t->regs_cmd_tail_wr && t->regs_cmd_tail_wdata == 3, "kept tail written back");
  b.check(!t->regs_cmd_enable, "CTRL.ENABLE after the soft reset");
  b.tick();
}

void errors(Bench& b) {
  Vqn_regs* t = b.top();
  t->cmd_regs_err_valid = 1;
  t->cmd_regs_err_index = 21;
  t->cmd_regs_err_cause = QN_CAUSE_OPCODE;
  t->upd_regs_err_valid = 1;
  t->upd_regs_err_index = 20;
  t->upd_regs_err_cause = QN_CAUSE_REC_WRITE;
  t->eval();
  b.tick();
  b.expect(b.read(QN_REG_ERR_INDEX), 20, "ERR_INDEX after two errors in one cycle");
  b.expect(b.read(QN_REG_ERR_CAUSE), QN_CAUSE_REC_WRITE, "ERR_CAUSE after two errors in one cycle");
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
}

// STATUS.BUSY follows RING_HEAD, RING_LOG2, ENABLE and HALTED from the edge that ends their write,
// and PERF_CYC and IDLE follow STATUS.BUSY. The command processor reports no work of its own here,
// so every BUSY seen comes from the ring pointers.
void status_busy(Bench& b) {
  Vqn_regs* t = b.top();
  const uint32_t tail = 9;
  const uint32_t both = QN_STAT_BUSY | QN_STAT_HALTED;
  auto status = [&] { return b.read(QN_REG_STATUS) & both; };
  auto idle_raised = [&] {
    bool raised = (b.read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE) != 0;
    b.write(QN_REG_IRQ_STATUS, kIrqAll);
    return raised;
  };

  // A STATUS read with its setup cycle `delay` cycles after the access cycle of the last write.
  // after_edge runs once the first edge after the write has passed.
  auto status_at = [&](int delay, const std::function<void()>& after_edge) {
    if (delay == 1) return b.read(QN_REG_STATUS, nullptr, after_edge) & both;
    b.tick();
    if (after_edge) after_edge();
    for (int i = 2; i < delay; i++) b.tick();
    return status();
  };

  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN);
  b.write(QN_REG_RING_HEAD, tail);
  t->cmd_regs_tail = tail;
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
  b.expect(status(), 0, "STATUS with the ring empty");

  // doorbell, then back to empty
  for (int delay = 1; delay <= 4; delay++) {
    std::string when = " read " + std::to_string(delay) + " cycle(s) after ";
    b.write(QN_REG_RING_HEAD, tail + 1);
    b.expect(status_at(delay, nullptr), QN_STAT_BUSY, "STATUS" + when + "the doorbell");
    b.write(QN_REG_RING_HEAD, tail);
    b.expect(status(), 0, "STATUS right after a RING_HEAD write that empties the ring");
    b.check(idle_raised(), "no IDLE after the ring emptied");
  }

  // ENABLE with a command in the ring
  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_HEAD, tail + 1);
  b.expect(status(), 0, "STATUS with ENABLE clear");
  for (int delay = 1; delay <= 4; delay++) {
    std::string when = " read " + std::to_string(delay) + " cycle(s) after ";
    b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
    b.expect(status_at(delay, nullptr), QN_STAT_BUSY, "STATUS" + when + "setting ENABLE");
    b.write(QN_REG_CTRL, 0);
    b.expect(status(), 0, "STATUS right after clearing ENABLE");
    b.check(idle_raised(), "no IDLE after ENABLE was cleared");
  }

  // HALT_CLEAR, which the fetch unit takes at the edge after the CTRL pulse
  for (int delay = 1; delay <= 4; delay++) {
    std::string when = " read " + std::to_string(delay) + " cycle(s) after ";
    t->cmd_regs_halted = 1;
    b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
    b.expect(status(), QN_STAT_HALTED, "STATUS while halted");
    b.write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
    b.check(t->regs_cmd_halt_clear, "no HALT_CLEAR pulse");
    b.expect(status_at(delay, [t] { t->cmd_regs_halted = 0; }), QN_STAT_BUSY,
             "STATUS" + when + "HALT_CLEAR");
    b.write(QN_REG_CTRL, 0);
  }
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // ring size changes compare the pointers modulo the new size
  t->cmd_regs_tail = 0x14;
  b.write(QN_REG_RING_HEAD, 0x04);
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.expect(status(), 0, "STATUS with head 0x04 and tail 0x14 in a ring of 16");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN + 1);
  b.expect(status(), QN_STAT_BUSY, "STATUS right after growing the ring to 32");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN);
  b.expect(status(), 0, "STATUS right after shrinking the ring to 16");
  b.check(idle_raised(), "no IDLE after the ring shrank to empty");

  // a RING_TAIL write with ENABLE clear, played through the command processor's tail
  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_TAIL, 0x06);
  b.check(t->regs_cmd_tail_wr, "RING_TAIL write not passed on");
  b.expect(status(), 0, "STATUS right after a RING_TAIL write with ENABLE clear");
  t->cmd_regs_tail = 0x06;
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.expect(status(), QN_STAT_BUSY, "STATUS right after ENABLE with tail 0x06 and head 0x04");
  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_TAIL, 0x04);
  b.tick();
  t->cmd_regs_tail = 0x04;
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.expect(status(), 0, "STATUS right after ENABLE with tail and head 0x04");

  // PERF_CYC counts the cycles STATUS.BUSY reads 1, from the cycle after the doorbell
  b.write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  b.write(QN_REG_RING_HEAD, 0x05);
  uint64_t doorbell = b.cycle();
  uint64_t setup = 0;
  for (int i = 0; i < 3; i++) b.tick();
  uint32_t cycles = b.read(QN_REG_PERF_CYC_LO, [&] { setup = b.cycle(); });
  b.expect(cycles, uint32_t(setup - doorbell), "PERF_CYC_LO after a doorbell");
  b.write(QN_REG_RING_HEAD, 0x04);
  uint64_t empty = b.cycle();
  b.tick();
  cycles = b.read(QN_REG_PERF_CYC_LO);
  b.expect(cycles, uint32_t(empty - doorbell), "PERF_CYC_LO once the ring is empty again");
  b.check(idle_raised(), "no IDLE after the doorbell was taken back");

  // a soft reset clears ENABLE, and BUSY falls with it
  b.write(QN_REG_RING_HEAD, 0x05);
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_SOFT_RESET);
  t->cmd_regs_soft_reset_busy = 1;
  t->cmd_regs_enable_clear = 1;
  b.tick();
  b.expect(status(), 0, "STATUS once the soft reset has cleared ENABLE");
  t->cmd_regs_soft_reset_busy = 0;
  b.check(idle_raised(), "no IDLE after the soft reset cleared ENABLE");

  // nothing stays busy once the ring is empty and the command processor is idle
  b.write(QN_REG_RING_HEAD, 0x04);
  for (int i = 0; i < 8; i++) b.tick();
  b.expect(status(), 0, "STATUS with the ring empty at the end");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MAX);
  t->cmd_regs_tail = 0;
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
}

// The DMA's ring read flag holds STATUS.BUSY on its own, PERF_CYC counts its cycles and IDLE is
// raised once when it falls. Every input below changes at a clock edge, as a flop output does.
//  - alone: ENABLE clear and the command processor idle, the flag up for a few cycles.
//  - enable_off: a CTRL write clears ENABLE at the edge at which a ring read goes onto ARVALID,
//    with head 6 and tail 4, so the ring term hands BUSY to the flag at that edge.
//  - last_beat: with ENABLE set, the edge that hands the last beat to the command processor moves
//    the tail to the head, drops the flag and raises the command processor's busy flag.
void fetch_busy(Bench& b) {
  Vqn_regs* t = b.top();
  auto busy = [&](const std::function<void()>& setup_cycle = nullptr) {
    return (b.read(QN_REG_STATUS, setup_cycle) & QN_STAT_BUSY) != 0;
  };
  auto idle = [&] { return (b.read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE) != 0; };
  // IDLE raised by the fall, and not again after it is cleared
  auto idle_once = [&](const std::string& when) {
    b.check(idle(), "no IDLE after " + when);
    b.write(QN_REG_IRQ_STATUS, kIrqAll);
    for (int i = 0; i < 4; i++) b.tick();
    b.check(!idle(), "IDLE raised again after " + when);
  };
  auto perf_clear = [&] {
    b.write(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
    return b.cycle();
  };
  auto perf_cycles = [&] { return b.read(QN_REG_PERF_CYC_LO); };

  // The last source of BUSY drops in the setup cycle of a STATUS read, which must see BUSY clear.
  // PERF_CYC counts from start up to that cycle.
  auto busy_falls = [&](const std::function<void()>& drop, uint64_t start, const std::string& when,
                        const std::string& perf_what) {
    uint64_t fall = 0;
    b.check(!busy([&] {
              drop();
              fall = b.cycle();
            }),
            "STATUS.BUSY set in the cycle " + when);
    b.expect(perf_cycles(), uint32_t(fall - start), perf_what);
    idle_once(when);
  };
  auto fetch_busy_drops = [t] { t->dma_regs_fetch_busy = 0; };

  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MIN);
  b.write(QN_REG_RING_HEAD, 4);
  t->cmd_regs_tail = 4;
  b.write(QN_REG_IRQ_STATUS, kIrqAll);

  // alone
  perf_clear();
  b.check(!busy(), "STATUS.BUSY set before the DMA flag (alone)");
  uint64_t rise = b.cycle();
  t->dma_regs_fetch_busy = 1;
  t->eval();
  b.check(busy(), "STATUS.BUSY clear with the DMA flag set (alone)");
  for (int i = 0; i < 5; i++) b.tick();
  b.check(busy(), "STATUS.BUSY clear with the DMA flag held (alone)");
  b.check(!idle(), "IDLE raised while the DMA flag holds BUSY (alone)");
  busy_falls(fetch_busy_drops, rise, "the DMA flag fell (alone)",
             "PERF_CYC_LO over the DMA flag (alone)");

  // enable_off
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_RING_HEAD, 6);
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
  uint64_t start = perf_clear();
  b.check(busy(), "STATUS.BUSY clear with two unfetched commands (enable_off)");
  b.write(QN_REG_CTRL, 0);
  t->dma_regs_fetch_busy = 1;
  t->eval();
  b.check(busy(), "STATUS.BUSY clear in the first cycle with ENABLE 0 (enable_off)");
  for (int i = 0; i < 6; i++) b.tick();
  b.check(!idle(), "IDLE raised while BUSY passed from the ring to the DMA flag (enable_off)");
  busy_falls(fetch_busy_drops, start, "the DMA flag fell (enable_off)",
             "PERF_CYC_LO across ENABLE falling (enable_off)");

  // last_beat
  b.write(QN_REG_CTRL, QN_CTRL_ENABLE);
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
  start = perf_clear();
  t->dma_regs_fetch_busy = 1;
  t->eval();
  for (int i = 0; i < 3; i++) b.tick();
  t->cmd_regs_tail = 6;
  t->dma_regs_fetch_busy = 0;
  t->cmd_regs_busy = 1;
  t->eval();
  b.check(busy(), "STATUS.BUSY clear once the last beat was queued (last_beat)");
  for (int i = 0; i < 3; i++) b.tick();
  b.check(!idle(), "IDLE raised while BUSY passed from the DMA flag to the queue (last_beat)");
  busy_falls([t] { t->cmd_regs_busy = 0; }, start, "the queue emptied (last_beat)",
             "PERF_CYC_LO across the last beat (last_beat)");

  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_HEAD, 4);
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_MAX);
  t->cmd_regs_tail = 0;
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
}

// Tail 47 in a ring of 64 reads 47 mod 16 = 15 once RING_LOG2 is 4
constexpr uint32_t kShrinkTail = 47, kShrinkReduced = 15;

// the command processor's own tail, reduced one edge after the RING_LOG2 write
std::function<void()> processor_reduces(Vqn_regs* t) {
  return [t] { t->cmd_regs_tail = kShrinkReduced; };
}

void ring_of_64(Bench& b) {
  b.write(QN_REG_CTRL, 0);
  b.write(QN_REG_RING_LOG2, 6);
  b.top()->cmd_regs_tail = kShrinkTail;
}

// flush and tail load of a soft reset that keeps tail 47
void keep_tail(Bench& b) {
  Vqn_regs* t = b.top();
  t->cmd_regs_tail = kShrinkTail;
  b.write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  t->cmd_regs_soft_reset_busy = 1;
  t->cmd_regs_enable_clear = 1;
  b.tick();
  t->cmd_regs_tail_load = 1;
  t->cmd_regs_tail_value = kShrinkTail;
  b.tick();
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkTail, "kept RING_TAIL in the ring of 64");
}

// drain done, unit reset with the processor's tail at 0
void enter_unit_reset(Vqn_regs* t) {
  t->cmd_regs_soft_reset_busy = 0;
  t->unit_rst_n = 0;
  t->cmd_regs_tail = 0;
}

// release, write-back of the reduced tail, then back to the reset ring size
void write_back_reduced(Bench& b) {
  Vqn_regs* t = b.top();
  t->unit_rst_n = 1;
  b.tick();
  b.tick();
  b.check(t->regs_cmd_tail_wr, "kept tail not written back");
  b.expect(t->regs_cmd_tail_wdata, kShrinkReduced, "kept tail written back");
  b.expect(b.read(QN_REG_RING_TAIL, nullptr, processor_reduces(t)), kShrinkReduced,
           "RING_TAIL read in the cycle of the write-back");
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "RING_TAIL after the write-back");
  b.write(QN_REG_RING_LOG2, QN_RING_LOG2_RESET);
  t->cmd_regs_tail = 0;
  b.write(QN_REG_IRQ_STATUS, kIrqAll);
}

// RING_TAIL reads modulo the ring size from the edge that ends a RING_LOG2 write. The command
// processor's tail and the tail kept over a soft reset are reduced one edge later.
void ring_shrink(Bench& b) {
  Vqn_regs* t = b.top();
  ring_of_64(b);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkTail, "RING_TAIL with tail 47 in a ring of 64");
  b.write(QN_REG_RING_LOG2, 4);
  b.expect(b.read(QN_REG_RING_TAIL, nullptr, processor_reduces(t)), kShrinkReduced,
           "RING_TAIL read right after RING_LOG2 = 4");
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "RING_TAIL read later in the ring of 16");

  // soft reset with tail 47 kept in a ring of 64, RING_LOG2 = 4 before the write-back
  b.write(QN_REG_RING_LOG2, 6);
  keep_tail(b);
  b.write(QN_REG_RING_LOG2, 4);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "kept RING_TAIL right after RING_LOG2 = 4");

  // unit reset, then release and write-back
  enter_unit_reset(t);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "kept RING_TAIL during the unit reset");
  write_back_reduced(b);
}

// A shrink and a growth of the ring with the tail at 47. Without a soft reset the processor's
// tail drops to 15 at the shrink and stays there, so RING_TAIL reads 15 and 15. With the tail
// kept over a soft reset and both RING_LOG2 writes made before the write-back, the kept tail is
// reduced the same way, so it reads 15 after each write and 15 is written back.
void ring_shrink_grow_kept(Bench& b) {
  Vqn_regs* t = b.top();
  ring_of_64(b);
  b.write(QN_REG_RING_LOG2, 4);
  b.expect(b.read(QN_REG_RING_TAIL, nullptr, processor_reduces(t)), kShrinkReduced,
           "RING_TAIL after RING_LOG2 = 4 with tail 47");
  b.write(QN_REG_RING_LOG2, 6);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "RING_TAIL after RING_LOG2 = 6 again");

  keep_tail(b);

  // shrink and growth while the processor is in its unit reset
  enter_unit_reset(t);
  b.write(QN_REG_RING_LOG2, 4);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "kept RING_TAIL after RING_LOG2 = 4");
  b.write(QN_REG_RING_LOG2, 6);
  b.expect(b.read(QN_REG_RING_TAIL), kShrinkReduced, "kept RING_TAIL after RING_LOG2 = 6 again");

  write_back_reduced(b);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  reset_values(bench);
  unmapped(bench);
  access_types(bench);
  interrupts(bench);
  counters(bench);
  read_timing(bench);
  counter_pair(bench);
  loss_scale(bench);
  ring_tail(bench);
  soft_reset_ctrl(bench);
  soft_reset_enable(bench);
  errors(bench);
  status_busy(bench);
  fetch_busy(bench);
  ring_shrink(bench);
  ring_shrink_grow_kept(bench);
  if (bench.errors()) {
    std::printf("FAIL tb_regs: %d errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS tb_regs\n");
  return 0;
}
