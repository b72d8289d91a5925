// CTRL writes at awkward moments

#include <string>
#include <vector>

#include "qn_step.h"
#include "qn_tb.h"

using namespace step;

namespace {

constexpr uint64_t kRing = 0x00C0000000ull;
constexpr uint64_t kData = 0x00C1000000ull;
constexpr uint64_t kOut = 0x00C2000000ull;
constexpr uint64_t kRecords = 0x00C3000000ull;
constexpr uint32_t kRecordLog2 = 4;
constexpr uint32_t kEta = 0x3C23D70Au;  // 0.01

// Checks that go on after a failure, so one run shows every symptom.
class Findings {
 public:
  explicit Findings(Harness& tb) : tb_(tb) {}

  void check(bool ok, const std::string& what) {
    if (ok) return;
    tb_.note("FAILED " + what);
    failed_.push_back(what);
  }
  bool clean() const { return failed_.empty(); }

  void finish() {
    if (failed_.empty()) return;
    std::string text = failed_.front();
    if (failed_.size() > 1) text += " (and " + std::to_string(failed_.size() - 1) + " more above)";
    throw TestFailure(text);
  }

 private:
  Harness& tb_;
  std::vector<std::string> failed_;
};

enum class AbortAt { None, Early, Late };

}  // namespace

// ABORT inside a COMMIT, before and after its decision

