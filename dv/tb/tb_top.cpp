// qn_top harness: clocking, reset, model comparison and the test runner

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <string>

#include "Vqn_top___024root.h"
#include "qn_tb.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

std::vector<TestEntry>& test_table() {
  static std::vector<TestEntry> table;
  return table;
}

Harness::Harness(VerilatedContext* context_in, uint64_t seed_in)
    : context(context_in), rng(seed_in), seed(seed_in) {
  top = std::make_unique<Vqn_top>(context, "top");
  // power-on state
  // Verilator applies an asynchronous reset only on its falling edge. We start with rst_n high and
  // both reset synchronizers released, so the first assertion of rst_n reaches every flop behind
  // them as an edge, as a level-sensitive reset does in silicon.
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  // A netlist of qn_top has no sync register to set. Its synchronizers start random and come out
  // of the power-on pulse or the first hard reset cleared, because its flops also reset on a clock
  // edge while their reset is low.
#ifndef QN_NETLIST_TOP
  top->rootp->qn_top__DOT__u_rst_ctrl__DOT__u_core_sync__DOT__sync = 3;
  top->rootp->qn_top__DOT__u_rst_ctrl__DOT__u_unit_sync__DOT__sync = 3;
  top->eval();
#endif

  // power-on pulse
  // The hold flop of qn_rst_ctrl gates the unit synchronizer input and starts random. One pulse of
  // rst_n without a clock clears it through the core reset, so the first real assertion falls on
  // the unit synchronizer input as well.
  top->rst_n = 0;
  top->eval();
  top->rst_n = 1;
  top->eval();

  mem = std::make_unique<QnAxiMem>(QN_AXI_BIND(top.get()), seed * 7919 + 1);
  apb = std::make_unique<QnApb>(QN_APB_BIND(top.get()), [this] { settle(); }, [this] { tick(); });
  model = std::make_unique<qn::QnModel>(QN_ARRAY_DIM);
}

Harness::~Harness() { top->final(); }

// clocking

void Harness::settle() {
  top->clk = 0;
  top->eval();
}

void Harness::tick() {
  settle();
  mem->sample(rst_n);
  context->timeInc(1);
  top->clk = 1;
  top->eval();
  mem->drive(rst_n);
  context->timeInc(1);
  cycles++;

  // Failures while rst_n is low are collected and reported at the release, so the log shows
  // every cycle of the reset.
  if (rst_n) check_health();
  if (apb->failed()) throw TestFailure("APB: " + apb->faults().front());
  if (cycles > watchdog) throw TestFailure("watchdog expired at cycle " + std::to_string(cycles));
}

void Harness::check_health() {
  if (context->gotError()) throw TestFailure("assertion failed at cycle " + std::to_string(cycles));
  if (mem->failed()) throw TestFailure("AXI protocol: " + mem->violations().front());
}

void Harness::run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) tick();
}

// Asynchronous assertion: the model is evaluated at once with rst_n low, mid-cycle.
void Harness::assert_reset() {
  rst_n = false;
  top->rst_n = 0;
  top->eval();
  mem->reset();
  apb->idle();
}

// Synchronous release after a rising edge, so the next cycle is the first out of reset.
// With +lenient_reset, failures seen while rst_n was low become notes, so the rest of a test can
// still run on seeds whose random initial state trips them.
void Harness::release_reset() {
  if (lenient_reset && (context->gotError() || mem->failed())) {
    note("ignored during reset: " +
         std::string(context->gotError() ? "assertion failures " : "") +
         (mem->failed() ? mem->violations().front() : ""));
    context->gotError(false);
    context->gotFinish(false);
    mem->clear_violations();
  }
  check_health();
  rst_n = true;
  top->rst_n = 1;
}

void Harness::hard_reset(int cycles_low) {
  assert_reset();
  run_cycles(cycles_low);
  release_reset();
  model->hard_reset();
}

// both sides

void Harness::write_reg(uint32_t offset, uint32_t value) {
  apb->write(offset, value);
  model->apb_write(offset, value);
}

void Harness::write_mem(uint64_t addr, const void* data, size_t bytes) {
  mem->write(addr, data, bytes);
  model->mem_write(addr, data, bytes);
}

void Harness::setup_ring(uint64_t base, uint32_t log2) {
  ring = std::make_unique<Ring>(*mem, *apb, Tick([this] { tick(); }), base, log2);
  ring->configure(0);
  model->apb_write(QN_REG_RING_BASE_LO, uint32_t(base) & 0xFFFFFF00u);
  model->apb_write(QN_REG_RING_BASE_HI, uint32_t(base >> 32) & 0xFF);
  model->apb_write(QN_REG_RING_LOG2, log2);
  model->apb_write(QN_REG_RING_TAIL, 0);
  model->apb_write(QN_REG_RING_HEAD, 0);
}

void Harness::enable() { write_reg(QN_REG_CTRL, QN_CTRL_ENABLE); }

// The model runs as commands arrive, because a wrapping ring overwrites its slots.
void Harness::push(const std::vector<QnCmd>& cmds) {
  for (const auto& cmd : cmds) {
    model->push_command(to_model(cmd));
    model->run();
  }
  ring->push(cmds);
}

