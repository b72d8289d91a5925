// Malformed commands and AXI error responses

#include <cstdio>
#include <string>

#include "qn_tb.h"
#include "qn_cases.h"

namespace {

using namespace errors;

void fill(Harness& tb, uint64_t addr, size_t bytes) {
  std::vector<uint32_t> data(bytes / 4);
  for (auto& word : data) word = tb.random_bf16_pair(4.0f);
  tb.write_mem(addr, data.data(), bytes);
}

void setup(Harness& tb, uint32_t ring_log2) {
  tb.setup_ring(kRing, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecords));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecords >> 32));
  tb.write_reg(QN_REG_REC_LOG2, 2);
  tb.write_reg(QN_REG_IRQ_ENABLE, QN_IRQ_ERROR | QN_IRQ_FETCH_HALT);
  tb.store_region(kWitness, kWitnessBytes);
  tb.store_region(kRecords, 128);
  fill(tb, kSource, 0x4000);
  fill(tb, kSourceB, 0x4000);
  float masters[16];
  for (int i = 0; i < 16; i++) masters[i] = 0.25f * float(i) - 1.5f;
  tb.write_mem(kMasters, masters, sizeof masters);

  // known bytes where discarded or failed stores would land
  std::vector<uint8_t> pattern(0x10000);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 37 + 11);
  tb.write_mem(kWitness + 0xF0000, pattern.data(), pattern.size());
  tb.enable();
  tb.push({qn_load(QN_FMT_BF16, kSpA, kSource, 64), qn_load(QN_FMT_BF16, kSpB, kSourceB, 64),
           qn_load(QN_FMT_FP32, kSpMaster, kMasters, 2)});
}

// STOREs of the scratchpad words that any case below could touch
uint64_t witness_slot = 0;
std::vector<QnCmd> witness() {
  uint64_t base = kWitness + witness_slot++ * 0x2000;
  return {qn_store(kSpA, base, 64), qn_store(kSpB, base + 0x800, 64),
          qn_store(kSpMaster, base + 0x1000, 2)};
}

struct Expect {
  uint32_t index;
  uint32_t cause;
  bool pending;
};

void clear_fault_state(Harness& tb) {
  tb.write_reg(QN_REG_IRQ_STATUS, 0x3F);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
}

// Runs one case to idle, then checks the error record against the expected values and the model.
void run_case(Harness& tb, const std::string& name, const std::vector<QnCmd>& cmds,
              uint32_t bad_offset, uint32_t cause, bool pending) {
  uint32_t mask = tb.ring->size() - 1;
  uint32_t bad_index = (tb.ring->head() + bad_offset) & mask;
  std::vector<QnCmd> all = cmds;
  std::vector<QnCmd> after = witness();
  all.insert(all.end(), after.begin(), after.end());
  tb.push(all);
  tb.wait_idle_or_fail(400000, name);
  tb.run_model();

  uint32_t err_index = tb.apb->read(QN_REG_ERR_INDEX);
  uint32_t err_cause = tb.apb->read(QN_REG_ERR_CAUSE);
  uint32_t irq = tb.apb->read(QN_REG_IRQ_STATUS);
  uint32_t status = tb.apb->read(QN_REG_STATUS);
  char text[256];
  snprintf(text, sizeof text,
           "%s: expected ERR_INDEX %u cause 0x%02x pending %d, seen ERR_INDEX %u cause 0x%02x "
           "IRQ_STATUS 0x%02x STATUS 0x%02x",
           name.c_str(), bad_index, cause, pending, err_index, err_cause, irq, status);
  bool ok = err_index == bad_index && err_cause == cause && (irq & QN_IRQ_ERROR) &&
            bool(status & QN_STAT_PENDING) == pending && tb.top->irq;
  if (!ok) throw TestFailure(text);

  uint32_t model_cause = tb.model->apb_read(QN_REG_ERR_CAUSE);
  if (model_cause != cause)
    throw TestFailure(name + ": the model reports cause " + std::to_string(model_cause) +
                      ", the test expects " + std::to_string(cause));
  tb.check_regs();
  clear_fault_state(tb);
}

}  // namespace