QN_TEST(ctrl_abort_commit) {
  constexpr uint32_t kElements = 4096, kWords = kElements / 8;
  constexpr uint32_t kSpGrad = 0, kSpCopy = 2048, kSpTable = 3072, kSpMaster = kMasterRegion;
  constexpr uint64_t kGradMem = kData, kMasterMem = kData + 0x10000, kCopyMem = kData + 0x20000;
  constexpr uint64_t kTableMem = kData + 0x28000;
  constexpr uint64_t kMasterBytes = 2 * kElements * 4, kCopyBytes = 2 * kElements * 2;
  constexpr uint64_t kCaseBytes = 0x20000, kCopyOffset = 0x10000;
  constexpr int kExp = 16;
  tb.watchdog = 40000000;
  configure(tb, kRing, 6, kRecords, kRecordLog2);
  tb.store_region(kOut, 4 * kCaseBytes);
  tb.enable();

  // gradients scaled by 2^16, masters near one with their BF16 copies
  std::vector<uint32_t> grads(2 * kElements), masters(2 * kElements);
  std::vector<uint16_t> copies(2 * kElements);
  for (auto& value : grads) value = qn_f32_bits(to_float(random_fp32(tb, 1.0f)) * 65536.0f);
  for (size_t j = 0; j < masters.size(); j++) {
    masters[j] = random_fp32(tb, 1.0f);
    copies[j] = qn_f32_to_bf16(to_float(masters[j]));
  }
  tb.write_mem(kGradMem, grads.data(), grads.size() * 4);
  tb.write_mem(kMasterMem, masters.data(), masters.size() * 4);
  tb.write_mem(kCopyMem, copies.data(), copies.size() * 2);
  write_table(tb, kTableMem,
              {qn_table_entry(kSpGrad, kSpMaster, kSpCopy, kElements, kEta),
               qn_table_entry(kSpGrad + kWords, kSpMaster + kWords, kSpCopy + kWords / 2,
                              kElements, kEta)});

  uint64_t duration = 0;
  uint32_t clean_norm = 0;
  auto run_case = [&](AbortAt at, uint64_t delay, uint32_t slot, const std::string& name) {
    // every case starts from the same masters at e = 16
    tb.write_reg(QN_REG_LS_EXP, kExp);
    tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpGrad, kGradMem, 2 * kWords),
             qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kSpMaster, kMasterMem, 2 * kWords),
             qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpCopy, kCopyMem, kWords),
             qn_load(QN_FMT_RAW, kSpTable, kTableMem, 2)});
    settle(tb, name + ": the loads");
    tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);

    std::vector<uint32_t> index = queue(tb, {qn_step_begin(), qn_commit(kSpTable, 2), qn_nop()});
    uint64_t writes = tb.mem->stats.aw_count;
    tb.ring->doorbell();
    wait_committing(tb, true);
    uint64_t start = tb.cycles;

    if (at == AbortAt::None) {
      wait_committing(tb, false);
      duration = tb.cycles - start;
      tb.note(name + ": COMMITTING read 1 for about " + std::to_string(duration) + " cycles");
    } else {
      // The record write comes after the decision, and COMMITTING stays 1 until it completes.
      if (at == AbortAt::Late) {
        while (tb.mem->stats.aw_count == writes) {
          tb.check(tb.cycles < start + 1000000, name + ": the record write never started");
          tb.tick();
        }
      } else {
        tb.run_cycles(delay);
      }
      uint64_t offset = tb.cycles - start;
      tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
      bool committing = read(tb, QN_REG_STATUS) & QN_STAT_COMMITTING;
      tb.note(name + ": ABORT written " + std::to_string(offset) +
              " cycles after COMMITTING read 1");
      tb.check(committing, name + ": the COMMIT ended before the abort, " + std::to_string(offset) +
                                " cycles in, so the case tests nothing");

      // Pass 1 reads a third of the words the COMMIT moves, so an eighth of the clean COMMIT is
      // well before the decision.
      if (at == AbortAt::Early)
        tb.check(offset * 8 < duration, name + ": the abort came " + std::to_string(offset) +
                                            " cycles into a COMMIT of " + std::to_string(duration) +
                                            ", too late for a case before the decision");
    }
    tb.wait_idle_or_fail(2000000, name);
    if (at == AbortAt::Early) {
      tb.model->abort_in_commit();
    } else if (at == AbortAt::Late) {
      tb.run_model(2);
      tb.model->apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_ABORT);
    }
    tb.run_model();

    // Whether a fault after the decision is the step's first fault is left open.
    uint64_t record = kRecords + 32 * (read(tb, QN_REG_H_STEP) & ((1u << kRecordLog2) - 1));
    uint32_t first_fault = tb.mem->read32(record + 16);
    if (at == AbortAt::Late) {
      tb.model->mem_forget(record + 16, 4);
      tb.note(name + ": the record carries first fault " + hex(first_fault));
    }

    // outcome as firmware sees it
    Findings findings(tb);
    uint32_t flags = read(tb, QN_REG_H_FLAGS);
    uint32_t status = read(tb, QN_REG_STATUS);
    bool skipped = at == AbortAt::Early;
    int next_exp = skipped ? kExp - 1 : kExp;
    uint32_t expected_flags = (skipped ? QN_HF_SKIPPED | QN_SKIP_FAULT << QN_HF_CAUSE_SHIFT : 0u) |
                              uint32_t(kExp) << QN_HF_EXP_SHIFT |
                              uint32_t(next_exp) << QN_HF_NEXT_EXP_SHIFT;
    findings.check(flags == expected_flags, name + ": H_FLAGS expected " + hex(expected_flags) +
                                                ", seen " + hex(flags));
    findings.check(read(tb, QN_REG_LS_EXP) == uint32_t(next_exp),
                   name + ": LS_EXP expected " + std::to_string(next_exp) + ", seen " +
                       std::to_string(read(tb, QN_REG_LS_EXP)));
    findings.check(bool(status & QN_STAT_PENDING) == (at == AbortAt::Late),
                   name + ": STATUS.PENDING " + (status & QN_STAT_PENDING ? "set" : "clear"));
    if (at != AbortAt::None) {
      uint32_t err_index = read(tb, QN_REG_ERR_INDEX), err_cause = read(tb, QN_REG_ERR_CAUSE);
      findings.check(err_index == index[2], name + ": ERR_INDEX expected " +
                                                std::to_string(index[2]) + " (the NOP), seen " +
                                                std::to_string(err_index));
      findings.check(err_cause == QN_CAUSE_ABORT, name + ": ERR_CAUSE " + hex(err_cause));
    }
    uint32_t norm = read(tb, QN_REG_H_NORM);
    if (at == AbortAt::None) clean_norm = norm;
    if (at == AbortAt::Early) {
      tb.note(name + ": H_NORM " + hex(norm) + (norm == 0 ? ", pass 1 cut short" : ""));
      findings.check(norm == 0 || norm == clean_norm,
                     name + ": H_NORM " + hex(norm) +
                         " is neither +0 nor the norm of the gradients");
    }
    if (at == AbortAt::Early)
      findings.check(first_fault == QN_CAUSE_ABORT,
                     name + ": first fault of the record " + hex(first_fault));

    // masters and copies as the COMMIT left them
    uint64_t out = kOut + slot * kCaseBytes;
    tb.push({qn_dma_block(QN_OP_STORE, 0, kSpMaster, out, 2 * kWords),
             qn_dma_block(QN_OP_STORE, 0, kSpCopy, out + kCopyOffset, kWords)});
    tb.wait_idle_or_fail(400000, name + ": the stores");
    tb.run_model();
    if (skipped) {
      findings.check(same_bytes(tb, out, kMasterMem, kMasterBytes), name + ": masters changed");
      findings.check(same_bytes(tb, out + kCopyOffset, kCopyMem, kCopyBytes),
                     name + ": BF16 copies changed");
    } else if (at == AbortAt::Late) {
      findings.check(same_bytes(tb, out, kOut, kMasterBytes) &&
                         same_bytes(tb, out + kCopyOffset, kOut + kCopyOffset, kCopyBytes),
                     name + ": masters or copies differ from the clean step's");
    } else {
      findings.check(!same_bytes(tb, out, kMasterMem, kMasterBytes),
                     name + ": the clean step left the masters as they were");
    }
    findings.finish();

    tb.check_regs();
    tb.check_memory();
    check_copies(tb, out, out + kCopyOffset, 2 * kElements, name);
    clear_faults(tb);
  };

  // The clean step runs first in any case, because it measures the COMMIT.
  struct Case {
    AbortAt at;
    uint64_t delay;
    const char* name;
  };
  const Case cases[] = {{AbortAt::None, 0, "clean step"},
                        {AbortAt::Early, 0, "ABORT as COMMITTING reads 1"},
                        {AbortAt::Early, 8, "ABORT 8 cycles later"},
                        {AbortAt::Late, 0, "ABORT in the record write"}};
  int only = forced_case();
  for (uint32_t i = 0; i < 4; i++)
    if (i == 0 || only < 0 || only == int(i))
      run_case(cases[i].at, cases[i].delay, i, cases[i].name);
  tb.check_all();
}