int Harness::run_model(int max_commands) { return model->run(max_commands); }

// DUT waits

bool Harness::wait_idle(uint64_t limit) {
  uint64_t end = cycles + limit;
  int quiet = 0;
  while (cycles < end) {
    run_cycles(32);
    bool busy = apb->read(QN_REG_STATUS) & QN_STAT_BUSY;
    quiet = (!busy && mem->idle()) ? quiet + 1 : 0;
    if (quiet >= 2) return true;
  }
  return false;
}

void Harness::wait_idle_or_fail(uint64_t limit, const std::string& what) {
  if (!wait_idle(limit))
    throw TestFailure("engine still busy " + std::to_string(limit) + " cycles after " + what +
                      " (RING_TAIL " + std::to_string(apb->read(QN_REG_RING_TAIL)) + ", STATUS " +
                      std::to_string(apb->read(QN_REG_STATUS)) + ")");
}

// checks

void Harness::check(bool ok, const std::string& what) {
  if (!ok) throw TestFailure(what);
}

void Harness::check_reg(uint32_t offset, const char* name) {
  uint32_t seen = apb->read(offset);
  uint32_t expected = model->apb_read(offset);
  uint32_t mask = model->reg_known_mask(offset);
  if ((seen ^ expected) & mask) {
    char text[160];
    snprintf(text, sizeof text, "%s: expected 0x%08x, seen 0x%08x (mask 0x%08x)", name, expected,
             seen, mask);
    dump_model_events(12);
    throw TestFailure(text);
  }
}

void Harness::dump_model_events(size_t count) {
  static const char* const kinds[] = {"dispatched", "discarded", "error",   "fetch halt",
                                      "step begin", "step skipped", "step done", "soft reset",
                                      "idle",       "uncertain",  "warning"};
  const auto& events = model->events();
  size_t first = events.size() > count ? events.size() - count : 0;
  for (size_t i = first; i < events.size(); i++) {
    const auto& event = events[i];
    fprintf(stderr, "  model event: %s index %u opcode 0x%02x cause 0x%02x step %u %s\n",
            kinds[int(event.kind)], event.index, event.opcode, event.cause, event.step,
            event.text.c_str());
  }
}

void Harness::check_regs() {
  static const struct {
    uint32_t offset;
    const char* name;
  } compared[] = {
      {QN_REG_ERR_INDEX, "ERR_INDEX"},     {QN_REG_ERR_CAUSE, "ERR_CAUSE"},
      {QN_REG_IRQ_STATUS, "IRQ_STATUS"},   {QN_REG_RING_TAIL, "RING_TAIL"},
      {QN_REG_RING_HEAD, "RING_HEAD"},     {QN_REG_STEP_COUNT, "STEP_COUNT"},
      {QN_REG_LS_EXP, "LS_EXP"},           {QN_REG_LS_CLEAN, "LS_CLEAN"},
      {QN_REG_SKIP_STEP, "SKIP_STEP"},     {QN_REG_H_STEP, "H_STEP"},
      {QN_REG_H_NORM, "H_NORM"},           {QN_REG_H_NONFINITE, "H_NONFINITE"},
      {QN_REG_H_FLAGS, "H_FLAGS"},         {QN_REG_STATUS, "STATUS"},
      {QN_REG_CTRL, "CTRL"},
  };
  for (const auto& reg : compared) check_reg(reg.offset, reg.name);
}

void Harness::check_memory(bool strays) {
  uint64_t compared = 0;
  int mismatches = 0;
  std::string first;
  for (const auto& region : regions) {
    for (uint64_t addr = region.base; addr < region.base + region.bytes; addr++) {
      if (!model->mem_known(addr)) continue;
      uint8_t expected, seen;
      model->mem_read(addr, &expected, 1);
      mem->read(addr, &seen, 1);
      compared++;
      if (expected != seen) {
        if (mismatches < 8) {
          char text[128];
          snprintf(text, sizeof text, "  0x%010" PRIx64 ": expected %02x, seen %02x\n", addr,
                   expected, seen);
          fputs(text, stderr);
          if (first.empty()) first = text;
        }
        mismatches++;
      }
    }
  }

  // a DUT write outside every store region is a failure of its own
  uint64_t stray = 0, stray_addr = 0;
  if (strays) mem->for_each_dut_written([&](uint64_t addr) {
    for (const auto& region : regions)
      if (addr >= region.base && addr < region.base + region.bytes) return;
    if (!stray++) stray_addr = addr;
  });
  char summary[160];
  snprintf(summary, sizeof summary, "memory: %" PRIu64 " bytes compared, %d mismatches", compared,
           mismatches);
  note(summary);
  if (mismatches)
    throw TestFailure(std::to_string(mismatches) + " memory bytes differ, first at" + first);
  if (stray) {
    char text[96];
    snprintf(text, sizeof text, "%" PRIu64 " bytes written outside store regions, first 0x%" PRIx64,
             stray, stray_addr);
    throw TestFailure(text);
  }
}