QN_TEST(malformed) {
  tb.watchdog = 30000000;
  setup(tb, 4);

  for (const auto& entry : malformed_cases())
    run_case(tb, entry.name, entry.cmds, entry.bad_offset, entry.cause, entry.pending);

  // Inside a step: the later commands are discarded up to COMMIT, which closes as a skip.
  std::vector<QnCmd> discarded = {
      qn_load(QN_FMT_BF16, kSpA, kSourceB, 64),
      qn_store(kSpB, kWitness + 0xF8000, 64),
      qn_relu({kSpB, false}, {kSpB, false}, 1, 64, 16),
  };
  std::vector<QnCmd> step = {qn_step_begin(), qn_nop(),
                             qn_load(QN_FMT_FP32, kSpMaster, kSourceB, 2)};
  step.insert(step.end(), discarded.begin(), discarded.end());
  step.push_back(qn_commit(kSpB, 1));
  run_case(tb, "MASTER_WRITE in a step", step, 2, QN_CAUSE_MASTER_WRITE, false);
  tb.check(tb.apb->read(QN_REG_H_FLAGS) & QN_HF_SKIPPED, "step with a fault was not skipped");

  step = {qn_step_begin(), qn_step_begin()};
  step.insert(step.end(), discarded.begin(), discarded.end());
  step.push_back(qn_commit(kSpB, 1));
  run_case(tb, "STEP_BEGIN in a step", step, 1, QN_CAUSE_STEP_NESTED, false);

  // A pending fault faults the next step at its STEP_BEGIN.
  tb.push({raw_opcode(0x07)});
  tb.wait_idle_or_fail(100000, "the pending fault");
  tb.push({qn_step_begin(), qn_nop(), qn_commit(kSpB, 1)});
  tb.wait_idle_or_fail(200000, "the pending step");
  tb.run_model();
  uint32_t flags = tb.apb->read(QN_REG_H_FLAGS);
  tb.check((flags & QN_HF_SKIPPED) && ((flags >> QN_HF_CAUSE_SHIFT) & QN_SKIP_PENDING),
           "step after a pending fault not skipped with cause pending (H_FLAGS " +
               std::to_string(flags) + ")");
  tb.check_all();
}