// ENABLE and SOFT_RESET written while a soft reset drains

namespace {

void soft_reset_in_drain(Harness& tb, bool second_reset) {
  constexpr uint32_t kChannels = 8, kSize = 16, kK = 3, kPad = 1;
  constexpr uint32_t kMapWords = kChannels * kSize, kKernelWords = kChannels * kK * kK;
  constexpr uint32_t kSpIn = 0, kSpKernel = 256, kSpOut = 512;
  constexpr uint64_t kInMem = kData, kKernelMem = kData + 0x10000;
  constexpr uint32_t kRingLog2 = 7, kHead = 120, kOutBytes = 0x1000;
  constexpr uint32_t kStoreAt[] = {1, 2, 3, 10, 20, 30, 40, 50, 60, 70, 80, 90};
  constexpr uint32_t kStores = sizeof kStoreAt / sizeof kStoreAt[0];
  tb.watchdog = 20000000;
  configure(tb, kRing, kRingLog2, kRecords, kRecordLog2);
  uint32_t mask = tb.ring->size() - 1;
  std::vector<uint8_t> pattern(kOutBytes);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 29 + 5);
  tb.write_mem(kOut, pattern.data(), pattern.size());
  tb.store_region(kOut, kOutBytes);

  // Every slot starts as an unknown opcode, so a slot past RING_HEAD that runs records OPCODE.
  for (uint32_t i = 0; i <= mask; i++) {
    QnCmd junk;
    junk.lo = tb.rng() << 8 | 0xEE;
    junk.hi = tb.rng();
    uint8_t bytes[16];
    junk.bytes(bytes);
    tb.mem->write(tb.ring->slot_addr(i), bytes, 16);
  }