void Harness::check_axi_quiet() {
  check(mem->idle(), "AXI transactions outstanding at the end of the test");
}

void Harness::check_all() {
  check_axi_quiet();
  check_memory();
  check_regs();
  for (const auto& event : model->events())
    if (event.kind == qn::EventKind::Warning || event.kind == qn::EventKind::Uncertain)
      note(std::string("model ") +
           (event.kind == qn::EventKind::Warning ? "warning" : "uncertain") + " at index " +
           std::to_string(event.index) + ": " + event.text);
}

// helpers

qn::Command Harness::to_model(const QnCmd& cmd) {
  qn::Command out;
  cmd.bytes(out.bytes.data());
  return out;
}

uint16_t Harness::random_bf16(float scale) { return qn_random_bf16(rng, scale); }

uint32_t Harness::random_bf16_pair(float scale) {
  return uint32_t(random_bf16(scale)) | (uint32_t(random_bf16(scale)) << 16);
}

// A test that splits its case list asks for every index, so the runner can tell that it did.
bool Harness::in_shard(size_t index) {
  shard_taken = true;
  bool ours = index % shards == shard - 1;
  shard_cases += ours;
  return ours;
}

void Harness::note(const std::string& text) {
  printf("  %s\n", text.c_str());
  fflush(stdout);
  notes.push_back(text);
}

// runner

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string name;
  uint64_t seed = 1;
  unsigned shard = 1, shards = 1;
  bool shard_given = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0)
      name = arg.substr(6);
    else if (arg.rfind("+seed=", 0) == 0)
      seed = strtoull(arg.c_str() + 6, nullptr, 0);
    else if (arg.rfind("+shard=", 0) == 0) {
      char rest = 0;
      shard_given = sscanf(arg.c_str(), "+shard=%u/%u%c", &shard, &shards, &rest) == 2 &&
                    shard >= 1 && shard <= shards;
      if (!shard_given) {
        printf("FAIL %s: +shard wants K/N with 1 <= K <= N\n", arg.c_str());
        return 2;
      }
    } else if (arg == "+list" || arg == "--list") {
      for (const auto& test : test_table()) printf("%s\n", test.name);
      return 0;
    } else if (arg[0] != '+' && arg[0] != '-' && name.empty())
      name = arg;
  }

  const TestEntry* entry = nullptr;
  for (const auto& test : test_table())
    if (name == test.name) entry = &test;
  if (!entry) {
    printf("FAIL %s: no such test\n", name.empty() ? "(none)" : name.c_str());
    return 2;
  }

  // A shard reports under its own name, so the runner matches every shard to its PASS line.
  std::string label = entry->name;
  if (shard_given) label += " shard " + std::to_string(shard) + "/" + std::to_string(shards);

  printf("RUN %s (ARRAY_DIM %d, seed %" PRIu64 ")\n", label.c_str(), QN_ARRAY_DIM, seed);
  bool passed = false;
  std::string reason;
  {
    Harness tb(context.get(), seed);
    tb.shard = shard;
    tb.shards = shards;
    tb.lenient_reset = std::string(context->commandArgsPlusMatch("lenient_reset")) ==
                       "+lenient_reset";
    try {
      // Without the table the model leaves every sigmoid result unknown and nothing is compared.
      const char* table = "rtl/vec/qn_sigmoid_table.vh";
      if (!tb.model->load_sigmoid_table(table))
        throw TestFailure(std::string("cannot read the sigmoid table ") + table);

      // The block may still hold its internal reset for a few cycles. Only hard_reset probes
      // the first cycle after rst_n rises.
      tb.hard_reset();
      tb.run_cycles(8);
      entry->body(tb);

      // A shard that runs no case, or a test that ignores +shard, would pass having checked
      // nothing or everything twice.
      if (shard_given) {
        tb.check(tb.shard_taken, "the test does not split its cases with +shard");
        tb.check(tb.shard_cases > 0, "no case falls in this shard");
        tb.note(std::to_string(tb.shard_cases) + " cases in this shard");
      }
      passed = true;
    } catch (const TestFailure& failure) {
      reason = failure.what();
    } catch (const std::exception& error) {
      reason = std::string("exception: ") + error.what();
    }
    tb.mem->report(stdout);
    printf("  %" PRIu64 " cycles\n", tb.cycles);

#if VM_COVERAGE
    // one counts file a test, written while the model still exists
    std::string coverage_dir = context->commandArgsPlusMatch("coverage_dir=");
    if (!coverage_dir.empty()) {
      coverage_dir = coverage_dir.substr(std::string("+coverage_dir=").size());
      std::filesystem::create_directories(coverage_dir);
      std::string stem = entry->name;
      if (shard_given) stem += "." + std::to_string(shard) + "of" + std::to_string(shards);
      context->coveragep()->write((coverage_dir + "/" + stem + ".dat").c_str());
    } else if (passed) {
      passed = false;
      reason = "coverage build run without +coverage_dir=";
    }
#endif
  }

  if (passed) {
    printf("PASS %s\n", label.c_str());
    return 0;
  }
  printf("FAIL %s: %s\n", label.c_str(), reason.c_str());
  return 1;
}
