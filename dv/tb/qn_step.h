// Helpers shared by the training step and corner tests

#ifndef QN_STEP_H
#define QN_STEP_H

#include <sys/stat.h>
#include <unistd.h>

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "qn_npy.h"
#include "qn_tb.h"

namespace step {

constexpr uint32_t kAllCauses = 0x3F;
constexpr uint32_t kMasterRegion = 6144;

inline std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// one 16-byte command straight into memory, outside the ring writer
inline void write_command(Harness& tb, uint64_t addr, const QnCmd& cmd) {
  uint8_t bytes[16];
  cmd.bytes(bytes);
  tb.write_mem(addr, bytes, sizeof bytes);
}

inline void expect(Harness& tb, uint64_t seen, uint64_t expected, const std::string& what) {
  tb.check(seen == expected, what + ": expected " + hex(expected) + ", seen " + hex(seen));
}

inline uint32_t read(Harness& tb, uint32_t offset) { return tb.apb->read(offset); }

inline void configure(Harness& tb, uint64_t ring, uint32_t ring_log2, uint64_t records,
                      uint32_t record_log2) {
  tb.setup_ring(ring, ring_log2);
  tb.write_reg(QN_REG_REC_BASE_LO, uint32_t(records));
  tb.write_reg(QN_REG_REC_BASE_HI, uint32_t(records >> 32));
  tb.write_reg(QN_REG_REC_LOG2, record_log2);
  tb.write_reg(QN_REG_IRQ_ENABLE, kAllCauses);
  tb.store_region(records, 32ull << record_log2);
}

inline void settle(Harness& tb, const std::string& what, uint64_t limit = 400000) {
  tb.wait_idle_or_fail(limit, what);
  tb.run_model();
  tb.check_regs();
}

// +case=N runs that one case of a test's list, -1 when not given
inline int forced_case() {
  std::string forced = Verilated::commandArgsPlusMatch("case=");
  int only = -1;
  if (!forced.empty()) sscanf(forced.c_str(), "+case=%d", &only);
  return only;
}

// Both rings get the commands, and the model runs them only when the caller says so.
inline std::vector<uint32_t> queue(Harness& tb, const std::vector<QnCmd>& cmds) {
  std::vector<uint32_t> indices;
  for (const auto& cmd : cmds) {
    tb.model->push_command(Harness::to_model(cmd));
    indices.push_back(tb.ring->write(cmd));
  }
  return indices;
}

inline void wait_committing(Harness& tb, bool level, uint64_t limit = 1000000) {
  uint64_t end = tb.cycles + limit;
  while (bool(read(tb, QN_REG_STATUS) & QN_STAT_COMMITTING) != level)
    tb.check(tb.cycles < end, std::string("STATUS.COMMITTING never ") + (level ? "rose" : "fell"));
}

inline void clear_faults(Harness& tb) {
  tb.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  tb.write_reg(QN_REG_IRQ_STATUS, kAllCauses);
}

inline uint32_t skip_causes(uint32_t flags) {
  return (flags >> QN_HF_CAUSE_SHIFT) & QN_HF_CAUSE_MASK;
}

inline void expect_outcome(Harness& tb, bool skipped, uint32_t cause_bits, const std::string& what) {
  uint32_t flags = read(tb, QN_REG_H_FLAGS);
  char text[240];
  snprintf(text, sizeof text, "%s: expected %s with causes 0x%02x, seen H_FLAGS 0x%08x",
           what.c_str(), skipped ? "skipped" : "committed", cause_bits, flags);
  tb.check(bool(flags & QN_HF_SKIPPED) == skipped && skip_causes(flags) == cause_bits, text);
}

inline bool same_bytes(Harness& tb, uint64_t a, uint64_t b, size_t bytes) {
  std::vector<uint8_t> x(bytes), y(bytes);
  tb.mem->read(a, x.data(), bytes);
  tb.mem->read(b, y.data(), bytes);
  return x == y;
}

inline float to_float(uint32_t raw) {
  float value;
  memcpy(&value, &raw, 4);
  return value;
}

// FP32 with BF16 magnitude and random low bits, so the BF16 copy rounds
inline uint32_t random_fp32(Harness& tb, float scale) {
  return qn_f32_bits(qn_bf16_to_f32(tb.random_bf16(scale))) ^ uint32_t(tb.rng() & 0xFFFF);
}

inline void write_table(Harness& tb, uint64_t addr, const std::vector<QnCmd>& entries) {
  std::vector<uint8_t> bytes(32 * entries.size(), 0);
  for (size_t i = 0; i < entries.size(); i++) entries[i].bytes(&bytes[32 * i]);
  tb.write_mem(addr, bytes.data(), bytes.size());
}

// FP32 masters and their BF16 copies as stored in memory, element by element
inline void check_copies(Harness& tb, uint64_t masters, uint64_t copies, uint32_t count,
                         const std::string& what) {
  for (uint32_t j = 0; j < count; j++) {
    uint32_t master = tb.mem->read32(masters + 4ull * j);
    uint16_t copy;
    tb.mem->read(copies + 2ull * j, &copy, 2);
    if (copy != qn_f32_to_bf16(to_float(master)))
      throw TestFailure(what + ": copy " + std::to_string(j) + " is " + hex(copy) +
                        ", master " + hex(master) + " rounds to " +
                        hex(qn_f32_to_bf16(to_float(master))));
  }
}

// 64-bit performance counter from its low and high registers
inline uint64_t counter(Harness& tb, uint32_t lo_offset) {
  uint32_t lo = tb.apb->read(lo_offset);
  return (uint64_t(tb.apb->read(lo_offset + 4)) << 32) | lo;
}

inline std::string fixed(double value, int digits = 3) {
  char text[32];
  snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

// (output, tap) pairs of one dimension whose input lies inside the map
inline uint64_t valid_taps(uint32_t size, uint32_t k, uint32_t pad_low, uint32_t pad_high) {
  uint64_t count = 0;
  int outputs = int(size + pad_low + pad_high) - int(k) + 1;
  for (int o = 0; o < outputs; o++)
    for (int t = 0; t < int(k); t++) {
      int i = o + t - int(pad_low);
      if (i >= 0 && i < int(size)) count++;
    }
  return count;
}

inline size_t moved_words(Harness& tb, uint64_t a, uint64_t b, uint32_t count) {
  size_t moved = 0;
  for (uint32_t j = 0; j < count; j++) moved += tb.mem->read32(a + 4ull * j) != tb.mem->read32(b + 4ull * j);
  return moved;
}

// Array results against dv/numpy/qn_ref.py. A missing script or interpreter fails the check.
class NumpyCheck {
 public:
  explicit NumpyCheck(const std::string& name) {
    dir_ = "build/tb/numpy_" + name + "_n" + std::to_string(QN_ARRAY_DIM) + "_" +
           std::to_string(getpid());
    mkdir("build", 0755);
    mkdir("build/tb", 0755);
    mkdir(dir_.c_str(), 0755);
  }

  std::string save(const std::string& name, const char* dtype, std::vector<uint32_t> shape,
                    const void* data, size_t bytes) {
    std::string path = dir_ + "/" + name + ".npy";
    if (!write_npy(path, dtype, shape, data, bytes)) failures_.push_back("cannot write " + path);
    return path;
  }

  void run(const std::string& op, const std::string& a, const std::string& b,
           const std::string& out, const std::string& options) {
    const char* script = "dv/numpy/qn_ref.py";
    std::string command = std::string("python3 ") + script + " check " + op + " " + a + " " + b +
                          " " + out + " " + options;
    if (!std::ifstream(script)) {
      failures_.push_back(std::string(script) + " is missing");
      return;
    }
    int status = system(command.c_str());
    if (status != 0) failures_.push_back(command + " returned " + std::to_string(status));
    runs_++;
  }

  void finish(Harness& tb) {
    tb.note("NumPy: " + std::to_string(runs_) + " checks run, " +
            std::to_string(failures_.size()) + " failed");
    tb.check(failures_.empty(), failures_.empty() ? "" : "NumPy reference: " + failures_.front());
  }

 private:
  std::string dir_;
  std::vector<std::string> failures_;
  int runs_ = 0;
};

}  // namespace step

#endif
