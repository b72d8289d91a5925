// Hard and soft reset in mid-traffic

#include <cstdio>
#include <string>

#include "qn_conv.h"
#include "qn_tb.h"

namespace {

using namespace conv;

void configure(Harness& tb, uint64_t ring_base, uint32_t ring_log2) {
  tb.setup_ring(ring_base, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecordBase));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecordBase >> 32));
  tb.write_reg(QN_REG_REC_LOG2, kRecordLog2);
  tb.write_reg(QN_REG_IRQ_ENABLE, 0x3F);
}

// Runs until a step is open, the array took work in the last window and both reads and
// writes are in flight.
void run_into_traffic(Harness& tb, uint64_t limit) {
  uint64_t end = tb.cycles + limit;
  uint32_t array_before = tb.apb->read(QN_REG_PERF_BUSY_LO);
  while (tb.cycles < end) {
    tb.run_cycles(61);
    uint32_t status = tb.apb->read(QN_REG_STATUS);
    uint32_t array_now = tb.apb->read(QN_REG_PERF_BUSY_LO);
    bool array_active = array_now != array_before;
    array_before = array_now;
    if ((status & QN_STAT_IN_STEP) && array_active && tb.mem->stats.outstanding_reads > 0 &&
        tb.mem->stats.outstanding_writes > 0)
      return;
  }
  throw TestFailure("engine never reached mid-traffic");
}

std::vector<QnCmd> layer_commands(int image) {
  std::vector<QnCmd> cmds = layer_prologue();
  std::vector<QnCmd> step = layer_step(image);
  cmds.insert(cmds.end(), step.begin(), step.end());
  return cmds;
}

}  // namespace

QN_TEST(hard_reset) {
  tb.watchdog = 20000000;
  write_layer_data(tb, 1);
  tb.store_region(output_base(0), kOutputBytes);
  tb.store_region(kRecordBase, 32u << kRecordLog2);

  // traffic the model never sees
  configure(tb, kRingBase, 6);
  tb.enable();
  tb.ring->push(layer_commands(0));
  run_into_traffic(tb, 2000000);
  tb.note("reset at cycle " + std::to_string(tb.cycles) + " with " +
          std::to_string(tb.mem->stats.outstanding_reads) + " reads and " +
          std::to_string(tb.mem->stats.outstanding_writes) + " writes outstanding");

  // The ring now sits at address 0 with the reset size of 16, so the first commands can be in
  // memory before rst_n rises and the doorbell can be the very first access.
  std::vector<QnCmd> cmds = layer_commands(0);
  const uint32_t ahead = 15;
  for (uint32_t i = 0; i < ahead; i++) {
    uint8_t bytes[16];
    cmds[i].bytes(bytes);
    tb.write_mem(16ull * i, bytes, 16);
  }

  tb.assert_reset();
  tb.run_cycles(5);
  tb.release_reset();
  tb.model->hard_reset();

  tb.apb->allow_wait = true;
  tb.write_reg(QN_REG_RING_HEAD, ahead);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE);
  tb.apb->allow_wait = false;
  if (tb.apb->wait_cycles)
    tb.note("APB wait cycles after reset: " + std::to_string(tb.apb->wait_cycles));
  tb.model->run();

  tb.ring = std::make_unique<Harness::Ring>(*tb.mem, *tb.apb, Harness::Tick([&tb] { tb.tick(); }),
                                            0, QN_RING_LOG2_RESET);
  tb.ring->set_head(ahead);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(kRecordBase));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(kRecordBase >> 32));
  tb.write_reg(QN_REG_REC_LOG2, kRecordLog2);
  tb.push(std::vector<QnCmd>(cmds.begin() + ahead, cmds.end()));
  tb.wait_idle_or_fail(4000000, "the commands after reset");
  tb.run_model();
  tb.check_all();
  tb.check(tb.apb->read(QN_REG_STEP_COUNT) == 1, "STEP_COUNT not 1 after reset and one step");
}

QN_TEST(soft_reset) {
  tb.watchdog = 30000000;
  write_layer_data(tb, 2);
  tb.store_region(output_base(0), kOutputBytes);
  tb.store_region(output_base(1), kOutputBytes);
  tb.store_region(kRecordBase, 32u << kRecordLog2);
  configure(tb, kRingBase, 7);
  tb.enable();

  // The model gets the same ring contents but runs only what the engine dispatched. The ring
  // holds the whole stream, because the model does not wait for free slots here.
  std::vector<QnCmd> first = layer_commands(0);
  for (const auto& cmd : first) tb.model->push_command(Harness::to_model(cmd));
  tb.ring->push(first);
  run_into_traffic(tb, 2000000);
  uint64_t reads = tb.mem->stats.outstanding_reads, writes = tb.mem->stats.outstanding_writes;

  tb.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  uint32_t status = tb.apb->read(QN_REG_STATUS);
  tb.check(status & QN_STAT_SOFT_RESET, "STATUS.SOFT_RESET not set after the request");
  uint64_t end = tb.cycles + 1000000;
  while (tb.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
    tb.check(tb.cycles < end, "soft reset never finished");
    tb.run_cycles(16);
  }
  tb.check(tb.mem->idle(), "AXI transactions outstanding after the soft reset finished");
  uint32_t tail = tb.apb->read(QN_REG_RING_TAIL);
  uint32_t dispatched = tail;
  tb.note("soft reset with " + std::to_string(reads) + " reads and " + std::to_string(writes) +
          " writes outstanding, " + std::to_string(dispatched) + " of " +
          std::to_string(first.size()) + " commands dispatched");
  tb.check(dispatched < first.size(), "soft reset dropped nothing, so it came too late");

  tb.run_model(int(dispatched));
  tb.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  tb.model->run();
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_SOFT_RESET, "SOFT_RESET cause not raised");
  tb.check(!(tb.apb->read(QN_REG_CTRL) & QN_CTRL_ENABLE), "CTRL.ENABLE still set");

  // BUSY fell during the drain, so IDLE must be pending. The model stopped at the dispatched
  // count and never saw that fall, so we clear IDLE on the DUT before comparing.
  tb.check(tb.apb->read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE, "IDLE cause not raised by the drain");
  if (!(tb.model->apb_read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE))
    tb.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_IDLE);
  tb.check_regs();

  // firmware skips the rest of the abandoned stream and starts over
  uint32_t head = tb.ring->head();
  tb.write_reg(QN_REG_RING_TAIL, head);
  tb.write_reg(QN_REG_IRQ_STATUS, 0x3F);
  tb.write_reg(QN_REG_CTRL, QN_CTRL_PEND_CLEAR);
  tb.enable();
  tb.push(layer_commands(1));
  tb.wait_idle_or_fail(4000000, "the commands after the soft reset");
  tb.run_model();
  tb.check_all();
}
