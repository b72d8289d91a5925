// Top-level harness shared by the qn_top tests

#ifndef QN_TB_H
#define QN_TB_H

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vqn_top.h"
#include "qn_apb.h"
#include "qn_axi_mem.h"
#include "qn_bits.h"
#include "qn_model.h"
#include "qn_regs.h"
#include "qn_ring.h"
#include "verilated.h"

#ifndef QN_ARRAY_DIM
#define QN_ARRAY_DIM 16
#endif

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// memory range that a test stores to, compared against the model
struct Region {
  uint64_t base;
  uint64_t bytes;
};

class Harness {
 public:
  Harness(VerilatedContext* context, uint64_t seed);
  ~Harness();

  using Tick = std::function<void()>;
  using Ring = QnRingWriter<QnAxiMem, QnApb, Tick>;

  VerilatedContext* context;
  std::unique_ptr<Vqn_top> top;
  std::unique_ptr<QnAxiMem> mem;
  std::unique_ptr<QnApb> apb;
  std::unique_ptr<Ring> ring;
  std::unique_ptr<qn::QnModel> model;
  std::mt19937_64 rng;
  uint64_t seed;

  uint64_t cycles = 0;
  uint64_t watchdog = 2000000;
  bool rst_n = false;
  bool lenient_reset = false;
  std::vector<Region> regions;
  std::vector<std::string> notes;

  // +shard=K/N runs the cases whose index is K-1 modulo N
  uint32_t shard = 1;
  uint32_t shards = 1;
  bool shard_taken = false;
  size_t shard_cases = 0;
  bool in_shard(size_t index);

  // clocking
  void settle();
  void tick();
  void run_cycles(uint64_t count);
  void check_health();
  void hard_reset(int cycles_low = 8);
  void assert_reset();
  void release_reset();

  // both sides
  void write_reg(uint32_t offset, uint32_t value);
  void write_mem(uint64_t addr, const void* data, size_t bytes);
  void setup_ring(uint64_t base, uint32_t log2);
  void enable();
  void push(const std::vector<QnCmd>& cmds);
  void store_region(uint64_t base, uint64_t bytes) { regions.push_back({base, bytes}); }

  // DUT waits
  bool wait_idle(uint64_t limit);
  void wait_idle_or_fail(uint64_t limit, const std::string& what);
  uint32_t status() { return apb->read(QN_REG_STATUS); }

  // model
  int run_model(int max_commands = -1);

  // checks
  void check(bool ok, const std::string& what);
  void check_reg(uint32_t offset, const char* name);
  void check_regs();
  void check_memory(bool strays = true);
  void check_all();
  void check_axi_quiet();
  void dump_model_events(size_t count);

  // helpers
  uint32_t random_bf16_pair(float scale);
  uint16_t random_bf16(float scale);
  static qn::Command to_model(const QnCmd& cmd);
  void note(const std::string& text);
};

struct TestEntry {
  const char* name;
  std::function<void(Harness&)> body;
};

std::vector<TestEntry>& test_table();

struct TestRegistrar {
  TestRegistrar(const char* name, std::function<void(Harness&)> body) {
    test_table().push_back({name, std::move(body)});
  }
};

#define QN_TEST(name)                                          \
  static void test_##name(Harness& tb);                        \
  static TestRegistrar registrar_##name(#name, test_##name);   \
  static void test_##name(Harness& tb)

#endif