  std::vector<uint32_t> data((kMapWords + kKernelWords) * 8);
  for (auto& word : data) word = tb.random_bf16_pair(1.0f);
  tb.write_mem(kInMem, data.data(), kMapWords * 32);
  tb.write_mem(kKernelMem, data.data() + kMapWords * 8, kKernelWords * 32);
  tb.enable();
  tb.push({qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpIn, kInMem, kMapWords),
           qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, kSpKernel, kKernelMem, kKernelWords)});
  settle(tb, "the loads");
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
  tb.write_reg(QN_REG_PERF_CTRL, QN_PERF_CLEAR);
  uint64_t products = uint64_t(kChannels) * kChannels * valid_taps(kSize, kK, kPad, kPad) *
                      valid_taps(kSize, kK, kPad, kPad);
  uint64_t writes = tb.mem->stats.aw_count;

  // CONV_FWD, two STOREs of its input that can run beside it, a STORE of its output that holds
  // dispatch until it ends, then NOPs with the other STOREs among them.
  uint32_t first = tb.ring->head();
  std::vector<QnCmd> stream(kHead - first, qn_nop());
  stream[0] = qn_conv_fwd(0xF, kPad, false, kSpIn, kSpKernel, kSpOut, kChannels, kChannels, kSize,
                          kSize, kK);
  for (uint32_t j = 0; j < kStores; j++) {
    uint32_t source = (j >= 2 && j % 2 == 0 ? kSpOut : kSpIn) + 10 * j;
    stream[kStoreAt[j]] = qn_store(source, kOut + 32 * j, 1);
  }
  queue(tb, stream);
  tb.ring->doorbell();

  // soft reset while the convolution runs, then the writes inside its drain
  uint64_t end = tb.cycles + 400000;
  while (tb.apb->read(QN_REG_PERF_BUSY_LO) == 0)
    tb.check(tb.cycles < end, "the convolution never started");
  tb.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET,
           "STATUS.SOFT_RESET not set by the request");
  if (second_reset) {
    tb.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
    tb.check(read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET,
             "the drain ended before the second SOFT_RESET write landed");
  }
  tb.apb->write(QN_REG_CTRL, QN_CTRL_ENABLE);
  tb.check(read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET,
           "the drain ended before the ENABLE write landed");
  end = tb.cycles + 1000000;
  while (read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
    tb.check(tb.cycles < end, "soft reset never finished");
    tb.run_cycles(16);
  }
  uint32_t enable = read(tb, QN_REG_CTRL) & QN_CTRL_ENABLE;
  uint32_t tail = read(tb, QN_REG_RING_TAIL);
  uint32_t dispatched = (tail - first) & mask;
  uint32_t stores_dispatched = 0;
  for (uint32_t at : kStoreAt) stores_dispatched += at < dispatched;
  tb.note("soft reset kept RING_TAIL " + std::to_string(tail) + ", " + std::to_string(dispatched) +
          " of " + std::to_string(stream.size()) + " commands dispatched, " +
          std::to_string(stores_dispatched) + " of them STOREs");

  // nothing runs, and no second soft reset, until firmware sets ENABLE
  Findings findings(tb);
  findings.check(!enable, "CTRL.ENABLE reads 1 after the soft reset");
  findings.check(dispatched >= 1 && dispatched <= stream.size(),
                 "RING_TAIL " + std::to_string(tail) + " after the soft reset lies outside " +
                     std::to_string(first + 1) + " to " + std::to_string(kHead));
  findings.check(tb.mem->idle(), "AXI transactions outstanding after the soft reset");
  tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_SOFT_RESET);
  uint64_t mac = counter(tb, QN_REG_PERF_MAC_LO);
  uint64_t stored = tb.mem->stats.aw_count - writes;
  tb.run_cycles(4000);
  uint32_t tail_later = read(tb, QN_REG_RING_TAIL);
  findings.check(tail_later == tail, "RING_TAIL moved from " + std::to_string(tail) + " to " +
                                         std::to_string(tail_later) + " after the soft reset");
  findings.check(!(read(tb, QN_REG_STATUS) & QN_STAT_SOFT_RESET) &&
                     !(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET),
                 "a second soft reset ran");
  findings.check(mac == products, "PERF_MAC after the drain " + std::to_string(mac) +
                                      ", one convolution makes " + std::to_string(products));
  findings.check(stored == stores_dispatched,
                 std::to_string(stored) + " STORE bursts by the drain, " +
                     std::to_string(stores_dispatched) + " STOREs dispatched");

  // what an unwanted run did
  if (!findings.clean()) {
    bool idle = tb.wait_idle(2000000);
    uint64_t mac_end = counter(tb, QN_REG_PERF_MAC_LO);
    tb.note(std::string(idle ? "idle" : "still busy") + " afterwards: RING_TAIL " +
            std::to_string(read(tb, QN_REG_RING_TAIL)) + ", PERF_MAC " + std::to_string(mac_end) +
            " (" + std::to_string(double(mac_end) / double(products)) + " convolutions), " +
            std::to_string(tb.mem->stats.aw_count - writes) + " STORE bursts of " +
            std::to_string(kStores) + ", ERR_INDEX " + std::to_string(read(tb, QN_REG_ERR_INDEX)) +
            ", ERR_CAUSE " + hex(read(tb, QN_REG_ERR_CAUSE)));
    findings.finish();
  }

  // The model takes the soft reset in two halves around the ignored writes. It never sees BUSY
  // fall in the drain, so IDLE is cleared on the DUT side only.
  tb.run_model(int(dispatched));
  tb.model->begin_soft_reset();
  if (second_reset) tb.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  tb.model->end_soft_reset();
  tb.model->apb_write(QN_REG_IRQ_STATUS, QN_IRQ_SOFT_RESET);
  tb.model->run();
  tb.check(read(tb, QN_REG_IRQ_STATUS) & QN_IRQ_IDLE, "IDLE not raised by the drain");
  if (!(tb.model->apb_read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE))
    tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_IDLE);
  tb.check_regs();
  tb.check_memory();

  // firmware resumes at RING_TAIL, and only the commands up to RING_HEAD run
  tb.enable();
  tb.wait_idle_or_fail(2000000, "the resumed ring");
  tb.run_model();
  expect(tb, read(tb, QN_REG_RING_TAIL), kHead, "RING_TAIL after the resume");
  expect(tb, counter(tb, QN_REG_PERF_MAC_LO), products, "PERF_MAC after the resume");
  expect(tb, tb.mem->stats.aw_count - writes, kStores, "STORE bursts in all");
  tb.check_all();
}

}  // namespace

QN_TEST(ctrl_soft_reset_enable) { soft_reset_in_drain(tb, false); }

QN_TEST(ctrl_soft_reset_repeat) { soft_reset_in_drain(tb, true); }