QN_TEST(axi_errors) {
  tb.watchdog = 30000000;
  setup(tb, 5);
  uint32_t mask = tb.ring->size() - 1;
  uint64_t bad_read = kSource + 0x2000;
  uint64_t bad_write = kWitness + 0xF4000;

  // load with SLVERR, then DECERR
  tb.mem->add_error(bad_read + 0x40, 0x20, QnAxiMem::SLVERR, true, false);
  tb.model->add_error_range(bad_read + 0x40, bad_read + 0x5F, QnAxiMem::SLVERR, true, false);
  run_case(tb, "load with SLVERR", {qn_nop(), qn_load(QN_FMT_BF16, kSpB + 8, bad_read, 16)}, 1,
           QN_CAUSE_AXI_SLVERR, true);
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.push({qn_load(QN_FMT_BF16, kSpB, kSourceB, 64)});

  tb.mem->add_error(bad_read, 0x800, QnAxiMem::DECERR, true, false);
  tb.model->add_error_range(bad_read, bad_read + 0x7FF, QnAxiMem::DECERR, true, false);
  run_case(tb, "load with DECERR", {qn_load(QN_FMT_BF16, kSpA, bad_read, 64)}, 0,
           QN_CAUSE_AXI_DECERR, true);
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.push({qn_load(QN_FMT_BF16, kSpA, kSource, 64)});

  // store with DECERR and with SLVERR on its last burst only
  tb.mem->add_error(bad_write, 0x800, QnAxiMem::DECERR, false, true);
  tb.model->add_error_range(bad_write, bad_write + 0x7FF, QnAxiMem::DECERR, false, true);
  run_case(tb, "store with DECERR", {qn_store(kSpA, bad_write, 32)}, 0, QN_CAUSE_AXI_DECERR, true);
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();
  tb.mem->add_error(bad_write + 0x7E0, 0x20, QnAxiMem::SLVERR, false, true);
  tb.model->add_error_range(bad_write + 0x7E0, bad_write + 0x7FF, QnAxiMem::SLVERR, false, true);
  run_case(tb, "store with SLVERR", {qn_store(kSpA, bad_write, 64)}, 0, QN_CAUSE_AXI_SLVERR,
           true);
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();

  // load error inside a step skips it and keeps the masters
  tb.mem->add_error(bad_read, 0x20, QnAxiMem::SLVERR, true, false);
  tb.model->add_error_range(bad_read, bad_read + 0x1F, QnAxiMem::SLVERR, true, false);
  run_case(tb, "load with SLVERR in a step",
           {qn_step_begin(), qn_load(QN_FMT_BF16, kSpB, bad_read, 4),
            qn_store(kSpB, kWitness + 0xF0000, 4), qn_commit(kSpB, 1)},
           1, QN_CAUSE_AXI_SLVERR, false);
  tb.mem->clear_errors();
  tb.model->clear_error_ranges();

  // ring fetch errors: the lost beat holds commands 2k and 2k+1
  for (uint8_t resp : {QnAxiMem::SLVERR, QnAxiMem::DECERR}) {
    uint32_t start = tb.ring->head();
    uint32_t lost = (start + 4) & ~1u & mask;
    uint64_t slot = tb.ring->slot_addr(lost);
    tb.mem->add_error(slot, 32, resp, true, false);
    tb.model->add_error_range(slot, slot + 31, resp, true, false);
    std::vector<QnCmd> cmds;
    for (int i = 0; i < 8; i++) cmds.push_back(qn_nop());
    cmds.push_back(qn_load(QN_FMT_BF16, kSpA, kSourceB, 64));
    std::vector<QnCmd> after = witness();
    cmds.insert(cmds.end(), after.begin(), after.end());
    tb.push(cmds);
    tb.wait_idle_or_fail(400000, "the ring fetch error");
    tb.run_model();

    uint32_t cause = resp == QnAxiMem::SLVERR ? QN_CAUSE_FETCH_SLVERR : QN_CAUSE_FETCH_DECERR;
    uint32_t status = tb.apb->read(QN_REG_STATUS);
    uint32_t irq = tb.apb->read(QN_REG_IRQ_STATUS);
    char text[200];
    snprintf(text, sizeof text,
             "fetch error %d: expected halted at %u with cause 0x%02x, seen STATUS 0x%02x "
             "RING_TAIL %u ERR_INDEX %u ERR_CAUSE 0x%02x IRQ_STATUS 0x%02x",
             resp, lost, cause, status, tb.apb->read(QN_REG_RING_TAIL),
             tb.apb->read(QN_REG_ERR_INDEX), tb.apb->read(QN_REG_ERR_CAUSE), irq);
    bool ok = (status & QN_STAT_HALTED) && (irq & QN_IRQ_FETCH_HALT) && (irq & QN_IRQ_ERROR) &&
              tb.apb->read(QN_REG_RING_TAIL) == lost && tb.apb->read(QN_REG_ERR_INDEX) == lost &&
              tb.apb->read(QN_REG_ERR_CAUSE) == cause;
    if (!ok) throw TestFailure(text);
    tb.check_regs();

    tb.mem->clear_errors();
    tb.model->clear_error_ranges();
    tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
    tb.model->run();
    tb.wait_idle_or_fail(400000, "HALT_CLEAR");
    tb.check(!(tb.apb->read(QN_REG_STATUS) & QN_STAT_HALTED), "still halted after HALT_CLEAR");
    tb.check(tb.apb->read(QN_REG_RING_TAIL) == tb.ring->head(),
             "ring not drained after HALT_CLEAR");
    tb.check_regs();
    clear_fault_state(tb);
  }

  // normal work afterwards
  tb.push({qn_load(QN_FMT_BF16, kSpA, kSource, 64),
           qn_add({kSpA, false}, {kSpB, false}, {kSpA, false}, 1, 64, 16)});
  tb.push(witness());
  tb.wait_idle_or_fail(400000, "the final commands");
  tb.run_model();
  tb.check_all();
}
